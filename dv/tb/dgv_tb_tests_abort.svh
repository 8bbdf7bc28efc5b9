// =============================================================================
// dgv_tb_tests_abort.svh  Abort in a tile's last zigzag
// =============================================================================

// Tile-based job of one tile column and two tile rows (64 and 32 rows) with two outer
// iterations. The only scratch writes of the job are the first iteration's exports,
// the south side of the upper tile and the north side of the lower one.
function dgv_tb_job last_zigzag_job();
  dgv_tb_job job = new_job(64, 96, 16, 4);
  job.algorithm  = AlgoTile;
  job.outer      = '{2, 2, 2, 2, 2};
  job.tile_width = '{64, 64, 64, 64, 64};
  return job;
endfunction

// South export of the upper tile: parity 1, whose horizontal region follows that of
// parity 0 because the vertical regions are empty, and direction 0, the first 64
// records of the region (interface, section 6.3)
function void south_export_window(dgv_tb_job job, output longint low, output longint high);
  longint record_bytes = 16 * ((job.disp_range + 8) / 8);
  low  = job.scratch_base + round_up(2 * 64 * record_bytes, 4096);
  high = low + 64 * record_bytes;
endfunction

// ---------------------------------------------------------------------------
// Export write watch
// ---------------------------------------------------------------------------
longint export_writes[$];
int export_watch;

task watch_exports(input int watch);
  int unsigned seen = 0;
  while (export_watch == watch) begin
    @(posedge ctrl.clk);
    if (mem.watch_writes != seen) begin
      export_writes.push_back(ctrl.cycle);
      seen = mem.watch_writes;
    end
  end
endtask

task start_export_watch(dgv_tb_job job);
  longint low;
  longint high;
  south_export_window(job, low, high);
  export_watch++;
  export_writes.delete();
  mem.watch_low    = low;
  mem.watch_high   = high;
  mem.watch_reads  = 0;
  mem.watch_writes = 0;
  fork
    watch_exports(export_watch);
  join_none
endtask

task stop_export_watch();
  export_watch++;
  mem.watch_low  = 0;
  mem.watch_high = 0;
endtask

// ---------------------------------------------------------------------------
// last_zigzag_abort: aborts swept across a tile's last zigzags, a job queued
// ---------------------------------------------------------------------------
// A first run of the job counts the bursts of the upper tile's south export and
// measures the cycles from the second to last of them to the last. Round r aborts a
// copy of the job that many cycles after the copy's own second to last burst, plus
// two steps less r steps, where a step is a quarter of the zigzag period 2L + 5. The
// rounds therefore walk back from just after the last burst across the tile's last
// zigzags. The queued job is discarded by the abort and then runs bit-exact on the
// aborted job's scratch area.
task test_last_zigzag_abort();
  int               rounds = 16;
  int               step;
  int               bursts;
  longint           span;
  longint           target;
  longint           deadline;
  logic      [31:0] value;
  dgv_tb_job        first;
  dgv_tb_job        victim;
  dgv_tb_job        queued;
  dgv_tb_job        ended;
  dgv_tb_job        after;

  first = last_zigzag_job();
  step  = (2 * first.disp_range + 5) / 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("STEP=%d", step));
  enable_interrupts();

  // Calibration run
  place_job(first);
  start_export_watch(first);
  submit_ok(first);
  collect(1);
  stop_export_watch();
  bursts = export_writes.size();
  if (bursts < 2) begin
    fail($sformatf("the upper tile's south export has %0d bursts, too few to measure", bursts));
    return;
  end
  span = export_writes[bursts-1] - export_writes[bursts-2];
  $display(
      "calibration: %0d south export bursts of the upper tile, the last %0d cycles after the one before",
      bursts, span);

  for (int round = 0; round < rounds; round++) begin
    longint offset = span + longint'((2 - round) * step);
    victim = fresh_copy(first);
    victim.expect_status = StatusAborted;
    queued = last_zigzag_job();
    place_job(queued, victim);

    start_export_watch(victim);
    submit_ok(victim);
    submit_ok(queued);
    deadline = ctrl.cycle + pending_bound();
    while (export_writes.size() < bursts - 1 && ctrl.cycle < deadline) @(posedge ctrl.clk);
    if (export_writes.size() < bursts - 1) begin
      fail($sformatf("round %0d: %0d south export bursts", round, export_writes.size()));
      return;
    end
    target = export_writes[bursts-2] + offset;
    if (ctrl.cycle > target)
      fail($sformatf("round %0d: the abort is late for cycle %0d", round, target));
    while (ctrl.cycle < target) @(posedge ctrl.clk);
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    void'(pending.pop_back());
    mem.remove_regions(queued.job_id);
    $display(
        "[cycle %0d] round %0d: abort written %0d cycles after the second to last south export burst, %0d of %0d bursts made",
        ctrl.cycle, round, offset, export_writes.size(), bursts);
    stop_export_watch();

    // The aborted job gets its record, the queued one none
    wait_records(1, ctrl.cycle + pending_bound());
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
    if (!mem.idle()) begin
      fail($sformatf(
           "round %0d: ABORT_DONE with %0d reads and %0d writes outstanding",
           round,
           mem.reads_outstanding(),
           mem.writes_outstanding()
           ));
    end
    read_status(value);
    if (value[8] || value[0] || status_queued(value) != 0 || status_records(value) != 1) begin
      fail($sformatf("round %0d: STATUS %h after ABORT_DONE", round, value));
    end
    take_record(ended);
    reg_expect(RegStatus, 0);
    reg_write(RegIntStatus, 32'hF);

    // The discarded job, bit-exact
    after = fresh_copy(queued);
    submit_ok(after);
    collect(1);
  end
endtask
