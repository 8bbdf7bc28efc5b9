// =============================================================================
// dgv_np_group_zero_proof.sv
// Zero-edge values of the lane group against row 81
// =============================================================================

module dgv_np_group_zero_proof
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
    input np_edge_t                                                       south_in
);

  localparam int Rows = GroupRows;
  localparam int Pairs = Rows / 2;
  localparam int PairsPerChunk = NormChunkWidth / NormPairWidth;
  localparam int Chunks = Pairs / PairsPerChunk;
  localparam int ChunkRows = Rows / Chunks;
  localparam int RingDiags = 2 ** DiagWidth;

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
  // low are free, and zigzags may follow one another without a gap.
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

  logic                                 started = 1'b0;
  position_t                            last;
  position_t                            next;
  logic                                 zigzag_on;
  logic                                 pass_end;
  np_group_tile_t                       tile_q;
  logic           [GroupIndexWidth-1:0] index_q;

  assign pass_end  = (DispCntWidth'(last.index) == last.range - 1'b1);
  assign zigzag_on = last.valid && !(last.second && pass_end);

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
    // The trace starts in reset
    if (!started) begin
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

    // The index is a constant, and the tile constants change only while the
    // group is idle (sections 4.8 and 4.8.4)
    if (started) begin
      assume (group_index == index_q);
    end
    if (started && !(u_group.idle && !control.beat.valid && !u_group.beat_s2.valid)) begin
      assume (control.tile == tile_q);
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    last    <= next;
    tile_q  <= control.tile;
    index_q <= group_index;
  end

  // ---------------------------------------------------------------------------
  // The same beats at the group's stages
  // ---------------------------------------------------------------------------
  // Entry s holds the port beat of s cycles ago: 1 is stage 2, 4 the presented
  // beat and 7 the write-back beat. Each is checked against the group's own.
  // The line runs on for the beats that fill a record beat up to its east
  // write, two cycles after the write-back of its last value.
  localparam int Depth = 4 + PeMsgLatency;
  localparam int LineDepth = Depth + RecordValues + 2;

  position_t [LineDepth:1] line;
  np_beat_t  [    Depth:1] group_beat;

  // Position of the beat before a valid beat that is not a zigzag's first
  function automatic position_t position_before(input position_t p);
    position_before = p;
    position_before.first = 1'b0;
    if (p.index != '0) begin
      position_before.index = p.index - 1'b1;
    end else begin
      position_before.second = 1'b0;
      position_before.index  = DispIdxWidth'(p.range - 1'b1);
    end
    position_before.first = !position_before.second && (position_before.index == '0);
  endfunction

  always_ff @(posedge clk) begin
    line[1] <= next;
    for (int s = 2; s <= LineDepth; s++) begin
      line[s] <= line[s-1];
    end
    if (!rst_n) begin
      for (int s = 1; s <= LineDepth; s++) begin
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
          assert (group_beat[s].descending == (line[s].first_descending ^ line[s].second));
          assert (group_beat[s].d == position_d(line[s]));
          assert (group_beat[s].last == (line[s].second
              && (DispCntWidth'(line[s].index) == line[s].range - 1'b1)));
          assert (DispCntWidth'(line[s].index) < line[s].range);
          assert (line[s].range >= DispCntWidth'(MinDisp));
        end
      end
      assert (last == line[1]);
      assert (u_group.tile == tile_q);
      if (u_group.beat_s4.valid && !u_group.beat_s4.first) begin
        assert (u_group.zig_s4 == u_group.zig_out);
      end
      for (int s = 1; s < LineDepth; s++) begin
        if (line[s].valid && !line[s].first) begin
          assert (line[s+1] == position_before(line[s]));
        end
      end
      for (int s = 1; s <= Depth + 2; s++) begin
        if (line[s].valid) begin
          assert (line[s].range == u_group.tile.disp_range);
        end
      end
      for (int s = Depth + 1; s <= LineDepth; s++) begin
        if (line[s].valid) begin
          assert (DispCntWidth'(line[s].index) < line[s].range);
          assert (line[s].first == (!line[s].second && (line[s].index == '0)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edges of each lane that the zigzag marks zero
  // ---------------------------------------------------------------------------
  // Side bit 0 is the west edge and bit 1 the east edge of a lane
  typedef logic [Rows-1:0][1:0] lane_sides_t;

  function automatic lane_sides_t zero_sides(input logic [Rows-1:0][NumEdges-1:0] zero);
    for (int r = 0; r < Rows; r++) begin
      zero_sides[r][SideWest] = zero[r][EdgeWest];
      zero_sides[r][SideEast] = zero[r][EdgeEast];
    end
  endfunction

  // Lanes whose node has a neighbour inside the tile on each side
  function automatic lane_sides_t inner_sides(input np_group_zig_t zig, input np_group_tile_t tile);
    for (int r = 0; r < Rows; r++) begin
      logic odd;
      odd = r[0] ^ tile.parity;
      inner_sides[r][SideWest] = zig.col_ok[odd] && zig.west_in[odd];
      inner_sides[r][SideEast] = zig.col_ok[odd] && zig.east_in[odd];
    end
  endfunction

  // The PEs take the zero mask with the first beat of a zigzag, and the mask
  // of each later stage is kept beside it
  localparam int MaskDepth = PeNormLatency;

  lane_sides_t               zero_taken;
  lane_sides_t               zero_port;
  lane_sides_t [MaskDepth:1] zero_line;
  lane_sides_t [MaskDepth:1] across_line;
  logic                      port_first;

  assign port_first = u_group.beat_out.valid && u_group.beat_out.first;
  assign zero_port  = u_group.u_lanes.port_first ? zero_sides(u_group.edge_zero) : zero_taken;

  always_ff @(posedge clk) begin
    zero_taken     <= zero_port;
    zero_line[1]   <= zero_port;
    across_line[1] <= inner_sides(u_group.zig_out, u_group.tile);
    for (int s = 2; s <= MaskDepth; s++) begin
      zero_line[s]   <= zero_line[s-1];
      across_line[s] <= across_line[s-1];
    end
  end

  // The zero mask is the zigzag's edges that leave the tile on a side that
  // carries zero
  always_comb begin
    if (started && u_group.beat_out.valid) begin
      assert (zero_port == zero_sides(u_group.edge_zero));
      for (int r = 0; r < Rows; r++) begin
        logic odd;
        odd = r[0] ^ u_group.tile.parity;
        assert (zero_port[r][SideWest] == (!u_group.zig_out.west_in[odd]
            && (u_group.tile.side[EdgeWest] == SideZero)));
        assert (zero_port[r][SideEast] == (!u_group.zig_out.east_in[odd]
            && (u_group.tile.side[EdgeEast] == SideZero)));
      end
    end
    if (started) begin
      assert (u_group.beat_write.valid == u_group.u_lanes.out_valid);
      for (int s = 1; s <= MaskDepth; s++) begin
        if (u_group.u_lanes.valid_line[s]) begin
          assert (across_line[s] == (across_line[s] & ~zero_line[s]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane messages that row 81 changes
  // ---------------------------------------------------------------------------
  // Row 81 sets the second-pass outer values of the west and east edges to
  // ones. A lane presents them where its node is in the tile, the edge leaves
  // it and the side carries zero, so that the banks keep no border slot. The
  // PEs of dgv_pe_zero_proof.sv may then differ on exactly the edges of the
  // zero mask, or in a cycle without a valid beat.
  lane_sides_t changed;

  always_ff @(posedge clk) begin
    for (int r = 0; r < Rows; r++) begin
      logic odd;
      logic lane_on;
      odd = r[0] ^ u_group.tile.parity;
      lane_on = u_group.zig_s4.col_ok[odd]
          && ((RowWidth + 1)'(int'(u_group.first_row) + r) < u_group.tile.rows);
      changed[r][SideWest] <= u_group.beat_s4.second && lane_on && !u_group.zig_s4.west_in[odd]
          && (u_group.tile.side[EdgeWest] == SideZero);
      changed[r][SideEast] <= u_group.beat_s4.second && lane_on && !u_group.zig_s4.east_in[odd]
          && (u_group.tile.side[EdgeEast] == SideZero);
    end
  end

  always_comb begin
    if (started && u_group.beat_out.valid) begin
      assert (changed == (changed & (u_group.beat_out.second ? zero_port : '0)));
    end
  end

  // PE outputs that may differ: write-back messages and norms
  lane_sides_t message_may;
  lane_sides_t norm_may;

  assign message_may = u_group.beat_write.valid ?
      (u_group.beat_write.second ? zero_line[PeMsgLatency] : '0) : '1;
  assign norm_may = zero_line[PeNormLatency];

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  // A distributed zigzag writes a lane's west output into the east slot of
  // the word west of its node and its east output into the west slot of the
  // word east of it. A centralized zigzag writes each output into its own slot.
  // The masks and zig_write are loaded before the first write-back, so the
  // zigzag fields of each write-back beat are kept beside it.
  np_group_zig_t [PeMsgLatency:1] zig_line;
  np_group_zig_t                  mask_zig;

  always_ff @(posedge clk) begin
    zig_line[1] <= u_group.zig_out;
    for (int s = 2; s <= PeMsgLatency; s++) begin
      zig_line[s] <= zig_line[s-1];
    end
    if (u_group.u_msgmem.first_line[PeMsgLatency-2]) begin
      mask_zig <= u_group.zig_out;
    end
  end

  // Sides whose border slots the banks keep
  function automatic logic [1:0] kept_sides(input np_group_tile_t tile);
    kept_sides[SideWest] = (tile.side[EdgeWest] != SideZero);
    kept_sides[SideEast] = (tile.side[EdgeEast] != SideZero);
  endfunction

  always_comb begin
    if (started) begin
      for (int s = 1; s <= PeMsgLatency; s++) begin
        if (u_group.write_line[s].valid) begin
          for (int r = 0; r < Rows; r++) begin
            logic odd;
            odd = r[0] ^ u_group.tile.parity;
            assert (zero_line[s][r][SideWest] == (!zig_line[s].west_in[odd] && !kept_sides(
                u_group.tile
            ) [SideWest]));
            assert (zero_line[s][r][SideEast] == (!zig_line[s].east_in[odd] && !kept_sides(
                u_group.tile
            ) [SideEast]));
          end
        end
      end
      if (u_group.beat_write.valid) begin
        assert (u_group.zig_write == zig_line[PeMsgLatency]);
        assert (mask_zig == u_group.zig_write);
      end
      for (int b = 0; b < 2 * Rows; b++) begin
        logic odd;
        logic [1:0] kept;
        odd  = (b / 2) % 2 == 1 ? !u_group.tile.parity : u_group.tile.parity;
        kept = kept_sides(u_group.tile);
        if (u_group.beat_write.valid && u_group.u_msgmem.bank_write_mask[b][EdgeEast]) begin
          assert (mask_zig.centralized ? (mask_zig.east_in[odd] || kept[SideEast])
              : (mask_zig.west_in[odd] || kept[SideWest]));
        end
        if (u_group.beat_write.valid && u_group.u_msgmem.bank_write_mask[b][EdgeWest]) begin
          assert (mask_zig.centralized ? (mask_zig.west_in[odd] || kept[SideWest])
              : (mask_zig.east_in[odd] || kept[SideEast]));
        end
        if (u_group.u_msgmem.bank_write_en[b]) begin
          if (u_group.u_msgmem.bank_write_mask[b][EdgeEast]) begin
            assert (!message_may[b/2][u_group.zig_write.centralized?SideEast : SideWest]);
          end
          if (u_group.u_msgmem.bank_write_mask[b][EdgeWest]) begin
            assert (!message_may[b/2][u_group.zig_write.centralized?SideWest : SideEast]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Norm sources: the rule of the planner
  // ---------------------------------------------------------------------------
  // The records below follow the group's capture, ring writes and prefetch
  // reads, with per lane the sides on which the node that formed the norms had
  // a neighbour in the tile (across), and the norms that row 81 may change
  // (changed). dgv_np_array_checker asserts the same rule as a_norm_source.
  typedef struct packed {
    lane_sides_t across;
    lane_sides_t changed;
  } record_t;

  record_t                             held;
  record_t                             fetched;
  record_t [   Chunks-1:0]             prefetched;
  record_t [RingDiags-1:0][Chunks-1:0] ring;

  always_ff @(posedge clk) begin
    if (u_group.norm_valid) begin
      held.across  <= across_line[PeNormLatency];
      held.changed <= norm_may;
    end
    if (u_group.u_norm.writing) begin
      ring[u_group.u_norm.write_diag][u_group.u_norm.write_chunk] <= held;
    end
    if (u_group.u_norm.reading) begin
      fetched <= ring[u_group.u_norm.plan_diag][u_group.u_norm.read_chunk];
    end
    if (u_group.u_norm.arrived) begin
      prefetched[u_group.u_norm.arrived_chunk] <= fetched;
    end
    if (!rst_n) begin
      held.across    <= '0;
      fetched.across <= '0;
      for (int k = 0; k < Chunks; k++) begin
        prefetched[k].across <= '0;
        for (int e = 0; e < RingDiags; e++) begin
          ring[e][k].across <= '0;
        end
      end
    end
  end

  // The rule: a lane edge that takes its norm from the capture register or
  // the ring takes it from a node that had that edge inside the tile
  always_comb begin
    np_group_zig_t zig;
    zig = u_group.zig_out;
    if (started && port_first) begin
      for (int r = 0; r < Rows; r++) begin
        logic odd;
        logic reads;
        odd = r[0] ^ u_group.tile.parity;
        reads = zig.col_ok[odd] && !zig.first_level
            && ((RowWidth + 1)'(int'(u_group.first_row) + r) < u_group.tile.rows);
        if (reads && zig.east_in[odd]) begin
          assume (held.across[r][SideWest]);
        end
        if (reads && zig.west_in[odd]) begin
          assume (zig.norm_bypass ? held.across[r][SideEast]
              : prefetched[r/ChunkRows].across[r][SideEast]);
        end
      end
    end
  end

  // Records hold changed norms only for edges without a neighbour inside
  always_comb begin
    if (started) begin
      if (u_group.norm_valid) begin
        assert (u_group.u_lanes.valid_line[PeNormLatency]);
      end
      assert ((held.across & held.changed) == '0);
      assert ((fetched.across & fetched.changed) == '0);
      for (int k = 0; k < Chunks; k++) begin
        assert ((prefetched[k].across & prefetched[k].changed) == '0);
        for (int e = 0; e < RingDiags; e++) begin
          assert ((ring[e][k].across & ring[e][k].changed) == '0);
        end
      end
    end
  end

  // No PE takes a changed norm
  always_comb begin
    if (started && port_first) begin
      for (int r = 0; r < Rows; r++) begin
        if (u_group.u_norm.source[r][EdgeEast].captured) begin
          assert (!held.changed[r][SideWest]);
        end
        if (u_group.u_norm.source[r][EdgeWest].captured) begin
          assert (!held.changed[r][SideEast]);
        end
        if (u_group.u_norm.source[r][EdgeWest].prefetched) begin
          assert (!prefetched[r/ChunkRows].changed[r][SideEast]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // West and east records
  // ---------------------------------------------------------------------------
  // The core captures every second-pass write-back beat, writes a record beat
  // at the end of each group of eight values in the pass direction, west at
  // once and east a cycle later, and exports only a side that does not carry
  // zero (dgv_np_vimp, side_exports of dgv_pkg). dgv_np_array_checker asserts
  // the same rules as a_record_control.
  logic                                  group_end;
  logic                                  end_q;
  logic [DispIdxWidth-1:RecordLaneWidth] end_beat;

  assign group_end = u_group.beat_write.valid && u_group.beat_write.second
      && (u_group.beat_write.descending ? (u_group.beat_write.d[RecordLaneWidth-1:0] == '0)
          : ((u_group.beat_write.d[RecordLaneWidth-1:0] == '1)
             || (DispCntWidth'(u_group.beat_write.d) == u_group.tile.disp_range - 1'b1)));

  always_ff @(posedge clk) begin
    end_q    <= group_end;
    end_beat <= u_group.beat_write.d[DispIdxWidth-1:RecordLaneWidth];
  end

  always_comb begin
    if (started) begin
      assume (u_group.record.capture_beat == (u_group.beat_write.valid
          && u_group.beat_write.second));
      if (u_group.record.write_west) begin
        assume (group_end && (u_group.tile.side[EdgeWest] != SideZero));
        assume (u_group.record.write_addr[ValueBeatWidth-1:0]
            == u_group.beat_write.d[DispIdxWidth-1:RecordLaneWidth]);
      end
      if (u_group.record.write_east) begin
        assume (end_q && (u_group.tile.side[EdgeEast] != SideZero));
        assume (u_group.record.write_addr[ValueBeatWidth-1:0] == end_beat);
      end
      if (u_group.norm_valid) begin
        for (int s = 0; s < 2; s++) begin
          if (u_group.record.norm_sends[s]) begin
            assume (u_group.tile.side[(s==SideWest)?EdgeWest : EdgeEast] != SideZero);
          end
        end
      end
    end
  end

  // Sender norms
  always_comb begin
    if (started && u_group.norm_valid) begin
      for (int s = 0; s < 2; s++) begin
        if (u_group.record.norm_sends[s]) begin
          for (int m = 0; m < Pairs; m++) begin
            assert (!norm_may[2*m+int'(u_group.record.norm_row_bit[s])][s]);
          end
        end
      end
    end
  end

  // Gathered values: a record beat written to a RAM holds no changed value at
  // a d below L. Values at d of L and above are replaced by the core.
  logic [1:0][Pairs-1:0]                   value_may;
  logic [1:0][Pairs-1:0][RecordValues-1:0] gather_may;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int m = 0; m < Pairs; m++) begin
        value_may[s][m] <= message_may[2*m+int'(u_group.u_records.row_bit_q[s])][s];
        if (u_group.u_records.beat_q) begin
          gather_may[s][m][u_group.u_records.lane_q] <= value_may[s][m];
        end
      end
    end
  end

  always_comb begin
    if (started) begin
      for (int m = 0; m < Pairs; m++) begin
        if (u_group.u_records.pair_write_en[m]
            && (u_group.u_records.group_west || u_group.u_records.group_east)) begin
          for (int lane = 0; lane < RecordValues; lane++) begin
            logic                    may;
            logic [DispIdxWidth-1:0] d;
            d = {u_group.u_records.group_write_addr[ValueBeatWidth-1:0], RecordLaneWidth'(lane)};
            if (u_group.u_records.group_west) begin
              may = (RecordLaneWidth'(lane) == u_group.u_records.lane_q) ? value_may[SideWest][m]
                  : gather_may[SideWest][m][lane];
            end else begin
              may = gather_may[SideEast][m][lane];
            end
            if (DispCntWidth'(d) < u_group.tile.disp_range) begin
              assert (!may);
            end
          end
        end
      end
    end
  end

endmodule
