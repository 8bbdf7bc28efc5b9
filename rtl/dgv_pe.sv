// =============================================================================
// dgv_pe.sv  Buffer-free message-passing processing element
// =============================================================================

module dgv_pe
  import dgv_pkg::*;
#(
    parameter int BypassBeats = PeBypassBeats
) (
    input logic clk,
    input logic rst_n,

    // Port beat and the beat in stage 1, shared by every lane
    input logic                  port_first,
    input logic                  port_second,
    input logic                  beat_valid,
    input logic                  beat_second,
    input logic                  beat_start,
    input logic                  beat_bypass,
    input logic                  beat_last,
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

  // The norm multiply takes the sum in parts of PartWidth bits, the top one
  // signed
  localparam int PartWidth = 8;
  localparam int Parts = (SumWidth + PartWidth - 1) / PartWidth;
  localparam int TopBit = PartWidth * (Parts - 1);
  localparam int PartProductWidth = PartWidth + RecipWidth + 2;
  localparam int ProductWidth = SumWidth + RecipWidth + 1;

  typedef logic signed [MsgWidth-1:0] msg_t;

  function automatic msg_t minimum(msg_t a, msg_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic msg_t add_unsigned(msg_t value, logic [MsgWidth-2:0] step);
    logic signed [DiffWidth-1:0] sum;
    sum = DiffWidth'(value) + DiffWidth'($signed({1'b0, step}));
    return sat16(24'(sum));
  endfunction

  // ---------------------------------------------------------------------------
  // Controls of the later stages
  // ---------------------------------------------------------------------------
  // Every lane keeps its own copy, so no control net fans out to the data
  // registers of all 64 lanes
  logic loop_valid;
  logic loop_second;
  logic loop_start;
  logic loop_bypass;
  logic loop_last;
  logic sum_valid;
  logic sum_start;
  logic sum_last;
  logic product_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_valid   <= 1'b0;
      sum_valid    <= 1'b0;
      sum_last     <= 1'b0;
      product_load <= 1'b0;
    end else begin
      loop_valid   <= beat_valid;
      sum_valid    <= loop_valid && loop_second;
      sum_last     <= loop_valid && loop_last;
      product_load <= sum_last;
    end
  end

  always_ff @(posedge clk) begin
    loop_second <= beat_second;
    loop_start  <= beat_start;
    loop_bypass <= beat_bypass;
    loop_last   <= beat_last;
    sum_start   <= loop_start;
  end

  // ---------------------------------------------------------------------------
  // Zigzag parameters
  // ---------------------------------------------------------------------------
  // Taken with the first beat. Every PE holds the same values, and synthesis
  // would join the 64 copies into one register driving every lane, so each
  // copy is kept.
  (* keep *)logic [SlopeWidth-1:0] slope_q;
  (* keep *)logic [TruncWidth-1:0] trunc_q;
  (* keep *)logic [RecipWidth-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (port_first) begin
      slope_q <= slope;
      trunc_q <= trunc;
      recip_q <= recip;
    end
  end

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
  // Stage 1: total and h, or the stored f carried on
  // ---------------------------------------------------------------------------
  msg_t h_q     [NumEdges];
  msg_t total_q;

  always_ff @(posedge clk) begin
    logic signed [TotalWidth-1:0] sum_all;
    sum_all = TotalWidth'({1'b0, cost_q});
    for (int j = 0; j < NumEdges; j++) begin
      sum_all = sum_all + TotalWidth'(inc_q[j]);
    end
    total_q <= sat16(24'(sum_all));
    for (int t = 0; t < NumEdges; t++) begin
      h_q[t] <= beat_second ? inc_q[t] : sat16(24'(sum_all - TotalWidth'(inc_q[t])));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: min-plus recursion of both passes
  // ---------------------------------------------------------------------------
  // One adder and one comparator per edge close the loop. The second pass
  // truncates outside it: min(b, thr) is formed as min(min(f, thr), b_prev + s),
  // so the threshold compare runs beside the slope adder.
  msg_t loop_q   [   NumEdges];
  msg_t thr_q    [   NumEdges];
  msg_t out_q    [   NumEdges];
  msg_t lifo     [BypassBeats] [NumEdges];
  msg_t loop_in  [   NumEdges];
  msg_t loop_next[   NumEdges];
  msg_t out_next [   NumEdges];
  msg_t thr_next [   NumEdges];

  always_comb begin
    for (int t = 0; t < NumEdges; t++) begin
      msg_t stepped;
      msg_t capped;
      msg_t candidate;

      // The bypass beats take f from this PE's own copies
      loop_in[t]   = loop_bypass ? lifo[0][t] : h_q[t];
      stepped      = add_unsigned(loop_q[t], (MsgWidth - 1)'(slope_q));
      loop_next[t] = loop_start ? loop_in[t] : minimum(loop_in[t], stepped);

      // Truncation
      capped       = minimum(loop_in[t], thr_q[t]);
      if (!loop_second) begin
        out_next[t] = loop_next[t];
      end else if (loop_start) begin
        out_next[t] = capped;
      end else begin
        out_next[t] = minimum(capped, stepped);
      end

      // Threshold thr = sat16(min h + K), kept as the minimum of sat16(h + K)
      candidate   = add_unsigned(h_q[t], (MsgWidth - 1)'(trunc_q));
      thr_next[t] = loop_start ? candidate : minimum(thr_q[t], candidate);
    end
  end

  always_ff @(posedge clk) begin
    if (loop_valid) begin
      loop_q <= loop_next;
    end
    if (loop_valid && !loop_second) begin
      thr_q <= thr_next;
    end
    out_q <= out_next;
  end

  // Own copies of the last first-pass values, popped in reverse order by the
  // first second-pass beats because the store's copy is not yet readable
  always_ff @(posedge clk) begin
    if (loop_valid && !loop_second) begin
      lifo[0] <= loop_next;
      for (int i = 1; i < BypassBeats; i++) begin
        lifo[i] <= lifo[i-1];
      end
    end else if (loop_valid && loop_bypass) begin
      for (int i = 0; i < BypassBeats - 1; i++) begin
        lifo[i] <= lifo[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: message sums
  // ---------------------------------------------------------------------------
  logic signed [SumWidth-1:0] sum_q[NumEdges];

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int t = 0; t < NumEdges; t++) begin
        sum_q[t] <= (sum_start ? SumWidth'(0) : sum_q[t]) + SumWidth'(out_q[t]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: norms, n' = sat16((S * RECIP[L]) >>> 18)
  // ---------------------------------------------------------------------------
  // Each part of the sum is multiplied in stage 4. The part products are added
  // in stage 5 and leave the PE without a register, which saves a cycle of
  // zigzag period. The new norms arrive about 1.5 ns into the cycle of
  // norm_valid, so the store must register them before any wide logic.
  logic signed [PartProductWidth-1:0] part_q   [NumEdges] [Parts];
  logic signed [        RecipWidth:0] factor;
  msg_t                               norm_next[NumEdges];

  assign factor = $signed({1'b0, recip_q});

  always_ff @(posedge clk) begin
    if (product_load) begin
      for (int t = 0; t < NumEdges; t++) begin
        logic signed [PartWidth:0] top;
        for (int k = 0; k < Parts - 1; k++) begin
          part_q[t][k] <= $signed({1'b0, sum_q[t][PartWidth*k+:PartWidth]}) * factor;
        end
        top = (PartWidth + 1)'($signed(sum_q[t][SumWidth-1:TopBit]));
        part_q[t][Parts-1] <= top * factor;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumEdges; t++) begin
      logic signed [ProductWidth-1:0] product;
      product = '0;
      for (int k = 0; k < Parts; k++) begin
        product = product + (ProductWidth'(part_q[t][k]) <<< (PartWidth * k));
      end
      norm_next[t] = sat16(24'(product >>> RecipShift));
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NumEdges; t++) begin
      out_msg[t]  = out_q[t];
      out_norm[t] = norm_next[t];
    end
  end

  assign belief = total_q;

endmodule
