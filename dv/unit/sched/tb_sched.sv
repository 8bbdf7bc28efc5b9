// =============================================================================
// tb_sched.sv  Unit testbench of the tile and level scheduler
// =============================================================================

// The expected tile grid, level sizes and level order come from the
// reference model's tile functions. Engines, DMAs and the register block are
// behavioural stand-ins.
// Helpers take whole ints and descriptors and use part of them
/* verilator lint_off UNUSEDSIGNAL */
module tb_sched;
  import dgv_pkg::*;

  localparam int WatchdogCycles = 5_000_000;
  localparam int JobLimit = 400_000;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_sched_job_shape(
    input  int algorithm,
    input  int levels,
    input  int half_res,
    input  int median_en,
    input  int uniq_thresh,
    output int finest,
    output int count,
    output int post_pass
  );
  import "DPI-C" function int tb_sched_outer_iterations(
    input int algorithm,
    input int outer,
    input int level
  );
  import "DPI-C" function void tb_sched_level_size(
    input  int width,
    input  int height,
    input  int level,
    output int level_width,
    output int level_height
  );
  import "DPI-C" function int tb_sched_tile_height(input int level);
  import "DPI-C" function longint tb_sched_raw_offset(
    input int width,
    input int height,
    input int algorithm,
    input int levels,
    input int half_res,
    input int disp_range,
    input int overlap,
    input int tile_width[NumLevels]
  );
  import "DPI-C" function int tb_sched_tile_count(
    input int size,
    input int tile,
    input int overlap
  );
  import "DPI-C" function void tb_sched_tile_span(
    input  int size,
    input  int tile,
    input  int overlap,
    input  int index,
    output int start,
    output int extent,
    output int core_start,
    output int core_end
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors = 0;
  int   engine_cycles = 20;
  int   post_cycles = 40;

  dgv_job_if job ();
  dgv_tile_if engine[NumEngines] ();
  dgv_post_if post[2] ();
  dgv_dma_ctrl_if rd_ctrl ();
  dgv_dma_ctrl_if wr_ctrl ();

  dgv_sched dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .engine       (engine),
      .post_filter  (post[0]),
      .post_upsample(post[1]),
      .rd_ctrl      (rd_ctrl),
      .wr_ctrl      (wr_ctrl)
  );

  for (genvar index = 0; index < 2; index++) begin : g_post
    tb_sched_post u_post (
        .clk       (clk),
        .rst_n     (rst_n),
        .max_cycles(post_cycles),
        .port      (post[index])
    );
  end

  for (genvar index = 0; index < NumEngines; index++) begin : g_engine
    tb_sched_engine u_engine (
        .clk       (clk),
        .rst_n     (rst_n),
        .max_cycles(engine_cycles),
        .port      (engine[index])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle++;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // DMA stand-ins
  // ---------------------------------------------------------------------------
  // A DMA is busy for short random spells and, after an error, until every
  // outstanding response is back.
  int   rd_busy;
  int   wr_busy;
  logic rd_error_pulse = 1'b0;
  logic wr_error_pulse = 1'b0;

  assign rd_ctrl.idle  = (rd_busy == 0);
  assign wr_ctrl.idle  = (wr_busy == 0);
  assign rd_ctrl.error = rd_error_pulse;
  assign wr_ctrl.error = wr_error_pulse;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= 0;
      wr_busy <= 0;
    end else begin
      if (rd_busy != 0) rd_busy <= rd_busy - 1;
      else if (!rd_ctrl.stop && $urandom_range(0, 15) == 0) rd_busy <= $urandom_range(1, 12);
      if (wr_busy != 0) wr_busy <= wr_busy - 1;
      else if (!wr_ctrl.stop && $urandom_range(0, 15) == 0) wr_busy <= $urandom_range(1, 12);
      if (rd_error_pulse) rd_busy <= $urandom_range(5, 40);
      if (wr_error_pulse) wr_busy <= $urandom_range(5, 40);
    end
  end

  // The DMA flush comes only with stop
  a_flush_with_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_ctrl.flush || wr_ctrl.flush) |-> (rd_ctrl.stop && wr_ctrl.stop))
  else $error("DMA flush without stop");

  // ---------------------------------------------------------------------------
  // Register block stand-in
  // ---------------------------------------------------------------------------
  job_desc_t pending        [$];
  logic      start_valid;
  job_desc_t current;
  status_e   current_status;
  logic      abort;
  logic      running;
  int        start_cycle;
  int        jobs_done;

  assign job.start_valid = start_valid;
  assign job.desc        = current;
  assign job.abort       = abort && running;

  // ---------------------------------------------------------------------------
  // Expected tiles of the running job
  // ---------------------------------------------------------------------------
  typedef int tile_key_t;

  int                         finest;
  int                         level_count;
  int                         post_pass;
  int                         top_level;
  int                         level_now;
  int                         level_width       [ NumLevels];
  int                         level_height      [ NumLevels];
  int                         count_x           [ NumLevels];
  int                         count_y           [ NumLevels];
  int                         outer_count       [ NumLevels];
  int                         done_iter         [tile_key_t];
  int                         issued_iter       [tile_key_t];
  bit                         in_flight         [tile_key_t];
  tile_key_t                  engine_order      [NumEngines] [$];
  int                         order_iter        [NumEngines] [$];
  int                         released_count    [NumEngines];
  int                         done_count        [NumEngines];
  tile_key_t                  engine_tiles      [NumEngines] [$];
  int                         engine_used       [NumEngines];
  logic      [CountWidth-1:0] update_sum;
  int                         overlapped = 0;
  bit                         fault_sampled;
  bit                         fault_armed;
  int                         faults_with_queue;

  function automatic tile_key_t key(input int level, input int row, input int col);
    return (level << 24) | (row << 12) | col;
  endfunction

  function automatic void plan_job(input job_desc_t desc);
    tb_sched_job_shape(int'(desc.algorithm), int'(desc.levels), int'(desc.half_res),
                       int'(desc.median_en), int'(desc.uniq_thresh), finest, level_count,
                       post_pass);
    top_level = finest + level_count - 1;
    level_now = -1;
    for (int level = finest; level <= top_level; level++) begin
      tb_sched_level_size(int'(desc.width), int'(desc.height), level, level_width[level],
                          level_height[level]);
      count_x[level] =
          tb_sched_tile_count(level_width[level], int'(desc.tile_width[level]), int'(desc.overlap));
      count_y[level] =
          tb_sched_tile_count(level_height[level], tb_sched_tile_height(level), int'(desc.overlap));
      outer_count[level] =
          tb_sched_outer_iterations(int'(desc.algorithm), int'(desc.outer[level]), level);
    end
    done_iter.delete();
    issued_iter.delete();
    in_flight.delete();
    for (int index = 0; index < NumEngines; index++) begin
      engine_tiles[index].delete();
      engine_used[index] = 0;
      forget_order(index);
    end
    update_sum = '0;
  endfunction

  function automatic int iteration_done(input tile_key_t tile);
    return done_iter.exists(tile) ? done_iter[tile] : 0;
  endfunction

  function automatic int iteration_issued(input tile_key_t tile);
    return issued_iter.exists(tile) ? issued_iter[tile] : 0;
  endfunction

  function automatic bit level_issued(input int level);
    for (int row = 0; row < count_y[level]; row++) begin
      for (int col = 0; col < count_x[level]; col++) begin
        if (iteration_issued(key(level, row, col)) != outer_count[level]) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void forget_order(input int index);
    engine_order[index].delete();
    order_iter[index].delete();
    released_count[index] = 0;
    done_count[index]     = 0;
  endfunction

  // A released tile reads its neighbours' previous iteration and the level above
  function automatic void check_release(input int index, input int position);
    tile_key_t tile = engine_order[index][position];
    int        iter = order_iter[index][position];
    int        level = tile >> 24;
    int        row = (tile >> 12) & 'hFFF;
    int        col = tile & 'hFFF;
    string     name;
    name = $sformatf("tile L%0d (%0d, %0d) iteration %0d released", level, col, row, iter);
    if (level != top_level && !level_complete(level + 1)) begin
      fail($sformatf("%s before level %0d finished", name, level + 1));
    end
    if (iteration_done(tile) != iter - 1) begin
      fail($sformatf("%s after iteration %0d finished", name, iteration_done(tile)));
    end
    if (row > 0 && iteration_done(key(level, row - 1, col)) < iter - 1)
      fail({name, " before north"});
    if (col > 0 && iteration_done(key(level, row, col - 1)) < iter - 1)
      fail({name, " before west"});
    if (row + 1 < count_y[level] && iteration_done(key(level, row + 1, col)) < iter - 1) begin
      fail({name, " before south"});
    end
    if (col + 1 < count_x[level] && iteration_done(key(level, row, col + 1)) < iter - 1) begin
      fail({name, " before east"});
    end
  endfunction

  function automatic void tile_released(input int index);
    if (released_count[index] < engine_order[index].size()) begin
      check_release(index, released_count[index]);
    end
    released_count[index]++;
  endfunction

  function automatic bit level_complete(input int level);
    for (int row = 0; row < count_y[level]; row++) begin
      for (int col = 0; col < count_x[level]; col++) begin
        tile_key_t tile = key(level, row, col);
        if (iteration_done(tile) != outer_count[level]) return 0;
      end
    end
    return 1;
  endfunction

  function automatic logic [1:0] expected_side(input bit image_edge, input int iter);
    if (image_edge || current.algorithm == AlgoBlock) return SideZero;
    return (iter == 1) ? SideInit : SideImport;
  endfunction

  // A tile taken by an engine, against the model's grid and the dependency rule
  function automatic void check_tile(input int index, input tile_cmd_t cmd);
    int level = int'(cmd.level);
    int row = int'(cmd.tile_row);
    int col = int'(cmd.tile_col);
    int iter = int'(cmd.outer_iter);
    int start_x, extent_x, core_x0, core_x1;
    int start_y, extent_y, core_y0, core_y1;
    tile_key_t tile;
    out_kind_e kind;
    string name;

    name = $sformatf("tile L%0d (%0d, %0d) iteration %0d", level, col, row, iter);
    if (fault_armed) fail({name, " taken after the job failed"});

    // Levels run from the coarsest down, each issued after every tile of the
    // one above, and released after the one above has finished
    if (level != level_now) begin
      if (level_now == -1 ? (level != top_level) : (level != level_now - 1 || level < finest)) begin
        fail($sformatf("%s out of level order (level %0d running)", name, level_now));
        return;
      end
      if (level_now != -1 && !level_issued(level_now)) begin
        fail($sformatf("%s before level %0d was issued", name, level_now));
      end
      level_now = level;
    end
    if (row >= count_y[level] || col >= count_x[level] || iter < 1 || iter > outer_count[level]) begin
      fail({name, " outside the level's grid"});
      return;
    end

    // Each tile once per outer iteration, issued after its neighbours'
    // previous one was issued, and released after it finished
    tile = key(level, row, col);
    if (iteration_issued(tile) != iter - 1) begin
      fail($sformatf("%s issued after iteration %0d", name, iteration_issued(tile)));
    end
    if (row > 0 && iteration_issued(key(level, row - 1, col)) < iter - 1)
      fail({name, " issued before north"});
    if (col > 0 && iteration_issued(key(level, row, col - 1)) < iter - 1)
      fail({name, " issued before west"});
    if (row + 1 < count_y[level] && iteration_issued(key(level, row + 1, col)) < iter - 1) begin
      fail({name, " issued before south"});
    end
    if (col + 1 < count_x[level] && iteration_issued(key(level, row, col + 1)) < iter - 1) begin
      fail({name, " issued before east"});
    end
    issued_iter[tile] = iter;
    engine_order[index].push_back(tile);
    order_iter[index].push_back(iter);
    if (engine_order[index].size() <= released_count[index]) begin
      check_release(index, engine_order[index].size() - 1);
    end
    // Count tiles that start while the previous iteration is still running
    for (int other = 0; other < NumEngines; other++) begin
      for (int slot = 0; slot < engine_tiles[other].size(); slot++) begin
        if (iteration_done(engine_tiles[other][slot]) + 1 == iter - 1) begin
          overlapped++;
          break;
        end
      end
    end
    in_flight[tile] = 1;
    engine_tiles[index].push_back(tile);
    engine_used[index]++;

    // Geometry
    tb_sched_tile_span(level_width[level], int'(current.tile_width[level]), int'(current.overlap),
                       col, start_x, extent_x, core_x0, core_x1);
    tb_sched_tile_span(level_height[level], tb_sched_tile_height(level), int'(current.overlap), row,
                       start_y, extent_y, core_y0, core_y1);
    if (int'(cmd.x0) != start_x || int'(cmd.cols) != extent_x || int'(cmd.core_x0) != core_x0
        || int'(cmd.core_x1) != core_x1) begin
      fail($sformatf(
           "%s columns %0d+%0d core %0d..%0d, expected %0d+%0d core %0d..%0d",
           name,
           cmd.x0,
           cmd.cols,
           cmd.core_x0,
           cmd.core_x1,
           start_x,
           extent_x,
           core_x0,
           core_x1
           ));
    end
    if (int'(cmd.y0) != start_y || int'(cmd.rows) != extent_y || int'(cmd.core_y0) != core_y0
        || int'(cmd.core_y1) != core_y1) begin
      fail($sformatf(
           "%s rows %0d+%0d core %0d..%0d, expected %0d+%0d core %0d..%0d",
           name,
           cmd.y0,
           cmd.rows,
           cmd.core_y0,
           cmd.core_y1,
           start_y,
           extent_y,
           core_y0,
           core_y1
           ));
    end
    if (int'(cmd.level_width) != level_width[level] || int'(cmd.level_height) != level_height[level]) begin
      fail($sformatf("%s level size %0dx%0d", name, cmd.level_width, cmd.level_height));
    end

    // Sides, seeding and output
    if (cmd.side[EdgeNorth] != expected_side(
            row == 0, iter
        ) || cmd.side[EdgeSouth] != expected_side(
            row == count_y[level] - 1, iter
        ) || cmd.side[EdgeWest] != expected_side(
            col == 0, iter
        ) || cmd.side[EdgeEast] != expected_side(
            col == count_x[level] - 1, iter
        )) begin
      fail($sformatf("%s sides %b", name, cmd.side));
    end
    if (cmd.seeded != (current.algorithm == AlgoHierarchical && level != top_level)) begin
      fail({name, " seeded flag"});
    end
    if (iter != outer_count[level]) kind = OutNone;
    else if (level != finest) kind = OutSeed;
    else kind = (post_pass != 0) ? OutRaw : OutMaps;
    if (cmd.out_kind != kind)
      fail($sformatf("%s output %0d, expected %0d", name, cmd.out_kind, kind));
  endfunction

  function automatic void tile_done(input int index, input logic [CountWidth-1:0] updates);
    tile_key_t tile;
    if (engine_tiles[index].size() == 0) begin
      fail($sformatf("engine %0d done without a tile", index));
      return;
    end
    tile            = engine_tiles[index].pop_front();
    if (done_count[index] >= released_count[index]) begin
      fail($sformatf("engine %0d finished a tile before its release", index));
    end
    done_count[index]++;
    done_iter[tile] = iteration_done(tile) + 1;
    in_flight[tile] = 0;
    update_sum      = update_sum + updates;
  endfunction

  for (genvar index = 0; index < NumEngines; index++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n && running) begin
        if (engine[index].done) tile_done(index, engine[index].updates);
        if (engine[index].proceed) tile_released(index);
        if (engine[index].cmd_valid && engine[index].cmd_ready) begin
          check_tile(index, engine[index].cmd);
          if (engine[index].desc !== current) fail($sformatf("engine %0d descriptor", index));
        end
        if (engine[index].flush) begin
          engine_tiles[index].delete();
          forget_order(index);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Post-pass
  // ---------------------------------------------------------------------------
  // Each unit starts once per post-pass job, after every tile of the job and
  // every write, with the job's descriptor and the model's raw map base
  int post_starts[2];
  int post_dones[2];
  int post_runs = 0;
  bit post_flushed;

  function automatic void post_started(input int index, input job_desc_t desc, input addr_t base);
    int tile_width[NumLevels];
    addr_t raw_base;
    post_starts[index]++;
    if (post_pass == 0)
      fail($sformatf("post unit %0d started for a job without a post-pass", index));
    if (fault_armed) fail($sformatf("post unit %0d started after the job failed", index));
    for (int level = finest; level <= top_level; level++) begin
      if (!level_complete(level))
        fail($sformatf("post unit %0d started before level %0d", index, level));
    end
    if (!engine[0].idle || !engine[1].idle) begin
      fail($sformatf("post unit %0d started while an engine was busy", index));
    end
    if (desc !== current) fail($sformatf("post unit %0d descriptor", index));
    foreach (tile_width[level]) tile_width[level] = int'(current.tile_width[level]);
    raw_base = current.scratch_base + addr_t'(tb_sched_raw_offset(
        int'(current.width),
        int'(current.height),
        int'(current.algorithm),
        int'(current.levels),
        int'(current.half_res),
        int'(current.disp_range),
        int'(current.overlap),
        tile_width
    ));
    if (base !== raw_base) begin
      fail($sformatf("post unit %0d raw base %h, expected %h", index, base, raw_base));
    end
  endfunction

  function automatic void post_event(input int index, input logic done, input logic flush);
    if (done) post_dones[index]++;
    if (flush) post_flushed = 1;
  endfunction

  for (genvar index = 0; index < 2; index++) begin : g_post_monitor
    always @(posedge clk) begin
      if (rst_n && running) begin
        if (post[index].start_valid && post[index].start_ready)
          post_started(index, post[index].desc, post[index].raw_base);
        post_event(index, post[index].done, post[index].flush);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job start and completion
  // ---------------------------------------------------------------------------
  initial begin
    jobs_done = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        start_valid <= 1'b0;
        running     <= 1'b0;
        abort       <= 1'b0;
      end else begin
        if (!running && !start_valid && pending.size() != 0) begin
          current <= pending.pop_front();
          current_status = StatusOk;
          fault_sampled  = 0;
          fault_armed    = 0;
          start_valid <= 1'b1;
        end
        if (start_valid && job.start_ready) begin
          start_valid <= 1'b0;
          running     <= 1'b1;
          start_cycle <= cycle;
          plan_job(current);
          post_starts  = '{0, 0};
          post_dones   = '{0, 0};
          post_flushed = 0;
        end
        if (job.done_valid) begin
          if (!running) fail("done without a running job");
          check_job_end();
          running <= 1'b0;
          abort   <= 1'b0;
          jobs_done++;
        end
      end
    end
  end

  function automatic void check_job_end();
    if (job.done_status != current_status) begin
      fail($sformatf(
           "job %0d status %0d, expected %0d", current.job_id, job.done_status, current_status));
    end
    if (job.done_cycles != CountWidth'(cycle - start_cycle)) begin
      fail($sformatf(
           "job %0d cycles %0d, expected %0d", current.job_id, job.done_cycles, cycle - start_cycle
           ));
    end
    if (current_status == StatusOk) begin
      for (int level = finest; level <= top_level; level++) begin
        if (!level_complete(level))
          fail($sformatf("job %0d level %0d not finished", current.job_id, level));
      end
      if (job.done_updates != update_sum) begin
        fail($sformatf(
             "job %0d updates %0d, expected %0d", current.job_id, job.done_updates, update_sum));
      end
      if (count_x[finest] * count_y[finest] > 1 && (engine_used[0] == 0 || engine_used[1] == 0)) begin
        fail($sformatf("job %0d used one engine only", current.job_id));
      end
      for (int index = 0; index < 2; index++) begin
        if (post_starts[index] != post_pass || post_dones[index] != post_pass) begin
          fail($sformatf(
               "job %0d post unit %0d started %0d and done %0d times, expected %0d",
               current.job_id,
               index,
               post_starts[index],
               post_dones[index],
               post_pass
               ));
        end
      end
      if (post_pass != 0) post_runs++;
    end else if (!post_flushed && (post_starts[0] != 0 || post_starts[1] != 0)) begin
      fail($sformatf("job %0d ended without flushing its post-pass", current.job_id));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  int job_number = 0;

  function automatic job_desc_t make_job(input algo_e algorithm, input int width, input int height,
                                         input int tile_width, input int overlap, input int levels,
                                         input int half_res, input int outer);
    job_desc_t desc = '0;
    desc.job_id       = 16'(++job_number);
    desc.width        = XWidth'(width);
    desc.height       = YWidth'(height);
    desc.algorithm    = algorithm;
    desc.levels       = LevelWidth'(levels);
    desc.half_res     = half_res[0];
    desc.disp_range   = 8'd64;
    desc.iterations   = 6'd8;
    desc.overlap      = OverlapWidth'(overlap);
    desc.scratch_base = addr_t'({8'($urandom), 20'($urandom)}) << 12;
    for (int level = 0; level < NumLevels; level++) begin
      desc.tile_width[level] = XWidth'(tile_width);
      desc.outer[level]      = OuterWidth'(outer);
    end
    return desc;
  endfunction

  task automatic queue_job(input job_desc_t desc);
    pending.push_back(desc);
  endtask

  task automatic wait_jobs(input int count);
    int guard = 0;
    while (jobs_done < count) begin
      @(negedge clk);
      if (++guard > JobLimit * 4) $fatal(1, "jobs did not finish");
    end
  endtask

  // Random legal job with a bounded number of tiles
  function automatic job_desc_t random_job();
    job_desc_t desc;
    algo_e algorithm = algo_e'($urandom_range(0, 2));
    int half_res = $urandom_range(0, 1);
    int levels = (algorithm == AlgoHierarchical) ? $urandom_range(1, 4 - half_res) : 1;
    int width = $urandom_range(64, 2048);
    int height = $urandom_range(32, 1280);
    int overlap;
    int limit = 31;
    int size_x;
    int size_y;

    // Level sizes of at least 8x4
    for (int level = half_res; level < half_res + levels; level++) begin
      tb_sched_level_size(width, height, level, size_x, size_y);
      if (size_x < 8 || size_y < 4) levels = level - half_res;
    end
    if (levels == 0) levels = 1;
    desc = make_job(algorithm, width, height, 16, 0, levels, half_res, 1);
    for (int level = half_res; level < half_res + levels; level++) begin
      tb_sched_level_size(width, height, level, size_x, size_y);
      desc.tile_width[level] = XWidth'(2 * $urandom_range((size_x / 24 + 9) / 2, 1024));
      desc.outer[level] = OuterWidth'($urandom_range(1, 3));
      limit = (tb_sched_tile_height(level) / 2 < limit) ? tb_sched_tile_height(level) / 2 : limit;
      limit = (int'(desc.tile_width[level]) / 2 < limit) ? int'(desc.tile_width[level]) / 2 : limit;
    end
    overlap          = 2 * $urandom_range(0, (limit - 1) / 2);
    desc.overlap     = OverlapWidth'(overlap);
    desc.median_en   = 1'($urandom_range(0, 1));
    desc.uniq_thresh = 8'($urandom_range(0, 1) * $urandom_range(1, 255));
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_block();
    queue_job(make_job(AlgoBlock, 256, 128, 64, 0, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 1000, 200, 96, 6, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 333, 116, 64, 8, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 64, 32, 16, 0, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 2048, 1280, 2048, 30, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 1281, 801, 130, 14, 1, 1, 1));
    queue_job(make_job(AlgoBlock, 100, 70, 16, 6, 1, 0, 1));
    begin
      job_desc_t desc = make_job(AlgoBlock, 640, 480, 200, 20, 1, 0, 1);
      desc.median_en = 1'b1;
      queue_job(desc);
    end
    wait_jobs(8);
  endtask

  // 116 rows, H = 64 and OV = 8: rows 0-63 and 56-115, cores 0-59 and 60-115
  tile_cmd_t rows_seen[$];

  task automatic test_rows_116();
    int first_rows[2] = '{0, 0};
    queue_job(make_job(AlgoBlock, 300, 116, 300, 8, 1, 0, 1));
    fork
      wait_jobs(1);
      forever begin
        @(posedge clk);
        for (int index = 0; index < NumEngines; index++) begin
          if (index == 0 && engine[0].cmd_valid && engine[0].cmd_ready)
            rows_seen.push_back(engine[0].cmd);
          if (index == 1 && engine[1].cmd_valid && engine[1].cmd_ready)
            rows_seen.push_back(engine[1].cmd);
        end
      end
    join_any
    disable fork;
    if (rows_seen.size() != 2) fail($sformatf("%0d tiles for 116 rows", rows_seen.size()));
    foreach (rows_seen[index]) begin
      tile_cmd_t cmd = rows_seen[index];
      if (cmd.tile_row < 2) first_rows[cmd.tile_row[0]] = 1;
      if (cmd.tile_row == 0 && (cmd.y0 != 0 || cmd.rows != 64 || cmd.core_y0 != 0 || cmd.core_y1 != 59)) begin
        fail($sformatf(
             "first tile row %0d+%0d core %0d..%0d", cmd.y0, cmd.rows, cmd.core_y0, cmd.core_y1));
      end
      if (cmd.tile_row == 1 && (cmd.y0 != 56 || cmd.rows != 60 || cmd.core_y0 != 60 || cmd.core_y1 != 115)) begin
        fail($sformatf(
             "second tile row %0d+%0d core %0d..%0d", cmd.y0, cmd.rows, cmd.core_y0, cmd.core_y1));
      end
    end
    if (first_rows[0] == 0 || first_rows[1] == 0) fail("tile rows 0 and 1 not both seen");
  endtask

  task automatic test_tile();
    queue_job(make_job(AlgoTile, 256, 128, 64, 0, 1, 0, 2));
    queue_job(make_job(AlgoTile, 256, 64, 64, 8, 1, 0, 3));
    queue_job(make_job(AlgoTile, 64, 300, 64, 4, 1, 0, 4));
    queue_job(make_job(AlgoTile, 100, 50, 128, 0, 1, 0, 3));
    queue_job(make_job(AlgoTile, 700, 333, 96, 10, 1, 1, 2));
    queue_job(make_job(AlgoTile, 1024, 64, 32, 2, 1, 0, 5));
    wait_jobs(6);
    $display("tiles started while the previous iteration ran: %0d", overlapped);
    if (overlapped == 0) fail("outer iterations never overlapped");
  endtask

  task automatic test_hier();
    job_desc_t desc;
    queue_job(make_job(AlgoHierarchical, 256, 128, 64, 0, 3, 0, 2));
    queue_job(make_job(AlgoHierarchical, 640, 400, 64, 6, 4, 0, 2));
    queue_job(make_job(AlgoHierarchical, 640, 400, 48, 2, 4, 1, 1));
    desc = make_job(AlgoHierarchical, 1280, 800, 128, 6, 3, 0, 1);
    desc.outer[0] = 2;
    desc.outer[1] = 3;
    desc.outer[2] = 1;
    desc.tile_width[2] = 32;
    queue_job(desc);
    queue_job(make_job(AlgoHierarchical, 300, 116, 64, 8, 1, 0, 2));
    wait_jobs(5);
    $display("tiles started while the previous iteration ran: %0d", overlapped);
    if (overlapped == 0) fail("outer iterations never overlapped");
  endtask

  // A fault counts for the running job unless that job is already done; the
  // scheduler samples it at the next rising edge and may still hand over a
  // command at that edge
  localparam time Settle = 100ps;

  initial begin
    forever begin
      @(negedge clk);
      if (fault_sampled) fault_armed = 1;
    end
  end

  task automatic fault_after(input int cycles, input int kind);
    status_e status;
    repeat (cycles) @(negedge clk);
    #Settle;
    status = (kind == 1) ? StatusWriteError : (kind == 2) ? StatusAborted : StatusReadError;
    if (running && !job.done_valid) begin
      if (current_status == StatusOk) begin
        current_status = status;
        if (pending.size() != 0) faults_with_queue++;
      end
      fault_sampled = 1;
      if (kind >= 2) abort = 1'b1;
    end
    rd_error_pulse = (kind == 0) || (kind == 3);
    wr_error_pulse = (kind == 1) || (kind == 3);
    @(negedge clk);
    rd_error_pulse = 1'b0;
    wr_error_pulse = 1'b0;
  endtask

  task automatic test_fault(input int kind);
    int done_before;
    faults_with_queue = 0;
    for (int round = 0; round < 4; round++) begin
      done_before = jobs_done;
      queue_job(make_job(round[0] ? AlgoTile : AlgoBlock, 1024, 512, 64, 4, 1, 0, 2));
      queue_job(make_job(AlgoBlock, 256, 128, 64, 0, 1, 0, 1));
      wait (running);
      fault_after($urandom_range(1, 400), kind);
      wait_jobs(done_before + 2);
    end

    // Second fault during the drain is ignored
    done_before = jobs_done;
    queue_job(make_job(AlgoBlock, 1024, 512, 64, 4, 1, 0, 1));
    queue_job(make_job(AlgoBlock, 256, 128, 64, 0, 1, 0, 1));
    wait (running);
    fault_after(100, kind);
    fault_after(2, (kind == 0) ? 1 : 0);
    wait_jobs(done_before + 2);
    if (faults_with_queue < 4) fail($sformatf("%0d faults met a queued job", faults_with_queue));
  endtask

  // Post-pass jobs, some failing while a post unit runs
  task automatic test_post();
    int done_before;
    post_cycles = 300;
    for (int round = 0; round < 12; round++) begin
      job_desc_t desc = make_job(
          round[0] ? AlgoTile : AlgoBlock, 256, 128, 64, 4, 1, int'(round[1]), 1
      );
      desc.median_en = 1'(round[2]);
      desc.uniq_thresh = 8'((round % 3) * 40);
      done_before = jobs_done;
      queue_job(desc);
      if (round >= 6) begin
        wait (post[0].start_valid || post[1].start_valid || job.done_valid);
        fault_after($urandom_range(0, 200), round % 4);
      end
      wait_jobs(done_before + 1);
    end
    if (post_runs < 5) fail($sformatf("%0d post-passes completed", post_runs));
  endtask

  task automatic test_random();
    int count;
    if (!$value$plusargs("jobs=%d", count)) count = 40;
    for (int index = 0; index < count; index++) begin
      int kind = $urandom_range(0, 9);
      int done_before = jobs_done;
      engine_cycles = $urandom_range(1, 40);
      post_cycles   = $urandom_range(0, 400);
      queue_job(random_job());
      if (kind >= 6) begin
        wait (running);
        fault_after($urandom_range(0, 3000), (kind == 9) ? $urandom_range(2, 3) : kind - 6);
      end
      wait_jobs(done_before + 1);
    end
  endtask

  initial begin
    string test;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "block";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "block":  test_block();
      "rows":   test_rows_116();
      "tile":   test_tile();
      "hier":   test_hier();
      "read":   test_fault(0);
      "write":  test_fault(1);
      "abort":  test_fault(2);
      "both":   test_fault(3);
      "post":   test_post();
      "random": test_random();
      default:  $fatal(1, "unknown test %s", test);
    endcase

    repeat (10) @(negedge clk);
    if (pending.size() != 0 || running) fail("jobs left over");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED: %0d jobs", jobs_done);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
