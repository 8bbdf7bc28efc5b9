// =============================================================================
// dgv_cost_flat.sv
// Cost channel with flat ports for unit builds
// =============================================================================

module dgv_cost_flat
  import dgv_pkg::*;
#(
    parameter int TagWidth = 8
) (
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
    output logic                                                       req_valid,
    input  logic                                                       req_ready,
    output addr_t                                                      req_addr,
    output logic      [             4:0]                               req_beats,
    output logic      [    TagWidth-1:0]                               req_tag,
    input  logic                                                       data_valid,
    input  logic      [AxiDataWidth-1:0]                               data,
    input  logic                                                       data_last,
    input  logic      [    TagWidth-1:0]                               data_tag,
    output logic                                                       cost_valid,
    input  logic                                                       cost_ready,
    output logic      [  LevelWidth-1:0]                               cost_level,
    output logic      [      RowWidth:0]                               cost_row,
    output logic      [      XWidth-1:0]                               cost_col,
    output logic      [             3:0]                               cost_col_count,
    output logic      [DispIdxWidth-1:0]                               cost_d_base,
    output logic      [   CostLanes-1:0][CostLanes-1:0][CostWidth-1:0] cost,
    output logic                                                       cost_last
);

  dgv_tile_if tile ();
  dgv_rd_if #(.TagWidth(TagWidth)) img_rd ();
  dgv_cost_if #(.Columns(CostLanes)) cost_out ();

  assign tile.cmd_valid    = cmd_valid;
  assign cmd_ready         = tile.cmd_ready;
  assign tile.cmd          = cmd;
  assign tile.desc         = desc;
  assign done              = tile.done;
  assign updates           = tile.updates;
  assign tile.flush        = flush;
  assign idle              = tile.idle;

  assign req_valid         = img_rd.req_valid;
  assign img_rd.req_ready  = req_ready;
  assign req_addr          = img_rd.req_addr;
  assign req_beats         = img_rd.req_beats;
  assign req_tag           = img_rd.req_tag;
  assign img_rd.data_valid = data_valid;
  assign img_rd.data       = data;
  assign img_rd.data_last  = data_last;
  assign img_rd.data_tag   = data_tag;

  assign cost_valid        = cost_out.valid;
  assign cost_out.ready    = cost_ready;
  assign cost_level        = cost_out.level;
  assign cost_row          = cost_out.row;
  assign cost_col          = cost_out.col;
  assign cost_col_count    = cost_out.col_count;
  assign cost_d_base       = cost_out.d_base;
  assign cost              = cost_out.cost;
  assign cost_last         = cost_out.last;

  dgv_cost u_cost (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (tile),
      .img_rd  (img_rd),
      .cost_out(cost_out)
  );

endmodule
