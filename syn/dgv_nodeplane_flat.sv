// =============================================================================
// dgv_nodeplane_flat.sv
// Node-plane store with flat ports for unit builds
// =============================================================================

module dgv_nodeplane_flat
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic clk,
    input logic rst_n,

    // Tile port
    input  logic                       cmd_valid,
    output logic                       cmd_ready,
    input  tile_cmd_t                  cmd,
    input  job_desc_t                  desc,
    output logic                       done,
    output logic      [CountWidth-1:0] updates,
    input  logic                       flush,
    output logic                       idle,

    // Costs
    input  logic                                                  in_valid,
    output logic                                                  in_ready,
    input  logic [  LevelWidth-1:0]                               in_level,
    input  logic [      RowWidth:0]                               in_row,
    input  logic [      XWidth-1:0]                               in_col,
    input  logic [             1:0]                               in_col_count,
    input  logic [DispIdxWidth-1:0]                               in_d_base,
    input  logic [             1:0][CostLanes-1:0][CostWidth-1:0] in_cost,
    input  logic                                                  in_last,

    // Processing elements
    output logic                                                        pe_valid,
    output logic                                                        pe_first,
    output logic                                                        pe_last,
    output logic                                                        pe_second,
    output logic                                                        pe_descending,
    output logic       [DispIdxWidth-1:0]                               pe_d,
    output logic       [DispCntWidth-1:0]                               pe_disp_range,
    output logic       [  SlopeWidth-1:0]                               pe_slope,
    output logic       [  TruncWidth-1:0]                               pe_trunc,
    output logic       [       NumPe-1:0]                               pe_lane_valid,
    output logic       [       NumPe-1:0][ NumEdges-1:0]                pe_edge_zero,
    output logic       [       NumPe-1:0][CostWidth-1:0]                pe_cost,
    output logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] pe_msg,
    output logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] pe_norm,
    output node_info_t                                                  pe_info,
    input  logic                                                        pe_out_valid,
    input  logic                                                        pe_out_second,
    input  logic       [DispIdxWidth-1:0]                               pe_out_d,
    input  logic       [       NumPe-1:0]                               pe_out_lane_valid,
    input  logic       [       NumPe-1:0][ NumEdges-1:0][ MsgWidth-1:0] pe_out_msg,
    input  logic                                                        pe_norm_valid,
    input  logic       [       NumPe-1:0][ NumEdges-1:0][NormWidth-1:0] pe_out_norm,

    // Boundary records and seeds
    input  logic                                    vert_valid,
    output logic                                    vert_ready,
    input  logic                                    vert_side,
    input  logic  [    RowWidth-1:0]                vert_pos,
    input  logic  [BndBeatWidth-1:0]                vert_beat,
    input  logic  [AxiDataWidth-1:0]                vert_data,
    input  logic                                    horiz_valid,
    output logic                                    horiz_ready,
    input  logic                                    horiz_side,
    input  logic  [      XWidth-1:0]                horiz_pos,
    input  logic  [BndBeatWidth-1:0]                horiz_beat,
    input  logic  [AxiDataWidth-1:0]                horiz_data,
    input  logic                                    seed_valid,
    output logic                                    seed_ready,
    input  logic  [      XWidth-1:0]                seed_col,
    input  logic  [    SeedRows-1:0][SeedWidth-1:0] seed_data,
    output logic                                    exp_valid,
    input  logic                                    exp_ready,
    output edge_e                                   exp_side,
    output logic  [      XWidth-1:0]                exp_pos,
    output logic  [BndBeatWidth-1:0]                exp_beat,
    output logic  [AxiDataWidth-1:0]                exp_data,
    output logic                                    exp_last,

    // Selection credits
    input  logic                                    select_credit
);

  dgv_tile_if tile ();
  dgv_cost_if #(.Columns(2)) cost_in ();
  dgv_pe_if pe ();
  dgv_bnd_if bnd ();
  dgv_belief_if beliefs ();

  // Only the credit of the belief interface reaches the store
  logic unused_beliefs;

  assign beliefs.credit     = select_credit;
  assign beliefs.valid      = 1'b0;
  assign beliefs.first      = 1'b0;
  assign beliefs.last       = 1'b0;
  assign beliefs.descending = 1'b0;
  assign beliefs.d          = '0;
  assign beliefs.belief     = '0;
  assign beliefs.info       = '0;
  assign unused_beliefs     = ^{beliefs.valid, beliefs.first, beliefs.last, beliefs.descending,
                                beliefs.d, beliefs.belief, beliefs.info};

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

  assign pe_valid          = pe.valid;
  assign pe_first          = pe.first;
  assign pe_last           = pe.last;
  assign pe_second         = pe.second;
  assign pe_descending     = pe.descending;
  assign pe_d              = pe.d;
  assign pe_disp_range     = pe.disp_range;
  assign pe_slope          = pe.slope;
  assign pe_trunc          = pe.trunc;
  assign pe_lane_valid     = pe.lane_valid;
  assign pe_edge_zero      = pe.edge_zero;
  assign pe_cost           = pe.cost;
  assign pe_msg            = pe.msg;
  assign pe_norm           = pe.norm;
  assign pe_info           = pe.info;
  assign pe.out_valid      = pe_out_valid;
  assign pe.out_second     = pe_out_second;
  assign pe.out_d          = pe_out_d;
  assign pe.out_lane_valid = pe_out_lane_valid;
  assign pe.out_msg        = pe_out_msg;
  assign pe.norm_valid     = pe_norm_valid;
  assign pe.out_norm       = pe_out_norm;

  assign bnd.vert_valid    = vert_valid;
  assign vert_ready        = bnd.vert_ready;
  assign bnd.vert_side     = vert_side;
  assign bnd.vert_pos      = vert_pos;
  assign bnd.vert_beat     = vert_beat;
  assign bnd.vert_data     = vert_data;
  assign bnd.horiz_valid   = horiz_valid;
  assign horiz_ready       = bnd.horiz_ready;
  assign bnd.horiz_side    = horiz_side;
  assign bnd.horiz_pos     = horiz_pos;
  assign bnd.horiz_beat    = horiz_beat;
  assign bnd.horiz_data    = horiz_data;
  assign bnd.seed_valid    = seed_valid;
  assign seed_ready        = bnd.seed_ready;
  assign bnd.seed_col      = seed_col;
  assign bnd.seed_data     = seed_data;
  assign exp_valid         = bnd.exp_valid;
  assign bnd.exp_ready     = exp_ready;
  assign exp_side          = bnd.exp_side;
  assign exp_pos           = bnd.exp_pos;
  assign exp_beat          = bnd.exp_beat;
  assign exp_data          = bnd.exp_data;
  assign exp_last          = bnd.exp_last;

  dgv_nodeplane #(
      .Rows(Rows)
  ) u_nodeplane (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile),
      .cost_in(cost_in),
      .pe     (pe),
      .bnd    (bnd),
      .belief (beliefs)
  );

endmodule
