// =============================================================================
// dgv_post_rob_checker.sv
// Assertions of the post-pass reorder buffer
// =============================================================================

module dgv_post_rob_checker
  import dgv_pkg::*;
#(
    parameter int Slots = 4,
    parameter int SlotWidth = 2,
    parameter int BeatWidth = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    alloc_ready,
    input logic                    alloc,
    input logic [             4:0] alloc_beats,
    input logic                    fill_valid,
    input logic [   SlotWidth-1:0] fill_slot,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic [AxiDataWidth-1:0] out_data,
    input logic [     SlotWidth:0] head_q,
    input logic [     SlotWidth:0] tail_q,
    input logic [     BeatWidth:0] slot_beats  [Slots],
    input logic [     BeatWidth:0] slot_arrived[Slots]
);

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled || clear);

  // A slot is in use from its allocation until its last beat is read
  function automatic logic in_use(input logic [SlotWidth-1:0] slot);
    logic [SlotWidth:0] offset;
    logic [SlotWidth:0] used;
    offset = ({1'b0, slot} + (SlotWidth + 1)'(Slots) - {1'b0, head_q[SlotWidth-1:0]})
        % (SlotWidth + 1)'(Slots);
    used = (head_q[SlotWidth] == tail_q[SlotWidth])
        ? {1'b0, tail_q[SlotWidth-1:0]} - {1'b0, head_q[SlotWidth-1:0]}
        : {1'b0, tail_q[SlotWidth-1:0]} + (SlotWidth + 1)'(Slots) - {1'b0, head_q[SlotWidth-1:0]};
    return offset < used;
  endfunction

  a_alloc_room :
  assert property (alloc |-> alloc_ready)
  else $error("slot taken from a full reorder buffer");

  a_alloc_beats :
  assert property (alloc |-> alloc_beats inside {[1 : MaxBurstBeats]})
  else $error("slot taken for %0d beats", alloc_beats);

  // Every returning beat belongs to a burst in flight that still expects it
  a_fill_slot :
  assert property (fill_valid |-> in_use(fill_slot))
  else $error("beat for slot %0d, which has no burst", fill_slot);

  a_fill_count :
  assert property (fill_valid |-> slot_arrived[fill_slot] < slot_beats[fill_slot])
  else $error("more beats for slot %0d than its burst has", fill_slot);

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("reorder buffer output changed before it was taken");

endmodule

bind dgv_post_rob dgv_post_rob_checker #(
    .Slots    (Slots),
    .SlotWidth(SlotWidth),
    .BeatWidth(BeatWidth)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .alloc_ready (alloc_ready),
    .alloc       (alloc),
    .alloc_beats (alloc_beats),
    .fill_valid  (fill_valid),
    .fill_slot   (fill_slot),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .head_q      (head_q),
    .tail_q      (tail_q),
    .slot_beats  (slot_beats),
    .slot_arrived(slot_arrived)
);
