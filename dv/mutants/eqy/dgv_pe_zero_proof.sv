// =============================================================================
// dgv_pe_zero_proof.sv
// PE outputs when second-pass messages of zero edges change
// =============================================================================

module dgv_pe_zero_proof
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane port, shared by both lanes but for the message
    input logic                                   valid,
    input logic                                   first,
    input logic                                   last,
    input logic                                   second,
    input logic                                   descending,
    input logic [DispIdxWidth-1:0]                d,
    input logic [DispCntWidth-1:0]                disp_range,
    input logic [  SlopeWidth-1:0]                slope,
    input logic [  TruncWidth-1:0]                trunc,
    input logic [  RecipWidth-1:0]                recip,
    input logic [   CostWidth-1:0]                cost,
    input logic [    NumEdges-1:0][NormWidth-1:0] norm,
    input logic [    NumEdges-1:0]                edge_zero,
    input logic [    NumEdges-1:0][ MsgWidth-1:0] msg,

    // Message of the second lane, which may differ as described below
    input logic [NumEdges-1:0][MsgWidth-1:0] other_msg
);

  // Lane 0 takes msg and lane 1 other_msg, so both PEs share one beat decode
  logic [1:0][NumEdges-1:0][ MsgWidth-1:0] out_msg;
  logic [1:0][NumEdges-1:0][NormWidth-1:0] out_norm;
  logic [1:0][MsgWidth-1:0]                belief;
  logic                                    out_valid;
  logic                                    out_second;
  logic                                    norm_valid;
  logic                                    belief_valid;

  dgv_np_lanes #(
      .Rows(2)
  ) u_lanes (
      .clk              (clk),
      .rst_n            (rst_n),
      .first_row        ('0),
      .valid            (valid),
      .first            (first),
      .last             (last),
      .second           (second),
      .descending       (descending),
      .d                (d),
      .disp_range       (disp_range),
      .slope            (slope),
      .trunc            (trunc),
      .recip            (recip),
      .lane_valid       ('1),
      .edge_zero        ({edge_zero, edge_zero}),
      .cost             ({cost, cost}),
      .msg              ({other_msg, msg}),
      .norm             ({norm, norm}),
      .out_valid        (out_valid),
      .out_second       (out_second),
      .out_d            (),
      .out_lane_valid   (),
      .out_msg          (out_msg),
      .norm_valid       (norm_valid),
      .out_norm         (out_norm),
      .belief_valid     (belief_valid),
      .belief_first     (),
      .belief_last      (),
      .belief_descending(),
      .belief_d         (),
      .belief           (belief)
  );

  // ---------------------------------------------------------------------------
  // Beat stream at the lane port
  // ---------------------------------------------------------------------------
  // A zigzag is L first-pass beats over every d, followed at once by L
  // second-pass beats back over the same d, with last on the final beat
  // (specification, sections 2.3 and 4.8.1). L runs from MinDisp to MaxDisp
  // and is taken per zigzag. Fields of beats with valid low are free.
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    second;
    logic                    first_descending;
    logic [DispIdxWidth-1:0] index;
    logic [DispCntWidth-1:0] range;
  } position_t;

  function automatic logic [DispIdxWidth-1:0] position_d(input position_t p);
    logic descending;
    descending = p.first_descending ^ p.second;
    return descending ? DispIdxWidth'(p.range - 1'b1 - DispCntWidth'(p.index)) : p.index;
  endfunction

  logic      started = 1'b0;
  position_t last_position;
  position_t next;
  logic      zigzag_on;
  logic      pass_end;

  assign pass_end  = (DispCntWidth'(last_position.index) == last_position.range - 1'b1);
  assign zigzag_on = last_position.valid && !(last_position.second && pass_end);

  always_comb begin
    next = last_position;
    if (zigzag_on) begin
      next.first  = 1'b0;
      next.second = last_position.second || pass_end;
      next.index  = pass_end ? '0 : last_position.index + 1'b1;
    end else begin
      next.valid            = valid;
      next.first            = 1'b1;
      next.second           = 1'b0;
      next.first_descending = descending;
      next.index            = '0;
      next.range            = disp_range;
    end
    if (!rst_n) begin
      next.valid = 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    // A beat that a reset stops may still be presented in the reset's first
    // cycle, so the port is free in reset
    if (rst_n) begin
      assume (valid == next.valid);
    end
    if (rst_n && next.valid) begin
      assume (next.range >= DispCntWidth'(MinDisp));
      assume (next.range <= DispCntWidth'(MaxDisp));
      assume (first == next.first);
      assume (second == next.second);
      assume (descending == (next.first_descending ^ next.second));
      assume (d == position_d(next));
      assume (last == (next.second && (DispCntWidth'(next.index) == next.range - 1'b1)));
    end
  end

  always_ff @(posedge clk) begin
    started       <= 1'b1;
    last_position <= next;
  end

  // ---------------------------------------------------------------------------
  // Zero mask of each beat, and where the messages may differ
  // ---------------------------------------------------------------------------
  // The PE takes the zero mask with a zigzag's first beat. The messages may
  // differ on an edge of that mask in a second-pass beat, and on any edge in
  // a cycle without a valid beat.
  localparam int Depth = 4;

  logic      [NumEdges-1:0]               zero_now;
  logic      [NumEdges-1:0]               allowed;
  logic      [     Depth:1][NumEdges-1:0] zero_line;
  logic      [     Depth:1]               first_line;
  position_t [     Depth:1]               line;

  assign zero_now = (valid && first) ? edge_zero : zero_line[1];

  always_comb begin
    if (!valid || !rst_n) begin
      allowed = '1;
    end else if (second) begin
      allowed = zero_now;
    end else begin
      allowed = '0;
    end
    for (int j = 0; j < NumEdges; j++) begin
      if (msg[j] != other_msg[j]) begin
        assume (allowed[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    zero_line[1]  <= zero_now;
    first_line[1] <= valid && first;
    line[1]       <= next;
    for (int s = 2; s <= Depth; s++) begin
      zero_line[s]  <= zero_line[s-1];
      first_line[s] <= first_line[s-1];
      line[s]       <= line[s-1];
    end
    if (!rst_n) begin
      for (int s = 1; s <= Depth; s++) begin
        line[s].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edges that may differ at each stage
  // ---------------------------------------------------------------------------
  // Stage s holds the beat of line[s]: the incoming messages at 1, h and the
  // total at 2, the recursion and output registers at 3 and the sums at 4.
  logic [NumEdges-1:0] inc_may;
  logic [NumEdges-1:0] h_may;
  logic                total_may;
  logic [NumEdges-1:0] loop_may;
  logic [NumEdges-1:0] out_may;
  logic [NumEdges-1:0] sum_may;
  logic [NumEdges-1:0] entered;

  assign entered = u_lanes.g_lane[0].u_pe.loop_bypass ? '0 : h_may;

  always_ff @(posedge clk) begin
    inc_may   <= allowed;
    h_may     <= u_lanes.beat_line[1].second ? inc_may : {NumEdges{|inc_may}};
    total_may <= |inc_may;
    if (u_lanes.g_lane[0].u_pe.loop_valid) begin
      loop_may <= (u_lanes.g_lane[0].u_pe.loop_start ? '0 : loop_may) | entered;
    end
    out_may <= entered | (u_lanes.g_lane[0].u_pe.loop_start ? '0 : loop_may);
    if (u_lanes.g_lane[0].u_pe.sum_valid) begin
      sum_may <= (u_lanes.g_lane[0].u_pe.sum_start ? '0 : sum_may) | out_may;
    end
  end

  // ---------------------------------------------------------------------------
  // Initial state
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!started) begin
      assume (u_lanes.g_lane[0].u_pe.loop_valid == u_lanes.g_lane[1].u_pe.loop_valid);
      assume (u_lanes.g_lane[0].u_pe.sum_valid == u_lanes.g_lane[1].u_pe.sum_valid);
      assume (u_lanes.g_lane[0].u_pe.sum_last == u_lanes.g_lane[1].u_pe.sum_last);
      assume (u_lanes.g_lane[0].u_pe.product_load == u_lanes.g_lane[1].u_pe.product_load);
      assume (u_lanes.g_lane[0].u_pe.loop_second == u_lanes.g_lane[1].u_pe.loop_second);
      assume (u_lanes.g_lane[0].u_pe.loop_start == u_lanes.g_lane[1].u_pe.loop_start);
      assume (u_lanes.g_lane[0].u_pe.loop_bypass == u_lanes.g_lane[1].u_pe.loop_bypass);
      assume (u_lanes.g_lane[0].u_pe.loop_last == u_lanes.g_lane[1].u_pe.loop_last);
      assume (u_lanes.g_lane[0].u_pe.sum_start == u_lanes.g_lane[1].u_pe.sum_start);
      assume (u_lanes.g_lane[0].u_pe.slope_q == u_lanes.g_lane[1].u_pe.slope_q);
      assume (u_lanes.g_lane[0].u_pe.trunc_q == u_lanes.g_lane[1].u_pe.trunc_q);
      assume (u_lanes.g_lane[0].u_pe.recip_q == u_lanes.g_lane[1].u_pe.recip_q);
      assume (u_lanes.g_lane[0].u_pe.zero_q == u_lanes.g_lane[1].u_pe.zero_q);
      assume (zero_line[1] == u_lanes.g_lane[0].u_pe.zero_q);
      assume (first_line == '0);
      for (int s = 2; s <= Depth; s++) begin
        assume (zero_line[s] == zero_line[1]);
      end
      assume (u_lanes.g_lane[0].u_pe.cost_q == u_lanes.g_lane[1].u_pe.cost_q);
      assume (u_lanes.g_lane[0].u_pe.total_q == u_lanes.g_lane[1].u_pe.total_q);
      for (int j = 0; j < NumEdges; j++) begin
        assume (u_lanes.g_lane[0].u_pe.norm_q[j] == u_lanes.g_lane[1].u_pe.norm_q[j]);
        assume (u_lanes.g_lane[0].u_pe.inc_q[j] == u_lanes.g_lane[1].u_pe.inc_q[j]);
        assume (u_lanes.g_lane[0].u_pe.h_q[j] == u_lanes.g_lane[1].u_pe.h_q[j]);
        assume (u_lanes.g_lane[0].u_pe.loop_q[j] == u_lanes.g_lane[1].u_pe.loop_q[j]);
        assume (u_lanes.g_lane[0].u_pe.thr_q[j] == u_lanes.g_lane[1].u_pe.thr_q[j]);
        assume (u_lanes.g_lane[0].u_pe.out_q[j] == u_lanes.g_lane[1].u_pe.out_q[j]);
        assume (u_lanes.g_lane[0].u_pe.sum_q[j] == u_lanes.g_lane[1].u_pe.sum_q[j]);
        for (int i = 0; i < PeBypassBeats; i++) begin
          assume (u_lanes.g_lane[0].u_pe.lifo[i][j] == u_lanes.g_lane[1].u_pe.lifo[i][j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream and stage helpers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started) begin
      assert (!last_position.valid || (DispCntWidth'(last_position.index) < last_position.range));
      assert (!last_position.valid || (last_position.range >= DispCntWidth'(MinDisp)));
      assert (zero_line[1] == u_lanes.g_lane[0].u_pe.zero_q);
      for (int s = 1; s <= Depth; s++) begin
        assert (u_lanes.valid_line[s] == line[s].valid);
        if (line[s].valid) begin
          assert (first_line[s] == line[s].first);
          assert (u_lanes.beat_line[s].first == line[s].first);
          assert (u_lanes.beat_line[s].second == line[s].second);
          assert (u_lanes.beat_line[s].start == (line[s].first || (line[s].second
              && (line[s].index == '0))));
          assert (DispCntWidth'(line[s].index) < line[s].range);
          assert (line[s].range >= DispCntWidth'(MinDisp));
        end
      end
      for (int s = 1; s < Depth; s++) begin
        if (line[s].valid && !line[s].first) begin
          assert (line[s+1].valid);
        end
        if (!first_line[s]) begin
          assert (zero_line[s] == zero_line[s+1]);
        end
      end
      if (line[1].valid) begin
        assert (u_lanes.port_second_q == line[1].second);
        assert (u_lanes.port_index_q == line[1].index);
        assert (inc_may == (inc_may & (line[1].second ? zero_line[1] : '0)));
      end
      if (line[2].valid) begin
        assert (h_may == (h_may & (line[2].second ? zero_line[2] : '0)));
      end
      if (line[3].valid) begin
        assert (loop_may == (loop_may & (line[3].second ? zero_line[3] : '0)));
        assert (out_may == (out_may & (line[3].second ? zero_line[3] : '0)));
      end
      if (line[4].valid && line[4].second) begin
        assert (sum_may == (sum_may & zero_line[4]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State and outputs
  // ---------------------------------------------------------------------------
  // Every register that outlives a zigzag stays equal, and each stage register
  // differs only on the edges allowed above. The norm products are cut by the
  // setup: they are loaded from the sums and the reciprocal alone, so the sums
  // are compared where they are loaded.
  always_comb begin
    if (started) begin
      assert (u_lanes.g_lane[0].u_pe.loop_valid == u_lanes.g_lane[1].u_pe.loop_valid);
      assert (u_lanes.g_lane[0].u_pe.sum_valid == u_lanes.g_lane[1].u_pe.sum_valid);
      assert (u_lanes.g_lane[0].u_pe.sum_last == u_lanes.g_lane[1].u_pe.sum_last);
      assert (u_lanes.g_lane[0].u_pe.product_load == u_lanes.g_lane[1].u_pe.product_load);
      assert (u_lanes.g_lane[0].u_pe.loop_second == u_lanes.g_lane[1].u_pe.loop_second);
      assert (u_lanes.g_lane[0].u_pe.loop_start == u_lanes.g_lane[1].u_pe.loop_start);
      assert (u_lanes.g_lane[0].u_pe.loop_bypass == u_lanes.g_lane[1].u_pe.loop_bypass);
      assert (u_lanes.g_lane[0].u_pe.loop_last == u_lanes.g_lane[1].u_pe.loop_last);
      assert (u_lanes.g_lane[0].u_pe.sum_start == u_lanes.g_lane[1].u_pe.sum_start);
      assert (u_lanes.g_lane[0].u_pe.slope_q == u_lanes.g_lane[1].u_pe.slope_q);
      assert (u_lanes.g_lane[0].u_pe.trunc_q == u_lanes.g_lane[1].u_pe.trunc_q);
      assert (u_lanes.g_lane[0].u_pe.recip_q == u_lanes.g_lane[1].u_pe.recip_q);
      assert (u_lanes.g_lane[0].u_pe.zero_q == u_lanes.g_lane[1].u_pe.zero_q);
      assert (u_lanes.g_lane[0].u_pe.cost_q == u_lanes.g_lane[1].u_pe.cost_q);
      if (!total_may) begin
        assert (u_lanes.g_lane[0].u_pe.total_q == u_lanes.g_lane[1].u_pe.total_q);
      end
      for (int j = 0; j < NumEdges; j++) begin
        assert (u_lanes.g_lane[0].u_pe.norm_q[j] == u_lanes.g_lane[1].u_pe.norm_q[j]);
        assert (u_lanes.g_lane[0].u_pe.thr_q[j] == u_lanes.g_lane[1].u_pe.thr_q[j]);
        for (int i = 0; i < PeBypassBeats; i++) begin
          assert (u_lanes.g_lane[0].u_pe.lifo[i][j] == u_lanes.g_lane[1].u_pe.lifo[i][j]);
        end
        if (!inc_may[j]) begin
          assert (u_lanes.g_lane[0].u_pe.inc_q[j] == u_lanes.g_lane[1].u_pe.inc_q[j]);
        end
        if (!h_may[j]) begin
          assert (u_lanes.g_lane[0].u_pe.h_q[j] == u_lanes.g_lane[1].u_pe.h_q[j]);
        end
        if (!loop_may[j]) begin
          assert (u_lanes.g_lane[0].u_pe.loop_q[j] == u_lanes.g_lane[1].u_pe.loop_q[j]);
        end
        if (!out_may[j]) begin
          assert (u_lanes.g_lane[0].u_pe.out_q[j] == u_lanes.g_lane[1].u_pe.out_q[j]);
        end
        if (!sum_may[j]) begin
          assert (u_lanes.g_lane[0].u_pe.sum_q[j] == u_lanes.g_lane[1].u_pe.sum_q[j]);
        end

        // Messages of valid beats, and the sums that the norms are formed from
        if (out_valid && !(out_second && zero_line[3][j])) begin
          assert (out_msg[0][j] == out_msg[1][j]);
        end
        if (u_lanes.g_lane[0].u_pe.product_load && !zero_line[4][j]) begin
          assert (u_lanes.g_lane[0].u_pe.sum_q[j] == u_lanes.g_lane[1].u_pe.sum_q[j]);
        end
      end
      if (belief_valid) begin
        assert (belief[0] == belief[1]);
      end
    end
  end

  // The norms leave the PE in the cycle after the products are loaded
  logic unused_norm;

  assign unused_norm = ^{out_norm, norm_valid};

endmodule
