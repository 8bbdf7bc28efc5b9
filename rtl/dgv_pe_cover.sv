// =============================================================================
// dgv_pe_cover.sv
// Cover points of the processing elements
// =============================================================================

module dgv_pe_cover
  import dgv_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 valid,
    input logic                                                 first,
    input logic                                                 last,
    input logic                                                 second,
    input logic                                                 bypass,
    input logic [DispCntWidth-1:0]                              disp_range,
    input logic [        Rows-1:0]                              lane_valid,
    input logic [        Rows-1:0][NumEdges-1:0]                edge_zero,
    input logic [        Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] msg,
    input logic [        Rows-1:0][NumEdges-1:0][NormWidth-1:0] norm,
    input logic                                                 out_valid,
    input logic [        Rows-1:0]                              out_lane_valid,
    input logic [        Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] out_msg,
    input logic                                                 norm_valid,
    input logic [        Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm,
    input logic                                                 belief_valid,
    input logic [        Rows-1:0][MsgWidth-1:0]                belief
);

  localparam logic [MsgWidth-1:0] MsgMax = {1'b0, {(MsgWidth - 1) {1'b1}}};
  localparam logic [MsgWidth-1:0] MsgMin = {1'b1, {(MsgWidth - 1) {1'b0}}};

  logic                                                    settled;
  logic                                                    checking;
  logic [           Rows-1:0][NumEdges-1:0][NormWidth-1:0] norm_q;
  logic [           Rows-1:0][NumEdges-1:0]                zero_q;
  logic [           Rows-1:0]                              lanes_q;
  logic [PeBeliefLatency-1:0][    Rows-1:0]                belief_lanes;
  logic                                                    beat_q;
  logic                                                    first_pass_q;
  logic                                                    seen_first;
  logic [                9:0]                              since_first;
  logic [   DispCntWidth-1:0]                              range_q;
  logic [                9:0]                              full_rate;
  logic                                                    incoming_high;
  logic                                                    incoming_low;
  logic                                                    message_high;
  logic                                                    message_low;
  logic                                                    norm_negative;
  logic                                                    norm_clamped;
  logic                                                    belief_high;
  logic                                                    all_edges_zero;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // Zigzag values held from the first beat, as each PE holds them
  always_ff @(posedge clk) begin
    if (valid && first) begin
      norm_q <= norm;
      zero_q <= edge_zero;
    end
    if (valid && last) begin
      lanes_q <= lane_valid;
    end
    belief_lanes[0] <= lane_valid;
    for (int stage = 1; stage < PeBeliefLatency; stage++) begin
      belief_lanes[stage] <= belief_lanes[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q       <= 1'b0;
      first_pass_q <= 1'b0;
      seen_first   <= 1'b0;
      since_first  <= '0;
    end else begin
      beat_q       <= valid;
      first_pass_q <= valid && !second;
      if (valid && first) begin
        seen_first  <= 1'b1;
        since_first <= 10'd1;
      end else if (since_first != '1) begin
        since_first <= since_first + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid && first) begin
      range_q <= disp_range;
    end
  end

  // The store's zigzag period of 2L + 5 cycles
  assign full_rate = 10'({range_q, 1'b0}) + 10'(PeNormLatency - PeNormSkew);

  // Limits reached in any valid lane and edge
  always_comb begin
    incoming_high  = 1'b0;
    incoming_low   = 1'b0;
    message_high   = 1'b0;
    message_low    = 1'b0;
    norm_negative  = 1'b0;
    norm_clamped   = 1'b0;
    belief_high    = 1'b0;
    all_edges_zero = 1'b0;
    for (int lane = 0; lane < Rows; lane++) begin
      for (int j = 0; j < NumEdges; j++) begin
        logic signed [MsgWidth:0] difference;
        logic                     zero;
        difference = (MsgWidth + 1)'($signed(msg[lane][j])) -
            (MsgWidth + 1)'($signed(first ? norm[lane][j] : norm_q[lane][j]));
        zero = first ? edge_zero[lane][j] : zero_q[lane][j];
        if (lane_valid[lane] && !zero) begin
          incoming_high |= (difference > (MsgWidth + 1)'($signed(MsgMax)));
          incoming_low |= (difference < (MsgWidth + 1)'($signed(MsgMin)));
        end
        if (out_lane_valid[lane]) begin
          message_high |= (out_msg[lane][j] == MsgMax);
          message_low |= (out_msg[lane][j] == MsgMin);
        end
        if (lanes_q[lane]) begin
          norm_negative |= out_norm[lane][j][NormWidth-1];
          norm_clamped |= (out_norm[lane][j] == MsgMax) || (out_norm[lane][j] == MsgMin);
        end
      end
      all_edges_zero |= lane_valid[lane] && (edge_zero[lane] == '1);
      belief_high |= belief_lanes[PeBeliefLatency-1][lane] && (belief[lane] == MsgMax);
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  c_incoming_clamped_high :
  cover property (@(posedge clk) disable iff (!checking) valid && !second && incoming_high);

  c_incoming_clamped_low :
  cover property (@(posedge clk) disable iff (!checking) valid && !second && incoming_low);

  c_belief_at_limit :
  cover property (@(posedge clk) disable iff (!checking) belief_valid && belief_high);

  c_message_at_upper_limit :
  cover property (@(posedge clk) disable iff (!checking) out_valid && message_high);

  c_message_at_lower_limit :
  cover property (@(posedge clk) disable iff (!checking) out_valid && message_low);

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  c_norm_negative :
  cover property (@(posedge clk) disable iff (!checking) norm_valid && norm_negative);

  c_norm_clamped :
  cover property (@(posedge clk) disable iff (!checking) norm_valid && norm_clamped);

  c_shortest_range :
  cover property (@(posedge clk) disable iff (!checking)
      valid && first && (disp_range == DispCntWidth'(MinDisp)));

  c_longest_range :
  cover property (@(posedge clk) disable iff (!checking)
      valid && first && (disp_range == DispCntWidth'(MaxDisp)));

  c_all_edges_zero :
  cover property (@(posedge clk) disable iff (!checking) valid && first && all_edges_zero);

  // ---------------------------------------------------------------------------
  // Beat timing
  // ---------------------------------------------------------------------------
  // The second pass starts in the cycle after the first ends, so its first
  // beats take f from the PE's own copies
  c_bypass_at_once :
  cover property (@(posedge clk) disable iff (!checking) valid && bypass && first_pass_q);

  c_bypass_after_gap :
  cover property (@(posedge clk) disable iff (!checking) valid && bypass && !beat_q);

  c_zigzag_at_full_rate :
  cover property (@(posedge clk) disable iff (!checking)
      valid && first && seen_first && (since_first <= full_rate));

endmodule

bind dgv_np_lanes dgv_pe_cover #(
    .Rows(Rows)
) u_pe_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid         (valid),
    .first         (first),
    .last          (last),
    .second        (second),
    .bypass        (port_beat.bypass),
    .disp_range    (disp_range),
    .lane_valid    (lane_valid),
    .edge_zero     (edge_zero),
    .msg           (msg),
    .norm          (norm),
    .out_valid     (out_valid),
    .out_lane_valid(out_lane_valid),
    .out_msg       (out_msg),
    .norm_valid    (norm_valid),
    .out_norm      (out_norm),
    .belief_valid  (belief_valid),
    .belief        (belief)
);
