// =============================================================================
// dgv_wdma_props.sv  Write responses accounted to their clients
// =============================================================================

// Writes leave for AW in the order they are chosen, and their responses
// return in AW order, so the tracked write's response is found by counting
// the writes chosen ahead of it.
module dgv_wdma_props
  import dgv_pkg::*;
#(
    parameter int NumClients = 2,
    parameter int Slots = 16,
    localparam int SlotWidth = $clog2(Slots),
    localparam int ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
          dgv_wr_if.dma                             client      [NumClients],
          dgv_axi_if.write_master                   axi,
    input logic                                     select,
    input logic                   [ NumClients-1:0] grant,
    input logic                   [    SlotWidth:0] head,
    input logic                   [    SlotWidth:0] tail,
    input logic                                     p_valid,
    input logic                                     b_valid,
    input logic                   [ClientWidth-1:0] table_client[     Slots]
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

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The counts against the write table, and the tracked write at its place
  // in it. From the head the table holds the write whose B response was
  // taken, the writes open on the port, the AW register and the write waiting
  // for AW.
  logic        [   SlotWidth:0] entries;
  logic signed [   OpenWidth:0] port_open;
  logic        [ SlotWidth-1:0] tracked_slot;
  logic        [ SlotWidth-1:0] head_slot;
  logic        [NumClients-1:0] tracked_client;
  logic        [NumClients-1:0] head_client;

  assign entries = tail - head;
  assign port_open      = (OpenWidth + 1)'(entries) - (OpenWidth + 1)'(b_valid)
      - (OpenWidth + 1)'(axi.awvalid) - (OpenWidth + 1)'(p_valid);
  assign head_slot = head[SlotWidth-1:0];
  assign tracked_slot = head_slot + SlotWidth'(b_valid) + SlotWidth'(ahead);
  assign tracked_client = NumClients'(1) << table_client[tracked_slot];
  assign head_client = NumClients'(1) << table_client[head_slot];

  a_chosen_count :
  assert property (@(posedge clk) disable iff (!checking)
      chosen_open == (OpenWidth + 1)'(entries) - (OpenWidth + 1)'(b_valid)
      && unissued == (OpenWidth + 1)'(axi.awvalid) + (OpenWidth + 1)'(p_valid))
  else
    $error(
        "%0d writes chosen and %0d not issued for %0d table entries", chosen_open, unissued, entries
    );

  a_tracked_place :
  assert property (@(posedge clk) disable iff (!checking)
      tracking -> tracked_client == owner && issued == (ahead < port_open)
      && (issued || aw_ahead == (ahead > port_open ? (OpenWidth + 1)'(axi.awvalid) : '0)))
  else $error("tracked write is not at its place in the write table");

  a_due_place :
  assert property (@(posedge clk) disable iff (!checking)
      (due == '0 || b_valid && due == head_client) && (due_q == '0 || done_valid == due_q))
  else $error("response of the tracked write lost between B and its client");

`ifdef FORMAL
  always_comb begin
    if (rst_n && !settled) begin
      i_props_reset :
      assert (chosen_open == '0 && unissued == '0 && !tracking && due == '0 && due_q == '0);
    end
  end
`else
  a_props_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !settled -> chosen_open == '0 && unissued == '0 && !tracking && due == '0 && due_q == '0)
  else $error("response counts not cleared by reset");
`endif

endmodule

bind dgv_wdma dgv_wdma_props #(
    .NumClients(NumClients),
    .Slots     (Slots)
) u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .client      (client),
    .axi         (axi),
    .select      (select),
    .grant       (grant),
    .head        (head_q),
    .tail        (tail_q),
    .p_valid     (p_valid_q),
    .b_valid     (b_valid_q),
    .table_client(table_client)
);
