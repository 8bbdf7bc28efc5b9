// =============================================================================
// dgv_fifo_formal.sv
// Proof harness of the synchronous FIFO
// =============================================================================

module dgv_fifo_formal #(
    parameter int Width = 4,
    parameter int Depth = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [Width-1:0] push_data,
    input logic             pop
);

  logic [Width-1:0] pop_data;
  logic             empty;
  logic             full;

  dgv_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Reset may come again at any time; users keep the handshake rules
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (full) begin
      assume (!push);
    end
    if (empty) begin
      assume (!pop);
    end
  end

endmodule
