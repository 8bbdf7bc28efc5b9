// =============================================================================
// dgv_select_track.sv  Argmin trackers and the node queue
// =============================================================================

// Each lane follows its belief stream in visit order i and keeps the best
// value and its d, the minimum of the values visited at i* - 2 and before
// (taken when the best last moved), the minimum of those visited at i* + 2
// and after, and the two neighbours of the best. A zigzag's final lanes are
// then copied into a queue slot and handed out one node per cycle.
module dgv_select_track
  import dgv_pkg::*;
#(
    parameter int Slots = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Beliefs
    input logic                                  belief_valid,
    input logic                                  belief_first,
    input logic                                  belief_last,
    input logic                                  belief_descending,
    input logic [DispIdxWidth-1:0]               belief_d,
    input logic [       NumPe-1:0][MsgWidth-1:0] belief,
    input logic [      XWidth-1:0]               belief_x_left,
    input logic [      YWidth-1:0]               belief_y0,
    input logic [       NumPe-1:0]               belief_col_odd,
    input logic [       NumPe-1:0]               belief_final,

    // Nodes, lowest lane first within a zigzag
    output logic                    node_valid,
    input  logic                    node_ready,
    output logic [DispIdxWidth-1:0] node_best_d,
    output logic [    MsgWidth-1:0] node_best,
    output logic [    MsgWidth-1:0] node_second,
    output logic [    MsgWidth-1:0] node_minus,
    output logic [    MsgWidth-1:0] node_plus,
    output logic [      XWidth-1:0] node_x,
    output logic [      YWidth-1:0] node_y,

    output logic slot_freed,
    output logic empty
);

  localparam int SlotWidth = $clog2(Slots);
  localparam int LaneWidth = $clog2(NumPe);

  typedef logic signed [MsgWidth-1:0] value_t;

  // Stands for "none yet": with L >= 16 some value always qualifies, and
  // none is larger
  localparam value_t ValueMax = 16'sh7FFF;

  // Result of one lane, as kept in a queue slot
  typedef struct packed {
    logic [DispIdxWidth-1:0] best_d;
    value_t                  best;
    value_t                  second;
    value_t                  minus;
    value_t                  plus;
  } result_t;

  function automatic value_t minimum(value_t a, value_t b);
    return (a < b) ? a : b;
  endfunction

  // Lanes whose index has the given bit set
  function automatic logic [NumPe-1:0] lane_mask(int index_bit);
    logic [NumPe-1:0] mask;
    for (int lane = 0; lane < NumPe; lane++) begin
      mask[lane] = ((lane >> index_bit) & 1) != 0;
    end
    return mask;
  endfunction

  // The lane searches are written as trees, because a loop over the lanes
  // became a long priority chain in synthesis
  function automatic logic [NumPe-1:0] lowest_lane(logic [NumPe-1:0] lanes);
    logic [NumPe-1:0] at_or_below;
    at_or_below = lanes;
    for (int span = 1; span < NumPe; span *= 2) begin
      at_or_below = at_or_below | (at_or_below << span);
    end
    return lanes & ~(at_or_below << 1);
  endfunction

  function automatic logic [LaneWidth-1:0] lane_index(logic [NumPe-1:0] onehot);
    logic [LaneWidth-1:0] index;
    for (int index_bit = 0; index_bit < LaneWidth; index_bit++) begin
      index[index_bit] = |(onehot & lane_mask(index_bit));
    end
    return index;
  endfunction

  // Two set lanes differ in some bit of their index
  function automatic logic at_most_one(logic [NumPe-1:0] lanes);
    logic result;
    result = 1'b1;
    for (int index_bit = 0; index_bit < LaneWidth; index_bit++) begin
      if (|(lanes & lane_mask(index_bit)) && |(lanes & ~lane_mask(index_bit))) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Belief registers
  // ---------------------------------------------------------------------------
  logic                      beat_valid_q;
  logic                      beat_first_q;
  logic                      beat_last_q;
  logic                      beat_descending_q;
  logic   [DispIdxWidth-1:0] beat_d_q;
  value_t                    beat_value_q      [NumPe];
  logic   [      XWidth-1:0] zigzag_x_left_q;
  logic   [      YWidth-1:0] zigzag_y0_q;
  logic   [       NumPe-1:0] zigzag_col_odd_q;
  logic   [       NumPe-1:0] zigzag_final_q;
  logic                      snapshot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_q <= 1'b0;
      snapshot_q   <= 1'b0;
    end else begin
      beat_valid_q <= belief_valid;
      snapshot_q   <= beat_valid_q && beat_last_q;
    end
  end

  always_ff @(posedge clk) begin
    beat_first_q      <= belief_first;
    beat_last_q       <= belief_last;
    beat_descending_q <= belief_descending;
    beat_d_q          <= belief_d;
    for (int lane = 0; lane < NumPe; lane++) begin
      beat_value_q[lane] <= value_t'(belief[lane]);
    end
    if (belief_valid && belief_first) begin
      zigzag_x_left_q  <= belief_x_left;
      zigzag_y0_q      <= belief_y0;
      zigzag_col_odd_q <= belief_col_odd;
      zigzag_final_q   <= belief_final;
    end
  end

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------
  // On ties the lower d wins, which is the earlier beat of an ascending pass
  // and the later beat of a descending one.
  result_t lane_result[NumPe];

  for (genvar lane = 0; lane < NumPe; lane++) begin : g_lane
    value_t                    best_q;
    logic   [DispIdxWidth-1:0] best_d_q;
    value_t                    left_q;
    value_t                    right_q;
    value_t                    before_q;
    value_t                    after_q;
    value_t                    previous_q;
    value_t                    lagged_min_q;
    logic   [             1:0] since_q;
    value_t                    value;
    logic                      better;

    assign value  = beat_value_q[lane];
    assign better = beat_descending_q ? (value <= best_q) : (value < best_q);

    always_ff @(posedge clk) begin
      if (beat_valid_q) begin
        previous_q <= value;
        if (beat_first_q) begin
          best_q       <= value;
          best_d_q     <= beat_d_q;
          left_q       <= ValueMax;
          right_q      <= ValueMax;
          since_q      <= 2'd0;
          lagged_min_q <= ValueMax;
        end else begin
          // lagged_min_q holds the minimum up to two beats back
          lagged_min_q <= minimum(lagged_min_q, previous_q);
          if (better) begin
            best_q   <= value;
            best_d_q <= beat_d_q;
            left_q   <= lagged_min_q;
            before_q <= previous_q;
            right_q  <= ValueMax;
            since_q  <= 2'd0;
          end else if (since_q == 2'd0) begin
            after_q <= value;
            since_q <= 2'd1;
          end else begin
            right_q <= minimum(right_q, value);
          end
        end
      end
    end

    // The neighbour visited before the best is d* - 1 in an ascending pass
    always_comb begin
      lane_result[lane].best_d = best_d_q;
      lane_result[lane].best   = best_q;
      lane_result[lane].second = minimum(left_q, right_q);
      lane_result[lane].minus  = beat_descending_q ? after_q : before_q;
      lane_result[lane].plus   = beat_descending_q ? before_q : after_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue slots
  // ---------------------------------------------------------------------------
  // The pending lanes of the head slot are held in head_pending_q, apart from
  // the slot array, and head_last_q is set when one lane is left. The lane
  // search and the test for the slot's last node then start at registers of
  // their own, so neither reaches the read pointer or the credit in a cycle.
  logic [    NumPe-1:0] slot_pending     [Slots];
  logic                 slot_single      [Slots];
  logic [   XWidth-1:0] slot_x_left      [Slots];
  logic [   YWidth-1:0] slot_y0          [Slots];
  logic [    NumPe-1:0] slot_col_odd     [Slots];
  logic [  SlotWidth:0] write_slot_q;
  logic [  SlotWidth:0] read_slot_q;
  logic [  SlotWidth:0] write_slot_next;
  logic [  SlotWidth:0] read_slot_next;
  logic [    NumPe-1:0] head_pending_q;
  logic                 head_last_q;
  logic                 slots_full;
  logic                 slots_empty;
  logic                 slots_one;
  logic                 slots_full_q;
  logic                 slots_empty_q;
  logic                 slots_one_q;
  logic                 snapshot_take;
  logic                 snapshot_single;
  logic                 pick;
  logic                 head_done;
  logic [LaneWidth-1:0] pick_lane;
  logic [    NumPe-1:0] pick_onehot;
  logic [    NumPe-1:0] head_rest;
  logic                 head_rest_single;
  logic [SlotWidth-1:0] head;
  logic [SlotWidth-1:0] head_next;

  assign slots_full      = slots_full_q;
  assign slots_empty     = slots_empty_q;
  assign slots_one       = slots_one_q;
  assign head            = read_slot_q[SlotWidth-1:0];
  assign head_next       = head + 1'b1;

  // Only zigzags with final nodes take a slot. The store starts such a zigzag
  // only with a credit in hand, so a slot is always free here.
  assign snapshot_take   = snapshot_q && (zigzag_final_q != '0) && !slots_full;
  assign snapshot_single = at_most_one(zigzag_final_q);

  always_ff @(posedge clk) begin
    if (snapshot_take) begin
      slot_x_left[write_slot_q[SlotWidth-1:0]]  <= zigzag_x_left_q;
      slot_y0[write_slot_q[SlotWidth-1:0]]      <= zigzag_y0_q;
      slot_col_odd[write_slot_q[SlotWidth-1:0]] <= zigzag_col_odd_q;
    end
  end

  // Lowest pending lane of the head slot and the lanes left after it
  assign pick_onehot      = lowest_lane(head_pending_q);
  assign pick_lane        = lane_index(pick_onehot);
  assign head_rest        = head_pending_q & ~pick_onehot;
  assign head_rest_single = at_most_one(head_rest);

  assign head_done        = head_last_q;
  assign slot_freed       = pick && head_done;

  // The fill of the queue is registered with the pointers, so that the pick
  // and the snapshot start at flags rather than at a pointer compare
  assign write_slot_next  = write_slot_q + (SlotWidth + 1)'(snapshot_take);
  assign read_slot_next   = read_slot_q + (SlotWidth + 1)'(pick && head_done);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slots_full_q  <= 1'b0;
      slots_empty_q <= 1'b1;
      slots_one_q   <= 1'b0;
    end else begin
      slots_full_q <= write_slot_next == {~read_slot_next[SlotWidth], read_slot_next[SlotWidth-1:0]};
      slots_empty_q <= write_slot_next == read_slot_next;
      slots_one_q <= write_slot_next == read_slot_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_slot_q   <= '0;
      read_slot_q    <= '0;
      head_pending_q <= '0;
      head_last_q    <= 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_pending[slot] <= '0;
        slot_single[slot]  <= 1'b0;
      end
    end else begin
      write_slot_q <= write_slot_next;
      read_slot_q  <= read_slot_next;
      if (snapshot_take) begin
        slot_pending[write_slot_q[SlotWidth-1:0]] <= zigzag_final_q;
        slot_single[write_slot_q[SlotWidth-1:0]]  <= snapshot_single;
      end

      // A snapshot into an empty queue, or into the slot the head moves to
      // in this cycle, bypasses the slot array
      if (snapshot_take && (slots_empty || (pick && head_done && slots_one))) begin
        head_pending_q <= zigzag_final_q;
        head_last_q    <= snapshot_single;
      end else if (pick && head_done) begin
        head_pending_q <= slot_pending[head_next];
        head_last_q    <= slot_single[head_next];
      end else if (pick) begin
        head_pending_q <= head_rest;
        head_last_q    <= head_rest_single;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane results
  // ---------------------------------------------------------------------------
  // One small RAM per lane holds that lane's result in every slot, so a
  // snapshot writes all lanes at once. The head slot of every lane is read in
  // every cycle, and a pick takes its lane a cycle later. Neither the pick nor
  // the lane search then reaches the 4,544 read registers, which only the
  // head pointer selects.
  result_t lane_read_data[NumPe];

  for (genvar lane = 0; lane < NumPe; lane++) begin : g_slot_ram
    dgv_ram_1r1w #(
        .Width($bits(result_t)),
        .Depth(Slots)
    ) u_results (
        .clk       (clk),
        .write_en  (snapshot_take),
        .write_addr(write_slot_q[SlotWidth-1:0]),
        .write_data(lane_result[lane]),
        .write_mask('1),
        .read_en   (1'b1),
        .read_addr (head),
        .read_data (lane_read_data[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Nodes
  // ---------------------------------------------------------------------------
  // A pick reads its lane's RAM, and the node enters a FIFO of four a cycle
  // later. Picks stop while four nodes are read or waiting. The limit leaves
  // the pick independent of the pop in the same cycle, which comes late from
  // the transpose buffers, and still allows a pick in every cycle.
  typedef struct packed {
    result_t           result;
    logic [XWidth-1:0] x;
    logic [YWidth-1:0] y;
  } node_t;

  localparam int NodeDepth = 4;
  localparam int FlightWidth = $clog2(NodeDepth + 1);

  logic                    read_valid_q;
  logic  [  LaneWidth-1:0] read_lane_q;
  logic  [     XWidth-1:0] read_x_left_q;
  logic  [      NumPe-1:0] read_col_odd_q;
  logic  [     YWidth-1:0] read_y0_q;
  logic  [FlightWidth-1:0] in_flight_q;
  logic                    node_pop;
  logic                    node_empty;
  logic                    unused_node_full;
  node_t                   node_in;
  node_t                   node_head;

  assign node_pop = node_valid && node_ready;
  assign pick     = !slots_empty && (in_flight_q < FlightWidth'(NodeDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_q <= 1'b0;
      in_flight_q  <= '0;
    end else begin
      read_valid_q <= pick;
      in_flight_q  <= in_flight_q + FlightWidth'(pick) - FlightWidth'(node_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      read_lane_q    <= pick_lane;
      read_x_left_q  <= slot_x_left[head];
      read_col_odd_q <= slot_col_odd[head];
      read_y0_q      <= slot_y0[head];
    end
  end

  always_comb begin
    node_in.result = lane_read_data[read_lane_q];
    node_in.x      = read_x_left_q + XWidth'(read_col_odd_q[read_lane_q]);
    node_in.y      = read_y0_q + YWidth'(read_lane_q);
  end

  dgv_fifo #(
      .Width($bits(node_t)),
      .Depth(NodeDepth)
  ) u_nodes (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (read_valid_q),
      .push_data(node_in),
      .pop      (node_pop),
      .pop_data (node_head),
      .empty    (node_empty),
      .full     (unused_node_full)
  );

  assign node_valid  = !node_empty;
  assign node_best_d = node_head.result.best_d;
  assign node_best   = node_head.result.best;
  assign node_second = node_head.result.second;
  assign node_minus  = node_head.result.minus;
  assign node_plus   = node_head.result.plus;
  assign node_x      = node_head.x;
  assign node_y      = node_head.y;

  assign empty       = slots_empty && (in_flight_q == '0) && !beat_valid_q && !snapshot_q;

endmodule
