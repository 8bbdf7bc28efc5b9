// =============================================================================
// dgv_sched_checker.sv  Assertions of the tile and level scheduler
// =============================================================================

module dgv_sched_checker
  import dgv_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start_valid,
    input logic                            start_ready,
    input logic                            done_valid,
    input logic      [NumEngines-1:0]      cmd_full,
    input logic      [NumEngines-1:0]      cmd_accept,
    input tile_cmd_t [NumEngines-1:0]      cmd_reg,
    input logic      [NumEngines-1:0]      engine_done,
    input logic      [NumEngines-1:0][1:0] tag_count,
    input logic                            issue,
    input tile_cmd_t                       issue_cmd,
    input logic      [OuterWidth-1:0]      lo_iter,
    input logic                            flush,
    input logic                            rd_stop,
    input logic                            wr_stop,
    input logic                            all_idle,
    input logic                            post_pass,
    input logic                            engines_idle,
    input logic      [           1:0]      post_start_valid,
    input logic      [           1:0]      post_start_ready,
    input logic      [           1:0]      post_started,
    input logic      [           1:0]      post_done,
    input logic                            idle_state,
    input logic                            run_state,
    input logic                            done_state,
    input logic                            drain_state,
    input logic      [OuterWidth-1:0]      outer_count,
    input logic      [    XWidth-1:0]      level_width,
    input logic      [    YWidth-1:0]      level_height,
    input logic      [    XWidth-1:0]      pitch_x,
    input logic      [    YWidth-1:0]      pitch_y,
    input logic      [NumEngines-1:0]      release_q
);

  // ---------------------------------------------------------------------------
  // Job handshake
  // ---------------------------------------------------------------------------
  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("done_valid held for more than one cycle");

  a_done_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !start_ready)
  else $error("done while ready for a new job");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(all_idle))
  else $error("job done before the engines and DMAs were idle");

  // Updates take three cycles from an engine done into the update count
  a_done_updates_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_done != '0) |=> !done_valid [* 2])
  else $error("job done with engine updates still on their way to the count");

  // ---------------------------------------------------------------------------
  // Tile commands
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < NumEngines; index++) begin : g_engine
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_full[index] && !cmd_accept[index] && !flush && !done_valid |=> cmd_full[index] && $stable(
        cmd_reg[index]
    ))
    else $error("engine %0d command changed before it was taken", index);

    a_done_owed :
    assert property (@(posedge clk) disable iff (!rst_n) engine_done[index] |-> tag_count[index] != '0)
    else $error("engine %0d done without a tile in flight", index);

    a_depth :
    assert property (@(posedge clk) disable iff (!rst_n) tag_count[index] <= 2'd2)
    else $error("engine %0d holds %0d tiles", index, tag_count[index]);

    a_flush_no_cmd :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !cmd_accept[index])
    else $error("engine %0d took a command during a flush", index);
  end

  a_issue_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (issue_cmd.outer_iter == lo_iter) || (issue_cmd.outer_iter == lo_iter + 1'b1))
  else
    $error(
        "tile of iteration %0d issued while iteration %0d is open", issue_cmd.outer_iter, lo_iter
    );

  a_issue_inside :
  assert property (@(posedge clk) disable iff (!rst_n) issue |->
      (issue_cmd.cols != '0) && (issue_cmd.rows != '0)
      && ({1'b0, issue_cmd.x0} + {1'b0, issue_cmd.cols} <= {1'b0, issue_cmd.level_width})
      && ({1'b0, issue_cmd.y0} + (YWidth + 1)'(issue_cmd.rows) <= {1'b0, issue_cmd.level_height})
      && (issue_cmd.core_x0 >= issue_cmd.x0) && (issue_cmd.core_x1 >= issue_cmd.core_x0)
      && (issue_cmd.core_x1 < issue_cmd.x0 + issue_cmd.cols)
      && (issue_cmd.core_y0 >= issue_cmd.y0) && (issue_cmd.core_y1 >= issue_cmd.core_y0)
      && (issue_cmd.core_y1 < issue_cmd.y0 + YWidth'(issue_cmd.rows)))
  else $error("tile (%0d, %0d) outside its level", issue_cmd.x0, issue_cmd.y0);

  a_issue_fields :
  assert property (@(posedge clk) disable iff (!rst_n) issue |->
      (issue_cmd.level < LevelWidth'(NumLevels)) && (issue_cmd.outer_iter != '0)
      && (issue_cmd.side[EdgeNorth] != 2'd3) && (issue_cmd.side[EdgeEast] != 2'd3)
      && (issue_cmd.side[EdgeSouth] != 2'd3) && (issue_cmd.side[EdgeWest] != 2'd3)
      && ((issue_cmd.tile_col == '0) == (issue_cmd.x0 == '0))
      && ((issue_cmd.tile_row == '0) == (issue_cmd.y0 == '0))
      && ((issue_cmd.out_kind != OutSeed) || (issue_cmd.level != '0))
      && (!issue_cmd.seeded || (issue_cmd.level != LevelWidth'(NumLevels - 1))))
  else $error("tile command fields out of range");

  // ---------------------------------------------------------------------------
  // Post-pass
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < 2; index++) begin : g_post
    a_post_start_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        post_start_valid[index] && !post_start_ready[index] && !flush |=> post_start_valid[index])
    else $error("post unit %0d start dropped before it was taken", index);

    a_post_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        post_start_valid[index] |-> post_pass && engines_idle)
    else $error("post unit %0d start while an engine was busy", index);

    a_post_done_owed :
    assert property (@(posedge clk) disable iff (!rst_n) post_done[index] |-> post_started[index])
    else $error("post unit %0d done without a start", index);
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  a_drain_register :
  assert property (@(posedge clk) disable iff (!rst_n) flush == drain_state)
  else $error("drain register differs from the drain state");

  a_flush_stops_dma :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> rd_stop && wr_stop)
  else $error("engines flushed while a DMA keeps issuing");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |-> !flush)
  else $error("job started during a flush");

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The tile walks against the level's tile grid, the tags in flight against
  // the walks and against each other, and an idle scheduler holding nothing.
  // The scheduler proofs state the same rules in their harness.
  function automatic logic raster_before(logic [YWidth-1:0] row_a, logic [XWidth-1:0] col_a,
                                         logic [YWidth-1:0] row_b, logic [XWidth-1:0] col_b);
    return (row_a < row_b) || ((row_a == row_b) && (col_a < col_b));
  endfunction

  logic [           1:0] walking;
  logic [           1:0] tile_valid;
  logic [OuterWidth-1:0] walk_iter  [2];
  logic [    XWidth-1:0] walk_col   [2];
  logic [    YWidth-1:0] walk_row   [2];
  logic                  lo_walk;

  assign lo_walk = lo_iter[0];

  for (genvar walk = 0; walk < 2; walk++) begin : g_walk
    logic [XWidth-1:0] walk_x;
    logic [YWidth-1:0] walk_y;

    assign walking[walk]    = dgv_sched.walking[walk];
    assign tile_valid[walk] = dgv_sched.tile_valid[walk];
    assign walk_iter[walk]  = dgv_sched.walk_iter[walk];
    assign walk_col[walk]   = dgv_sched.walk_col[walk];
    assign walk_row[walk]   = dgv_sched.walk_row[walk];
    assign walk_x           = dgv_sched.g_walk[walk].u_grid.walk_x;
    assign walk_y           = dgv_sched.g_walk[walk].u_grid.walk_y;

    // Walk 1 holds the odd iterations, and a walk holds lo or the one after
    a_walk_iter :
    assert property (@(posedge clk) disable iff (!rst_n)
        walking[walk] |-> (walk_iter[walk][0] == 1'(walk)) && (walk_iter[walk] != '0)
        && (walk_iter[walk] <= outer_count)
        && ((walk_iter[walk] == lo_iter) || (walk_iter[walk] == lo_iter + 1'b1)))
    else $error("walk %0d at iteration %0d while lo is %0d", walk, walk_iter[walk], lo_iter);

    // The walk position is a whole number of pitches inside the level
    a_walk_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        walking[walk] |-> (walk_x == XWidth'(walk_col[walk] * pitch_x))
        && (walk_y == YWidth'(walk_row[walk] * pitch_y))
        && (walk_x < level_width) && (walk_y < level_height))
    else $error("walk %0d at (%0d, %0d) off the tile grid", walk, walk_x, walk_y);

    a_tile_walking :
    assert property (@(posedge clk) disable iff (!rst_n) tile_valid[walk] |-> walking[walk])
    else $error("walk %0d shows a tile after its end", walk);
  end

  // Tags in flight: prior tags ahead of the others and released tags ahead
  // of the unreleased ones in each engine, every other tag of lo or the
  // iteration after, and a tag of the iteration after lo issued only once
  // the lo walk had passed its last neighbour
  for (genvar index = 0; index < NumEngines; index++) begin : g_tags
    logic [           1:0] prior;
    logic [           1:0] released;
    logic [           1:0] in_flight;
    logic [           1:0] placed;
    logic [OuterWidth-1:0] iter      [2];

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      logic [YWidth-1:0] dep_row;
      logic [XWidth-1:0] dep_col;

      assign in_flight[slot] = 2'(slot) < tag_count[index];
      assign prior[slot] = dgv_sched.tag[index][slot].prior;
      assign released[slot] = dgv_sched.tag[index][slot].released;
      assign iter[slot] = dgv_sched.tag[index][slot].iter;
      assign dep_row = dgv_sched.tag[index][slot].dep_row;
      assign dep_col = dgv_sched.tag[index][slot].dep_col;
      assign placed[slot]    = !in_flight[slot] || prior[slot] || (iter[slot] == lo_iter)
          || (iter[slot] == lo_iter + 1'b1) && (!walking[lo_walk]
          || raster_before(
          dep_row, dep_col, walk_row[lo_walk], walk_col[lo_walk]
      ));
    end

    a_tag_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight[1] |-> (!prior[1] || prior[0]) && (!released[1] || released[0]))
    else $error("engine %0d tags out of order", index);

    a_tag_place :
    assert property (@(posedge clk) disable iff (!rst_n) placed == 2'b11)
    else
      $error(
          "engine %0d holds a tile of iteration %0d or %0d while lo is %0d",
          index,
          iter[0],
          iter[1],
          lo_iter
      );
  end

  // An idle scheduler holds no command, tag, walk or release
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_state |-> (tag_count == '0) && (cmd_full == '0) && (walking == '0)
      && (tile_valid == '0) && (release_q == '0))
  else $error("idle with a tile held");

  // The done cycle ends the job, so no engine may take a tile in it
  a_no_command_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_state |-> (cmd_accept == '0))
  else $error("tile command taken in the done cycle");

  a_lo_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_state |-> (lo_iter != '0) && (lo_iter <= outer_count))
  else $error("lo iteration %0d of %0d", lo_iter, outer_count);

endmodule

bind dgv_sched dgv_sched_checker u_sched_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .start_valid     (job.start_valid),
    .start_ready     (job.start_ready),
    .done_valid      (job.done_valid),
    .cmd_full        (cmd_full),
    .cmd_accept      (cmd_accept),
    .cmd_reg         (cmd_reg),
    .engine_done     (engine_done),
    .tag_count       (tag_count),
    .issue           (issue),
    .issue_cmd       (issue_cmd),
    .lo_iter         (lo_iter),
    .flush           (flush),
    .rd_stop         (rd_ctrl.stop),
    .wr_stop         (wr_ctrl.stop),
    .all_idle        (all_idle),
    .post_pass       (post_pass),
    .engines_idle    (engine_idle == '1),
    .post_start_valid(post_start_valid),
    .post_start_ready(post_start_ready),
    .post_started    (post_started),
    .post_done       (post_done),
    .idle_state      (state == StateIdle),
    .run_state       (state == StateRun),
    .done_state      (state == StateDone),
    .drain_state     (state == StateDrain),
    .outer_count     (outer_count),
    .level_width     (level_width),
    .level_height    (level_height),
    .pitch_x         (pitch_x),
    .pitch_y         (pitch_y),
    .release_q       (release_q)
);
