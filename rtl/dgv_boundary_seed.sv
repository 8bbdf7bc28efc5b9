// =============================================================================
// dgv_boundary_seed.sv
// Parent seed reads turned into seed columns
// =============================================================================

// The parent window is read in chunks of 16 parent columns, one beat of each
// parent row, into one of two chunk slots of a RAM. A column is then gathered
// from the RAM a row per cycle. One parent column serves a column pair of the
// tile, on which the store spends T zigzags of 2L + 4 cycles or more, so about
// 37 cycles a column keeps ahead of the front once the window is full.
module dgv_boundary_seed
  import dgv_pkg::*;
#(
    parameter int TagWidth = 4,
    parameter int SeedRows = NumPe / 2 + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile
    input  logic               start,
    input  logic               seeded,
    input  addr_t              map_addr,
    input  logic  [XWidth-1:0] x0,
    input  logic  [XWidth-1:0] cols,
    input  logic  [YWidth-1:0] y0,
    input  logic  [RowWidth:0] rows,
    input  logic  [XWidth-1:0] level_width,
    input  logic  [YWidth-1:0] level_height,
    output logic               busy,
    output logic               finished,

    // Read port
    output logic                     req_valid,
    input  logic                     req_ready,
    output addr_t                    req_addr,
    output logic  [             4:0] req_beats,
    output logic  [    TagWidth-1:0] req_tag,
    input  logic                     data_valid,
    input  logic  [AxiDataWidth-1:0] data,
    input  logic                     data_last,
    input  logic  [    TagWidth-1:0] data_tag,

    // Seed columns
    output logic                               seed_valid,
    input  logic                               seed_ready,
    output logic [  XWidth-1:0]                seed_col,
    output logic [SeedRows-1:0][SeedWidth-1:0] seed_data
);

  localparam int Entries = 1 << TagWidth;
  localparam int RowBits = 6;
  localparam int SlotAddr = RowBits + 1;
  localparam int ChunkBits = 4;
  localparam int RowStrideWidth = XWidth;
  localparam int RowOffsetWidth = YWidth + RowStrideWidth;

  typedef enum logic [2:0] {
    StateIdle,
    StateWindow,
    StateOffset,
    StateFirstRow,
    StateRun
  } state_e;

  state_e                      state_q;

  // ---------------------------------------------------------------------------
  // Parent window
  // ---------------------------------------------------------------------------
  logic   [        XWidth-1:0] x0_q;
  logic   [        XWidth-1:0] cols_q;
  logic   [        YWidth-1:0] y0_q;
  logic   [        RowWidth:0] rows_q;
  logic   [        XWidth-1:0] width_q;
  logic   [        YWidth-1:0] height_q;
  addr_t                       map_addr_q;
  logic   [        XWidth-1:0] first_col_q;
  logic   [        XWidth-1:0] last_col_q;
  logic   [        YWidth-1:0] first_row_q;
  logic   [       RowBits-1:0] last_row_q;
  logic   [RowStrideWidth-1:0] stride_q;
  addr_t                       row_offset_q;

  always_ff @(posedge clk) begin
    if (start) begin
      x0_q       <= x0;
      cols_q     <= cols;
      y0_q       <= y0;
      rows_q     <= rows;
      width_q    <= level_width;
      height_q   <= level_height;
      map_addr_q <= map_addr;
    end
  end

  // Columns and rows of the tile and its outside neighbours, halved
  always_ff @(posedge clk) begin
    logic [  XWidth:0] x_end;
    logic [  YWidth:0] y_end;
    logic [YWidth-1:0] y_first;
    logic [YWidth-1:0] y_last;
    logic [XWidth-1:0] parent_width;
    if (state_q == StateWindow) begin
      x_end        = {1'b0, x0_q} + {1'b0, cols_q};
      y_end        = {1'b0, y0_q} + (YWidth + 1)'(rows_q);
      y_first      = (y0_q == '0) ? '0 : y0_q - 1'b1;
      y_last       = (y_end > (YWidth + 1)'(height_q - 1'b1)) ? height_q - 1'b1 : YWidth'(y_end);
      parent_width = (width_q + 1'b1) >> 1;
      first_col_q <= ((x0_q == '0) ? '0 : x0_q - 1'b1) >> 1;
      last_col_q   <= ((x_end > (XWidth + 1)'(width_q - 1'b1)) ? width_q - 1'b1 : XWidth'(x_end)) >> 1;
      first_row_q <= y_first >> 1;
      last_row_q <= RowBits'((y_last >> 1) - (y_first >> 1));
      stride_q <= (parent_width + RowStrideWidth'(15)) & ~RowStrideWidth'(15);
    end
    if (state_q == StateOffset) begin
      row_offset_q <= addr_t'(RowOffsetWidth'(first_row_q) * RowOffsetWidth'(stride_q)) + addr_t'({first_col_q[XWidth-1:ChunkBits], 4'b0});
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk reads
  // ---------------------------------------------------------------------------
  logic                                     fill_active_q;
  logic                                     fill_slot_q;
  logic  [       RowBits-1:0]               fill_row_q;
  logic  [XWidth-1:ChunkBits]               fill_chunk_q;
  addr_t                                    fill_addr_q;
  addr_t                                    chunk_addr_q;
  logic  [               1:0]               slot_free_q;
  logic  [               1:0][   RowBits:0] slot_count_q;
  logic  [               1:0]               slot_ready;
  logic  [      TagWidth-1:0]               tail_q;
  logic  [       Entries-1:0]               entry_busy;
  logic  [       Entries-1:0][SlotAddr-1:0] entry_place;
  logic                                     issue;
  logic                                     chunk_issued;
  logic                                     slot_release;
  logic                                     release_slot;

  assign issue = fill_active_q && (!req_valid || req_ready) && !entry_busy[tail_q]
              && ((fill_row_q != '0) || slot_free_q[fill_slot_q]);
  assign chunk_issued = issue && (fill_row_q == last_row_q);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_ready
    assign slot_ready[slot] = !slot_free_q[slot]
                            && (slot_count_q[slot] == {1'b0, last_row_q} + 1'b1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_active_q <= 1'b0;
      req_valid     <= 1'b0;
      tail_q        <= '0;
      slot_free_q   <= '1;
    end else begin
      if (state_q == StateFirstRow) begin
        fill_active_q <= 1'b1;
        fill_slot_q   <= 1'b0;
        fill_row_q    <= '0;
        fill_chunk_q  <= first_col_q[XWidth-1:ChunkBits];
        fill_addr_q   <= map_addr_q + row_offset_q;
        chunk_addr_q  <= map_addr_q + row_offset_q;
      end else if (issue) begin
        fill_row_q  <= fill_row_q + 1'b1;
        fill_addr_q <= fill_addr_q + addr_t'(stride_q);
        if (chunk_issued) begin
          fill_row_q   <= '0;
          fill_slot_q  <= !fill_slot_q;
          fill_chunk_q <= fill_chunk_q + 1'b1;
          fill_addr_q  <= chunk_addr_q + addr_t'(BeatBytes);
          chunk_addr_q <= chunk_addr_q + addr_t'(BeatBytes);
          if (fill_chunk_q == last_col_q[XWidth-1:ChunkBits]) fill_active_q <= 1'b0;
        end
      end
      if (issue) begin
        req_valid <= 1'b1;
        tail_q    <= tail_q + 1'b1;
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end
      if (issue && fill_row_q == '0) slot_free_q[fill_slot_q] <= 1'b0;
      if (slot_release) slot_free_q[release_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_addr  <= fill_addr_q;
      req_beats <= 5'd1;
      req_tag   <= tail_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Returning beats
  // ---------------------------------------------------------------------------
  logic                    beat_valid_q;
  logic [    TagWidth-1:0] beat_tag_q;
  logic [AxiDataWidth-1:0] beat_data_q;
  logic [    SlotAddr-1:0] beat_place;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      beat_tag_q  <= data_tag;
      beat_data_q <= data;
    end
  end

  assign beat_place = entry_place[beat_tag_q];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_busy <= '0;
    end else begin
      if (beat_valid_q) entry_busy[beat_tag_q] <= 1'b0;
      if (issue) entry_busy[tail_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) entry_place[tail_q] <= {fill_slot_q, fill_row_q};
  end

  // A slot counts its beats from the chunk's first request to its release
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_count_q <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_release && release_slot == 1'(slot)) begin
          slot_count_q[slot] <= '0;
        end else if (beat_valid_q && beat_place[SlotAddr-1] == 1'(slot)) begin
          slot_count_q[slot] <= slot_count_q[slot] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column gathering
  // ---------------------------------------------------------------------------
  logic                                   drain_active_q;
  logic                                   drain_slot_q;
  logic [      XWidth-1:0]                drain_col_q;
  logic                                   gather_busy_q;
  logic [     RowBits-1:0]                gather_row_q;
  logic                                   gather_start;
  logic                                   gather_last;
  logic                                   read_valid_q;
  logic                                   read_last_q;
  logic [     RowBits-1:0]                read_row_q;
  logic [   ChunkBits-1:0]                read_byte_q;
  logic [      XWidth-1:0]                read_col_q;
  logic [AxiDataWidth-1:0]                ram_data;
  logic [    SeedRows-1:0][SeedWidth-1:0] gathered_q;
  logic [      XWidth-1:0]                gathered_col_q;
  logic                                   gathered_valid_q;
  logic                                   transfer;

  assign gather_start = drain_active_q && !gather_busy_q && !read_valid_q && !gathered_valid_q
                     && slot_ready[drain_slot_q];
  assign gather_last = gather_busy_q && (gather_row_q == last_row_q);
  assign slot_release = gather_last
                     && ((drain_col_q[ChunkBits-1:0] == '1) || (drain_col_q == last_col_q));
  assign release_slot = drain_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_active_q <= 1'b0;
      gather_busy_q  <= 1'b0;
      read_valid_q   <= 1'b0;
    end else begin
      read_valid_q <= gather_busy_q;
      if (state_q == StateFirstRow) begin
        drain_active_q <= 1'b1;
        drain_slot_q   <= 1'b0;
        drain_col_q    <= first_col_q;
      end
      if (gather_start) begin
        gather_busy_q <= 1'b1;
        gather_row_q  <= '0;
      end else if (gather_busy_q) begin
        gather_row_q <= gather_row_q + 1'b1;
        if (gather_last) begin
          gather_busy_q <= 1'b0;
          drain_col_q   <= drain_col_q + 1'b1;
          if (slot_release) drain_slot_q <= !drain_slot_q;
          if (drain_col_q == last_col_q) drain_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_last_q <= gather_last;
    read_row_q  <= gather_row_q;
    read_byte_q <= drain_col_q[ChunkBits-1:0];
    read_col_q  <= drain_col_q;
  end

  dgv_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(1 << SlotAddr)
  ) u_chunks (
      .clk       (clk),
      .write_en  (beat_valid_q),
      .write_addr(beat_place),
      .write_data(beat_data_q),
      .write_mask('1),
      .read_en   (gather_busy_q),
      .read_addr ({drain_slot_q, gather_row_q}),
      .read_data (ram_data)
  );

  assign transfer = gathered_valid_q && (!seed_valid || seed_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gathered_valid_q <= 1'b0;
      seed_valid       <= 1'b0;
    end else begin
      if (read_valid_q && read_last_q) begin
        gathered_valid_q <= 1'b1;
      end else if (transfer) begin
        gathered_valid_q <= 1'b0;
      end
      if (transfer) begin
        seed_valid <= 1'b1;
      end else if (seed_ready) begin
        seed_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      gathered_q[read_row_q] <= ram_data[read_byte_q*SeedWidth+:SeedWidth];
      if (read_last_q) gathered_col_q <= read_col_q;
    end
    if (transfer) begin
      seed_data <= gathered_q;
      seed_col  <= gathered_col_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile sequence
  // ---------------------------------------------------------------------------
  logic last_taken;

  assign last_taken = seed_valid && seed_ready && (seed_col == last_col_q) && !drain_active_q
                   && !gathered_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q  <= StateIdle;
      finished <= 1'b0;
    end else begin
      finished <= 1'b0;
      unique case (state_q)
        StateIdle: begin
          if (start) begin
            state_q  <= seeded ? StateWindow : StateIdle;
            finished <= !seeded;
          end
        end
        StateWindow:   state_q <= StateOffset;
        StateOffset:   state_q <= StateFirstRow;
        StateFirstRow: state_q <= StateRun;
        default: begin
          if (last_taken) begin
            state_q  <= StateIdle;
            finished <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy = (state_q != StateIdle);

  logic unused_inputs;
  assign unused_inputs = data_last;

endmodule
