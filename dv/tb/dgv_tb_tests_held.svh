// =============================================================================
// dgv_tb_tests_held.svh  Error and abort while both engines hold tiles
// =============================================================================

// Write responses are held from the submit on, so no tile can finish. Once every
// engine has taken two tile commands, each engine holds two unfinished tiles, and
// in a tile-based job of two tiles and two outer iterations the tiles of the second
// iteration wait for their release.
localparam int HeldTilesPerEngine = 2;

// Tile-based job of two tiles and two outer iterations, unless the plusargs say otherwise.
// A job of fewer than four tile commands cannot fill both engines.
function dgv_tb_job held_job();
  dgv_tb_job job = new_job(64, 32, 16, 4);
  job.algorithm  = AlgoTile;
  job.outer      = '{2, 2, 2, 2, 2};
  job.tile_width = '{32, 32, 32, 32, 32};
  apply_plusargs(job);
  return job;
endfunction

function bit engines_hold_tiles(input int unsigned taken_before[NumEngines]);
  foreach (taken_before[engine]) begin
    if (ctrl.tiles_taken[engine] - taken_before[engine] < HeldTilesPerEngine) return 0;
  end
  return 1;
endfunction

// Waits, with every write response held, until each engine has taken its tiles and
// writes (the error write, if asked) are waiting for their responses
task wait_held_tiles(input int unsigned taken_before[NumEngines], input int responses_before,
                     input string what, input bit need_error_write);
  longint deadline = ctrl.cycle + pending_bound();
  bit     held = 0;
  while (!held && ctrl.cycle < deadline) begin
    @(posedge ctrl.clk);
    held = engines_hold_tiles(taken_before) && mem.writes_outstanding() > 0;
    held &= !need_error_write || mem.write_errors_injected > 0;
  end
  $display("[cycle %0d] %s: engine tile commands %0d and %0d, %0d writes held, %0d responses",
           ctrl.cycle, what, ctrl.tiles_taken[0] - taken_before[0],
           ctrl.tiles_taken[1] - taken_before[1], mem.writes_outstanding(),
           mem.write_responses - responses_before);
  if (!engines_hold_tiles(taken_before)) begin
    fail($sformatf("%s: an engine took fewer than two tile commands", what));
  end
  if (mem.writes_outstanding() == 0) fail($sformatf("%s: no write reached the memory", what));
  if (need_error_write && mem.write_errors_injected == 0) begin
    fail($sformatf("%s: no write reached the error window", what));
  end
  if (mem.write_responses != responses_before) begin
    fail($sformatf("%s: a write response was given while held", what));
  end
endtask

// Waits until the error beat of the next read burst has been taken
task wait_read_error(input longint deadline);
  while (mem.read_errors_given == 0 && ctrl.cycle < deadline) @(posedge ctrl.clk);
  if (mem.read_errors_given == 0) begin
    fail("no read error was given while both engines were full");
    return;
  end
  $display("[cycle %0d] read error given with %0d writes held", ctrl.cycle,
           mem.writes_outstanding());
endtask

task expect_irq(input bit level, input string when);
  @(posedge ctrl.clk);
  if (ctrl.irq !== level) fail($sformatf("irq is %b %s", ctrl.irq, when));
endtask

