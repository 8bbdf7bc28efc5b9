// =============================================================================
// dgv_div_iter.sv  Iterative restoring unsigned divider
// =============================================================================

// One quotient bit per cycle, most significant first. The result is held
// until the next start. A zero divisor gives an all-ones quotient.
module dgv_div_iter #(
    parameter int Width = 13,
    localparam int CountWidth = $clog2(Width + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [Width-1:0] dividend,
    input  logic [Width-1:0] divisor,
    output logic             busy,
    output logic             done,
    output logic [Width-1:0] quotient,
    output logic [Width-1:0] remainder
);

  logic [CountWidth-1:0] steps_left;
  logic [     Width-1:0] divisor_q;
  logic [       Width:0] partial;
  logic [       Width:0] difference;
  logic                  quotient_bit;

  // Restoring step
  assign partial      = {remainder, quotient[Width-1]};
  assign difference   = partial - {1'b0, divisor_q};
  assign quotient_bit = !difference[Width];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_left <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        steps_left <= CountWidth'(Width);
      end else if (steps_left != '0) begin
        steps_left <= steps_left - 1'b1;
        done       <= (steps_left == CountWidth'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      divisor_q <= divisor;
      remainder <= '0;
      quotient  <= dividend;
    end else if (steps_left != '0) begin
      remainder <= quotient_bit ? difference[Width-1:0] : partial[Width-1:0];
      quotient  <= {quotient[Width-2:0], quotient_bit};
    end
  end

  assign busy = (steps_left != '0);

endmodule
