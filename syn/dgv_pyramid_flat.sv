// =============================================================================
// dgv_pyramid_flat.sv
// Pyramid unit with flat ports for unit builds
// =============================================================================

module dgv_pyramid_flat
  import dgv_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       cmd_valid,
    output logic                                                       cmd_ready,
    input  tile_cmd_t                                                  cmd,
    input  job_desc_t                                                  desc,
    output logic                                                       done,
    output logic      [  CountWidth-1:0]                               updates,
    input  logic                                                       flush,
    output logic                                                       idle,
    input  logic                                                       in_valid,
    output logic                                                       in_ready,
    input  logic      [  LevelWidth-1:0]                               in_level,
    input  logic      [      RowWidth:0]                               in_row,
    input  logic      [      XWidth-1:0]                               in_col,
    input  logic      [             3:0]                               in_col_count,
    input  logic      [DispIdxWidth-1:0]                               in_d_base,
    input  logic      [   CostLanes-1:0][CostLanes-1:0][CostWidth-1:0] in_cost,
    input  logic                                                       in_last,
    output logic                                                       out_valid,
    input  logic                                                       out_ready,
    output logic      [  LevelWidth-1:0]                               out_level,
    output logic      [      RowWidth:0]                               out_row,
    output logic      [      XWidth-1:0]                               out_col,
    output logic      [             1:0]                               out_col_count,
    output logic      [DispIdxWidth-1:0]                               out_d_base,
    output logic      [             1:0][CostLanes-1:0][CostWidth-1:0] out_cost,
    output logic                                                       out_last
);

  dgv_tile_if tile ();
  dgv_cost_if #(.Columns(CostLanes)) cost_in ();
  dgv_cost_if #(.Columns(2)) cost_out ();

  assign tile.cmd_valid    = cmd_valid;
  assign cmd_ready         = tile.cmd_ready;
  assign tile.cmd          = cmd;
  assign tile.desc         = desc;
  assign done              = tile.done;
  assign updates           = tile.updates;
  assign tile.flush        = flush;
  assign idle              = tile.idle;

  assign cost_in.valid     = in_valid;
  assign in_ready          = cost_in.ready;
  assign cost_in.level     = in_level;
  assign cost_in.row       = in_row;
  assign cost_in.col       = in_col;
  assign cost_in.col_count = in_col_count;
  assign cost_in.d_base    = in_d_base;
  assign cost_in.cost      = in_cost;
  assign cost_in.last      = in_last;

  assign out_valid         = cost_out.valid;
  assign cost_out.ready    = out_ready;
  assign out_level         = cost_out.level;
  assign out_row           = cost_out.row;
  assign out_col           = cost_out.col;
  assign out_col_count     = cost_out.col_count;
  assign out_d_base        = cost_out.d_base;
  assign out_cost          = cost_out.cost;
  assign out_last          = cost_out.last;

  dgv_pyramid u_pyramid (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (tile),
      .cost_in (cost_in),
      .cost_out(cost_out)
  );

endmodule
