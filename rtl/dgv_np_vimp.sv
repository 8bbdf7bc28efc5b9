// =============================================================================
// dgv_np_vimp.sv
// West and east record control of the store core
// =============================================================================

// A zigzag spans two adjacent columns, so it reads either west or east imports
// (both only in a tile of one or two columns, which has an image edge on one
// side), and only one row of each row pair is at a given column. Each row pair
// therefore shares one RAM, which holds the pair's imports in one half and its
// exports in the other. The RAMs sit in the lane groups, and this module sends
// them their write, read and drain controls.
module dgv_np_vimp
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows         = NumPe,
    parameter int DrainLatency = 1
) (
    input logic clk,
    input logic rst_n,

    // Records of the boundary unit
    input  logic                    vert_valid,
    output logic                    vert_ready,
    input  logic                    vert_side,
    input  logic [    RowWidth-1:0] vert_pos,
    input  logic [BndBeatWidth-1:0] vert_beat,

    // Tiles
    input np_tile_t tile,
    input np_tile_t writer_tile,
    input logic     writer_next,
    input logic     start,
    input logic     promote,
    input logic     tile_active,
    input logic     flushing,

    // Zigzag gate and progress
    input  np_zig_t plan_zig,
    input  logic    launch,
    output logic    plan_ok,

    // Import reads at stage 2
    input  np_beat_t                       beat_s2,
    input  np_zig_t                        zig_s2,
    output logic                           read_next,
    output logic     [RecordAddrWidth-1:0] read_addr_next,

    // Write-back of the senders' last updates
    input np_beat_t beat_write,
    input np_zig_t  zig_write,
    input logic     norm_valid,

    // Group RAM writes and captures
    output logic                       import_write,
    output logic                       import_norm,
    output logic [RecordLaneWidth-1:0] import_lane,
    output logic                       write_west,
    output logic                       write_east,
    output logic [RecordAddrWidth-1:0] write_addr,
    output logic                       capture_beat,
    output logic [                1:0] capture_row_bit,
    output logic [                1:0] norm_sends,
    output logic [                1:0] norm_row_bit,

    // Export records to the stream
    output logic [             1:0]             export_ready,
    output logic [             1:0][RowWidth:0] export_rows,
    input  logic                                drain_req,
    input  logic                                drain_side,
    input  logic [BndBeatWidth-1:0]             drain_beat,
    input  logic                                drain_done,
    output logic                                drain_grant,
    output logic [AxiDataWidth-1:0]             drain_data,
    input  logic [AxiDataWidth-1:0]             record_word,
    input  logic [   NormWidth-1:0]             record_norm,

    // Checker probes
    output logic       take,
    output logic       take_next,
    output logic       west_dead,
    output logic [1:0] loaded,
    output logic [1:0] capture_full,
    output logic [1:0] capture_write
);

  localparam int Pairs = Rows / 2;
  localparam int LaneWidth = RecordLaneWidth;

  typedef logic [RecordValues-1:0][MsgWidth-1:0] beat_t;

  logic unused_inputs;

  assign unused_inputs = ^{tile, plan_zig, beat_s2, zig_s2, writer_tile, beat_write, zig_write};

  // ---------------------------------------------------------------------------
  // Tile state
  // ---------------------------------------------------------------------------
  // The writer fills the records of the tile being swept, then the west records
  // of the accepted next tile once the sweep has left column 0. East records
  // of a tile are read until its last zigzag, so they wait for the promotion.
  logic       load;
  logic       carry_west;
  logic       next_west;
  logic [1:0] ready;
  logic       current_open;
  logic       next_open;
  logic       take_last;
  logic       export_write_next;

  assign current_open = tile_active && !load && (ready != 2'b11);
  assign next_open = tile_active && !load && (ready == 2'b11) && writer_next && west_dead
      && !next_west && (writer_tile.side[EdgeWest] == SideImport);
  assign vert_ready = !flushing && !export_write_next
      && (current_open || (next_open && (vert_side == 1'(SideWest))));
  assign take = vert_valid && vert_ready;
  assign take_next = take && !current_open;
  assign loaded = ready;

  always_comb begin
    logic [      RowWidth:0] rows;
    logic [BndBeatWidth-1:0] beats;
    rows      = current_open ? tile.rows : writer_tile.rows;
    beats     = current_open ? tile.record_beats : writer_tile.record_beats;
    take_last = take && (vert_pos == RowWidth'(rows - 1)) && (vert_beat == beats - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      load       <= 1'b0;
      carry_west <= 1'b0;
      next_west  <= 1'b0;
      ready      <= 2'b11;
      west_dead  <= 1'b0;
    end else begin
      load <= start || promote;
      if (start) begin
        carry_west <= 1'b0;
      end else if (promote) begin
        // The next tile's last west beat can be taken in the promotion cycle,
        // when next_west is still clear, so that beat is carried as well
        carry_west <= next_west || (take_last && !current_open);
      end

      if (load) begin
        ready[SideWest] <= (tile.side[EdgeWest] != SideImport) || carry_west;
        ready[SideEast] <= (tile.side[EdgeEast] != SideImport);
        next_west       <= 1'b0;
        west_dead       <= 1'b0;
      end else begin
        if (take_last && current_open) begin
          ready[vert_side] <= 1'b1;
        end
        if (take_last && !current_open) begin
          next_west <= 1'b1;
        end
        if (launch && (plan_zig.free_col > 0)) begin
          west_dead <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Export senders
  // ---------------------------------------------------------------------------
  // The west record comes from column OV and the east record from column
  // cols - OV - 1, each at the node's last update, which a final-level zigzag
  // holds. offset is the sender column's place in the zigzag.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic edge_e side_edge(input int side);
    return (side == SideWest) ? EdgeWest : EdgeEast;
  endfunction

  function automatic column_t sender_column(input np_tile_t t, input int side);
    return (side == SideWest) ? column_t'(t.overlap)
        : column_t'(t.cols) - column_t'(t.overlap) - column_t'(1);
  endfunction

  function automatic logic sends(input np_tile_t t, input np_zig_t z, input int side,
                                 input column_t sender, output logic offset);
    column_t place;
    place  = sender - z.left;
    offset = place[0];
    return side_exports(
        t.out_kind, t.side[side_edge(side)]
    ) && z.final_level && ((place == 0) || (place == 1)) && z.col_ok[place[0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Launch gate
  // ---------------------------------------------------------------------------
  // A zigzag waits for the imports it reads, and for the export half of its
  // sides to be free of an earlier tile's records.
  // The tile's sender columns and east limit are registered, because the gate
  // is on the path to every launch register. A new tile launches no zigzag in
  // its first cycle.
  column_t [1:0] sender_q;
  column_t       east_limit_q;
  logic    [1:0] plan_sends;
  logic          touches_west;
  logic          touches_east;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      sender_q[s] <= sender_column(tile, s);
    end
    east_limit_q <= column_t'(tile.cols) - column_t'(2);
  end

  always_comb begin
    logic unused_offset;
    for (int s = 0; s < 2; s++) begin
      plan_sends[s] = sends(tile, plan_zig, s, sender_q[s], unused_offset);
    end
  end

  assign touches_west = (plan_zig.left <= 0);
  assign touches_east = (plan_zig.left >= east_limit_q);
  assign plan_ok = (!touches_west || (tile.side[EdgeWest] != SideImport) || ready[SideWest])
      && (!touches_east || (tile.side[EdgeEast] != SideImport) || ready[SideEast])
      && !(plan_sends[SideWest] && capture_full[SideWest])
      && !(plan_sends[SideEast] && capture_full[SideEast]);

  // ---------------------------------------------------------------------------
  // Import norms
  // ---------------------------------------------------------------------------
  logic [DispCntWidth-1:0] write_range;

  assign write_range = current_open ? tile.disp_range : writer_tile.disp_range;
  assign import_norm = take && (vert_beat == BndBeatWidth'(write_range >> 3));
  assign import_lane = write_range[LaneWidth-1:0];

  // ---------------------------------------------------------------------------
  // Import read address (stage 2 to 3)
  // ---------------------------------------------------------------------------
  logic use_west;
  logic use_east;
  logic offset;
  logic read_en;

  always_comb begin
    column_t last_col;
    last_col = column_t'(tile.cols) - column_t'(1);
    use_west = (zig_s2.left <= 0) && (tile.side[EdgeWest] == SideImport);
    use_east = !use_west && (zig_s2.left + column_t'(1) >= last_col)
        && (tile.side[EdgeEast] == SideImport);
    offset = use_west ? zig_s2.left[0] : (last_col[0] ^ zig_s2.left[0]);
  end

  assign read_next = beat_s2.valid && !beat_s2.second && (use_west || use_east);
  assign read_addr_next = {
    1'b0, use_east, offset ^ tile.parity, beat_s2.d[DispIdxWidth-1:LaneWidth]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en <= 1'b0;
    end else begin
      read_en <= read_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Export capture
  // ---------------------------------------------------------------------------
  // Each sender's eight values of a record beat gather in a register per row
  // pair and side in the lane groups, one cycle after the write-back. The west
  // beat is written in the cycle it completes, and the east beat, which can
  // complete in the same cycle, one cycle later from its register. The senders
  // of a zigzag are registered too, which is early enough because captures
  // come from the second pass.
  logic [                     1:0]           write_sends;
  logic [                     1:0]           write_offset;
  logic [                     1:0]           write_row_bit;
  logic [                     1:0]           sends_q;
  logic [                     1:0]           row_bit_q;
  logic                                      group_end;
  logic                                      end_q;
  logic [DispIdxWidth-1:LaneWidth]           d_q;
  logic                                      east_pending;
  logic [                     1:0][Rows-1:0] captured;
  logic [                     1:0][Rows-1:0] row_mask;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      write_sends[s]   = sends(tile, zig_write, s, sender_column(tile, s), write_offset[s]);
      write_row_bit[s] = write_offset[s] ^ tile.parity;
    end
  end

  assign capture_beat = beat_write.valid && beat_write.second;
  assign capture_row_bit = write_row_bit;
  assign group_end = capture_beat && (beat_write.descending ? (beat_write.d[LaneWidth-1:0] == '0)
      : ((beat_write.d[LaneWidth-1:0] == '1) || (beat_write.d == DispIdxWidth'(tile.disp_range - 1))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q        <= 1'b0;
      east_pending <= 1'b0;
    end else begin
      end_q        <= group_end;
      east_pending <= end_q && sends_q[SideEast];
    end
  end

  always_ff @(posedge clk) begin
    sends_q   <= write_sends;
    row_bit_q <= write_row_bit;
    d_q       <= beat_write.d[DispIdxWidth-1:LaneWidth];
  end

  // The senders' norms follow the zigzag's last write-back beat
  always_ff @(posedge clk) begin
    if (beat_write.valid && beat_write.last) begin
      norm_sends   <= sends_q;
      norm_row_bit <= row_bit_q;
    end
  end

  // Rows captured per side; a side is full once every row is in, until the
  // stream has taken its last record
  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      captured <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (drain_done && (drain_side == 1'(s))) begin
          captured[s] <= '0;
        end else if (norm_valid && norm_sends[s]) begin
          for (int m = 0; m < Pairs; m++) begin
            if ((RowWidth + 1)'(2 * m + int'(norm_row_bit[s])) < tile.rows) begin
              captured[s][2*m+int'(norm_row_bit[s])] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (norm_valid && norm_sends[s]) begin
        export_rows[s] <= tile.rows;
        for (int r = 0; r < Rows; r++) begin
          row_mask[s][r] <= ((RowWidth + 1)'(r) < tile.rows);
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_full
    assign capture_full[s] = (captured[s] != '0) && ((captured[s] & row_mask[s]) == row_mask[s]);
  end

  assign export_ready = capture_full;

  // ---------------------------------------------------------------------------
  // Row-pair RAM writes
  // ---------------------------------------------------------------------------
  // Write priority: the west export beat, the east export beat, then imports.
  // Reads of the sweep come first, and the export stream takes the free cycles.
  // An import is written the cycle after it is taken, so it is refused when an
  // export beat will be written then.
  logic west_write;

  assign west_write = end_q && sends_q[SideWest];
  assign capture_write = {east_pending, west_write};
  assign write_west = group_end && write_sends[SideWest];
  assign write_east = end_q && sends_q[SideEast];
  assign export_write_next = write_west || write_east;
  assign import_write = take && (vert_beat < BndBeatWidth'(ValueBeats));
  assign drain_grant = drain_req && !read_en;

  always_comb begin
    if (write_west) begin
      write_addr = {
        1'b1, 1'(SideWest), write_row_bit[SideWest], beat_write.d[DispIdxWidth-1:LaneWidth]
      };
    end else if (write_east) begin
      write_addr = {1'b1, 1'(SideEast), row_bit_q[SideEast], d_q};
    end else begin
      write_addr = {1'b0, vert_side, vert_pos[0], vert_beat[ValueBeatWidth-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Export beats: values, then the norm, then zeros
  // ---------------------------------------------------------------------------
  // The record word returns DrainLatency cycles after its grant, so the beat
  // index travels a line of the same length beside it
  logic [BndBeatWidth-1:0] drain_beat_line[1:DrainLatency];
  logic [BndBeatWidth-1:0] drain_beat_q;

  always_ff @(posedge clk) begin
    drain_beat_line[1] <= drain_beat;
    for (int k = 2; k <= DrainLatency; k++) begin
      drain_beat_line[k] <= drain_beat_line[k-1];
    end
  end

  assign drain_beat_q = drain_beat_line[DrainLatency];

  always_comb begin
    beat_t word;
    word = record_word;
    for (int k = 0; k < RecordValues; k++) begin
      if (drain_beat_q == BndBeatWidth'(tile.disp_range >> LaneWidth)) begin
        if (k == int'(tile.disp_range[LaneWidth-1:0])) begin
          word[k] = record_norm;
        end else if (k > int'(tile.disp_range[LaneWidth-1:0])) begin
          word[k] = '0;
        end
      end
    end
    drain_data = word;
  end

endmodule
