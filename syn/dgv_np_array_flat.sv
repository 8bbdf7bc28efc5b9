// =============================================================================
// dgv_np_array_flat.sv  Node-plane store and message array as one unit
// =============================================================================

module dgv_np_array_flat
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows      = NumPe,
    parameter int ChainHops = DefaultChainHops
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

    // Beliefs to selection
    output logic                                        belief_valid,
    output logic                                        belief_first,
    output logic                                        belief_last,
    output logic                                        belief_descending,
    output logic       [DispIdxWidth-1:0]               belief_d,
    output logic       [       NumPe-1:0][MsgWidth-1:0] belief,
    output node_info_t                                  belief_info,
    input  logic                                        select_credit
);

  dgv_tile_if tile ();
  dgv_cost_if #(.Columns(2)) cost_in ();
  dgv_bnd_if bnd ();
  dgv_belief_if node_belief ();

  assign tile.cmd_valid     = cmd_valid;
  assign cmd_ready          = tile.cmd_ready;
  assign tile.cmd           = cmd;
  assign tile.desc          = desc;
  assign done               = tile.done;
  assign updates            = tile.updates;
  assign tile.flush         = flush;
  assign idle               = tile.idle;

  assign cost_in.valid      = in_valid;
  assign in_ready           = cost_in.ready;
  assign cost_in.level      = in_level;
  assign cost_in.row        = in_row;
  assign cost_in.col        = in_col;
  assign cost_in.col_count  = in_col_count;
  assign cost_in.d_base     = in_d_base;
  assign cost_in.cost       = in_cost;
  assign cost_in.last       = in_last;

  assign bnd.vert_valid     = vert_valid;
  assign vert_ready         = bnd.vert_ready;
  assign bnd.vert_side      = vert_side;
  assign bnd.vert_pos       = vert_pos;
  assign bnd.vert_beat      = vert_beat;
  assign bnd.vert_data      = vert_data;
  assign bnd.horiz_valid    = horiz_valid;
  assign horiz_ready        = bnd.horiz_ready;
  assign bnd.horiz_side     = horiz_side;
  assign bnd.horiz_pos      = horiz_pos;
  assign bnd.horiz_beat     = horiz_beat;
  assign bnd.horiz_data     = horiz_data;
  assign bnd.seed_valid     = seed_valid;
  assign seed_ready         = bnd.seed_ready;
  assign bnd.seed_col       = seed_col;
  assign bnd.seed_data      = seed_data;
  assign exp_valid          = bnd.exp_valid;
  assign bnd.exp_ready      = exp_ready;
  assign exp_side           = bnd.exp_side;
  assign exp_pos            = bnd.exp_pos;
  assign exp_beat           = bnd.exp_beat;
  assign exp_data           = bnd.exp_data;
  assign exp_last           = bnd.exp_last;

  assign belief_valid       = node_belief.valid;
  assign belief_first       = node_belief.first;
  assign belief_last        = node_belief.last;
  assign belief_descending  = node_belief.descending;
  assign belief_d           = node_belief.d;
  assign belief             = node_belief.belief;
  assign belief_info        = node_belief.info;
  assign node_belief.credit = select_credit;

  dgv_np_array #(
      .Rows     (Rows),
      .ChainHops(ChainHops)
  ) u_np_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile),
      .cost_in(cost_in),
      .bnd    (bnd),
      .belief (node_belief)
  );

endmodule
