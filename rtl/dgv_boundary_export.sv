// =============================================================================
// dgv_boundary_export.sv
// Export records gathered into write bursts
// =============================================================================

// Beats of one side go to consecutive addresses, so a burst grows until it
// holds 16 beats, reaches a 4 KB boundary, ends the side or meets a beat of
// another side. The last case closes the burst in a cycle of its own, with
// the new beat held back, so at most one burst closes per cycle. A burst is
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

  localparam int DataDepth = 2 * MaxBurstBeats;
  localparam int BurstDepth = 4;
  localparam int OrderDepth = 4;
  localparam int PageBits = 12;
  localparam int BeatBits = 4;

  typedef struct packed {
    addr_t      addr;
    logic [4:0] beats;
    logic       tile_end;
  } burst_t;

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
  logic open_q;
  edge_e open_side_q;
  addr_t open_addr_q;
  logic [4:0] open_beats_q;
  logic side_switch;
  logic data_full;
  logic data_empty;
  logic burst_full;
  logic burst_empty;
  logic burst_push;
  burst_t burst_in;
  burst_t burst_head;
  addr_t beat_addr;
  logic [4:0] beats_after;
  logic close_after;

  assign side_switch = open_q && exp_valid && (exp_side != open_side_q);
  assign exp_ready = active_q && !data_full && !burst_full && !side_switch;
  assign beat_addr = pointer_q[exp_side];
  assign beats_after = open_q ? open_beats_q + 1'b1 : 5'd1;
  assign close_after = exp_last || (beats_after == 5'(MaxBurstBeats))
                    || (beat_addr[PageBits-1:BeatBits] == '1);

  always_comb begin
    burst_push = 1'b0;
    burst_in   = '{addr: open_addr_q, beats: open_beats_q, tile_end: 1'b0};
    if (side_switch && active_q && !burst_full) begin
      burst_push = 1'b1;
    end else if (take && close_after) begin
      burst_push        = 1'b1;
      burst_in.addr     = open_q ? open_addr_q : beat_addr;
      burst_in.beats    = beats_after;
      burst_in.tile_end = tile_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_q <= 1'b0;
    end else if (side_switch && active_q && !burst_full) begin
      open_q <= 1'b0;
    end else if (take) begin
      open_q <= !close_after;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      open_beats_q <= beats_after;
      if (!open_q) begin
        open_side_q <= exp_side;
        open_addr_q <= beat_addr;
      end
    end
  end

  dgv_fifo #(
      .Width(AxiDataWidth),
      .Depth(DataDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (take),
      .push_data(exp_data),
      .pop      (data_valid && data_ready),
      .pop_data (data),
      .empty    (data_empty),
      .full     (data_full)
  );

  // ---------------------------------------------------------------------------
  // Requests and data
  // ---------------------------------------------------------------------------
  logic       sending_q;
  logic [4:0] left_q;
  logic       burst_pop;

  assign req_valid  = !burst_empty && !sending_q && !flush;
  assign req_addr   = burst_head.addr;
  assign req_beats  = burst_head.beats;
  assign req_tag    = TagWidth'(burst_head.tile_end);

  assign data_valid = sending_q && !data_empty && !flush;
  assign data_last  = (left_q == 5'd1);
  assign strb       = '1;
  assign burst_pop  = data_valid && data_ready && data_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sending_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      sending_q <= 1'b1;
      left_q    <= burst_head.beats;
    end else if (data_valid && data_ready) begin
      left_q <= left_q - 1'b1;
      if (data_last) sending_q <= 1'b0;
    end
  end

  dgv_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (burst_push),
      .push_data(burst_in),
      .pop      (burst_pop),
      .pop_data (burst_head),
      .empty    (burst_empty),
      .full     (burst_full)
  );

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

  assign idle = !active_q && !open_q && order_empty && burst_empty && data_empty && !sending_q;

  logic unused_tag;
  assign unused_tag = ^done_tag[TagWidth-1:1];

endmodule
