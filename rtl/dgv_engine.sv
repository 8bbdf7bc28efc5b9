// =============================================================================
// dgv_engine.sv
// One engine: cost channel, pyramid, store, PEs, selection
// =============================================================================

module dgv_engine
  import dgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    dgv_tile_if.engine tile,
    dgv_rd_if.client   img_rd,
    dgv_wr_if.client   map_wr
);

  // ---------------------------------------------------------------------------
  // Unit command queues
  // ---------------------------------------------------------------------------
  // Each unit pops its own copy of the tile command, so the cost channel can run
  // ahead into the next tile while the store drains the current one.
  localparam int NumUnits       = 4;
  localparam int UnitCost       = 0;
  localparam int UnitPyramid    = 1;
  localparam int UnitStore      = 2;
  localparam int UnitSelect     = 3;
  localparam int CmdDepth       = 2;
  localparam int CmdCountWidth  = $clog2(CmdDepth + 1);

  dgv_tile_if unit_tile[NumUnits] ();

  logic [NumUnits-1:0]                     queue_room;
  logic [NumUnits-1:0]                     queue_nonempty;
  logic [NumUnits-1:0]                     unit_ready;
  logic [NumUnits-1:0]                     unit_idle;
  logic [NumUnits-1:0][CmdCountWidth-1:0]  queue_count;
  tile_cmd_t [NumUnits-1:0][CmdDepth-1:0]  queue_cmd;
  logic [NumUnits-1:0]                     queue_head;
  logic                                    cmd_take;

  assign cmd_take      = tile.cmd_valid && tile.cmd_ready;
  assign tile.cmd_ready = &queue_room && !tile.flush;

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit_queue
    logic pop;
    logic [0:0] tail;

    assign queue_room[unit]     = queue_count[unit] < CmdCountWidth'(CmdDepth);
    assign queue_nonempty[unit] = queue_count[unit] != '0;
    assign pop                  = unit_tile[unit].cmd_valid && unit_ready[unit];
    assign tail                 = queue_head[unit] + 1'(queue_count[unit]);

    always_ff @(posedge clk) begin
      if (!rst_n || tile.flush) begin
        queue_count[unit] <= '0;
        queue_head[unit]  <= 1'b0;
      end else begin
        if (cmd_take) begin
          queue_cmd[unit][tail] <= tile.cmd;
        end
        if (pop) begin
          queue_head[unit] <= queue_head[unit] + 1'b1;
        end
        queue_count[unit] <= queue_count[unit] + CmdCountWidth'(cmd_take) - CmdCountWidth'(pop);
      end
    end

    assign unit_tile[unit].cmd_valid = queue_nonempty[unit] && !tile.flush;
    assign unit_tile[unit].cmd       = queue_cmd[unit][queue_head[unit]];
    assign unit_tile[unit].desc      = tile.desc;
    assign unit_tile[unit].flush     = tile.flush;
    assign unit_ready[unit]          = unit_tile[unit].cmd_ready;
    assign unit_idle[unit]           = unit_tile[unit].idle;
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  dgv_cost_if #(.Columns(CostLanes)) level0_cost ();
  dgv_cost_if #(.Columns(2))         level_cost ();
  dgv_pe_if                          pe ();
  dgv_belief_if                      node_belief ();
  dgv_bnd_if                         bnd ();

  dgv_cost u_cost (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (unit_tile[UnitCost]),
      .img_rd  (img_rd),
      .cost_out(level0_cost)
  );

  dgv_pyramid u_pyramid (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (unit_tile[UnitPyramid]),
      .cost_in (level0_cost),
      .cost_out(level_cost)
  );

  dgv_nodeplane u_nodeplane (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (unit_tile[UnitStore]),
      .cost_in(level_cost),
      .pe     (pe),
      .bnd    (bnd)
  );

  assign bnd.vert_valid  = 1'b0;
  assign bnd.vert_side   = 1'b0;
  assign bnd.vert_pos    = '0;
  assign bnd.vert_beat   = '0;
  assign bnd.vert_data   = '0;
  assign bnd.horiz_valid = 1'b0;
  assign bnd.horiz_side  = 1'b0;
  assign bnd.horiz_pos   = '0;
  assign bnd.horiz_beat  = '0;
  assign bnd.horiz_data  = '0;
  assign bnd.seed_valid  = 1'b0;
  assign bnd.seed_col    = '0;
  assign bnd.seed_data   = '0;
  assign bnd.exp_ready   = 1'b1;

  logic unused_boundary;

  assign unused_boundary = ^{bnd.vert_ready, bnd.horiz_ready, bnd.seed_ready, bnd.exp_valid,
                             bnd.exp_side, bnd.exp_pos, bnd.exp_beat, bnd.exp_data, bnd.exp_last};

  dgv_msg_array u_msg_array (
      .clk   (clk),
      .rst_n (rst_n),
      .pe    (pe),
      .belief(node_belief)
  );

  dgv_select u_select (
      .clk   (clk),
      .rst_n (rst_n),
      .tile  (unit_tile[UnitSelect]),
      .belief(node_belief),
      .map_wr(map_wr)
  );

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  // A tile is done when the store has written its last norms and selection has
  // every map write acknowledged. Both finish tiles in command order.
  logic [CmdCountWidth:0]         store_pending;
  logic [CmdCountWidth:0]         select_pending;
  logic [CmdDepth-1:0][CountWidth-1:0] update_fifo;
  logic                           update_head;
  logic                           engine_done;

  assign engine_done = (store_pending != '0) && (select_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      store_pending  <= '0;
      select_pending <= '0;
      update_head    <= 1'b0;
    end else begin
      if (unit_tile[UnitStore].done) begin
        update_fifo[update_head + 1'(store_pending)] <= unit_tile[UnitStore].updates;
      end
      if (engine_done) begin
        update_head <= update_head + 1'b1;
      end
      store_pending  <= store_pending + (CmdCountWidth + 1)'(unit_tile[UnitStore].done)
                      - (CmdCountWidth + 1)'(engine_done);
      select_pending <= select_pending + (CmdCountWidth + 1)'(unit_tile[UnitSelect].done)
                      - (CmdCountWidth + 1)'(engine_done);
    end
  end

  assign tile.done    = engine_done;
  assign tile.updates = update_fifo[update_head];
  assign tile.idle    = &unit_idle && !(|queue_nonempty) && store_pending == '0
                      && select_pending == '0;

endmodule
