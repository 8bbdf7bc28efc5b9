// =============================================================================
// dgv_np_group.sv
// Lane group: PEs and storage of consecutive rows
// =============================================================================

module dgv_np_group
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter  int Rows         = GroupRows,
    localparam int Parents      = Rows / 2 + 2,
    localparam int ProductWidth = SlopeWidth + DispIdxWidth
) (
    input logic clk,
    input logic rst_n,

    // Place of the group in the column, tied at the unit
    input logic [GroupIndexWidth-1:0] group_index,

    // Streams of the chain
    input np_control_t                                       control,
    input logic        [CostWordWidth-1:0]                   cost_word,
    input logic        [ AxiDataWidth-1:0]                   import_data,
    input logic        [      Parents-1:0][ProductWidth-1:0] terms,
    input logic        [              1:0][    MsgWidth-1:0] horiz_value,
    input logic        [              1:0][   NormWidth-1:0] horiz_norm,

    // Results, from the exit registers
    output logic                                result_norm_valid,
    output logic [          1:0][ MsgWidth-1:0] sender_msg,
    output logic [          1:0][NormWidth-1:0] sender_norm,
    output logic [NormWidth-1:0]                drain_norm,
    output logic [     Rows-1:0][ MsgWidth-1:0] exit_word,
    output logic                                idle,

    // Groups above and below
    input  np_edge_t north_in,
    input  np_edge_t south_in,
    output np_edge_t north_out,
    output np_edge_t south_out
);

  localparam int Chunks = (Rows / 2) / (NormChunkWidth / NormPairWidth);

  // ---------------------------------------------------------------------------
  // Edge registers
  // ---------------------------------------------------------------------------
  np_control_t                                       control_q;
  logic        [CostWordWidth-1:0]                   cost_word_q;
  logic        [ AxiDataWidth-1:0]                   import_data_q;
  logic        [      Parents-1:0][ProductWidth-1:0] terms_q;
  logic        [              1:0][    MsgWidth-1:0] horiz_value_q;
  logic        [              1:0][   NormWidth-1:0] horiz_norm_q;

  // Only the valid bits of the control word are reset
  always_ff @(posedge clk) begin
    control_q <= control;
    if (!rst_n) begin
      control_q.beat.valid          <= 1'b0;
      control_q.plan_valid          <= 1'b0;
      control_q.launch              <= 1'b0;
      control_q.cost.write          <= 1'b0;
      control_q.cost.fetch_a        <= 1'b0;
      control_q.cost.fetch_b        <= 1'b0;
      control_q.record.import_write <= 1'b0;
      control_q.record.import_norm  <= 1'b0;
      control_q.record.write_west   <= 1'b0;
      control_q.record.write_east   <= 1'b0;
      control_q.record.capture_beat <= 1'b0;
      control_q.record.read_next    <= 1'b0;
      control_q.record.drain_grant  <= 1'b0;
      control_q.term.valid          <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    cost_word_q   <= cost_word;
    import_data_q <= import_data;
    terms_q       <= terms;
    horiz_value_q <= horiz_value;
    horiz_norm_q  <= horiz_norm;
  end

  np_group_tile_t                tile;
  logic           [RowWidth-1:0] first_row;

  assign tile      = control_q.tile;
  assign first_row = RowWidth'(int'(group_index) * Rows);

  // ---------------------------------------------------------------------------
  // Beat pipeline from stage 2
  // ---------------------------------------------------------------------------
  np_beat_t      beat_s2;
  np_beat_t      beat_s3;
  np_beat_t      beat_s4;
  np_beat_t      beat_out;
  np_group_zig_t zig_s2;
  np_group_zig_t zig_s4;
  np_group_zig_t zig_out;
  logic          start_s4;

  assign beat_s2  = control_q.beat;
  assign zig_s2   = control_q.zig;
  assign start_s4 = beat_s4.valid && beat_s4.first;

  np_beat_t      [3:1] stage_beat;
  np_group_zig_t [3:1] stage_zig;

  dgv_np_stage_line #(
      .Stages  (3),
      .ZigWidth($bits(np_group_zig_t))
  ) u_stages (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat_in(beat_s2),
      .zig_in (zig_s2),
      .beat   (stage_beat),
      .zig    (stage_zig)
  );

  assign beat_s3  = stage_beat[1];
  assign beat_s4  = stage_beat[2];
  assign beat_out = stage_beat[3];
  assign zig_s4   = stage_zig[2];
  assign zig_out  = stage_zig[3];

  // The zigzag of stage 3 only feeds stage 4
  logic unused_zig_s3;

  assign unused_zig_s3 = ^stage_zig[1];

  // Tap k holds the presented beat k cycles later
  np_beat_t      [PeMsgLatency:1] write_line;
  np_beat_t                       beat_write;
  np_group_zig_t                  zig_write;

  dgv_np_delay #(
      .Width     ($bits(np_beat_t)),
      .Depth     (PeMsgLatency),
      .ResetWidth(1)
  ) u_write_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_out),
      .tap  (write_line)
  );

  assign beat_write = write_line[PeMsgLatency];

  always_ff @(posedge clk) begin
    if (write_line[PeMsgLatency-1].valid && write_line[PeMsgLatency-1].first) begin
      zig_write <= zig_out;
    end
  end

  // Norm capture diagonal and sample point
  logic [ DiagWidth-1:0] capture_diag;
  logic [PeNormSkew+1:1] sample_line;

  always_ff @(posedge clk) begin
    if (beat_out.valid && beat_out.last) begin
      capture_diag <= zig_out.diag;
    end
  end

  dgv_np_delay #(
      .Depth     (PeNormSkew + 1),
      .ResetWidth(1)
  ) u_sample_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (start_s4),
      .tap  (sample_line)
  );

  // ---------------------------------------------------------------------------
  // Lane fields of the zigzag (stage 4)
  // ---------------------------------------------------------------------------
  logic [Rows-1:0]               lane_valid;
  logic [Rows-1:0][NumEdges-1:0] edge_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else if (start_s4) begin
      for (int r = 0; r < Rows; r++) begin
        lane_valid[r] <= ((RowWidth + 1)'(int'(first_row) + r) < tile.rows)
            && zig_s4.col_ok[r[0]^tile.parity];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_s4) begin
      for (int r = 0; r < Rows; r++) begin
        logic [NumEdges-1:0] leaves;
        leaves = ~lane_inner_edges(int'(first_row) + r, tile.rows, zig_s4.east_in, zig_s4.west_in,
                                   r[0] ^ tile.parity);
        for (int j = 0; j < NumEdges; j++) begin
          edge_zero[r][j] <= leaves[j] && (tile.side[j] == SideZero);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-pass copy of the south border edge
  // ---------------------------------------------------------------------------
  // The edge between a border lane and the row outside has no bank slot, so
  // its first-pass values wait here for the second pass of the same zigzag.
  // The south border row can be any row, so every group keeps a copy.
  logic [        Rows-1:0][NumEdges-1:0][MsgWidth-1:0] out_msg;
  logic [             1:0][MsgWidth-1:0]               copy_out;
  logic                                                copy_read;
  logic [DispIdxWidth-1:0]                             copy_addr;
  logic                                                copy_write;
  logic [    MsgWidth-1:0]                             south_in_value;

  always_comb begin
    south_in_value = '0;
    for (int r = 0; r < Rows; r++) begin
      if ((RowWidth + 1)'(int'(first_row) + r + 1) == tile.rows) begin
        south_in_value = out_msg[r][EdgeSouth];
      end
    end
  end

  assign copy_write = beat_write.valid && !beat_write.second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read <= 1'b0;
    end else begin
      copy_read <= beat_s2.valid && beat_s2.second;
    end
  end

  always_ff @(posedge clk) begin
    copy_addr <= beat_s2.d;
  end

  dgv_ram_1r1w #(
      .Width(MsgWidth),
      .Depth(MaxDisp)
  ) u_copy_south (
      .clk       (clk),
      .write_en  (copy_write),
      .write_addr(beat_write.d),
      .write_data(south_in_value),
      .write_mask('1),
      .read_en   (copy_read),
      .read_addr (copy_addr),
      .read_data (copy_out[SideSouth])
  );

  // The north copy stands above the column and sends group 0 its word in the
  // bank slot of the row above. No lane of an inner group has a north border
  // edge, so the value goes unread there.
  assign copy_out[SideNorth] = north_in.bank[0];

  // ---------------------------------------------------------------------------
  // Cost RAMs
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][CostWidth-1:0] lane_cost;

  dgv_np_group_cost #(
      .Rows(Rows)
  ) u_cost (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_row  (first_row),
      .tile_rows  (tile.rows),
      .tile_parity(tile.parity),
      .write_valid(control_q.cost.write),
      .write_row  (control_q.cost.row),
      .write_ring (control_q.cost.ring),
      .write_word (cost_word_q),
      .fetch_a    (control_q.cost.fetch_a),
      .fetch_b    (control_q.cost.fetch_b),
      .fetch_addr (control_q.cost.fetch_addr),
      .col_half   (control_q.cost.col_half),
      .beat_s2    (beat_s2),
      .beat_s3    (beat_s3),
      .lane_cost  (lane_cost)
  );

  // ---------------------------------------------------------------------------
  // Seed expansion
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] init_msg;

  dgv_np_group_seed #(
      .Rows(Rows)
  ) u_seed (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_row    (first_row),
      .seeded       (tile.seeded),
      .slope        (tile.slope),
      .trunc        (tile.trunc),
      .parity       (tile.parity),
      .y0_odd       (tile.y0_odd),
      .top          (tile.top),
      .term_valid   (control_q.term.valid),
      .term_column  (control_q.term.column),
      .term_left_odd(control_q.term.left_odd),
      .terms        (terms_q),
      .beat_s2      (beat_s2),
      .init_msg     (init_msg)
  );

  // ---------------------------------------------------------------------------
  // Outer values and norms (stage 4)
  // ---------------------------------------------------------------------------
  logic [  Rows/2-1:0][MsgWidth-1:0]                pair_value;
  logic [         1:0][    Rows-1:0][NormWidth-1:0] side_norm;
  // Outer values by side source: an import, or the initial message, which is
  // zero in an unseeded tile. The north and south second pass reads back the
  // border copies. Outer norms go ungated, because the lane norm selects
  // already hold which sides are imported.
  logic [    Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] outer_msg;
  logic [    Rows-1:0][NumEdges-1:0][NormWidth-1:0] outer_norm;
  logic [NumEdges-1:0]                              border_bank;

  always_comb begin
    logic [NumEdges-1:0] imported;
    logic [NumEdges-1:0] kept;
    for (int j = 0; j < NumEdges; j++) begin
      imported[j]    = (tile.side[j] == SideImport);
      kept[j]        = (tile.side[j] != SideZero);
      border_bank[j] = kept[j] && ((j == int'(EdgeEast)) || (j == int'(EdgeWest)));
    end
    outer_msg  = '0;
    outer_norm = '0;
    for (int r = 0; r < Rows; r++) begin
      if (beat_s4.second) begin
        outer_msg[r][EdgeNorth] = kept[EdgeNorth] ? copy_out[SideNorth] : '0;
        outer_msg[r][EdgeSouth] = kept[EdgeSouth] ? copy_out[SideSouth] : '0;
      end else begin
        outer_msg[r] = init_msg[r];
        if (imported[EdgeNorth]) begin
          outer_msg[r][EdgeNorth] = horiz_value_q[SideNorth];
        end
        if (imported[EdgeSouth]) begin
          outer_msg[r][EdgeSouth] = horiz_value_q[SideSouth];
        end
        if (imported[EdgeWest]) begin
          outer_msg[r][EdgeWest] = pair_value[r/2];
        end
        if (imported[EdgeEast]) begin
          outer_msg[r][EdgeEast] = pair_value[r/2];
        end
      end
      outer_norm[r][EdgeNorth] = horiz_norm_q[SideNorth];
      outer_norm[r][EdgeSouth] = horiz_norm_q[SideSouth];
      outer_norm[r][EdgeWest]  = side_norm[SideWest][r];
      outer_norm[r][EdgeEast]  = side_norm[SideEast][r];
    end
  end

  // ---------------------------------------------------------------------------
  // Message banks
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] lane_msg;

  dgv_np_msgmem #(
      .Rows(Rows)
  ) u_msgmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_row  (first_row),
      .tile       (tile),
      .beat_s2    (beat_s2),
      .beat_s4    (beat_s4),
      .zig_s2     (zig_s2),
      .zig_s4     (zig_s4),
      .lane_msg   (lane_msg),
      .outer_msg  (outer_msg),
      .border_bank(border_bank),
      .init_msg   (init_msg),
      .beat_out   (beat_out),
      .zig_out    (zig_out),
      .beat_write (beat_write),
      .zig_write  (zig_write),
      .out_msg    (out_msg),
      .north_bank (north_in.bank),
      .north_msg  (north_in.msg),
      .south_bank (south_in.bank),
      .south_msg  (south_in.msg),
      .top_bank   (north_out.bank),
      .bottom_bank(south_out.bank)
  );

  assign north_out.msg = out_msg[0][EdgeNorth];
  assign south_out.msg = out_msg[Rows-1][EdgeSouth];

  // ---------------------------------------------------------------------------
  // Norms
  // ---------------------------------------------------------------------------
  logic                                         norm_valid;
  logic [Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm;
  logic [Rows-1:0][NumEdges-1:0][NormWidth-1:0] lane_norm;

  dgv_np_norm #(
      .Rows(Rows)
  ) u_norm (
      .clk            (clk),
      .rst_n          (rst_n),
      .first_row      (first_row),
      .tile           (tile),
      .norm_valid     (norm_valid),
      .out_norm       (out_norm),
      .capture_diag   (capture_diag),
      .plan_valid     (control_q.plan_valid),
      .plan_prefetch  (control_q.plan_prefetch),
      .plan_diag      (control_q.plan_diag),
      .launch         (control_q.launch),
      .sample         (sample_line[PeNormSkew+1]),
      .load_select    (start_s4),
      .zig_s4         (zig_s4),
      .outer_norm     (outer_norm),
      .lane_norm      (lane_norm),
      .north_captured (north_in.captured),
      .north_ring     (north_in.ring),
      .south_captured (south_in.captured),
      .south_ring     (south_in.ring),
      .top_captured   (north_out.captured),
      .top_ring       (north_out.ring),
      .bottom_captured(south_out.captured),
      .bottom_ring    (south_out.ring)
  );

  // ---------------------------------------------------------------------------
  // PEs
  // ---------------------------------------------------------------------------
  logic                                  lanes_belief_valid;
  logic                                  lanes_belief_first;
  logic                                  lanes_belief_last;
  logic                                  lanes_belief_descending;
  logic [DispIdxWidth-1:0]               lanes_belief_d;
  logic [        Rows-1:0][MsgWidth-1:0] lanes_belief;
  logic                                  out_valid;
  logic                                  out_second;
  logic [DispIdxWidth-1:0]               out_d;
  logic [        Rows-1:0]               out_lane_valid;

  dgv_np_lanes #(
      .Rows(Rows)
  ) u_lanes (
      .clk              (clk),
      .rst_n            (rst_n),
      .first_row        (first_row),
      .valid            (beat_out.valid),
      .first            (beat_out.first),
      .last             (beat_out.last),
      .second           (beat_out.second),
      .descending       (beat_out.descending),
      .d                (beat_out.d),
      .disp_range       (tile.disp_range),
      .slope            (tile.slope),
      .trunc            (tile.trunc),
      .recip            (tile.recip),
      .lane_valid       (lane_valid),
      .edge_zero        (edge_zero),
      .cost             (lane_cost),
      .msg              (lane_msg),
      .norm             (lane_norm),
      .out_valid        (out_valid),
      .out_second       (out_second),
      .out_d            (out_d),
      .out_lane_valid   (out_lane_valid),
      .out_msg          (out_msg),
      .norm_valid       (norm_valid),
      .out_norm         (out_norm),
      .belief_valid     (lanes_belief_valid),
      .belief_first     (lanes_belief_first),
      .belief_last      (lanes_belief_last),
      .belief_descending(lanes_belief_descending),
      .belief_d         (lanes_belief_d),
      .belief           (lanes_belief)
  );

  // ---------------------------------------------------------------------------
  // West and east records
  // ---------------------------------------------------------------------------
  np_record_control_t                    record;
  logic               [AxiDataWidth-1:0] record_word;
  logic               [   NormWidth-1:0] record_norm;

  assign record = control_q.record;

  dgv_np_group_records #(
      .Rows(Rows)
  ) u_records (
      .clk            (clk),
      .rst_n          (rst_n),
      .first_row      (first_row),
      .import_write   (record.import_write),
      .import_norm    (record.import_norm),
      .import_side    (record.import_side),
      .import_row     (record.import_row),
      .import_lane    (record.import_lane),
      .import_data    (import_data_q),
      .write_west     (record.write_west),
      .write_east     (record.write_east),
      .write_addr     (record.write_addr),
      .capture_beat   (record.capture_beat),
      .capture_lane   (beat_write.d[RecordLaneWidth-1:0]),
      .capture_row_bit(record.capture_row_bit),
      .out_msg        (out_msg),
      .norm_sends     (record.norm_sends),
      .norm_row_bit   (record.norm_row_bit),
      .norm_valid     (norm_valid),
      .out_norm       (out_norm),
      .read_next      (record.read_next),
      .read_addr_next (record.read_addr_next),
      .beat_s2        (beat_s2),
      .pair_value     (pair_value),
      .side_norm      (side_norm),
      .drain_grant    (record.drain_grant),
      .drain_side     (record.drain_side),
      .drain_row      (record.drain_row),
      .drain_beat     (record.drain_beat),
      .drain_word     (record_word),
      .drain_norm     (record_norm)
  );

  // ---------------------------------------------------------------------------
  // Values and norms of the north and south senders
  // ---------------------------------------------------------------------------
  logic [1:0][ MsgWidth-1:0] sender_msg_next;
  logic [1:0][NormWidth-1:0] sender_norm_next;

  always_comb begin
    logic [1:0][RowWidth-1:0] sender_row;
    sender_row[SideNorth] = RowWidth'(tile.overlap);
    sender_row[SideSouth] = RowWidth'(tile.rows - (RowWidth + 1)'(tile.overlap) - (RowWidth + 1)'(1));
    sender_msg_next = '0;
    sender_norm_next = '0;
    for (int r = 0; r < Rows; r++) begin
      if (sender_row[SideNorth] == RowWidth'(int'(first_row) + r)) begin
        sender_msg_next[SideNorth]  = out_msg[r][EdgeNorth];
        sender_norm_next[SideNorth] = out_norm[r][EdgeNorth];
      end
      if (sender_row[SideSouth] == RowWidth'(int'(first_row) + r)) begin
        sender_msg_next[SideSouth]  = out_msg[r][EdgeSouth];
        sender_norm_next[SideSouth] = out_norm[r][EdgeSouth];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle: no beat from stage 2 to the last ring write
  // ---------------------------------------------------------------------------
  localparam int TailCycles = PeNormLatency + Chunks + 1;
  localparam int TailWidth = $clog2(TailCycles + 1);

  logic [TailWidth-1:0] tail;
  logic                 busy;

  assign busy = beat_s2.valid || beat_s3.valid || beat_s4.valid || beat_out.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (busy) begin
      tail <= TailWidth'(TailCycles);
    end else if (tail != '0) begin
      tail <= tail - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Exit registers
  // ---------------------------------------------------------------------------
  // The drain word and the beliefs share one exit bus. The core grants no
  // drain whose word would leave with a belief beat, and forms the beliefs'
  // beat fields from its own copy of the beat.
  logic drain_exit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_norm_valid <= 1'b0;
      drain_exit        <= 1'b0;
      idle              <= 1'b1;
    end else begin
      result_norm_valid <= norm_valid;
      drain_exit        <= record.drain_grant;
      idle              <= !busy && (tail == '0);
    end
  end

  always_ff @(posedge clk) begin
    sender_msg  <= sender_msg_next;
    sender_norm <= sender_norm_next;
    drain_norm  <= record_norm;
    exit_word   <= drain_exit ? record_word : lanes_belief;
  end

endmodule
