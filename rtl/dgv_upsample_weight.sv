// =============================================================================
// dgv_upsample_weight.sv
// Joint bilateral weights and weighted sums
// =============================================================================

// Five stages: LUT lookups, weight product, the disparity product as two
// halves, then two levels of adders that also join the halves. An invalid level-1 pixel gets weight 0. The sums are exact:
// at most nine weights of 255 * 255 give a 20-bit denominator, and nine
// products of such a weight with a 16-bit disparity a 36-bit numerator.
module dgv_upsample_weight
  import dgv_pkg::*;
#(
    parameter int SideWidth = 1,
    localparam int Taps = 9,
    localparam int ProductWeightWidth = 2 * LutWidth,
    localparam int NumWidth = 36,
    localparam int DenWidth = 20
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  logic [SpatialEntries-1:0][    LutWidth-1:0] spatial_lut,
    input  logic [  RangeEntries-1:0][    LutWidth-1:0] range_lut,
    input  logic                                        in_valid,
    input  logic [          Taps-1:0][DispOutWidth-1:0] in_disp,
    input  logic [          Taps-1:0][  PixelWidth-1:0] in_mean,
    input  logic [    PixelWidth-1:0]                   in_guide,
    input  logic [               1:0]                   in_phase,
    input  logic [     SideWidth-1:0]                   in_side,
    output logic                                        out_valid,
    output logic [      NumWidth-1:0]                   out_num,
    output logic [      DenWidth-1:0]                   out_den,
    output logic [     SideWidth-1:0]                   out_side
);

  localparam int Latency = 5;
  localparam int Groups = 3;
  localparam int RangeShift = 3;
  localparam int RangeWidth = $clog2(RangeEntries);
  localparam int ProductWidth = ProductWeightWidth + DispOutWidth;
  localparam int HalfWidth = DispOutWidth / 2;
  localparam int HalfProductWidth = ProductWeightWidth + HalfWidth;
  localparam int GroupNumWidth = ProductWidth + 2;
  localparam int GroupDenWidth = ProductWeightWidth + 2;

  // ---------------------------------------------------------------------------
  // Valid and sideband
  // ---------------------------------------------------------------------------
  logic [  Latency-1:0] valid_q;
  logic [SideWidth-1:0] side_q  [Latency];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= in_side;
    for (int stage = 1; stage < Latency; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  assign out_valid = valid_q[Latency-1];
  assign out_side  = side_q[Latency-1];

  // ---------------------------------------------------------------------------
  // Stage 1: LUT lookups
  // ---------------------------------------------------------------------------
  // The range index is abs(G - g) >> 3, which never exceeds 31.
  logic [Taps-1:0][    LutWidth-1:0] spatial_q;
  logic [Taps-1:0][    LutWidth-1:0] range_q;
  logic [Taps-1:0][DispOutWidth-1:0] disp_q;
  logic [Taps-1:0]                   valid_tap_q;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < Taps; tap++) begin
      logic [PixelWidth-1:0] difference;
      logic [RangeWidth-1:0] range_index;
      difference  = (in_guide >= in_mean[tap]) ? in_guide - in_mean[tap] : in_mean[tap] - in_guide;
      range_index = RangeWidth'(difference >> RangeShift);
      spatial_q[tap]   <= spatial_lut[int'(in_phase)*Taps+tap];
      range_q[tap]     <= range_lut[range_index];
      disp_q[tap]      <= in_disp[tap];
      valid_tap_q[tap] <= (in_disp[tap] != DispInvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: weights
  // ---------------------------------------------------------------------------
  logic [Taps-1:0][ProductWeightWidth-1:0] weight_q;
  logic [Taps-1:0][DispOutWidth-1:0] weight_disp_q;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < Taps; tap++) begin
      weight_q[tap]      <= valid_tap_q[tap] ? ProductWeightWidth'(spatial_q[tap]) * ProductWeightWidth'(range_q[tap]) : '0;
      weight_disp_q[tap] <= disp_q[tap];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: weighted disparities, low and high disparity bytes
  // ---------------------------------------------------------------------------
  // A full 16x16 product does not fit one cycle together with its register,
  // so the two 16x8 halves are added in the next stage.
  logic [Taps-1:0][  HalfProductWidth-1:0] product_low_q;
  logic [Taps-1:0][  HalfProductWidth-1:0] product_high_q;
  logic [Taps-1:0][ProductWeightWidth-1:0] product_weight_q;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < Taps; tap++) begin
      product_low_q[tap]    <= HalfProductWidth'(weight_q[tap])
          * HalfProductWidth'(weight_disp_q[tap][HalfWidth-1:0]);
      product_high_q[tap]   <= HalfProductWidth'(weight_q[tap])
          * HalfProductWidth'(weight_disp_q[tap][DispOutWidth-1:HalfWidth]);
      product_weight_q[tap] <= weight_q[tap];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: sums of three, then the total
  // ---------------------------------------------------------------------------
  logic [Groups-1:0][GroupNumWidth-1:0] group_num_q;
  logic [Groups-1:0][GroupDenWidth-1:0] group_den_q;

  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      group_num_q[group] <= GroupNumWidth'(product_low_q[3*group])
          + GroupNumWidth'(product_low_q[3*group+1]) + GroupNumWidth'(product_low_q[3*group+2])
          + (GroupNumWidth'(product_high_q[3*group]) << HalfWidth)
          + (GroupNumWidth'(product_high_q[3*group+1]) << HalfWidth)
          + (GroupNumWidth'(product_high_q[3*group+2]) << HalfWidth);
      group_den_q[group] <= GroupDenWidth'(product_weight_q[3*group])
          + GroupDenWidth'(product_weight_q[3*group+1]) + GroupDenWidth'(product_weight_q[3*group+2]);
    end
  end

  always_ff @(posedge clk) begin
    out_num <= NumWidth'(group_num_q[0]) + NumWidth'(group_num_q[1]) + NumWidth'(group_num_q[2]);
    out_den <= DenWidth'(group_den_q[0]) + DenWidth'(group_den_q[1]) + DenWidth'(group_den_q[2]);
  end

endmodule
