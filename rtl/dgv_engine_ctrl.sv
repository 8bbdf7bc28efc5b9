// =============================================================================
// dgv_engine_ctrl.sv  Engine command queues, client multiplexers and completion
// =============================================================================

module dgv_engine_ctrl
  import dgv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_tile_if.sched  cost_tile,
          dgv_tile_if.sched  pyramid_tile,
          dgv_tile_if.sched  store_tile,
          dgv_tile_if.sched  select_tile,
          dgv_tile_if.sched  boundary_tile,
          dgv_rd_if.client   img_rd,
          dgv_wr_if.client   map_wr,
          dgv_rd_if.dma      cost_rd,
          dgv_rd_if.dma      boundary_rd,
          dgv_wr_if.dma      select_wr,
          dgv_wr_if.dma      boundary_wr
);

  // ---------------------------------------------------------------------------
  // Descriptor register
  // ---------------------------------------------------------------------------
  // The shadow set changes only between jobs, while every unit is idle, and
  // the first command of a job reaches a unit several cycles after its start.
  // One register here takes the register block's wires off the units' paths.
  job_desc_t desc_q;

  always_ff @(posedge clk) begin
    desc_q <= tile.desc;
  end

  // ---------------------------------------------------------------------------
  // Command store
  // ---------------------------------------------------------------------------
  // Each unit reads the store through its own pointer, so the cost channel can
  // run ahead into the next tile while the store drains the current one. A
  // command is taken only while the slowest unit has room, because its entry
  // would otherwise overwrite one that unit has still to read.
  localparam int NumUnits = 5;
  localparam int UnitCost = 0;
  localparam int UnitPyramid = 1;
  localparam int UnitStore = 2;
  localparam int UnitSelect = 3;
  localparam int UnitBoundary = 4;
  localparam int CmdDepth = 2;
  localparam int CmdPtrWidth = $clog2(CmdDepth);
  localparam int CmdCountWidth = $clog2(CmdDepth + 1);

  tile_cmd_t                                cmd_store      [CmdDepth];
  logic      [CmdPtrWidth:0]                write_ptr;
  logic      [CmdPtrWidth:0]                lapped_ptr;
  logic      [ NumUnits-1:0][CmdPtrWidth:0] read_ptr;
  logic      [ NumUnits-1:0]                queue_room;
  logic      [ NumUnits-1:0]                queue_nonempty;
  logic      [ NumUnits-1:0]                unit_ready;
  logic      [ NumUnits-1:0]                unit_idle;
  logic      [ NumUnits-1:0]                unit_valid;
  logic      [ NumUnits-1:0]                unit_pop;
  tile_cmd_t [ NumUnits-1:0]                unit_cmd;
  logic                                     cmd_take;

  assign cmd_take       = tile.cmd_valid && tile.cmd_ready;
  assign tile.cmd_ready = &queue_room && !tile.flush;

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_store[write_ptr[CmdPtrWidth-1:0]] <= tile.cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      write_ptr <= '0;
    end else if (cmd_take) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  // Read pointers, with a wrap bit above the entry index. A unit whose pointer
  // equals lapped_ptr is a whole store behind.
  assign lapped_ptr = {~write_ptr[CmdPtrWidth], write_ptr[CmdPtrWidth-1:0]};

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit_read
    assign queue_nonempty[unit] = read_ptr[unit] != write_ptr;
    assign queue_room[unit]     = read_ptr[unit] != lapped_ptr;
    assign unit_valid[unit]     = queue_nonempty[unit] && !tile.flush;
    assign unit_pop[unit]       = unit_valid[unit] && unit_ready[unit];
    assign unit_cmd[unit]       = cmd_store[read_ptr[unit][CmdPtrWidth-1:0]];

    always_ff @(posedge clk) begin
      if (!rst_n || tile.flush) begin
        read_ptr[unit] <= '0;
      end else if (unit_pop[unit]) begin
        read_ptr[unit] <= read_ptr[unit] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit tile ports
  // ---------------------------------------------------------------------------
  assign unit_ready = {
    boundary_tile.cmd_ready,
    select_tile.cmd_ready,
    store_tile.cmd_ready,
    pyramid_tile.cmd_ready,
    cost_tile.cmd_ready
  };
  assign unit_idle = {
    boundary_tile.idle, select_tile.idle, store_tile.idle, pyramid_tile.idle, cost_tile.idle
  };

  assign cost_tile.cmd_valid = unit_valid[UnitCost];
  assign cost_tile.cmd = unit_cmd[UnitCost];
  assign cost_tile.desc = desc_q;
  assign cost_tile.proceed = 1'b0;
  assign cost_tile.flush = tile.flush;

  assign pyramid_tile.cmd_valid = unit_valid[UnitPyramid];
  assign pyramid_tile.cmd = unit_cmd[UnitPyramid];
  assign pyramid_tile.desc = desc_q;
  assign pyramid_tile.proceed = 1'b0;
  assign pyramid_tile.flush = tile.flush;

  assign store_tile.cmd_valid = unit_valid[UnitStore];
  assign store_tile.cmd = unit_cmd[UnitStore];
  assign store_tile.desc = desc_q;
  assign store_tile.proceed = 1'b0;
  assign store_tile.flush = tile.flush;

  assign select_tile.cmd_valid = unit_valid[UnitSelect];
  assign select_tile.cmd = unit_cmd[UnitSelect];
  assign select_tile.desc = desc_q;
  assign select_tile.proceed = 1'b0;
  assign select_tile.flush = tile.flush;

  assign boundary_tile.cmd_valid = unit_valid[UnitBoundary];
  assign boundary_tile.cmd = unit_cmd[UnitBoundary];
  assign boundary_tile.desc = desc_q;
  assign boundary_tile.proceed = tile.proceed;
  assign boundary_tile.flush = tile.flush;

  // ---------------------------------------------------------------------------
  // Read client
  // ---------------------------------------------------------------------------
  // Each unit's client has one tag bit less than the engine's. The top tag bit
  // names the unit, 0 for the cost channel and 1 for the boundary unit.
  localparam int ReadTagWidth = img_rd.TagWidth;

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
  localparam int WriteTagWidth = map_wr.TagWidth;
  localparam int WriteOrderDepth = 4;

  logic [1:0] write_ready;
  logic       write_load;
  logic       write_pick_boundary;
  logic       order_full;
  logic       order_empty;
  logic       order_boundary;
  logic       write_beat;
  logic       write_to_boundary;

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
  assign map_wr.data = order_boundary ? boundary_wr.data : select_wr.data;
  assign map_wr.strb = order_boundary ? boundary_wr.strb : select_wr.strb;
  assign map_wr.data_last = order_boundary ? boundary_wr.data_last : select_wr.data_last;
  assign write_beat = map_wr.data_valid && map_wr.data_ready;
  assign select_wr.data_ready = !order_empty && !order_boundary && map_wr.data_ready && !tile.flush;
  assign boundary_wr.data_ready = !order_empty && order_boundary && map_wr.data_ready
                               && !tile.flush;

  assign write_to_boundary = map_wr.done_tag[WriteTagWidth-1];
  assign select_wr.done_valid = map_wr.done_valid && !write_to_boundary;
  assign select_wr.done_tag = map_wr.done_tag[WriteTagWidth-2:0];
  assign boundary_wr.done_valid = map_wr.done_valid && write_to_boundary;
  assign boundary_wr.done_tag = map_wr.done_tag[WriteTagWidth-2:0];

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  // A tile is done when the store has written its last norms, selection has
  // every map write acknowledged and the boundary unit every export write. All
  // three finish tiles in command order.
  logic [CmdCountWidth:0]                 store_pending;
  logic [CmdCountWidth:0]                 select_pending;
  logic [CmdCountWidth:0]                 boundary_pending;
  logic [   CmdDepth-1:0][CountWidth-1:0] update_fifo;
  logic                                   update_head;
  logic                                   engine_done;

  assign engine_done = (store_pending != '0) && (select_pending != '0) && (boundary_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      store_pending    <= '0;
      select_pending   <= '0;
      boundary_pending <= '0;
      update_head      <= 1'b0;
    end else begin
      if (store_tile.done) begin
        update_fifo[update_head+1'(store_pending)] <= store_tile.updates;
      end
      if (engine_done) begin
        update_head <= update_head + 1'b1;
      end
      store_pending <= store_pending + (CmdCountWidth + 1)'(store_tile.done)
                     - (CmdCountWidth + 1)'(engine_done);
      select_pending <= select_pending + (CmdCountWidth + 1)'(select_tile.done)
                      - (CmdCountWidth + 1)'(engine_done);
      boundary_pending <= boundary_pending + (CmdCountWidth + 1)'(boundary_tile.done)
                        - (CmdCountWidth + 1)'(engine_done);
    end
  end

  // The counters hold a done from the cycle before a flush until the end of
  // its first cycle, so the flush masks it at the port
  assign tile.done = engine_done && !tile.flush;
  assign tile.updates = update_fifo[update_head];
  assign tile.idle    = &unit_idle && !(|queue_nonempty) && store_pending == '0
                      && select_pending == '0 && boundary_pending == '0;

endmodule
