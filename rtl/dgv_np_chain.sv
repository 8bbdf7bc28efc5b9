// =============================================================================
// dgv_np_chain.sv
// Register chain between the store's core and one group
// =============================================================================

module dgv_np_chain
  import dgv_np_pkg::*;
#(
    parameter int Width = 1,
    parameter int Hops  = DefaultChainHops,
    parameter bit Reset = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] in,
    output logic [Width-1:0] out
);

  logic [Width-1:0] hop[Hops];

  // Stream chains go without reset, because a word issued while the core was
  // in reset reaches the group while the group is in reset
  always_ff @(posedge clk) begin
    if (Reset && !rst_n) begin
      for (int k = 0; k < Hops; k++) begin
        hop[k] <= '0;
      end
    end else begin
      hop[0] <= in;
      for (int k = 1; k < Hops; k++) begin
        hop[k] <= hop[k-1];
      end
    end
  end

  assign out = hop[Hops-1];

endmodule
