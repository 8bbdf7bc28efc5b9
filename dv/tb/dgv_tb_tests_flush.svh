// =============================================================================
// dgv_tb_tests_flush.svh  Error, abort and reset at a tile's edges
// =============================================================================

// 64x32 job of two tiles, one for each engine. The hierarchical job runs two
// levels with TW = 32 and 16, and the tile-based and hierarchical ones two outer
// iterations.
function dgv_tb_job two_tile_job(input int algorithm = AlgoBlock);
  dgv_tb_job job = new_job(64, 32, 16, 4);
  job.algorithm  = algorithm;
  job.tile_width = '{32, 32, 32, 32, 32};
  if (algorithm != AlgoBlock) job.outer = '{2, 2, 2, 2, 2};
  if (algorithm == AlgoHierarchical) begin
    job.levels     = 2;
    job.tile_width = '{32, 16, 16, 16, 16};
  end
  return job;
endfunction

// Tile-based 64x40 job, TW = 32, OV = 2, K = 2
function dgv_tb_job export_reset_job();
  dgv_tb_job job = new_job(64, 40, 16, 4);
  job.algorithm  = AlgoTile;
  job.outer      = '{2, 2, 2, 2, 2};
  job.tile_width = '{32, 32, 32, 32, 32};
  job.overlap    = 2;
  return job;
endfunction

// Every burst and response after the same fixed latency, always ready and valid
// and in order, so that one job runs to the same cycle every time
task fixed_memory(input int latency);
  void'($value$plusargs("MEM_LAT=%d", latency));
  wait_memory_idle(2000);
  mem.read_latency          = latency;
  mem.write_latency         = latency;
  mem.scratch_write_latency = latency;
  mem.ready_percent         = 100;
  mem.write_ready_percent   = 100;
  mem.valid_percent         = 100;
  mem.interleave            = 0;
  mem.fixed_latency         = 1;
  mem.in_order              = 1;
  driver.max_gap            = 0;
  read_latency_mean         = latency;
  $display("memory: fixed latency %0d on R and B, in order, AR, AW, W ready and R, B valid always",
           latency);
endtask

