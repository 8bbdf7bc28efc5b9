// =============================================================================
// dgv_fifo_checker.sv
// Assertions of the synchronous FIFO
// =============================================================================

module dgv_fifo_checker #(
    parameter int Width = 8,
    parameter int Depth = 4,
    parameter int CountWidth = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic                  pop,
    input logic                  empty,
    input logic                  full,
    input logic [CountWidth-1:0] count,
    input logic [     Width-1:0] push_data,
    input logic [     Width-1:0] pop_data
);

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled);

  // ---------------------------------------------------------------------------
  // Handshake rules
  // ---------------------------------------------------------------------------
  a_push_full :
  assert property (push |-> !full)
  else $error("push into a full FIFO");

  a_pop_empty :
  assert property (pop |-> !empty)
  else $error("pop from an empty FIFO");

  // ---------------------------------------------------------------------------
  // Count
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (count <= CountWidth'(Depth))
  else $error("FIFO count %0d above depth %0d", count, Depth);

  a_count_step :
  assert property (##1 count == $past(count) + CountWidth'($past(push)) - CountWidth'($past(pop)))
  else $error("FIFO count moved by other than push minus pop");

  // A word pushed into an empty FIFO is the next head
  a_first_word :
  assert property (push && empty |=> pop_data == $past(push_data))
  else $error("FIFO head is not the word pushed into it when empty");

endmodule

bind dgv_fifo dgv_fifo_checker #(
    .Width(Width),
    .Depth(Depth),
    .CountWidth(CountWidth)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .empty    (empty),
    .full     (full),
    .count    (count),
    .push_data(push_data),
    .pop_data (pop_data)
);
