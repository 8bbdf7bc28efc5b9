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
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                flush,
    input  logic                                                                advance,
    input  cost_item_t                                                          item_in,
    input  logic       [  RowBanks-1:0][RightWordBanks-1:0][RightWordWidth-1:0] right_data,
    input  logic       [  RowBanks-1:0][ LeftWordBanks-1:0][ LeftWordWidth-1:0] left_data,
    output cost_item_t                                                          item_out,
    output logic       [WindowRows-1:0][   RightWindow-1:0][    PixelWidth-1:0] right_window,
    output logic       [WindowRows-1:0][    LeftWindow-1:0][    PixelWidth-1:0] left_window
);

  logic [RowBanks-1:0][BlockBytes-1:0][PixelWidth-1:0] right_block;
  logic [RowBanks-1:0][BlockBytes-1:0][PixelWidth-1:0] left_block;
  logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_next;
  logic [WindowRows-1:0][LeftWindow-1:0][PixelWidth-1:0] left_next;
  logic [BlockShift-1:0] right_rotate;
  logic [BlockShift-1:0] left_rotate;

  assign right_block  = right_data;
  assign left_block   = left_data;
  assign right_rotate = item_in.right_start[BlockShift-1:0];
  assign left_rotate  = item_in.left_start[BlockShift-1:0];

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

  logic       valid_q;
  cost_item_t item_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= item_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q       <= item_in;
      right_window <= right_next;
      left_window  <= left_next;
    end
  end

  always_comb begin
    item_out       = item_q;
    item_out.valid = valid_q;
  end

endmodule
