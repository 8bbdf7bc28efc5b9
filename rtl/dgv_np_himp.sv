// =============================================================================
// dgv_np_himp.sv
// North and south import rings
// =============================================================================

// Records of column c sit from beat c * B of their side's ring, B beats each,
// so the stream's own beat count is the write address. A column is dropped
// once every zigzag that can still launch lies to its east.
module dgv_np_himp
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records of the boundary unit
    input  logic                    horiz_valid,
    output logic                    horiz_ready,
    input  logic                    horiz_side,
    input  logic [      XWidth-1:0] horiz_pos,
    input  logic [BndBeatWidth-1:0] horiz_beat,
    input  logic [AxiDataWidth-1:0] horiz_data,

    // Tiles
    input np_tile_t tile,
    input logic     start,
    input logic     promote,
    input logic     tile_active,
    input logic     flushing,

    // Zigzag gate and progress
    input  np_zig_t plan_zig,
    input  logic    launch,
    output logic    plan_ok,

    // Reads: norms from stage 1, values from stage 2
    input np_beat_t beat_s1,
    input np_zig_t  zig_s1,
    input np_beat_t beat_s2,
    input np_zig_t  zig_s2,
    input np_beat_t beat_s3,

    // Stage 4 first-pass values and the zigzag's norms
    output logic [1:0][ MsgWidth-1:0] value,
    output logic [1:0][NormWidth-1:0] norm,

    // Checker probes
    output logic            take,
    output logic [XWidth:0] columns_in
);

  localparam int LaneWidth = $clog2(RecordValues);
  localparam int PointerWidth = XWidth + BndBeatWidth + 1;

  logic unused_inputs;

  assign unused_inputs = ^{tile, beat_s1, beat_s2, beat_s3, zig_s1, zig_s2, plan_zig};

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  logic                              load;
  logic [     1:0]                   importing;
  logic [     1:0][PointerWidth-1:0] written;
  logic [     1:0][PointerWidth-1:0] released;
  logic [XWidth:0]                   columns_done;
  logic [XWidth:0]                   columns_freed;
  logic [XWidth:0]                   free_target;
  logic [     1:0]                   side_room;
  logic                              room;
  logic                              column_last;

  assign importing[SideNorth] = (tile.side[EdgeNorth] == SideImport);
  assign importing[SideSouth] = (tile.side[EdgeSouth] == SideImport);

  // Room is formed for both sides before the port's side picks one, which keeps
  // the subtraction off the path from horiz_side
  for (genvar s = 0; s < 2; s++) begin : g_room
    assign side_room[s] = (written[s] - released[s]) < PointerWidth'(HorizRingDepth);
  end

  assign room = side_room[horiz_side];

  assign horiz_ready = !flushing && tile_active && !load && room && (importing != 2'b00)
      && (columns_done < (XWidth + 1)'(tile.cols));
  assign take = horiz_valid && horiz_ready;
  assign column_last = take && (horiz_beat == tile.record_beats - 1)
      && ((horiz_side == 1'(SideSouth)) || !importing[SideSouth]);
  assign columns_in = columns_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      load          <= 1'b0;
      written       <= '0;
      released      <= '0;
      columns_done  <= '0;
      columns_freed <= '0;
      free_target   <= '0;
    end else begin
      load <= start || promote;
      if (load) begin
        written       <= '0;
        released      <= '0;
        columns_done  <= '0;
        columns_freed <= '0;
        free_target   <= '0;
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (take && (horiz_side == 1'(s))) begin
            written[s] <= written[s] + 1;
          end
        end
        if (column_last) begin
          columns_done <= (XWidth + 1)'(horiz_pos) + 1;
        end

        // Columns west of F - T are never read again once a zigzag of front F
        // has launched
        if (launch && (plan_zig.free_col > 0)) begin
          free_target <= (XWidth + 1)'(plan_zig.free_col);
        end
        if (columns_freed < free_target) begin
          columns_freed <= columns_freed + 1;
          for (int s = 0; s < 2; s++) begin
            if (importing[s]) begin
              released[s] <= released[s] + PointerWidth'(tile.record_beats);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Launch gate: both records of every column the zigzag touches
  // ---------------------------------------------------------------------------
  assign plan_ok = (importing == 2'b00) || ($signed({1'b0, columns_done}) > plan_zig.need_col);

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------
  // The norm beat is read in the gap before a zigzag's first beat, and the
  // value beats at stage 3 of each first-pass beat.
  function automatic logic [HorizAddrWidth-1:0] record_base(input logic [HorizAddrWidth-1:0] left,
                                                            input logic offset,
                                                            input logic [BndBeatWidth-1:0] beats);
    logic [HorizAddrWidth-1:0] column;
    column = left + HorizAddrWidth'(offset);
    return HorizAddrWidth'(column * HorizAddrWidth'(beats));
  endfunction

  logic [          1:0]                     lane_odd;
  logic [          1:0][HorizAddrWidth-1:0] read_addr;
  logic [          1:0]                     read_en;
  logic [LaneWidth-1:0]                     lane_s3;
  logic [LaneWidth-1:0]                     lane_s4;
  logic                                     norm_read;

  assign lane_odd[SideNorth] = tile.parity;
  assign lane_odd[SideSouth] = tile.parity ^ !tile.rows[0];
  assign norm_read = beat_s1.valid && beat_s1.first;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (norm_read) begin
        read_addr[s] <= record_base(zig_s1.left[HorizAddrWidth-1:0], lane_odd[s], tile.record_beats)
            + HorizAddrWidth'(tile.disp_range >> LaneWidth);
      end else begin
        read_addr[s] <= record_base(zig_s2.left[HorizAddrWidth-1:0], lane_odd[s],
                                    tile.record_beats) + HorizAddrWidth'(beat_s2.d >> LaneWidth);
      end
    end
    lane_s3 <= beat_s2.d[LaneWidth-1:0];
    lane_s4 <= lane_s3;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        read_en[s] <= importing[s] && (norm_read || (beat_s2.valid && !beat_s2.second));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------
  logic [1:0][AxiDataWidth-1:0] read_data;
  logic [1:0][NormWidth-1:0]    norm_held;

  for (genvar s = 0; s < 2; s++) begin : g_ring
    dgv_ram_1r1w #(
        .Width(AxiDataWidth),
        .Depth(HorizRingDepth)
    ) u_ram (
        .clk       (clk),
        .write_en  (take && (horiz_side == 1'(s))),
        .write_addr(written[s][HorizAddrWidth-1:0]),
        .write_data(horiz_data),
        .write_mask('1),
        .read_en   (read_en[s]),
        .read_addr (read_addr[s]),
        .read_data (read_data[s])
    );
  end

  always_ff @(posedge clk) begin
    if (beat_s3.valid && beat_s3.first) begin
      for (int s = 0; s < 2; s++) begin
        norm_held[s] <= read_data[s][tile.disp_range[LaneWidth-1:0]*MsgWidth+:MsgWidth];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4 values
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      value[s] = read_data[s][lane_s4*MsgWidth+:MsgWidth];
      norm[s]  = norm_held[s];
    end
  end

endmodule
