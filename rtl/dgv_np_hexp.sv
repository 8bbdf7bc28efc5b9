// =============================================================================
// dgv_np_hexp.sv
// North and south export records, by column
// =============================================================================

// The north sender is row OV and the south sender row rows - OV - 1, one lane
// each. Their records complete about in column order, so each side keeps a
// small ring of column slots that the stream empties in position order.
module dgv_np_hexp
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tiles
    input np_tile_t tile,
    input logic     start,
    input logic     promote,
    input logic     flushing,

    // Zigzag gate
    input  np_zig_t plan_zig,
    output logic    plan_ok,

    // Write-back of the senders' last updates
    input np_beat_t                      beat_write,
    input np_zig_t                       zig_write,
    input logic     [1:0][ MsgWidth-1:0] sender_msg,
    input logic                          norm_valid,
    input logic     [1:0][NormWidth-1:0] sender_norm,

    // Export records to the stream
    output logic [             1:0]           record_ready,
    output logic [             1:0][XWidth:0] next_position,
    output logic [             1:0][XWidth:0] positions,
    input  logic                              drain_req,
    input  logic                              drain_side,
    input  logic [BndBeatWidth-1:0]           drain_beat,
    input  logic                              drain_next,
    output logic [AxiDataWidth-1:0]           drain_data,

    // Checker probes
    output logic [1:0] capture_write,
    output logic [1:0] capture_busy
);

  localparam int LaneWidth = $clog2(RecordValues);
  localparam int RamAddrWidth = ExportSlotWidth + ValueBeatWidth;

  typedef logic [RecordValues-1:0][MsgWidth-1:0] beat_t;

  logic unused_inputs;

  assign unused_inputs = ^{tile, plan_zig, beat_write, zig_write, sender_msg, sender_norm};

  // ---------------------------------------------------------------------------
  // Senders
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic edge_e side_edge(input int side);
    return (side == SideNorth) ? EdgeNorth : EdgeSouth;
  endfunction

  function automatic logic [RowWidth-1:0] sender_row(input np_tile_t t, input int side);
    return (side == SideNorth) ? RowWidth'(t.overlap)
        : RowWidth'(t.rows - (RowWidth + 1)'(t.overlap) - (RowWidth + 1)'(1));
  endfunction

  function automatic logic sends(input np_tile_t t, input np_zig_t z, input int side,
                                 output column_t column);
    logic [RowWidth-1:0] row;
    logic                odd;
    row    = sender_row(t, side);
    odd    = row[0] ^ t.parity;
    column = z.left + column_t'(odd);
    return side_exports(t.out_kind, t.side[side_edge(side)]) && z.final_level && z.col_ok[odd];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------
  // A new tile's records wait until the stream has emptied the ring of the
  // tile before.
  logic                                           load;
  logic [1:0]                                     waiting;
  logic [1:0][           XWidth:0]                drained;
  logic [1:0][           XWidth:0]                total;
  logic [1:0][    ExportSlots-1:0]                filled;
  logic [1:0][    ExportSlots-1:0][NormWidth-1:0] slot_norm;
  logic [1:0]                                     norm_sends;
  logic [1:0][ExportSlotWidth-1:0]                norm_slot;

  assign next_position = drained;
  assign positions = total;

  for (genvar s = 0; s < 2; s++) begin : g_ready
    assign record_ready[s] = (drained[s] < total[s]) && filled[s][drained[s][ExportSlotWidth-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      load    <= 1'b0;
      waiting <= '0;
      drained <= '0;
      total   <= '0;
      filled  <= '0;
    end else begin
      load <= start || promote;
      for (int s = 0; s < 2; s++) begin
        if ((load || waiting[s]) && (drained[s] == total[s])) begin
          waiting[s] <= 1'b0;
          drained[s] <= '0;
          total[s] <= side_exports(
              tile.out_kind, tile.side[side_edge(s)]
          ) ? (XWidth + 1)'(tile.cols) : '0;
        end else begin
          if (load) begin
            waiting[s] <= 1'b1;
          end
          if (drain_next && (drain_side == 1'(s))) begin
            drained[s] <= drained[s] + 1;
            filled[s][drained[s][ExportSlotWidth-1:0]] <= 1'b0;
          end
        end
        if (norm_valid && norm_sends[s]) begin
          filled[s][norm_slot[s]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Launch gate: the sender's column must have a free slot
  // ---------------------------------------------------------------------------
  always_comb begin
    plan_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      column_t column;
      if (sends(tile, plan_zig, s, column)) begin
        if (load || waiting[s] || (column >= $signed(
                {1'b0, drained[s]}
            ) + column_t'(ExportSlots))) begin
          plan_ok = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  logic    [1:0] write_sends;
  column_t [1:0] write_column;
  logic          capture_beat;
  logic          group_end;
  beat_t   [1:0] gather;
  beat_t   [1:0] word;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      write_sends[s] = sends(tile, zig_write, s, write_column[s]);
    end
  end

  assign capture_beat = beat_write.valid && beat_write.second;

  for (genvar s = 0; s < 2; s++) begin : g_probe
    assign capture_write[s] = group_end && write_sends[s];
    assign capture_busy[s]  = waiting[s] || filled[s][write_column[s][ExportSlotWidth-1:0]];
  end
  assign group_end = capture_beat && (beat_write.descending ? (beat_write.d[LaneWidth-1:0] == '0)
      : ((beat_write.d[LaneWidth-1:0] == '1) || (beat_write.d == DispIdxWidth'(tile.disp_range - 1))));

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      word[s] = gather[s];
      word[s][beat_write.d[LaneWidth-1:0]] = sender_msg[s];
    end
  end

  always_ff @(posedge clk) begin
    if (capture_beat) begin
      gather <= word;
    end
    if (beat_write.valid && beat_write.last) begin
      norm_sends <= write_sends;
      for (int s = 0; s < 2; s++) begin
        norm_slot[s] <= write_column[s][ExportSlotWidth-1:0];
      end
    end
    if (norm_valid) begin
      for (int s = 0; s < 2; s++) begin
        if (norm_sends[s]) begin
          slot_norm[s][norm_slot[s]] <= sender_norm[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  logic [             1:0][AxiDataWidth-1:0] read_data;
  logic                                      read_side;
  logic [BndBeatWidth-1:0]                   read_beat;
  logic [   NormWidth-1:0]                   read_norm;

  for (genvar s = 0; s < 2; s++) begin : g_ring
    dgv_ram_1r1w #(
        .Width(AxiDataWidth),
        .Depth(2 ** RamAddrWidth)
    ) u_ram (
        .clk(clk),
        .write_en(group_end && write_sends[s]),
        .write_addr({write_column[s][ExportSlotWidth-1:0], beat_write.d[DispIdxWidth-1:LaneWidth]}),
        .write_data(word[s]),
        .write_mask('1),
        .read_en(drain_req && (drain_side == 1'(s))),
        .read_addr({drained[s][ExportSlotWidth-1:0], drain_beat[ValueBeatWidth-1:0]}),
        .read_data(read_data[s])
    );
  end

  always_ff @(posedge clk) begin
    if (drain_req) begin
      read_side <= drain_side;
      read_beat <= drain_beat;
      read_norm <= slot_norm[drain_side][drained[drain_side][ExportSlotWidth-1:0]];
    end
  end

  always_comb begin
    beat_t value;
    value = read_data[read_side];
    for (int k = 0; k < RecordValues; k++) begin
      if (read_beat == BndBeatWidth'(tile.disp_range >> LaneWidth)) begin
        if (k == int'(tile.disp_range[LaneWidth-1:0])) begin
          value[k] = read_norm;
        end else if (k > int'(tile.disp_range[LaneWidth-1:0])) begin
          value[k] = '0;
        end
      end
    end
    drain_data = value;
  end

endmodule
