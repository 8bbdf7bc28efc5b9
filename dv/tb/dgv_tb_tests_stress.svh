// =============================================================================
// dgv_tb_tests_stress.svh  Port stall and write-response stress sequences
// =============================================================================

// ---------------------------------------------------------------------------
// write_pressure: L = 16, T = 4 behind a write port that rarely accepts
// ---------------------------------------------------------------------------
// At L = 16 and T = 4 the zigzags of a 64-row tile run back to back, so selection
// produces results at its highest rate while AW and W are ready on about one
// cycle in ten and the write responses come late
task test_write_pressure();
  dgv_tb_job job;
  int        ready_percent = 10;
  int        response_latency = 400;
  int        taken_percent;
  void'($value$plusargs("MEM_WREADY=%d", ready_percent));
  void'($value$plusargs("MEM_WR_LAT=%d", response_latency));
  mem.write_ready_percent = ready_percent;
  mem.write_latency = response_latency;
  mem.report_write_settings();
  enable_interrupts();

  job            = new_job(64, 64, 16, 4);
  job.tile_width = '{32, 32, 32, 32, 32};
  job.outer      = '{2, 2, 2, 2, 2};
  apply_plusargs(job);
  place_job(job);
  submit_ok(job);
  collect_all();

  if (mem.write_valid_cycles == 0) begin
    fail("no write data was offered");
    return;
  end
  taken_percent = int'(100 * longint'(mem.write_beats) / longint'(mem.write_valid_cycles));
  $display("memory: %0d write beats taken in %0d cycles with WVALID (%0d %%)", mem.write_beats,
           mem.write_valid_cycles, taken_percent);
  if (taken_percent > 2 * ready_percent) begin
    fail($sformatf(
         "W was taken on %0d %% of its valid cycles, set to %0d %%", taken_percent, ready_percent));
  end
endtask

// ---------------------------------------------------------------------------
// held_exports: tile-based job whose export write responses come thousands of cycles late
// ---------------------------------------------------------------------------
// The job has no post-pass, so every scratch write is a boundary export. Write
// responses return in order, so each held export also holds the writes behind it.
task test_held_exports();
  dgv_tb_job job;
  int        hold_min = 2000;
  int        hold_max = 5000;
  void'($value$plusargs("MEM_HOLD_MIN=%d", hold_min));
  void'($value$plusargs("MEM_HOLD_MAX=%d", hold_max));
  mem.scratch_hold_min = hold_min;
  mem.scratch_hold_max = hold_max;
  mem.report_write_settings();
  enable_interrupts();

  job            = new_job(128, 96, 16, 4);
  job.algorithm  = AlgoTile;
  job.overlap    = 4;
  job.outer      = '{3, 3, 3, 3, 3};
  job.tile_width = '{48, 48, 48, 48, 48};
  apply_plusargs(job);
  if (job.algorithm != AlgoTile || job.has_post_pass()) begin
    fail($sformatf("not a tile-based job without a post-pass: %s", job.describe()));
    return;
  end
  place_job(job);
  submit_ok(job);
  collect_all();

  $display("memory: %0d export write responses held %0d to %0d cycles", mem.responses_held,
           hold_min, hold_max);
  if (mem.responses_held == 0) fail("no export write response was held");
endtask

// ---------------------------------------------------------------------------
// request_mux: tile-based jobs behind read and write ports shut for long stretches
// ---------------------------------------------------------------------------
// While a port is shut, the cost channel and the boundary unit of an engine both
// wait at its read mux, and selection and the boundary exports at its write mux.
// +MUX_READ_MIN and +MUX_WRITE_MIN are the fewest cycles, summed over both engines,
// in which both clients of the mux must have asked.
bit stalling;

task stall_port(input bit on_write, input int shut_max, input int open_max);
  while (stalling) begin
    if (on_write) mem.hold_writes = 1;
    else mem.hold_reads = 1;
    repeat (random_range(shut_max / 4, shut_max)) @(posedge ctrl.clk);
    if (on_write) mem.hold_writes = 0;
    else mem.hold_reads = 0;
    repeat (random_range(1, open_max)) @(posedge ctrl.clk);
  end
  mem.hold_reads  = 0;
  mem.hold_writes = 0;
endtask

task test_request_mux();
  int          count = 2;
  int          read_min = 1;
  int          write_min = 1;
  int          shut_max = 600;
  int          open_max = 80;
  int unsigned both_before    [2 * NumEngines];
  int unsigned grants_before  [2 * NumEngines];
  int unsigned both_sum       [             2];
  void'($value$plusargs("JOBS=%d", count));
  void'($value$plusargs("MUX_READ_MIN=%d", read_min));
  void'($value$plusargs("MUX_WRITE_MIN=%d", write_min));
  void'($value$plusargs("SHUT_MAX=%d", shut_max));
  void'($value$plusargs("OPEN_MAX=%d", open_max));
  enable_interrupts();

  // The shut stretches add to every read, so the watchdog bound counts them as latency
  read_latency_mean += shut_max;
  foreach (both_before[mux]) begin
    both_before[mux]   = ctrl.mux_both[mux];
    grants_before[mux] = ctrl.mux_grants[mux];
  end
  stalling = 1;
  fork
    stall_port(0, shut_max, open_max);
    stall_port(1, shut_max, open_max);
  join_none

  for (int i = 0; i < count; i++) begin
    dgv_tb_job job = new_job(128, 64, 16, 4);
    job.algorithm  = AlgoTile;
    job.outer      = '{3, 3, 3, 3, 3};
    job.tile_width = '{32, 32, 32, 32, 32};
    apply_plusargs(job);
    if (job.algorithm == AlgoBlock) fail("a block-based job makes no boundary traffic");
    place_job(job);
    submit_ok(job);
    collect(1);
  end
  stalling = 0;
  repeat (shut_max + open_max + 1) @(posedge ctrl.clk);

  // Counts of each mux
  both_sum = '{0, 0};
  for (int engine = 0; engine < NumEngines; engine++) begin
    for (int side = 0; side < 2; side++) begin
      int mux = 2 * engine + side;
      int unsigned both = ctrl.mux_both[mux] - both_before[mux];
      $display("engine %0d %s mux: both clients asked in %0d cycles, %0d of them with a grant",
               engine, side == 0 ? "read" : "write", both,
               ctrl.mux_grants[mux] - grants_before[mux]);
      both_sum[side] += both;
      if (ctrl.mux_faults[mux] != 0) begin
        fail($sformatf(
             "engine %0d %s mux: %0d faults",
             engine,
             side == 0 ? "read" : "write",
             ctrl.mux_faults[mux]
             ));
      end
    end
  end
  if (both_sum[0] < read_min) begin
    fail($sformatf(
         "both read clients asked in %0d cycles, at least %0d needed", both_sum[0], read_min));
  end
  if (both_sum[1] < write_min) begin
    fail($sformatf(
         "both write clients asked in %0d cycles, at least %0d needed", both_sum[1], write_min));
  end
endtask
