// =============================================================================
// dgv_boundary_export.sv
// Export records gathered into write bursts
// =============================================================================

// Beats of one side go to consecutive addresses, and each side is staged in
// its own region of a beat RAM, so the north and south records, which the
// store sends alternately, still form long bursts. A side's burst grows until
// it holds 16 beats, reaches a 4 KB boundary or ends the side. A burst is
// requested only once it is closed, when all of its data is held here.
//
// The last burst of a tile carries tag bit 0. Write responses return in
// request order, so its response completes the tile.
module dgv_boundary_export
  import dgv_pkg::*;
#(
    parameter int TagWidth = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile
    input  logic                 start,
    input  logic  [NumEdges-1:0] side_enable,
    input  addr_t [NumEdges-1:0] side_addr,
    output logic                 busy,
    output logic                 room,
    output logic                 idle,
    output logic                 finished,

    // Export stream
    input  logic                     exp_valid,
    output logic                     exp_ready,
    input  edge_e                    exp_side,
    input  logic  [AxiDataWidth-1:0] exp_data,
    input  logic                     exp_last,

    // Write port
    output logic                     req_valid,
    input  logic                     req_ready,
    output addr_t                    req_addr,
    output logic  [             4:0] req_beats,
    output logic  [    TagWidth-1:0] req_tag,
    output logic                     data_valid,
    input  logic                     data_ready,
    output logic  [AxiDataWidth-1:0] data,
    output logic  [AxiStrbWidth-1:0] strb,
    output logic                     data_last,
    input  logic                     done_valid,
    input  logic  [    TagWidth-1:0] done_tag
);

  localparam int SideDepth = 2 * MaxBurstBeats;
  localparam int SlotWidth = $clog2(SideDepth);
  localparam int BurstDepth = 8;
  localparam int OutDepth = 4;
  localparam int OutWidth = $clog2(OutDepth + 1);
  localparam int OrderDepth = 4;
  localparam int PageBits = 12;
  localparam int BeatBits = 4;

  typedef struct packed {
    addr_t      addr;
    logic [4:0] beats;
    logic       tile_end;
  } burst_t;

  typedef struct packed {
    edge_e                side;
    logic [SlotWidth-1:0] slot;
    logic [4:0]           beats;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Tile
  // ---------------------------------------------------------------------------
  logic                 active_q;
  logic  [         2:0] sides_left_q;
  addr_t [NumEdges-1:0] pointer_q;
  logic                 order_push;
  logic                 order_value;
  logic                 order_full;
  logic                 order_empty;
  logic                 order_head;
  logic                 take;
  logic                 side_done;
  logic                 tile_end;

  assign take      = exp_valid && exp_ready;
  assign side_done = take && exp_last;
  assign tile_end  = side_done && (sides_left_q == 3'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= side_enable != '0;
      sides_left_q <= 3'(side_enable[0]) + 3'(side_enable[1]) + 3'(side_enable[2])
                    + 3'(side_enable[3]);
    end else if (side_done) begin
      sides_left_q <= sides_left_q - 1'b1;
      if (tile_end) active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pointer_q <= side_addr;
    end else if (take) begin
      pointer_q[exp_side] <= pointer_q[exp_side] + addr_t'(BeatBytes);
    end
  end

  assign busy = active_q;
  assign room = !order_full;

  // A tile without exports is queued for completion at once
  assign order_push = (start && side_enable == '0) || tile_end;
  assign order_value = !start;

  // ---------------------------------------------------------------------------
  // Burst assembly
  // ---------------------------------------------------------------------------
  logic   [    NumEdges-1:0]                open_q;
  addr_t  [    NumEdges-1:0]                open_addr_q;
  logic   [    NumEdges-1:0][          4:0] open_beats_q;
  logic   [    NumEdges-1:0][SlotWidth-1:0] open_slot_q;
  logic   [    NumEdges-1:0][SlotWidth-1:0] write_slot_q;
  logic   [    NumEdges-1:0][  SlotWidth:0] used_q;
  logic                                     side_full;
  logic                                     request_full;
  logic                                     request_empty;
  logic                                     read_full;
  logic                                     read_empty;
  logic                                     burst_push;
  burst_t                                   burst_in;
  burst_t                                   burst_head;
  stage_t                                   stage_in;
  stage_t                                   stage_head;
  addr_t                                    beat_addr;
  logic   [             4:0]                beats_after;
  logic                                     close_after;
  edge_e                                    read_side_q;
  logic   [   SlotWidth-1:0]                read_slot_q;
  logic   [             4:0]                read_left_q;
  logic                                     read_load;
  logic                                     stage_read;
  logic                                     stage_valid_q;
  logic   [AxiDataWidth-1:0]                stage_data;
  logic   [    OutWidth-1:0]                out_held_q;
  logic                                     out_empty;
  logic                                     out_full;
  logic                                     out_pop;

  assign side_full = used_q[exp_side] == (SlotWidth + 1)'(SideDepth);
  assign exp_ready = active_q && !side_full && !request_full && !read_full;
  assign beat_addr = pointer_q[exp_side];
  assign beats_after = open_q[exp_side] ? open_beats_q[exp_side] + 1'b1 : 5'd1;
  assign close_after = exp_last || (beats_after == 5'(MaxBurstBeats))
                    || (beat_addr[PageBits-1:BeatBits] == '1);

  assign burst_push = take && close_after;

  always_comb begin
    burst_in.addr     = open_q[exp_side] ? open_addr_q[exp_side] : beat_addr;
    burst_in.beats    = beats_after;
    burst_in.tile_end = tile_end;
    stage_in.side     = exp_side;
    stage_in.slot     = open_q[exp_side] ? open_slot_q[exp_side] : write_slot_q[exp_side];
    stage_in.beats    = beats_after;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_q       <= '0;
      write_slot_q <= '0;
    end else if (take) begin
      open_q[exp_side]       <= !close_after;
      write_slot_q[exp_side] <= write_slot_q[exp_side] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      open_beats_q[exp_side] <= beats_after;
      if (!open_q[exp_side]) begin
        open_addr_q[exp_side] <= beat_addr;
        open_slot_q[exp_side] <= write_slot_q[exp_side];
      end
    end
  end

  dgv_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(NumEdges * SideDepth)
  ) u_stage (
      .clk       (clk),
      .write_en  (take),
      .write_addr({2'(exp_side), write_slot_q[exp_side]}),
      .write_data(exp_data),
      .write_mask('1),
      .read_en   (stage_read),
      .read_addr ({2'(read_side_q), read_slot_q}),
      .read_data (stage_data)
  );

  dgv_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (burst_push),
      .push_data(burst_in),
      .pop      (req_valid && req_ready),
      .pop_data (burst_head),
      .empty    (request_empty),
      .full     (request_full)
  );

  dgv_fifo #(
      .Width($bits(stage_t)),
      .Depth(BurstDepth)
  ) u_stage_bursts (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (burst_push),
      .push_data(stage_in),
      .pop      (read_load),
      .pop_data (stage_head),
      .empty    (read_empty),
      .full     (read_full)
  );

  // ---------------------------------------------------------------------------
  // Staged beats to the data channel
  // ---------------------------------------------------------------------------
  // Closed bursts are read out in close order into a short queue. A beat is
  // read only when the queue has room for it and for every read in flight.
  assign read_load  = !read_empty && (read_left_q == '0);
  assign stage_read = (read_left_q != '0) && (out_held_q < OutWidth'(OutDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_left_q   <= '0;
      stage_valid_q <= 1'b0;
      out_held_q    <= '0;
      used_q        <= '0;
    end else begin
      stage_valid_q <= stage_read;
      out_held_q    <= out_held_q + OutWidth'(stage_read) - OutWidth'(out_pop);
      if (read_load) begin
        read_left_q <= stage_head.beats;
        read_side_q <= stage_head.side;
        read_slot_q <= stage_head.slot;
      end else if (stage_read) begin
        read_left_q <= read_left_q - 1'b1;
        read_slot_q <= read_slot_q + 1'b1;
      end
      for (int side = 0; side < NumEdges; side++) begin
        used_q[side] <= used_q[side]
            + (SlotWidth + 1)'(take && (exp_side == edge_e'(side)))
            - (SlotWidth + 1)'(stage_read && (read_side_q == edge_e'(side)));
      end
    end
  end

  dgv_fifo #(
      .Width(AxiDataWidth),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (stage_valid_q),
      .push_data(stage_data),
      .pop      (out_pop),
      .pop_data (data),
      .empty    (out_empty),
      .full     (out_full)
  );

  // ---------------------------------------------------------------------------
  // Requests and data
  // ---------------------------------------------------------------------------
  logic       sending_q;
  logic [4:0] left_q;

  assign req_valid  = !request_empty && !sending_q && !flush;
  assign req_addr   = burst_head.addr;
  assign req_beats  = burst_head.beats;
  assign req_tag    = TagWidth'(burst_head.tile_end);

  assign data_valid = sending_q && !out_empty && !flush;
  assign data_last  = (left_q == 5'd1);
  assign strb       = '1;
  assign out_pop    = data_valid && data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sending_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      sending_q <= 1'b1;
      left_q    <= burst_head.beats;
    end else if (out_pop) begin
      left_q <= left_q - 1'b1;
      if (data_last) sending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile completion
  // ---------------------------------------------------------------------------
  logic       complete;
  logic       tile_response;
  logic [2:0] responses_q;

  assign tile_response = done_valid && done_tag[0];
  assign complete      = !order_empty && (!order_head || responses_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      responses_q <= '0;
      finished    <= 1'b0;
    end else begin
      responses_q <= responses_q + 3'(tile_response) - 3'(complete && order_head);
      finished    <= complete;
    end
  end

  dgv_fifo #(
      .Width(1),
      .Depth(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (order_push),
      .push_data(order_value),
      .pop      (complete),
      .pop_data (order_head),
      .empty    (order_empty),
      .full     (order_full)
  );

  assign idle = !active_q && (open_q == '0) && order_empty && request_empty && read_empty
              && (read_left_q == '0) && (out_held_q == '0) && !sending_q;

  // The held count keeps the queue from filling
  logic unused_tag;
  assign unused_tag = ^{done_tag[TagWidth-1:1], out_full};

endmodule
