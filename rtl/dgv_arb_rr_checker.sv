// =============================================================================
// dgv_arb_rr_checker.sv
// Assertions of the round-robin arbiter
// =============================================================================

module dgv_arb_rr_checker #(
    parameter int NumRequests = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumRequests-1:0] request,
    input logic                   advance,
    input logic [NumRequests-1:0] grant
);

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled); a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("arbiter grant is not one-hot");

  a_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("arbiter grants a requester that is not requesting");

  a_grant_some :
  assert property ((request != '0) |-> (grant != '0))
  else $error("arbiter grants nobody while requests wait");

  // A requester that holds its request is served within one round
  for (genvar index = 0; index < NumRequests; index++) begin : g_fair
    int passed_over;

    always_ff @(posedge clk) begin
      passed_over <= (!rst_n || !request[index] || grant[index]) ? 0 : passed_over + int'(advance);
    end

    a_fair :
    assert property (passed_over < NumRequests)
    else $error("arbiter passed over requester %0d %0d times", index, passed_over);
  end

endmodule

bind dgv_arb_rr dgv_arb_rr_checker #(
    .NumRequests(NumRequests)
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
