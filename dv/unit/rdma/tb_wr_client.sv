// =============================================================================
// tb_wr_client.sv
// Random and directed write client of the write DMA
// =============================================================================

// The reference is updated when a write is made up, because the testbench
// only reads a range back once that write is in flight or done.
module tb_wr_client
  import dgv_pkg::*;
  import tb_dma_pkg::*;
#(
    parameter int Index = 0
) (
    input logic     clk,
    input logic     rst_n,
          dgv_wr_if port
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  bit              enable = 1'b0;
  int              request_percent = 30;
  int              data_percent = 80;
  int              error_percent = 0;
  int              partial_percent = 30;
  int              max_beats = MaxBurstBeats;
  bit              full_bursts = 1'b0;
  int              max_queued = 8;
  addr_t           region_base = WriteBase;
  int              region_size = WriteSize;

  // Hold stops the port during a flush; a flush count above the one handled
  // drops every open write
  bit              hold = 1'b0;
  int              flushes = 0;
  int              flushes_handled = 0;

  // Results
  int              writes_made;
  int              writes_dropped;
  int              requests_taken;
  int              writes_done;
  int              error_writes;
  int              first_cycle_requests;

  // Directed writes, made ahead of random ones
  addr_t           directed_address          [$];
  int              directed_beats            [$];

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  tb_write_t       requests                  [$];
  tb_write_t       beats_left                [$];
  tb_write_t       awaiting                  [$];
  int              beat_index;
  logic      [7:0] next_tag;
  bit              in_reset;

  function automatic int writes_open();
    return requests.size() + awaiting.size();
  endfunction

  // Makes up one write and updates the reference
  function automatic void make_write(addr_t address, int beats);
    tb_write_t write;
    write.client  = Index;
    write.address = address;
    write.beats   = beats;
    write.tag     = next_tag;
    write.resp    = burst_response(address);
    next_tag      = next_tag + 8'd1;
    for (int beat = 0; beat < beats; beat++) begin
      write.data[beat] = random_beat();
      write.strb[beat] = ($urandom_range(99) < partial_percent) ?
          beat_strb_t'({$urandom(), $urandom()}) : '1;
      if (write.resp == RespOkay) begin
        reference_write(address + addr_t'(beat * BeatBytes), write.data[beat], write.strb[beat]);
      end
    end
    requests.push_back(write);
    beats_left.push_back(write);
    writes_made++;
  endfunction

  function automatic void make_writes();
    addr_t address;
    int    beats;
    while (directed_address.size() > 0) begin
      make_write(directed_address.pop_front(), directed_beats.pop_front());
    end
    if (enable && writes_open() < max_queued && ($urandom_range(99) < request_percent)) begin
      if ($urandom_range(99) < error_percent) begin
        random_request(($urandom_range(1) == 0) ? WriteSlvErr : WriteDecErr, ErrorSize, max_beats,
                       address, beats);
      end else begin
        if (full_bursts) full_request(region_base, region_size, max_beats, address, beats);
        else random_request(region_base, region_size, max_beats, address, beats);
      end
      make_write(address, beats);
    end
  endfunction

  // Bytes of every write not answered become unknown at a reset
  function automatic void forget_writes();
    tb_write_t open[$];
    open = awaiting;
    foreach (requests[index]) open.push_back(requests[index]);
    foreach (open[index]) begin
      if (open[index].resp == RespOkay) begin
        for (int beat = 0; beat < open[index].beats; beat++) begin
          mark_uncertain(open[index].address + addr_t'(beat * BeatBytes), open[index].strb[beat]);
        end
      end
    end
    requests.delete();
    beats_left.delete();
    awaiting.delete();
    forget_unissued(Index);
    beat_index = 0;
  endfunction

  task automatic drive_request();
    port.req_valid <= 1'b0;
    if (requests.size() > 0) begin
      port.req_valid <= 1'b1;
      port.req_addr  <= requests[0].address;
      port.req_beats <= 5'(requests[0].beats);
      port.req_tag   <= requests[0].tag;
    end
  endtask

  task automatic drive_beat();
    port.data_valid <= 1'b0;
    if (beats_left.size() > 0 && ($urandom_range(99) < data_percent)) begin
      port.data_valid <= 1'b1;
      port.data       <= beats_left[0].data[beat_index];
      port.strb       <= beats_left[0].strb[beat_index];
      port.data_last  <= (beat_index == beats_left[0].beats - 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port behaviour
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (!in_reset) begin
          forget_writes();
          next_tag = '0;
          make_writes();
          drive_request();
          drive_beat();
        end
        in_reset = 1'b1;
      end else begin
        port_cycle();
      end
    end
  end

  task automatic port_cycle();
    // Request taken
    if (port.req_valid && port.req_ready) begin
      if (in_reset) first_cycle_requests++;
      awaiting.push_back(requests[0]);
      unissued.push_back(requests[0]);
      void'(requests.pop_front());
      requests_taken++;
    end

    // Beat taken
    if (port.data_valid && port.data_ready) begin
      beat_index++;
      if (beat_index == beats_left[0].beats) begin
        void'(beats_left.pop_front());
        beat_index = 0;
      end
    end

    // Response, in request order
    if (port.done_valid) begin
      if (awaiting.size() == 0) begin
        $error("client %0d got a response with nothing outstanding", Index);
      end else begin
        if (port.done_tag !== awaiting[0].tag) begin
          $error("client %0d got response tag %0d, expected %0d", Index, port.done_tag,
                 awaiting[0].tag);
        end
        if (awaiting[0].resp != RespOkay) error_writes++;
        void'(awaiting.pop_front());
        writes_done++;
      end
    end
    in_reset = 1'b0;

    // A flushed client withdraws its request and beats, and once the DMA is
    // idle it drops every write that has no response
    if (flushes != flushes_handled) begin
      writes_dropped += writes_open();
      forget_writes();
      flushes_handled = flushes;
    end
    if (hold) begin
      port.req_valid  <= 1'b0;
      port.data_valid <= 1'b0;
      return;
    end

    make_writes();
    if (!(port.req_valid && !port.req_ready)) drive_request();
    if (!(port.data_valid && !port.data_ready)) drive_beat();
  endtask

  initial begin
    port.req_valid       = 1'b0;
    port.data_valid      = 1'b0;
    writes_made          = 0;
    writes_dropped       = 0;
    requests_taken       = 0;
    writes_done          = 0;
    error_writes         = 0;
    first_cycle_requests = 0;
    beat_index           = 0;
    next_tag             = '0;
    in_reset             = 1'b0;
  end

endmodule
