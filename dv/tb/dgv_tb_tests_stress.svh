// =============================================================================
// dgv_tb_tests_stress.svh  Write-port and write-response stress sequences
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
