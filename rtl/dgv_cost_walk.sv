// =============================================================================
// dgv_cost_walk.sv
// Pair, row, pass and d-group walk with buffer read addresses
// =============================================================================

// One item is issued per cycle: a buffer row, a pass of up to eight level-0
// columns and a group of eight disparities. The item holding the buffer outputs
// is kept when the pipeline stalls, and its addresses are read again, so the
// data is never lost in the one-cycle read latency of the RAMs.
module dgv_cost_walk
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input cost_job_t job,
    // Context of the tile walked
    input logic ctx_valid,
    input logic ctx_index,
    input cost_ctx_t ctx,
    input logic [RightSlotWidth-1:0] ctx_right_base,
    input logic [LeftSlotWidth-1:0] ctx_left_base,
    output logic ctx_pop,
    // Readiness of the rows of the next item
    output logic [ChunkWidth-1:0] right_query_low,
    output logic [RightSlots-1:0] right_query_base,
    output logic [1:0] right_query_span,
    input logic right_ready,
    output logic [ChunkWidth-1:0] left_query_low,
    output logic [LeftSlots-1:0] left_query_base,
    output logic [1:0] left_query_span,
    input logic left_ready,
    output logic [BufRowWidth-1:0] query_rows,
    // Walk position for the slot rings
    output logic walk_active,
    output logic walk_ctx,
    output logic walk_pair_bit,
    output logic walk_last_pair,
    output logic [ChunkWidth-1:0] walk_right_next_low,
    output logic [ChunkWidth-1:0] walk_left_next_low,
    output logic [ChunkWidth-1:0] walk_right_high,
    output logic [ChunkWidth-1:0] walk_left_high,
    output logic [TileRowWidth-1:0] walk_row,
    // Pair released after its last buffer read
    output logic release_valid,
    output logic release_ctx,
    output logic release_pair_bit,
    output logic release_last_pair,
    output logic [ChunkWidth-1:0] release_right_next_low,
    output logic [ChunkWidth-1:0] release_left_next_low,
    // Buffer reads
    input logic advance,
    output logic right_read_en,
    output logic [RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] right_read_addr,
    output logic left_read_en,
    output logic [RowBanks-1:0][LeftWordBanks-1:0][LeftAddrWidth-1:0] left_read_addr,
    output cost_item_t item
);

  localparam int WordWidth = StartWidth - 3;

  typedef struct packed {
    logic [ChunkWidth-1:0] right_low;
    logic [ChunkWidth-1:0] left_low;
    logic [ChunkWidth-1:0] high;
  } pair_chunks_t;

  function automatic logic [RightSlotWidth-1:0] wrap_right(input logic [RightSlotWidth:0] slot);
    return (slot >= (RightSlotWidth + 1)'(RightSlots))
        ? RightSlotWidth'(slot - (RightSlotWidth + 1)'(RightSlots)) : RightSlotWidth'(slot);
  endfunction

  function automatic logic [LeftSlotWidth-1:0] wrap_left(input logic [LeftSlotWidth:0] slot);
    return (slot >= (LeftSlotWidth + 1)'(LeftSlots))
        ? LeftSlotWidth'(slot - (LeftSlotWidth + 1)'(LeftSlots)) : LeftSlotWidth'(slot);
  endfunction

  // Context fields, held for the tile because the context queue moves on
  logic [   LevelWidth-1:0] level;
  logic [       XWidth-1:0] col_last;
  logic [ TileRowWidth-1:0] row_last;
  logic [    PassWidth-1:0] pass_last;
  logic [ColCountWidth-1:0] pass_cols;
  logic                     last_pair;

  // ---------------------------------------------------------------------------
  // Chunks read by one pair
  // ---------------------------------------------------------------------------
  logic [       XWidth-1:0] pair_cols;
  logic [       XWidth-1:0] col_limit;
  logic [   GroupWidth-1:0] group_last;

  assign pair_cols  = XWidth'(2) << level;
  assign col_limit  = job.width - XWidth'(1);
  assign group_last = GroupWidth'((job.disp_range - 1'b1) >> 3);

  function automatic pair_chunks_t chunks_of(
      input logic [XWidth-1:0] first_col, input logic [XWidth-1:0] cols,
      input logic [XWidth-1:0] limit, input logic [DispCntWidth-1:0] range);
    pair_chunks_t              result;
    logic signed  [XWidth+1:0] right_low;
    logic signed  [XWidth+1:0] left_low;
    logic         [  XWidth:0] high;
    right_low = $signed({2'b00, first_col}) - $signed({6'b0, range}) +
        (XWidth + 2)'(1 - CensusHalfCols);
    left_low = $signed({2'b00, first_col}) - (XWidth + 2)'(CensusHalfCols);
    high = {1'b0, first_col} + {1'b0, cols} + (XWidth + 1)'(CensusHalfCols - 1);
    if (high > {1'b0, limit}) begin
      high = {1'b0, limit};
    end
    result.right_low = (right_low < 0) ? '0 : ChunkWidth'(right_low >>> ChunkShift);
    result.left_low  = (left_low < 0) ? '0 : ChunkWidth'(left_low >>> ChunkShift);
    result.high      = ChunkWidth'(high >> ChunkShift);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  logic                              started;
  logic                              settled;

  logic         [        XWidth-1:0] pair_col;
  logic                              pair_bit;
  pair_chunks_t                      chunks;
  logic         [RightSlotWidth-1:0] right_slot_low;
  logic         [ LeftSlotWidth-1:0] left_slot_low;
  // One-hot copies of the base slots, for the readiness query
  logic         [    RightSlots-1:0] right_base_mask;
  logic         [     LeftSlots-1:0] left_base_mask;
  pair_chunks_t                      next_chunks;
  logic         [RightSlotWidth-1:0] next_right_slot;
  logic         [ LeftSlotWidth-1:0] next_left_slot;
  logic                              next_last_pair;
  logic         [  TileRowWidth-1:0] row;
  // Buffer rows that the row's window needs, apart from the row because of its
  // fan-out
  logic         [   BufRowWidth-1:0] rows_needed;
  logic         [     PassWidth-1:0] pass;
  logic         [    GroupWidth-1:0] group;
  logic                              fire;
  logic                              group_end;
  logic                              pass_end;
  logic                              row_end;
  logic                              pair_end;
  logic                              tile_end;
  pair_chunks_t                      first_chunks;
  pair_chunks_t                      following_chunks;

  assign group_end = group == group_last;
  assign pass_end = group_end && pass == pass_last;
  assign row_end = pass_end && row == row_last;
  assign pair_end = row_end;
  assign tile_end = pair_end && last_pair;
  assign fire = advance && started && right_ready && left_ready;
  assign ctx_pop = fire && tile_end;

  assign first_chunks = chunks_of(
      ctx.first_col, XWidth'(2) << ctx.level, col_limit, job.disp_range
  );
  assign following_chunks = chunks_of(pair_col + pair_cols, pair_cols, col_limit, job.disp_range);

  // The chase test needs the following pair's chunks, which settle one cycle
  // after the first pair is loaded.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      settled <= 1'b0;
    end else begin
      settled <= started && !ctx_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      started  <= 1'b0;
      pair_bit <= 1'b0;
    end else if (!started) begin
      if (ctx_valid) begin
        started <= 1'b1;
      end
    end else if (fire) begin
      if (pair_end) begin
        pair_bit <= !pair_bit;
      end
      if (tile_end) begin
        started <= 1'b0;
      end
    end
  end

  // Column of the pass and the first right word of the d group, kept in
  // registers so that the buffer addresses start from a register
  logic        [    XWidth-1:0] col;
  logic signed [ WordWidth-1:0] right_word;
  logic signed [StartWidth-1:0] left_start;
  logic        [    XWidth-1:0] next_pass_col;

  function automatic logic signed [WordWidth-1:0] first_word_of(input logic [XWidth-1:0] pass_col);
    logic signed [StartWidth-1:0] start;
    start = $signed({1'b0, pass_col}) - StartWidth'(RightCodes - LeftCodes + CensusHalfCols);
    return WordWidth'(start >>> 3);
  endfunction

  always_comb begin
    next_pass_col = col + XWidth'(LeftCodes);
    if (row_end) begin
      next_pass_col = pair_col + pair_cols;
    end else if (pass_end) begin
      next_pass_col = pair_col;
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      col        <= ctx.first_col;
      right_word <= first_word_of(ctx.first_col);
      left_start <= $signed({1'b0, ctx.first_col}) - StartWidth'(CensusHalfCols);
    end else if (fire) begin
      if (group_end) begin
        col        <= next_pass_col;
        right_word <= first_word_of(next_pass_col);
        left_start <= $signed({1'b0, next_pass_col}) - StartWidth'(CensusHalfCols);
      end else begin
        right_word <= right_word - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      level           <= ctx.level;
      col_last        <= ctx.first_col + (ctx.pair_last << (ctx.level + LevelWidth'(1)));
      row_last        <= ctx.row_last;
      pass_last       <= ctx.pass_last;
      pass_cols       <= ctx.pass_cols;
      last_pair       <= ctx.pair_last == '0;
      pair_col        <= ctx.first_col;
      chunks          <= first_chunks;
      right_slot_low  <= ctx_right_base;
      left_slot_low   <= ctx_left_base;
      right_base_mask <= RightSlots'(1) << ctx_right_base;
      left_base_mask  <= LeftSlots'(1) << ctx_left_base;
      row             <= '0;
      rows_needed     <= BufRowWidth'(WindowRows);
      pass            <= '0;
      group           <= '0;
    end else if (fire) begin
      group <= group + 1'b1;
      if (group_end) begin
        group <= '0;
        pass  <= pass + 1'b1;
      end
      if (pass_end) begin
        pass        <= '0;
        row         <= row + 1'b1;
        rows_needed <= rows_needed + 1'b1;
      end
      if (row_end) begin
        row             <= '0;
        rows_needed     <= BufRowWidth'(WindowRows);
        last_pair       <= next_last_pair;
        pair_col        <= pair_col + pair_cols;
        chunks          <= next_chunks;
        right_slot_low  <= next_right_slot;
        left_slot_low   <= next_left_slot;
        right_base_mask <= RightSlots'(1) << next_right_slot;
        left_base_mask  <= LeftSlots'(1) << next_left_slot;
      end
    end
  end

  // The following pair's chunks, slots and last-pair flag settle one cycle after
  // a pair starts, and every pair lasts at least two cycles. The last pair is
  // found by its first column, so no pair counter waits on the pair load.
  always_ff @(posedge clk) begin
    next_chunks <= following_chunks;
    next_last_pair <= pair_col + pair_cols == col_last;
    next_right_slot <= wrap_right(
        (RightSlotWidth + 1)'(right_slot_low)
        + (RightSlotWidth + 1)'(following_chunks.right_low - chunks.right_low)
    );
    next_left_slot <= wrap_left(
        (LeftSlotWidth + 1)'(left_slot_low)
        + (LeftSlotWidth + 1)'(following_chunks.left_low - chunks.left_low)
    );
  end

  // ---------------------------------------------------------------------------
  // Slot ring interface
  // ---------------------------------------------------------------------------
  assign right_query_low     = chunks.right_low;
  assign right_query_base    = right_base_mask;
  assign right_query_span    = 2'(chunks.high - chunks.right_low);
  assign left_query_low      = chunks.left_low;
  assign left_query_base     = left_base_mask;
  assign left_query_span     = 2'(chunks.high - chunks.left_low);
  assign query_rows          = rows_needed;

  assign walk_active         = started && settled;
  assign walk_ctx            = ctx_index;
  assign walk_pair_bit       = pair_bit;
  assign walk_last_pair      = last_pair;
  assign walk_right_next_low = next_chunks.right_low;
  assign walk_left_next_low  = next_chunks.left_low;
  assign walk_row            = row;
  assign walk_right_high     = chunks.high;
  assign walk_left_high      = chunks.high;

  // ---------------------------------------------------------------------------
  // Item and buffer addresses
  // ---------------------------------------------------------------------------
  function automatic logic [EdgeWidth-1:0] edge_count(input logic signed [StartWidth-1:0] count,
                                                      input logic [EdgeWidth-1:0] limit);
    if (count < 0) begin
      return '0;
    end else if (count > $signed(StartWidth'(limit))) begin
      return limit;
    end
    return EdgeWidth'(count);
  endfunction

  logic signed [    StartWidth-1:0]                                         right_start;
  logic        [          XWidth:0]                                         cols_left;
  cost_item_t                                                               next_item;
  logic        [      RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] right_addr;
  logic        [      RowBanks-1:0][ LeftWordBanks-1:0][ LeftAddrWidth-1:0] left_addr;
  logic        [RightWordBanks-1:0][  RightSlotWidth:0]                     right_part;
  logic        [ LeftWordBanks-1:0][ LeftSlotWidth+1:0]                     left_part;
  logic        [      RowBanks-1:0][   BufRowWidth-1:0]                     bank_row;

  // The low bits of the window start are those of the column less 12
  assign right_start = {right_word, 3'(col[2:0] - 3'(RightCodes - LeftCodes + CensusHalfCols))};
  assign cols_left   = {1'b0, job.width} - {1'b0, col};

  always_comb begin
    next_item = '0;
    next_item.valid = 1'b1;
    next_item.level = level;
    next_item.row = row;
    next_item.col = col;
    next_item.d_base = DispIdxWidth'({group, 3'b000});
    next_item.last = tile_end;
    next_item.row_bank = row[RowBankWidth-1:0];
    next_item.right_start = right_start;
    next_item.left_start = left_start;
    next_item.right_low_edge = edge_count(-right_start, EdgeWidth'(RightWindow));
    next_item.right_high_edge =
        edge_count($signed({1'b0, job.width}) - right_start, EdgeWidth'(RightWindow));
    next_item.left_low_edge = edge_count(-left_start, EdgeWidth'(LeftWindow));
    next_item.left_high_edge =
        edge_count($signed({1'b0, job.width}) - left_start, EdgeWidth'(LeftWindow));
    if (job.width <= col) begin
      next_item.col_count = '0;
    end else if (cols_left < (XWidth + 1)'(pass_cols)) begin
      next_item.col_count = ColCountWidth'(cols_left);
    end else begin
      next_item.col_count = pass_cols;
    end
  end

  // Buffer row of each row bank, and the slot and half of each word bank
  always_comb begin
    logic signed [ WordWidth-1:0] first_word;
    logic signed [ WordWidth-1:0] word;
    logic signed [ WordWidth-1:0] chunk;
    logic        [ChunkWidth-1:0] clamped;
    logic        [           1:0] offset;

    for (int bank = 0; bank < RowBanks; bank++) begin
      bank_row[bank] = BufRowWidth'(row >> RowBankWidth)
                     + BufRowWidth'(bank < int'(row[RowBankWidth-1:0]));
    end

    // Right words are 8 bytes and a chunk holds eight of them
    first_word = right_word;
    for (int bank = 0; bank < RightWordBanks; bank++) begin
      offset = 2'(bank) - first_word[1:0];
      word   = first_word + WordWidth'(offset);
      chunk  = word >>> 3;
      if (chunk < $signed(WordWidth'(chunks.right_low))) begin
        clamped = chunks.right_low;
      end else if (chunk > $signed(WordWidth'(chunks.high))) begin
        clamped = chunks.high;
      end else begin
        clamped = ChunkWidth'(chunk);
      end
      right_part[bank] = {
        wrap_right(
          (RightSlotWidth + 1)'(right_slot_low) + (RightSlotWidth + 1)'(clamped - chunks.right_low)
        ),
        word[2]
      };
    end

    // Left words are 16 bytes and a chunk holds four of them
    first_word = WordWidth'(left_start >>> 4);
    for (int bank = 0; bank < LeftWordBanks; bank++) begin
      offset = {1'b0, 1'(bank) ^ first_word[0]};
      word   = first_word + WordWidth'(offset);
      chunk  = word >>> 2;
      if (chunk < $signed(WordWidth'(chunks.left_low))) begin
        clamped = chunks.left_low;
      end else if (chunk > $signed(WordWidth'(chunks.high))) begin
        clamped = chunks.high;
      end else begin
        clamped = ChunkWidth'(chunk);
      end
      left_part[bank] = {
        1'b0,
        wrap_left(
          (LeftSlotWidth + 1)'(left_slot_low) + (LeftSlotWidth + 1)'(clamped - chunks.left_low)
        ),
        word[1]
      };
    end

    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int word_bank = 0; word_bank < RightWordBanks; word_bank++) begin
        right_addr[bank][word_bank] = RightAddrWidth'(bank_row[bank] * RightRowStride)
                                    + RightAddrWidth'(right_part[word_bank]);
      end
      for (int word_bank = 0; word_bank < LeftWordBanks; word_bank++) begin
        left_addr[bank][word_bank] = LeftAddrWidth'(bank_row[bank] * LeftRowStride)
                                   + LeftAddrWidth'(left_part[word_bank]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer read stage
  // ---------------------------------------------------------------------------
  logic                                                                held_pair_end;
  logic                                                                held_ctx;
  logic                                                                held_pair_bit;
  logic                                                                held_last_pair;
  pair_chunks_t                                                        held_next_chunks;
  logic         [RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] held_right_addr;
  logic         [RowBanks-1:0][ LeftWordBanks-1:0][ LeftAddrWidth-1:0] held_left_addr;

  logic                                                                held_valid;
  cost_item_t                                                          held_item;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
    end else if (advance) begin
      held_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      held_item        <= next_item;
      held_right_addr  <= right_addr;
      held_left_addr   <= left_addr;
      held_pair_end    <= pair_end;
      held_ctx         <= ctx_index;
      held_pair_bit    <= pair_bit;
      held_last_pair   <= last_pair;
      held_next_chunks <= next_chunks;
    end
  end

  always_comb begin
    item       = held_item;
    item.valid = held_valid;
  end

  assign right_read_en   = advance ? fire : held_valid;
  assign left_read_en    = right_read_en;
  assign right_read_addr = advance ? right_addr : held_right_addr;
  assign left_read_addr  = advance ? left_addr : held_left_addr;

  logic unused_inputs;
  assign unused_inputs = ^{job.height, job.census, job.w_census, job.w_ad, job.ad_thresh,
                           job.left_base, job.right_base, job.img_stride, ctx.buf_rows,
                           ctx.first_image_row, ctx.right_row_addr, ctx.left_row_addr,
                           ctx.right_first,
                           ctx.left_first, ctx.chunk_last, ctx.right_group, ctx.left_group,
                           held_next_chunks.high};

  assign release_valid = advance && held_valid && held_pair_end;
  assign release_ctx = held_ctx;
  assign release_pair_bit = held_pair_bit;
  assign release_last_pair = held_last_pair;
  assign release_right_next_low = held_next_chunks.right_low;
  assign release_left_next_low = held_next_chunks.left_low;

endmodule
