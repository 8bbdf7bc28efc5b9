// =============================================================================
// dgv_fifo.sv
// Synchronous first-in first-out buffer in flops
// =============================================================================

// The head word is read combinationally. A push must not meet a full FIFO and
// a pop must not meet an empty one, even in the same cycle as the other. The
// depth is a power of two, so the pointers wrap by themselves.
module dgv_fifo #(
    parameter int Width = 8,
    parameter int Depth = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    input  logic             pop,
    output logic [Width-1:0] pop_data,
    output logic             empty,
    output logic             full
);

  localparam int FlopLimit = 4096;
  localparam int CountWidth = $clog2(Depth + 1);
  localparam int PointerWidth = $clog2(Depth);

  if (Width * Depth > FlopLimit) begin : g_size_check
    $error("dgv_fifo holds %0d bits, above the %0d-bit flop limit", Width * Depth, FlopLimit);
  end

  if ((Depth & (Depth - 1)) != 0 || Depth < 2) begin : g_depth_check
    $error("dgv_fifo depth %0d is not a power of two of at least 2", Depth);
  end

  logic [       Width-1:0] storage       [Depth];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic [  CountWidth-1:0] count;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  assign empty = (count == '0);
  assign full  = (count == CountWidth'(Depth));

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= push_data;
    end
  end

  assign pop_data = storage[read_pointer];

endmodule
