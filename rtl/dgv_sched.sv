// =============================================================================
// dgv_sched.sv  Tile and level scheduler
// =============================================================================

// Two walks are open at a time, for the lowest unfinished outer iteration
// (lo) and the next one (hi), and each sits in the walk of its iteration's
// parity. A tile is issued before the data that it reads are written, and
// released to its engine's boundary unit once they are. Every lo tile is
// released at issue because iteration lo - 1 has finished. A hi tile is
// issued once the lo walk has passed its last neighbour in raster order, and
// released once no lo tile up to that neighbour is in flight, which the tags
// of the tiles in flight show without a table. Export write responses are
// taken to be part of the engine's done. Once every tile of a level has been
// issued the next level starts, and the tiles still in flight are marked
// prior. No tile is released while a prior tile is in flight, because a
// level reads the seeds of the level above. A job with a post-pass starts
// the post-filter and the upsampler once every raw map write has its
// response.
module dgv_sched
  import dgv_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          dgv_job_if.sched      job,
          dgv_tile_if.sched     engine       [NumEngines],
          dgv_post_if.sched     post_filter,
          dgv_post_if.sched     post_upsample,
          dgv_dma_ctrl_if.sched rd_ctrl,
          dgv_dma_ctrl_if.sched wr_ctrl
);

  localparam int EngineDepth = 2;
  localparam int Walks = 2;
  localparam int DrainCycles = 2;
  localparam int PostUnits = 2;

  typedef enum logic [2:0] {
    StateIdle,
    StateLevelSetup,
    StateLevelArm,
    StateRun,
    StateFinish,
    StatePost,
    StateDrain,
    StateDone
  } state_e;

  typedef struct packed {
    logic                  prior;
    logic                  released;
    logic [OuterWidth-1:0] iter;
    logic [YWidth-1:0]     row;
    logic [XWidth-1:0]     col;
    logic [YWidth-1:0]     dep_row;
    logic [XWidth-1:0]     dep_col;
  } tag_t;

  state_e                  state;

  // ---------------------------------------------------------------------------
  // Job parameters
  // ---------------------------------------------------------------------------
  logic                    finest;
  logic   [LevelWidth-1:0] top_level;
  logic                    block_based;
  logic                    hierarchical;
  logic                    post_pass;
  logic   [LevelWidth-1:0] start_level;

  // Coarsest level f + N - 1, where block and tile jobs have N = 1
  assign start_level = LevelWidth'(job.desc.half_res)
      + ((job.desc.algorithm == AlgoHierarchical) ? job.desc.levels : LevelWidth'(1))
      - LevelWidth'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finest       <= 1'b0;
      top_level    <= '0;
      block_based  <= 1'b0;
      hierarchical <= 1'b0;
      post_pass    <= 1'b0;
    end else if (job.start_valid && job.start_ready) begin
      finest       <= job.desc.half_res;
      top_level    <= start_level;
      block_based  <= (job.desc.algorithm == AlgoBlock);
      hierarchical <= (job.desc.algorithm == AlgoHierarchical);
      post_pass    <= job.desc.half_res || job.desc.median_en || (job.desc.uniq_thresh != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Level parameters
  // ---------------------------------------------------------------------------
  logic      [  LevelWidth-1:0] level;
  logic      [      XWidth-1:0] level_width;
  logic      [      YWidth-1:0] level_height;
  logic      [      XWidth-1:0] tile_width;
  logic      [      RowWidth:0] tile_height;
  logic      [      XWidth-1:0] pitch_x;
  logic      [      YWidth-1:0] pitch_y;
  logic      [OverlapWidth-2:0] half_overlap;
  logic      [  OuterWidth-1:0] outer_count;
  logic                         seeded;
  out_kind_e                    out_last;
  logic      [      XWidth-1:0] setup_width;
  logic      [      YWidth-1:0] setup_height;
  logic      [      RowWidth:0] setup_tile_height;
  logic      [      XWidth-1:0] setup_tile_width;
  logic      [  OuterWidth-1:0] setup_outer;

  // Level sizes W_l = ceil(W0 / 2^l), and the level's own fields
  always_comb begin
    setup_width       = job.desc.width;
    setup_height      = job.desc.height;
    setup_tile_height = (RowWidth + 1)'(TileHeight[0]);
    setup_tile_width  = job.desc.tile_width[0];
    setup_outer       = job.desc.outer[0];
    for (int index = 1; index < NumLevels; index++) begin
      if (level == LevelWidth'(index)) begin
        setup_tile_width = job.desc.tile_width[index];
        setup_outer = job.desc.outer[index];
        setup_width = XWidth'(({1'b0, job.desc.width} + (XWidth + 1)'((1 << index) - 1)) >> index);
        setup_height = YWidth'(({1'b0, job.desc.height} + (YWidth + 1)'((1 << index) - 1)) >> index);
        setup_tile_height = (RowWidth + 1)'(TileHeight[index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outer_count <= '0;
      seeded      <= 1'b0;
      out_last    <= OutNone;
    end else if (state == StateLevelSetup) begin
      outer_count <= block_based ? OuterWidth'(1) : setup_outer;
      seeded      <= hierarchical && (level != top_level);
      if (level != LevelWidth'(finest)) begin
        out_last <= OutSeed;
      end else begin
        out_last <= post_pass ? OutRaw : OutMaps;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == StateLevelSetup) begin
      level_width  <= setup_width;
      level_height <= setup_height;
      tile_width   <= setup_tile_width;
      tile_height  <= setup_tile_height;
      pitch_x      <= setup_tile_width - XWidth'(job.desc.overlap);
      pitch_y      <= YWidth'(setup_tile_height) - YWidth'(job.desc.overlap);
      half_overlap <= job.desc.overlap[OverlapWidth-1:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Walks
  // ---------------------------------------------------------------------------
  logic [OuterWidth-1:0] lo_iter;
  logic                  lo_walk;
  logic                  hi_walk;
  logic [     Walks-1:0] walk_arm;
  logic [OuterWidth-1:0] walk_arm_iter  [Walks];
  logic [     Walks-1:0] walk_advance;
  logic                  walk_clear;
  logic [     Walks-1:0] walking;
  logic [OuterWidth-1:0] walk_iter      [Walks];
  logic [    XWidth-1:0] walk_col       [Walks];
  logic [    YWidth-1:0] walk_row       [Walks];
  logic [     Walks-1:0] tile_valid;
  logic [    XWidth-1:0] tile_x0        [Walks];
  logic [    YWidth-1:0] tile_y0        [Walks];
  logic [    XWidth-1:0] tile_cols      [Walks];
  logic [    RowWidth:0] tile_rows      [Walks];
  logic [    XWidth-1:0] tile_core_x0   [Walks];
  logic [    XWidth-1:0] tile_core_x1   [Walks];
  logic [    YWidth-1:0] tile_core_y0   [Walks];
  logic [    YWidth-1:0] tile_core_y1   [Walks];
  logic [    XWidth-1:0] tile_col       [Walks];
  logic [    YWidth-1:0] tile_row       [Walks];
  logic [     Walks-1:0] tile_first_col;
  logic [     Walks-1:0] tile_last_col;
  logic [     Walks-1:0] tile_first_row;
  logic [     Walks-1:0] tile_last_row;
  logic [    XWidth-1:0] tile_dep_col   [Walks];
  logic [    YWidth-1:0] tile_dep_row   [Walks];

  for (genvar walk = 0; walk < Walks; walk++) begin : g_walk
    dgv_sched_grid u_grid (
        .clk         (clk),
        .rst_n       (rst_n),
        .level_width (level_width),
        .level_height(level_height),
        .tile_width  (tile_width),
        .tile_height (tile_height),
        .pitch_x     (pitch_x),
        .pitch_y     (pitch_y),
        .half_overlap(half_overlap),
        .arm         (walk_arm[walk]),
        .arm_iter    (walk_arm_iter[walk]),
        .advance     (walk_advance[walk]),
        .clear       (walk_clear),
        .walking     (walking[walk]),
        .iter        (walk_iter[walk]),
        .walk_col    (walk_col[walk]),
        .walk_row    (walk_row[walk]),
        .tile_valid  (tile_valid[walk]),
        .x0          (tile_x0[walk]),
        .y0          (tile_y0[walk]),
        .cols        (tile_cols[walk]),
        .rows        (tile_rows[walk]),
        .core_x0     (tile_core_x0[walk]),
        .core_x1     (tile_core_x1[walk]),
        .core_y0     (tile_core_y0[walk]),
        .core_y1     (tile_core_y1[walk]),
        .tile_col    (tile_col[walk]),
        .tile_row    (tile_row[walk]),
        .first_col   (tile_first_col[walk]),
        .last_col    (tile_last_col[walk]),
        .first_row   (tile_first_row[walk]),
        .last_row    (tile_last_row[walk]),
        .dep_col     (tile_dep_col[walk]),
        .dep_row     (tile_dep_row[walk])
    );
  end

  assign lo_walk = lo_iter[0];
  assign hi_walk = !lo_iter[0];

  // ---------------------------------------------------------------------------
  // Tiles in flight
  // ---------------------------------------------------------------------------
  localparam int TagCountWidth = $clog2(EngineDepth + 1);

  logic      [NumEngines-1:0]                    cmd_full;
  tile_cmd_t [NumEngines-1:0]                    cmd_reg;
  logic      [NumEngines-1:0]                    cmd_accept;
  logic      [NumEngines-1:0]                    engine_done;
  logic      [NumEngines-1:0]                    engine_idle;
  logic      [CountWidth-1:0]                    engine_updates[NumEngines];
  tag_t                                          tag           [NumEngines] [EngineDepth];
  logic      [NumEngines-1:0][TagCountWidth-1:0] tag_count;
  logic      [NumEngines-1:0]                    issue_engine;
  tag_t                                          issue_tag;
  logic                                          flush;
  logic      [NumEngines-1:0]                    release_q;

  for (genvar index = 0; index < NumEngines; index++) begin : g_engine
    assign engine[index].cmd_valid = cmd_full[index] && !flush;
    assign engine[index].cmd       = cmd_reg[index];
    assign engine[index].desc      = job.desc;
    assign engine[index].flush     = flush;
    assign engine[index].proceed   = release_q[index];
    assign cmd_accept[index]       = engine[index].cmd_valid && engine[index].cmd_ready;
    assign engine_done[index]      = engine[index].done;
    assign engine_idle[index]      = engine[index].idle;
    assign engine_updates[index]   = engine[index].updates;
  end

  // Tags leave in command order, one per done. A release marks its tag, and
  // a level transition marks every tag in flight as prior.
  logic [NumEngines-1:0]                    release_now;
  logic [NumEngines-1:0][TagCountWidth-1:0] release_slot;
  logic                                     level_turn;

  always_ff @(posedge clk) begin
    if (!rst_n || (state == StateDone)) begin
      for (int index = 0; index < NumEngines; index++) begin
        tag_count[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NumEngines; index++) begin
        logic                     pop;
        logic [TagCountWidth-1:0] base;
        pop  = engine_done[index] && (tag_count[index] != '0);
        base = tag_count[index] - TagCountWidth'(pop);
        for (int slot = 0; slot < EngineDepth; slot++) begin
          if (issue_engine[index] && (base == TagCountWidth'(slot))) begin
            tag[index][slot] <= issue_tag;
          end else if (pop && (slot < EngineDepth - 1)) begin
            tag[index][slot] <= tag[index][slot+1];
            if (release_now[index] && (release_slot[index] == TagCountWidth'(slot + 1))) begin
              tag[index][slot].released <= 1'b1;
            end
            if (level_turn) tag[index][slot].prior <= 1'b1;
          end else begin
            if (release_now[index] && (release_slot[index] == TagCountWidth'(slot))) begin
              tag[index][slot].released <= 1'b1;
            end
            if (level_turn) tag[index][slot].prior <= 1'b1;
          end
        end
        tag_count[index] <= base + TagCountWidth'(issue_engine[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------
  function automatic logic raster_before(logic [YWidth-1:0] row_a, logic [XWidth-1:0] col_a,
                                         logic [YWidth-1:0] row_b, logic [XWidth-1:0] col_b);
    return (row_a < row_b) || ((row_a == row_b) && (col_a < col_b));
  endfunction

  logic lo_busy;
  logic lo_finished;
  logic issue;
  logic hi_blocked;
  logic lo_ready;
  logic hi_ready;
  logic stop_issue;

  logic prior_busy;

  always_comb begin
    lo_busy = 1'b0;
    prior_busy = 1'b0;
    hi_blocked = walking[lo_walk] && !raster_before(tile_dep_row[hi_walk], tile_dep_col[hi_walk],
                                                    walk_row[lo_walk], walk_col[lo_walk]);
    for (int index = 0; index < NumEngines; index++) begin
      for (int slot = 0; slot < EngineDepth; slot++) begin
        if (TagCountWidth'(slot) < tag_count[index]) begin
          if (tag[index][slot].prior) begin
            prior_busy = 1'b1;
          end else if (tag[index][slot].iter == lo_iter) begin
            lo_busy = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  // Each engine's oldest unreleased tile is checked against every lo tile in
  // flight. A hi tile's last neighbour is at or before the lo walk, so lo
  // tiles issued later never hold it back.

  always_comb begin
    for (int index = 0; index < NumEngines; index++) begin
      logic                  found;
      logic                  clear;
      logic                  candidate_prior;
      logic [OuterWidth-1:0] candidate_iter;
      logic [    YWidth-1:0] candidate_row;
      logic [    XWidth-1:0] candidate_col;
      found               = 1'b0;
      candidate_prior     = 1'b0;
      candidate_iter      = '0;
      candidate_row       = '0;
      candidate_col       = '0;
      release_slot[index] = '0;
      for (int slot = EngineDepth - 1; slot >= 0; slot--) begin
        if ((TagCountWidth'(slot) < tag_count[index]) && !tag[index][slot].released) begin
          found               = 1'b1;
          candidate_prior     = tag[index][slot].prior;
          candidate_iter      = tag[index][slot].iter;
          candidate_row       = tag[index][slot].dep_row;
          candidate_col       = tag[index][slot].dep_col;
          release_slot[index] = TagCountWidth'(slot);
        end
      end

      clear = 1'b1;
      for (int other = 0; other < NumEngines; other++) begin
        for (int slot = 0; slot < EngineDepth; slot++) begin
          if ((TagCountWidth'(slot) < tag_count[other]) && !tag[other][slot].prior
              && (tag[other][slot].iter == lo_iter)
              && !raster_before(
                  candidate_row, candidate_col, tag[other][slot].row, tag[other][slot].col
              )) begin
            clear = 1'b0;
          end
        end
      end

      release_now[index] = found && !flush && (candidate_prior
          || (!prior_busy && ((candidate_iter == lo_iter) || clear)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (state == StateDone)) begin
      release_q <= '0;
    end else begin
      release_q <= release_now;
    end
  end

  // The hi check is registered to keep it off the issue path. It holds only
  // for a tile that was already valid when it was formed, and it is ignored
  // for one cycle after any issue, which can add a lo tag or move the lo walk.
  // A done only removes tags, which leaves it safe.
  logic hi_clear;
  logic issued_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hi_clear    <= 1'b0;
      issued_last <= 1'b0;
    end else begin
      hi_clear    <= tile_valid[hi_walk] && !hi_blocked && (walk_iter[hi_walk] == lo_iter + 1'b1);
      issued_last <= issue;
    end
  end

  assign lo_finished = (state == StateRun) && !walking[lo_walk] && !lo_busy;

  // Every tile of a level's last iteration issued, and no earlier level left
  assign level_turn  = (state == StateRun) && !walking[lo_walk] && (lo_iter == outer_count)
                    && (level != LevelWidth'(finest)) && !prior_busy && !stop_issue;
  assign stop_issue = (state != StateRun) || rd_ctrl.error || wr_ctrl.error || job.abort;
  assign lo_ready = tile_valid[lo_walk];
  assign hi_ready = tile_valid[hi_walk] && hi_clear && !issued_last;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic      [NumEngines-1:0] engine_room;
  logic      [NumEngines-1:0] engine_empty;
  logic                       issue_walk;
  tile_cmd_t                  issue_cmd;

  for (genvar index = 0; index < NumEngines; index++) begin : g_room
    assign engine_room[index]  = !cmd_full[index] && (tag_count[index] < TagCountWidth'(EngineDepth));
    assign engine_empty[index] = (tag_count[index] == '0);
  end

  assign issue      = !stop_issue && (lo_ready || hi_ready) && (engine_room != '0);
  assign issue_walk = lo_ready ? lo_walk : hi_walk;

  // An engine with nothing in flight goes first, so both engines fill
  always_comb begin
    issue_engine = '0;
    if (issue) begin
      if (engine_room[0] && engine_empty[0]) begin
        issue_engine[0] = 1'b1;
      end else if (engine_room[1] && engine_empty[1]) begin
        issue_engine[1] = 1'b1;
      end else if (engine_room[0]) begin
        issue_engine[0] = 1'b1;
      end else begin
        issue_engine[1] = 1'b1;
      end
    end
  end

  function automatic logic [1:0] side_source(logic image_edge, logic first_iter);
    if (image_edge) begin
      return SideZero;
    end
    return first_iter ? SideInit : SideImport;
  endfunction

  always_comb begin
    logic first_iter;
    first_iter                = (walk_iter[issue_walk] == OuterWidth'(1));
    issue_cmd.level           = level;
    issue_cmd.x0              = tile_x0[issue_walk];
    issue_cmd.y0              = tile_y0[issue_walk];
    issue_cmd.cols            = tile_cols[issue_walk];
    issue_cmd.rows            = tile_rows[issue_walk];
    issue_cmd.core_x0         = tile_core_x0[issue_walk];
    issue_cmd.core_x1         = tile_core_x1[issue_walk];
    issue_cmd.core_y0         = tile_core_y0[issue_walk];
    issue_cmd.core_y1         = tile_core_y1[issue_walk];
    issue_cmd.level_width     = level_width;
    issue_cmd.level_height    = level_height;
    issue_cmd.side[EdgeNorth] = side_source(block_based || tile_first_row[issue_walk], first_iter);
    issue_cmd.side[EdgeEast]  = side_source(block_based || tile_last_col[issue_walk], first_iter);
    issue_cmd.side[EdgeSouth] = side_source(block_based || tile_last_row[issue_walk], first_iter);
    issue_cmd.side[EdgeWest]  = side_source(block_based || tile_first_col[issue_walk], first_iter);
    issue_cmd.seeded          = seeded;
    issue_cmd.outer_iter      = walk_iter[issue_walk];
    issue_cmd.out_kind        = (walk_iter[issue_walk] == outer_count) ? out_last : OutNone;
    issue_cmd.tile_col        = tile_col[issue_walk];
    issue_cmd.tile_row        = tile_row[issue_walk];

    issue_tag.prior           = 1'b0;
    issue_tag.released        = 1'b0;
    issue_tag.iter            = walk_iter[issue_walk];
    issue_tag.row             = tile_row[issue_walk];
    issue_tag.col             = tile_col[issue_walk];
    issue_tag.dep_row         = tile_dep_row[issue_walk];
    issue_tag.dep_col         = tile_dep_col[issue_walk];
  end

  always_comb begin
    walk_advance = '0;
    if (issue) begin
      walk_advance[issue_walk] = 1'b1;
    end
  end

  // A command still held when an error or abort drains the job is dropped with
  // the flush, so no engine can take it in the done cycle, when flush is low
  always_ff @(posedge clk) begin
    if (!rst_n || flush || (state == StateDone)) begin
      cmd_full <= '0;
    end else begin
      for (int index = 0; index < NumEngines; index++) begin
        if (issue_engine[index]) begin
          cmd_full[index] <= 1'b1;
        end else if (cmd_accept[index]) begin
          cmd_full[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumEngines; index++) begin
      if (issue_engine[index]) begin
        cmd_reg[index] <= issue_cmd;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outer iterations and levels
  // ---------------------------------------------------------------------------
  logic [OuterWidth:0] next_arm_iter;

  assign next_arm_iter = {1'b0, lo_iter} + (OuterWidth + 1)'(2);
  assign walk_clear    = (state == StateDrain) || (state == StateDone);

  always_comb begin
    walk_arm = '0;
    for (int walk = 0; walk < Walks; walk++) begin
      walk_arm_iter[walk] = '0;
    end

    // Iteration 1 in walk 1 and iteration 2 in walk 0 at the start of a level
    if (state == StateLevelArm) begin
      walk_arm[1]      = 1'b1;
      walk_arm_iter[1] = OuterWidth'(1);
      if (outer_count > OuterWidth'(1)) begin
        walk_arm[0]      = 1'b1;
        walk_arm_iter[0] = OuterWidth'(2);
      end
    end else if (lo_finished && (next_arm_iter <= {1'b0, outer_count})) begin
      walk_arm[lo_walk]      = 1'b1;
      walk_arm_iter[lo_walk] = next_arm_iter[OuterWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Post-pass
  // ---------------------------------------------------------------------------
  logic                    layout_start;
  logic                    layout_ready;
  addr_t                   raw_base;
  logic  [StrideWidth-1:0] raw_disp_stride;
  addr_t                   raw_conf_row;
  logic  [StrideWidth-1:0] raw_conf_stride;
  logic                    unused_layout;
  logic  [  PostUnits-1:0] post_start_valid;
  logic  [  PostUnits-1:0] post_start_ready;
  logic  [  PostUnits-1:0] post_done;
  logic  [  PostUnits-1:0] post_idle;
  logic  [  PostUnits-1:0] post_started;
  logic  [  PostUnits-1:0] post_finished;

  // The raw disparity base is worked out while the levels run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layout_start <= 1'b0;
    end else begin
      layout_start <= job.start_valid && job.start_ready;
    end
  end

  dgv_select_layout u_layout (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .start          (layout_start),
      .frame_width    (job.desc.width),
      .frame_height   (job.desc.height),
      .algorithm      (job.desc.algorithm),
      .levels         (job.desc.levels),
      .half_res       (job.desc.half_res),
      .disp_range     (job.desc.disp_range),
      .tile_widths    (job.desc.tile_width),
      .overlap        (job.desc.overlap),
      .scratch_base   (job.desc.scratch_base),
      .map_disp_base  (job.desc.disp_base),
      .map_disp_stride(job.desc.disp_stride),
      .map_conf_base  (job.desc.conf_base),
      .map_conf_stride(job.desc.conf_stride),
      .level          (LevelWidth'(job.desc.half_res)),
      .out_kind       (OutRaw),
      .first_row      ('0),
      .ready          (layout_ready),
      .disp_row       (raw_base),
      .disp_stride    (raw_disp_stride),
      .conf_row       (raw_conf_row),
      .conf_stride    (raw_conf_stride)
  );

  // The post units place the confidence region themselves
  assign unused_layout             = ^{raw_disp_stride, raw_conf_row, raw_conf_stride};

  assign post_filter.start_valid   = post_start_valid[0];
  assign post_filter.desc          = job.desc;
  assign post_filter.raw_base      = raw_base;
  assign post_filter.flush         = flush;
  assign post_upsample.start_valid = post_start_valid[1];
  assign post_upsample.desc        = job.desc;
  assign post_upsample.raw_base    = raw_base;
  assign post_upsample.flush       = flush;

  assign post_start_ready          = {post_upsample.start_ready, post_filter.start_ready};
  assign post_done                 = {post_upsample.done, post_filter.done};
  assign post_idle                 = {post_upsample.idle, post_filter.idle};

  // Both units start, and each start is held until that unit takes it
  assign post_start_valid          = ((state == StatePost) && layout_ready) ? ~post_started : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || (state == StateIdle)) begin
      post_started  <= '0;
      post_finished <= '0;
    end else begin
      post_started  <= post_started | (post_start_valid & post_start_ready);
      post_finished <= post_finished | post_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------
  logic                                cause_valid;
  status_e                             cause;
  logic    [           CountWidth-1:0] cycle_count;
  logic    [           CountWidth-1:0] update_count;
  logic    [$clog2(DrainCycles+1)-1:0] drain_wait;
  logic                                draining;
  logic                                all_idle;
  logic                                fault;
  status_e                             fault_status;

  assign all_idle = (engine_idle == '1) && (post_idle == '1) && rd_ctrl.idle && wr_ctrl.idle;

  // First cause wins, read error ahead of write error ahead of abort
  always_comb begin
    fault        = 1'b0;
    fault_status = StatusOk;
    if (rd_ctrl.error) begin
      fault        = 1'b1;
      fault_status = StatusReadError;
    end else if (wr_ctrl.error) begin
      fault        = 1'b1;
      fault_status = StatusWriteError;
    end else if (job.abort) begin
      fault        = 1'b1;
      fault_status = StatusAborted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= StateIdle;
      level       <= '0;
      lo_iter     <= '0;
      cause_valid <= 1'b0;
      cause       <= StatusOk;
      drain_wait  <= '0;
      draining    <= 1'b0;
    end else begin
      unique case (state)
        StateIdle: begin
          if (job.start_valid) begin
            level       <= start_level;
            cause_valid <= 1'b0;
            cause       <= StatusOk;
            state       <= StateLevelSetup;
          end
        end

        StateLevelSetup: state <= StateLevelArm;

        StateLevelArm: begin
          lo_iter <= OuterWidth'(1);
          state   <= StateRun;
        end

        StateRun: begin
          if (level_turn) begin
            level <= level - 1'b1;
            state <= StateLevelSetup;
          end else if (lo_finished) begin
            if (lo_iter != outer_count) begin
              lo_iter <= lo_iter + 1'b1;
            end else if (level == LevelWidth'(finest)) begin
              state <= StateFinish;
            end
          end
        end

        StateFinish: begin
          if (all_idle) begin
            state <= post_pass ? StatePost : StateDone;
          end
        end

        // A unit is idle again the cycle after its done
        StatePost: begin
          if ((post_finished == '1) && all_idle) begin
            state <= StateDone;
          end
        end

        StateDrain: begin
          if (drain_wait != '0) begin
            drain_wait <= drain_wait - 1'b1;
          end else if (all_idle) begin
            state    <= StateDone;
            draining <= 1'b0;
          end
        end

        StateDone: state <= StateIdle;

        default: state <= StateIdle;
      endcase

      // Error or abort from any busy state
      if (fault && !cause_valid && (state != StateIdle) && (state != StateDone)) begin
        cause_valid <= 1'b1;
        cause       <= fault_status;
        drain_wait  <= ($clog2(DrainCycles + 1))'(DrainCycles);
        state       <= StateDrain;
        draining    <= 1'b1;
      end
    end
  end

  // The drain is also held in a register of its own, because its decode from
  // the state fans out to both DMAs and every engine and reaches the read
  // clients' request paths through the read DMA's ready.
  assign flush         = draining;
  assign rd_ctrl.stop  = draining;
  assign wr_ctrl.stop  = draining;
  assign rd_ctrl.flush = draining;
  assign wr_ctrl.flush = draining;

  // Cycles from the start handshake to done, and node updates of every tile,
  // taken from registered engine outputs. The engines' updates are summed a
  // cycle ahead of the count to keep a three-operand add off its path. The
  // count is still whole in the done cycle, because that comes at least three
  // cycles after the last engine done, through the finish state or the drain.
  logic [CountWidth-1:0] done_updates[NumEngines];
  logic [CountWidth-1:0] done_sum;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumEngines; index++) begin
      done_updates[index] <= engine_done[index] ? engine_updates[index] : '0;
    end
    done_sum <= done_updates[0] + done_updates[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count  <= '0;
      update_count <= '0;
    end else if (state == StateIdle) begin
      cycle_count  <= CountWidth'(1);
      update_count <= '0;
    end else begin
      cycle_count  <= cycle_count + 1'b1;
      update_count <= update_count + done_sum;
    end
  end

  assign job.start_ready  = (state == StateIdle);
  assign job.done_valid   = (state == StateDone);
  assign job.done_status  = cause_valid ? cause : StatusOk;
  assign job.done_cycles  = cycle_count;
  assign job.done_updates = update_count;

endmodule
