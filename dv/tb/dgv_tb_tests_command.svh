// =============================================================================
// dgv_tb_tests_command.svh  Error and abort with a tile command held back
// =============================================================================

// Tile-based job of three tiles and two outer iterations. With every write response
// held no tile finishes, so the engines take four tile commands, and the second
// iteration's middle tile is then ready with no engine free to take it.
function dgv_tb_job held_command_job();
  dgv_tb_job job = new_job(96, 32, 16, 4);
  job.algorithm  = AlgoTile;
  job.outer      = '{2, 2, 2, 2, 2};
  job.tile_width = '{32, 32, 32, 32, 32};
  apply_plusargs(job);
  return job;
endfunction

// Tile commands of a whole job
function int job_tile_commands(dgv_tb_job job);
  int total = 0;
  int first = job.finest_level();
  for (int level = first; level < first + job.job_levels(); level++) begin
    int columns = tile_count(job.level_width(level), job.tile_width[level], job.overlap);
    int rows = tile_count(job.level_height(level), TileHeight[level], job.overlap);
    total += (job.algorithm == AlgoBlock ? 1 : job.outer[level]) * columns * rows;
  end
  return total;
endfunction

function int unsigned tiles_taken_total();
  int unsigned total = 0;
  for (int engine = 0; engine < NumEngines; engine++) total += ctrl.tiles_taken[engine];
  return total;
endfunction

function int unsigned waiting_total();
  int unsigned total = 0;
  for (int engine = 0; engine < NumEngines; engine++) total += ctrl.waiting_cycles[engine];
  return total;
endfunction

function int unsigned withdrawn_total();
  int unsigned total = 0;
  for (int engine = 0; engine < NumEngines; engine++) total += ctrl.withdrawn[engine];
  return total;
endfunction

// Fails when an engine took a tile command since the count given
function void expect_no_tile(input int unsigned taken, input string when);
  if (tiles_taken_total() != taken) begin
    fail($sformatf("%0d tile commands of the ended job taken %s", tiles_taken_total() - taken, when
         ));
  end
endfunction

