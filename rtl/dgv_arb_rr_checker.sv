// =============================================================================
// dgv_arb_rr_checker.sv
// Assertions of the round-robin arbiter
// =============================================================================

// Every property carries its own clock and disable condition, because the
// prover's front end takes neither default clocking nor sequence operators.
module dgv_arb_rr_checker #(
    parameter int NumRequests = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NumRequests-1:0] request,
    input logic                   advance,
    input logic [NumRequests-1:0] grant
);

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!checking) (grant & (grant - 1'b1)) == '0)
  else $error("arbiter grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) (grant & ~request) == '0)
  else $error("arbiter grants a requester that is not requesting");

  a_grant_some :
  assert property (@(posedge clk) disable iff (!checking) (request != '0) -> (grant != '0))
  else $error("arbiter grants nobody while requests wait");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // A requester that holds its request is granted before NumRequests grants
  // go to others, so it waits at most NumRequests - 1 taken grants
  for (genvar index = 0; index < NumRequests; index++) begin : g_fair
    int passed_over;

    always_ff @(posedge clk) begin
      passed_over <= (!rst_n || !request[index] || grant[index]) ? 0 : passed_over + int'(advance);
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!checking)
        passed_over >= 0 && passed_over < NumRequests)
    else $error("arbiter passed over requester %0d %0d times", index, passed_over);

    c_longest_wait :
    cover property (@(posedge clk) disable iff (!checking)
        passed_over == NumRequests - 1 && grant[index]);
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
