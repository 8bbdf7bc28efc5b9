// =============================================================================
// dgv_pe_checker.sv  Assertions on the message array's beats
// =============================================================================

module dgv_pe_checker
  import dgv_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   valid,
    input logic                                   first,
    input logic                                   last,
    input logic                                   second,
    input logic                                   descending,
    input logic [DispIdxWidth-1:0]                d,
    input logic                                   bypass,
    input logic [DispCntWidth-1:0]                disp_range,
    input logic [        Rows-1:0]                lane_valid,
    input logic [        Rows-1:0][CostWidth-1:0] cost,
    input logic                                   out_valid,
    input logic                                   out_second,
    input logic [DispIdxWidth-1:0]                out_d,
    input logic                                   norm_valid,
    input logic                                   belief_valid,
    input logic                                   belief_first,
    input logic                                   belief_last,
    input logic [DispIdxWidth-1:0]                belief_d
);

  // Cycles after a zigzag's last beat in which the next one may not start,
  // so its norms can be the ones this zigzag makes
  localparam int Turnaround = PeNormLatency - PeNormSkew - 1;
  localparam int GapWidth = 4;

  // ---------------------------------------------------------------------------
  // Pipeline constants
  // ---------------------------------------------------------------------------
  // The recursion runs in stage 2, the sums in stage 3, the part products in
  // stage 4, and the norms leave the adder of stage 5
  initial begin
    assert (PeMsgLatency == 3 && PeBeliefLatency == 2 && PeNormLatency == PeMsgLatency + 2)
    else $error("PE latencies do not match the message array's stages");
    assert (PeBypassBeats <= MinDisp)
    else $error("more bypass beats than the shortest pass");
  end

  // ---------------------------------------------------------------------------
  // Expected beat sequence
  // ---------------------------------------------------------------------------
  logic                    busy_q;
  logic                    second_q;
  logic                    descending_q;
  logic [DispCntWidth-1:0] range_q;
  logic [DispCntWidth-1:0] count_q;
  logic [    GapWidth-1:0] since_last_q;
  logic [DispCntWidth-1:0] expected_index;
  logic [DispIdxWidth-1:0] expected_d;
  logic                    expected_second;
  logic                    expected_last;

  // Beat count_q of the pass in progress, in pass order
  always_comb begin
    logic pass_descending;
    expected_second = busy_q && (second_q || count_q == range_q);
    expected_index  = (busy_q && !second_q && count_q == range_q) ? '0 : count_q;
    pass_descending = expected_second ? !descending_q : descending_q;
    if (!busy_q) begin
      expected_d = descending ? DispIdxWidth'(disp_range - 1'b1) : '0;
    end else if (pass_descending) begin
      expected_d = DispIdxWidth'(range_q - 1'b1 - expected_index);
    end else begin
      expected_d = DispIdxWidth'(expected_index);
    end
    expected_last = expected_second && expected_index == range_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      second_q     <= 1'b0;
      count_q      <= '0;
      since_last_q <= '1;
    end else begin
      if (since_last_q != '1) begin
        since_last_q <= since_last_q + 1'b1;
      end
      if (valid) begin
        if (!busy_q) begin
          busy_q       <= 1'b1;
          second_q     <= 1'b0;
          count_q      <= DispCntWidth'(1);
          range_q      <= disp_range;
          descending_q <= descending;
        end else if (expected_last) begin
          busy_q       <= 1'b0;
          since_last_q <= '0;
        end else if (!second_q && count_q == range_q) begin
          second_q <= 1'b1;
          count_q  <= DispCntWidth'(1);
        end else begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // Last beat of a first pass, in pass order
  logic first_pass_end;

  always_comb begin
    logic [DispCntWidth-1:0] index;
    logic [DispCntWidth-1:0] range;
    index          = busy_q ? count_q : '0;
    range          = busy_q ? range_q : disp_range;
    first_pass_end = valid && !second && index == range - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Input beats
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset. The lanes
  // take their reset from a register chain, whose power-up value holds until
  // the first clock edge.
  /* verilator lint_off PROCASSINIT */
  logic settled = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled); a_known_valid :
  assert property (!$isunknown(valid))
  else $error("beat valid is unknown");

  a_known_beat :
  assert property (valid |-> !$isunknown({first, second, last, d}))
  else $error("beat fields unknown");

  a_first_opens :
  assert property (valid |-> first == !busy_q)
  else $error("first not on the first beat of a zigzag");

  a_range :
  assert property (valid && first |-> disp_range >= DispCntWidth'(MinDisp)
                                      && disp_range <= DispCntWidth'(MaxDisp))
  else $error("disparity range %0d outside %0d..%0d", disp_range, MinDisp, MaxDisp);

  a_pass :
  assert property (valid |-> second == expected_second)
  else $error("beat in the wrong pass");

  a_order :
  assert property (valid |-> d == expected_d)
  else $error("beat d %0d, expected %0d", d, expected_d);

  a_last :
  assert property (valid |-> last == expected_last)
  else $error("last not on the last second-pass beat");

  // The first second-pass beats take f from the lanes' own copies, which hold
  // exactly PeBypassBeats values
  a_bypass :
  assert property (valid |-> bypass == (expected_second
                                        && expected_index < DispCntWidth'(PeBypassBeats)))
  else $error("bypass not on the first %0d second-pass beats", PeBypassBeats);

  a_turnaround :
  assert property (valid && first |-> since_last_q >= GapWidth'(Turnaround))
  else
    $error(
        "zigzag started %0d cycles after the last beat, before the norm turnaround", since_last_q
    );

  for (genvar lane = 0; lane < Rows; lane++) begin : g_lane
    a_cost_range :
    assert property (valid && lane_valid[lane] && !second |-> !cost[lane][CostWidth-1])
    else $error("lane %0d cost above 32767", lane);
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  a_msg_latency :
  assert property (valid |-> ##PeMsgLatency out_valid && out_d == $past(
      d, PeMsgLatency
  ) && out_second == $past(
      second, PeMsgLatency
  ))
  else $error("message beat not PeMsgLatency after its in-beat");

  a_msg_only :
  assert property (out_valid |-> $past(valid, PeMsgLatency))
  else $error("message beat without an in-beat");

  a_belief_latency :
  assert property (valid && !second |-> ##PeBeliefLatency belief_valid && belief_d == $past(
      d, PeBeliefLatency
  ) && belief_first == $past(
      first, PeBeliefLatency
  ) && belief_last == $past(
      first_pass_end, PeBeliefLatency
  ))
  else $error("belief beat not PeBeliefLatency after its first-pass beat");

  a_belief_only :
  assert property (belief_valid |-> $past(valid && !second, PeBeliefLatency))
  else $error("belief beat without a first-pass beat");

  a_norm_latency :
  assert property (valid && last |-> ##PeNormLatency norm_valid)
  else $error("norm_valid not PeNormLatency after the last beat");

  a_norm_only :
  assert property (norm_valid |-> $past(valid && last, PeNormLatency))
  else $error("norm_valid without a last beat");

endmodule

bind dgv_np_lanes dgv_pe_checker #(
    .Rows(Rows)
) u_pe_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid),
    .first       (first),
    .last        (last),
    .second      (second),
    .descending  (descending),
    .d           (d),
    .bypass      (port_beat.bypass),
    .disp_range  (disp_range),
    .lane_valid  (lane_valid),
    .cost        (cost),
    .out_valid   (out_valid),
    .out_second  (out_second),
    .out_d       (out_d),
    .norm_valid  (norm_valid),
    .belief_valid(belief_valid),
    .belief_first(belief_first),
    .belief_last (belief_last),
    .belief_d    (belief_d)
);
