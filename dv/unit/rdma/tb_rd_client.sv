// =============================================================================
// tb_rd_client.sv
// Random and directed read client of the read DMA
// =============================================================================

module tb_rd_client
  import dgv_pkg::*;
  import tb_dma_pkg::*;
#(
    parameter int Index = 0
) (
    input logic     clk,
    input logic     rst_n,
          dgv_rd_if port
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  bit    enable = 1'b0;
  int    request_percent = 50;
  int    error_percent = 0;
  int    max_beats = MaxBurstBeats;
  bit    full_bursts = 1'b0;
  addr_t region_base = ReadBase;
  int    region_size = ReadSize;

  // A flush count above the one handled drops the reads that never issued
  int    flushes = 0;
  int    flushes_handled = 0;

  // Results
  int    requests_taken;
  int    requests_done;
  int    requests_dropped;
  int    beats_received;
  int    error_beats;
  int    first_cycle_requests;

  // Directed reads, issued ahead of random ones
  addr_t directed_address          [$];
  int    directed_beats            [$];

  // ---------------------------------------------------------------------------
  // Reads in flight, by tag
  // ---------------------------------------------------------------------------
  typedef struct {
    addr_t      address;
    int         beats;
    int         received;
    bit         error;
    beat_data_t expected[MaxBurstBeats];
    beat_strb_t unknown[MaxBurstBeats];
  } pending_read_t;

  pending_read_t       outstanding[int];
  logic          [7:0] next_tag;
  bit                  in_reset;

  function automatic int in_flight();
    return outstanding.size();
  endfunction

  // Next request onto the port, or none
  task automatic next_request();
    addr_t address;
    int    beats;
    port.req_valid <= 1'b0;
    if (directed_address.size() > 0) begin
      address = directed_address.pop_front();
      beats   = directed_beats.pop_front();
    end else if (enable && ($urandom_range(99) < request_percent)) begin
      if ($urandom_range(99) < error_percent) begin
        random_request(($urandom_range(1) == 0) ? ReadSlvErr : ReadDecErr, ErrorSize, max_beats,
                       address, beats);
      end else begin
        if (full_bursts) full_request(region_base, region_size, max_beats, address, beats);
        else random_request(region_base, region_size, max_beats, address, beats);
      end
    end else begin
      return;
    end
    if (beats < 1 || beats > MaxBurstBeats) $error("client %0d made a %0d-beat read", Index, beats);
    port.req_valid <= 1'b1;
    port.req_addr  <= address;
    port.req_beats <= 5'(beats);
    port.req_tag   <= next_tag;
    next_tag = next_tag + 8'd1;
  endtask

  // ---------------------------------------------------------------------------
  // Port behaviour
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // A request waits on the port so that it is taken in the first cycle
        // after reset
        outstanding.delete();
        if (!in_reset) begin
          next_tag = '0;
          next_request();
        end
        in_reset = 1'b1;
      end else begin
        if (port.req_valid && port.req_ready) begin
          take_request();
          next_request();
        end else if (!port.req_valid) begin
          next_request();
        end
        in_reset = 1'b0;

        if (port.data_valid) begin
          check_beat();
        end
        if (flushes != flushes_handled) begin
          drop_unissued();
          flushes_handled = flushes;
        end
      end
    end
  end

  // Expected data is the reference when the request is taken
  task automatic take_request();
    pending_read_t read;
    if (in_reset) first_cycle_requests++;
    read.address  = port.req_addr;
    read.beats    = int'(port.req_beats);
    read.received = 0;
    read.error    = burst_response(port.req_addr) != RespOkay;
    for (int beat = 0; beat < read.beats; beat++) begin
      read.expected[beat] = reference_beat(read.address + addr_t'(beat * BeatBytes));
      read.unknown[beat]  = uncertain_lanes(read.address + addr_t'(beat * BeatBytes));
    end
    if (outstanding.exists(int'(port.req_tag))) begin
      $error("client %0d reuses tag %0d", Index, port.req_tag);
    end
    outstanding[int'(port.req_tag)] = read;
    requests_taken++;
  endtask

  task automatic check_beat();
    beat_strb_t known;
    int         tag;
    int         beat;
    tag = int'(port.data_tag);
    if (!outstanding.exists(tag)) begin
      $error("client %0d got a beat with tag %0d that it never requested", Index, tag);
      return;
    end
    beat  = outstanding[tag].received;
    known = ~outstanding[tag].unknown[beat];
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      if (known[lane] && port.data[lane*8+:8] !== outstanding[tag].expected[beat][lane*8+:8]) begin
        $error("client %0d tag %0d beat %0d byte %h: read %h, expected %h", Index, tag, beat,
               outstanding[tag].address + addr_t'(beat * BeatBytes) + addr_t'(lane),
               port.data[lane*8+:8], outstanding[tag].expected[beat][lane*8+:8]);
      end
    end
    if (port.data_last !== (beat == outstanding[tag].beats - 1)) begin
      $error("client %0d tag %0d: data_last %0b at beat %0d of %0d", Index, tag, port.data_last,
             beat, outstanding[tag].beats);
    end
    beats_received++;
    if (outstanding[tag].error) error_beats++;
    outstanding[tag].received++;
    if (outstanding[tag].received == outstanding[tag].beats) begin
      outstanding.delete(tag);
      requests_done++;
    end
  endtask

  // After a flush the DMA is idle, so a read with no beat back never issued
  task automatic drop_unissued();
    int tags[$];
    foreach (outstanding[tag]) tags.push_back(tag);
    foreach (tags[index]) begin
      if (outstanding[tags[index]].received != 0) begin
        $error("client %0d tag %0d: %0d of %0d beats back when the flush ended", Index,
               tags[index], outstanding[tags[index]].received, outstanding[tags[index]].beats);
      end
      outstanding.delete(tags[index]);
      requests_dropped++;
    end
  endtask

  initial begin
    port.req_valid       = 1'b0;
    requests_taken       = 0;
    requests_done        = 0;
    requests_dropped     = 0;
    beats_received       = 0;
    error_beats          = 0;
    first_cycle_requests = 0;
    next_tag             = '0;
    in_reset             = 1'b0;
  end

endmodule
