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
    input logic      [           1:0]      post_done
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
  a_flush_stops_dma :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> rd_stop && wr_stop)
  else $error("engines flushed while a DMA keeps issuing");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |-> !flush)
  else $error("job started during a flush");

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
    .post_done       (post_done)
);
