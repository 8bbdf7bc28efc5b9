// =============================================================================
// dgv_engine.sv
// One engine: cost channel, pyramid, store, PEs, selection, boundary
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
  localparam int NumUnits       = 5;
  localparam int UnitCost       = 0;
  localparam int UnitPyramid    = 1;
  localparam int UnitStore      = 2;
  localparam int UnitSelect     = 3;
  localparam int UnitBoundary   = 4;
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
    assign unit_tile[unit].proceed   = (unit == UnitBoundary) && tile.proceed;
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

  // Each unit's client has one tag bit less than the engine's
  localparam int ReadTagWidth  = img_rd.TagWidth;
  localparam int WriteTagWidth = map_wr.TagWidth;

  dgv_rd_if #(.TagWidth(ReadTagWidth - 1))  cost_rd ();
  dgv_rd_if #(.TagWidth(ReadTagWidth - 1))  boundary_rd ();
  dgv_wr_if #(.TagWidth(WriteTagWidth - 1)) select_wr ();
  dgv_wr_if #(.TagWidth(WriteTagWidth - 1)) boundary_wr ();

  dgv_cost u_cost (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (unit_tile[UnitCost]),
      .img_rd  (cost_rd),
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
      .bnd    (bnd),
      .belief (node_belief)
  );

  dgv_boundary u_boundary (
      .clk  (clk),
      .rst_n(rst_n),
      .tile (unit_tile[UnitBoundary]),
      .bnd  (bnd),
      .rd   (boundary_rd),
      .wr   (boundary_wr)
  );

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
      .map_wr(select_wr)
  );

  // ---------------------------------------------------------------------------
  // Read client
  // ---------------------------------------------------------------------------
  // The top tag bit names the unit, 0 for the cost channel and 1 for the
  // boundary unit
  logic [1:0] read_ready;
  logic       read_to_boundary;
  logic       unused_read_load;
  logic       unused_read_pick;

  dgv_request_mux #(
      .TagWidth(ReadTagWidth - 1)
  ) u_read_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (tile.flush),
      .hold     (1'b0),
      .in_valid ({boundary_rd.req_valid, cost_rd.req_valid}),
      .in_ready (read_ready),
      .in_addr  ('{cost_rd.req_addr, boundary_rd.req_addr}),
      .in_beats ('{cost_rd.req_beats, boundary_rd.req_beats}),
      .in_tag   ('{cost_rd.req_tag, boundary_rd.req_tag}),
      .out_valid(img_rd.req_valid),
      .out_ready(img_rd.req_ready),
      .out_addr (img_rd.req_addr),
      .out_beats(img_rd.req_beats),
      .out_tag  (img_rd.req_tag),
      .load     (unused_read_load),
      .pick     (unused_read_pick)
  );

  assign cost_rd.req_ready      = read_ready[0];
  assign boundary_rd.req_ready  = read_ready[1];
  assign read_to_boundary       = img_rd.data_tag[ReadTagWidth-1];
  assign cost_rd.data_valid     = img_rd.data_valid && !read_to_boundary;
  assign cost_rd.data           = img_rd.data;
  assign cost_rd.data_last      = img_rd.data_last;
  assign cost_rd.data_tag       = img_rd.data_tag[ReadTagWidth-2:0];
  assign boundary_rd.data_valid = img_rd.data_valid && read_to_boundary;
  assign boundary_rd.data       = img_rd.data;
  assign boundary_rd.data_last  = img_rd.data_last;
  assign boundary_rd.data_tag   = img_rd.data_tag[ReadTagWidth-2:0];

  // ---------------------------------------------------------------------------
  // Write client
  // ---------------------------------------------------------------------------
  // The unit of every request taken is queued, and the data channel serves
  // the head unit until the request's last beat, so beats follow requests in
  // order. Responses return in request order and carry the unit in the top
  // tag bit.
  localparam int WriteOrderDepth = 4;

  logic [1:0] write_ready;
  logic write_load;
  logic write_pick_boundary;
  logic order_full;
  logic order_empty;
  logic order_boundary;
  logic write_beat;
  logic write_to_boundary;

  dgv_request_mux #(
      .TagWidth(WriteTagWidth - 1)
  ) u_write_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (tile.flush),
      .hold     (order_full),
      .in_valid ({boundary_wr.req_valid, select_wr.req_valid}),
      .in_ready (write_ready),
      .in_addr  ('{select_wr.req_addr, boundary_wr.req_addr}),
      .in_beats ('{select_wr.req_beats, boundary_wr.req_beats}),
      .in_tag   ('{select_wr.req_tag, boundary_wr.req_tag}),
      .out_valid(map_wr.req_valid),
      .out_ready(map_wr.req_ready),
      .out_addr (map_wr.req_addr),
      .out_beats(map_wr.req_beats),
      .out_tag  (map_wr.req_tag),
      .load     (write_load),
      .pick     (write_pick_boundary)
  );

  assign select_wr.req_ready   = write_ready[0];
  assign boundary_wr.req_ready = write_ready[1];

  dgv_fifo #(
      .Width(1),
      .Depth(WriteOrderDepth)
  ) u_write_order (
      .clk      (clk),
      .rst_n    (rst_n && !tile.flush),
      .push     (write_load),
      .push_data(write_pick_boundary),
      .pop      (write_beat && map_wr.data_last),
      .pop_data (order_boundary),
      .empty    (order_empty),
      .full     (order_full)
  );

  assign map_wr.data_valid     = !order_empty && !tile.flush
                               && (order_boundary ? boundary_wr.data_valid : select_wr.data_valid);
  assign map_wr.data           = order_boundary ? boundary_wr.data : select_wr.data;
  assign map_wr.strb           = order_boundary ? boundary_wr.strb : select_wr.strb;
  assign map_wr.data_last      = order_boundary ? boundary_wr.data_last : select_wr.data_last;
  assign write_beat            = map_wr.data_valid && map_wr.data_ready;
  assign select_wr.data_ready  = !order_empty && !order_boundary && map_wr.data_ready && !tile.flush;
  assign boundary_wr.data_ready = !order_empty && order_boundary && map_wr.data_ready
                               && !tile.flush;

  assign write_to_boundary      = map_wr.done_tag[WriteTagWidth-1];
  assign select_wr.done_valid   = map_wr.done_valid && !write_to_boundary;
  assign select_wr.done_tag     = map_wr.done_tag[WriteTagWidth-2:0];
  assign boundary_wr.done_valid = map_wr.done_valid && write_to_boundary;
  assign boundary_wr.done_tag   = map_wr.done_tag[WriteTagWidth-2:0];

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  // A tile is done when the store has written its last norms, selection has
  // every map write acknowledged and the boundary unit every export write. All
  // three finish tiles in command order.
  logic [CmdCountWidth:0]         store_pending;
  logic [CmdCountWidth:0]         select_pending;
  logic [CmdCountWidth:0]         boundary_pending;
  logic [CmdDepth-1:0][CountWidth-1:0] update_fifo;
  logic                           update_head;
  logic                           engine_done;

  assign engine_done = (store_pending != '0) && (select_pending != '0) && (boundary_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      store_pending    <= '0;
      select_pending   <= '0;
      boundary_pending <= '0;
      update_head      <= 1'b0;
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
      boundary_pending <= boundary_pending + (CmdCountWidth + 1)'(unit_tile[UnitBoundary].done)
                        - (CmdCountWidth + 1)'(engine_done);
    end
  end

  assign tile.done    = engine_done;
  assign tile.updates = update_fifo[update_head];
  assign tile.idle    = &unit_idle && !(|queue_nonempty) && store_pending == '0
                      && select_pending == '0 && boundary_pending == '0;

endmodule
