// =============================================================================
// dgv_upsample_requests.sv
// Guide row read requests of the upsampler
// =============================================================================

// Rows are read in chunks of 16 beats from the row start, and a chunk that
// crosses a 4 KB boundary is split there. With Pairs set, each chunk is read
// from rows 2j and 2j + 1 in turn, and the second row is clamped to the first
// for the last pair of an odd height.
module dgv_upsample_requests
  import dgv_pkg::*;
#(
    parameter bit Pairs = 1'b0,
    localparam int BeatShift = $clog2(BeatBytes),
    localparam int RowBeatWidth = XWidth - BeatShift + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Held high while no pass runs; the setup values are stable otherwise
    input  logic                         clear,
    input  logic [AddrWidth-1:BeatShift] base,
    input  logic [AddrWidth-1:BeatShift] stride,
    input  logic [           YWidth-1:0] rows,
    input  logic                         clamp_last,
    input  logic [     RowBeatWidth-1:0] row_beats,
    // Next request
    output logic                         req_valid,
    input  logic                         req_take,
    output logic [AddrWidth-1:BeatShift] req_addr,
    output logic [                  4:0] req_beats
);

  localparam int PageBeatWidth = 12 - BeatShift;
  localparam int ChunkBeats = MaxBurstBeats;

  typedef logic [AddrWidth-1:BeatShift] beat_addr_t;

  beat_addr_t                    row_addr;
  beat_addr_t                    second_addr;
  beat_addr_t                    piece_addr;
  logic       [             4:0] chunk_left;
  logic       [RowBeatWidth-1:0] row_offset;
  logic                          second;
  logic       [      YWidth-1:0] rows_left;
  logic       [ PageBeatWidth:0] page_room;
  logic       [             4:0] piece;
  logic                          chunk_done;
  logic                          last_chunk;
  logic                          second_row;
  logic       [RowBeatWidth-1:0] next_offset;
  logic       [RowBeatWidth-1:0] next_left;
  beat_addr_t                    step;
  beat_addr_t                    step_second;

  function automatic logic [4:0] chunk_size(input logic [RowBeatWidth-1:0] left);
    return (left > RowBeatWidth'(ChunkBeats)) ? 5'(ChunkBeats) : 5'(left);
  endfunction

  // Piece of the current chunk up to the next 4 KB boundary
  assign page_room  = (PageBeatWidth + 1)'(1 << PageBeatWidth)
      - (PageBeatWidth + 1)'(piece_addr[BeatShift+PageBeatWidth-1:BeatShift]);
  assign piece = ((PageBeatWidth + 1)'(chunk_left) > page_room) ? 5'(page_room) : chunk_left;
  assign chunk_done = (piece == chunk_left);
  assign second_row = Pairs && !second;

  assign next_offset = row_offset + RowBeatWidth'(ChunkBeats);
  assign next_left = row_beats - next_offset;
  assign last_chunk = (next_offset >= row_beats);

  assign req_valid = (rows_left != '0);
  assign req_addr = piece_addr;
  assign req_beats = piece;

  // Row steps, fixed for the pass: the next row or pair, and the second row of
  // the next pair
  always_ff @(posedge clk) begin
    if (clear) begin
      step        <= Pairs ? beat_addr_t'(stride << 1) : stride;
      step_second <= beat_addr_t'(stride << 1) + stride;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_addr    <= base;
      second_addr <= (clamp_last && (rows == YWidth'(1))) ? base : base + stride;
      piece_addr  <= base;
      chunk_left  <= chunk_size(row_beats);
      row_offset  <= '0;
      second      <= 1'b0;
      rows_left   <= rows;
    end else if (req_valid && req_take) begin
      if (!chunk_done) begin
        piece_addr <= piece_addr + beat_addr_t'(piece);
        chunk_left <= chunk_left - piece;
      end else if (second_row) begin
        // Same chunk from the second row of the pair
        second     <= 1'b1;
        piece_addr <= second_addr + beat_addr_t'(row_offset);
        chunk_left <= chunk_size(row_beats - row_offset);
      end else if (!last_chunk) begin
        second     <= 1'b0;
        row_offset <= next_offset;
        piece_addr <= row_addr + beat_addr_t'(next_offset);
        chunk_left <= chunk_size(next_left);
      end else begin
        // Next row or pair
        second <= 1'b0;
        row_offset <= '0;
        rows_left <= rows_left - 1'b1;
        row_addr <= row_addr + step;
        piece_addr <= row_addr + step;
        second_addr <= (clamp_last && (rows_left == YWidth'(2)))
            ? row_addr + step : row_addr + step_second;
        chunk_left <= chunk_size(row_beats);
      end
    end
  end

endmodule
