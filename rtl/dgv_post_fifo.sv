// =============================================================================
// dgv_post_fifo.sv
// First-in first-out buffer on a RAM wrapper
// =============================================================================

// Words are held in a dgv_ram_1r1w and prefetched into a two-word output
// queue, so pop_data is valid whenever empty is low. A pushed word reaches the
// output three cycles later, and empty covers the output queue only, while idle
// covers every word held. full refers to the RAM only, so the FIFO holds up to
// Depth + 2 words and a producer that counts credits may use Depth of them.
module dgv_post_fifo #(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic [Width-1:0] pop_data,
    output logic             empty,
    output logic             idle
);

  localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int CountWidth = $clog2(Depth + 1);

  logic [ AddrWidth-1:0] write_pointer;
  logic [ AddrWidth-1:0] read_pointer;
  logic [CountWidth-1:0] stored;
  logic                  read_go;
  logic                  in_flight;
  logic [     Width-1:0] read_data;

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  logic [     Width-1:0] queue         [2];
  logic                  queue_head;
  logic                  queue_tail;
  logic [           1:0] queue_count;

  assign empty    = (queue_count == '0);
  assign pop_data = queue[queue_head];

  // Read when the word will find room in the queue after this cycle's pop
  assign read_go  = (stored != '0)
      && ((queue_count + 2'(in_flight) - 2'(pop)) < 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_head  <= 1'b0;
      queue_tail  <= 1'b0;
      queue_count <= '0;
      in_flight   <= 1'b0;
    end else begin
      in_flight <= read_go;
      if (in_flight) begin
        queue_tail <= !queue_tail;
      end
      if (pop) begin
        queue_head <= !queue_head;
      end
      queue_count <= queue_count + 2'(in_flight) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (in_flight) begin
      queue[queue_tail] <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  function automatic logic [AddrWidth-1:0] advance(input logic [AddrWidth-1:0] pointer);
    if (pointer == AddrWidth'(Depth - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored        <= '0;
    end else begin
      if (push) begin
        write_pointer <= advance(write_pointer);
      end
      if (read_go) begin
        read_pointer <= advance(read_pointer);
      end
      stored <= stored + CountWidth'(push) - CountWidth'(read_go);
    end
  end

  assign full = (stored == CountWidth'(Depth));
  assign idle = (stored == '0) && !in_flight && empty;

  dgv_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk       (clk),
      .write_en  (push),
      .write_addr(write_pointer),
      .write_data(push_data),
      .write_mask('1),
      .read_en   (read_go),
      .read_addr (read_pointer),
      .read_data (read_data)
  );

endmodule
