// =============================================================================
// dgv_pe_bypass_proof.sv
// PE outputs when bypass-beat messages change
// =============================================================================

module dgv_pe_bypass_proof
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PE ports, shared by both PEs
    input logic                                 port_first,
    input logic                                 port_second,
    input logic                                 beat_valid,
    input logic                                 beat_second,
    input logic                                 beat_start,
    input logic                                 beat_bypass,
    input logic                                 beat_last,
    input logic [SlopeWidth-1:0]                slope,
    input logic [TruncWidth-1:0]                trunc,
    input logic [RecipWidth-1:0]                recip,
    input logic [ CostWidth-1:0]                cost,
    input logic [  NumEdges-1:0][ MsgWidth-1:0] msg,
    input logic [  NumEdges-1:0][NormWidth-1:0] norm,
    input logic [  NumEdges-1:0]                edge_zero,

    // Message of the second PE, which may differ as described below
    input logic [NumEdges-1:0][MsgWidth-1:0] other_msg
);

  logic [NumEdges-1:0][ MsgWidth-1:0] out_msg;
  logic [NumEdges-1:0][ MsgWidth-1:0] other_out_msg;
  logic [NumEdges-1:0][NormWidth-1:0] out_norm;
  logic [NumEdges-1:0][NormWidth-1:0] other_out_norm;
  logic [MsgWidth-1:0]                belief;
  logic [MsgWidth-1:0]                other_belief;

  dgv_pe u_pe (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_first (port_first),
      .port_second(port_second),
      .beat_valid (beat_valid),
      .beat_second(beat_second),
      .beat_start (beat_start),
      .beat_bypass(beat_bypass),
      .beat_last  (beat_last),
      .slope      (slope),
      .trunc      (trunc),
      .recip      (recip),
      .cost       (cost),
      .msg        (msg),
      .norm       (norm),
      .edge_zero  (edge_zero),
      .out_msg    (out_msg),
      .belief     (belief),
      .out_norm   (out_norm)
  );

  dgv_pe u_other (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_first (port_first),
      .port_second(port_second),
      .beat_valid (beat_valid),
      .beat_second(beat_second),
      .beat_start (beat_start),
      .beat_bypass(beat_bypass),
      .beat_last  (beat_last),
      .slope      (slope),
      .trunc      (trunc),
      .recip      (recip),
      .cost       (cost),
      .msg        (other_msg),
      .norm       (norm),
      .edge_zero  (edge_zero),
      .out_msg    (other_out_msg),
      .belief     (other_belief),
      .out_norm   (other_out_norm)
  );

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  // Both PEs start in the same state. The messages may differ on a port beat
  // of the second pass that the lanes pass on as a bypass beat, or as a beat
  // with valid low (specification, section 4.3, and dgv_np_lanes).
  logic started = 1'b0;
  logic msg_differed;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    msg_differed <= (msg != other_msg);
  end

  always_comb begin
    if (!started) begin
      assume (u_pe.loop_valid == u_other.loop_valid);
      assume (u_pe.sum_valid == u_other.sum_valid);
      assume (u_pe.sum_last == u_other.sum_last);
      assume (u_pe.product_load == u_other.product_load);
      assume (u_pe.loop_second == u_other.loop_second);
      assume (u_pe.loop_start == u_other.loop_start);
      assume (u_pe.loop_bypass == u_other.loop_bypass);
      assume (u_pe.loop_last == u_other.loop_last);
      assume (u_pe.sum_start == u_other.sum_start);
      assume (u_pe.slope_q == u_other.slope_q);
      assume (u_pe.trunc_q == u_other.trunc_q);
      assume (u_pe.recip_q == u_other.recip_q);
      assume (u_pe.zero_q == u_other.zero_q);
      assume (u_pe.cost_q == u_other.cost_q);
      assume (u_pe.total_q == u_other.total_q);
      for (int j = 0; j < NumEdges; j++) begin
        assume (u_pe.norm_q[j] == u_other.norm_q[j]);
        assume (u_pe.inc_q[j] == u_other.inc_q[j]);
        assume (u_pe.h_q[j] == u_other.h_q[j]);
        assume (u_pe.loop_q[j] == u_other.loop_q[j]);
        assume (u_pe.thr_q[j] == u_other.thr_q[j]);
        assume (u_pe.out_q[j] == u_other.out_q[j]);
        assume (u_pe.sum_q[j] == u_other.sum_q[j]);
        for (int i = 0; i < PeBypassBeats; i++) begin
          assume (u_pe.lifo[i][j] == u_other.lifo[i][j]);
        end
      end
    end

    if (msg != other_msg) begin
      assume (port_second);
    end
    if (started && msg_differed && beat_valid) begin
      assume (beat_second && beat_bypass);
    end
  end

  // ---------------------------------------------------------------------------
  // State and outputs
  // ---------------------------------------------------------------------------
  // The state that outlives a beat stays equal. The stage registers differ only
  // for beats with valid low and for bypass beats, the messages only for beats
  // with valid low, and the belief only for beats that are not first-pass beats,
  // which the lanes mark invalid. The norm products are cut by the setup: they
  // are loaded from the sums and the reciprocal alone, which stay equal.
  logic loop_valid_q = 1'b0;
  logic first_pass_q = 1'b0;

  always_ff @(posedge clk) begin
    loop_valid_q <= u_pe.loop_valid;
    first_pass_q <= beat_valid && !beat_second;
  end

  always_comb begin
    if (started) begin
      assert (u_pe.loop_valid == u_other.loop_valid);
      assert (u_pe.sum_valid == u_other.sum_valid);
      assert (u_pe.sum_last == u_other.sum_last);
      assert (u_pe.product_load == u_other.product_load);
      assert (u_pe.loop_second == u_other.loop_second);
      assert (u_pe.loop_start == u_other.loop_start);
      assert (u_pe.loop_bypass == u_other.loop_bypass);
      assert (u_pe.loop_last == u_other.loop_last);
      assert (u_pe.sum_start == u_other.sum_start);
      assert (u_pe.slope_q == u_other.slope_q);
      assert (u_pe.trunc_q == u_other.trunc_q);
      assert (u_pe.recip_q == u_other.recip_q);
      assert (u_pe.zero_q == u_other.zero_q);
      assert (u_pe.cost_q == u_other.cost_q);
      for (int j = 0; j < NumEdges; j++) begin
        assert (u_pe.norm_q[j] == u_other.norm_q[j]);
        assert (u_pe.loop_q[j] == u_other.loop_q[j]);
        assert (u_pe.thr_q[j] == u_other.thr_q[j]);
        assert (u_pe.sum_q[j] == u_other.sum_q[j]);
        for (int i = 0; i < PeBypassBeats; i++) begin
          assert (u_pe.lifo[i][j] == u_other.lifo[i][j]);
        end
        if (!msg_differed) begin
          assert (u_pe.inc_q[j] == u_other.inc_q[j]);
        end
        if (u_pe.loop_valid && !(u_pe.loop_second && u_pe.loop_bypass)) begin
          assert (u_pe.h_q[j] == u_other.h_q[j]);
        end
      end
      if (loop_valid_q) begin
        assert (out_msg == other_out_msg);
      end
      if (first_pass_q) begin
        assert (belief == other_belief);
      end
    end
  end

endmodule
