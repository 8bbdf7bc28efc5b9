// =============================================================================
// dgv_select_div.sv  Disparity, confidence and seed of one node per cycle
// =============================================================================

// The parabola offset is floor(8 |num| / den) with |num| <= den, so the
// quotient fits four bits and a restoring divider of four stages, one
// quotient bit each, gives it. The pipeline never stalls, and a tag bit goes
// through it with each node.
module dgv_select_div
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job constants
    input logic [DispCntWidth-1:0] disp_range,
    input logic [   ConfWidth-1:0] conf_scale,
    input logic                    half_res,

    // Nodes
    input logic                    in_valid,
    input logic [DispIdxWidth-1:0] in_best_d,
    input logic [    MsgWidth-1:0] in_best,
    input logic [    MsgWidth-1:0] in_second,
    input logic [    MsgWidth-1:0] in_minus,
    input logic [    MsgWidth-1:0] in_plus,
    input logic [      XWidth-1:0] in_x,
    input logic [      YWidth-1:0] in_y,
    input logic                    in_tag,

    // Results, six cycles later
    output logic                    out_valid,
    output logic [             2:0] out_column,
    output logic [      YWidth-1:0] out_y,
    output logic                    out_tag,
    output logic [DispOutWidth-1:0] out_disp,
    output logic [   ConfWidth-1:0] out_conf,
    output logic [   SeedWidth-1:0] out_seed
);

  localparam int QuotientBits = 4;
  localparam int MarginWidth = MsgWidth;
  localparam int DenWidth = MsgWidth + 2;
  localparam int NumWidth = MsgWidth;
  localparam int RemWidth = NumWidth + 3;
  localparam int ScaledWidth = MarginWidth + ConfWidth;
  localparam int ScaleSplit = ConfWidth / 2;
  localparam int PartWidth = MarginWidth + ScaleSplit;
  localparam int Stages = QuotientBits + 1;
  localparam int ConfMax = 255;

  typedef logic signed [MsgWidth-1:0] value_t;

  // Fields carried down the pipeline
  typedef struct packed {
    logic [2:0]              column;
    logic [YWidth-1:0]       y;
    logic                    tag;
    logic [DispIdxWidth-1:0] best_d;
    logic                    no_offset;
    logic                    negative;
    logic                    invalid;
  } carry_t;

  logic                      valid_q       [        Stages];
  carry_t                    carry_q       [        Stages];
  logic   [    DenWidth-1:0] den_q         [        Stages];
  logic   [    RemWidth-1:0] rem_q         [        Stages];
  logic   [QuotientBits-1:0] quotient_q    [        Stages];
  logic   [ MarginWidth-1:0] margin_q;
  logic   [   PartWidth-1:0] scaled_low_q;
  logic   [   PartWidth-1:0] scaled_high_q;
  logic   [ ScaledWidth-1:0] scaled_q;
  logic   [   ConfWidth-1:0] conf_q        [QuotientBits-2];

  // Job constants, kept here so that no path starts at the descriptor
  logic   [DispCntWidth-1:0] disp_range_q;
  logic   [   ConfWidth-1:0] conf_scale_q;
  logic                      half_res_q;

  always_ff @(posedge clk) begin
    disp_range_q <= disp_range;
    conf_scale_q <= conf_scale;
    half_res_q   <= half_res;
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  // Every stage is written from one block, because the simulator refuses an
  // array whose elements have writers in two blocks
  always_ff @(posedge clk) begin
    value_t                     best;
    value_t                     minus;
    value_t                     plus;
    logic signed [MsgWidth+1:0] den;
    logic signed [  MsgWidth:0] num;
    logic        [    XWidth:0] x_full;
    logic        [NumWidth-1:0] magnitude;

    // Stage 0: margin, parabola terms and the invalid test
    best   = value_t'(in_best);
    minus  = value_t'(in_minus);
    plus   = value_t'(in_plus);
    den    = (MsgWidth + 2)'(minus) + (MsgWidth + 2)'(plus) - ((MsgWidth + 2)'(best) <<< 1);
    num    = (MsgWidth + 1)'(minus) - (MsgWidth + 1)'(plus);
    x_full = (XWidth + 1)'(in_x) << half_res_q;
    magnitude = NumWidth'(num[MsgWidth] ? -num : num);

    margin_q <= MarginWidth'((MsgWidth + 1)'(value_t'(in_second)) - (MsgWidth + 1)'(best));
    den_q[0] <= DenWidth'(den);
    rem_q[0] <= RemWidth'(magnitude) << 3;
    quotient_q[0] <= '0;
    carry_q[0].column <= in_x[2:0];
    carry_q[0].y <= in_y;
    carry_q[0].tag <= in_tag;
    carry_q[0].best_d <= in_best_d;
    carry_q[0].no_offset    <= in_best_d == '0 || in_best_d == DispIdxWidth'(disp_range_q - 1'b1)
                               || den == '0;
    carry_q[0].negative <= num[MsgWidth];
    carry_q[0].invalid <= (XWidth + 1)'(in_best_d) > x_full;

    // Stages 1 to 4: one quotient bit each
    for (int stage = 1; stage <= QuotientBits; stage++) begin
      logic [RemWidth+QuotientBits-1:0] shifted;
      logic                             fits;
      shifted = (RemWidth + QuotientBits)'(den_q[stage-1]) << (QuotientBits - stage);
      fits    = (RemWidth + QuotientBits)'(rem_q[stage-1]) >= shifted;
      rem_q[stage]      <= fits ? RemWidth'((RemWidth + QuotientBits)'(rem_q[stage-1]) - shifted)
                                : rem_q[stage-1];
      quotient_q[stage] <= {quotient_q[stage-1][QuotientBits-2:0], fits};
      den_q[stage] <= den_q[stage-1];
      carry_q[stage] <= carry_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Confidence, alongside stages 1 to 4
  // ---------------------------------------------------------------------------
  // The margin is scaled by each half of conf_scale in one cycle and the two
  // products are added in the next
  always_ff @(posedge clk) begin
    scaled_low_q <= PartWidth'(margin_q) * PartWidth'(conf_scale_q[ScaleSplit-1:0]);
    scaled_high_q <= PartWidth'(margin_q) * PartWidth'(conf_scale_q[ConfWidth-1:ScaleSplit]);
    scaled_q <= ScaledWidth'(scaled_low_q) + (ScaledWidth'(scaled_high_q) << ScaleSplit);
    conf_q[0] <= (scaled_q >> FracBits) > ScaledWidth'(ConfMax) ? ConfWidth'(ConfMax)
                                                                : ConfWidth'(scaled_q >> FracBits);
    for (int index = 1; index < QuotientBits - 2; index++) begin
      conf_q[index] <= conf_q[index-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage: disparity
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    logic signed [DispOutWidth:0] frac;
    carry_t                       node;
    node = carry_q[QuotientBits];
    if (node.no_offset) begin
      frac = '0;
    end else if (node.negative) begin
      frac = -(DispOutWidth + 1)'(quotient_q[QuotientBits]);
    end else begin
      frac = (DispOutWidth + 1)'(quotient_q[QuotientBits]);
    end
    out_column <= node.column;
    out_y    <= node.y;
    out_tag  <= node.tag;
    out_seed <= SeedWidth'(node.best_d);
    if (node.invalid) begin
      out_disp <= DispInvalid;
      out_conf <= '0;
    end else begin
      out_disp <= DispOutWidth'(((DispOutWidth + 1)'(node.best_d) << FracBits) + frac);
      out_conf <= conf_q[QuotientBits-3];
    end
  end

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int stage = 0; stage < Stages; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      out_valid <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      out_valid <= valid_q[QuotientBits];
    end
  end

endmodule
