// =============================================================================
// dgv_select_cover.sv
// Cover points of disparity selection
// =============================================================================

module dgv_select_cover
  import dgv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         idle,
    input logic                         cmd_take,
    input out_kind_e                    cmd_kind,
    input logic                         node_valid,
    input logic                         node_take,
    input logic                         claim_wait,
    input logic      [DispIdxWidth-1:0] best_d,
    input logic      [    MsgWidth-1:0] best,
    input logic      [    MsgWidth-1:0] second,
    input logic      [    MsgWidth-1:0] minus,
    input logic      [    MsgWidth-1:0] plus,
    input logic      [      XWidth-1:0] node_x,
    input logic      [DispCntWidth-1:0] disp_range,
    input logic      [   ConfWidth-1:0] conf_scale,
    input logic                         half_res,
    input logic                         req_valid,
    input logic                         req_ready,
    input logic                         data_valid,
    input logic                         data_ready
);

  localparam int ConfMax = 255;

  logic                               settled;
  logic                               checking;
  logic                               edge_d;
  logic signed [        MsgWidth+1:0] den;
  logic signed [          MsgWidth:0] num;
  logic        [          MsgWidth:0] magnitude;
  logic        [          MsgWidth:0] margin;
  logic        [MsgWidth+ConfWidth:0] scaled;
  logic signed [        MsgWidth-1:0] best_value;
  logic signed [        MsgWidth-1:0] second_value;
  logic signed [        MsgWidth-1:0] minus_value;
  logic signed [        MsgWidth-1:0] plus_value;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // Terms of the parabola fit and the confidence, as the specification gives them
  assign edge_d = (best_d == '0) || (best_d == DispIdxWidth'(disp_range - 1'b1));
  assign best_value = best;
  assign minus_value = minus;
  assign plus_value = plus;
  assign second_value = second;
  assign den = (MsgWidth + 2)'(minus_value) + (MsgWidth + 2)'(plus_value)
      - ((MsgWidth + 2)'(best_value) <<< 1);
  assign num = (MsgWidth + 1)'(minus_value) - (MsgWidth + 1)'(plus_value);
  assign magnitude = num[MsgWidth] ? (MsgWidth + 1)'(-num) : (MsgWidth + 1)'(num);
  assign margin = (MsgWidth + 1)'(second_value) - (MsgWidth + 1)'(best_value);
  assign scaled = (MsgWidth + ConfWidth + 1)'(margin) * (MsgWidth + ConfWidth + 1)'(conf_scale);

  // ---------------------------------------------------------------------------
  // Selection arithmetic
  // ---------------------------------------------------------------------------
  c_best_first :
  cover property (@(posedge clk) disable iff (!checking) node_take && (best_d == '0));

  c_best_last :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && (best_d == DispIdxWidth'(disp_range - 1'b1)));

  c_offset_negative :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && !edge_d && (den != '0) && num[MsgWidth]);

  c_offset_positive :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && !edge_d && (den != '0) && !num[MsgWidth] && (num != '0));

  c_offset_whole :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && !edge_d && (den > 0) && ((MsgWidth + 2)'(magnitude) >= den));

  c_invalid_node :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && ((XWidth + 1)'(best_d) > ((XWidth + 1)'(node_x) << half_res)));

  c_zero_margin :
  cover property (@(posedge clk) disable iff (!checking) node_take && (margin == '0));

  c_confidence_saturated :
  cover property (@(posedge clk) disable iff (!checking)
      node_take && ((scaled >> FracBits) > (MsgWidth + ConfWidth + 1)'(ConfMax)));

  // ---------------------------------------------------------------------------
  // Tiles and writes
  // ---------------------------------------------------------------------------
  c_tile_maps :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (cmd_kind == OutMaps));

  c_tile_raw :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (cmd_kind == OutRaw));

  c_tile_seed :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (cmd_kind == OutSeed));

  c_tile_no_output :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (cmd_kind == OutNone));

  c_node_waits_for_buffer :
  cover property (@(posedge clk) disable iff (!checking) node_valid && claim_wait);

  c_request_stalled :
  cover property (@(posedge clk) disable iff (!checking) req_valid && !req_ready);

  c_data_stalled :
  cover property (@(posedge clk) disable iff (!checking) data_valid && !data_ready);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

endmodule

bind dgv_select dgv_select_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (tile.flush),
    .idle      (tile.idle),
    .cmd_take  (cmd_take),
    .cmd_kind  (tile.cmd.out_kind),
    .node_valid(node_valid),
    .node_take (node_take),
    .claim_wait((tile_q == TileRun) && (nodes_taken_q != nodes_expected_q) && !claim_ok),
    .best_d    (node_best_d),
    .best      (node_best),
    .second    (node_second),
    .minus     (node_minus),
    .plus      (node_plus),
    .node_x    (node_x),
    .disp_range(tile.desc.disp_range),
    .conf_scale(tile.desc.conf_scale),
    .half_res  (tile.desc.half_res),
    .req_valid (map_wr.req_valid),
    .req_ready (map_wr.req_ready),
    .data_valid(map_wr.data_valid),
    .data_ready(map_wr.data_ready)
);
