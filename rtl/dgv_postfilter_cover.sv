// =============================================================================
// dgv_postfilter_cover.sv
// Cover points of the post-filter
// =============================================================================

module dgv_postfilter_cover
  import dgv_pkg::*;
#(
    parameter int Lanes = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   start,
    input logic                                   half_res,
    input logic                                   flush,
    input logic                                   idle,
    input logic                                   flush_wait,
    input logic                                   threshold_pass,
    input logic [    Lanes-1:0][   ConfWidth-1:0] threshold_conf,
    input logic [ConfWidth-1:0]                   threshold,
    input logic                                   median_valid,
    input logic                                   median_en,
    input logic [    Lanes-1:0][DispOutWidth-1:0] centre,
    input logic [    Lanes-1:0][DispOutWidth-1:0] median,
    input logic                                   credits_used,
    input logic                                   pixels_valid,
    input logic                                   pixels_ready,
    input logic                                   req_valid,
    input logic                                   req_ready
);

  logic             settled;
  logic             checking;
  logic [Lanes-1:0] below_threshold;
  logic [Lanes-1:0] centre_invalid;
  logic [Lanes-1:0] median_invalid;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign below_threshold[lane] = threshold_conf[lane] < threshold;
    assign centre_invalid[lane]  = centre[lane] == DispInvalid;
    assign median_invalid[lane]  = median[lane] == DispInvalid;
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  c_start_full_res :
  cover property (@(posedge clk) disable iff (!checking) start && !half_res);

  c_start_half_res :
  cover property (@(posedge clk) disable iff (!checking) start && half_res);

  // ---------------------------------------------------------------------------
  // Threshold and median
  // ---------------------------------------------------------------------------
  c_threshold_invalid :
  cover property (@(posedge clk) disable iff (!checking) threshold_pass && (below_threshold != '0));

  c_threshold_mixed :
  cover property (@(posedge clk) disable iff (!checking)
      threshold_pass && (below_threshold != '0) && (below_threshold != '1));

  c_median_invalid_centre :
  cover property (@(posedge clk) disable iff (!checking)
      median_valid && median_en && (centre_invalid != '0));

  c_median_invalid_result :
  cover property (@(posedge clk) disable iff (!checking)
      median_valid && median_en && ((median_invalid & ~centre_invalid) != '0));

  c_median_off :
  cover property (@(posedge clk) disable iff (!checking) median_valid && !median_en);

  // ---------------------------------------------------------------------------
  // Back-pressure and flush
  // ---------------------------------------------------------------------------
  c_output_credits_used :
  cover property (@(posedge clk) disable iff (!checking) credits_used);

  c_upsampler_stalled :
  cover property (@(posedge clk) disable iff (!checking) pixels_valid && !pixels_ready);

  c_request_stalled :
  cover property (@(posedge clk) disable iff (!checking) req_valid && !req_ready);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

  c_flush_waits_for_writer :
  cover property (@(posedge clk) disable iff (!checking) flush_wait);

endmodule

bind dgv_postfilter dgv_postfilter_cover #(
    .Lanes(Lanes)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (ctrl.start_valid && ctrl.start_ready),
    .half_res      (ctrl.desc.half_res),
    .flush         (ctrl.flush),
    .idle          (ctrl.idle),
    .flush_wait    (state == StateFlush),
    .threshold_pass(u_read.advance),
    .threshold_conf(u_read.conf_group),
    .threshold     (ctrl.desc.uniq_thresh),
    .median_valid  (median_valid),
    .median_en     (median_en),
    .centre        (median_side.centre),
    .median        (median),
    .credits_used  (credits == CreditWidth'(OutDepth)),
    .pixels_valid  (pixels.valid),
    .pixels_ready  (pixels.ready),
    .req_valid     (wr.req_valid),
    .req_ready     (wr.req_ready)
);
