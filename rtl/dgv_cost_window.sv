// =============================================================================
// dgv_cost_window.sv
// Census pixel windows from the buffer read data
// =============================================================================

// The four right banks (two left banks) of a row bank return 32 bytes in bank
// order, where byte b holds column c with c mod 32 = b. Each window is that
// block rotated to its first column. Row banks are turned into window rows.
module dgv_cost_window
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input  logic                                                                      clk,
    input  logic                                                                      rst_n,
    input  logic                                                                      flush,
    input  logic                                                                      advance,
    input  logic             [BlockShift-1:0]                                         width_low,
    input  cost_item_t                                                                item_in,
    input  logic             [  RowBanks-1:0][RightWordBanks-1:0][RightWordWidth-1:0] right_data,
    input  logic             [  RowBanks-1:0][ LeftWordBanks-1:0][ LeftWordWidth-1:0] left_data,
    output cost_item_t                                                                item_out,
    output logic             [WindowRows-1:0][   RightWindow-1:0][    PixelWidth-1:0] right_window,
    output logic             [WindowRows-1:0][    LeftWindow-1:0][    PixelWidth-1:0] left_window,
    output cost_right_edge_t                                                          right_edge,
    output cost_left_edge_t                                                           left_edge
);

  logic [RowBanks-1:0][BlockBytes-1:0][PixelWidth-1:0] right_block;
  logic [RowBanks-1:0][BlockBytes-1:0][PixelWidth-1:0] left_block;
  logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_next;
  logic [WindowRows-1:0][LeftWindow-1:0][PixelWidth-1:0] left_next;
  logic [WindowRows-1:0][PixelWidth-1:0] right_low_next;
  logic [WindowRows-1:0][PixelWidth-1:0] right_high_next;
  logic [WindowRows-1:0][PixelWidth-1:0] left_low_next;
  logic [WindowRows-1:0][PixelWidth-1:0] left_high_next;
  logic [RightWindow-1:0] right_low_select_next;
  logic [RightWindow-1:0] right_high_select_next;
  logic [LeftWindow-1:0] left_low_select_next;
  logic [LeftWindow-1:0] left_high_select_next;
  logic [BlockShift-1:0] right_rotate;
  logic [BlockShift-1:0] left_rotate;
  logic [BlockShift-1:0] last_byte;

  assign right_block  = right_data;
  assign left_block   = left_data;
  assign right_rotate = item_in.right_start[BlockShift-1:0];
  assign left_rotate  = item_in.left_start[BlockShift-1:0];
  assign last_byte    = width_low - BlockShift'(1);

  // ---------------------------------------------------------------------------
  // Rotated windows
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int window_row = 0; window_row < WindowRows; window_row++) begin
      logic [RowBankWidth-1:0] bank;
      bank = item_in.row_bank + RowBankWidth'(window_row);
      for (int position = 0; position < RightWindow; position++) begin
        right_next[window_row][position] =
            right_block[bank][BlockShift'(right_rotate + BlockShift'(position))];
      end
      for (int position = 0; position < LeftWindow; position++) begin
        left_next[window_row][position] =
            left_block[bank][BlockShift'(left_rotate + BlockShift'(position))];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge pixels and copy selects
  // ---------------------------------------------------------------------------
  // Column 0 is always in byte 0 of a block and column W0 - 1 in byte
  // (W0 - 1) mod 32, so the edge pixels need no rotation, and the byte of
  // W0 - 1 is picked in every bank ahead of the bank mux. A window wholly left
  // of column 0 (or right of W0 - 1) copies its own last (or first) pixel
  // instead, which the census stage selects by the flags below.
  logic [RowBanks-1:0][PixelWidth-1:0] right_last;
  logic [RowBanks-1:0][PixelWidth-1:0] left_last;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      right_last[bank] = right_block[bank][last_byte];
      left_last[bank]  = left_block[bank][last_byte];
    end
  end

  always_comb begin
    for (int window_row = 0; window_row < WindowRows; window_row++) begin
      logic [RowBankWidth-1:0] bank;
      bank = item_in.row_bank + RowBankWidth'(window_row);
      right_low_next[window_row] = right_block[bank][0];
      right_high_next[window_row] = right_last[bank];
      left_low_next[window_row] = left_block[bank][0];
      left_high_next[window_row] = left_last[bank];
    end
    for (int position = 0; position < RightWindow; position++) begin
      right_low_select_next[position]  = EdgeWidth'(position) < item_in.right_low_edge;
      right_high_select_next[position] = EdgeWidth'(position) >= item_in.right_high_edge;
    end
    for (int position = 0; position < LeftWindow; position++) begin
      left_low_select_next[position]  = EdgeWidth'(position) < item_in.left_low_edge;
      left_high_select_next[position] = EdgeWidth'(position) >= item_in.left_high_edge;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  logic                                         valid_q;
  cost_item_t                                   item_q;
  logic       [ WindowRows-1:0][PixelWidth-1:0] right_low_pixel;
  logic       [ WindowRows-1:0][PixelWidth-1:0] right_high_pixel;
  logic       [RightWindow-1:0]                 right_low_select;
  logic       [RightWindow-1:0]                 right_high_select;
  logic       [ WindowRows-1:0][PixelWidth-1:0] left_low_pixel;
  logic       [ WindowRows-1:0][PixelWidth-1:0] left_high_pixel;
  logic       [ LeftWindow-1:0]                 left_low_select;
  logic       [ LeftWindow-1:0]                 left_high_select;
  logic                                         right_low_full;
  logic                                         right_high_empty;
  logic                                         left_low_full;
  logic                                         left_high_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= item_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q            <= item_in;
      right_window      <= right_next;
      left_window       <= left_next;
      right_low_pixel   <= right_low_next;
      right_high_pixel  <= right_high_next;
      right_low_select  <= right_low_select_next;
      right_high_select <= right_high_select_next;
      left_low_pixel    <= left_low_next;
      left_high_pixel   <= left_high_next;
      left_low_select   <= left_low_select_next;
      left_high_select  <= left_high_select_next;
      right_low_full    <= item_in.right_low_edge > EdgeWidth'(RightWindow - 1);
      right_high_empty  <= item_in.right_high_edge == '0;
      left_low_full     <= item_in.left_low_edge > EdgeWidth'(LeftWindow - 1);
      left_high_empty   <= item_in.left_high_edge == '0;
    end
  end

  always_comb begin
    item_out       = item_q;
    item_out.valid = valid_q;
  end

  assign right_edge = '{
          low_pixel: right_low_pixel,
          high_pixel: right_high_pixel,
          low_select: right_low_select,
          high_select: right_high_select,
          low_full: right_low_full,
          high_empty: right_high_empty
      };
  assign left_edge = '{
          low_pixel: left_low_pixel,
          high_pixel: left_high_pixel,
          low_select: left_low_select,
          high_select: left_high_select,
          low_full: left_low_full,
          high_empty: left_high_empty
      };

endmodule
