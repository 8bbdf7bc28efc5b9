// =============================================================================
// dgv_np_cost.sv
// Cost store: column-pair ring per row, 10-bit entries
// =============================================================================

module dgv_np_cost
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic            clk,
    input logic            rst_n,
          dgv_cost_if.sink cost_in,
    input np_tile_t        tile,
    input np_tile_t        writer_tile,
    input logic            start,
    input logic            writer_reset,
    input logic            writer_next,
    input logic            promote,
    input logic            tile_active,
    input logic            flushing,

    // Ring flow of the swept tile
    output logic                 writer_free,
    output logic [PairWidth-1:0] pairs_in,
    input  logic [PairWidth-1:0] pairs_freed,

    // Reads
    input  np_zig_t                                            zig_cost,
    input  logic                                               fetch_a,
    input  logic                                               fetch_b,
    input  logic     [$clog2(CostRamDepth)-1:0]                fetch_addr,
    input  np_beat_t                                           beat_s2,
    input  np_beat_t                                           beat_s3,
    output logic     [               NumPe-1:0][CostWidth-1:0] lane_cost,

    // RAM write ports, for the checker
    output logic [Rows/2-1:0]                           ram_write_en,
    output logic [Rows/2-1:0][$clog2(CostRamDepth)-1:0] ram_write_addr
);

  localparam int Rams = Rows / 2;
  localparam int RamAddrWidth = $clog2(CostRamDepth);

  logic                     unused_inputs;

  // ---------------------------------------------------------------------------
  // Beat acceptance
  // ---------------------------------------------------------------------------
  // Column pairs arrive in order, every row of a pair before the next pair, so
  // a beat always belongs to pair number pairs_accepted of the writer's tile.
  // A pair reserves its ring words with its first beat; the swept tile frees
  // them one pair a cycle as its fronts pass.
  logic [    PairWidth-1:0] pairs_accepted;
  logic [CostRingWidth-1:0] accept_ring;
  logic                     pair_open;
  logic [  CostRingWidth:0] words_used;
  logic [    PairWidth-1:0] freed;
  logic [    PairWidth-1:0] done_next;
  logic                     take;
  logic                     opens;
  logic                     completes;
  logic                     release_pair;
  logic                     room;

  assign room = (words_used + (CostRingWidth + 1)'(writer_tile.groups))
      <= (CostRingWidth + 1)'(CostRingDepth);
  assign cost_in.ready = flushing || (tile_active && (pairs_accepted < writer_tile.pairs)
      && (pair_open || room));
  assign writer_free = (pairs_accepted == writer_tile.pairs);
  assign take = cost_in.valid && cost_in.ready && !flushing;
  assign opens = take && !pair_open;
  assign completes = ((RowWidth + 1)'(cost_in.row) == writer_tile.rows - 1)
      && ((DispCntWidth)'(cost_in.d_base) + DispCntWidth'(CostLanes) >= writer_tile.disp_range);
  assign release_pair = tile_active && (freed != pairs_freed);

  logic                                                   write_valid;
  logic [       RowWidth:0]                               write_row;
  logic [       RowWidth:0]                               write_offset;
  logic                                                   write_wide;
  logic [CostRingWidth-1:0]                               write_ring;
  logic [  CostColumns-1:0][CostLanes-1:0][CostWidth-1:0] write_cost;
  logic                                                   took;
  logic                                                   took_next;

  // A pair counts as in once its last beat is taken: its write lands a cycle
  // later, and the first read of it can come no earlier than two cycles later
  assign took      = take && completes && !writer_next;
  assign took_next = take && completes && writer_next;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      pairs_accepted <= '0;
      accept_ring    <= '0;
      pair_open      <= 1'b0;
      words_used     <= '0;
      freed          <= '0;
      pairs_in       <= '0;
      done_next      <= '0;
      write_valid    <= 1'b0;
    end else begin
      write_valid <= take;
      if (writer_reset) begin
        pairs_accepted <= '0;
        accept_ring    <= '0;
        pair_open      <= 1'b0;
      end else if (take) begin
        pair_open <= !completes;
        if (completes) begin
          pairs_accepted <= pairs_accepted + 1;
          accept_ring    <= accept_ring + CostRingWidth'(writer_tile.groups);
        end
      end
      words_used <= words_used + (opens ? (CostRingWidth + 1)'(writer_tile.groups) : '0)
          - (release_pair ? (CostRingWidth + 1)'(tile.groups) : '0);

      // Completed pairs of the swept tile and of the tile after it
      if (start) begin
        pairs_in <= '0;
        freed    <= '0;
      end else if (promote) begin
        pairs_in <= done_next + PairWidth'(took_next);
        freed    <= '0;
      end else begin
        pairs_in <= pairs_in + PairWidth'(took);
        freed    <= freed + PairWidth'(release_pair);
      end
      if (writer_reset || promote) begin
        done_next <= '0;
      end else begin
        done_next <= done_next + PairWidth'(took_next);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      write_row    <= cost_in.row;
      write_offset <= writer_tile.high_offset;
      write_wide   <= writer_tile.wide;
      write_ring   <= writer_tile.ring_base + accept_ring + CostRingWidth'(cost_in.d_base >> 3);
      write_cost   <= cost_in.cost;
    end
  end

  // ---------------------------------------------------------------------------
  // Write words: low entries in the beat's row, high bits of a coarse level in
  // the row high_offset below it
  // ---------------------------------------------------------------------------
  logic [CostWordWidth-1:0] word_low;
  logic [CostWordWidth-1:0] word_high;
  logic [       RowWidth:0] high_row;

  always_comb begin
    for (int c = 0; c < CostColumns; c++) begin
      for (int k = 0; k < CostLanes; k++) begin
        word_low[(c*CostLanes+k)*CostEntryWidth+:CostEntryWidth] =
            write_cost[c][k][CostEntryWidth-1:0];
        word_high[(c*CostLanes+k)*CostEntryWidth+:CostEntryWidth] =
            CostEntryWidth'(write_cost[c][k][CostWidth-1:CostEntryWidth]);
      end
    end
    high_row = write_row + write_offset;
  end

  assign unused_inputs = ^{tile, writer_tile, beat_s2, beat_s3, high_row[0]};

  // ---------------------------------------------------------------------------
  // Reads: the two rows of a RAM fetch on alternate cycles
  // ---------------------------------------------------------------------------
  logic            fetched_a;
  logic            fetched_b;
  logic [Rows-1:0] row_enable;

  always_comb begin
    for (int s = 0; s < Rows; s++) begin
      logic [RowWidth:0] row;
      row = (RowWidth + 1)'(s);
      row_enable[s] = (row < tile.rows)
          || (tile.wide && (row >= tile.high_offset) && (row - tile.high_offset < tile.rows));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_a <= 1'b0;
      fetched_b <= 1'b0;
    end else begin
      fetched_a <= fetch_a;
      fetched_b <= fetch_b;
    end
  end

  logic [Rows-1:0][ CostHalfWidth-1:0] current;
  logic [Rows-1:0][CostEntryWidth-1:0] row_cost;
  logic [Rams-1:0][CostEntryWidth-1:0] early_cost;

  for (genvar g = 0; g < Rams; g++) begin : g_ram
    logic                     read_en;
    logic [ RamAddrWidth-1:0] read_addr;
    logic [CostWordWidth-1:0] read_data;
    logic                     write_low;
    logic                     write_high;

    assign read_en = (fetch_a && row_enable[2*g]) || (fetch_b && row_enable[2*g+1]);
    assign read_addr = fetch_addr;

    assign write_low = write_valid && (write_row[RowWidth:1] == RowWidth'(g));
    assign write_high = write_valid && write_wide && (high_row[RowWidth:1] == RowWidth'(g));
    assign ram_write_en[g] = write_low || write_high;
    assign ram_write_addr[g] = {write_row[0], write_ring};

    dgv_ram_1r1w #(
        .Width(CostWordWidth),
        .Depth(CostRamDepth)
    ) u_ram (
        .clk       (clk),
        .write_en  (ram_write_en[g]),
        .write_addr(ram_write_addr[g]),
        .write_data(write_low ? word_low : word_high),
        .write_mask('1),
        .read_en   (read_en),
        .read_addr (read_addr),
        .read_data (read_data)
    );

    // Column half of the node's column, then one entry per beat; the even row
    // picks its entry a stage early because its word arrives a cycle early
    always_ff @(posedge clk) begin
      if (fetched_a) begin
        current[2*g] <= read_data[zig_cost.col_half[tile.parity]*CostHalfWidth+:CostHalfWidth];
      end
      if (fetched_b) begin
        current[2*g+1] <= read_data[zig_cost.col_half[!tile.parity]*CostHalfWidth+:CostHalfWidth];
      end
    end

    always_ff @(posedge clk) begin
      early_cost[g]   <= current[2*g][beat_s2.d[2:0]*CostEntryWidth+:CostEntryWidth];
      row_cost[2*g]   <= early_cost[g];
      row_cost[2*g+1] <= current[2*g+1][beat_s3.d[2:0]*CostEntryWidth+:CostEntryWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane costs
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NumPe; r++) begin : g_lane
    if (r < Rows) begin : g_built
      logic [CostHighWidth-1:0] high[NumLevels];

      for (genvar l = 0; l < NumLevels; l++) begin : g_level
        if (l >= 2 && r + TileHeight[l] < Rows) begin : g_high
          assign high[l] = row_cost[r+TileHeight[l]][CostHighWidth-1:0];
        end else begin : g_none
          assign high[l] = '0;
        end
      end

      always_ff @(posedge clk) begin
        unique case (tile.level)
          3'd2:    lane_cost[r] <= {high[2], row_cost[r]};
          3'd3:    lane_cost[r] <= {high[3], row_cost[r]};
          3'd4:    lane_cost[r] <= {high[4], row_cost[r]};
          default: lane_cost[r] <= {CostHighWidth'(0), row_cost[r]};
        endcase
      end
    end else begin : g_absent
      assign lane_cost[r] = '0;
    end
  end

endmodule
