// =============================================================================
// dgv_fifo_checker.sv
// Assertions of the synchronous FIFO
// =============================================================================

// Every property carries its own clock and disable condition, and implications
// are written with the -> operator and $past, because the prover's front end
// takes neither default clocking nor sequence operators.
module dgv_fifo_checker #(
    parameter int Width = 8,
    parameter int Depth = 4,
    parameter int CountWidth = 3,
    parameter int PointerWidth = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic                    pop,
    input logic                    empty,
    input logic                    full,
    input logic [  CountWidth-1:0] count,
    input logic [       Width-1:0] push_data,
    input logic [       Width-1:0] pop_data,
    input logic [PointerWidth-1:0] write_pointer,
    input logic [PointerWidth-1:0] read_pointer,
    input logic [       Width-1:0] storage      [Depth]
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
  // Reset state
  // ---------------------------------------------------------------------------
  // Until it settles the checker sees the FIFO as reset left it. The proofs
  // read the immediate form, which the induction step needs to rule out a
  // FIFO holding words just after its reset.
`ifdef FORMAL
  always_comb begin
    if (rst_n && !settled) begin
      i_reset_state : assert (count == '0 && read_pointer == '0 && write_pointer == '0);
    end
  end
`else
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !settled -> count == '0 && read_pointer == '0 && write_pointer == '0)
  else $error("FIFO count or pointers not cleared by reset");
`endif

  // ---------------------------------------------------------------------------
  // Handshake rules
  // ---------------------------------------------------------------------------
  a_push_full :
  assert property (@(posedge clk) disable iff (!checking) push -> !full)
  else $error("push into a full FIFO");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!checking) pop -> !empty)
  else $error("pop from an empty FIFO");

  // ---------------------------------------------------------------------------
  // Count and flags
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (!checking) count <= CountWidth'(Depth))
  else $error("FIFO count %0d above depth %0d", count, Depth);

  a_count_step :
  assert property (@(posedge clk) disable iff (!checking) $past(
      checking
  ) -> count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )))
  else $error("FIFO count moved by other than push minus pop");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!checking) full == (count == CountWidth'(Depth)))
  else $error("FIFO full flag %0d with count %0d", full, count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!checking) empty == (count == '0))
  else $error("FIFO empty flag %0d with count %0d", empty, count);

  a_pointers :
  assert property (@(posedge clk) disable iff (!checking)
      write_pointer == read_pointer + PointerWidth'(count))
  else $error("FIFO pointers %0d and %0d with count %0d", write_pointer, read_pointer, count);

  // A word pushed into an empty FIFO is the next head
  a_first_word :
  assert property (@(posedge clk) disable iff (!checking) $past(
      checking && push && empty
  ) -> pop_data == $past(
      push_data
  ))
  else $error("FIFO head is not the word pushed into it when empty");

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // One pushed word is followed until it is popped. The prover picks the word
  // freely. The simulation follows each word pushed while none is followed.
`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  assign pick = 1'b1;
`endif

  logic                  tracking;
  logic [     Width-1:0] token;
  logic [CountWidth-1:0] ahead;
  logic                  token_pop;

  assign token_pop = tracking && pop && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (token_pop) begin
      tracking <= 1'b0;
    end else if (!tracking && push && pick) begin
      tracking <= 1'b1;
      token    <= push_data;
      ahead    <= count - CountWidth'(pop);
    end else if (tracking && pop) begin
      ahead <= ahead - 1'b1;
    end
  end

  // The word stays inside until its own pop, so nothing is lost or duplicated
  a_token_held :
  assert property (@(posedge clk) disable iff (!checking) tracking -> ahead < count)
  else $error("tracked FIFO word lost, %0d words ahead of it and count %0d", ahead, count);

  a_token_slot :
  assert property (@(posedge clk) disable iff (!checking)
      tracking -> storage[read_pointer+PointerWidth'(ahead)] == token)
  else $error("tracked FIFO word overwritten");

  // Words leave in push order
  a_token_order :
  assert property (@(posedge clk) disable iff (!checking)
      tracking && (ahead == '0) -> pop_data == token)
  else $error("FIFO head %h is not the tracked word %h", pop_data, token);

  c_token_behind_full :
  cover property (@(posedge clk) disable iff (!checking)
      tracking && full && (ahead == CountWidth'(Depth - 1)));

endmodule

bind dgv_fifo dgv_fifo_checker #(
    .Width       (Width),
    .Depth       (Depth),
    .CountWidth  (CountWidth),
    .PointerWidth(PointerWidth)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .pop          (pop),
    .empty        (empty),
    .full         (full),
    .count        (count),
    .push_data    (push_data),
    .pop_data     (pop_data),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer),
    .storage      (storage)
);
