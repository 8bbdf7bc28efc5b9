// =============================================================================
// dgv_tb_env.svh  Register, job and map scoreboard tasks of the testbench
// =============================================================================

class dgv_tb_env;
  virtual dgv_tb_ctrl_if ctrl;
  dgv_tb_axi_mem         mem;
  dgv_tb_axil_driver     driver;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  int                    errors;
  dgv_tb_job             pending           [$];
  longint                heap;
  int                    next_job_id;
  bit                    use_interrupt;
  int                    poll_interval;
  longint                max_cycles;
  int                    read_latency_mean;
  bit                    background_done;

  localparam int GuardBytes             = 256;
  localparam int AccuracyTargetPerMille = 950;

  function new(virtual dgv_tb_ctrl_if control, virtual dgv_tb_axil_if axil,
               virtual dgv_tb_axi_if axi);
    ctrl          = control;
    mem           = new(axi);
    driver        = new(axil, ctrl);
    errors        = 0;
    next_job_id   = 1 + int'($urandom_range(30000));
    use_interrupt = !$test$plusargs("POLL");
    poll_interval = 40;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 40_000_000;
    read_latency_mean = int'(mem.read_latency);
  endfunction

  // +STOP_AT_ERROR ends the run at the first mismatch instead of the end of
  // the test, which is all a mutant run needs
  function void fail(input string text);
    errors++;
    $display("ERROR [cycle %0d]: %s", ctrl.cycle, text);
    if ($test$plusargs("STOP_AT_ERROR")) $fatal(1, "TEST FAILED at the first error");
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task reg_write(input int offset, input logic [31:0] data, input logic [3:0] strobe = 4'hF,
                 input logic [1:0] expect_resp = RespOkay);
    logic [1:0] resp;
    bit         completed;
    driver.write(AxilAddrWidth'(offset), data, strobe, resp, completed);
    if (!completed) fail($sformatf("register write %h was dropped", offset));
    else if (resp !== expect_resp) begin
      fail($sformatf("register write %h: response %0d, expected %0d", offset, resp, expect_resp));
    end
  endtask

  task reg_read(input int offset, output logic [31:0] data,
                input logic [1:0] expect_resp = RespOkay);
    logic [1:0] resp;
    bit         completed;
    driver.read(AxilAddrWidth'(offset), data, resp, completed);
    if (!completed) fail($sformatf("register read %h was dropped", offset));
    else if (resp !== expect_resp) begin
      fail($sformatf("register read %h: response %0d, expected %0d", offset, resp, expect_resp));
    end
  endtask

  task reg_expect(input int offset, input logic [31:0] expected,
                  input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] value;
    reg_read(offset, value);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf("register %h reads %h, expected %h (mask %h)", offset, value, expected, mask));
    end
  endtask

  // STATUS fields
  function int status_queued(input logic [31:0] status);
    return int'(status[3:1]);
  endfunction

  function int status_records(input logic [31:0] status);
    return int'(status[6:4]);
  endfunction

  // Descriptor registers in random order; some are written bytewise over garbage
  task write_descriptor(dgv_tb_job job);
    int offsets[$];
    for (int offset = RegImageBase; offset < RegImageBase + 4 * RegImageWords; offset += 4) begin
      if (is_descriptor_reg(offset)) offsets.push_back(offset);
    end
    for (int i = offsets.size() - 1; i > 0; i--) begin
      int j = int'($urandom_range(i));
      int swap = offsets[i];
      offsets[i] = offsets[j];
      offsets[j] = swap;
    end
    foreach (offsets[i]) begin
      logic [31:0] value = job.regs[reg_index(AxilAddrWidth'(offsets[i]))];
      if ($urandom_range(7) == 0) begin
        logic [3:0] lanes = 4'($urandom);
        reg_write(offsets[i], $urandom);
        reg_write(offsets[i], value, lanes);
        reg_write(offsets[i], value ^ 32'hFFFF_FFFF, 4'h0);
        reg_write(offsets[i], value, ~lanes);
      end else begin
        reg_write(offsets[i], value);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Memory placement
  // ---------------------------------------------------------------------------
  // Buffers start at a random 16-byte offset in a fresh 4 KB page
  function longint allocate(input longint bytes, input bit page_aligned = 0);
    longint base = round_up(heap, 4096) + (page_aligned ? 0 : 16 * $urandom_range(255));
    heap = base + bytes + 2 * GuardBytes;
    return base;
  endfunction

  function byte unsigned noise_byte();
    return 8'($urandom);
  endfunction

  function void fill_map(input longint base, input longint stride, input longint rows);
    for (longint offset = -GuardBytes; offset < rows * stride + GuardBytes; offset++) begin
      mem.poke(base + offset, noise_byte());
    end
  endfunction

  // Images with noise in the row padding
  function void load_scene(dgv_tb_job job);
    dgv_dpi_scene(job.scene_seed, job.scene_kind, job.width, job.height, job.scene_max_disp);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < int'(job.img_stride); x++) begin
        longint       offset = longint'(y) * job.img_stride + x;
        byte unsigned left = noise_byte();
        byte unsigned right = noise_byte();
        if (x < job.width) begin
          left  = 8'(dgv_dpi_scene_pixel(0, x, y));
          right = 8'(dgv_dpi_scene_pixel(1, x, y));
        end
        mem.poke(job.left_base + offset, left);
        mem.poke(job.right_base + offset, right);
      end
    end
  endfunction

  // Images, maps with guard bytes, and a scratch area of the model's size (or shared)
  function void place_job(dgv_tb_job job, input dgv_tb_job share = null);
    longint required;
    job.job_id = next_job_id & 'hFFFF;
    next_job_id++;
    job.img_stride = round_up(job.width, 16) + 16 * $urandom_range(2);
    job.disp_stride = round_up(2 * job.width, 16) + 16 * $urandom_range(2);
    job.conf_stride = round_up(job.width, 16) + 16 * $urandom_range(2);
    job.left_base = allocate(job.height * job.img_stride);
    job.right_base = allocate(job.height * job.img_stride);
    job.disp_base = allocate(job.height * job.disp_stride);
    job.conf_base = allocate(job.height * job.conf_stride);
    job.scratch_base = 0;
    job.scratch_size = 0;
    job.pack();
    required = longint'(dgv_dpi_scratch_size(job.regs));
    if (share != null && share.scratch_size >= required && required > 0) begin
      job.scratch_base = share.scratch_base;
      job.scratch_size = share.scratch_size;
    end else if (required > 0) begin
      job.scratch_size = required + ($urandom_range(1) == 0 ? 0 : 16 * $urandom_range(64));
      job.scratch_base = allocate(job.scratch_size, 1'b1);
    end
    job.pack();
    place_buffers(job);
  endfunction

  // Scene, map fill and memory regions of a placed job
  function void place_buffers(dgv_tb_job job);
    load_scene(job);
    fill_map(job.disp_base, job.disp_stride, job.height);
    fill_map(job.conf_base, job.conf_stride, job.height);
    mem.add_region(job.job_id, dgv_tb_axi_mem::RegionWrite, job.disp_base, 2 * job.width,
                   job.disp_stride, job.height);
    mem.add_region(job.job_id, dgv_tb_axi_mem::RegionWrite, job.conf_base, job.width,
                   job.conf_stride, job.height);
    mem.add_region(job.job_id, dgv_tb_axi_mem::RegionRead, job.left_base, job.img_stride,
                   job.img_stride, job.height);
    mem.add_region(job.job_id, dgv_tb_axi_mem::RegionRead, job.right_base, job.img_stride,
                   job.img_stride, job.height);
    mem.add_region(job.job_id, dgv_tb_axi_mem::RegionScratch, job.scratch_base, job.scratch_size,
                   job.scratch_size, 1);
    job.placed = 1;
  endfunction

  // Same descriptor and buffers under a new job ID, with fresh map contents
  function dgv_tb_job fresh_copy(dgv_tb_job job);
    dgv_tb_job copy = job.clone();
    copy.job_id = next_job_id & 'hFFFF;
    next_job_id++;
    copy.pack();
    place_buffers(copy);
    return copy;
  endfunction

  // ---------------------------------------------------------------------------
  // Submit
  // ---------------------------------------------------------------------------
  // expect_code: -1 takes the model's reason; a queue-state code (1, 2) overrides the
  // model; any other value must also be the model's reason
  task submit(dgv_tb_job job, input int expect_code, output int code);
    logic   [31:0] value;
    int            model_code;
    int            expected;
    longint        submit_cycle;

    job.pack();
    model_code = dgv_dpi_check_desc(job.regs);
    if (expect_code > int'(ReasonAborting) && model_code != expect_code) begin
      fail($sformatf(
           "model gives reason %0d to a descriptor built for %0d: %s",
           model_code,
           expect_code,
           job.describe()
           ));
    end
    if (expect_code == 0 && model_code != 0) begin
      fail($sformatf("model rejects a legal descriptor with %0d: %s", model_code, job.describe()));
    end
    expected = (expect_code == int'(ReasonQueueFull) || expect_code == int'(ReasonAborting))
             ? expect_code : model_code;

    write_descriptor(job);
    submit_cycle = ctrl.cycle;
    reg_write(RegCtrl, 32'(1 << CtrlSubmitBit));
    if (driver.last_write_latency > 264) begin
      fail($sformatf("SUBMIT response after %0d cycles", driver.last_write_latency));
    end
    reg_read(RegRejectCode, value);
    code = int'(value[4:0]);
    if (value[31:5] != 0) fail($sformatf("REJECT_CODE reads %h", value));
    if (code != expected) begin
      fail($sformatf(
           "submit of job %0d: reason %0d, expected %0d (model %0d): %s",
           job.job_id,
           code,
           expected,
           model_code,
           job.describe()
           ));
    end
    if (code == 0) begin
      job.submit_cycle = submit_cycle;
      pending.push_back(job);
      $display("[cycle %0d] submitted %s", ctrl.cycle, job.describe());
      $display("  left %h right %h stride %0d, disp %h stride %0d, conf %h stride %0d",
               job.left_base, job.right_base, job.img_stride, job.disp_base, job.disp_stride,
               job.conf_base, job.conf_stride);
      $display("  scratch %h, %0d bytes", job.scratch_base, job.scratch_size);
    end
  endtask

  task submit_ok(dgv_tb_job job);
    int code;
    submit(job, 0, code);
  endtask

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------
  function longint pending_bound();
    longint bound = 0;
    foreach (pending[i]) bound += pending[i].cycle_bound(read_latency_mean);
    return bound;
  endfunction

  task wait_for_record(input longint deadline);
    logic [31:0] value;
    forever begin
      reg_read(RegCompId, value);
      if (value[31]) return;
      if (use_interrupt) begin
        reg_write(RegIntStatus, 32'((1 << IntDoneBit) | (1 << IntErrorBit)));
        reg_read(RegCompId, value);
        if (value[31]) return;
        for (int i = 0; i < 20 * poll_interval && !ctrl.irq && ctrl.cycle < deadline; i++) begin
          @(posedge ctrl.clk);
        end
      end else begin
        repeat (poll_interval) @(posedge ctrl.clk);
      end
      if (ctrl.cycle >= deadline) begin
        $fatal(1, "watchdog: no completion record by cycle %0d, %0d jobs pending, first %s",
               deadline, pending.size(), pending.size() > 0 ? pending[0].describe() : "none");
      end
    end
  endtask

  task take_record(output dgv_tb_job job);
    logic [31:0] id;
    logic [31:0] cycles;
    logic [31:0] updates;

    reg_read(RegCompId, id);
    reg_read(RegCompCycles, cycles);
    reg_read(RegCompUpdates, updates);
    job = null;
    if (!id[31]) begin
      fail("completion record read without a valid record");
      return;
    end
    if (id[30:19] != 0) fail($sformatf("COMP_ID reads %h", id));
    if (pending.size() == 0) begin
      fail($sformatf("completion record %h with no job pending", id));
      reg_write(RegCompPop, $urandom);
      return;
    end
    job              = pending.pop_front();
    job.done_cycle   = ctrl.cycle;
    job.comp_status  = int'(id[18:16]);
    job.comp_cycles  = longint'(cycles);
    job.comp_updates = longint'(updates);
    reg_write(RegCompPop, $urandom);
    if (int'(id[15:0]) != job.job_id) begin
      fail($sformatf("record for job %0d, expected job %0d", id[15:0], job.job_id));
    end
    finish_job(job);
  endtask

  task collect(input int count);
    for (int i = 0; i < count; i++) begin
      dgv_tb_job job;
      wait_for_record(ctrl.cycle + pending_bound());
      take_record(job);
    end
  endtask

  task collect_all();
    collect(pending.size());
  endtask

  function void finish_job(dgv_tb_job job);
    $display("[cycle %0d] job %0d ended, status %0d, %0d cycles, %0d updates", ctrl.cycle,
             job.job_id, job.comp_status, job.comp_cycles, job.comp_updates);
    if (job.comp_status != job.expect_status) begin
      fail($sformatf(
           "job %0d ended with status %0d, expected %0d",
           job.job_id,
           job.comp_status,
           job.expect_status
           ));
    end
    if (job.comp_cycles == 0 || job.comp_cycles > job.done_cycle - job.submit_cycle) begin
      fail($sformatf(
           "job %0d reports %0d cycles, %0d passed from submit to record",
           job.job_id,
           job.comp_cycles,
           job.done_cycle - job.submit_cycle
           ));
    end
    if (job.comp_status == int'(StatusOk)) begin
      longint expected = job.expected_updates();
      real    utilization;
      if (job.comp_updates != (expected & 64'hFFFF_FFFF)) begin
        fail(
            $sformatf(
            "job %0d reports %0d node updates, expected %0d", job.job_id, job.comp_updates, expected
            ));
      end
      if (job.comp_cycles > 0) begin
        utilization = real'(job.comp_updates) * real'(2 * job.disp_range + 4)
                    / (128.0 * real'(job.comp_cycles));
        $display("job %0d: PE utilization %0.2f %% (%0d updates, L %0d, %0d cycles)", job.job_id,
                 100.0 * utilization, job.comp_updates, job.disp_range, job.comp_cycles);
      end
      if (job.check_maps) check_maps(job);
    end else begin
      check_guards(job);
    end
    mem.remove_regions(job.job_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Map scoreboard
  // ---------------------------------------------------------------------------
  function int guard_writes(input longint base, input longint row_bytes, input longint stride,
                            input longint rows);
    int count = 0;
    for (longint offset = -GuardBytes; offset < rows * stride + GuardBytes; offset++) begin
      bit in_map = offset >= 0 && offset < rows * stride && offset % stride < row_bytes;
      if (!in_map && mem.was_written(base + offset)) begin
        if (count < 10) $display("  guard byte %h written", base + offset);
        count++;
      end
    end
    return count;
  endfunction

  function void check_guards(dgv_tb_job job);
    int count = guard_writes(job.disp_base, 2 * job.width, job.disp_stride, job.height);
    count += guard_writes(job.conf_base, job.width, job.conf_stride, job.height);
    if (count > 0) fail($sformatf("job %0d wrote %0d bytes around its maps", job.job_id, count));
  endfunction

  function void check_maps(dgv_tb_job job);
    int mismatches = 0;
    dgv_dpi_scene(job.scene_seed, job.scene_kind, job.width, job.height, job.scene_max_disp);
    dgv_dpi_run(job.regs, 0);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        longint disp_address = job.disp_base + longint'(y) * job.disp_stride + 2 * x;
        longint conf_address = job.conf_base + longint'(y) * job.conf_stride + x;
        int expect_disp = dgv_dpi_disp(x, y) & 'hFFFF;
        int expect_conf = dgv_dpi_conf(x, y) & 'hFF;
        int got_disp = int'(mem.peek(disp_address)) | (int'(mem.peek(disp_address + 1)) << 8);
        int got_conf = int'(mem.peek(conf_address));
        bit written = mem.was_written(disp_address);
        written &= mem.was_written(disp_address + 1) && mem.was_written(conf_address);
        if (!written || got_disp != expect_disp || got_conf != expect_conf) begin
          if (mismatches < 10) begin
            $display("  job %0d (%0d, %0d): expected disp %h conf %0d, got disp %h conf %0d%s",
                     job.job_id, x, y, expect_disp, expect_conf, got_disp, got_conf,
                     written ? "" : " (not written)");
          end
          mismatches++;
        end
      end
    end
    if (mismatches > 0) begin
      fail($sformatf(
           "job %0d: %0d of %0d pixels differ from the model: %s",
           job.job_id,
           mismatches,
           job.width * job.height,
           job.describe()
           ));
    end else begin
      $display("job %0d: %0d pixels match the model", job.job_id, job.width * job.height);
    end
    check_guards(job);
    check_boundaries(job);
    if (job.accuracy_tolerance > 0) report_accuracy(job);
  endfunction

  // Scratch boundary buffers after a tile-based or hierarchical job, unless a later job
  // of the queue shares the area and may already have written it
  function void check_boundaries(dgv_tb_job job);
    int wrong;
    if (job.algorithm == AlgoBlock || job.scratch_size == 0) return;
    foreach (pending[i]) begin
      if (pending[i].scratch_base == job.scratch_base) begin
        $display("job %0d: boundary records not compared, job %0d shares the scratch area",
                 job.job_id, pending[i].job_id);
        return;
      end
    end
    wrong = mem.check_boundaries(job.job_id, job.scratch_base);
    if (wrong > 0) begin
      fail($sformatf(
           "job %0d: %0d boundary records differ from the model: %s",
           job.job_id,
           wrong,
           job.describe()
           ));
    end
  endfunction

  function void report_accuracy(dgv_tb_job job);
    int per_mille;
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        longint address = job.disp_base + longint'(y) * job.disp_stride + 2 * x;
        dgv_dpi_set_result(x, y, int'(mem.peek(address)) | (int'(mem.peek(address + 1)) << 8));
      end
    end
    per_mille = dgv_dpi_accuracy(job.accuracy_tolerance);
    if (per_mille < 0) begin
      fail($sformatf("job %0d: accuracy not measured, no scene or no counted pixel", job.job_id));
      return;
    end
    $display("job %0d: accuracy %0d.%0d %% of non-occluded valid pixels within %0d/16 pixel",
             job.job_id, per_mille / 10, per_mille % 10, job.accuracy_tolerance);

    // Per mille rounds down, so a figure just below the target fails
    if (per_mille < AccuracyTargetPerMille) begin
      fail($sformatf("job %0d: accuracy %0d.%0d %% below the target of %0d.%0d %%: %s",
                     job.job_id, per_mille / 10, per_mille % 10, AccuracyTargetPerMille / 10,
                     AccuracyTargetPerMille % 10, job.describe()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Settings from plusargs
  // ---------------------------------------------------------------------------
  function void apply_plusargs(dgv_tb_job job);
    int value;
    if ($value$plusargs("W=%d", value)) job.width = value;
    if ($value$plusargs("H=%d", value)) job.height = value;
    if ($value$plusargs("ALGO=%d", value)) job.algorithm = value;
    if ($value$plusargs("N=%d", value)) job.levels = value;
    if ($value$plusargs("HALF=%d", value)) job.half_res = value;
    if ($value$plusargs("MEDIAN=%d", value)) job.median_en = value;
    if ($value$plusargs("CENSUS=%d", value)) job.census = value;
    if ($value$plusargs("L=%d", value)) job.disp_range = value;
    if ($value$plusargs("T=%d", value)) job.iterations = value;
    if ($value$plusargs("WC=%d", value)) job.w_census = value;
    if ($value$plusargs("WAD=%d", value)) job.w_ad = value;
    if ($value$plusargs("ADT=%d", value)) job.ad_thresh = value;
    if ($value$plusargs("S=%d", value)) job.slope = value;
    if ($value$plusargs("K=%d", value)) job.trunc = value;
    if ($value$plusargs("OV=%d", value)) job.overlap = value;
    if ($value$plusargs("UNIQ=%d", value)) job.uniq_thresh = value;
    if ($value$plusargs("CSCALE=%d", value)) job.conf_scale = value;
    if ($value$plusargs("OUTER=%d", value)) foreach (job.outer[l]) job.outer[l] = value;
    if ($value$plusargs("TW=%d", value)) foreach (job.tile_width[l]) job.tile_width[l] = value;
    if ($value$plusargs("TW0=%d", value)) job.tile_width[0] = value;
    if ($value$plusargs("TW1=%d", value)) job.tile_width[1] = value;
    if ($value$plusargs("TW2=%d", value)) job.tile_width[2] = value;
    if ($value$plusargs("TW3=%d", value)) job.tile_width[3] = value;
    if ($value$plusargs("TW4=%d", value)) job.tile_width[4] = value;
    if ($value$plusargs("SCENE=%d", value)) job.scene_kind = value;
    if ($value$plusargs("MAXD=%d", value)) job.scene_max_disp = value;
    if ($value$plusargs("ACCURACY=%d", value)) job.accuracy_tolerance = value;
    if ($value$plusargs("RANDOM_LUTS=%d", value) && value != 0) job.random_luts();
  endfunction

  // A job with the defaults of a sequence and a fresh scene seed
  function dgv_tb_job new_job(input int width = 64, input int height = 32,
                              input int disp_range = 16, input int iterations = 4);
    dgv_tb_job job = new();
    job.width          = width;
    job.height         = height;
    job.disp_range     = disp_range;
    job.iterations     = iterations;
    job.scene_max_disp = disp_range * 3 / 4;
    job.scene_seed     = int'($urandom);
    return job;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the block, the memory and the register driver together
  // ---------------------------------------------------------------------------
  // Returns at the edge where reset is released, so the caller can access in the next cycle
  task reset_all(input int cycles);
    ctrl.rst_n <= 1'b0;
    repeat (cycles) @(posedge ctrl.clk);
    foreach (pending[i]) mem.remove_regions(pending[i].job_id);
    pending.delete();
    ctrl.rst_n <= 1'b1;
  endtask

  task wait_memory_idle(input int limit);
    for (int i = 0; i < limit && !mem.idle(); i++) @(posedge ctrl.clk);
    if (!mem.idle()) begin
      fail($sformatf(
           "memory still has %0d reads and %0d writes outstanding",
           mem.reads_outstanding(),
           mem.writes_outstanding()
           ));
    end
  endtask

  task finish_test();
    if (pending.size() > 0) fail($sformatf("%0d jobs still pending at the end", pending.size()));
    wait_memory_idle(2000);
    if (mem.violations > 0) fail($sformatf("%0d memory violations", mem.violations));
    $display("memory: %0d read bursts, %0d write bursts, at most %0d reads outstanding",
             mem.read_bursts, mem.write_bursts, mem.max_reads_outstanding);
    $display("memory: %0d scratch beats checked, %0d reads outside images and scratch",
             mem.scratch_beats_checked, mem.stray_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1, "test failed");
  endtask
endclass
