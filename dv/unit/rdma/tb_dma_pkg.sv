// =============================================================================
// tb_dma_pkg.sv
// Reference memory and address map of the DMA testbenches
// =============================================================================

// Each testbench uses part of the address map
/* verilator lint_off UNUSEDPARAM */

package tb_dma_pkg;
  import dgv_pkg::*;

  typedef logic [AxiDataWidth-1:0] beat_data_t;
  typedef logic [AxiStrbWidth-1:0] beat_strb_t;

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam addr_t ReadBase = 40'h12_3450_0000;
  localparam int ReadSize = 'h1_0000;
  localparam addr_t ReadSlvErr = 40'h12_3460_0000;
  localparam addr_t ReadDecErr = 40'h12_3461_0000;
  localparam addr_t HazardBase = 40'h12_3470_0000;
  localparam int HazardSize = 'h4000;
  localparam addr_t WriteBase = 40'h45_0000_0000;
  localparam int WriteSize = 'h1_0000;
  localparam addr_t WriteSlvErr = 40'h45_1000_0000;
  localparam addr_t WriteDecErr = 40'h45_1001_0000;
  localparam int ErrorSize = 'h1000;
  localparam int PageBytes = 4096;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Contents of a byte never written
  function automatic logic [7:0] initial_byte(addr_t address);
    logic [31:0] mixed;
    mixed = address[31:0] ^ {address[39:32], 24'h5a_3c96};
    mixed = mixed * 32'h9e37_79b1;
    mixed = mixed ^ (mixed >> 15);
    return mixed[7:0] ^ mixed[23:16];
  endfunction

  // Response of a burst: an error when it starts in an error window
  function automatic logic [1:0] burst_response(addr_t address);
    if (address >= ReadSlvErr && address < ReadSlvErr + addr_t'(ErrorSize)) return RespSlvErr;
    if (address >= ReadDecErr && address < ReadDecErr + addr_t'(ErrorSize)) return RespDecErr;
    if (address >= WriteSlvErr && address < WriteSlvErr + addr_t'(ErrorSize)) return RespSlvErr;
    if (address >= WriteDecErr && address < WriteDecErr + addr_t'(ErrorSize)) return RespDecErr;
    return RespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference kept by the testbench
  // ---------------------------------------------------------------------------
  logic [7:0] expected_memory[addr_t];
  bit uncertain[addr_t];
  bit written[addr_t];

  function automatic logic [7:0] reference_byte(addr_t address);
    return expected_memory.exists(address) ? expected_memory[address] : initial_byte(address);
  endfunction

  function automatic beat_data_t reference_beat(addr_t address);
    beat_data_t beat;
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      beat[lane*8+:8] = reference_byte(address + addr_t'(lane));
    end
    return beat;
  endfunction

  // Lanes whose bytes the testbench cannot predict after a reset
  function automatic beat_strb_t uncertain_lanes(addr_t address);
    beat_strb_t lanes;
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      lanes[lane] = uncertain.exists(address + addr_t'(lane));
    end
    return lanes;
  endfunction

  function automatic void reference_write(addr_t address, beat_data_t data, beat_strb_t strb);
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      if (strb[lane]) begin
        expected_memory[address+addr_t'(lane)] = data[lane*8+:8];
        written[address+addr_t'(lane)] = 1'b1;
        uncertain.delete(address + addr_t'(lane));
      end
    end
  endfunction

  function automatic void mark_uncertain(addr_t address, beat_strb_t strb);
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      if (strb[lane]) begin
        uncertain[address+addr_t'(lane)] = 1'b1;
      end
    end
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t beat;
    for (int word = 0; word < AxiDataWidth / 32; word++) begin
      beat[word*32+:32] = $urandom();
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Writes of the write clients
  // ---------------------------------------------------------------------------
  typedef struct {
    int         client;
    addr_t      address;
    int         beats;
    logic [7:0] tag;
    logic [1:0] resp;
    beat_data_t data[MaxBurstBeats];
    beat_strb_t strb[MaxBurstBeats];
  } tb_write_t;

  // Writes whose AW has not been raised, in request order within each client
  tb_write_t unissued[$];

  function automatic void forget_unissued(int client);
    for (int index = unissued.size() - 1; index >= 0; index--) begin
      if (unissued[index].client == client) unissued.delete(index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random legal request inside a region
  // ---------------------------------------------------------------------------
  function automatic void random_request(input addr_t base, input int size, input int max_beats,
                                         output addr_t address, output int beats);
    int offset;
    int room;
    offset  = $urandom_range(size / BeatBytes - 1) * BeatBytes;
    address = base + addr_t'(offset);
    room    = (PageBytes - int'(address[11:0])) / BeatBytes;
    beats   = $urandom_range(max_beats, 1);
    if (beats > room) beats = room;
    if (beats > (size - offset) / BeatBytes) beats = (size - offset) / BeatBytes;
  endfunction

  // Full bursts of max_beats on a boundary of their own size
  function automatic void full_request(input addr_t base, input int size, input int max_beats,
                                       output addr_t address, output int beats);
    int bytes;
    bytes   = max_beats * BeatBytes;
    address = base + addr_t'($urandom_range(size / bytes - 1) * bytes);
    beats   = max_beats;
  endfunction

endpackage