// ---------------------------------------------------------------------------
// held_error: error response with the writes held, with a job queued behind
// ---------------------------------------------------------------------------
// ERR_TARGET picks the first write into the scratch area or the disparity map,
// or the next read burst once both engines are full
task test_held_error();
  string              target = "scratch";
  int                 resp = int'(RespSlverr);
  int unsigned        taken_before            [NumEngines];
  int                 responses_before;
  longint             release_cycle;
  logic        [31:0] value;
  dgv_tb_job          failing;
  dgv_tb_job          queued;
  void'($value$plusargs("ERR_TARGET=%s", target));
  void'($value$plusargs("ERR_RESP=%d", resp));
  reg_write(RegIntEnable, 32'((1 << IntDoneBit) | (1 << IntErrorBit)));

  failing = held_job();
  failing.expect_status = target == "read" ? StatusReadError : StatusWriteError;
  place_job(failing);
  queued = held_job();
  place_job(queued, failing);

  if (target == "scratch") begin
    if (failing.scratch_size == 0) fail("the job has no scratch area to fail in");
    mem.inject_write_error(failing.scratch_base, failing.scratch_base + failing.scratch_size, 0,
                           2'(resp));
  end else if (target == "disp") begin
    mem.inject_write_error(failing.disp_base,
                           failing.disp_base + failing.height * failing.disp_stride, 0, 2'(resp));
  end else if (target != "read") begin
    fail($sformatf("unknown error target %s", target));
  end

  foreach (taken_before[engine]) taken_before[engine] = ctrl.tiles_taken[engine];
  responses_before = mem.write_responses;
  mem.hold_write_responses = 1;
  submit_ok(failing);
  submit_ok(queued);
  if (target == "read") begin
    wait_held_tiles(taken_before, responses_before, "writes held", 0);
    mem.inject_read_error(0, 0, 1, 2'(resp));
    wait_read_error(ctrl.cycle + pending_bound());
  end else begin
    wait_held_tiles(taken_before, responses_before, "error write held", 1);
  end

  read_status(value);
  if (!value[0] || status_queued(value) != 1 || status_records(value) != 0) begin
    fail($sformatf("STATUS %h while the write responses are held", value));
  end
  expect_irq(0, "while the write responses are held");

  repeat (random_range(0, 500)) @(posedge ctrl.clk);
  mem.hold_write_responses = 0;
  release_cycle = ctrl.cycle;
  wait_records(1, ctrl.cycle + pending_bound());
  $display("[cycle %0d] record %0d cycles after the responses were released", ctrl.cycle,
           ctrl.cycle - release_cycle);
  reg_read(RegIntStatus, value);
  if (!value[IntDoneBit] || !value[IntErrorBit]) begin
    fail($sformatf("INT_STATUS %h after a job that ended with an error", value));
  end
  expect_irq(1, "with DONE and ERROR set and enabled");
  collect(1);
  if (mem.read_errors_injected + mem.write_errors_injected != 1) begin
    fail("the error response was never given");
  end

  // The queued job runs normally on the failed job's scratch area
  collect_all();
  reg_expect(RegStatus, 0);
  reg_write(RegIntStatus, 32'hF);
  expect_irq(0, "after every status bit was cleared");
endtask

// ---------------------------------------------------------------------------
// held_abort: abort with held write responses and a job queued
// ---------------------------------------------------------------------------
task test_held_abort();
  int unsigned        taken_before     [NumEngines];
  int                 responses_before;
  int                 code;
  int unsigned        reads;
  int unsigned        writes;
  longint             release_cycle;
  logic        [31:0] value;
  dgv_tb_job          running;
  dgv_tb_job          queued;
  dgv_tb_job          refused;
  dgv_tb_job          ended;
  dgv_tb_job          after;
  reg_write(RegIntEnable, 32'((1 << IntDoneBit) | (1 << IntErrorBit) | (1 << IntAbortDoneBit)));

  running = held_job();
  running.expect_status = StatusAborted;
  place_job(running);
  queued = held_job();
  place_job(queued, running);

  foreach (taken_before[engine]) taken_before[engine] = ctrl.tiles_taken[engine];
  responses_before = mem.write_responses;
  mem.hold_write_responses = 1;
  submit_ok(running);
  submit_ok(queued);
  wait_held_tiles(taken_before, responses_before, "writes held", 0);
  repeat (random_range(0, 1000)) @(posedge ctrl.clk);

  // Abort while no write response can arrive
  reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
  reads  = mem.read_bursts;
  writes = mem.write_bursts;
  void'(pending.pop_back());
  mem.remove_regions(queued.job_id);
  $display("[cycle %0d] abort written, %0d writes held", ctrl.cycle, mem.writes_outstanding());

  // The drain cannot end before the held responses are collected
  read_status(value);
  if (!value[8] || status_queued(value) != 0) begin
    fail($sformatf("STATUS %h during the abort", value));
  end
  refused = held_job();
  place_job(refused);
  submit(refused, int'(ReasonAborting), code);
  mem.remove_regions(refused.job_id);
  expect_reject_bit();
  repeat (random_range(100, 2000)) @(posedge ctrl.clk);
  read_status(value);
  if (!value[8] || status_records(value) != 0) begin
    fail($sformatf("STATUS %h with write responses still held", value));
  end
  reg_expect(RegIntStatus, 0, 32'((1 << IntDoneBit) | (1 << IntAbortDoneBit)));
  expect_irq(0, "while the write responses are held");

  mem.hold_write_responses = 0;
  release_cycle = ctrl.cycle;
  wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
  $display("[cycle %0d] ABORT_DONE %0d cycles after the responses were released", ctrl.cycle,
           ctrl.cycle - release_cycle);
  $display("memory: %0d read and %0d write bursts accepted after the abort",
           mem.read_bursts - reads, mem.write_bursts - writes);
  if (!mem.idle()) begin
    fail($sformatf(
         "ABORT_DONE with %0d reads and %0d writes outstanding",
         mem.reads_outstanding(),
         mem.writes_outstanding()
         ));
  end
  read_status(value);
  if (value[8] || value[0] || status_queued(value) != 0 || status_records(value) != 1) begin
    fail($sformatf("STATUS %h after ABORT_DONE", value));
  end
  reg_expect(RegIntStatus, 32'((1 << IntDoneBit) | (1 << IntErrorBit) | (1 << IntAbortDoneBit)),
             32'hF);
  expect_irq(1, "with DONE, ERROR and ABORT_DONE set and enabled");
  take_record(ended);
  reg_expect(RegStatus, 0);

  // Nothing moves on the bus once the abort has ended
  reads  = mem.read_bursts;
  writes = mem.write_bursts;
  repeat (1000) @(posedge ctrl.clk);
  reg_expect(RegCompId, 0, 32'h8000_0000);
  if (mem.read_bursts != reads || mem.write_bursts != writes || !mem.idle()) begin
    fail("memory traffic after the abort ended");
  end
  reg_write(RegIntStatus, 32'hF);
  expect_irq(0, "after every status bit was cleared");

  // The same job runs normally on the aborted job's scratch area
  after = held_job();
  place_job(after, running);
  submit_ok(after);
  collect_all();
endtask

// ---------------------------------------------------------------------------
// flush_points: jobs ended by an error or an abort at chosen points of a tile
// ---------------------------------------------------------------------------
// Each point is found from the memory traffic of the job:
//   cost     a read of the middle rows of the right image in a tile-based job
//   pyramid  one of the first reads of a hierarchical job, whose coarsest tile is
//            summed by the pyramid unit ahead of every finer one
//   import   a scratch read of a tile-based job without a post-pass, always an import
//   export   a scratch write of the same kind of job, always an export
// Every point is taken with an SLVERR and with an abort, and a job queued behind
// the failed one must run bit-exact.
function dgv_tb_job flush_point_job(input string point);
  dgv_tb_job job = new_job(128, 64, 16, 4);
  job.outer = '{2, 2, 2, 2, 2};
  if (point == "pyramid") begin
    job.algorithm  = AlgoHierarchical;
    job.levels     = 3;
    job.tile_width = '{64, 32, 32, 32, 32};
  end else begin
    job.algorithm  = AlgoTile;
    job.tile_width = '{32, 32, 32, 32, 32};
  end
  return job;
endfunction

function bit flush_point_reached(input string point, input int unsigned reads_before,
                                 input int count);
  case (point)
    "pyramid": return mem.read_bursts - reads_before >= count;
    "export":  return mem.watch_writes > 0;
    default:   return mem.watch_reads > 0;
  endcase
endfunction

task flush_point(input string point, input bit by_abort);
  dgv_tb_job          victim;
  dgv_tb_job          queued;
  dgv_tb_job          ended;
  dgv_tb_job          after;
  longint             low = 0;
  longint             high = 0;
  longint             deadline;
  int                 count = random_range(2, 12);
  int                 injected_before;
  int unsigned        reads_before;
  int unsigned        writes_before;
  logic        [31:0] value;

  victim = flush_point_job(point);
  if (by_abort) victim.expect_status = StatusAborted;
  else if (point == "export") victim.expect_status = StatusWriteError;
  else victim.expect_status = StatusReadError;
  place_job(victim);
  queued            = new_job(96, 48, 16, 4);
  queued.algorithm  = AlgoTile;
  queued.outer      = '{2, 2, 2, 2, 2};
  queued.tile_width = '{48, 48, 48, 48, 48};
  place_job(queued, victim);

  if (point == "cost") begin
    low  = victim.right_base + longint'(victim.height / 2) * victim.img_stride;
    high = low + 2 * victim.img_stride;
  end else if (point != "pyramid") begin
    if (victim.scratch_size == 0) fail("the job has no scratch area");
    low  = victim.scratch_base;
    high = victim.scratch_base + victim.scratch_size;
  end

  // Arm the error, or the window that the abort waits for
  injected_before  = mem.read_errors_injected + mem.write_errors_injected;
  mem.watch_low    = low;
  mem.watch_high   = high;
  mem.watch_reads  = 0;
  mem.watch_writes = 0;
  reads_before     = mem.read_bursts;
  writes_before    = mem.write_bursts;
  if (!by_abort) begin
    if (point == "pyramid") mem.inject_read_error(0, 0, count, RespSlverr);
    else if (point == "export") mem.inject_write_error(low, high, 0, RespSlverr);
    else mem.inject_read_error(low, high, 0, RespSlverr);
  end

  submit_ok(victim);
  submit_ok(queued);

  if (!by_abort) begin
    collect(1);
    if (mem.read_errors_injected + mem.write_errors_injected == injected_before) begin
      fail($sformatf("%s: the error response was never given", point));
    end
    $display("[cycle %0d] %s: error after %0d read and %0d write bursts of the job", ctrl.cycle,
             point, mem.read_bursts - reads_before, mem.write_bursts - writes_before);
    collect(1);
  end else begin
    deadline = ctrl.cycle + pending_bound();
    while (!flush_point_reached(
        point, reads_before, count
    ) && ctrl.cycle < deadline) begin
      @(posedge ctrl.clk);
    end
    if (!flush_point_reached(point, reads_before, count)) begin
      fail($sformatf("%s: the job never reached the point of the abort", point));
    end
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    void'(pending.pop_back());
    mem.remove_regions(queued.job_id);
    $display("[cycle %0d] %s: abort written after %0d read and %0d write bursts of the job",
             ctrl.cycle, point, mem.read_bursts - reads_before, mem.write_bursts - writes_before);

    // The aborted job gets its record, the queued one none
    wait_records(1, ctrl.cycle + pending_bound());
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
    if (!mem.idle()) begin
      fail($sformatf(
           "%s: ABORT_DONE with %0d reads and %0d writes outstanding",
           point,
           mem.reads_outstanding(),
           mem.writes_outstanding()
           ));
    end
    read_status(value);
    if (value[8] || value[0] || status_queued(value) != 0 || status_records(value) != 1) begin
      fail($sformatf("%s: STATUS %h after ABORT_DONE", point, value));
    end
    take_record(ended);
    reg_expect(RegStatus, 0);
    reg_write(RegIntStatus, 32'hF);

    // The discarded job runs normally on the aborted job's scratch area
    after = fresh_copy(queued);
    submit_ok(after);
    collect(1);
  end

  mem.read_error_armed  = 0;
  mem.write_error_armed = 0;
  mem.watch_low         = 0;
  mem.watch_high        = 0;
endtask

task test_flush_points();
  string points[4] = '{"cost", "pyramid", "import", "export"};
  int    rounds = 1;
  void'($value$plusargs("ROUNDS=%d", rounds));
  enable_interrupts();
  for (int round = 0; round < rounds; round++) begin
    foreach (points[i]) begin
      flush_point(points[i], 0);
      flush_point(points[i], 1);
    end
  end
endtask
