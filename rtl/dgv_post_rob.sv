// =============================================================================
// dgv_post_rob.sv
// Reorder buffer of read bursts for the post-pass
// =============================================================================

// Each read burst takes a slot of 16 beats when it is requested, so its data
// always has room. Beats of one burst arrive in order but bursts interleave.
// The buffer hands the beats on in request order; out_data is valid whenever
// out_valid is high.
module dgv_post_rob
  import dgv_pkg::*;
#(
    parameter int Slots = 4,
    localparam int SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    // Slot allocation, one per request
    output logic                    alloc_ready,
    output logic [   SlotWidth-1:0] alloc_slot,
    input  logic                    alloc,
    input  logic [             4:0] alloc_beats,
    // Returning beats
    input  logic                    fill_valid,
    input  logic [   SlotWidth-1:0] fill_slot,
    input  logic [AxiDataWidth-1:0] fill_data,
    // Beats in request order
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic [AxiDataWidth-1:0] out_data
);

  localparam int BeatWidth = $clog2(MaxBurstBeats);
  localparam int Depth = Slots * MaxBurstBeats;
  localparam int RamAddrWidth = SlotWidth + BeatWidth;

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  // Pointers carry a wrap bit so that a full ring and an empty one differ.
  logic [  SlotWidth:0] tail_q;
  logic [  SlotWidth:0] head_q;
  logic [SlotWidth-1:0] head_slot;
  logic [BeatWidth-1:0] head_beat;
  logic [  BeatWidth:0] slot_beats  [Slots];
  logic [  BeatWidth:0] slot_arrived[Slots];
  logic                 ring_empty;
  logic                 read_go;
  logic                 read_last;

  function automatic logic [SlotWidth:0] next_slot(input logic [SlotWidth:0] pointer);
    if (pointer[SlotWidth-1:0] == SlotWidth'(Slots - 1)) begin
      return {!pointer[SlotWidth], SlotWidth'(0)};
    end
    return pointer + 1'b1;
  endfunction

  assign head_slot   = head_q[SlotWidth-1:0];
  assign alloc_slot  = tail_q[SlotWidth-1:0];
  assign ring_empty  = (head_q == tail_q);
  assign alloc_ready = (head_q != {!tail_q[SlotWidth], tail_q[SlotWidth-1:0]});
  assign read_last   = ({1'b0, head_beat} == slot_beats[head_slot] - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tail_q    <= '0;
      head_q    <= '0;
      head_beat <= '0;
    end else begin
      if (alloc) begin
        tail_q <= next_slot(tail_q);
      end
      if (read_go) begin
        head_beat <= read_last ? '0 : head_beat + 1'b1;
        if (read_last) begin
          head_q <= next_slot(head_q);
        end
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        slot_beats[slot]   <= '0;
        slot_arrived[slot] <= '0;
      end else if (alloc && (alloc_slot == SlotWidth'(slot))) begin
        slot_beats[slot]   <= alloc_beats;
        slot_arrived[slot] <= '0;
      end else if (fill_valid && (fill_slot == SlotWidth'(slot))) begin
        slot_arrived[slot] <= slot_arrived[slot] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [AxiDataWidth-1:0] read_data;
  logic [RamAddrWidth-1:0] fill_addr;
  logic                    in_flight;

  assign fill_addr = {fill_slot, slot_arrived[fill_slot][BeatWidth-1:0]};

  dgv_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(Depth)
  ) u_ram (
      .clk       (clk),
      .write_en  (fill_valid),
      .write_addr(fill_addr),
      .write_data(fill_data),
      .write_mask('1),
      .read_en   (read_go),
      .read_addr ({head_slot, head_beat}),
      .read_data (read_data)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  logic [AxiDataWidth-1:0] queue       [2];
  logic                    queue_head;
  logic                    queue_tail;
  logic [             1:0] queue_count;
  logic                    pop;

  assign pop = out_valid && out_ready;
  assign out_valid = (queue_count != '0);
  assign out_data = queue[queue_head];

  // A beat is read once it has arrived and the queue has room after this pop
  assign read_go   = !ring_empty && (slot_arrived[head_slot] > {1'b0, head_beat})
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

endmodule
