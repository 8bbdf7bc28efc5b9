// =============================================================================
// dgv_arb_rr_formal.sv
// Proof harness of the round-robin arbiter
// =============================================================================

module dgv_arb_rr_formal #(
    parameter int NumRequests = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumRequests-1:0] request,
    input logic                   advance
);

  logic [NumRequests-1:0] grant;

  dgv_arb_rr #(
      .NumRequests(NumRequests)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Requests and advance are free; reset comes first and may come again
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

endmodule
