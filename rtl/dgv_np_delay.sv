// =============================================================================
// dgv_np_delay.sv
// Delay line with a tap at every register
// =============================================================================

module dgv_np_delay #(
    parameter int Width      = 1,
    parameter int Depth      = 1,
    // The upper ResetWidth bits of every entry are reset, the others are not
    parameter int ResetWidth = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [Width-1:0]            in,
    output logic [  Depth:1][Width-1:0] tap
);

  localparam int DataWidth = Width - ResetWidth;

  if (ResetWidth > 0) begin : g_reset
    logic [Depth:0][ResetWidth-1:0] line;

    assign line[0] = in[Width-1-:ResetWidth];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line[Depth:1] <= '0;
      end else begin
        line[Depth:1] <= line[Depth-1:0];
      end
    end

    for (genvar k = 1; k <= Depth; k++) begin : g_tap
      assign tap[k][Width-1-:ResetWidth] = line[k];
    end
  end

  if (ResetWidth == 0) begin : g_no_reset
    logic unused_reset;

    assign unused_reset = rst_n;
  end

  if (DataWidth > 0) begin : g_data
    logic [Depth:0][DataWidth-1:0] line;

    assign line[0] = in[DataWidth-1:0];

    always_ff @(posedge clk) begin
      line[Depth:1] <= line[Depth-1:0];
    end

    for (genvar k = 1; k <= Depth; k++) begin : g_tap
      assign tap[k][DataWidth-1:0] = line[k];
    end
  end

endmodule
