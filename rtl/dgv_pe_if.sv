// =============================================================================
// dgv_pe_if.sv
// Node-plane store to processing elements, one engine
// =============================================================================

interface dgv_pe_if;
  import dgv_pkg::*;

  // Beats from the store, every lane in lockstep
  logic                                                        valid;
  logic                                                        first;
  logic                                                        last;
  logic                                                        second;
  logic                                                        descending;
  logic       [DispIdxWidth-1:0]                               d;
  logic       [DispCntWidth-1:0]                               disp_range;
  logic       [  SlopeWidth-1:0]                               slope;
  logic       [  TruncWidth-1:0]                               trunc;
  logic       [       NumPe-1:0]                               lane_valid;
  logic       [       NumPe-1:0][ NumEdges-1:0]                edge_zero;
  logic       [       NumPe-1:0][CostWidth-1:0]                cost;
  logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] msg;
  logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] norm;
  node_info_t                                                  info;

  // Message write-back, PeMsgLatency after each beat
  logic                                                        out_valid;
  logic                                                        out_second;
  logic       [DispIdxWidth-1:0]                               out_d;
  logic       [       NumPe-1:0]                               out_lane_valid;
  logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] out_msg;

  // New norms, PeNormLatency after the last beat, straight from the PE's last
  // adder, so the store registers them before use
  logic                                                        norm_valid;
  logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] out_norm;

  modport store(
      output valid,
      output first,
      output last,
      output second,
      output descending,
      output d,
      output disp_range,
      output slope,
      output trunc,
      output lane_valid,
      output edge_zero,
      output cost,
      output msg,
      output norm,
      output info,
      input out_valid,
      input out_second,
      input out_d,
      input out_lane_valid,
      input out_msg,
      input norm_valid,
      input out_norm
  );

  modport pe(
      input valid,
      input first,
      input last,
      input second,
      input descending,
      input d,
      input disp_range,
      input slope,
      input trunc,
      input lane_valid,
      input edge_zero,
      input cost,
      input msg,
      input norm,
      input info,
      output out_valid,
      output out_second,
      output out_d,
      output out_lane_valid,
      output out_msg,
      output norm_valid,
      output out_norm
  );
endinterface
