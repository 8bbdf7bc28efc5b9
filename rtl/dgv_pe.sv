// =============================================================================
// dgv_pe.sv  Buffer-free message-passing processing element
// =============================================================================

// Stages, named by the cycle after the in-beat in which they compute:
//   0  incoming messages m = sat16(M - n), from the port
//   1  first pass: total and h; second pass: backward recursion and truncation
//   2  first pass: forward recursion and minimum; second pass: message sums
//   3  norms
// The backward loop runs one stage ahead of the forward loop, so a second pass
// that follows its first pass without a gap takes f of the last first-pass
// beat straight from the forward loop.
module dgv_pe
  import dgv_pkg::*;
#(
    parameter int BypassBeats = PeBypassBeats
) (
    input logic clk,

    // Stage controls, shared by every lane
    input logic                  port_first,
    input logic                  port_second,
    input logic                  back_valid,
    input logic                  back_second,
    input logic                  back_start,
    input logic                  back_bypass,
    input logic                  fwd_valid,
    input logic                  fwd_second,
    input logic                  fwd_start,
    input logic                  norm_load,
    input logic [SlopeWidth-1:0] slope,
    input logic [TruncWidth-1:0] trunc,
    input logic [RecipWidth-1:0] recip,

    // Lane data
    input  logic [CostWidth-1:0]                cost,
    input  logic [ NumEdges-1:0][ MsgWidth-1:0] msg,
    input  logic [ NumEdges-1:0][NormWidth-1:0] norm,
    input  logic [ NumEdges-1:0]                edge_zero,
    output logic [ NumEdges-1:0][ MsgWidth-1:0] out_msg,
    output logic [ MsgWidth-1:0]                belief,
    output logic [ NumEdges-1:0][NormWidth-1:0] out_norm
);

  // Widths of the exact intermediate results
  localparam int DiffWidth = MsgWidth + 1;
  localparam int TotalWidth = 19;
  localparam int ProductWidth = SumWidth + RecipWidth + 1;

  typedef logic signed [MsgWidth-1:0] msg_t;

  function automatic msg_t minimum(msg_t a, msg_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic msg_t add_slope(msg_t value, logic [SlopeWidth-1:0] step);
    logic signed [DiffWidth-1:0] sum;
    sum = DiffWidth'(value) + DiffWidth'($signed({1'b0, step}));
    return sat16(24'(sum));
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: incoming messages
  // ---------------------------------------------------------------------------
  // The norms and the zero mask come with the first beat and are kept for the
  // rest of the zigzag. Second-pass beats carry the stored f through.
  msg_t                 norm_q  [NumEdges];
  logic [ NumEdges-1:0] zero_q;
  msg_t                 incoming[NumEdges];
  msg_t                 inc_q   [NumEdges];
  logic [CostWidth-1:0] cost_q;

  always_comb begin
    for (int j = 0; j < NumEdges; j++) begin
      msg_t                        norm_used;
      logic                        zero_used;
      logic signed [DiffWidth-1:0] difference;
      norm_used  = port_first ? msg_t'(norm[j]) : norm_q[j];
      zero_used  = port_first ? edge_zero[j] : zero_q[j];
      difference = DiffWidth'(msg_t'(msg[j])) - DiffWidth'(norm_used);
      if (port_second) begin
        incoming[j] = msg_t'(msg[j]);
      end else if (zero_used) begin
        incoming[j] = '0;
      end else begin
        incoming[j] = sat16(24'(difference));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (port_first) begin
      zero_q <= edge_zero;
      for (int j = 0; j < NumEdges; j++) begin
        norm_q[j] <= msg_t'(norm[j]);
      end
    end
    inc_q  <= incoming;
    cost_q <= cost;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: total and h, or backward recursion
  // ---------------------------------------------------------------------------
  msg_t back_q         [   NumEdges];
  msg_t mid_q          [   NumEdges];
  msg_t total_q;
  msg_t back_next      [   NumEdges];
  msg_t mid_next       [   NumEdges];
  msg_t total;

  // Forward stage values that the first backward beat may need
  msg_t lifo           [BypassBeats] [NumEdges];
  msg_t fwd_next       [   NumEdges];
  msg_t hmin_q         [   NumEdges];
  logic fwd_first_pass;

  assign fwd_first_pass = fwd_valid && !fwd_second;

  always_comb begin
    logic signed [TotalWidth-1:0] sum_all;
    sum_all = TotalWidth'({1'b0, cost_q});
    for (int j = 0; j < NumEdges; j++) begin
      sum_all = sum_all + TotalWidth'(inc_q[j]);
    end
    total = sat16(24'(sum_all));

    for (int t = 0; t < NumEdges; t++) begin
      msg_t h;
      msg_t back_in;
      msg_t hmin_used;
      msg_t threshold;

      h = sat16(24'(sum_all - TotalWidth'(inc_q[t])));

      // The bypass beats take f from this PE. When the passes run back to back
      // the first one finds the last f still in the forward stage.
      if (!back_bypass) begin
        back_in = inc_q[t];
      end else if (fwd_first_pass) begin
        back_in = fwd_next[t];
      end else begin
        back_in = lifo[0][t];
      end
      back_next[t] = back_start ? back_in : minimum(back_in, add_slope(back_q[t], slope));

      // Truncation outside the loop, thr = sat16(hmin + K)
      hmin_used = fwd_first_pass ? minimum(hmin_q[t], mid_q[t]) : hmin_q[t];
      threshold = sat16(24'(hmin_used) + 24'(trunc));
      mid_next[t] = back_second ? minimum(back_next[t], threshold) : h;
    end
  end

  always_ff @(posedge clk) begin
    if (back_valid && back_second) begin
      back_q <= back_next;
    end
    mid_q   <= mid_next;
    total_q <= total;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: forward recursion, or message sums
  // ---------------------------------------------------------------------------
  msg_t                       fwd_q     [NumEdges];
  msg_t                       out_q     [NumEdges];
  logic signed [SumWidth-1:0] sum_q     [NumEdges];
  logic                       lifo_push;
  logic                       lifo_pop;

  always_comb begin
    for (int t = 0; t < NumEdges; t++) begin
      fwd_next[t] = fwd_start ? mid_q[t] : minimum(mid_q[t], add_slope(fwd_q[t], slope));
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_first_pass) begin
      fwd_q <= fwd_next;
      for (int t = 0; t < NumEdges; t++) begin
        hmin_q[t] <= fwd_start ? mid_q[t] : minimum(hmin_q[t], mid_q[t]);
      end
    end
    if (fwd_valid && fwd_second) begin
      for (int t = 0; t < NumEdges; t++) begin
        sum_q[t] <= (fwd_start ? SumWidth'(0) : sum_q[t]) + SumWidth'(mid_q[t]);
      end
    end
    out_q <= fwd_second ? mid_q : fwd_next;
  end

  // Own copies of the last first-pass values, popped in reverse order by the
  // first second-pass beats because the store's copy is not yet readable. A
  // push and a pop in one cycle pass the value straight through.
  assign lifo_push = fwd_first_pass;
  assign lifo_pop  = back_valid && back_second;

  always_ff @(posedge clk) begin
    if (lifo_push && !lifo_pop) begin
      lifo[0] <= fwd_next;
      for (int i = 1; i < BypassBeats; i++) begin
        lifo[i] <= lifo[i-1];
      end
    end else if (lifo_pop && !lifo_push) begin
      for (int i = 0; i < BypassBeats - 1; i++) begin
        lifo[i] <= lifo[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: norms, n' = sat16((S * RECIP[L]) >>> 18)
  // ---------------------------------------------------------------------------
  // Each lane keeps its own copy of RECIP[L], so the multiply does not start
  // behind a fan-out tree to every lane
  logic [RecipWidth-1:0] recip_q;
  msg_t                  norm_out_q[NumEdges];

  always_ff @(posedge clk) begin
    if (port_first) begin
      recip_q <= recip;
    end
    if (norm_load) begin
      for (int t = 0; t < NumEdges; t++) begin
        logic signed [ProductWidth-1:0] product;
        product = sum_q[t] * $signed({1'b0, recip_q});
        norm_out_q[t] <= sat16(24'(product >>> RecipShift));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NumEdges; t++) begin
      out_msg[t]  = out_q[t];
      out_norm[t] = norm_out_q[t];
    end
  end

  assign belief = total_q;

endmodule
