// =============================================================================
// tb_cost_mem.sv  Memory model behind a read DMA client port
// =============================================================================

// Testbench arithmetic mixes int, longint and bus widths, and keeps whole words
// of which it reads only some bits
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// Monitors and models update their state in place within one clocked process
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off PROCASSINIT */

// Each request waits a random latency around the mean, then its beats go out
// one per cycle at most, picked at random among the requests whose data is
// due, so the beats of different requests interleave. Data is never held back
// by the client. Requests are checked against the port rules and the readable
// regions set by the testbench. While stopped, as the read DMA is during a
// flush, no request is taken, and a reset drops every request.
module tb_cost_mem #(
    parameter int TagWidth = 8
) (
    input logic         clk,
    input logic         rst_n,
          dgv_rd_if.dma port
);
  import dgv_pkg::*;

  localparam int MaxRegions = 4;
  localparam int PageBytes = 4096;

  // ---------------------------------------------------------------------------
  // Settings, written by the testbench
  // ---------------------------------------------------------------------------
  int           mean_latency = 20;
  int           max_in_flight = 16;
  int           ready_percent = 80;
  int           beat_percent = 100;
  bit           stopped = 1'b0;
  longint       region_base        [MaxRegions];
  longint       region_size        [MaxRegions];
  int           regions = 0;
  int           errors = 0;

  // Statistics
  longint       requests = 0;
  longint       beats = 0;
  int           short_requests = 0;

  byte unsigned memory             [longint];

  function automatic void write_byte(longint address, byte unsigned value);
    memory[address] = value;
  endfunction

  function automatic void add_region(longint base, longint size);
    region_base[regions] = base;
    region_size[regions] = size;
    regions++;
  endfunction

  function automatic void fail(string text);
    if (errors < 20) $error("memory: %s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  typedef struct {
    longint address;
    int     beats;
    int     sent;
    int     tag;
    longint due;
  } request_t;

  request_t pending [$];
  longint   now = 0;
  bit       tag_busy[int];

  always @(posedge clk) now <= now + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      port.req_ready <= 1'b0;
    end else begin
      port.req_ready <= (pending.size() < max_in_flight - 1) && !stopped &&
          ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      tag_busy.delete();
    end else if (port.req_valid && port.req_ready) begin
      request_t request;
      longint   address;
      int       beat_count;
      bit       in_region;

      address    = longint'(port.req_addr);
      beat_count = int'(port.req_beats);
      if (address % BeatBytes != 0) fail($sformatf("address %h not 16-byte aligned", address));
      if (beat_count < 1 || beat_count > MaxBurstBeats) begin
        fail($sformatf("request of %0d beats", beat_count));
      end
      if (address / PageBytes != (address + beat_count * BeatBytes - 1) / PageBytes) begin
        fail($sformatf("request %h of %0d beats crosses 4 KB", address, beat_count));
      end
      in_region = 1'b0;
      for (int region = 0; region < regions; region++) begin
        if (address >= region_base[region]
            && address + beat_count * BeatBytes <= region_base[region] + region_size[region]) begin
          in_region = 1'b1;
        end
      end
      if (!in_region)
        fail($sformatf("request %h of %0d beats outside the images", address, beat_count));
      if (tag_busy.exists(int'(port.req_tag))) begin
        fail($sformatf("tag %0d reused while in flight", port.req_tag));
      end
      tag_busy[int'(port.req_tag)] = 1'b1;
      if (beat_count < 4) short_requests++;

      request.address = address;
      request.beats   = beat_count;
      request.sent    = 0;
      request.tag     = int'(port.req_tag);
      request.due     = now + longint'($urandom_range(mean_latency / 2, mean_latency * 3 / 2));
      pending.push_back(request);
      requests++;
    end
  end

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    port.data_valid <= 1'b0;
    port.data_last  <= 1'b0;
    if (rst_n && pending.size() != 0 && $urandom_range(99) < beat_percent) begin
      int due[$];
      due.delete();
      for (int index = 0; index < pending.size(); index++) begin
        if (pending[index].due <= now) due.push_back(index);
      end
      if (due.size() != 0) begin
        int                        pick;
        logic   [AxiDataWidth-1:0] data;
        longint                    address;
        pick    = due[$urandom_range(due.size() - 1)];
        address = pending[pick].address + longint'(pending[pick].sent * BeatBytes);
        for (int offset = 0; offset < BeatBytes; offset++) begin
          data[offset*8+:8] = memory.exists(address + offset) ? memory[address+offset] :
              8'($urandom);
        end
        port.data_valid <= 1'b1;
        port.data       <= data;
        port.data_tag   <= TagWidth'(pending[pick].tag);
        pending[pick].sent++;
        beats++;
        if (pending[pick].sent == pending[pick].beats) begin
          port.data_last <= 1'b1;
          tag_busy.delete(pending[pick].tag);
          pending.delete(pick);
        end
      end
    end
  end

  // Requests that have sent no beat are dropped at random, as the read DMA drops
  // the requests it has not issued when a job is flushed
  function automatic void drop_unsent();
    for (int index = pending.size() - 1; index >= 0; index--) begin
      if (pending[index].sent == 0 && $urandom_range(1) == 1) begin
        tag_busy.delete(pending[index].tag);
        pending.delete(index);
      end
    end
  endfunction

  function automatic bit idle();
    return pending.size() == 0;
  endfunction

endmodule
