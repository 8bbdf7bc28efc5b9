// =============================================================================
// dgv_boundary.sv
// Boundary records and seeds between scratch and store
// =============================================================================

// Four parts work through the tile commands in order, each at its own pace:
// vertical imports, horizontal imports, seeds and exports. A part starts a
// tile only after the tile's release, because the scheduler issues tiles
// before the data that they read are written. A tile is done when all four
// have finished it, the exports once their writes have responses.
module dgv_boundary
  import dgv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          dgv_tile_if.engine  tile,
          dgv_bnd_if.boundary bnd,
          dgv_rd_if.client    rd,
          dgv_wr_if.client    wr
);

  localparam int ReadTagWidth = rd.TagWidth;
  localparam int WriteTagWidth = wr.TagWidth;
  localparam int SourceTagWidth = 4;
  localparam int Sources = 3;
  localparam int SourceVertical = 0;
  localparam int SourceHorizontal = 1;
  localparam int SourceSeed = 2;
  localparam int Parts = 4;
  localparam int PartCountWidth = 3;
  localparam int CmdDepth = 2;

  if (ReadTagWidth < SourceTagWidth + 2) begin : g_tag_check
    $error("dgv_boundary needs read tags of at least %0d bits", SourceTagWidth + 2);
  end

  logic flush;
  assign flush = tile.flush;

  // ---------------------------------------------------------------------------
  // Command and side addresses
  // ---------------------------------------------------------------------------
  tile_cmd_t                cmd_q;
  logic                     prep_busy_q;
  logic                     layout_wait_q;
  logic                     cmd_take;
  logic                     has_work;
  logic      [NumEdges-1:0] import_side;
  logic      [NumEdges-1:0] export_side;
  logic      [NumEdges-1:0] cmd_export_side;
  logic                     layout_ready;
  logic      [         4:0] record_beats;
  addr_t     [NumEdges-1:0] import_addr;
  addr_t     [NumEdges-1:0] export_addr;
  addr_t                    seed_addr;
  logic                     queues_room;
  logic                     prep_done;

  assign cmd_take       = tile.cmd_valid && tile.cmd_ready;
  assign tile.cmd_ready = !prep_busy_q && !flush;

  for (genvar side = 0; side < NumEdges; side++) begin : g_side
    assign import_side[side] = tile.cmd.side[side] == SideImport;
    assign export_side[side] = side_exports(cmd_q.out_kind, cmd_q.side[side]);
    assign cmd_export_side[side] = side_exports(tile.cmd.out_kind, tile.cmd.side[side]);
  end

  // Tiles of a block-based job carry no exchange and wait for no layout
  assign has_work = tile.cmd.seeded || (import_side != '0) || (cmd_export_side != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      prep_busy_q <= 1'b0;
    end else if (cmd_take) begin
      prep_busy_q   <= 1'b1;
      layout_wait_q <= has_work;
    end else if (prep_done) begin
      prep_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) cmd_q <= tile.cmd;
  end

  assign prep_done = prep_busy_q && (!layout_wait_q || layout_ready) && queues_room;

  dgv_boundary_layout u_layout (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (cmd_take && has_work),
      .cmd         (tile.cmd),
      .desc        (tile.desc),
      .ready       (layout_ready),
      .record_beats(record_beats),
      .import_addr (import_addr),
      .export_addr (export_addr),
      .seed_addr   (seed_addr)
  );

  // ---------------------------------------------------------------------------
  // Queues of the four parts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0]        enable;
    addr_t [1:0]       addr;
    logic [XWidth-1:0] records;
    logic [4:0]        record_beats;
  } lines_t;

  typedef struct packed {
    logic              seeded;
    addr_t             map_addr;
    logic [XWidth-1:0] x0;
    logic [XWidth-1:0] cols;
    logic [YWidth-1:0] y0;
    logic [RowWidth:0] rows;
    logic [XWidth-1:0] level_width;
    logic [YWidth-1:0] level_height;
  } seeds_t;

  typedef struct packed {
    logic [NumEdges-1:0]  enable;
    addr_t [NumEdges-1:0] addr;
  } exports_t;

  lines_t   vertical_in;
  lines_t   vertical_head;
  lines_t   horizontal_in;
  lines_t   horizontal_head;
  seeds_t   seeds_in;
  seeds_t   seeds_head;
  exports_t exports_in;
  exports_t exports_head;

  // Side 0 is west or north, side 1 east or south
  always_comb begin
    vertical_in.enable = {cmd_q.side[EdgeEast] == SideImport, cmd_q.side[EdgeWest] == SideImport};
    vertical_in.addr = {import_addr[EdgeEast], import_addr[EdgeWest]};
    vertical_in.records = XWidth'(cmd_q.rows);
    vertical_in.record_beats = record_beats;
    horizontal_in.enable = {
      cmd_q.side[EdgeSouth] == SideImport, cmd_q.side[EdgeNorth] == SideImport
    };
    horizontal_in.addr = {import_addr[EdgeSouth], import_addr[EdgeNorth]};
    horizontal_in.records = cmd_q.cols;
    horizontal_in.record_beats = record_beats;
    seeds_in.seeded = cmd_q.seeded;
    seeds_in.map_addr = seed_addr;
    seeds_in.x0 = cmd_q.x0;
    seeds_in.cols = cmd_q.cols;
    seeds_in.y0 = cmd_q.y0;
    seeds_in.rows = cmd_q.rows;
    seeds_in.level_width = cmd_q.level_width;
    seeds_in.level_height = cmd_q.level_height;
    exports_in.enable = export_side;
    exports_in.addr = export_addr;
  end

  logic [Parts-1:0] queue_full;
  logic [Parts-1:0] queue_empty;
  logic [Parts-1:0] part_start;
  logic [Parts-1:0] part_busy;
  logic [Parts-1:0] part_finished;

  assign queues_room = (queue_full == '0);

  dgv_fifo #(
      .Width($bits(lines_t)),
      .Depth(CmdDepth)
  ) u_vertical_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (prep_done),
      .push_data(vertical_in),
      .pop      (part_start[0]),
      .pop_data (vertical_head),
      .empty    (queue_empty[0]),
      .full     (queue_full[0])
  );

  dgv_fifo #(
      .Width($bits(lines_t)),
      .Depth(CmdDepth)
  ) u_horizontal_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (prep_done),
      .push_data(horizontal_in),
      .pop      (part_start[1]),
      .pop_data (horizontal_head),
      .empty    (queue_empty[1]),
      .full     (queue_full[1])
  );

  dgv_fifo #(
      .Width($bits(seeds_t)),
      .Depth(CmdDepth)
  ) u_seed_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (prep_done),
      .push_data(seeds_in),
      .pop      (part_start[2]),
      .pop_data (seeds_head),
      .empty    (queue_empty[2]),
      .full     (queue_full[2])
  );

  dgv_fifo #(
      .Width($bits(exports_t)),
      .Depth(CmdDepth)
  ) u_export_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (prep_done),
      .push_data(exports_in),
      .pop      (part_start[3]),
      .pop_data (exports_head),
      .empty    (queue_empty[3]),
      .full     (queue_full[3])
  );

  // Releases come one per command in command order, and may come before the
  // command reaches this unit, so each part counts the releases it has not
  // yet used
  logic                                 export_room;
  logic [Parts-1:0][PartCountWidth-1:0] released_q;
  logic [Parts-1:0]                     part_released;

  for (genvar part = 0; part < Parts; part++) begin : g_release
    assign part_released[part] = released_q[part] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        released_q[part] <= '0;
      end else begin
        released_q[part] <= released_q[part] + PartCountWidth'(tile.proceed)
                          - PartCountWidth'(part_start[part]);
      end
    end
  end

  assign part_start[0] = !queue_empty[0] && !part_busy[0] && part_released[0];
  assign part_start[1] = !queue_empty[1] && !part_busy[1] && part_released[1];
  assign part_start[2] = !queue_empty[2] && !part_busy[2] && part_released[2];
  assign part_start[3] = !queue_empty[3] && !part_busy[3] && part_released[3] && export_room;

  // ---------------------------------------------------------------------------
  // Read sources
  // ---------------------------------------------------------------------------
  logic  [       Sources-1:0]                     source_valid;
  logic  [       Sources-1:0]                     source_ready;
  addr_t [       Sources-1:0]                     source_addr;
  logic  [       Sources-1:0][               4:0] source_beats;
  logic  [       Sources-1:0][SourceTagWidth-1:0] source_tag;
  logic  [       Sources-1:0]                     source_data_valid;
  logic  [SourceTagWidth-1:0]                     data_tag;
  logic  [       Sources-1:0]                     grant;
  logic  [        XWidth-1:0]                     vertical_pos;
  logic                                           unused_vertical_pos;

  dgv_boundary_fetch #(
      .Interleave(1'b0),
      .TagWidth  (SourceTagWidth)
  ) u_vertical (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (part_start[0]),
      .side_enable (vertical_head.enable),
      .side_addr   (vertical_head.addr),
      .records     (vertical_head.records),
      .record_beats(vertical_head.record_beats),
      .busy        (part_busy[0]),
      .finished    (part_finished[0]),
      .req_valid   (source_valid[SourceVertical]),
      .req_ready   (source_ready[SourceVertical]),
      .req_addr    (source_addr[SourceVertical]),
      .req_beats   (source_beats[SourceVertical]),
      .req_tag     (source_tag[SourceVertical]),
      .data_valid  (source_data_valid[SourceVertical]),
      .data        (rd.data),
      .data_last   (rd.data_last),
      .data_tag    (data_tag),
      .out_valid   (bnd.vert_valid),
      .out_ready   (bnd.vert_ready),
      .out_side    (bnd.vert_side),
      .out_pos     (vertical_pos),
      .out_beat    (bnd.vert_beat),
      .out_data    (bnd.vert_data)
  );

  assign bnd.vert_pos        = RowWidth'(vertical_pos);
  assign unused_vertical_pos = ^vertical_pos[XWidth-1:RowWidth];

  dgv_boundary_fetch #(
      .Interleave(1'b1),
      .TagWidth  (SourceTagWidth)
  ) u_horizontal (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (part_start[1]),
      .side_enable (horizontal_head.enable),
      .side_addr   (horizontal_head.addr),
      .records     (horizontal_head.records),
      .record_beats(horizontal_head.record_beats),
      .busy        (part_busy[1]),
      .finished    (part_finished[1]),
      .req_valid   (source_valid[SourceHorizontal]),
      .req_ready   (source_ready[SourceHorizontal]),
      .req_addr    (source_addr[SourceHorizontal]),
      .req_beats   (source_beats[SourceHorizontal]),
      .req_tag     (source_tag[SourceHorizontal]),
      .data_valid  (source_data_valid[SourceHorizontal]),
      .data        (rd.data),
      .data_last   (rd.data_last),
      .data_tag    (data_tag),
      .out_valid   (bnd.horiz_valid),
      .out_ready   (bnd.horiz_ready),
      .out_side    (bnd.horiz_side),
      .out_pos     (bnd.horiz_pos),
      .out_beat    (bnd.horiz_beat),
      .out_data    (bnd.horiz_data)
  );

  dgv_boundary_seed #(
      .TagWidth(SourceTagWidth)
  ) u_seed (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (part_start[2]),
      .seeded      (seeds_head.seeded),
      .map_addr    (seeds_head.map_addr),
      .x0          (seeds_head.x0),
      .cols        (seeds_head.cols),
      .y0          (seeds_head.y0),
      .rows        (seeds_head.rows),
      .level_width (seeds_head.level_width),
      .level_height(seeds_head.level_height),
      .busy        (part_busy[2]),
      .finished    (part_finished[2]),
      .req_valid   (source_valid[SourceSeed]),
      .req_ready   (source_ready[SourceSeed]),
      .req_addr    (source_addr[SourceSeed]),
      .req_beats   (source_beats[SourceSeed]),
      .req_tag     (source_tag[SourceSeed]),
      .data_valid  (source_data_valid[SourceSeed]),
      .data        (rd.data),
      .data_last   (rd.data_last),
      .data_tag    (data_tag),
      .seed_valid  (bnd.seed_valid),
      .seed_ready  (bnd.seed_ready),
      .seed_col    (bnd.seed_col),
      .seed_data   (bnd.seed_data)
  );

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The upper tag bits name the source of a request. A request that waits
  // keeps its grant, so it does not change before it is taken.
  logic [Sources-1:0] arbiter_grant;
  logic [Sources-1:0] held_grant_q;
  logic               hold_q;

  dgv_arb_rr #(
      .NumRequests(Sources)
  ) u_read_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(source_valid),
      .advance(rd.req_ready && !hold_q && !flush),
      .grant  (arbiter_grant)
  );

  assign grant = hold_q ? held_grant_q : arbiter_grant;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_q <= 1'b0;
    end else begin
      hold_q       <= rd.req_valid && !rd.req_ready;
      held_grant_q <= grant;
    end
  end

  always_comb begin
    rd.req_valid = (source_valid != '0) && !flush;
    rd.req_addr  = '0;
    rd.req_beats = '0;
    rd.req_tag   = '0;
    for (int source = 0; source < Sources; source++) begin
      if (grant[source]) begin
        rd.req_addr  = source_addr[source];
        rd.req_beats = source_beats[source];
        rd.req_tag   = ReadTagWidth'({2'(source), source_tag[source]});
      end
    end
  end

  assign source_ready = grant & {Sources{rd.req_ready && !flush}};
  assign data_tag     = rd.data_tag[SourceTagWidth-1:0];

  for (genvar source = 0; source < Sources; source++) begin : g_route
    assign source_data_valid[source] =
        rd.data_valid && (rd.data_tag[SourceTagWidth+:2] == 2'(source));
  end

  logic unused_read_tag;
  assign unused_read_tag = ^rd.data_tag[ReadTagWidth-1:SourceTagWidth];

  // ---------------------------------------------------------------------------
  // Exports and write port
  // ---------------------------------------------------------------------------
  logic export_idle;

  dgv_boundary_export #(
      .TagWidth(WriteTagWidth)
  ) u_export (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (part_start[3]),
      .side_enable(exports_head.enable),
      .side_addr  (exports_head.addr),
      .busy       (part_busy[3]),
      .room       (export_room),
      .idle       (export_idle),
      .finished   (part_finished[3]),
      .exp_valid  (bnd.exp_valid),
      .exp_ready  (bnd.exp_ready),
      .exp_side   (bnd.exp_side),
      .exp_data   (bnd.exp_data),
      .exp_last   (bnd.exp_last),
      .req_valid  (wr.req_valid),
      .req_ready  (wr.req_ready),
      .req_addr   (wr.req_addr),
      .req_beats  (wr.req_beats),
      .req_tag    (wr.req_tag),
      .data_valid (wr.data_valid),
      .data_ready (wr.data_ready),
      .data       (wr.data),
      .strb       (wr.strb),
      .data_last  (wr.data_last),
      .done_valid (wr.done_valid),
      .done_tag   (wr.done_tag)
  );

  // The burst addresses follow the stream order, which the checker holds to
  logic unused_fields;
  assign unused_fields = ^{bnd.exp_pos, bnd.exp_beat, cmd_q};

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  // Each part finishes tiles in command order
  logic [Parts-1:0][PartCountWidth-1:0] finished_q;
  logic                                 tile_done;
  logic [Parts-1:0]                     part_pending;

  for (genvar part = 0; part < Parts; part++) begin : g_pending
    assign part_pending[part] = finished_q[part] != '0;
  end

  assign tile_done = &part_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      finished_q <= '0;
    end else begin
      for (int part = 0; part < Parts; part++) begin
        finished_q[part] <= finished_q[part] + PartCountWidth'(part_finished[part])
                          - PartCountWidth'(tile_done);
      end
    end
  end

  // The counters hold a done from the cycle before a flush until the end of
  // its first cycle, so the flush masks it at the port
  assign tile.done = tile_done && !flush;
  assign tile.updates = '0;
  assign tile.idle    = !prep_busy_q && (queue_empty == '1) && (part_busy[2:0] == '0) && export_idle
                     && (part_pending == '0);

endmodule
