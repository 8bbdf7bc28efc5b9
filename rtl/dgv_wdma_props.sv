// =============================================================================
// dgv_wdma_props.sv  Write responses accounted to their clients
// =============================================================================

// Writes leave for AW in the order they are chosen, and their responses
// return in AW order, so the tracked write's response is found by counting
// the writes chosen ahead of it.
module dgv_wdma_props
  import dgv_pkg::*;
#(
    parameter int NumClients = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
          dgv_wr_if.dma                            client[NumClients],
          dgv_axi_if.write_master                  axi,
    input logic                                    select,
    input logic                   [NumClients-1:0] grant
);

  // Counts are signed, so that a count that goes below zero shows
  localparam int OpenWidth = $clog2(MaxWritesInFlight + 2);

  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  assign pick = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Tracked write
  // ---------------------------------------------------------------------------
  logic        [NumClients-1:0] done_valid;
  logic                         aw_taken;
  logic                         b_taken;
  logic signed [   OpenWidth:0] chosen_open;
  logic signed [   OpenWidth:0] unissued;
  logic                         tracking;
  logic        [NumClients-1:0] owner;
  logic signed [   OpenWidth:0] ahead;
  logic signed [   OpenWidth:0] aw_ahead;
  logic                         issued;
  logic        [NumClients-1:0] due;
  logic        [NumClients-1:0] due_q;

  for (genvar index = 0; index < NumClients; index++) begin : g_done
    assign done_valid[index] = client[index].done_valid;
  end

  assign aw_taken = axi.awvalid && axi.awready;
  assign b_taken  = axi.bvalid && axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_open <= '0;
      unissued    <= '0;
      tracking    <= 1'b0;
      due         <= '0;
      due_q       <= '0;
    end else begin
      chosen_open <= chosen_open + (OpenWidth + 1)'(select) - (OpenWidth + 1)'(b_taken);
      unissued    <= unissued + (OpenWidth + 1)'(select) - (OpenWidth + 1)'(aw_taken);
      due         <= '0;
      due_q       <= due;
      if (tracking && b_taken && (ahead == '0)) begin
        tracking <= 1'b0;
        due      <= owner;
      end else if (!tracking && select && pick) begin
        tracking <= 1'b1;
        owner    <= grant;
        ahead    <= chosen_open - (OpenWidth + 1)'(b_taken);
        aw_ahead <= unissued - (OpenWidth + 1)'(aw_taken);
        issued   <= 1'b0;
      end else if (tracking) begin
        ahead <= ahead - (OpenWidth + 1)'(b_taken);
        if (aw_taken) begin
          aw_ahead <= aw_ahead - 1'b1;
          if (aw_ahead == '0) begin
            issued <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_chosen_once :
  assert property (@(posedge clk) disable iff (!checking)
      tracking -> !ahead[OpenWidth] && ahead < chosen_open && (owner & (owner - 1'b1)) == '0 && owner != '0)
  else $error("tracked write lost, %0d ahead of it and %0d chosen", ahead, chosen_open);

  // The tracked write's AW goes out before its response comes back
  a_response_after_aw :
  assert property (@(posedge clk) disable iff (!checking)
      tracking && b_taken && (ahead == '0) -> issued)
  else $error("write response taken before the AW of its write");

  // Exactly one response, to the client that owns the write, two cycles later
  a_response_owner :
  assert property (@(posedge clk) disable iff (!checking) due_q != '0 && $past(
      checking
  ) -> done_valid == due_q)
  else $error("response of a write of clients %b went to clients %b", due_q, done_valid);

  c_response_owner :
  cover property (@(posedge clk) disable iff (!checking) due_q != '0 && due_q != 1);

endmodule

bind dgv_wdma dgv_wdma_props #(
    .NumClients(NumClients)
) u_props (
    .clk   (clk),
    .rst_n (rst_n),
    .client(client),
    .axi   (axi),
    .select(select),
    .grant (grant)
);
