// =============================================================================
// tb_wdma.sv
// Unit testbench of the write DMA
// =============================================================================

// A stand-in for the read DMA's AR register drives the read side of the hazard
// interface. Like the read DMA it loads only ranges that no write in the table
// covers, and it holds each one for a random time.
module tb_wdma;
  import dgv_pkg::*;
  import tb_dma_pkg::*;

  localparam int NumWriteClients = 3;
  localparam int WatchdogCycles = 2_000_000;
  localparam int DrainCycles = 20_000;
  localparam int PageShift = 12;
  localparam int BeatShift = 4;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     write_errors_seen;
  int     interlock_cycles;
  int     in_flight;
  int     max_in_flight;
  int     stops_done;
  int     flushes_done;
  int     flush_phase;
  int     selected_flushes;
  bit     flushing;
  int     resets_done;
  int     scale;
  int     failures;

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Design and memory
  // ---------------------------------------------------------------------------
  dgv_wr_if #(.TagWidth(8)) write_port[NumWriteClients] ();
  dgv_axi_if axi ();
  dgv_dma_ctrl_if write_ctrl ();
  dgv_hazard_if hazard ();

  dgv_wdma #(
      .NumClients(NumWriteClients)
  ) u_wdma (
      .clk   (clk),
      .rst_n (rst_n),
      .client(write_port),
      .axi   (axi),
      .ctrl  (write_ctrl),
      .hazard(hazard)
  );

  tb_axi_mem u_memory (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  tb_w_scoreboard u_w_scoreboard (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  // The read side of the AXI port is idle here
  logic unused_read;

  assign axi.arvalid = 1'b0;
  assign axi.arid    = '0;
  assign axi.araddr  = '0;
  assign axi.arlen   = '0;
  assign axi.arsize  = '0;
  assign axi.arburst = '0;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = '0;
  assign axi.arprot  = '0;
  assign axi.rready  = 1'b0;
  assign unused_read = ^{axi.rid, axi.rdata, axi.rresp, axi.rlast, axi.rvalid};

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------
  bit write_enable   [NumWriteClients];
  int write_percent  [NumWriteClients];
  int write_error_pct[NumWriteClients];
  int write_max_beats[NumWriteClients];
  bit write_full     [NumWriteClients];
  int write_data_pct [NumWriteClients];
  int writes_made    [NumWriteClients];
  int writes_done    [NumWriteClients];
  int write_error_cnt[NumWriteClients];
  int write_first    [NumWriteClients];
  int writes_open    [NumWriteClients];
  int writes_dropped [NumWriteClients];

  for (genvar index = 0; index < NumWriteClients; index++) begin : g_write
    tb_wr_client #(
        .Index(index)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (write_port[index])
    );

    initial begin
      u_client.region_base = WriteBase + addr_t'(index * WriteSize);
      u_client.region_size = WriteSize;
      forever begin
        @(negedge clk);
        u_client.enable          = write_enable[index];
        u_client.request_percent = write_percent[index];
        u_client.error_percent   = write_error_pct[index];
        u_client.max_beats       = write_max_beats[index];
        u_client.full_bursts     = write_full[index];
        u_client.data_percent    = write_data_pct[index];
        u_client.hold            = flushing;
        u_client.flushes         = flushes_done;
        writes_made[index]       = u_client.writes_made;
        writes_done[index]       = u_client.writes_done;
        write_error_cnt[index]   = u_client.error_writes;
        write_first[index]       = u_client.first_cycle_requests;
        writes_open[index]       = u_client.writes_open();
        writes_dropped[index]    = u_client.writes_dropped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read side of the hazard interface
  // ---------------------------------------------------------------------------
  int    read_percent;
  int    read_hold_max;
  int    read_hold;
  addr_t read_address;
  int    read_beats;

  function automatic bit covered_by_write(addr_t address, int beats);
    logic [7:0] first;
    logic [7:0] last;
    if (address[BeatShift-1:0] != '0) $error("read range at %h not aligned", address);
    first = address[PageShift-1:BeatShift];
    last  = first + 8'(beats - 1);
    for (int slot = 0; slot < hazard.WriteSlots; slot++) begin
      if (hazard.write_valid[slot] && hazard.write_page[slot] == address[AddrWidth-1:PageShift]
          && first <= hazard.write_last[slot] && hazard.write_first[slot] <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Mostly the range of a write that a client has handed over and that is
  // about to be chosen, so that the write meets the read
  task automatic pick_read(output addr_t address, output int beats);
    int client;
    int last;
    client = $urandom_range(NumWriteClients - 1);
    last   = unissued.size() - 1;
    if (last >= 0 && $urandom_range(3) != 0) begin
      address = unissued[last].address;
      beats   = unissued[last].beats;
    end else begin
      random_request(WriteBase + addr_t'(client * WriteSize), WriteSize, MaxBurstBeats, address,
                     beats);
    end
  endtask

  initial begin
    hazard.read_valid = 1'b0;
    read_percent      = 0;
    read_hold_max     = 20;
    read_hold         = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        hazard.read_valid <= 1'b0;
        read_hold = 0;
      end else if (hazard.read_valid && read_hold > 0) begin
        read_hold--;
      end else begin
        hazard.read_valid <= 1'b0;
        if ($urandom_range(99) < read_percent) begin
          pick_read(read_address, read_beats);
          if (!covered_by_write(read_address, read_beats)) begin
            hazard.read_valid <= 1'b1;
            hazard.read_page  <= read_address[AddrWidth-1:PageShift];
            hazard.read_first <= read_address[PageShift-1:BeatShift];
            hazard.read_last  <= read_address[PageShift-1:BeatShift] + 8'(read_beats - 1);
            read_hold = $urandom_range(read_hold_max);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        in_flight = 0;
      end else begin
        if (write_ctrl.error) write_errors_seen++;
        if (u_wdma.p_valid_q && u_wdma.read_overlap) interlock_cycles++;
        in_flight += int'(axi.awvalid && axi.awready) - int'(axi.bvalid && axi.bready);
        if (in_flight > max_in_flight) max_in_flight = in_flight;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic set_writes(bit enable, int percent, int error_percent, int max_beats, bit full,
                            int data_percent);
    for (int index = 0; index < NumWriteClients; index++) begin
      write_enable[index]    = enable;
      write_percent[index]   = percent;
      write_error_pct[index] = error_percent;
      write_max_beats[index] = max_beats;
      write_full[index]      = full;
      write_data_pct[index]  = data_percent;
    end
  endtask

  task automatic memory_timing(int ready_percent, int valid_percent, int latency_min,
                               int latency_max);
    u_memory.aw_ready_percent  = ready_percent;
    u_memory.w_ready_percent   = ready_percent;
    u_memory.b_valid_percent   = valid_percent;
    u_memory.write_latency_min = latency_min;
    u_memory.write_latency_max = latency_max;
  endtask

  function automatic int open_writes();
    int total = 0;
    for (int index = 0; index < NumWriteClients; index++) total += writes_open[index];
    return total;
  endfunction

  task automatic drain();
    int waited = 0;
    set_writes(1'b0, 0, 0, MaxBurstBeats, 1'b0, 80);
    repeat (4) @(posedge clk);
    while ((open_writes() != 0 || !write_ctrl.idle) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "writes did not drain: %0d open", open_writes());
    repeat (4) @(posedge clk);
  endtask

  task automatic stop_round();
    int waited = 0;
    repeat ($urandom_range(300, 20)) @(posedge clk);
    write_ctrl.stop <= 1'b1;
    repeat (3) @(posedge clk);
    while (!write_ctrl.idle && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "no idle after stop");
    @(negedge clk);
    if (u_memory.writes_outstanding != 0) begin
      fail($sformatf("idle with %0d writes still at the memory", u_memory.writes_outstanding));
    end
    repeat ($urandom_range(50)) @(posedge clk);
    if (axi.awvalid || axi.wvalid) fail("AW or W raised while stopped and idle");
    write_ctrl.stop <= 1'b0;
    stops_done++;
  endtask

  // Flush as the scheduler does after an error: writes in the table still
  // finish, and the clients, flushed as well, then drop every write without a
  // response
  task automatic flush_now();
    int waited = 0;
    write_ctrl.stop  <= 1'b1;
    write_ctrl.flush <= 1'b1;
    flushing = 1'b1;
    repeat (3) @(posedge clk);
    while (!write_ctrl.idle && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "no idle after flush");
    @(negedge clk);
    if (u_memory.writes_outstanding != 0) begin
      fail($sformatf("idle with %0d writes still at the memory", u_memory.writes_outstanding));
    end
    flushes_done++;
    repeat (3) @(posedge clk);
    write_ctrl.flush <= 1'b0;
    flushing = 1'b0;
    repeat ($urandom_range(20)) @(posedge clk);
    write_ctrl.stop <= 1'b0;
  endtask

  // Flush in the middle of writes, dropping those never selected
  task automatic flush_round();
    repeat ($urandom_range(300, 20)) @(posedge clk);
    flush_now();
  endtask

  // Every open write has been selected into the table
  function automatic bit all_selected();
    int entries = $countones(hazard.write_valid);
    return open_writes() == entries;
  endfunction

  // Flush once every open write is in the table, so that the table drains
  // under the flush and nothing is dropped
  task automatic flush_selected_round();
    int waited = 0;
    set_writes(1'b1, 60, 0, MaxBurstBeats, 1'b0, 90);
    repeat ($urandom_range(200, 20)) @(posedge clk);
    set_writes(1'b0, 0, 0, MaxBurstBeats, 1'b0, 90);
    do begin
      @(negedge clk);
      waited++;
    end while (!all_selected() && waited < DrainCycles);
    if (waited == DrainCycles) $fatal(1, "writes were not all selected");
    if (hazard.write_valid != '0) selected_flushes++;
    flush_now();
  endtask

  task automatic reset_round();
    repeat ($urandom_range(400, 50)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    rst_n <= 1'b1;
    resets_done++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Handshakes per 1000 cycles on W (or AW)
  task automatic measure(input bit data, input int cycles, output int per_mille);
    int events = 0;
    for (int count = 0; count < cycles; count++) begin
      @(posedge clk);
      if (data && axi.wvalid && axi.wready) events++;
      if (!data && axi.awvalid && axi.awready) events++;
    end
    per_mille = events * 1000 / cycles;
  endtask

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  initial begin
    int rate;

    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    if (!$value$plusargs("flush=%d", flush_phase)) flush_phase = 0;
    cycle             = 0;
    write_errors_seen = 0;
    interlock_cycles  = 0;
    in_flight         = 0;
    max_in_flight     = 0;
    stops_done        = 0;
    flushes_done      = 0;
    selected_flushes  = 0;
    flushing          = 1'b0;
    resets_done       = 0;
    failures          = 0;
    write_ctrl.stop   = 1'b0;
    write_ctrl.flush  = 1'b0;
    set_writes(1'b1, 40, 5, MaxBurstBeats, 1'b0, 80);
    memory_timing(70, 80, 1, 60);
    read_percent = 30;

    // Reset with writes waiting on the client ports
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random writes with partial strobes, backpressure and errors
    $display("phase: random writes");
    run(8000 * scale);
    drain();

    // Long responses: every table entry in use
    $display("phase: long latency");
    memory_timing(100, 100, 150, 300);
    set_writes(1'b1, 100, 0, 2, 1'b0, 100);
    run(3000 * scale);
    drain();

    // Pending reads over the write ranges hold writes back
    $display("phase: read interlock");
    memory_timing(70, 80, 1, 40);
    set_writes(1'b1, 60, 0, MaxBurstBeats, 1'b0, 90);
    read_percent  = 80;
    read_hold_max = 40;
    run(6000 * scale);
    drain();
    read_percent  = 30;
    read_hold_max = 20;

    // Stop and idle
    $display("phase: stop");
    memory_timing(60, 70, 1, 80);
    set_writes(1'b1, 50, 5, MaxBurstBeats, 1'b0, 80);
    repeat (8 * scale) stop_round();
    drain();

    // Flush with writes left only in the table
    $display("phase: flush after selection");
    memory_timing(70, 80, 100, 300);
    repeat (4 * scale) flush_selected_round();
    drain();

    // Flush with a full table and requests waiting behind it
    if (flush_phase != 0) begin
      $display("phase: flush");
      memory_timing(70, 80, 60, 200);
      set_writes(1'b1, 60, 5, MaxBurstBeats, 1'b0, 90);
      repeat (6 * scale) flush_round();
      drain();
    end

    // Reset in the middle of writes
    $display("phase: reset");
    set_writes(1'b1, 50, 5, MaxBurstBeats, 1'b0, 80);
    repeat (4 * scale) reset_round();
    run(2000);
    drain();

    // Slow client data: W must still run without gaps inside a burst
    $display("phase: slow data");
    read_percent = 0;
    memory_timing(100, 100, 4, 8);
    set_writes(1'b1, 60, 0, MaxBurstBeats, 1'b0, 15);
    run(3000 * scale);
    drain();

    // W rate with full bursts
    $display("phase: W rate");
    memory_timing(100, 100, 4, 8);
    set_writes(1'b1, 100, 0, MaxBurstBeats, 1'b1, 100);
    run(500);
    measure(1'b1, 4000, rate);
    $display("W beats per 1000 cycles: %0d", rate);
    if (rate < 900) fail($sformatf("W rate %0d per 1000 cycles, below 900", rate));
    drain();

    // AW rate with single-beat writes
    $display("phase: AW rate");
    set_writes(1'b1, 100, 0, 1, 1'b0, 100);
    run(500);
    measure(1'b0, 2000, rate);
    $display("AWs per 1000 cycles: %0d", rate);
    if (rate < 900) fail($sformatf("AW rate %0d per 1000 cycles, below 900", rate));
    drain();

    finish();
  end

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic finish();
    int error_writes = 0;
    int first_cycle = 0;
    int bytes = 0;
    int skipped = 0;
    int wrong = 0;
    int dropped = 0;

    for (int index = 0; index < NumWriteClients; index++) begin
      error_writes += write_error_cnt[index];
      first_cycle += write_first[index];
      dropped += writes_dropped[index];
      $display("write client %0d: %0d writes made, %0d done, %0d dropped by a flush", index,
               writes_made[index], writes_done[index], writes_dropped[index]);
    end

    // Every byte written against the reference
    foreach (written[address]) begin
      if (uncertain.exists(address)) begin
        skipped++;
      end else if (u_memory.memory_byte(address) !== reference_byte(address)) begin
        if (wrong < 10) begin
          $display("byte %h: memory %h, expected %h", address, u_memory.memory_byte(address),
                   reference_byte(address));
        end
        wrong++;
      end else begin
        bytes++;
      end
    end
    $display("memory: %0d bytes checked, %0d wrong, %0d unknown after resets", bytes, wrong,
             skipped);
    $display("W bursts checked %0d, most writes in flight %0d, interlock held %0d cycles",
             u_w_scoreboard.bursts_checked, max_in_flight, interlock_cycles);
    $display("errors: %0d error writes answered, %0d error cycles", error_writes,
             write_errors_seen);

    if (wrong != 0) fail($sformatf("%0d bytes differ from the reference", wrong));
    if (bytes == 0) fail("no byte was checked");
    if (error_writes != write_errors_seen) begin
      fail($sformatf(
           "%0d error writes answered but %0d error cycles raised", error_writes, write_errors_seen
           ));
    end

    // Each check below needs its case to have happened
    if (max_in_flight != hazard.WriteSlots) begin
      fail($sformatf("at most %0d writes were in flight, not %0d", max_in_flight, hazard.WriteSlots
           ));
    end
    if (error_writes == 0) fail("no error response was answered");
    if (interlock_cycles == 0) fail("no write waited for a pending read");
    if (stops_done == 0) fail("no stop was exercised");
    if (selected_flushes == 0) fail("no flush met writes in the table");
    if (flush_phase == 0 && dropped != 0) fail("a flush after selection dropped a write");
    if (flush_phase != 0 && dropped == 0) fail("no flush dropped a write");
    if (resets_done == 0 || first_cycle == 0) begin
      fail("no request was taken in the first cycle after a reset");
    end

    @(negedge clk);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endmodule
