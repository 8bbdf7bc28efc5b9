// =============================================================================
// tb_rdma.sv
// Unit testbench of the read DMA
// =============================================================================

// The write DMA runs beside the read DMA on one memory model, so that the
// boundary-read hazard is exercised with real writes in flight.
module tb_rdma;
  import dgv_pkg::*;
  import tb_dma_pkg::*;

  localparam int NumReadClients = 3;
  localparam int NumWriteClients = 1;
  localparam int WatchdogCycles = 2_000_000;
  localparam int DrainCycles = 20_000;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     read_errors_seen;
  int     hazard_hold_cycles;
  int     hazard_reads;
  int     isolation_rounds;
  int     entry_races;
  int     stops_done;
  int     flushes_done;
  int     resets_done;
  int     scale;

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
  dgv_rd_if #(.TagWidth(8)) read_port[NumReadClients] ();
  dgv_wr_if #(.TagWidth(8)) write_port[NumWriteClients] ();
  dgv_axi_if axi ();
  dgv_dma_ctrl_if read_ctrl ();
  dgv_dma_ctrl_if write_ctrl ();
  dgv_hazard_if hazard ();

  dgv_rdma #(
      .NumClients(NumReadClients)
  ) u_rdma (
      .clk   (clk),
      .rst_n (rst_n),
      .client(read_port),
      .axi   (axi),
      .ctrl  (read_ctrl),
      .hazard(hazard)
  );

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

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------
  bit read_enable     [NumReadClients];
  int read_percent    [NumReadClients];
  int read_error_pct  [NumReadClients];
  int read_max_beats  [NumReadClients];
  bit read_full       [NumReadClients];
  int reads_taken     [NumReadClients];
  int reads_done      [NumReadClients];
  int read_error_beats[NumReadClients];
  int read_first_cycle[NumReadClients];
  int reads_open      [NumReadClients];
  int reads_dropped   [NumReadClients];

  for (genvar index = 0; index < NumReadClients; index++) begin : g_read
    tb_rd_client #(
        .Index(index)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (read_port[index])
    );

    initial begin
      forever begin
        @(negedge clk);
        u_client.enable          = read_enable[index];
        u_client.request_percent = read_percent[index];
        u_client.error_percent   = read_error_pct[index];
        u_client.max_beats       = read_max_beats[index];
        u_client.full_bursts     = read_full[index];
        u_client.flushes         = flushes_done;
        reads_taken[index]       = u_client.requests_taken;
        reads_done[index]        = u_client.requests_done;
        read_error_beats[index]  = u_client.error_beats;
        read_first_cycle[index]  = u_client.first_cycle_requests;
        reads_dropped[index]     = u_client.requests_dropped;
        reads_open[index]        = u_client.in_flight() + int'(read_port[index].req_valid);
      end
    end
  end

  tb_wr_client #(
      .Index(0)
  ) u_writer (
      .clk  (clk),
      .rst_n(rst_n),
      .port (write_port[0])
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (read_ctrl.error) read_errors_seen++;
        if (u_rdma.head_hold != '0) hazard_hold_cycles++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  int failures = 0;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  task automatic set_reads(bit enable, int percent, int error_percent, int max_beats);
    for (int index = 0; index < NumReadClients; index++) begin
      read_enable[index]    = enable;
      read_percent[index]   = percent;
      read_error_pct[index] = error_percent;
      read_max_beats[index] = max_beats;
      read_full[index]      = 1'b0;
    end
  endtask

  task automatic memory_timing(int ready_percent, int valid_percent, int latency_min,
                               int latency_max);
    u_memory.ar_ready_percent  = ready_percent;
    u_memory.aw_ready_percent  = ready_percent;
    u_memory.w_ready_percent   = ready_percent;
    u_memory.r_valid_percent   = valid_percent;
    u_memory.b_valid_percent   = valid_percent;
    u_memory.read_latency_min  = latency_min;
    u_memory.read_latency_max  = latency_max;
    u_memory.write_latency_min = latency_min;
    u_memory.write_latency_max = latency_max;
  endtask

  function automatic int open_reads();
    int total = 0;
    for (int index = 0; index < NumReadClients; index++) total += reads_open[index];
    return total;
  endfunction

  // Random traffic off, then wait for every read and write to finish
  task automatic drain();
    int waited = 0;
    set_reads(1'b0, 0, 0, MaxBurstBeats);
    u_writer.enable = 1'b0;
    repeat (4) @(posedge clk);
    while ((open_reads() != 0 || u_writer.writes_open() != 0 || !read_ctrl.idle
            || !write_ctrl.idle) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) begin
      $fatal(1, "traffic did not drain: %0d reads and %0d writes open", open_reads(),
             u_writer.writes_open());
    end
    repeat (4) @(posedge clk);
  endtask

  // Writes in the hazard region, then reads over them while they are in flight
  task automatic hazard_round();
    addr_t write_address[$];
    int    write_beats  [$];
    int    writes;
    int    aw_seen;
    int    waited;
    addr_t address;
    int    beats;
    int    offset;

    writes = $urandom_range(3, 1);
    for (int index = 0; index < writes; index++) begin
      random_request(HazardBase + addr_t'(index * 'h1000), 'h1000, MaxBurstBeats, address, beats);
      write_address.push_back(address);
      write_beats.push_back(beats);
      u_writer.directed_address.push_back(address);
      u_writer.directed_beats.push_back(beats);
    end

    // Wait until every write has its AW taken
    aw_seen = 0;
    waited  = 0;
    while (aw_seen < writes && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
      if (axi.awvalid && axi.awready) aw_seen++;
    end
    if (aw_seen < writes) $fatal(1, "hazard writes never reached AW");

    // Reads that overlap each write somewhere
    foreach (write_address[index]) begin
      offset  = $urandom_range(write_beats[index] - 1);
      address = write_address[index] + addr_t'(offset * BeatBytes);
      if ($urandom_range(1) == 1 && address[11:4] >= 8'd3) address = address - 'h30;
      beats = $urandom_range(MaxBurstBeats, 1);
      if (int'(address[11:0]) + beats * BeatBytes > PageBytes) begin
        beats = (PageBytes - int'(address[11:0])) / BeatBytes;
      end
      g_read[0].u_client.directed_address.push_back(address);
      g_read[0].u_client.directed_beats.push_back(beats);
      hazard_reads++;
    end

    // The next round may write the same bytes, so these reads finish first
    waited = 0;
    while ((reads_open[0] != 0 || g_read[0].u_client.directed_address.size() != 0
            || u_writer.writes_open() != 0) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "hazard reads did not finish");
  endtask

  // A boundary read of client 0 held behind a write whose B response comes
  // thousands of cycles late, with image reads of client 1 queued behind it.
  // The image reads must finish while the hold lasts, and the held read must
  // issue only after the B response.
  task automatic isolation_round();
    addr_t  write_address;
    int     write_beats;
    addr_t  held_address;
    int     held_beats;
    addr_t  address;
    int     beats;
    int     waited;
    int     image_reads;
    longint b_cycle;
    longint held_cycle;
    longint images_done_cycle;

    u_memory.write_latency_min = 2000;
    u_memory.write_latency_max = 4000;
    random_request(HazardBase, 'h1000, MaxBurstBeats, write_address, write_beats);
    u_writer.directed_address.push_back(write_address);
    u_writer.directed_beats.push_back(write_beats);

    // The read starts inside the write
    held_address = write_address + addr_t'($urandom_range(write_beats - 1) * BeatBytes);
    held_beats   = $urandom_range(MaxBurstBeats, 1);
    if (int'(held_address[11:0]) + held_beats * BeatBytes > PageBytes) begin
      held_beats = (PageBytes - int'(held_address[11:0])) / BeatBytes;
    end

    // Once the write has its AW taken, the read goes in and is held
    waited = 0;
    while (!(axi.awvalid && axi.awready) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "isolation write never reached AW");
    g_read[0].u_client.directed_address.push_back(held_address);
    g_read[0].u_client.directed_beats.push_back(held_beats);
    waited = 0;
    while (!u_rdma.head_hold[0] && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "isolation read was never held");

    image_reads = $urandom_range(24, 8);
    for (int index = 0; index < image_reads; index++) begin
      random_request(ReadBase, ReadSize, MaxBurstBeats, address, beats);
      g_read[1].u_client.directed_address.push_back(address);
      g_read[1].u_client.directed_beats.push_back(beats);
    end

    // Watch the B response, the held read's AR and the image reads
    b_cycle           = 0;
    held_cycle        = 0;
    images_done_cycle = 0;
    waited            = 0;
    while ((held_cycle == 0 || reads_open[0] != 0) && waited < 4 * DrainCycles) begin
      @(posedge clk);
      waited++;
      if (axi.bvalid && axi.bready && b_cycle == 0) b_cycle = cycle;
      if (axi.arvalid && axi.arready && axi.araddr == held_address) held_cycle = cycle;
      if (images_done_cycle == 0 && reads_open[1] == 0
          && g_read[1].u_client.directed_address.size() == 0) begin
        images_done_cycle = cycle;
      end
    end
    if (waited == 4 * DrainCycles) $fatal(1, "isolation round did not finish");

    if (images_done_cycle == 0) begin
      fail($sformatf(
           "%0d image reads of client 1 still open when the held read finished", image_reads));
    end else if (b_cycle != 0 && images_done_cycle > b_cycle) begin
      fail($sformatf(
           "%0d image reads of client 1 done in cycle %0d, after the B in cycle %0d",
           image_reads,
           images_done_cycle,
           b_cycle
           ));
    end
    if (b_cycle == 0 || held_cycle <= b_cycle) begin
      fail($sformatf(
           "held read at %h issued in cycle %0d, B response of its write in cycle %0d",
           held_address,
           held_cycle,
           b_cycle
           ));
    end
    isolation_rounds++;
    drain();
  endtask

  // A read that reaches its head register in the cycle that the write it
  // overlaps enters the write DMA's table. Stop keeps the read on its port
  // until the write DMA selects the write, and is dropped in that cycle.
  task automatic entry_race_round();
    addr_t  write_address;
    int     write_beats;
    addr_t  read_address;
    int     read_beats;
    int     waited;
    longint b_cycle;
    longint read_cycle;

    random_request(HazardBase, 'h1000, MaxBurstBeats, write_address, write_beats);
    read_address = write_address + addr_t'($urandom_range(write_beats - 1) * BeatBytes);
    read_beats   = $urandom_range(MaxBurstBeats, 1);
    if (int'(read_address[11:0]) + read_beats * BeatBytes > PageBytes) begin
      read_beats = (PageBytes - int'(read_address[11:0])) / BeatBytes;
    end

    @(negedge clk);
    read_ctrl.stop = 1'b1;
    g_read[0].u_client.directed_address.push_back(read_address);
    g_read[0].u_client.directed_beats.push_back(read_beats);
    repeat (2) @(posedge clk);
    u_writer.directed_address.push_back(write_address);
    u_writer.directed_beats.push_back(write_beats);

    // Release the read in the cycle of the write's selection
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!u_wdma.select && waited < DrainCycles);
    if (waited == DrainCycles) $fatal(1, "entry race write never selected");
    if (!read_port[0].req_valid) $fatal(1, "entry race read not on its port");
    read_ctrl.stop = 1'b0;
    @(negedge clk);
    if (!u_rdma.head_hold[0]) begin
      fail($sformatf("read at %h loaded with the entry of its write but not held", read_address));
    end else begin
      entry_races++;
    end

    // The read goes out only after the write's B response
    b_cycle    = 0;
    read_cycle = 0;
    waited     = 0;
    while ((read_cycle == 0 || reads_open[0] != 0 || u_writer.writes_open() != 0)
           && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
      if (axi.bvalid && axi.bready && b_cycle == 0) b_cycle = cycle;
      if (axi.arvalid && axi.arready && axi.araddr == read_address) read_cycle = cycle;
    end
    if (waited == DrainCycles) $fatal(1, "entry race round did not finish");
    if (b_cycle == 0 || read_cycle <= b_cycle) begin
      fail($sformatf(
           "read at %h issued in cycle %0d, B response of its write in cycle %0d",
           read_address,
           read_cycle,
           b_cycle
           ));
    end
  endtask

  // Stop in the middle of traffic; everything issued must come back
  task automatic stop_round();
    int waited = 0;
    repeat ($urandom_range(300, 20)) @(posedge clk);
    read_ctrl.stop  <= 1'b1;
    write_ctrl.stop <= 1'b1;
    repeat (3) @(posedge clk);
    while (!(read_ctrl.idle && write_ctrl.idle) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "no idle after stop");
    @(negedge clk);
    if (u_memory.reads_outstanding != 0 || u_memory.writes_outstanding != 0) begin
      fail($sformatf(
           "idle with %0d reads and %0d writes still at the memory",
           u_memory.reads_outstanding,
           u_memory.writes_outstanding
           ));
    end
    repeat ($urandom_range(50)) @(posedge clk);
    if (axi.arvalid || axi.awvalid) fail("AR or AW raised while stopped and idle");
    read_ctrl.stop  <= 1'b0;
    write_ctrl.stop <= 1'b0;
    stops_done++;
  endtask

  // Flush of the read DMA in the middle of traffic. Reads taken but not yet
  // issued are dropped, and every issued burst still comes back; the clients
  // then drop the reads that got no beat.
  task automatic flush_round();
    int waited = 0;
    repeat ($urandom_range(300, 20)) @(posedge clk);
    read_ctrl.stop  <= 1'b1;
    read_ctrl.flush <= 1'b1;
    write_ctrl.stop <= 1'b1;
    repeat (3) @(posedge clk);
    while (!(read_ctrl.idle && write_ctrl.idle) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DrainCycles) $fatal(1, "no idle after flush");
    @(negedge clk);
    if (u_memory.reads_outstanding != 0) begin
      fail($sformatf("idle with %0d reads still at the memory", u_memory.reads_outstanding));
    end
    flushes_done++;
    repeat (3) @(posedge clk);
    read_ctrl.flush <= 1'b0;
    repeat ($urandom_range(20)) @(posedge clk);
    read_ctrl.stop  <= 1'b0;
    write_ctrl.stop <= 1'b0;
  endtask

  // Reset in the middle of traffic; clients present requests at once after it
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

  // Sustained rate over a window; returns events per 1000 cycles
  task automatic measure(input bit reads, input int cycles, output int per_mille);
    int events = 0;
    for (int count = 0; count < cycles; count++) begin
      @(posedge clk);
      if (reads && axi.rvalid && axi.rready) events++;
      if (!reads && axi.arvalid && axi.arready) events++;
    end
    per_mille = events * 1000 / cycles;
  endtask

  initial begin
    int rate;

    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    cycle              = 0;
    read_errors_seen   = 0;
    hazard_hold_cycles = 0;
    hazard_reads       = 0;
    isolation_rounds   = 0;
    entry_races        = 0;
    stops_done         = 0;
    flushes_done       = 0;
    resets_done        = 0;
    read_ctrl.stop     = 1'b0;
    write_ctrl.stop    = 1'b0;
    read_ctrl.flush    = 1'b0;
    write_ctrl.flush   = 1'b0;
    set_reads(1'b1, 60, 5, MaxBurstBeats);
    u_writer.region_base = HazardBase;
    u_writer.region_size = HazardSize;
    memory_timing(70, 80, 1, 60);

    // Reset with traffic waiting on the client ports
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random reads with backpressure, out-of-order returns and errors
    $display("phase: random reads");
    run(6000 * scale);
    drain();

    // Long latency: every slot in use
    $display("phase: long latency");
    memory_timing(100, 100, 150, 300);
    set_reads(1'b1, 100, 0, MaxBurstBeats);
    run(3000 * scale);
    drain();

    // Boundary-read hazard beside random traffic on the other clients
    $display("phase: hazard");
    memory_timing(70, 80, 1, 40);
    u_memory.write_latency_min = 60;
    u_memory.write_latency_max = 200;
    set_reads(1'b1, 40, 5, MaxBurstBeats);
    read_enable[0] = 1'b0;
    repeat (30 * scale) hazard_round();
    drain();

    // A held boundary read beside another client's image reads
    $display("phase: hold isolation");
    memory_timing(100, 100, 1, 40);
    set_reads(1'b0, 0, 0, MaxBurstBeats);
    repeat (4 * scale) isolation_round();

    // A write entering the table in the cycle its read is loaded
    $display("phase: entry race");
    memory_timing(100, 100, 1, 40);
    u_memory.write_latency_min = 20;
    u_memory.write_latency_max = 80;
    repeat (4 * scale) entry_race_round();
    drain();

    // Stop and idle
    $display("phase: stop");
    memory_timing(60, 70, 1, 80);
    set_reads(1'b1, 60, 5, MaxBurstBeats);
    repeat (8 * scale) stop_round();
    drain();

    // Flush with every slot in use, so that taken reads wait for AR
    $display("phase: flush");
    memory_timing(80, 90, 100, 250);
    set_reads(1'b1, 80, 5, MaxBurstBeats);
    repeat (6 * scale) flush_round();
    memory_timing(60, 70, 1, 80);
    drain();

    // Reset in the middle of reads and writes
    $display("phase: reset");
    set_reads(1'b1, 60, 5, MaxBurstBeats);
    u_writer.enable = 1'b1;
    repeat (4 * scale) reset_round();
    run(2000);
    drain();

    // Read data rate at the design point of 200 cycles latency
    $display("phase: read data rate");
    // The memory returns bursts whole here, as a memory at that latency does
    memory_timing(100, 100, 200, 200);
    u_memory.interleave = 1'b0;
    set_reads(1'b1, 100, 0, MaxBurstBeats);
    read_full = '{default: 1'b1};
    run(1000);
    measure(1'b1, 4000, rate);
    $display("R beats per 1000 cycles at 200 cycles latency: %0d", rate);
    if (rate < 950) fail($sformatf("read data rate %0d per 1000 cycles, below 950", rate));
    drain();
    u_memory.interleave = 1'b1;

    // AR rate with single-beat reads
    $display("phase: AR rate");
    memory_timing(100, 100, 2, 2);
    set_reads(1'b1, 100, 0, 1);
    run(200);
    measure(1'b0, 2000, rate);
    $display("ARs per 1000 cycles: %0d", rate);
    if (rate < 900) fail($sformatf("AR rate %0d per 1000 cycles, below 900", rate));
    drain();

    // One client alone issues in every cycle only if its head is refilled in
    // the cycle it issues
    $display("phase: AR rate of one client");
    memory_timing(100, 100, 2, 2);
    set_reads(1'b0, 0, 0, 1);
    read_enable[0]  = 1'b1;
    read_percent[0] = 100;
    run(200);
    measure(1'b0, 2000, rate);
    $display("ARs of one client per 1000 cycles: %0d", rate);
    if (rate < 950) fail($sformatf("AR rate of one client %0d per 1000 cycles, below 950", rate));
    drain();

    finish();
  end

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic finish();
    int error_beats = 0;
    int first_cycle = 0;
    int dropped = 0;
    for (int index = 0; index < NumReadClients; index++) begin
      error_beats += read_error_beats[index];
      first_cycle += read_first_cycle[index];
      dropped += reads_dropped[index];
      $display("read client %0d: %0d requests, %0d done, %0d dropped by a flush", index,
               reads_taken[index], reads_done[index], reads_dropped[index]);
    end
    $display(
        "memory: %0d ARs, %0d R beats, most reads outstanding %0d, %0d reordered, %0d interleaved",
        u_memory.ar_accepted, u_memory.r_beats, u_memory.max_reads_outstanding,
        u_memory.reordered_bursts, u_memory.interleaved_beats);
    $display("errors: %0d beats delivered from error windows, %0d error cycles", error_beats,
             read_errors_seen);
    $display("hazard: %0d reads over writes in flight, held for %0d cycles, %0d isolation rounds",
             hazard_reads, hazard_hold_cycles, isolation_rounds);
    $display("entry races: %0d reads held in the cycle after their write entered the table",
             entry_races);
    $display("writes: %0d made, %0d done; W bursts checked %0d", u_writer.writes_made,
             u_writer.writes_done, u_w_scoreboard.bursts_checked);

    if (error_beats != read_errors_seen) begin
      fail($sformatf(
           "%0d error beats delivered but %0d error cycles raised", error_beats, read_errors_seen));
    end

    // Each check below needs its case to have happened
    if (u_memory.max_reads_outstanding != MaxReadsInFlight) begin
      fail($sformatf(
           "at most %0d reads were outstanding, not %0d",
           u_memory.max_reads_outstanding,
           MaxReadsInFlight
           ));
    end
    if (u_memory.reordered_bursts == 0) fail("no burst came back out of order");
    if (u_memory.interleaved_beats == 0) fail("no bursts were interleaved");
    if (error_beats == 0) fail("no error response was delivered");
    if (hazard_hold_cycles == 0) fail("no read was held by the hazard check");
    if (isolation_rounds == 0) fail("no image reads passed a held read");
    if (entry_races == 0) fail("no read met its write's table entry in its first cycle");
    if (stops_done == 0) fail("no stop was exercised");
    if (flushes_done == 0 || dropped == 0) fail("no flush dropped a read");
    if (resets_done == 0 || first_cycle == 0) begin
      fail("no request was taken in the first cycle after a reset");
    end
    if (u_w_scoreboard.bursts_checked == 0) fail("no write was checked");

    @(negedge clk);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endmodule
