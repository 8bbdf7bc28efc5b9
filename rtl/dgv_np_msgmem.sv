// =============================================================================
// dgv_np_msgmem.sv
// Message banks: row and floor(x/2) parity, spinning slots
// =============================================================================

module dgv_np_msgmem
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = GroupRows
) (
    input logic           clk,
    input logic           rst_n,
    input np_group_tile_t tile,

    // First row of the group
    input logic [RowWidth-1:0] first_row,

    // Reads, stages 2 to 4
    input  np_beat_t                                             beat_s2,
    input  np_beat_t                                             beat_s4,
    input  np_group_zig_t                                        zig_s2,
    input  np_group_zig_t                                        zig_s4,
    output logic          [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] lane_msg,

    // Values of edges that leave the tile, and the sides whose border slots
    // are kept in the banks for the second pass
    input logic [    Rows-1:0][NumEdges-1:0][MsgWidth-1:0] outer_msg,
    input logic [NumEdges-1:0]                             border_bank,
    input logic [    Rows-1:0][NumEdges-1:0][MsgWidth-1:0] init_msg,

    // Write-back
    input np_beat_t                                             beat_out,
    input np_group_zig_t                                        zig_out,
    input np_beat_t                                             beat_write,
    input np_group_zig_t                                        zig_write,
    input logic          [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] out_msg,

    // Rows across the group's edges
    input  logic [         1:0][MsgWidth-1:0] north_bank,
    input  logic [MsgWidth-1:0]               north_msg,
    input  logic [         1:0][MsgWidth-1:0] south_bank,
    input  logic [MsgWidth-1:0]               south_msg,
    output logic [         1:0][MsgWidth-1:0] top_bank,
    output logic [         1:0][MsgWidth-1:0] bottom_bank
);

  // Bank ports
  logic [2*Rows-1:0]                   bank_write_en;
  logic [2*Rows-1:0][MsgAddrWidth-1:0] bank_write_addr;
  logic [2*Rows-1:0][    NumEdges-1:0] bank_write_mask;
  logic [2*Rows-1:0]                   bank_read_en;
  logic [2*Rows-1:0][MsgAddrWidth-1:0] bank_read_addr;

  localparam int Banks = 2 * Rows;

  logic unused_inputs;

  assign unused_inputs = ^{tile, beat_s2, beat_s4, zig_s2, zig_s4, beat_out, zig_out, beat_write,
                          zig_write};

  typedef logic [NumEdges-1:0][MsgWidth-1:0] word_t;

  function automatic logic lane_odd(input int r, input logic parity);
    return (r % 2 == 1) ^ parity;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank addresses (stage 2) and reads (stage 3)
  // ---------------------------------------------------------------------------
  // Every bank of one kind (row parity, floor(x/2) parity) holds the same
  // position in a zigzag, so one registered address per kind drives them all,
  // and the write-back reuses it.
  logic [     1:0][1:0][MsgAddrWidth-1:0] kind_addr_s3;
  logic [     1:0][1:0]                   kind_read_s3;
  logic [Rows-1:0]                        row_in_tile;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        logic odd;
        odd = q[0] ^ tile.parity;
        kind_addr_s3[q][p] <= zig_s2.pos_base[zig_s2.bank_index[odd][p]] + MsgAddrWidth'(beat_s2.d);
        kind_read_s3[q][p] <= beat_s2.valid && zig_s2.bank_active[odd][p]
            && !(zig_s2.first_level && !beat_s2.second);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      row_in_tile[r] = ((RowWidth + 1)'(int'(first_row) + r) < tile.rows);
    end
  end

  word_t [Banks-1:0] read_data;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_read_en[b]   = kind_read_s3[(b/2)%2][b%2] && row_in_tile[b/2];
      bank_read_addr[b] = kind_addr_s3[(b/2)%2][b%2];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane messages (stage 4)
  // ---------------------------------------------------------------------------
  // The first pass of level 1 reads the initial message, so the banks are never
  // cleared between sweeps. Edges that leave the tile present the outer value,
  // except on the second pass of a west or east border slot kept in the banks.
  word_t [Rows-1:0] lane_next;

  always_comb begin
    lane_next = '0;
    for (int r = 0; r < Rows; r++) begin
      logic                 odd;
      logic  [  RowWidth:0] row;
      logic  [NumEdges-1:0] in_tile;
      word_t                own;
      logic  [MsgWidth-1:0] left_east;
      logic  [MsgWidth-1:0] right_west;
      logic  [MsgWidth-1:0] from_above;
      logic  [MsgWidth-1:0] from_below;

      odd                = lane_odd(r, tile.parity);
      row                = (RowWidth + 1)'(int'(first_row) + r);

      in_tile[EdgeNorth] = (int'(first_row) + r != 0);
      in_tile[EdgeEast]  = zig_s4.east_in[odd];
      in_tile[EdgeSouth] = (row + 1 < tile.rows);
      in_tile[EdgeWest]  = zig_s4.west_in[odd];

      own                = read_data[2*r+int'(zig_s4.pos_parity[1+odd])];
      left_east          = read_data[2*r+int'(zig_s4.pos_parity[{1'b0, odd}])][EdgeEast];
      right_west         = read_data[2*r+int'(zig_s4.pos_parity[2+odd])][EdgeWest];
      if (r == 0) begin
        from_above = north_bank[zig_s4.pos_parity[1+odd]];
      end else begin
        from_above = read_data[2*(r-1)+int'(zig_s4.pos_parity[1+odd])][EdgeSouth];
      end
      if (r == Rows - 1) begin
        from_below = south_bank[zig_s4.pos_parity[1+odd]];
      end else begin
        from_below = read_data[2*(r+1)+int'(zig_s4.pos_parity[1+odd])][EdgeNorth];
      end

      if (zig_s4.centralized) begin
        lane_next[r] = own;
      end else begin
        lane_next[r][EdgeNorth] = from_above;
        lane_next[r][EdgeEast]  = right_west;
        lane_next[r][EdgeSouth] = from_below;
        lane_next[r][EdgeWest]  = left_east;
      end

      for (int j = 0; j < NumEdges; j++) begin
        if (!zig_s4.col_ok[odd] || (row >= tile.rows)) begin
          lane_next[r][j] = '0;
        end else if (!in_tile[j]) begin
          if (!(beat_s4.second && border_bank[j])) begin
            lane_next[r][j] = outer_msg[r][j];
          end
        end else if (zig_s4.first_level && !beat_s4.second) begin
          lane_next[r][j] = init_msg[r][j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_msg <= lane_next;
  end

  // ---------------------------------------------------------------------------
  // Write addresses: the read address of the same beat
  // ---------------------------------------------------------------------------
  logic [1:0][1:0][MsgAddrWidth-1:0] addr_line[PeMsgLatency+2];

  always_ff @(posedge clk) begin
    addr_line[0] <= kind_addr_s3;
    for (int k = 1; k <= PeMsgLatency + 1; k++) begin
      addr_line[k] <= addr_line[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Write masks
  // ---------------------------------------------------------------------------
  // A centralized zigzag writes the four slots of its own positions, and a
  // distributed one three slots of one word (from three lanes) and one of the
  // other. The masks depend on the zigzag alone. They are loaded from zig_out
  // when zig_write is, a cycle before the first write-back, so that each mask
  // bit, which drives 32 macro pins, leaves a register.
  logic                    start_out;
  logic [PeMsgLatency-2:0] first_line;
  logic [       Banks-1:0] write_open;

  assign start_out = beat_out.valid && beat_out.first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_line <= '0;
    end else begin
      first_line <= (PeMsgLatency - 1)'({first_line, start_out});
    end
  end

  always_ff @(posedge clk) begin
    if (first_line[PeMsgLatency-2]) begin
      for (int b = 0; b < Banks; b++) begin
        int                  r;
        int                  p;
        logic                odd;
        logic [  RowWidth:0] row;
        logic                lane_ok;
        logic                above_ok;
        logic                below_ok;
        logic                active;
        logic [NumEdges-1:0] slots;

        r        = b / 2;
        p        = b % 2;
        odd      = lane_odd(r, tile.parity);
        row      = (RowWidth + 1)'(int'(first_row) + r);
        lane_ok  = (row < tile.rows) && zig_out.col_ok[odd];
        above_ok = (int'(first_row) + r != 0) && zig_out.col_ok[!odd];
        below_ok = (row + 1 < tile.rows) && zig_out.col_ok[!odd];
        active   = lane_ok && zig_out.bank_active[odd][p];

        slots    = '0;
        if (zig_out.centralized) begin
          slots[EdgeNorth] = active && (int'(first_row) + r != 0);
          slots[EdgeEast]  = active && (zig_out.east_in[odd] || border_bank[EdgeEast]);
          slots[EdgeSouth] = active && (row + 1 < tile.rows);
          slots[EdgeWest]  = active && (zig_out.west_in[odd] || border_bank[EdgeWest]);
        end else if (zig_out.bank_index[odd][p] == 2'(odd)) begin
          // Word west of the lane's node
          slots[EdgeEast] = lane_ok && (zig_out.west_in[odd] || border_bank[EdgeWest]);
          if (odd) begin
            slots[EdgeNorth] = above_ok;
            slots[EdgeSouth] = below_ok;
          end
        end else begin
          // Word east of the lane's node
          slots[EdgeWest] = lane_ok && (zig_out.east_in[odd] || border_bank[EdgeEast]);
          if (!odd) begin
            slots[EdgeNorth] = above_ok;
            slots[EdgeSouth] = below_ok;
          end
        end

        bank_write_mask[b] <= slots;
        write_open[b]      <= (row < tile.rows) && (slots != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write words
  // ---------------------------------------------------------------------------
  // Each slot has one source per phase, and the mask picks the slots that are
  // written.
  word_t [Banks-1:0] write_data;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      int r;

      r             = b / 2;

      write_data[b] = out_msg[r];
      if (!zig_write.centralized) begin
        write_data[b][EdgeNorth] = (r == 0) ? north_msg : out_msg[r-1][EdgeSouth];
        write_data[b][EdgeEast]  = out_msg[r][EdgeWest];
        write_data[b][EdgeSouth] = (r == Rows - 1) ? south_msg : out_msg[r+1][EdgeNorth];
        write_data[b][EdgeWest]  = out_msg[r][EdgeEast];
      end

      bank_write_en[b]   = beat_write.valid && write_open[b];
      bank_write_addr[b] = addr_line[PeMsgLatency+1][r%2][b%2];
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_edge
    assign top_bank[p]    = read_data[p][EdgeNorth];
    assign bottom_bank[p] = read_data[2*(Rows-1)+p][EdgeSouth];
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    dgv_ram_1r1w #(
        .Width    (MsgWordWidth),
        .Depth    (MsgBankDepth),
        .MaskWidth(NumEdges)
    ) u_ram (
        .clk       (clk),
        .write_en  (bank_write_en[b]),
        .write_addr(bank_write_addr[b]),
        .write_data(write_data[b]),
        .write_mask(bank_write_mask[b]),
        .read_en   (bank_read_en[b]),
        .read_addr (bank_read_addr[b]),
        .read_data (read_data[b])
    );
  end

endmodule
