// =============================================================================
// dgv_div_pipe.sv
// Pipelined restoring divider, one quotient bit per stage
// =============================================================================

// The caller guarantees numerator < denominator * 2^QuotientWidth, so the
// quotient fits and the partial remainder never needs more than one bit above
// the denominator. A zero denominator gives an undefined quotient, which the
// caller replaces. Latency is QuotientWidth cycles.
module dgv_div_pipe #(
    parameter int NumWidth = 36,
    parameter int DenWidth = 20,
    parameter int QuotientWidth = 16,
    parameter int SideWidth = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     in_valid,
    input  logic [     NumWidth-1:0] in_num,
    input  logic [     DenWidth-1:0] in_den,
    input  logic [    SideWidth-1:0] in_side,
    output logic                     out_valid,
    output logic [QuotientWidth-1:0] out_quotient,
    output logic [    SideWidth-1:0] out_side
);

  localparam int Stages = QuotientWidth;
  localparam int HighWidth = NumWidth - QuotientWidth;

  // Per stage: partial remainder, numerator bits still to bring down with the
  // quotient bits formed so far below them, divisor and sideband
  logic [     DenWidth-1:0] remainder_q [Stages];
  logic [QuotientWidth-1:0] lower_q     [Stages];
  logic [     DenWidth-1:0] den_q       [Stages];
  logic [    SideWidth-1:0] side_q      [Stages];
  logic [       Stages-1:0] valid_q;

  // The upper numerator bits are below the denominator by the caller's bound
  logic                     unused_high;

  if (HighWidth > DenWidth) begin : g_high_check
    assign unused_high = ^in_num[NumWidth-1:QuotientWidth+DenWidth];
  end else begin : g_high_fits
    assign unused_high = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    logic [     DenWidth-1:0] remainder;
    logic [QuotientWidth-1:0] lower;
    logic [     DenWidth-1:0] den;
    logic [    SideWidth-1:0] side;
    logic [       DenWidth:0] shifted;
    logic [       DenWidth:0] trial;
    logic                     fits;

    if (stage == 0) begin : g_first
      assign remainder = DenWidth'(in_num[NumWidth-1:QuotientWidth]);
      assign lower     = in_num[QuotientWidth-1:0];
      assign den       = in_den;
      assign side      = in_side;
    end else begin : g_next
      assign remainder = remainder_q[stage-1];
      assign lower     = lower_q[stage-1];
      assign den       = den_q[stage-1];
      assign side      = side_q[stage-1];
    end

    // Bring down the next numerator bit and try the divisor. The remainder
    // stays below the divisor, so a clear borrow means the divisor fits.
    assign shifted = {remainder, lower[QuotientWidth-1]};
    assign trial   = shifted - {1'b0, den};
    assign fits    = !trial[DenWidth];

    always_ff @(posedge clk) begin
      remainder_q[stage] <= fits ? trial[DenWidth-1:0] : shifted[DenWidth-1:0];
      lower_q[stage]     <= {lower[QuotientWidth-2:0], fits};
      den_q[stage]       <= den;
      side_q[stage]      <= side;
    end
  end

  assign out_valid    = valid_q[Stages-1];
  assign out_quotient = lower_q[Stages-1];
  assign out_side     = side_q[Stages-1];

endmodule
