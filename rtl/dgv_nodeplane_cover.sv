// =============================================================================
// dgv_nodeplane_cover.sv
// Cover points of the node-plane store
// =============================================================================

module dgv_nodeplane_cover
  import dgv_pkg::*;
#(
    parameter int CreditWidth = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    idle,
    input logic                    vert_valid,
    input logic                    vert_ready,
    input logic                    vert_side,
    input logic                    horiz_valid,
    input logic                    horiz_ready,
    input logic                    horiz_side,
    input logic                    seed_valid,
    input logic                    seed_ready,
    input logic                    exp_valid,
    input logic                    exp_ready,
    input edge_e                   exp_side,
    input logic                    exp_last,
    input logic                    plan_valid,
    input logic                    launch,
    input logic  [CreditWidth-1:0] credits,
    input logic                    credit_take
);

  logic settled;
  logic checking;
  logic vert_take;
  logic horiz_take;
  logic side_sent;
  logic waits_for_credit_q;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking   = rst_n && settled;
  assign vert_take  = vert_valid && vert_ready;
  assign horiz_take = horiz_valid && horiz_ready;
  assign side_sent  = exp_valid && exp_ready && exp_last;

  // A zigzag stays planned until it launches, so a launch that takes a credit
  // right after a cycle without one is the zigzag that waited for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waits_for_credit_q <= 1'b0;
    end else begin
      waits_for_credit_q <= plan_valid && !launch && (credits == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Imports
  // ---------------------------------------------------------------------------
  c_import_west :
  cover property (@(posedge clk) disable iff (!checking) vert_take && !vert_side);

  c_import_east :
  cover property (@(posedge clk) disable iff (!checking) vert_take && vert_side);

  c_import_north :
  cover property (@(posedge clk) disable iff (!checking) horiz_take && !horiz_side);

  c_import_south :
  cover property (@(posedge clk) disable iff (!checking) horiz_take && horiz_side);

  c_seed_taken :
  cover property (@(posedge clk) disable iff (!checking) seed_valid && seed_ready);

  // ---------------------------------------------------------------------------
  // Exports
  // ---------------------------------------------------------------------------
  c_export_north :
  cover property (@(posedge clk) disable iff (!checking) side_sent && (exp_side == EdgeNorth));

  c_export_east :
  cover property (@(posedge clk) disable iff (!checking) side_sent && (exp_side == EdgeEast));

  c_export_south :
  cover property (@(posedge clk) disable iff (!checking) side_sent && (exp_side == EdgeSouth));

  c_export_west :
  cover property (@(posedge clk) disable iff (!checking) side_sent && (exp_side == EdgeWest));

  c_export_held :
  cover property (@(posedge clk) disable iff (!checking) exp_valid && !exp_ready);

  // ---------------------------------------------------------------------------
  // Zigzags and flush
  // ---------------------------------------------------------------------------
  c_zigzag_waits_for_credit :
  cover property (@(posedge clk) disable iff (!checking) credit_take && waits_for_credit_q);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

endmodule

bind dgv_np_core dgv_nodeplane_cover #(
    .CreditWidth($clog2(Credits + 1))
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (tile.flush),
    .idle       (tile.idle),
    .vert_valid (bnd.vert_valid),
    .vert_ready (bnd.vert_ready),
    .vert_side  (bnd.vert_side),
    .horiz_valid(bnd.horiz_valid),
    .horiz_ready(bnd.horiz_ready),
    .horiz_side (bnd.horiz_side),
    .seed_valid (bnd.seed_valid),
    .seed_ready (bnd.seed_ready),
    .exp_valid  (bnd.exp_valid),
    .exp_ready  (bnd.exp_ready),
    .exp_side   (bnd.exp_side),
    .exp_last   (bnd.exp_last),
    .plan_valid (plan_valid),
    .launch     (launch),
    .credits    (u_seq.credits),
    .credit_take(u_seq.credit_take)
);
