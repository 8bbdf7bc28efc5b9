// =============================================================================
// dgv_tb_tests.svh  Test sequences, selected by +TEST
// =============================================================================

class dgv_tb_tests extends dgv_tb_env;
  function new(virtual dgv_tb_ctrl_if control, virtual dgv_tb_axil_if axil,
               virtual dgv_tb_axi_if axi);
    super.new(control, axil, axi);
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps of the sequences
  // ---------------------------------------------------------------------------
  task enable_interrupts();
    if (use_interrupt) reg_write(RegIntEnable, 32'((1 << IntDoneBit) | (1 << IntErrorBit)));
  endtask

  task read_status(output logic [31:0] status);
    reg_read(RegStatus, status);
  endtask

  // Polls STATUS until it shows the records, without reading a record
  task wait_records(input int count, input longint deadline);
    logic [31:0] status;
    forever begin
      read_status(status);
      if (status_records(status) >= count) return;
      if (ctrl.cycle >= deadline) begin
        $fatal(1, "watchdog: STATUS %h still shows fewer than %0d records", status, count);
      end
      repeat (poll_interval) @(posedge ctrl.clk);
    end
  endtask

  task wait_interrupt_bit(input int bit_index, input longint deadline);
    logic [31:0] value;
    forever begin
      reg_read(RegIntStatus, value);
      if (value[bit_index]) return;
      if (ctrl.cycle >= deadline) $fatal(1, "watchdog: INT_STATUS bit %0d never set", bit_index);
      repeat (poll_interval) @(posedge ctrl.clk);
    end
  endtask

  task expect_reject_bit();
    reg_expect(RegIntStatus, 32'(1 << IntRejectBit), 32'(1 << IntRejectBit));
    reg_write(RegIntStatus, 32'(1 << IntRejectBit));
    reg_expect(RegIntStatus, 0, 32'(1 << IntRejectBit));
  endtask

  task wait_reads(input int count, input longint deadline);
    while (mem.read_bursts < count && ctrl.cycle < deadline) @(posedge ctrl.clk);
  endtask

  // ---------------------------------------------------------------------------
  // job: one configuration from the plusargs, run +JOBS times
  // ---------------------------------------------------------------------------
  task test_job();
    int count = 1;
    int queued = 0;
    void'($value$plusargs("JOBS=%d", count));
    void'($value$plusargs("QUEUED=%d", queued));
    enable_interrupts();
    for (int i = 0; i < count; i++) begin
      dgv_tb_job job = new_job();
      apply_plusargs(job);
      place_job(job);
      submit_ok(job);
      if (queued == 0 || pending.size() >= QueueDepth) collect(1);
    end
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // util: one job from the plusargs, with its loss account and targets
  // ---------------------------------------------------------------------------
  // +UTIL_MIN and +FPS_MIN are in hundredths; the frame rate assumes a 400 MHz clock
  task test_util();
    dgv_tb_job job = new_job();
    int        util_min = 0;
    int        fps_min = 0;
    real       utilization;
    real       frames;
    longint    residue;
    void'($value$plusargs("UTIL_MIN=%d", util_min));
    void'($value$plusargs("FPS_MIN=%d", fps_min));
    enable_interrupts();
    apply_plusargs(job);
    place_job(job);
    submit_ok(job);
    collect(1);
    if (job.comp_status != int'(StatusOk) || job.comp_cycles == 0) begin
      fail("the job gave no cycle count to measure");
      return;
    end

    utilization = real'(job.comp_updates) * real'(2 * job.disp_range + 4)
                / (128.0 * real'(job.comp_cycles));
    frames = 400.0e6 / real'(job.comp_cycles);
    residue = dgv_tb_loss_pkg::print_account(job.comp_cycles, job.comp_updates, job.disp_range);
    $display("utilization %0.2f %%, %0d cycles per frame, %0.2f frames/s at 400 MHz",
             100.0 * utilization, job.comp_cycles, frames);
    if (residue != 0) fail($sformatf("the loss account leaves a residue of %0d", residue));
    if (100.0 * 100.0 * utilization < real'(util_min)) begin
      fail($sformatf(
           "utilization %0.2f %% is below %0.2f %%", 100.0 * utilization, real'(util_min) / 100.0));
    end
    if (100.0 * frames < real'(fps_min)) begin
      fail($sformatf("%0.2f frames/s is below %0.2f", frames, real'(fps_min) / 100.0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // random: legal random jobs in queued groups, some sharing a scratch area
  // ---------------------------------------------------------------------------
  task test_random();
    int        count = 6;
    int        algorithm_mask = 1;
    int        max_width = 192;
    int        max_height = 80;
    int        post_pass = 1;
    dgv_tb_job previous = null;
    void'($value$plusargs("JOBS=%d", count));
    void'($value$plusargs("POST=%d", post_pass));
    void'($value$plusargs("ALGOS=%d", algorithm_mask));
    void'($value$plusargs("MAXW=%d", max_width));
    void'($value$plusargs("MAXH=%d", max_height));
    enable_interrupts();
    while (count > 0) begin
      int group = min_int(count, random_range(1, QueueDepth));
      for (int i = 0; i < group; i++) begin
        dgv_tb_job job = new_job();
        job.randomize_legal(algorithm_mask, max_width, max_height, post_pass != 0);
        place_job(job, $urandom_range(1) == 0 ? previous : null);
        submit_ok(job);
        previous = job;
      end
      collect_all();
      count -= group;
    end
  endtask

  // ---------------------------------------------------------------------------
  // queue: back-to-back jobs that change every parameter group
  // ---------------------------------------------------------------------------
  task test_queue();
    dgv_tb_job jobs            [$];
    dgv_tb_job job;
    int        algorithm;
    bit        algorithm_given;
    algorithm_given = $value$plusargs("ALGO=%d", algorithm);
    enable_interrupts();

    job = new_job(96, 40, 16, 4);
    jobs.push_back(job);

    job            = new_job(80, 48, 32, 8);
    job.census     = Census7x7;
    job.overlap    = 4;
    job.tile_width = '{32, 32, 32, 32, 32};
    job.median_en  = 1;
    job.w_census   = 15;
    job.w_ad       = 0;
    job.slope      = 20;
    job.trunc      = 300;
    jobs.push_back(job);

    job             = new_job(64, 32, 128, 4);
    job.census      = Census9x7;
    job.uniq_thresh = 10;
    job.conf_scale  = 200;
    job.ad_thresh   = 255;
    job.scene_kind  = SceneTextured;
    jobs.push_back(job);

    job            = new_job(136, 36, 16, 32);
    job.overlap    = 2;
    job.tile_width = '{48, 48, 48, 48, 48};
    job.w_census   = 0;
    job.w_ad       = 15;
    job.slope      = 0;
    job.trunc      = 32767;
    jobs.push_back(job);

    foreach (jobs[i]) begin
      if (algorithm_given) jobs[i].algorithm = algorithm;
      place_job(jobs[i], i > 0 && i % 2 == 0 ? jobs[i-1] : null);
    end
    foreach (jobs[i]) submit_ok(jobs[i]);

    // A fifth job, submitted as soon as the first record is read
    job = new_job(72, 34, 24, 10);
    job.census = Census9x7;
    if (algorithm_given) job.algorithm = algorithm;
    place_job(job);
    collect(1);
    submit_ok(job);
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // seeds_read: a hierarchical job whose maps depend on its seed map
  // ---------------------------------------------------------------------------
  task test_seeds_read();
    dgv_tb_job job;
    dgv_tb_job unseeded;
    int        parent;
    int        region;
    int        differ = 0;
    longint    seeded_maps[];
    enable_interrupts();
    job = new_job(160, 96, 32, 8);
    job.algorithm = AlgoHierarchical;
    job.levels    = 2;
    apply_plusargs(job);
    place_job(job);
    parent = job.finest_level() + 1;
    region = dgv_dpi_seed_region(job.regs, parent);
    if (job.algorithm != AlgoHierarchical || region < 0) begin
      fail($sformatf("job has no seed map: %s", job.describe()));
      return;
    end
    mem.watch_low = job.scratch_base + region;
    mem.watch_high = mem.watch_low +
        longint'(job.level_height(parent)) * round_up(job.level_width(parent), 16);
    mem.watch_reads = 0;
    submit_ok(job);
    collect_all();
    $display("job %0d: %0d read bursts in the level-%0d seed map", job.job_id, mem.watch_reads,
             parent);
    if (mem.watch_reads == 0) fail("the seed map was written but never read");

    // Without the coarsest level the model must give other maps
    dgv_dpi_scene(job.scene_seed, job.scene_kind, job.width, job.height, job.scene_max_disp);
    dgv_dpi_run(job.regs, 0);
    seeded_maps = new[job.width * job.height];
    foreach (seeded_maps[i]) begin
      int x = i % job.width;
      int y = i / job.width;
      seeded_maps[i] = {dgv_dpi_disp(x, y), dgv_dpi_conf(x, y)};
    end
    unseeded = job.clone();
    unseeded.levels = job.levels - 1;
    unseeded.pack();
    dgv_dpi_run(unseeded.regs, 0);
    foreach (seeded_maps[i]) begin
      int x = i % job.width;
      int y = i / job.width;
      differ += {dgv_dpi_disp(x, y), dgv_dpi_conf(x, y)} != seeded_maps[i];
    end
    $display("model: %0d of %0d pixels change without the seed map", differ, seeded_maps.size());
    if (differ == 0) fail("the model's maps do not depend on the seed map");
  endtask

  // ---------------------------------------------------------------------------
  // behind_tile: jobs queued behind a tile-based job, then one on its scratch area
  // ---------------------------------------------------------------------------
  task test_behind_tile();
    dgv_tb_job tile;
    dgv_tb_job block;
    dgv_tb_job hierarchical;
    dgv_tb_job late;
    enable_interrupts();

    tile            = new_job(160, 96, 32, 8);
    tile.algorithm  = AlgoTile;
    tile.overlap    = 6;
    tile.outer      = '{3, 3, 3, 3, 3};
    tile.tile_width = '{64, 64, 64, 64, 64};
    apply_plusargs(tile);
    place_job(tile);

    block = new_job(128, 64, 16, 4);
    place_job(block);

    hierarchical            = new_job(128, 64, 32, 8);
    hierarchical.algorithm  = AlgoHierarchical;
    hierarchical.levels     = 2;
    hierarchical.overlap    = 2;
    hierarchical.outer      = '{2, 2, 2, 2, 2};
    hierarchical.tile_width = '{48, 32, 32, 32, 32};
    place_job(hierarchical);

    submit_ok(tile);
    submit_ok(block);
    submit_ok(hierarchical);
    collect_all();

    // The first job's boundary records are still in the area, at other record sizes
    late            = new_job(160, 96, 16, 8);
    late.algorithm  = AlgoTile;
    late.overlap    = 6;
    late.outer      = '{2, 2, 2, 2, 2};
    late.tile_width = '{64, 64, 64, 64, 64};
    place_job(late, tile);
    if (late.scratch_base != tile.scratch_base)
      fail("the last job does not share the scratch area");
    submit_ok(late);
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // boundary_scoreboard: the scoreboard against records placed by the testbench
  // ---------------------------------------------------------------------------
  // The records go where this testbench's own reading of the scratch layout puts them,
  // so the check also compares that reading with the model's region offsets
  task test_boundary_scoreboard();
    dgv_tb_job job;
    longint    region_offset        [NumLevels][2][2];
    longint    total = 0;
    longint    record_bytes;
    longint    corrupt_address = -1;
    int        placed = 0;
    int        wrong;

    job            = new_job(160, 100, 16, 4);
    job.algorithm  = AlgoHierarchical;
    job.levels     = 2;
    job.overlap    = 4;
    job.outer      = '{3, 3, 3, 3, 3};
    job.tile_width = '{64, 32, 32, 32, 32};
    apply_plusargs(job);
    place_job(job);
    record_bytes = 16 * ceil_div(job.disp_range + 1, 8);

    // Coarsest level first, parity 0 then 1, vertical then horizontal borders
    for (
        int level = job.finest_level() + job.job_levels() - 1; level >= job.finest_level(); level--
    ) begin
      int nx = tile_count(job.level_width(level), job.tile_width[level], job.overlap);
      int ny = tile_count(job.level_height(level), TileHeight[level], job.overlap);
      for (int parity = 0; parity < 2; parity++) begin
        region_offset[level][parity][0] = total;
        total += round_up(longint'(nx - 1) * ny * 2 * TileHeight[level] * record_bytes, 4096);
        region_offset[level][parity][1] = total;
        total += round_up(longint'(ny - 1) * nx * 2 * job.tile_width[level] * record_bytes, 4096);
      end
    end

    dgv_dpi_scene(job.scene_seed, job.scene_kind, job.width, job.height, job.scene_max_disp);
    dgv_dpi_run(job.regs, 0);
    for (
        int level = job.finest_level(); level < job.finest_level() + job.job_levels(); level++
    ) begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int horizontal = 0; horizontal < 2; horizontal++) begin
          int region = dgv_dpi_boundary_region(level, parity, horizontal);
          int borders = dgv_dpi_boundary_shape(level, horizontal, 0);
          int tiles = dgv_dpi_boundary_shape(level, horizontal, 1);
          int length = horizontal ? job.tile_width[level] : TileHeight[level];
          if (borders > 0 && longint'(region) != region_offset[level][parity][horizontal]) begin
            fail($sformatf(
                 "level %0d parity %0d %0s region at %0d, the model has %0d",
                 level,
                 parity,
                 horizontal ? "horizontal" : "vertical",
                 region_offset[level][parity][horizontal],
                 region
                 ));
          end
          for (int border = 0; border < borders; border++) begin
            for (int tile = 0; tile < tiles; tile++) begin
              for (int direction = 0; direction < 2; direction++) begin
                for (int position = 0; position < length; position++) begin
                  longint address = job.scratch_base + region_offset[level][parity][horizontal] +
                      (((longint'(border) * tiles + tile) * 2 + direction) * length + position) *
                      record_bytes;
                  for (int index = 0; index <= job.disp_range; index++) begin
                    int value = dgv_dpi_boundary_value(
                        level, parity, horizontal, border, tile, direction, position, index
                    );
                    if (value < 0) break;
                    mem.poke(address + 2 * index, 8'(value));
                    mem.poke(address + 2 * index + 1, 8'(value >> 8));
                    if (index == 3 && corrupt_address < 0 && level == job.finest_level() &&
                        parity == 0 && horizontal == 1 && tile == 1 && direction == 1 &&
                        position == 5) begin
                      corrupt_address = address + 2 * index;
                    end
                    placed++;
                  end
                end
              end
            end
          end
        end
      end
    end
    $display("%0d boundary values placed", placed);
    if (placed == 0 || corrupt_address < 0) fail("no boundary records to place");

    wrong = mem.check_boundaries(job.job_id, job.scratch_base);
    if (wrong != 0) fail($sformatf("%0d placed records reported as wrong", wrong));
    mem.poke(corrupt_address, mem.peek(corrupt_address) ^ 8'h10);
    $display("expected below: level %0d, parity 0, horizontal border 0, tile 1, direction 1, %s",
             job.finest_level(), "position 5, value 3");
    wrong = mem.check_boundaries(job.job_id, job.scratch_base);
    if (wrong != 1) fail($sformatf("one corrupt record reported as %0d", wrong));
    mem.remove_regions(job.job_id);
  endtask

  // ---------------------------------------------------------------------------
  // read_error, write_error: an error response while other jobs are queued
  // ---------------------------------------------------------------------------
  task test_bus_error(input bit on_write);
    string            mode = "window";
    int               resp = int'(RespSlverr);
    int               count;
    logic      [31:0] value;
    dgv_tb_job        first;
    dgv_tb_job        second;
    dgv_tb_job        third;
    void'($value$plusargs("ERR_MODE=%s", mode));
    void'($value$plusargs("ERR_RESP=%d", resp));

    first = new_job(128, 64, 32, 8);
    apply_plusargs(first);
    first.expect_status = on_write ? StatusWriteError : StatusReadError;
    place_job(first);
    second = new_job(96, 40, 24, 6);
    second.census = Census7x7;
    place_job(second, first);
    third = new_job(64, 32, 16, 4);
    place_job(third);

    count = random_range(1, 6);
    if (mode == "count") begin
      if (on_write) mem.inject_write_error(0, 0, count, 2'(resp));
      else mem.inject_read_error(0, 0, count, 2'(resp));
    end else if (on_write) begin
      mem.inject_write_error(first.disp_base, first.disp_base + first.height * first.disp_stride, 0,
                             2'(resp));
    end else begin
      mem.inject_read_error(first.left_base, first.left_base + first.height * first.img_stride, 0,
                            2'(resp));
    end

    submit_ok(first);
    submit_ok(second);
    submit_ok(third);
    wait_records(1, ctrl.cycle + pending_bound());
    reg_read(RegIntStatus, value);
    if (!value[IntDoneBit] || !value[IntErrorBit]) begin
      fail($sformatf("INT_STATUS %h after a job that ended with an error", value));
    end
    reg_write(RegIntStatus, 32'((1 << IntDoneBit) | (1 << IntErrorBit)));
    enable_interrupts();
    collect_all();

    if ((on_write ? mem.write_errors_injected : mem.read_errors_injected) != 1) begin
      fail("the error response was never given");
    end
  endtask

  // ---------------------------------------------------------------------------
  // abort: idle abort, abort in mid-job with jobs queued, then jobs run again
  // ---------------------------------------------------------------------------
  task test_abort();
    logic      [31:0] value;
    int               code;
    int               reads;
    dgv_tb_job        running;
    dgv_tb_job        queued  [2];
    dgv_tb_job        after;
    dgv_tb_job        aborted;

    // Nothing to abort
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + 200);
    reg_expect(RegStatus, 0);
    reg_write(RegIntStatus, 32'(1 << IntAbortDoneBit));
    reg_expect(RegIntStatus, 0);

    // One job running, two queued
    running = new_job(256, 64, 64, 8);
    apply_plusargs(running);
    running.expect_status = StatusAborted;
    place_job(running);
    foreach (queued[i]) begin
      queued[i] = new_job(96, 40, 24, 6);
      place_job(queued[i], running);
    end
    submit_ok(running);
    foreach (queued[i]) submit_ok(queued[i]);

    reads = random_range(4, 40);
    wait_reads(reads, ctrl.cycle + 100_000);
    read_status(value);
    if (!value[0] || status_records(value) != 0) begin
      fail($sformatf("STATUS %h: the first job is not running when the abort is written", value));
    end
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    read_status(value);
    $display("[cycle %0d] abort written after %0d read bursts, STATUS %h", ctrl.cycle,
             mem.read_bursts, value);

    // SUBMIT together with ABORT: the abort is taken first
    reg_write(RegCtrl, 32'((1 << CtrlSubmitBit) | (1 << CtrlAbortBit)));
    reg_expect(RegRejectCode, ReasonAborting);

    // The running job ends with ABORTED; the queued ones get no record
    wait_records(1, ctrl.cycle + pending_bound());
    reg_read(RegIntStatus, value);
    if (!value[IntDoneBit] || !value[IntErrorBit]) begin
      fail($sformatf("INT_STATUS %h after an aborted job", value));
    end
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + pending_bound());
    if (!mem.idle()) begin
      fail($sformatf(
           "ABORT_DONE with %0d reads and %0d writes outstanding",
           mem.reads_outstanding(),
           mem.writes_outstanding()
           ));
    end
    take_record(aborted);
    foreach (pending[i]) mem.remove_regions(pending[i].job_id);
    pending.delete();
    reg_expect(RegStatus, 0);
    reads = mem.read_bursts;
    repeat (1000) @(posedge ctrl.clk);
    reg_expect(RegCompId, 0, 32'h8000_0000);
    reg_expect(RegStatus, 0);
    if (mem.read_bursts != reads || !mem.idle()) fail("memory traffic after the abort ended");
    reg_write(RegIntStatus, 32'hF);

    // The discarded job and a new one run normally
    enable_interrupts();
    after = fresh_copy(queued[0]);
    submit(after, 0, code);
    after = new_job(64, 32, 16, 4);
    place_job(after);
    submit_ok(after);
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // queue_full: four queued behind a running job, the sixth is refused
  // ---------------------------------------------------------------------------
  task test_queue_full();
    logic      [31:0] status;
    int               code;
    dgv_tb_job        job;

    enable_interrupts();
    mem.hold_requests = 1;
    for (int i = 0; i <= QueueDepth; i++) begin
      job = new_job(64 + 16 * i, 32, 16 + 8 * i, 4);
      job.census = i % 3;
      place_job(job);
      submit_ok(job);
    end
    read_status(status);
    if (!status[0] || status_queued(status) != QueueDepth) begin
      fail($sformatf("STATUS %h with one job running and four queued", status));
    end
    job = new_job(64, 32, 16, 4);
    place_job(job);
    submit(job, ReasonQueueFull, code);
    expect_reject_bit();
    reg_expect(RegStatus, status, 32'h0000_000F);
    mem.remove_regions(job.job_id);
    mem.hold_requests = 0;
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // five_jobs: no record is read until every job has run
  // ---------------------------------------------------------------------------
  task test_five_jobs();
    logic [31:0] status;
    int          reads;
    int          writes;
    for (int i = 0; i < 5; i++) begin
      dgv_tb_job job = new_job(64 + 8 * i, 32 + 2 * i, 16 + 4 * i, 4);
      job.census = i % 3;
      place_job(job);
      submit_ok(job);
    end

    // Four records held: the fifth job must wait
    wait_records(CompDepth, ctrl.cycle + pending_bound());
    read_status(status);
    if (status[0] || status_queued(status) != 1 || status_records(status) != CompDepth) begin
      fail($sformatf("STATUS %h with four records held and one job queued", status));
    end
    wait_memory_idle(1000);
    reads  = mem.read_bursts;
    writes = mem.write_bursts;
    repeat (3000) @(posedge ctrl.clk);
    reg_expect(RegStatus, status);
    if (mem.read_bursts != reads || mem.write_bursts != writes) begin
      fail("the fifth job started while four records were held");
    end
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // half_res_luts: two queued half-resolution jobs with their own upsampler kernels
  // ---------------------------------------------------------------------------
  task test_half_res_luts();
    dgv_tb_job first;
    dgv_tb_job second;
    enable_interrupts();
    first = new_job(128, 64, 32, 8);
    apply_plusargs(first);
    first.half_res = 1;
    place_job(first);
    second = new_job(128, 64, 32, 8);
    apply_plusargs(second);
    second.half_res = 1;
    second.census   = Census9x7;
    second.random_luts();
    place_job(second);
    submit_ok(first);
    submit_ok(second);

    // New kernels in the staging registers while both jobs are in the block
    for (int offset = RegSpatialLut; offset <= RegSpatialLut + 32; offset += 4) begin
      reg_write(offset, $urandom);
    end
    for (int offset = RegRangeLut; offset <= RegRangeLut + 28; offset += 4) begin
      reg_write(offset, $urandom);
    end
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // reject: every reason code, directed, then random descriptors against the model
  // ---------------------------------------------------------------------------
  localparam int RejectCases = 45;
  localparam int AcceptCases = 4;

  // Mutates a legal job so that exactly the given check (or the first of several) fails
  function int reject_case(input int index, dgv_tb_job job);
    case (index)
      0: begin
        job.algorithm = 3;
        return ReasonAlgorithm;
      end
      1: begin
        job.width = 63;
        return ReasonFrameSize;
      end
      2: begin
        job.width = 2049;
        return ReasonFrameSize;
      end
      3: begin
        job.height = 31;
        return ReasonFrameSize;
      end
      4: begin
        job.height = 1281;
        return ReasonFrameSize;
      end
      5: begin
        job.width = 0;
        return ReasonFrameSize;
      end
      6: begin
        job.disp_range = 15;
        return ReasonRangeL;
      end
      7: begin
        job.disp_range = 129;
        return ReasonRangeL;
      end
      8: begin
        job.iterations = 5;
        return ReasonIterT;
      end
      9: begin
        job.iterations = 2;
        return ReasonIterT;
      end
      10: begin
        job.iterations = 34;
        return ReasonIterT;
      end
      11: begin
        job.iterations = 8;
        job.disp_range = 65;
        return ReasonTlProduct;
      end
      12: begin
        job.iterations = 32;
        job.disp_range = 17;
        return ReasonTlProduct;
      end
      13: begin
        job.census = 3;
        return ReasonCensus;
      end
      14: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 0;
        return ReasonLevels;
      end
      15: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 5;
        return ReasonLevels;
      end
      16: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 4;
        job.half_res = 1;
        job.width = 64;
        job.height = 32;
        return ReasonLevels;
      end
      17: begin
        job.algorithm = AlgoTile;
        job.outer[0]  = 0;
        return ReasonOuter;
      end
      18: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 3;
        job.outer[2] = 0;
        return ReasonOuter;
      end
      19: begin
        job.algorithm = AlgoTile;
        job.tile_width[0] = 15;
        return ReasonTileWidth;
      end
      20: begin
        job.algorithm = AlgoTile;
        job.tile_width[0] = 2050;
        return ReasonTileWidth;
      end
      21: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 3;
        job.tile_width[2] = 14;
        return ReasonTileWidth;
      end
      22: begin
        job.tile_width[0] = 17;
        return ReasonTileWidth;
      end
      23: begin
        job.overlap = 3;
        return ReasonOverlap;
      end
      24: begin
        job.tile_width[0] = 16;
        job.overlap = 8;
        return ReasonOverlap;
      end
      25: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 3;
        job.overlap = 16;
        return ReasonOverlap;
      end
      26: begin
        job.algorithm = AlgoHierarchical;
        job.levels = 4;
        job.width = 1280;
        job.height = 800;
        job.tile_width = '{256, 128, 64, 32, 32};
        job.overlap = 16;
        return ReasonOverlap;
      end
      27: begin
        job.left_base += 8;
        return ReasonAlign;
      end
      28: begin
        job.right_base += 4;
        return ReasonAlign;
      end
      29: begin
        job.img_stride = round_up(job.width, 16) + 8;
        return ReasonAlign;
      end
      30: begin
        job.disp_stride = 2 * job.width - 16;
        return ReasonAlign;
      end
      31: begin
        job.conf_stride = job.width - 16;
        return ReasonAlign;
      end
      32: begin
        job.disp_base += 2;
        return ReasonAlign;
      end
      33: begin
        job.conf_base += 1;
        return ReasonAlign;
      end
      34: begin
        needs_scratch(job);
        job.scratch_base += 8;
        return ReasonAlign;
      end
      35: begin
        job.img_stride = job.width - 16;
        return ReasonAlign;
      end
      36: begin
        needs_scratch(job);
        job.scratch_size -= 1;
        return ReasonScratch;
      end
      37: begin
        job.algorithm = AlgoTile;
        job.outer[0] = 2;
        job.scratch_size = 0;
        return ReasonScratch;
      end
      38: begin
        job.disp_range = 200;
        job.census = 3;
        return ReasonRangeL;
      end
      39: begin
        job.iterations = 3;
        job.census = 3;
        return ReasonIterT;
      end
      40: begin
        job.algorithm = 3;
        job.width = 10;
        return ReasonAlgorithm;
      end
      41: begin
        job.overlap = 5;
        job.left_base += 8;
        return ReasonOverlap;
      end
      42: begin
        job.algorithm = AlgoTile;
        job.outer[0] = 0;
        job.tile_width[0] = 33;
        return ReasonOuter;
      end
      43: begin
        needs_scratch(job);
        job.conf_base += 8;
        job.scratch_size = 16;
        return ReasonAlign;
      end
      44: begin
        job.width = 2048;
        job.height = 1280;
        job.disp_range = 0;
        return ReasonRangeL;
      end
      default: return -1;
    endcase
  endfunction

  // A post-pass, so the job needs scratch, with the area at its exact size
  function void needs_scratch(dgv_tb_job job);
    job.median_en = 1;
    job.pack();
    job.scratch_size = dgv_dpi_scratch_size(job.regs);
  endfunction

  // Legal descriptors whose ignored fields are out of range
  function int accept_case(input int index, dgv_tb_job job);
    case (index)
      0: begin
        job.levels = 0;
        job.outer  = '{0, 0, 0, 0, 0};
        return 0;
      end
      1: begin
        job.tile_width[1] = 0;
        job.tile_width[2] = 7;
        job.tile_width[4] = 4095;
        return 0;
      end
      2: begin
        job.iterations = 32;
        job.disp_range = 16;
        return 0;
      end
      3: begin
        job.levels = 7;
        job.overlap = 30;
        job.tile_width[0] = 64;
        return 0;
      end
      default: return -1;
    endcase
  endfunction

  // Random corruption of one field within its register width
  function void corrupt(dgv_tb_job job);
    int field = int'($urandom_range(15));
    case (field)
      0: job.algorithm = random_range(0, 3);
      1: job.width = random_range(0, 4095);
      2: job.height = random_range(0, 2047);
      3: job.levels = random_range(0, 7);
      4: job.census = random_range(0, 3);
      5: job.disp_range = random_range(0, 255);
      6: job.iterations = random_range(0, 63);
      7: job.outer[$urandom_range(4)] = random_range(0, 15);
      8: job.tile_width[$urandom_range(4)] = random_range(0, 4095);
      9: job.overlap = random_range(0, 31);
      10: job.half_res = random_range(0, 1);
      11: job.left_base += 4 * random_range(0, 3);
      12: job.disp_stride = job.disp_stride - 16 * random_range(0, 2) + 8 * random_range(0, 1);
      13: job.scratch_size = job.scratch_size * random_range(0, 1) + random_range(0, 4096);
      14: job.median_en = random_range(0, 1);
      default: job.uniq_thresh = random_range(0, 255);
    endcase
  endfunction

  task test_reject();
    dgv_tb_job        base;
    dgv_tb_job        job;
    logic      [31:0] status;
    int               code;
    int               expected;
    int               tried = 0;
    int               random_cases = 60;
    int               seen              [int];
    void'($value$plusargs("CASES=%d", random_cases));

    base = new_job(128, 64, 16, 8);
    base.tile_width = '{64, 64, 32, 32, 32};
    place_job(base);
    base.scratch_base = allocate(64 * 1024, 1);

    for (int index = 0; index < RejectCases; index++) begin
      job = base.clone();
      expected = reject_case(index, job);
      submit(job, expected, code);
      seen[code] = 1;
      expect_reject_bit();
      reg_expect(RegStatus, 0);
    end

    // Random descriptors
    for (int i = 0; i < random_cases; i++) begin
      job = base.clone();
      job.randomize_legal(7, 256, 96);
      job.left_base    = base.left_base;
      job.right_base   = base.right_base;
      job.disp_base    = base.disp_base;
      job.conf_base    = base.conf_base;
      job.img_stride   = round_up(job.width, 16);
      job.disp_stride  = round_up(2 * job.width, 16);
      job.conf_stride  = round_up(job.width, 16);
      job.scratch_base = base.scratch_base;
      job.pack();
      job.scratch_size = dgv_dpi_scratch_size(job.regs);
      for (int mutation = random_range(1, 3); mutation > 0; mutation--) corrupt(job);
      job.pack();
      if (dgv_dpi_check_desc(job.regs) == 0) continue;
      tried++;
      submit(job, -1, code);
      seen[code] = 1;
      expect_reject_bit();
    end
    $display("reject: %0d random descriptors refused", tried);

    // Queue state: four queued behind a held job, then an abort
    enable_interrupts();
    mem.hold_requests = 1;
    for (int i = 0; i <= QueueDepth; i++) begin
      job = new_job(64, 32, 16, 4);
      place_job(job);
      submit_ok(job);
    end
    job = new_job(64, 32, 16, 4);
    place_job(job);
    submit(job, ReasonQueueFull, code);
    seen[code] = 1;
    expect_reject_bit();
    mem.remove_regions(job.job_id);
    mem.hold_requests = 0;
    collect_all();
    reg_write(RegCtrl, 32'((1 << CtrlSubmitBit) | (1 << CtrlAbortBit)));
    reg_read(RegRejectCode, status);
    seen[int'(status[4:0])] = 1;
    if (status[4:0] != ReasonAborting)
      fail($sformatf("SUBMIT with ABORT: reason %0d", status[4:0]));
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + 1000);
    reg_write(RegIntStatus, 32'hF);
    read_status(status);
    if (status_queued(status) != 0 || status[0])
      fail($sformatf("STATUS %h after the abort", status));

    for (int reason = 1; reason <= int'(ReasonScratch); reason++) begin
      if (!seen.exists(reason)) fail($sformatf("reason %0d was never given", reason));
    end

    // Legal corner cases run
    for (int index = 0; index < AcceptCases; index++) begin
      job = base.clone();
      void'(accept_case(index, job));
      job = fresh_copy(job);
      submit(job, 0, code);
      collect_all();
    end
  endtask

  // ---------------------------------------------------------------------------
  // reset: reset in mid-traffic, an access in the first cycle after it, then a job
  // ---------------------------------------------------------------------------
  task test_reset();
    string            first_access = "write";
    logic      [31:0] value;
    int               code;
    int               target;
    dgv_tb_job        running;
    dgv_tb_job        queued;
    dgv_tb_job        again;
    longint           deadline;
    longint           patience;
    int               reset_at;
    void'($value$plusargs("FIRST=%s", first_access));

    enable_interrupts();
    running = new_job(192, 64, 32, 8);
    apply_plusargs(running);
    place_job(running);
    queued = new_job(96, 40, 16, 4);
    place_job(queued, running);
    submit_ok(running);
    submit_ok(queued);

    // Reads and writes in flight, or after a while any traffic
    target   = random_range(4, MaxReadsInFlight);
    patience = ctrl.cycle + random_range(200, 3000);
    deadline = ctrl.cycle + 200_000;

    // RESET_AT holds the reset until that cycle, so that it can come in mid-tile
    if ($value$plusargs("RESET_AT=%d", reset_at)) begin
      target   = MaxReadsInFlight + 1;
      patience = reset_at;
    end

    while (ctrl.cycle < deadline) begin
      if (mem.reads_outstanding() >= target && mem.writes_outstanding() >= 1) break;
      if (ctrl.cycle >= patience && !mem.idle()) break;
      @(posedge ctrl.clk);
    end
    $display("[cycle %0d] reset with %0d reads and %0d writes outstanding", ctrl.cycle,
             mem.reads_outstanding(), mem.writes_outstanding());
    if (mem.idle()) fail("no transaction was in flight at the reset");

    // A register write in flight too; the driver drops it
    background_done = 0;
    fork
      begin
        logic [1:0] resp;
        bit         completed;
        driver.write(RegIntEnable, 32'hF, 4'hF, resp, completed);
        background_done = 1;
      end
    join_none
    repeat (random_range(0, 2)) @(posedge ctrl.clk);
    reset_all(random_range(2, 10));

    // First cycle after reset
    driver.fast_next = 1;
    if (first_access == "submit") begin
      reg_image_t zero;
      foreach (zero[i]) zero[i] = 0;
      reg_write(RegCtrl, 32'(1 << CtrlSubmitBit));
      reg_read(RegRejectCode, value);
      if (int'(value[4:0]) != dgv_dpi_check_desc(zero) || value[4:0] != ReasonFrameSize) begin
        fail($sformatf(
             "SUBMIT of the reset descriptor: reason %0d, model %0d",
             value[4:0],
             dgv_dpi_check_desc(
                 zero
             )
             ));
      end
      expect_reject_bit();
    end else if (first_access == "read") begin
      reg_expect(RegId, IdValue);
    end else begin
      reg_write(RegJobId, 32'h0000_5A5A);
      reg_expect(RegJobId, 32'h0000_5A5A);
    end
    while (!background_done) @(posedge ctrl.clk);

    // Everything is back at its reset value
    reg_expect(RegStatus, 0);
    reg_expect(RegCompId, 0);
    reg_expect(RegIntStatus, 0);
    reg_expect(RegIntEnable, 0);
    reg_expect(RegFrame, 0);
    reg_expect(RegScratchSize, 0);
    enable_interrupts();

    // The same buffers again
    again = fresh_copy(running);
    submit(again, 0, code);
    again = fresh_copy(queued);
    submit(again, 0, code);
    collect_all();
  endtask

  // Every descriptor, status and record register at its reset value
  task expect_reset_values();
    for (int offset = RegImageBase; offset < 'h1E0; offset += 4) begin
      if (is_descriptor_reg(offset)) reg_expect(offset, 0);
    end
    reg_expect(RegStatus, 0);
    reg_expect(RegIntStatus, 0);
    reg_expect(RegIntEnable, 0);
    reg_expect(RegRejectCode, 0);
    reg_expect(RegCompId, 0);
  endtask

  // ---------------------------------------------------------------------------
  // regs: register map, reset values, strobes, responses and interrupts
  // ---------------------------------------------------------------------------
  task test_regs();
    logic [31:0] value;
    logic [31:0] expected[int];
    int unmapped[$] = '{
        'h004,
        'h01C,
        'h030,
        'h0FC,
        'h12C,
        'h144,
        'h154,
        'h164,
        'h174,
        'h17C,
        'h1A4,
        'h1BC,
        'h1E0,
        'h2FC,
        'h300,
        'hFFC
    };

    // First cycle after reset
    driver.fast_next = 1;
    reg_expect(RegId, IdValue);

    expect_reset_values();
    reg_expect(RegCtrl, 0);

    // Every descriptor register with full and partial strobes
    for (int offset = RegImageBase; offset < 'h1E0; offset += 4) begin
      if (is_descriptor_reg(offset)) begin
        logic [31:0] data = $urandom;
        logic [ 3:0] lanes = 4'($urandom);
        logic [31:0] merged;
        reg_write(offset, data);
        expected[offset] = data & descriptor_mask(offset);
        data = $urandom;
        reg_write(offset, data, lanes);
        merged = expected[offset];
        for (int lane = 0; lane < 4; lane++) begin
          if (lanes[lane]) merged[lane*8+:8] = data[lane*8+:8];
        end
        expected[offset] = merged & descriptor_mask(offset);
      end
    end
    foreach (expected[offset]) reg_expect(offset, expected[offset]);

    // Read-only registers ignore writes
    reg_write(RegId, 32'h1234_5678);
    reg_expect(RegId, IdValue);
    reg_write(RegStatus, 32'hFFFF_FFFF);
    reg_expect(RegStatus, 0);
    reg_write(RegRejectCode, 32'h1F);
    reg_expect(RegRejectCode, 0);
    reg_write(RegCompId, 32'hFFFF_FFFF);
    reg_expect(RegCompId, 0);
    reg_write(RegCompCycles, 32'hFFFF_FFFF);
    reg_write(RegCompUpdates, 32'hFFFF_FFFF);

    // Unmapped offsets answer SLVERR and change nothing
    for (int i = 0; i < 8; i++) unmapped.push_back(4 * random_range('h3C0 / 4, 'hFFC / 4));
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value, RespSlverr);
      if (value !== 0) fail($sformatf("unmapped %h reads %h", unmapped[i], value));
      reg_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, RespSlverr);
    end
    foreach (expected[offset]) reg_expect(offset, expected[offset]);

    // COMP_POP with no record
    reg_write(RegCompPop, 32'hFFFF_FFFF);
    reg_expect(RegCompId, 0);
    reg_expect(RegStatus, 0);

    // Interrupt status and enable
    for (int offset = RegImageBase; offset < 'h1E0; offset += 4) begin
      if (is_descriptor_reg(offset)) reg_write(offset, 0);
    end
    reg_write(RegCtrl, 32'(1 << CtrlSubmitBit));
    reg_expect(RegRejectCode, ReasonFrameSize);
    reg_expect(RegIntStatus, 32'(1 << IntRejectBit));
    if (ctrl.irq !== 1'b0) fail("ctrl.irq with INT_ENABLE clear");
    reg_write(RegIntEnable, 32'hFFFF_FFFF);
    reg_expect(RegIntEnable, 32'hF);
    repeat (2) @(posedge ctrl.clk);
    if (ctrl.irq !== 1'b1) fail("no ctrl.irq with REJECT set and enabled");
    reg_write(RegIntEnable, 32'(1 << IntDoneBit));
    repeat (2) @(posedge ctrl.clk);
    if (ctrl.irq !== 1'b0) fail("ctrl.irq with REJECT set but not enabled");
    reg_write(RegIntStatus, 32'(1 << IntDoneBit));
    reg_expect(RegIntStatus, 32'(1 << IntRejectBit));
    reg_write(RegIntStatus, 32'(1 << IntRejectBit));
    reg_expect(RegIntStatus, 0);

    // Abort with nothing to do sets ABORT_DONE
    reg_write(RegIntEnable, 32'(1 << IntAbortDoneBit));
    reg_write(RegCtrl, 32'(1 << CtrlAbortBit));
    wait_interrupt_bit(IntAbortDoneBit, ctrl.cycle + 200);
    repeat (2) @(posedge ctrl.clk);
    if (ctrl.irq !== 1'b1) fail("no ctrl.irq with ABORT_DONE set and enabled");
    reg_write(RegIntStatus, 32'hF);
    repeat (2) @(posedge ctrl.clk);
    if (ctrl.irq !== 1'b0) fail("ctrl.irq after INT_STATUS was cleared");
    reg_expect(RegStatus, 0);

    // A job after the register traffic
    begin
      dgv_tb_job job = new_job();
      enable_interrupts();
      place_job(job);
      submit_ok(job);
      collect_all();
    end
  endtask

  `include "dgv_tb_tests_stress.svh"
  `include "dgv_tb_tests_held.svh"
  `include "dgv_tb_tests_abort.svh"
  `include "dgv_tb_tests_command.svh"
  `include "dgv_tb_tests_groups.svh"
  `include "dgv_tb_tests_flush.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  task main();
    string test;
    int    start;
    if (!$value$plusargs("TEST=%s", test)) test = "job";

    // Buffers below 4 GB, across 4 GB or high in the 40-bit space
    start = random_range(0, 2);
    heap  = start == 0 ? 64'h00_1000_0000 : (start == 1 ? 64'h00_FFFF_0000 : 64'h9A_4000_0000);
    $display("test %s, buffers from %h", test, heap);

    fork
      mem.run();
      watchdog();
    join_none
    ctrl.rst_n <= 1'b0;
    repeat (random_range(4, 16)) @(posedge ctrl.clk);
    ctrl.rst_n <= 1'b1;
    if (test != "regs") repeat (random_range(0, 3)) @(posedge ctrl.clk);

    case (test)
      "job":                  test_job();
      "util":                 test_util();
      "random":               test_random();
      "queue":                test_queue();
      "read_error":           test_bus_error(0);
      "write_error":          test_bus_error(1);
      "abort":                test_abort();
      "queue_full":           test_queue_full();
      "five_jobs":            test_five_jobs();
      "half_res_luts":        test_half_res_luts();
      "seeds_read":           test_seeds_read();
      "behind_tile":          test_behind_tile();
      "boundary_scoreboard":  test_boundary_scoreboard();
      "write_pressure":       test_write_pressure();
      "held_exports":         test_held_exports();
      "request_mux":          test_request_mux();
      "held_error":           test_held_error();
      "held_abort":           test_held_abort();
      "held_command":         test_held_command();
      "edge_groups":          test_edge_groups();
      "random_edge_groups":   test_random_edge_groups();
      "flush_points":         test_flush_points();
      "last_zigzag_abort":    test_last_zigzag_abort();
      "flush_error_tile_end": test_flush_error_tile_end();
      "abort_block_release":  test_abort_block_release();
      "abort_tile_end":       test_abort_tile_end();
      "reset_export":         test_reset_export();
      "reject":               test_reject();
      "reset":                test_reset();
      "regs":                 test_regs();
      default:                fail($sformatf("unknown test %s", test));
    endcase
    finish_test();
  endtask

  // Backstop for a sequence that waits on something other than a record; the log is
  // flushed as the run goes, so a run that is killed still shows how far it got
  task watchdog();
    while (ctrl.cycle < max_cycles) begin
      repeat (10_000) @(posedge ctrl.clk);
      if (ctrl.cycle % 200_000 < 10_000) begin
        $display("[cycle %0d] %0d jobs pending, %0d reads and %0d writes outstanding", ctrl.cycle,
                 pending.size(), mem.reads_outstanding(), mem.writes_outstanding());
      end
      $fflush();
    end
    $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  endtask
endclass
