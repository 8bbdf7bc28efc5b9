// =============================================================================
// dgv_msg_array_flat.sv  Message array with flat ports for unit builds
// =============================================================================

module dgv_msg_array_flat
  import dgv_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        valid,
    input  logic                                                        first,
    input  logic                                                        last,
    input  logic                                                        second,
    input  logic                                                        descending,
    input  logic       [DispIdxWidth-1:0]                               d,
    input  logic       [DispCntWidth-1:0]                               disp_range,
    input  logic       [  SlopeWidth-1:0]                               slope,
    input  logic       [  TruncWidth-1:0]                               trunc,
    input  logic       [       NumPe-1:0]                               lane_valid,
    input  logic       [       NumPe-1:0][ NumEdges-1:0]                edge_zero,
    input  logic       [       NumPe-1:0][CostWidth-1:0]                cost,
    input  logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] msg,
    input  logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] norm,
    input  node_info_t                                                  info,
    output logic                                                        out_valid,
    output logic                                                        out_second,
    output logic       [DispIdxWidth-1:0]                               out_d,
    output logic       [       NumPe-1:0]                               out_lane_valid,
    output logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] out_msg,
    output logic                                                        norm_valid,
    output logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] out_norm,
    output logic                                                        belief_valid,
    output logic                                                        belief_first,
    output logic                                                        belief_last,
    output logic                                                        belief_descending,
    output logic       [DispIdxWidth-1:0]                               belief_d,
    output logic       [       NumPe-1:0][ MsgWidth-1:0]                belief,
    output node_info_t                                                  belief_info
);

  dgv_pe_if pe ();
  dgv_belief_if beliefs ();

  assign pe.valid          = valid;
  assign pe.first          = first;
  assign pe.last           = last;
  assign pe.second         = second;
  assign pe.descending     = descending;
  assign pe.d              = d;
  assign pe.disp_range     = disp_range;
  assign pe.slope          = slope;
  assign pe.trunc          = trunc;
  assign pe.lane_valid     = lane_valid;
  assign pe.edge_zero      = edge_zero;
  assign pe.cost           = cost;
  assign pe.msg            = msg;
  assign pe.norm           = norm;
  assign pe.info           = info;

  assign out_valid         = pe.out_valid;
  assign out_second        = pe.out_second;
  assign out_d             = pe.out_d;
  assign out_lane_valid    = pe.out_lane_valid;
  assign out_msg           = pe.out_msg;
  assign norm_valid        = pe.norm_valid;
  assign out_norm          = pe.out_norm;

  assign belief_valid      = beliefs.valid;
  assign belief_first      = beliefs.first;
  assign belief_last       = beliefs.last;
  assign belief_descending = beliefs.descending;
  assign belief_d          = beliefs.d;
  assign belief            = beliefs.belief;
  assign belief_info       = beliefs.info;

  dgv_msg_array u_msg_array (
      .clk   (clk),
      .rst_n (rst_n),
      .pe    (pe),
      .belief(beliefs)
  );

endmodule
