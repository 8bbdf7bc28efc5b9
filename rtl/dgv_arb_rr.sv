// =============================================================================
// dgv_arb_rr.sv
// Round-robin arbiter with a one-hot grant
// =============================================================================

// The grant is combinational on request. The priority moves past the granted
// requester only in a cycle with advance high, so a grant that is not taken
// stays where it is.
module dgv_arb_rr #(
    parameter int NumRequests = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [NumRequests-1:0] request,
    input  logic                   advance,
    output logic [NumRequests-1:0] grant
);

  if (NumRequests == 1) begin : g_single

    logic unused_inputs;

    assign grant         = request;
    assign unused_inputs = ^{clk, rst_n, advance};

  end else begin : g_rotate

    // Requesters at or above the next position in turn
    logic [NumRequests-1:0] turn_mask;
    logic [NumRequests-1:0] masked;
    logic [NumRequests-1:0] candidates;

    assign masked     = request & turn_mask;
    assign candidates = (masked != '0) ? masked : request;
    assign grant      = candidates & (~candidates + 1'b1);

    // Everything above the granted requester has the next turn
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn_mask <= '1;
      end else if (advance && (request != '0)) begin
        turn_mask <= ~({grant[NumRequests-2:0], 1'b0} - 1'b1);
      end
    end

  end

endmodule
