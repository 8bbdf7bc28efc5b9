// =============================================================================
// dgv_np_norm.sv
// Norm store: last zigzag's norms and a per-diagonal ring
// =============================================================================

// The norms a zigzag (F, t) writes are read by exactly two later zigzags. Half
// of them (west outputs, and north and south outputs of the lanes whose node is
// in the left column) go to (F, t + 1), the next zigzag, and are kept in the
// capture register. The rest go to (F + 2, t + 1), which lies on the same
// diagonal t - (F - 1) / 2, and wait in a ring of T + 1 entries indexed by it.
module dgv_np_norm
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

    // Norms of the zigzag that just finished
    input logic                                              norm_valid,
    input logic [     Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm,
    input logic [DiagWidth-1:0]                              capture_diag,

    // Prefetch for the next zigzag
    input logic                 plan_valid,
    input logic                 plan_prefetch,
    input logic [DiagWidth-1:0] plan_diag,
    input logic                 launch,
    input logic                 sample,

    // Norms of the presented zigzag, and of edges that leave the tile
    input  logic                                                  load_select,
    input  np_group_zig_t                                         zig_s4,
    input  logic          [Rows-1:0][NumEdges-1:0][NormWidth-1:0] outer_norm,
    output logic          [Rows-1:0][NumEdges-1:0][NormWidth-1:0] lane_norm,

    // Rows across the group's edges
    input  logic [NormWidth-1:0] north_captured,
    input  logic [NormWidth-1:0] north_ring,
    input  logic [NormWidth-1:0] south_captured,
    input  logic [NormWidth-1:0] south_ring,
    output logic [NormWidth-1:0] top_captured,
    output logic [NormWidth-1:0] top_ring,
    output logic [NormWidth-1:0] bottom_captured,
    output logic [NormWidth-1:0] bottom_ring
);

  localparam int Pairs = Rows / 2;
  localparam int PairsPerChunk = NormChunkWidth / NormPairWidth;
  localparam int Chunks = Pairs / PairsPerChunk;
  localparam int ChunkWidth = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int RingDepth = (MaxIter + 1) * Chunks;
  localparam int RingAddrWidth = $clog2(RingDepth);

  logic unused_inputs;

  assign unused_inputs = ^{tile, zig_s4, out_norm};

  typedef struct packed {
    logic [NormWidth-1:0] south;
    logic [NormWidth-1:0] north;
    logic [NormWidth-1:0] east_odd;
    logic [NormWidth-1:0] east_even;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][NumEdges-1:0][NormWidth-1:0] captured;

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      captured <= out_norm;
    end
  end

  // Deferred half of the capture, by lane pair
  pair_t [Pairs-1:0] deferred;

  always_comb begin
    for (int m = 0; m < Pairs; m++) begin
      int vertical;
      vertical              = 2 * m + int'(!tile.parity);
      deferred[m].east_even = captured[2*m][EdgeEast];
      deferred[m].east_odd  = captured[2*m+1][EdgeEast];
      deferred[m].north     = captured[vertical][EdgeNorth];
      deferred[m].south     = captured[vertical][EdgeSouth];
    end
  end

  // ---------------------------------------------------------------------------
  // Ring writes, one chunk a cycle after each capture
  // ---------------------------------------------------------------------------
  logic                  writing;
  logic [ChunkWidth-1:0] write_chunk;
  logic [ DiagWidth-1:0] write_diag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
    end else if (norm_valid) begin
      writing     <= 1'b1;
      write_chunk <= '0;
      write_diag  <= capture_diag;
    end else if (writing) begin
      write_chunk <= write_chunk + 1;
      if (write_chunk == ChunkWidth'(Chunks - 1)) begin
        writing <= 1'b0;
      end
    end
  end

  logic [NormChunkWidth-1:0] write_data;

  always_comb begin
    write_data = '0;
    for (int k = 0; k < PairsPerChunk; k++) begin
      write_data[k*NormPairWidth+:NormPairWidth] = deferred[int'(write_chunk)*PairsPerChunk+k];
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch of the next zigzag's ring entry
  // ---------------------------------------------------------------------------
  logic                  reading;
  logic [ChunkWidth-1:0] read_chunk;
  logic                  arrived;
  logic [ChunkWidth-1:0] arrived_chunk;
  logic                  unused_ready;

  dgv_np_prefetch #(
      .Chunks(Chunks)
  ) u_prefetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .plan_valid   (plan_valid),
      .plan_prefetch(plan_prefetch),
      .launch       (launch),
      .sample       (sample),
      .reading      (reading),
      .read_chunk   (read_chunk),
      .arrived      (arrived),
      .arrived_chunk(arrived_chunk),
      .ready        (unused_ready)
  );

  logic  [NormChunkWidth-1:0] read_data;
  pair_t [         Pairs-1:0] prefetched;

  dgv_ram_1r1w #(
      .Width(NormChunkWidth),
      .Depth(RingDepth)
  ) u_ring (
      .clk       (clk),
      .write_en  (writing),
      .write_addr(RingAddrWidth'({write_diag, write_chunk})),
      .write_data(write_data),
      .write_mask('1),
      .read_en   (reading),
      .read_addr (RingAddrWidth'({plan_diag, read_chunk})),
      .read_data (read_data)
  );

  always_ff @(posedge clk) begin
    if (arrived) begin
      for (int k = 0; k < PairsPerChunk; k++) begin
        prefetched[int'(arrived_chunk)*PairsPerChunk+k] <= read_data[k*NormPairWidth+:NormPairWidth];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane norm selects, decoded at stage 4
  // ---------------------------------------------------------------------------
  // Each lane keeps its own one-hot select per edge, loaded with the zigzag a
  // cycle before its first beat. The PE's norm input is then one AND-OR gate
  // from registers, and no tile or zigzag bit fans out across the lanes on the
  // way to its subtractor.
  typedef struct packed {
    logic captured;
    logic prefetched;
    logic outer;
  } source_t;

  source_t [Rows-1:0][NumEdges-1:0] source;

  always_ff @(posedge clk) begin
    if (load_select) begin
      for (int r = 0; r < Rows; r++) begin
        logic                odd;
        logic [  RowWidth:0] row;
        logic                lane_on;
        logic                inner_ok;
        logic [NumEdges-1:0] inner;
        logic [NumEdges-1:0] imported;

        odd = (r % 2 == 1) ^ tile.parity;
        row = (RowWidth + 1)'(int'(first_row) + r);
        lane_on = zig_s4.col_ok[odd] && (row < tile.rows);
        inner_ok = lane_on && !zig_s4.first_level;
        inner =
            lane_inner_edges(int'(first_row) + r, tile.rows, zig_s4.east_in, zig_s4.west_in, odd);
        for (int j = 0; j < NumEdges; j++) begin
          imported[j] = (tile.side[j] == SideImport);
        end

        // North and south of an odd-column lane always come from the capture
        for (int j = 0; j < NumEdges; j++) begin
          logic from_capture;
          unique case (edge_e'(j))
            EdgeNorth, EdgeSouth: from_capture = odd || zig_s4.norm_bypass;
            EdgeEast:             from_capture = 1'b1;
            default:              from_capture = zig_s4.norm_bypass;
          endcase
          source[r][j].captured   <= inner_ok && inner[j] && from_capture;
          source[r][j].prefetched <= inner_ok && inner[j] && !from_capture;
          source[r][j].outer      <= lane_on && !inner[j] && imported[j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane norms: held from the zigzag's first beat past its sample point
  // ---------------------------------------------------------------------------
  // When the ring entry was written by the zigzag just before (every zigzag
  // between them held no tile node), it is still in the capture register.
  always_comb begin
    lane_norm = '0;
    for (int r = 0; r < Rows; r++) begin
      logic [NumEdges-1:0][NormWidth-1:0] from_capture;
      logic [NumEdges-1:0][NormWidth-1:0] from_ring;

      from_capture[EdgeNorth] = (r == 0) ? north_captured : captured[r-1][EdgeSouth];
      from_capture[EdgeEast]  = captured[r][EdgeWest];
      from_capture[EdgeSouth] = (r == Rows - 1) ? south_captured : captured[r+1][EdgeNorth];
      from_capture[EdgeWest]  = captured[r][EdgeEast];

      from_ring[EdgeNorth]    = (r == 0) ? north_ring : prefetched[(r-1)/2].south;
      from_ring[EdgeEast]     = '0;
      from_ring[EdgeSouth]    = (r == Rows - 1) ? south_ring : prefetched[(r+1)/2].north;
      from_ring[EdgeWest]     = (r % 2 == 1) ? prefetched[r/2].east_odd : prefetched[r/2].east_even;

      for (int j = 0; j < NumEdges; j++) begin
        lane_norm[r][j] = ({NormWidth{source[r][j].captured}} & from_capture[j])
                        | ({NormWidth{source[r][j].prefetched}} & from_ring[j])
                        | ({NormWidth{source[r][j].outer}} & outer_norm[r][j]);
      end
    end
  end

  assign top_captured    = captured[0][EdgeNorth];
  assign top_ring        = prefetched[0].north;
  assign bottom_captured = captured[Rows-1][EdgeSouth];
  assign bottom_ring     = prefetched[Pairs-1].south;

endmodule
