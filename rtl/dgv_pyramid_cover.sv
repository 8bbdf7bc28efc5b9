// =============================================================================
// dgv_pyramid_cover.sv
// Cover points of the pyramid unit
// =============================================================================

module dgv_pyramid_cover
  import dgv_pkg::*;
#(
    parameter int InCountWidth  = 4,
    parameter int OutCountWidth = 2,
    parameter int OutColumns    = 2
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   flush,
    input logic                                                   idle,
    input logic                                                   cmd_valid,
    input logic                                                   cmd_ready,
    input logic [   LevelWidth-1:0]                               cmd_level,
    input logic [              1:0]                               ctx_count,
    input logic [   LevelWidth-1:0]                               ctx_level,
    input logic                                                   in_valid,
    input logic                                                   in_ready,
    input logic [ InCountWidth-1:0]                               in_col_count,
    input logic                                                   row_copied,
    input logic                                                   out_valid,
    input logic                                                   out_ready,
    input logic [   LevelWidth-1:0]                               out_level,
    input logic [OutCountWidth-1:0]                               out_col_count,
    input logic [ DispIdxWidth-1:0]                               out_d_base,
    input logic [   OutColumns-1:0][CostLanes-1:0][CostWidth-1:0] out_cost,
    input logic [ DispCntWidth-1:0]                               disp_range
);

  logic settled;
  logic checking;
  logic in_take;
  logic out_take;
  logic saturated;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;
  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;

  // A level-4 sum clamped at CostMax in a column and lane that carry a cost
  always_comb begin
    saturated = 1'b0;
    for (int column = 0; column < OutColumns; column++) begin
      for (int lane = 0; lane < CostLanes; lane++) begin
        saturated |= (column < int'(out_col_count))
            && ((DispCntWidth + 1)'(out_d_base) + (DispCntWidth + 1)'(lane)
                < (DispCntWidth + 1)'(disp_range))
            && (out_cost[column][lane] == CostWidth'(CostMax));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  c_level_0 :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_level == 3'd0));

  c_level_1 :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_level == 3'd1));

  c_level_2 :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_level == 3'd2));

  c_level_3 :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_level == 3'd3));

  c_level_4 :
  cover property (@(posedge clk) disable iff (!checking) out_take && (out_level == 3'd4));

  // A tile of another level queued behind the one being summed
  c_level_change_queued :
  cover property (@(posedge clk) disable iff (!checking)
      cmd_valid && cmd_ready && (ctx_count == 2'd1) && (cmd_level != ctx_level));

  // ---------------------------------------------------------------------------
  // Odd sizes
  // ---------------------------------------------------------------------------
  // The last column of an odd level width is sent alone
  c_odd_level_width :
  cover property (@(posedge clk) disable iff (!checking)
      out_take && (out_level != '0) && (out_col_count == OutCountWidth'(1)));

  c_copied_row :
  cover property (@(posedge clk) disable iff (!checking) in_take && row_copied);

  c_level_4_saturated :
  cover property (@(posedge clk) disable iff (!checking)
      out_take && (out_level == 3'd4) && saturated);

  c_pass_beyond_frame :
  cover property (@(posedge clk) disable iff (!checking) in_take && (in_col_count == '0));

  // ---------------------------------------------------------------------------
  // Flow control
  // ---------------------------------------------------------------------------
  c_output_stalled :
  cover property (@(posedge clk) disable iff (!checking) out_valid && !out_ready);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

endmodule

bind dgv_pyramid dgv_pyramid_cover #(
    .InCountWidth (InCountWidth),
    .OutCountWidth(OutCountWidth),
    .OutColumns   (OutColumns)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (tile.flush),
    .idle         (tile.idle),
    .cmd_valid    (tile.cmd_valid),
    .cmd_ready    (tile.cmd_ready),
    .cmd_level    (tile.cmd.level),
    .ctx_count    (ctx_count),
    .ctx_level    (ctx.level),
    .in_valid     (cost_in.valid),
    .in_ready     (cost_in.ready),
    .in_col_count (cost_in.col_count),
    .row_copied   (in_next.row_shift != '0),
    .out_valid    (cost_out.valid),
    .out_ready    (cost_out.ready),
    .out_level    (cost_out.level),
    .out_col_count(cost_out.col_count),
    .out_d_base   (cost_out.d_base),
    .out_cost     (cost_out.cost),
    .disp_range   (tile.desc.disp_range)
);
