// =============================================================================
// dgv_cost_cover.sv
// Cover points of the cost channel
// =============================================================================

module dgv_cost_cover
  import dgv_pkg::*;
#(
    parameter int CountOutWidth = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        idle,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input census_e                     census,
    input logic    [       XWidth-1:0] width,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic                        out_valid,
    input logic                        out_ready,
    input logic    [       XWidth-1:0] out_col,
    input logic    [CountOutWidth-1:0] out_col_count,
    input logic    [ DispIdxWidth-1:0] out_d_base,
    input logic                        walk_active,
    input logic                        advance,
    input logic                        right_ready,
    input logic                        left_ready
);

  logic settled;
  logic checking;
  logic cmd_take;
  logic out_take;
  logic [XWidth:0] out_end;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;
  assign cmd_take = cmd_valid && cmd_ready;
  assign out_take = out_valid && out_ready && (out_col_count != '0);
  assign out_end  = (XWidth + 1)'(out_col) + (XWidth + 1)'(out_col_count);

  // ---------------------------------------------------------------------------
  // Census windows
  // ---------------------------------------------------------------------------
  c_census_5x5 :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (census == Census5x5));

  c_census_7x7 :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (census == Census7x7));

  c_census_9x7 :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && (census == Census9x7));

  // ---------------------------------------------------------------------------
  // Image edges
  // ---------------------------------------------------------------------------
  c_left_image_edge :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_col == '0));

  c_right_image_edge :
  cover property (@(posedge clk) disable iff (!checking)
      out_take && (out_end == (XWidth + 1)'(width)));

  // Every column of the beat matches left of the right image
  c_match_left_of_image :
  cover property (@(posedge clk) disable iff (!checking)
      out_take && (out_end <= (XWidth + 1)'(out_d_base)));

  // ---------------------------------------------------------------------------
  // Stalls
  // ---------------------------------------------------------------------------
  c_walk_waits_for_fill :
  cover property (@(posedge clk) disable iff (!checking)
      walk_active && advance && !(right_ready && left_ready));

  c_read_request_stalled :
  cover property (@(posedge clk) disable iff (!checking) req_valid && !req_ready);

  c_output_stalled :
  cover property (@(posedge clk) disable iff (!checking) out_valid && !out_ready);

  c_command_while_busy :
  cover property (@(posedge clk) disable iff (!checking) cmd_take && !idle);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

endmodule

bind dgv_cost dgv_cost_cover #(
    .CountOutWidth(CountOutWidth)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (tile.flush),
    .idle         (tile.idle),
    .cmd_valid    (tile.cmd_valid),
    .cmd_ready    (tile.cmd_ready),
    .census       (tile.desc.census),
    .width        (tile.desc.width),
    .req_valid    (img_rd.req_valid),
    .req_ready    (img_rd.req_ready),
    .out_valid    (cost_out.valid),
    .out_ready    (cost_out.ready),
    .out_col      (cost_out.col),
    .out_col_count(cost_out.col_count),
    .out_d_base   (cost_out.d_base),
    .walk_active  (walk_active),
    .advance      (advance),
    .right_ready  (right_ready),
    .left_ready   (left_ready)
);
