// =============================================================================
// dgv_np_array16_flat.sv  Store and array at 16 rows for layout
// =============================================================================

module dgv_np_array16_flat
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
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

  dgv_np_array_flat #(
      .Rows(16)
  ) u_np_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd              (cmd),
      .desc             (desc),
      .done             (done),
      .updates          (updates),
      .flush            (flush),
      .idle             (idle),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_level         (in_level),
      .in_row           (in_row),
      .in_col           (in_col),
      .in_col_count     (in_col_count),
      .in_d_base        (in_d_base),
      .in_cost          (in_cost),
      .in_last          (in_last),
      .vert_valid       (vert_valid),
      .vert_ready       (vert_ready),
      .vert_side        (vert_side),
      .vert_pos         (vert_pos),
      .vert_beat        (vert_beat),
      .vert_data        (vert_data),
      .horiz_valid      (horiz_valid),
      .horiz_ready      (horiz_ready),
      .horiz_side       (horiz_side),
      .horiz_pos        (horiz_pos),
      .horiz_beat       (horiz_beat),
      .horiz_data       (horiz_data),
      .seed_valid       (seed_valid),
      .seed_ready       (seed_ready),
      .seed_col         (seed_col),
      .seed_data        (seed_data),
      .exp_valid        (exp_valid),
      .exp_ready        (exp_ready),
      .exp_side         (exp_side),
      .exp_pos          (exp_pos),
      .exp_beat         (exp_beat),
      .exp_data         (exp_data),
      .exp_last         (exp_last),
      .belief_valid     (belief_valid),
      .belief_first     (belief_first),
      .belief_last      (belief_last),
      .belief_descending(belief_descending),
      .belief_d         (belief_d),
      .belief           (belief),
      .belief_info      (belief_info),
      .select_credit    (select_credit)
  );

endmodule
