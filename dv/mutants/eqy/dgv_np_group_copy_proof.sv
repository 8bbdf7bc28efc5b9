// =============================================================================
// dgv_np_group_copy_proof.sv
// Border copy reads of the lane group against row 75
// =============================================================================

module dgv_np_group_copy_proof
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Group ports, free but for the rules below
    input logic        [GroupIndexWidth-1:0]                              group_index,
    input np_control_t                                                    control,
    input logic        [  CostWordWidth-1:0]                              cost_word,
    input logic        [   AxiDataWidth-1:0]                              import_data,
    input logic        [    GroupRows/2+1:0][SlopeWidth+DispIdxWidth-1:0] terms,
    input logic        [                1:0][               MsgWidth-1:0] horiz_value,
    input logic        [                1:0][              NormWidth-1:0] horiz_norm,
    input np_edge_t                                                       north_in,
    input np_edge_t                                                       south_in,

    // Copy address watched by the proof, held for the whole trace
    input logic [DispIdxWidth-1:0] watch
);

  dgv_np_group u_group (
      .clk              (clk),
      .rst_n            (rst_n),
      .group_index      (group_index),
      .control          (control),
      .cost_word        (cost_word),
      .import_data      (import_data),
      .terms            (terms),
      .horiz_value      (horiz_value),
      .horiz_norm       (horiz_norm),
      .result_norm_valid(),
      .sender_msg       (),
      .sender_norm      (),
      .drain_norm       (),
      .exit_word        (),
      .idle             (),
      .north_in         (north_in),
      .south_in         (south_in),
      .north_out        (),
      .south_out        ()
  );

  // ---------------------------------------------------------------------------
  // Beat stream at the control port
  // ---------------------------------------------------------------------------
  // A zigzag is L first-pass beats over every d in its direction, followed at
  // once by L second-pass beats back over the same d, and the last flag marks
  // the final second-pass beat (specification, sections 2.3, 4.1 and 4.8.1).
  // L runs from MinDisp to MaxDisp (section 2.3). Fields of beats with valid
  // low are free, zigzags may follow one another without a gap, and each
  // zigzag may take its own L, which covers every change of the tile constants
  // (section 4.8.4 changes them only while the group is idle).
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

  logic                         started = 1'b0;
  logic      [DispIdxWidth-1:0] watch_q;
  position_t                    last;
  position_t                    next;
  logic                         zigzag_on;
  logic                         pass_end;

  assign pass_end  = (DispCntWidth'(last.index) == last.range - 1'b1);
  assign zigzag_on = last.valid && !(last.second && pass_end);

  // Expected beat after the last one while a zigzag runs, else the port's own
  always_comb begin
    next = last;
    if (zigzag_on) begin
      next.first  = 1'b0;
      next.second = last.second || pass_end;
      next.index  = pass_end ? '0 : last.index + 1'b1;
    end else begin
      next.valid            = control.beat.valid;
      next.first            = 1'b1;
      next.second           = 1'b0;
      next.first_descending = control.beat.descending;
      next.index            = '0;
      next.range            = control.tile.disp_range;
    end
    if (!rst_n) begin
      next.valid = 1'b0;
    end
  end

  always_comb begin
    // The trace starts in reset, with the watched copy words equal
    if (started) begin
      assume (watch == watch_q);
    end else begin
      assume (!rst_n);
    end

    // Reset clears the valid bits of the chain ahead of the group
    assume (control.beat.valid == next.valid);
    if (next.valid) begin
      assume (next.range >= DispCntWidth'(MinDisp));
      assume (next.range <= DispCntWidth'(MaxDisp));
      assume (control.beat.first == next.first);
      assume (control.beat.second == next.second);
      assume (control.beat.descending == (next.first_descending ^ next.second));
      assume (control.beat.d == position_d(next));
      assume (control.beat.last == (next.second
          && (DispCntWidth'(next.index) == next.range - 1'b1)));
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
    last    <= next;
  end

  // ---------------------------------------------------------------------------
  // The same beats at the group's stages
  // ---------------------------------------------------------------------------
  // Entry s holds the port beat of s cycles ago: 1 is stage 2, 4 the presented
  // beat and 7 the write-back beat. Each is checked against the group's own.
  localparam int Depth = 4 + PeMsgLatency;

  position_t [Depth:1] line;
  np_beat_t  [Depth:1] group_beat;

  always_ff @(posedge clk) begin
    line[1] <= next;
    for (int s = 2; s <= Depth; s++) begin
      line[s] <= line[s-1];
    end
    if (!rst_n) begin
      for (int s = 1; s <= Depth; s++) begin
        line[s].valid <= 1'b0;
      end
    end
  end

  always_comb begin
    group_beat[1] = u_group.beat_s2;
    group_beat[2] = u_group.beat_s3;
    group_beat[3] = u_group.beat_s4;
    group_beat[4] = u_group.beat_out;
    for (int k = 1; k <= PeMsgLatency; k++) begin
      group_beat[4+k] = u_group.write_line[k];
    end
  end

  always_comb begin
    if (started) begin
      assert (!last.valid || (DispCntWidth'(last.index) < last.range));
      assert (!last.valid || (last.range >= DispCntWidth'(MinDisp)));
      for (int s = 1; s <= Depth; s++) begin
        assert (group_beat[s].valid == line[s].valid);
        if (line[s].valid) begin
          assert (group_beat[s].first == line[s].first);
          assert (group_beat[s].second == line[s].second);
          assert (group_beat[s].d == position_d(line[s]));
          assert (DispCntWidth'(line[s].index) < line[s].range);
          assert (line[s].range >= DispCntWidth'(MinDisp));
        end
      end

      // The lanes count the beats of each pass from its first beat
      if (line[4].valid && !line[4].first) begin
        assert (line[5].valid);
        assert (u_group.u_lanes.port_second_q == line[5].second);
        assert (u_group.u_lanes.port_index_q == line[5].index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copy word at the watched address: original against row 75
  // ---------------------------------------------------------------------------
  // Row 75 also writes the south copy in every cycle whose write-back beat has
  // valid and second low. The two copies start equal and take the same data,
  // so the mutant's word differs from the original's only after such an extra
  // write, until the next write of a first-pass beat.
  logic extra_write;
  logic differs = 1'b0;

  assign extra_write = !u_group.beat_write.valid && !u_group.beat_write.second;

  always_ff @(posedge clk) begin
    if (extra_write && (u_group.beat_write.d == watch)) begin
      differs <= 1'b1;
    end else if (u_group.copy_write && (u_group.beat_write.d == watch)) begin
      differs <= 1'b0;
    end
  end

  // Once the write-back beat has passed the watched address in a first pass,
  // or is in a second pass, the word has been rewritten
  logic      written;
  position_t at_write;

  assign at_write = line[Depth];

  always_comb begin
    logic in_range;
    logic passed;
    in_range = (DispCntWidth'(watch) < at_write.range);
    passed = at_write.first_descending ?
        (watch > position_d(at_write)) : (watch < position_d(at_write));
    written = at_write.valid && in_range && (at_write.second || passed);
  end

  always_comb begin
    if (started && written) begin
      assert (!differs);
    end
  end

  // Every second-pass beat at stage 4 takes the word that its own read
  // returned, so a word read earlier reaches only beats with valid low
  logic                    read_q = 1'b0;
  logic [DispIdxWidth-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    read_q      <= u_group.copy_read;
    read_addr_q <= u_group.copy_addr;
  end

  always_comb begin
    if (started && u_group.beat_s4.valid && u_group.beat_s4.second) begin
      assert (read_q && (read_addr_q == u_group.beat_s4.d));
    end
  end

  // A read of a differing word reaches the lane messages two cycles later.
  // It must be a bypass beat, whose message port the PEs ignore, and a reset
  // in between drops the beat.
  logic [2:1] differing_read = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      differing_read <= '0;
    end else begin
      differing_read[1] <= u_group.copy_read && (u_group.copy_addr == watch) && differs;
      differing_read[2] <= differing_read[1];
    end
  end

  always_comb begin
    if (rst_n && differing_read[2]) begin
      assert (u_group.beat_out.valid && u_group.beat_out.second && (u_group.beat_out.d == watch)
              && u_group.u_lanes.port_beat.bypass);
    end
  end

endmodule
