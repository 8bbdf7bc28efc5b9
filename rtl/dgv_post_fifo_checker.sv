// =============================================================================
// dgv_post_fifo_checker.sv
// Assertions of the post-pass FIFO
// =============================================================================

module dgv_post_fifo_checker #(
    parameter int Width = 8,
    parameter int Depth = 16,
    parameter int CountWidth = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  push,
    input logic                  full,
    input logic                  pop,
    input logic                  empty,
    input logic                  idle,
    input logic [CountWidth-1:0] stored,
    input logic [           1:0] queue_count,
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

  default disable iff (!rst_n || !settled || clear); a_push_full :
  assert property (push |-> !full)
  else $error("push into a full FIFO");

  a_pop_empty :
  assert property (pop |-> !empty)
  else $error("pop from an empty FIFO");

  a_stored_range :
  assert property (stored <= CountWidth'(Depth))
  else $error("FIFO holds %0d words in a RAM of %0d", stored, Depth);

  a_queue_range :
  assert property (queue_count <= 2'd2)
  else $error("output queue holds %0d words", queue_count);

  a_idle_empty :
  assert property (idle |-> empty && (stored == '0))
  else $error("FIFO idle while it holds words");

  // The head word stays until it is popped
  a_head_stable :
  assert property (!empty && !pop |=> $stable(pop_data))
  else $error("FIFO head changed without a pop");

endmodule

bind dgv_post_fifo dgv_post_fifo_checker #(
    .Width     (Width),
    .Depth     (Depth),
    .CountWidth(CountWidth)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .push       (push),
    .full       (full),
    .pop        (pop),
    .empty      (empty),
    .idle       (idle),
    .stored     (stored),
    .queue_count(queue_count),
    .pop_data   (pop_data)
);
