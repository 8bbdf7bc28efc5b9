// =============================================================================
// dgv_median9.sv
// Pipelined 3x3 median of adjacent windows
// =============================================================================

// Window lane i spans columns i to i + 2 of the input, each column given top
// to bottom. The median is the fifth smallest value, unsigned, so the invalid
// code 0xFFFF sorts above every valid disparity. The columns are sorted once
// and shared by the windows that overlap them; the median of a window is then
// the median of the largest low, the median middle and the smallest high.
module dgv_median9 #(
    parameter int Lanes = 4,
    parameter int Width = 16,
    parameter int SideWidth = 1,
    localparam int Columns = Lanes + 2,
    localparam int Rows = 3
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       in_valid,
    input  logic [  Columns-1:0][ Rows-1:0][Width-1:0] in_column,
    input  logic [SideWidth-1:0]                       in_side,
    output logic                                       out_valid,
    output logic [    Lanes-1:0][Width-1:0]            out_median,
    output logic [SideWidth-1:0]                       out_side
);

  localparam int Latency = 3;

  // Order statistics of three values from three comparisons made side by
  // side, so each costs one compare and two mux levels
  typedef struct packed {
    logic [Width-1:0] low;
    logic [Width-1:0] middle;
    logic [Width-1:0] high;
  } sorted_t;

  function automatic sorted_t sort3(input logic [Width-1:0] a, input logic [Width-1:0] b,
                                    input logic [Width-1:0] c);
    sorted_t sorted;
    logic    a_below_b;
    logic    b_below_c;
    logic    a_below_c;
    a_below_b = (a < b);
    b_below_c = (b < c);
    a_below_c = (a < c);
    sorted.low = a_below_b ? (a_below_c ? a : c) : (b_below_c ? b : c);
    sorted.high = a_below_b ? (b_below_c ? c : b) : (a_below_c ? c : a);
    sorted.middle = a_below_b ? (b_below_c ? b : (a_below_c ? c : a))
                              : (a_below_c ? a : (b_below_c ? c : b));
    return sorted;
  endfunction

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
  // Stage 1: sort each column
  // ---------------------------------------------------------------------------
  logic [Columns-1:0][Width-1:0] low_q;
  logic [Columns-1:0][Width-1:0] middle_q;
  logic [Columns-1:0][Width-1:0] high_q;

  always_ff @(posedge clk) begin
    for (int column = 0; column < Columns; column++) begin
      sorted_t sorted;
      sorted = sort3(in_column[column][0], in_column[column][1], in_column[column][2]);
      low_q[column]    <= sorted.low;
      middle_q[column] <= sorted.middle;
      high_q[column]   <= sorted.high;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: largest low, median middle, smallest high per window
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][Width-1:0] low_max_q;
  logic [Lanes-1:0][Width-1:0] middle_med_q;
  logic [Lanes-1:0][Width-1:0] high_min_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      low_max_q[lane]    <= sort3(low_q[lane], low_q[lane+1], low_q[lane+2]).high;
      middle_med_q[lane] <= sort3(middle_q[lane], middle_q[lane+1], middle_q[lane+2]).middle;
      high_min_q[lane]   <= sort3(high_q[lane], high_q[lane+1], high_q[lane+2]).low;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: median of the three
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      out_median[lane] <= sort3(low_max_q[lane], middle_med_q[lane], high_min_q[lane]).middle;
    end
  end

endmodule