// SUBMIT with no gap on the register bus, returning in the cycle of its write
// response. REJECT_CODE is left for the caller to read, so that an event can
// follow the response at once.
task submit_timed(dgv_tb_job job, output longint response_cycle);
  job.pack();
  if (dgv_dpi_check_desc(job.regs) != 0) begin
    fail($sformatf("model rejects a legal descriptor: %s", job.describe()));
  end
  write_descriptor(job);
  job.submit_cycle = ctrl.cycle;
  driver.fast_next = 1;
  reg_write(RegCtrl, 32'(1 << CtrlSubmitBit));
  response_cycle = ctrl.cycle;
  pending.push_back(job);
  $display("[cycle %0d] submitted %s", ctrl.cycle, job.describe());
endtask

task write_abort();
  driver.fast_next = 1;
  reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
endtask

// Waits for ABORT_DONE and takes the record of the job that was running. A job
// that ended before the abort keeps status OK when finish_allowed is set, and is
// then checked bit-exact. A job still queued at the abort gets no record.
task end_abort(input string label, input bit finish_allowed);
  logic      [31:0] value;
  dgv_tb_job        ended;
  wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
  if (!mem.idle()) begin
    fail($sformatf(
         "%s: ABORT_DONE with %0d reads and %0d writes outstanding",
         label,
         mem.reads_outstanding(),
         mem.writes_outstanding()
         ));
  end
  read_status(value);
  if (value[8] || value[0] || status_queued(value) != 0 || status_records(value) > 1) begin
    fail($sformatf("%s: STATUS %h after ABORT_DONE", label, value));
  end
  if (status_records(value) == 0) begin
    $display("%s: the job was discarded from the queue and got no record", label);
    mem.remove_regions(pending[0].job_id);
    void'(pending.pop_front());
  end else begin
    reg_read(RegCompId, value);
    if (finish_allowed && value[18:16] == StatusOk) pending[0].expect_status = StatusOk;
    $display("%s: record with status %0d", label, value[18:16]);
    take_record(ended);
  end
  reg_expect(RegStatus, 0);
  reg_write(RegIntStatus, 32'hF);
endtask

// Runs a fresh copy of the job to its end, bit-exact against the model
task run_clean(dgv_tb_job job);
  dgv_tb_job after = fresh_copy(job);
  submit_ok(after);
  collect(1);
endtask

// ---------------------------------------------------------------------------
// flush_error_tile_end: SLVERR on each write response around a tile's end
// ---------------------------------------------------------------------------
// The block-based two-tile job runs once clean to count its write responses. Each
// point then gives SLVERR on write response n of a copy of the job, counted from
// 1, for n from ERR_FIRST to ERR_LAST. AWID is always 0 and the memory answers in
// order, so response n belongs to the n-th AW burst of the job.
task test_flush_error_tile_end();
  int        first_response = 488;
  int        last_response = 520;
  int        responses;
  int        injected;
  dgv_tb_job base;
  dgv_tb_job failing;
  void'($value$plusargs("ERR_FIRST=%d", first_response));
  void'($value$plusargs("ERR_LAST=%d", last_response));
  fixed_memory(4);
  enable_interrupts();

  base = two_tile_job();
  place_job(base);
  responses = int'(mem.write_responses);
  submit_ok(base);
  collect(1);
  responses = int'(mem.write_responses) - responses;
  $display("calibration: %0d write responses, the job took %0d cycles", responses,
           base.comp_cycles);
  if (last_response > responses) begin
    $display("points beyond write response %0d left out", responses);
    last_response = responses;
  end
  if (first_response > last_response) begin
    fail($sformatf("no write response %0d in a job of %0d", first_response, responses));
    return;
  end

  for (int response = first_response; response <= last_response; response++) begin
    failing = fresh_copy(base);
    failing.expect_status = StatusWriteError;
    injected = mem.write_errors_injected;
    mem.inject_write_error(0, 0, response, RespSlverr);
    $display("point %0d: SLVERR on write response %0d of the job", response - first_response,
             response);
    submit_ok(failing);
    collect(1);
    if (mem.write_errors_injected == injected) begin
      fail($sformatf("write response %0d: the error response was never given", response));
    end
    mem.write_error_armed = 0;
    run_clean(base);
  end
endtask

// ---------------------------------------------------------------------------
// abort_block_release: CTRL.ABORT just after the SUBMIT response
// ---------------------------------------------------------------------------
// For each of the block-based, tile-based and hierarchical two-tile jobs the
// abort is written 0 to ABORT_LAST cycles after the SUBMIT's write response, while
// the first tiles are issued and released.
task test_abort_block_release();
  int        algorithms       [3] = '{AlgoBlock, AlgoTile, AlgoHierarchical};
  int        last_offset = 15;
  longint    response_cycle;
  string     label;
  dgv_tb_job base;
  dgv_tb_job victim;
  void'($value$plusargs("ABORT_LAST=%d", last_offset));
  fixed_memory(1);
  enable_interrupts();

  foreach (algorithms[index]) begin
    base = two_tile_job(algorithms[index]);
    place_job(base);
    mem.remove_regions(base.job_id);
    for (int offset = 0; offset <= last_offset; offset++) begin
      label = $sformatf("algorithm %0d, abort %0d cycles after the SUBMIT response",
                        algorithms[index], offset);
      victim = fresh_copy(base);
      victim.expect_status = StatusAborted;
      submit_timed(victim, response_cycle);
      repeat (offset) @(posedge ctrl.clk);
      write_abort();
      $display("[cycle %0d] %s", ctrl.cycle, label);
      reg_expect(RegRejectCode, 0);
      end_abort(label, 0);
      run_clean(base);
    end
  end
endtask

// ---------------------------------------------------------------------------
// abort_tile_end: CTRL.ABORT a few cycles before the job's end
// ---------------------------------------------------------------------------
// A clean run of the block-based two-tile job measures the cycles from its SUBMIT
// response to the rise of the interrupt for its record. Each point then writes the
// abort that many cycles after the SUBMIT response of a copy, less k, for k from
// ABORT_FIRST to ABORT_LAST. A copy that ended before the abort arrived must
// carry status OK and match the model.
task test_abort_tile_end();
  int        first_lead = 0;
  int        last_lead = 28;
  longint    response_cycle;
  longint    span;
  longint    target;
  longint    deadline;
  string     label;
  dgv_tb_job base;
  dgv_tb_job clean;
  dgv_tb_job victim;
  void'($value$plusargs("ABORT_FIRST=%d", first_lead));
  void'($value$plusargs("ABORT_LAST=%d", last_lead));
  fixed_memory(1);
  enable_interrupts();

  // Calibration run
  base = two_tile_job();
  place_job(base);
  mem.remove_regions(base.job_id);
  clean = fresh_copy(base);
  reg_expect(RegIntStatus, 0);
  submit_timed(clean, response_cycle);
  reg_expect(RegRejectCode, 0);
  deadline = ctrl.cycle + pending_bound();
  while (!ctrl.irq && ctrl.cycle < deadline) @(posedge ctrl.clk);
  span = ctrl.cycle - response_cycle;
  $display("calibration: the record's interrupt %0d cycles after the SUBMIT response", span);
  collect(1);

  for (int lead = first_lead; lead <= last_lead; lead++) begin
    label = $sformatf("abort %0d cycles before the job's end", lead);
    victim = fresh_copy(base);
    victim.expect_status = StatusAborted;
    submit_timed(victim, response_cycle);
    target = response_cycle + span - lead;
    if (ctrl.cycle > target) begin
      fail($sformatf("%s: the abort is late for cycle %0d", label, target));
    end
    while (ctrl.cycle < target) @(posedge ctrl.clk);
    write_abort();
    $display("[cycle %0d] %s", ctrl.cycle, label);
    end_abort(label, 1);
    run_clean(base);
  end
endtask

// ---------------------------------------------------------------------------
// reset_export: reset while the tiles export their boundary records
// ---------------------------------------------------------------------------
// Each point pulls rst_n low for some cycles at a set cycle after the SUBMIT
// response of the tile-based 64x40 job, then checks the registers at their reset
// values and runs the job again, bit-exact. Points run every RESET_STEP cycles from
// RESET_FIRST to RESET_LAST with a one-cycle reset, and the longer resets of
// ResetLengths at points spread over the same span. A clean first run prints the
// cycles of the job's scratch writes, its boundary exports, after its SUBMIT response.
localparam int ResetLengths[4] = '{2, 4, 10, 20};

task reset_point(dgv_tb_job base, input int offset, input int length);
  longint    response_cycle;
  longint    target;
  dgv_tb_job victim;
  victim = fresh_copy(base);
  mem.watch_low    = victim.scratch_base;
  mem.watch_high   = victim.scratch_base + victim.scratch_size;
  mem.watch_writes = 0;
  submit_timed(victim, response_cycle);
  reg_expect(RegRejectCode, 0);
  target = response_cycle + offset;
  if (ctrl.cycle > target) fail($sformatf("the reset is late for cycle %0d", target));
  while (ctrl.cycle < target) @(posedge ctrl.clk);
  $display(
      "[cycle %0d] reset of %0d cycles, %0d cycles after the SUBMIT response, %0d scratch writes made",
      ctrl.cycle, length, offset, mem.watch_writes);
  reset_all(length);
  mem.watch_low = 0;
  mem.watch_high = 0;

  // Reset values
  driver.fast_next = 1;
  expect_reset_values();

  enable_interrupts();
  run_clean(base);
endtask

task test_reset_export();
  int          first_offset = 3180;
  int          last_offset = 3440;
  int          step = 20;
  int          points;
  longint      response_cycle;
  int unsigned seen;
  longint      writes              [$];
  string       cycles;
  dgv_tb_job   base;
  dgv_tb_job   clean;
  void'($value$plusargs("RESET_FIRST=%d", first_offset));
  void'($value$plusargs("RESET_LAST=%d", last_offset));
  void'($value$plusargs("RESET_STEP=%d", step));
  fixed_memory(1);
  enable_interrupts();

  // Calibration run
  base = export_reset_job();
  place_job(base);
  mem.remove_regions(base.job_id);
  clean            = fresh_copy(base);
  mem.watch_low    = clean.scratch_base;
  mem.watch_high   = clean.scratch_base + clean.scratch_size;
  mem.watch_writes = 0;
  seen             = 0;
  submit_timed(clean, response_cycle);
  reg_expect(RegRejectCode, 0);
  while (pending.size() > 0 && !ctrl.irq) begin
    @(posedge ctrl.clk);
    if (mem.watch_writes != seen) begin
      writes.push_back(ctrl.cycle - response_cycle);
      seen = mem.watch_writes;
    end
    if (ctrl.cycle > response_cycle + pending_bound()) break;
  end
  mem.watch_low = 0;
  mem.watch_high = 0;
  cycles = "";
  foreach (writes[index]) cycles = {cycles, $sformatf(" %0d", writes[index])};
  $display("calibration: %0d scratch write bursts, at these cycles after the SUBMIT response:%s",
           writes.size(), cycles);
  collect(1);

  for (int offset = first_offset; offset <= last_offset; offset += step)
    reset_point(base, offset, 1);
  points = (last_offset - first_offset) / step + 1;
  foreach (ResetLengths[index]) begin
    int offset = first_offset + step * ((2 * index + 1) * points / (2 * $size(ResetLengths)));
    reset_point(base, offset, ResetLengths[index]);
  end
endtask
