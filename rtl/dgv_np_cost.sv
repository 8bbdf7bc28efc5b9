// =============================================================================
// dgv_np_cost.sv
// Cost store core: ring bookkeeping and write stream
// =============================================================================

module dgv_np_cost
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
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

    // Write stream to the lane groups
    output logic                     write_valid,
    output logic [       RowWidth:0] write_row,
    output logic [CostRingWidth-1:0] write_ring,
    output logic [CostWordWidth-1:0] write_word
);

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

  logic took;
  logic took_next;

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

  // The fields are taken in every cycle, because write_valid alone marks a
  // write, and an enable from the port's handshake would fan out to every bit
  always_ff @(posedge clk) begin
    write_row  <= cost_in.row;
    write_ring <= writer_tile.ring_base + accept_ring + CostRingWidth'(cost_in.d_base >> 3);
    write_word <= cost_in.cost;
  end

  assign unused_inputs = ^{tile, writer_tile};

endmodule
