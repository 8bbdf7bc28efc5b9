// =============================================================================
// dgv_cost_reads.sv
// Image read requests, their table and returning beats
// =============================================================================

// Every request takes a table entry, and its tag is the entry index. Beats of
// different requests may interleave, so each entry counts its own beats. The
// entries retire in issue order, which releases the rows of a group to the
// walk in row order even when the data comes back out of order.
//
// A flush forgets every read. The read DMA stops and drops the requests it has
// not issued while the engines flush, and the flush lasts until the DMA has
// delivered the rest, whose beats are ignored.
module dgv_cost_reads
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
#(
    parameter int TagWidth = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    // Fill requests
    input  logic                        right_valid,
    output logic                        right_grant,
    input  addr_t                       right_addr,
    input  logic  [                4:0] right_beats,
    input  logic  [ RightSlotWidth-1:0] right_slot,
    input  logic  [GroupCountWidth-1:0] right_count,
    input  logic  [    BufRowWidth-1:0] right_row,
    input  logic  [                3:0] right_first_beat,
    input  logic                        right_row_end,
    input  logic                        left_valid,
    output logic                        left_grant,
    input  addr_t                       left_addr,
    input  logic  [                4:0] left_beats,
    input  logic  [  LeftSlotWidth-1:0] left_slot,
    input  logic  [GroupCountWidth-1:0] left_count,
    input  logic  [    BufRowWidth-1:0] left_row,
    input  logic  [                3:0] left_first_beat,
    input  logic                        left_row_end,
    // Read DMA
    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output addr_t                       rd_req_addr,
    output logic  [                4:0] rd_req_beats,
    output logic  [       TagWidth-1:0] rd_req_tag,
    input  logic                        rd_data_valid,
    input  logic  [   AxiDataWidth-1:0] rd_data,
    input  logic                        rd_data_last,
    input  logic  [       TagWidth-1:0] rd_data_tag,
    // Pixel buffer writes
    output logic                        write_valid,
    output logic                        write_right,
    output logic  [   RowBankWidth-1:0] write_bank,
    output logic                        write_odd,
    output logic  [ RightAddrWidth-1:0] write_right_addr,
    output logic  [  LeftAddrWidth-1:0] write_left_addr,
    output logic  [   AxiDataWidth-1:0] write_data,
    // Rows completed
    output logic                        right_fill_valid,
    output logic  [ RightSlotWidth-1:0] right_fill_slot,
    output logic                        left_fill_valid,
    output logic  [  LeftSlotWidth-1:0] left_fill_slot,
    output logic  [GroupCountWidth-1:0] fill_count,
    output logic                        idle
);

  typedef struct packed {
    logic                       right;
    logic [RightSlotWidth-1:0]  slot;
    logic [GroupCountWidth-1:0] count;
    logic [BufRowWidth-1:0]     row;
    logic [3:0]                 first_beat;
    logic                       row_end;
  } read_entry_t;

  read_entry_t                            entries     [TableEntries];
  logic        [   TableEntries-1:0]      entry_valid;
  logic        [   TableEntries-1:0]      entry_done;
  logic        [   TableEntries-1:0][3:0] entry_beats;
  logic        [TableIndexWidth-1:0]      head;
  logic        [TableIndexWidth-1:0]      tail;
  logic                                   full;
  logic                                   load;
  logic                                   pick_right;
  logic                                   last_right;
  read_entry_t                            new_entry;

  assign full = entry_valid[tail];

  // ---------------------------------------------------------------------------
  // Arbitration and request register
  // ---------------------------------------------------------------------------
  always_comb begin
    pick_right = right_valid;
    if (right_valid && left_valid) begin
      pick_right = !last_right;
    end
  end

  assign load = (!rd_req_valid || rd_req_ready) && !full && !flush && (right_valid || left_valid);
  assign right_grant = load && pick_right;
  assign left_grant = load && !pick_right;

  always_comb begin
    if (pick_right) begin
      new_entry.right      = 1'b1;
      new_entry.slot       = right_slot;
      new_entry.count      = right_count;
      new_entry.row        = right_row;
      new_entry.first_beat = right_first_beat;
      new_entry.row_end    = right_row_end;
    end else begin
      new_entry.right      = 1'b0;
      new_entry.slot       = RightSlotWidth'(left_slot);
      new_entry.count      = left_count;
      new_entry.row        = left_row;
      new_entry.first_beat = left_first_beat;
      new_entry.row_end    = left_row_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      last_right   <= 1'b0;
    end else begin
      if (load) begin
        rd_req_valid <= 1'b1;
        last_right   <= pick_right;
      end else if (rd_req_ready || flush) begin
        rd_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      rd_req_addr  <= pick_right ? right_addr : left_addr;
      rd_req_beats <= pick_right ? right_beats : left_beats;
      rd_req_tag   <= TagWidth'(tail);
    end
  end

  // ---------------------------------------------------------------------------
  // Returning beats
  // ---------------------------------------------------------------------------
  logic                              beat_valid;
  logic        [TableIndexWidth-1:0] beat_tag;
  logic                              beat_last;
  logic        [   AxiDataWidth-1:0] beat_data;
  read_entry_t                       beat_entry;
  logic        [                4:0] beat_index;
  logic        [   RightSlotWidth:0] beat_slot;
  logic        [   RightSlotWidth:0] slots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rd_data_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid) begin
      beat_tag  <= TableIndexWidth'(rd_data_tag);
      beat_last <= rd_data_last;
      beat_data <= rd_data;
    end
  end

  assign beat_entry = entries[beat_tag];
  assign beat_index = 5'(beat_entry.first_beat) + 5'(entry_beats[beat_tag]);
  assign slots      = beat_entry.right ? (RightSlotWidth + 1)'(RightSlots)
                                       : (RightSlotWidth + 1)'(LeftSlots);
  assign beat_slot  = (RightSlotWidth + 1)'(beat_entry.slot)
                    + (RightSlotWidth + 1)'(beat_index[4:2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= beat_valid && !flush;
    end
  end

  // The buffer addresses leave this stage registered, because they fan out to
  // every row bank and word bank of the pixel buffers
  logic [RightSlotWidth-1:0] slot;
  logic [   BufRowWidth-1:0] bank_row;

  assign slot     = (beat_slot >= slots) ? RightSlotWidth'(beat_slot - slots)
                                         : RightSlotWidth'(beat_slot);
  assign bank_row = beat_entry.row >> RowBankWidth;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      write_right <= beat_entry.right;
      write_bank <= beat_entry.row[RowBankWidth-1:0];
      write_odd <= beat_index[0];
      write_right_addr <= RightAddrWidth'(bank_row * RightRowStride)
                        + RightAddrWidth'({slot, beat_index[1]});
      write_left_addr  <= LeftAddrWidth'(bank_row * LeftRowStride)
                        + LeftAddrWidth'({slot[LeftSlotWidth-1:0], beat_index[1]});
      write_data <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  logic retire;

  assign retire = entry_valid[head] && entry_done[head];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid <= '0;
      head        <= '0;
      tail        <= '0;
    end else begin
      if (load) begin
        entry_valid[tail] <= 1'b1;
        tail              <= tail + 1'b1;
      end
      if (retire) begin
        entry_valid[head] <= 1'b0;
        head              <= head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      entries[tail]     <= new_entry;
      entry_done[tail]  <= 1'b0;
      entry_beats[tail] <= '0;
    end
    if (beat_valid) begin
      entry_beats[beat_tag] <= entry_beats[beat_tag] + 1'b1;
      if (beat_last) begin
        entry_done[beat_tag] <= 1'b1;
      end
    end
  end

  // A retired row is counted one cycle after its last write reaches the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      right_fill_valid <= 1'b0;
      left_fill_valid  <= 1'b0;
    end else begin
      right_fill_valid <= retire && entries[head].row_end && !flush && entries[head].right;
      left_fill_valid  <= retire && entries[head].row_end && !flush && !entries[head].right;
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      right_fill_slot <= entries[head].slot;
      left_fill_slot  <= LeftSlotWidth'(entries[head].slot);
      fill_count      <= entries[head].count;
    end
  end

  assign idle = !rd_req_valid && (entry_valid == '0);

  logic unused_beat;
  assign unused_beat = ^{rd_data_tag, beat_entry.count, beat_entry.row_end};

endmodule
