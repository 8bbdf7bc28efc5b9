// =============================================================================
// dgv_reset_stage.sv
// Reset register at the edge of one unit
// =============================================================================

module dgv_reset_stage (
    input  logic clk,
    input  logic rst_n,
    output logic unit_rst_n
);

  // Left without a reset. Whatever it holds at power-up is replaced by rst_n
  // at the first edge.
  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

endmodule
