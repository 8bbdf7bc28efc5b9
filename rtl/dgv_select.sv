// =============================================================================
// dgv_select.sv  Disparity selection of one engine
// =============================================================================

// Beliefs are never held back. The store starts a zigzag with final nodes
// only against a credit, one for each queue slot, and every slot freed sends
// its credit back. A tile command sets where the nodes of that tile go, and
// the queue holds nodes of the next tile until its command is taken, which is
// as soon as the tile before has all its nodes out of the queue. A tile is
// done once the buffers it filled have drained and the last of its writes has
// its response.
module dgv_select
  import dgv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_belief_if.sink belief,
          dgv_wr_if.client   map_wr
);

  localparam int QueueSlots = belief.Credits;
  localparam int DoneDepth = 2;
  localparam int NodeWidth = XWidth + RowWidth + 1;
  localparam int TagWidth = map_wr.TagWidth;

  typedef enum logic [1:0] {
    TileIdle,
    TileSetup,
    TileRun
  } tile_e;

  // ---------------------------------------------------------------------------
  // Tile command
  // ---------------------------------------------------------------------------
  // Fields of the tile command that selection keeps
  typedef struct packed {
    logic [LevelWidth-1:0] level;
    out_kind_e             out_kind;
    logic [XWidth-1:0]     core_x0;
    logic [XWidth-1:0]     core_x1;
    logic [YWidth-1:0]     core_y0;
    logic [YWidth-1:0]     core_y1;
    logic [YWidth-1:0]     y0;
  } tile_t;

  tile_e                  tile_q;
  tile_t                  cmd_q;
  logic  [ NodeWidth-1:0] nodes_expected_q;
  logic  [ NodeWidth-1:0] core_width_q;
  logic  [ NodeWidth-1:0] core_height_q;
  logic  [ NodeWidth-1:0] nodes_taken_q;
  logic                   cmd_take;
  logic                   tile_id_q;
  logic                   layout_start_q;
  logic                   layout_ready;
  logic                   pack_idle;
  logic  [           1:0] tile_open;
  logic                   drain_push;
  logic                   drain_full;
  logic                   done_full;
  logic                   done_push;
  logic  [CountWidth-1:0] writes_issued;
  logic  [CountWidth-1:0] writes_done;
  logic                   node_take;
  logic                   track_empty;
  logic                   slot_freed;

  assign cmd_take       = tile.cmd_valid && tile.cmd_ready;
  assign tile.cmd_ready = (tile_q == TileIdle) && !drain_full && !tile.flush;
  assign tile.updates   = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      tile_q    <= TileIdle;
      tile_id_q <= 1'b0;
    end else begin
      unique case (tile_q)
        TileIdle: begin
          if (cmd_take) begin
            tile_id_q <= !tile_id_q;
            if (tile.cmd.out_kind != OutNone) tile_q <= TileSetup;
          end
        end
        TileSetup: begin
          if (layout_ready && !layout_start_q) tile_q <= TileRun;
        end
        TileRun: begin
          if (nodes_taken_q == nodes_expected_q) tile_q <= TileIdle;
        end
        default: begin
          tile_q <= TileIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      layout_start_q <= 1'b0;
    end else begin
      layout_start_q <= cmd_take && tile.cmd.out_kind != OutNone;
    end
  end

  // Core nodes of the tile, every one of which is final in its last sweep.
  // The count is formed from the registered command while the rows are set
  // up, which takes more than two cycles, so the core sides are registered
  // ahead of the multiply.
  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_q.level <= tile.cmd.level;
      cmd_q.out_kind <= tile.cmd.out_kind;
      cmd_q.core_x0 <= tile.cmd.core_x0;
      cmd_q.core_x1 <= tile.cmd.core_x1;
      cmd_q.core_y0 <= tile.cmd.core_y0;
      cmd_q.core_y1 <= tile.cmd.core_y1;
      cmd_q.y0 <= tile.cmd.y0;
      nodes_taken_q <= '0;
    end else if (node_take) begin
      nodes_taken_q <= nodes_taken_q + 1'b1;
    end
    core_width_q  <= NodeWidth'(cmd_q.core_x1) - NodeWidth'(cmd_q.core_x0) + 1'b1;
    core_height_q <= NodeWidth'(cmd_q.core_y1) - NodeWidth'(cmd_q.core_y0) + 1'b1;
    if (tile_q == TileSetup) begin
      nodes_expected_q <= core_width_q * core_height_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Trackers and node queue
  // ---------------------------------------------------------------------------
  logic                    node_valid;
  logic                    node_ready;
  logic [DispIdxWidth-1:0] node_best_d;
  logic [    MsgWidth-1:0] node_best;
  logic [    MsgWidth-1:0] node_second;
  logic [    MsgWidth-1:0] node_minus;
  logic [    MsgWidth-1:0] node_plus;
  logic [      XWidth-1:0] node_x;
  logic [      YWidth-1:0] node_y;
  logic                    claim_ok;
  logic                    claim_buffer;

  dgv_select_track #(
      .Slots(QueueSlots)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (tile.flush),
      .belief_valid     (belief.valid),
      .belief_first     (belief.first),
      .belief_last      (belief.last),
      .belief_descending(belief.descending),
      .belief_d         (belief.d),
      .belief           (belief.belief),
      .belief_x_left    (belief.info.x_left),
      .belief_y0        (belief.info.y0),
      .belief_col_odd   (belief.info.col_odd),
      .belief_final     (belief.info.final_node),
      .node_valid       (node_valid),
      .node_ready       (node_ready),
      .node_best_d      (node_best_d),
      .node_best        (node_best),
      .node_second      (node_second),
      .node_minus       (node_minus),
      .node_plus        (node_plus),
      .node_x           (node_x),
      .node_y           (node_y),
      .slot_freed       (slot_freed),
      .empty            (track_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      belief.credit <= 1'b0;
    end else begin
      belief.credit <= slot_freed;
    end
  end

  // A node leaves the queue once its tile runs and its chunk has a buffer
  assign node_ready = (tile_q == TileRun) && (nodes_taken_q != nodes_expected_q) && claim_ok;
  assign node_take  = node_valid && node_ready;

  // ---------------------------------------------------------------------------
  // Disparity, confidence and seed
  // ---------------------------------------------------------------------------
  logic                    result_valid;
  logic [             2:0] result_column;
  logic [      YWidth-1:0] result_y;
  logic                    result_buffer;
  logic [DispOutWidth-1:0] result_disp;
  logic [   ConfWidth-1:0] result_conf;
  logic [   SeedWidth-1:0] result_seed;

  dgv_select_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (tile.flush),
      .disp_range(tile.desc.disp_range),
      .conf_scale(tile.desc.conf_scale),
      .half_res  (tile.desc.half_res),
      .in_valid  (node_take),
      .in_best_d (node_best_d),
      .in_best   (node_best),
      .in_second (node_second),
      .in_minus  (node_minus),
      .in_plus   (node_plus),
      .in_x      (node_x),
      .in_y      (node_y),
      .in_tag    (claim_buffer),
      .out_valid (result_valid),
      .out_column(result_column),
      .out_y     (result_y),
      .out_tag   (result_buffer),
      .out_disp  (result_disp),
      .out_conf  (result_conf),
      .out_seed  (result_seed)
  );

  // ---------------------------------------------------------------------------
  // Map rows
  // ---------------------------------------------------------------------------
  addr_t                   disp_row;
  logic  [StrideWidth-1:0] disp_stride;
  addr_t                   conf_row;
  logic  [StrideWidth-1:0] conf_stride;

  dgv_select_layout u_layout (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (tile.flush),
      .start          (layout_start_q),
      .frame_width    (tile.desc.width),
      .frame_height   (tile.desc.height),
      .algorithm      (tile.desc.algorithm),
      .levels         (tile.desc.levels),
      .half_res       (tile.desc.half_res),
      .disp_range     (tile.desc.disp_range),
      .tile_widths    (tile.desc.tile_width),
      .overlap        (tile.desc.overlap),
      .scratch_base   (tile.desc.scratch_base),
      .map_disp_base  (tile.desc.disp_base),
      .map_disp_stride(tile.desc.disp_stride),
      .map_conf_base  (tile.desc.conf_base),
      .map_conf_stride(tile.desc.conf_stride),
      .level          (cmd_q.level),
      .out_kind       (cmd_q.out_kind),
      .first_row      (cmd_q.core_y0),
      .ready          (layout_ready),
      .disp_row       (disp_row),
      .disp_stride    (disp_stride),
      .conf_row       (conf_row),
      .conf_stride    (conf_stride)
  );

  // ---------------------------------------------------------------------------
  // Transpose buffers and writes
  // ---------------------------------------------------------------------------
  dgv_select_pack #(
      .TagWidth(TagWidth)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (tile.flush),
      .tile_id      (tile_id_q),
      .out_kind     (cmd_q.out_kind),
      .core_x0      (cmd_q.core_x0),
      .core_x1      (cmd_q.core_x1),
      .core_y0      (cmd_q.core_y0),
      .core_y1      (cmd_q.core_y1),
      .tile_y0      (cmd_q.y0),
      .disp_row     (disp_row),
      .disp_stride  (disp_stride),
      .conf_row     (conf_row),
      .conf_stride  (conf_stride),
      .claim_valid  (node_take),
      .claim_chunk  (node_x[XWidth-1:3]),
      .claim_ok     (claim_ok),
      .claim_buffer (claim_buffer),
      .result_valid (result_valid),
      .result_buffer(result_buffer),
      .result_column(result_column),
      .result_y     (result_y),
      .result_disp  (result_disp),
      .result_conf  (result_conf),
      .result_seed  (result_seed),
      .req_valid    (map_wr.req_valid),
      .req_ready    (map_wr.req_ready),
      .req_addr     (map_wr.req_addr),
      .req_beats    (map_wr.req_beats),
      .req_tag      (map_wr.req_tag),
      .data_valid   (map_wr.data_valid),
      .data_ready   (map_wr.data_ready),
      .data         (map_wr.data),
      .strb         (map_wr.strb),
      .data_last    (map_wr.data_last),
      .done_valid   (map_wr.done_valid),
      .tile_open    (tile_open),
      .writes_issued(writes_issued),
      .writes_done  (writes_done),
      .idle         (pack_idle)
  );

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  // Tiles whose nodes have all left the queue wait, in order, until no buffer
  // holds their rows. Each then leaves the count of writes issued up to its
  // last one, and is done when as many write responses have come back. Two
  // tiles at most wait, so the one-bit tile ids never meet.
  logic                  drain_id;
  logic                  drain_empty;
  logic                  done_empty;
  logic [CountWidth-1:0] done_mark;
  logic                  done_now;
  logic                  done_q;

  assign drain_push = (tile_q == TileRun && nodes_taken_q == nodes_expected_q)
                    || (tile_q == TileIdle && cmd_take && tile.cmd.out_kind == OutNone);
  assign done_push = !drain_empty && !tile_open[drain_id] && !done_full;
  assign done_now = !done_empty && writes_done == done_mark;

  // A tile without output taken in this cycle has the toggled id
  dgv_fifo #(
      .Width(1),
      .Depth(DoneDepth)
  ) u_drain_ids (
      .clk      (clk),
      .rst_n    (rst_n && !tile.flush),
      .push     (drain_push),
      .push_data((tile_q == TileIdle) ? !tile_id_q : tile_id_q),
      .pop      (done_push),
      .pop_data (drain_id),
      .empty    (drain_empty),
      .full     (drain_full)
  );

  dgv_fifo #(
      .Width(CountWidth),
      .Depth(DoneDepth)
  ) u_done_marks (
      .clk      (clk),
      .rst_n    (rst_n && !tile.flush),
      .push     (done_push),
      .push_data(writes_issued),
      .pop      (done_now),
      .pop_data (done_mark),
      .empty    (done_empty),
      .full     (done_full)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      done_q <= 1'b0;
    end else begin
      done_q <= done_now;
    end
  end

  // A done loaded in the cycle before a flush is masked at the port, because
  // the flush clears the register only at the end of its first cycle
  assign tile.done = done_q && !tile.flush;

  assign tile.idle = (tile_q == TileIdle) && drain_empty && done_empty && track_empty && pack_idle;

  // Fields that selection has no use for
  logic unused_inputs;
  assign unused_inputs = ^{tile.cmd, tile.desc, belief.info.level, map_wr.done_tag};

endmodule
