// =============================================================================
// dgv_cost_pixbuf.sv
// Pixel buffers of both images in row and word banks
// =============================================================================

// Buffer row r sits in row bank r mod 8, so the seven rows of a census window
// are read in one cycle. A beat of 16 bytes fills two right words or one left
// word of one row bank.
module dgv_cost_pixbuf
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input  logic                                                              clk,
    // Writes from returning beats
    input  logic                                                              write_valid,
    input  logic                                                              write_right,
    input  logic [  RowBankWidth-1:0]                                         write_bank,
    input  logic                                                              write_odd,
    input  logic [RightAddrWidth-1:0]                                         write_right_addr,
    input  logic [ LeftAddrWidth-1:0]                                         write_left_addr,
    input  logic [  AxiDataWidth-1:0]                                         write_data,
    // Reads of one item
    input  logic                                                              right_read_en,
    input  logic [      RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] right_read_addr,
    output logic [      RowBanks-1:0][RightWordBanks-1:0][RightWordWidth-1:0] right_read_data,
    input  logic                                                              left_read_en,
    input  logic [      RowBanks-1:0][ LeftWordBanks-1:0][ LeftAddrWidth-1:0] left_read_addr,
    output logic [      RowBanks-1:0][ LeftWordBanks-1:0][ LeftWordWidth-1:0] left_read_data
);

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_row_bank
    logic bank_write;

    assign bank_write = write_valid && write_bank == RowBankWidth'(bank);

    // Right words: beat q holds words 2q and 2q + 1 of its chunk
    for (genvar word_bank = 0; word_bank < RightWordBanks; word_bank++) begin : g_right
      logic write_en;

      assign write_en = bank_write && write_right && write_odd == 1'(word_bank / 2);

      dgv_ram_1r1w #(
          .Width(RightWordWidth),
          .Depth(RightDepth)
      ) u_ram (
          .clk       (clk),
          .write_en  (write_en),
          .write_addr(write_right_addr),
          .write_data(write_data[(word_bank%2)*RightWordWidth+:RightWordWidth]),
          .write_mask('1),
          .read_en   (right_read_en),
          .read_addr (right_read_addr[bank][word_bank]),
          .read_data (right_read_data[bank][word_bank])
      );
    end

    // Left words: beat q is word q of its chunk
    for (genvar word_bank = 0; word_bank < LeftWordBanks; word_bank++) begin : g_left
      logic write_en;

      assign write_en = bank_write && !write_right && write_odd == 1'(word_bank);

      dgv_ram_1r1w #(
          .Width(LeftWordWidth),
          .Depth(LeftDepth)
      ) u_ram (
          .clk       (clk),
          .write_en  (write_en),
          .write_addr(write_left_addr),
          .write_data(write_data),
          .write_mask('1),
          .read_en   (left_read_en),
          .read_addr (left_read_addr[bank][word_bank]),
          .read_data (left_read_data[bank][word_bank])
      );
    end
  end

endmodule
