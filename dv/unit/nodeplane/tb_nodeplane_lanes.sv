// =============================================================================
// tb_nodeplane_lanes.sv
// Stand-in for a group's PEs, fed by the behavioural PE
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
module dgv_np_lanes
  import dgv_pkg::*;
#(
    parameter int Rows = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [RowWidth-1:0] first_row,

    input logic                    valid,
    input logic                    first,
    input logic                    last,
    input logic                    second,
    input logic                    descending,
    input logic [DispIdxWidth-1:0] d,
    input logic [DispCntWidth-1:0] disp_range,
    input logic [  SlopeWidth-1:0] slope,
    input logic [  TruncWidth-1:0] trunc,
    input logic [  RecipWidth-1:0] recip,

    input logic [Rows-1:0]                               lane_valid,
    input logic [Rows-1:0][ NumEdges-1:0]                edge_zero,
    input logic [Rows-1:0][CostWidth-1:0]                cost,
    input logic [Rows-1:0][ NumEdges-1:0][ MsgWidth-1:0] msg,
    input logic [Rows-1:0][ NumEdges-1:0][NormWidth-1:0] norm,

    output logic                                                 out_valid,
    output logic                                                 out_second,
    output logic [DispIdxWidth-1:0]                              out_d,
    output logic [        Rows-1:0]                              out_lane_valid,
    output logic [        Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] out_msg,
    output logic                                                 norm_valid,
    output logic [        Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm,

    output logic                                  belief_valid,
    output logic                                  belief_first,
    output logic                                  belief_last,
    output logic                                  belief_descending,
    output logic [DispIdxWidth-1:0]               belief_d,
    output logic [        Rows-1:0][MsgWidth-1:0] belief
);

  assign out_valid         = tb_nodeplane.pe_if.out_valid;
  assign out_second        = tb_nodeplane.pe_if.out_second;
  assign out_d             = tb_nodeplane.pe_if.out_d;
  assign out_lane_valid    = tb_nodeplane.pe_if.out_lane_valid[int'(first_row)+:Rows];
  assign out_msg           = tb_nodeplane.pe_if.out_msg[int'(first_row)+:Rows];
  assign norm_valid        = tb_nodeplane.pe_if.norm_valid;
  assign out_norm          = tb_nodeplane.pe_if.out_norm[int'(first_row)+:Rows];

  // Beliefs are not checked here
  assign belief_valid      = 1'b0;
  assign belief_first      = 1'b0;
  assign belief_last       = 1'b0;
  assign belief_descending = 1'b0;
  assign belief_d          = '0;
  assign belief            = '0;

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