// ---------------------------------------------------------------------------
// held_command: error or abort while the scheduler holds a tile command
// ---------------------------------------------------------------------------
// +EVENT=abort writes CTRL.ABORT, +EVENT=write_error lets the held SLVERR response
// of the job's first scratch write through alone. Every other write response stays
// held for 100 to 2000 cycles more, so the engines stay full until the flush.
task test_held_command();
  string              event_kind = "abort";
  bit                 by_abort;
  int                 commands;
  int unsigned        taken_before         [NumEngines];
  int unsigned        taken_at_event;
  int unsigned        taken_since;
  int unsigned        waiting_full;
  int unsigned        held_full;
  int unsigned        withdrawn_before;
  int                 responses_before;
  int                 code;
  int unsigned        reads;
  int unsigned        writes;
  longint             full_cycle;
  longint             event_cycle;
  longint             release_cycle;
  longint             deadline;
  logic        [31:0] value;
  dgv_tb_job          failing;
  dgv_tb_job          queued;
  dgv_tb_job          ended;
  dgv_tb_job          after;
  dgv_tb_job          refused;
  void'($value$plusargs("EVENT=%s", event_kind));
  by_abort = event_kind == "abort";
  if (!by_abort && event_kind != "write_error") begin
    fail($sformatf("unknown event %s", event_kind));
    return;
  end
  reg_write(RegIntEnable, 32'((1 << IntDoneBit) | (1 << IntErrorBit) | (1 << IntAbortDoneBit)));

  failing = held_command_job();
  failing.expect_status = by_abort ? StatusAborted : StatusWriteError;
  place_job(failing);
  queued = held_command_job();
  place_job(queued, failing);
  commands = job_tile_commands(failing);
  if (commands <= NumEngines * HeldTilesPerEngine) begin
    fail($sformatf("a job of %0d tile commands leaves none to hold", commands));
    return;
  end
  if (!by_abort) begin
    if (failing.scratch_size == 0) fail("the job has no scratch area to fail in");
    mem.inject_write_error(failing.scratch_base, failing.scratch_base + failing.scratch_size, 0,
                           RespSlverr);
  end

  // Both engines full and the next command ready
  foreach (taken_before[engine]) taken_before[engine] = ctrl.tiles_taken[engine];
  responses_before = mem.write_responses;
  mem.hold_write_responses = 1;
  submit_ok(failing);
  submit_ok(queued);
  wait_held_tiles(taken_before, responses_before, "writes held", !by_abort);
  full_cycle   = ctrl.cycle;
  held_full    = ctrl.held_cycles;
  waiting_full = waiting_total();
  repeat (random_range(20, 1000)) @(posedge ctrl.clk);
  foreach (taken_before[engine]) begin
    if (ctrl.tiles_taken[engine] - taken_before[engine] != HeldTilesPerEngine) begin
      fail($sformatf(
           "engine %0d took %0d tile commands with no tile finished",
           engine,
           ctrl.tiles_taken[engine] - taken_before[engine]
           ));
    end
  end
  $display("[cycle %0d] in the last %0d cycles a tile was ready with no engine room in %0d, and a",
           ctrl.cycle, ctrl.cycle - full_cycle, ctrl.held_cycles - held_full);
  $display("  tile command was offered and not taken in %0d", waiting_total() - waiting_full);
  if (!ctrl.tile_held) fail("no tile is ready for a full engine at the event");

  // The event
  taken_at_event   = tiles_taken_total();
  withdrawn_before = withdrawn_total();
  event_cycle      = ctrl.cycle;
  if (by_abort) begin
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    void'(pending.pop_back());
    mem.remove_regions(queued.job_id);
    $display("[cycle %0d] abort written, %0d writes held", ctrl.cycle, mem.writes_outstanding());
  end else begin
    if (mem.oldest_write_resp() == RespOkay) fail("the oldest held write is not the error write");
    mem.responses_passing = 1;
    deadline = ctrl.cycle + pending_bound();
    while (mem.write_responses == responses_before && ctrl.cycle < deadline) begin
      @(posedge ctrl.clk);
    end
    $display("[cycle %0d] error response given, %0d writes held", ctrl.cycle,
             mem.writes_outstanding());
  end

  // The drain cannot end while responses are held
  repeat (random_range(100, 2000)) @(posedge ctrl.clk);
  expect_no_tile(taken_at_event, "with the write responses held");
  read_status(value);
  if (by_abort) begin
    if (!value[8] || status_queued(value) != 0 || status_records(value) != 0) begin
      fail($sformatf("STATUS %h during the abort", value));
    end
    refused = held_command_job();
    place_job(refused);
    submit(refused, int'(ReasonAborting), code);
    mem.remove_regions(refused.job_id);
    expect_reject_bit();
    reg_expect(RegIntStatus, 0, 32'((1 << IntDoneBit) | (1 << IntAbortDoneBit)));
  end else if (!value[0] || status_queued(value) != 1 || status_records(value) != 0) begin
    fail($sformatf("STATUS %h while the write responses are held", value));
  end
  expect_irq(0, "while the write responses are held");
  $display("[cycle %0d] %0d offered tile commands withdrawn since the event", ctrl.cycle,
           withdrawn_total() - withdrawn_before);
  mem.hold_write_responses = 0;
  mem.responses_passing    = 0;
  release_cycle            = ctrl.cycle;

  if (by_abort) begin
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
    $display(
        "[cycle %0d] ABORT_DONE %0d cycles after the abort, %0d after the responses were released",
        ctrl.cycle, ctrl.cycle - event_cycle, ctrl.cycle - release_cycle);
    if (!mem.idle()) fail("ABORT_DONE with transactions outstanding");
    read_status(value);
    if (value[8] || value[0] || status_queued(value) != 0 || status_records(value) != 1) begin
      fail($sformatf("STATUS %h after ABORT_DONE", value));
    end
    reg_expect(RegIntStatus, 32'((1 << IntDoneBit) | (1 << IntErrorBit) | (1 << IntAbortDoneBit)),
               32'hF);
    expect_irq(1, "with DONE, ERROR and ABORT_DONE set and enabled");
    take_record(ended);

    // Nothing moves once the abort has ended
    reads  = mem.read_bursts;
    writes = mem.write_bursts;
    repeat (1000) @(posedge ctrl.clk);
    expect_no_tile(taken_at_event, "after the abort");
    if (mem.read_bursts != reads || mem.write_bursts != writes) begin
      fail("memory traffic after the abort ended");
    end
    reg_write(RegIntStatus, 32'hF);
    expect_irq(0, "after every status bit was cleared");

    // The discarded job, bit-exact on the aborted job's scratch area
    after = fresh_copy(queued);
    taken_at_event = tiles_taken_total();
    submit_ok(after);
    collect(1);
    queued = after;
  end else begin
    wait_records(1, ctrl.cycle + pending_bound());
    $display("[cycle %0d] record %0d cycles after the responses were released", ctrl.cycle,
             ctrl.cycle - release_cycle);
    reg_expect(RegIntStatus, 32'((1 << IntDoneBit) | (1 << IntErrorBit)),
               32'((1 << IntDoneBit) | (1 << IntErrorBit)));
    expect_irq(1, "with DONE and ERROR set and enabled");
    collect(2);
  end

  // Every tile command since the event belongs to the job that ran afterwards
  taken_since = tiles_taken_total() - taken_at_event;
  commands    = job_tile_commands(queued);
  if (taken_since != commands) begin
    fail($sformatf(
         "%0d tile commands taken since the event, the job after it has %0d", taken_since, commands
         ));
  end
  $display("%0d tile commands taken since the event, all of the job after it", taken_since);
  reg_expect(RegStatus, 0);
  reg_write(RegIntStatus, 32'hF);
  expect_irq(0, "after every status bit was cleared");
endtask
