// =============================================================================
// dgv_upsample_cover.sv
// Cover points of the upsampler
// =============================================================================

module dgv_upsample_cover (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic half_res,
    input logic flush,
    input logic idle,
    input logic flush_wait,
    input logic quotient_valid,
    input logic den_zero,
    input logic credits_used,
    input logic req_valid,
    input logic req_ready
);

  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  c_start_half_res :
  cover property (@(posedge clk) disable iff (!checking) start && half_res);

  c_start_bypass :
  cover property (@(posedge clk) disable iff (!checking) start && !half_res);

  c_zero_weight_sum :
  cover property (@(posedge clk) disable iff (!checking) quotient_valid && den_zero);

  c_output_credits_used :
  cover property (@(posedge clk) disable iff (!checking) credits_used);

  c_request_stalled :
  cover property (@(posedge clk) disable iff (!checking) req_valid && !req_ready);

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

  c_flush_waits_for_writer :
  cover property (@(posedge clk) disable iff (!checking) flush_wait);

endmodule

bind dgv_upsample dgv_upsample_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (ctrl.start_valid && ctrl.start_ready),
    .half_res      (ctrl.desc.half_res),
    .flush         (ctrl.flush),
    .idle          (ctrl.idle),
    .flush_wait    (state == StateFlush),
    .quotient_valid(quotient_valid),
    .den_zero      (quotient_side.den_zero),
    .credits_used  (!issue_room),
    .req_valid     (wr.req_valid),
    .req_ready     (wr.req_ready)
);
