// =============================================================================
// dgv_sched_props.sv  Every tile issued once, and engines never left waiting
// =============================================================================

module dgv_sched_props
  import dgv_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       start_valid,
    input logic                                       start_ready,
    input logic    [      XWidth-1:0]                 width,
    input logic    [      YWidth-1:0]                 height,
    input algo_e                                      algorithm,
    input logic    [  LevelWidth-1:0]                 levels,
    input logic                                       half_res,
    input logic    [   NumLevels-1:0][OuterWidth-1:0] outer,
    input logic    [   NumLevels-1:0][    XWidth-1:0] tile_width,
    input logic    [OverlapWidth-1:0]                 overlap,
    input logic                                       done_valid,
    input status_e                                    done_status,
    input logic                                       tile_phase,
    input logic    [  NumEngines-1:0]                 cmd_full,
    input logic    [  NumEngines-1:0]                 cmd_accept,
    input logic    [  NumEngines-1:0][LevelWidth-1:0] cmd_level,
    input logic    [  NumEngines-1:0][OuterWidth-1:0] cmd_iter,
    input logic    [  NumEngines-1:0][    YWidth-1:0] cmd_row,
    input logic    [  NumEngines-1:0][    XWidth-1:0] cmd_col,
    input logic    [  NumEngines-1:0][           1:0] tag_count
);

  // ---------------------------------------------------------------------------
  // Job shape
  // ---------------------------------------------------------------------------
  // Levels run from the coarsest down to the finest, each with its own number
  // of outer iterations. A tile exists when the tile before it in its row or
  // column does not reach the level's edge.
  logic                  running;
  logic [LevelWidth-1:0] finest;
  logic [LevelWidth-1:0] coarsest;

  assign finest = LevelWidth'(half_res);
  assign coarsest = finest
      + ((algorithm == AlgoHierarchical) ? levels : LevelWidth'(1)) - LevelWidth'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start_valid && start_ready) begin
      running <= 1'b1;
    end else if (done_valid) begin
      running <= 1'b0;
    end
  end

  // Job fields that decide the tile grid
  typedef struct packed {
    logic [XWidth-1:0]                    width;
    logic [YWidth-1:0]                    height;
    algo_e                                algorithm;
    logic [LevelWidth-1:0]                levels;
    logic                                 half_res;
    logic [NumLevels-1:0][OuterWidth-1:0] outer;
    logic [NumLevels-1:0][XWidth-1:0]     tile_width;
    logic [OverlapWidth-1:0]              overlap;
  } grid_t;

  grid_t grid;

  assign grid = '{
          width: width,
          height: height,
          algorithm: algorithm,
          levels: levels,
          half_res: half_res,
          outer: outer,
          tile_width: tile_width,
          overlap: overlap
      };

  function automatic logic tile_exists(grid_t job, logic [LevelWidth-1:0] level,
                                       logic [OuterWidth-1:0] iter, logic [YWidth-1:0] row,
                                       logic [XWidth-1:0] col);
    logic [XWidth:0] level_width;
    logic [YWidth:0] level_height;
    logic [XWidth:0] level_tile_width;
    logic [YWidth:0] level_tile_height;
    logic [XWidth:0] pitch_x;
    logic [YWidth:0] pitch_y;
    logic [OuterWidth-1:0] level_outer;
    logic [2*XWidth+1:0] col_reach;
    logic [2*YWidth+1:0] row_reach;
    logic [LevelWidth-1:0] top;

    level_width       = {1'b0, job.width};
    level_height      = {1'b0, job.height};
    level_tile_width  = {1'b0, job.tile_width[0]};
    level_tile_height = (YWidth + 1)'(TileHeight[0]);
    level_outer       = job.outer[0];
    for (int index = 1; index < NumLevels; index++) begin
      if (level == LevelWidth'(index)) begin
        level_width       = ({1'b0, job.width} + (XWidth + 1)'((1 << index) - 1)) >> index;
        level_height      = ({1'b0, job.height} + (YWidth + 1)'((1 << index) - 1)) >> index;
        level_tile_width  = {1'b0, job.tile_width[index]};
        level_tile_height = (YWidth + 1)'(TileHeight[index]);
        level_outer       = job.outer[index];
      end
    end
    if (job.algorithm == AlgoBlock) begin
      level_outer = OuterWidth'(1);
    end
    pitch_x = level_tile_width - (XWidth + 1)'(job.overlap);
    pitch_y = level_tile_height - (YWidth + 1)'(job.overlap);
    top = LevelWidth'(job.half_res)
        + ((job.algorithm == AlgoHierarchical) ? job.levels : LevelWidth'(1)) - LevelWidth'(1);

    // End of the tile before, from the level's origin
    col_reach = (col == '0) ? '0
        : (2 * XWidth + 2)'(col - 1'b1) * (2 * XWidth + 2)'(pitch_x) + (2 * XWidth + 2)'(level_tile_width);
    row_reach = (row == '0) ? '0
        : (2 * YWidth + 2)'(row - 1'b1) * (2 * YWidth + 2)'(pitch_y) + (2 * YWidth + 2)'(level_tile_height);

    return (level >= LevelWidth'(job.half_res)) && (level <= top) && (iter != '0) && (iter <= level_outer)
        && (col_reach < (2 * XWidth + 2)'(level_width)) && (row_reach < (2 * YWidth + 2)'(level_height));
  endfunction

  // ---------------------------------------------------------------------------
  // Tracked tile
  // ---------------------------------------------------------------------------
  // The prover picks one tile position per job. The simulation counts every
  // tile instead.
`ifdef FORMAL
  // Proofs run small grids, so the tracked position is kept narrow
  localparam int TrackRowWidth = 2;
  localparam int TrackColWidth = 2;

  (* anyseq *) logic [   LevelWidth-1:0] pick_level;
  (* anyseq *) logic [   OuterWidth-1:0] pick_iter;
  (* anyseq *) logic [TrackRowWidth-1:0] pick_row;
  (* anyseq *) logic [TrackColWidth-1:0] pick_col;
`else
  localparam int TrackRowWidth = YWidth;
  localparam int TrackColWidth = XWidth;

  logic [LevelWidth-1:0] pick_level;
  logic [OuterWidth-1:0] pick_iter;
  logic [    YWidth-1:0] pick_row;
  logic [    XWidth-1:0] pick_col;

  assign pick_level = '0;
  assign pick_iter  = OuterWidth'(1);
  assign pick_row   = '0;
  assign pick_col   = '0;
`endif

  logic [   LevelWidth-1:0] track_level;
  logic [   OuterWidth-1:0] track_iter;
  logic [TrackRowWidth-1:0] track_row;
  logic [TrackColWidth-1:0] track_col;
  logic [              1:0] issued;
  logic [              1:0] hits;

  always_comb begin
    hits = '0;
    for (int index = 0; index < NumEngines; index++) begin
      if (cmd_accept[index] && (cmd_level[index] == track_level)
          && (cmd_iter[index] == track_iter) && (cmd_row[index] == YWidth'(track_row))
          && (cmd_col[index] == XWidth'(track_col))) begin
        hits = hits + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else if (start_valid && start_ready) begin
      track_level <= pick_level;
      track_iter  <= pick_iter;
      track_row   <= pick_row;
      track_col   <= pick_col;
      issued      <= '0;
    end else if (running && (issued != 2'd3)) begin
      issued <= issued + hits;
    end
  end

  a_tile_once :
  assert property (@(posedge clk) disable iff (!rst_n) running -> issued <= 2'd1)
  else
    $error(
        "tile (%0d, %0d) of level %0d, iteration %0d issued twice",
        track_col,
        track_row,
        track_level,
        track_iter
    );

  a_tile_not_extra :
  assert property (@(posedge clk) disable iff (!rst_n) running && (issued != '0) -> tile_exists(
      grid, track_level, track_iter, YWidth'(track_row), XWidth'(track_col)
  ))
  else
    $error(
        "tile (%0d, %0d) of level %0d issued outside the job", track_col, track_row, track_level
    );

  a_tile_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && done_valid && (done_status == StatusOk)
      && tile_exists(
      grid, track_level, track_iter, YWidth'(track_row), XWidth'(track_col)
  ) -> issued == 2'd1)
  else
    $error(
        "job ended without tile (%0d, %0d) of level %0d, iteration %0d",
        track_col,
        track_row,
        track_level,
        track_iter
    );

  // ---------------------------------------------------------------------------
  // Engine stalls
  // ---------------------------------------------------------------------------
  // A stall is a cycle of the tile phase in which neither engine has a command
  // waiting or a tile in flight. Dependencies never explain one, because with
  // nothing in flight every tile before the next one has finished.
  // The limit grows with the levels and outer iterations that the job runs
  localparam int StallsPerJob = 4;
  localparam int StallsPerLevel = 4;
  localparam int StallsPerIteration = 4;

  logic [ 7:0] stalls;
  logic        stall;
  logic [31:0] stall_limit;
  logic [31:0] iterations;

  always_comb begin
    iterations = 0;
    for (int level = 0; level < NumLevels; level++) begin
      if ((LevelWidth'(level) >= finest) && (LevelWidth'(level) <= coarsest)) begin
        iterations = iterations + ((algorithm == AlgoBlock) ? 32'd1 : 32'(outer[level]));
      end
    end
  end

  assign stall_limit = StallsPerJob + StallsPerLevel * (32'(coarsest - finest) + 1)
      + StallsPerIteration * iterations;
  assign stall = running && tile_phase && (cmd_full == '0) && (tag_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || (start_valid && start_ready)) begin
      stalls <= '0;
    end else if (stall && (stalls != '1)) begin
      stalls <= stalls + 1'b1;
    end
  end

  a_stall_limit :
  assert property (@(posedge clk) disable iff (!rst_n) running -> 32'(stalls) <= stall_limit)
  else $error("engines left empty for %0d cycles of one job, limit %0d", stalls, stall_limit);

  c_job_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && done_valid && (done_status == StatusOk) && (issued == 2'd1) && (track_iter == 2)
      && (track_row == 1) && (track_level == '0));

`ifndef FORMAL
  // Every tile of the job, counted by position
  int tile_count[string];

  function automatic string tile_key(int level, int iter, int row, int col);
    return $sformatf("%0d %0d %0d %0d", level, iter, row, col);
  endfunction

  // Positions of the job issued other than once, and the number of positions
  function automatic int check_tiles(grid_t job, output int positions);
    int wrong;

    wrong     = 0;
    positions = 0;
    for (int level = 0; level < NumLevels; level++) begin
      for (
          int iter = 1; tile_exists(job, LevelWidth'(level), OuterWidth'(iter), '0, '0); iter++
      ) begin
        for (
            int row = 0;
            tile_exists(job, LevelWidth'(level), OuterWidth'(iter), YWidth'(row), '0);
            row++
        ) begin
          for (
              int col = 0;
              tile_exists(job, LevelWidth'(level), OuterWidth'(iter), YWidth'(row), XWidth'(col));
              col++
          ) begin
            string key;

            key = tile_key(level, iter, row, col);
            positions++;
            if (!tile_count.exists(key) || (tile_count[key] != 1)) begin
              $display("dgv_sched_props: tile %s issued %0d times", key, tile_count.exists(key
                       ) ? tile_count[key] : 0);
              wrong++;
            end
          end
        end
      end
    end
    return wrong;
  endfunction

  function automatic void count_tile(string position);
    tile_count[position] = (tile_count.exists(position) ? tile_count[position] : 0) + 1;
  endfunction

  // Every position of the job issued exactly once, and no other
  function automatic void check_job(grid_t job);
    int wrong;
    int positions;

    wrong = check_tiles(job, positions);
    a_every_tile :
    assert (wrong == 0 && tile_count.size() == positions)
    else
      $error(
          "job issued %0d tile positions, %0d of its %0d not exactly once",
          tile_count.size(),
          wrong,
          positions
      );
  endfunction

  string key[NumEngines];

  for (genvar index = 0; index < NumEngines; index++) begin : g_key
    assign key[index] = tile_key(
        int'(cmd_level[index]), int'(cmd_iter[index]), int'(cmd_row[index]), int'(cmd_col[index])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (start_valid && start_ready)) begin
      tile_count.delete();
    end else begin
      for (int index = 0; index < NumEngines; index++) begin
        if (cmd_accept[index]) begin
          count_tile(key[index]);
        end
      end
      if (running && done_valid && (done_status == StatusOk)) begin
        check_job(grid);
      end
    end
  end
`endif

endmodule

bind dgv_sched dgv_sched_props u_sched_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(job.start_valid),
    .start_ready(job.start_ready),
    .width      (job.desc.width),
    .height     (job.desc.height),
    .algorithm  (job.desc.algorithm),
    .levels     (job.desc.levels),
    .half_res   (job.desc.half_res),
    .outer      (job.desc.outer),
    .tile_width (job.desc.tile_width),
    .overlap    (job.desc.overlap),
    .done_valid (job.done_valid),
    .done_status(job.done_status),
    .tile_phase ((state == StateLevelSetup) || (state == StateLevelArm) || (state == StateRun)),
    .cmd_full   (cmd_full),
    .cmd_accept (cmd_accept),
    .cmd_level  ('{cmd_reg[1].level, cmd_reg[0].level}),
    .cmd_iter   ('{cmd_reg[1].outer_iter, cmd_reg[0].outer_iter}),
    .cmd_row    ('{cmd_reg[1].tile_row, cmd_reg[0].tile_row}),
    .cmd_col    ('{cmd_reg[1].tile_col, cmd_reg[0].tile_col}),
    .tag_count  (tag_count)
);
