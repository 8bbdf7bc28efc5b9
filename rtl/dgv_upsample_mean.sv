// =============================================================================
// dgv_upsample_mean.sv
// 2x2 guide means of the level-1 rows
// =============================================================================

// A chunk of row 2j is held in a buffer until the same chunk of row 2j + 1
// arrives. Each beat pair then gives eight means, written as two groups of
// four over two cycles. The last level-1 column of an odd width repeats the
// last guide column.
module dgv_upsample_mean
  import dgv_pkg::*;
#(
    localparam int Lanes = 4,
    localparam int BeatShift = $clog2(BeatBytes),
    localparam int RowBeatWidth = XWidth - BeatShift + 1,
    localparam int QuadWidth = XWidth - 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Held high while no pass runs; the setup values are stable otherwise
    input  logic                                    clear,
    input  logic [RowBeatWidth-1:0]                 row_beats,
    input  logic [   QuadWidth-1:0]                 quads,
    input  logic [             1:0]                 last_lane,
    input  logic                                    odd_width,
    // Beats of the row pairs
    input  logic                                    in_valid,
    output logic                                    in_ready,
    input  logic [AxiDataWidth-1:0]                 in_data,
    // Level-1 row in progress and whether its line buffer slot is free
    output logic [      YWidth-1:0]                 row,
    input  logic                                    row_open,
    // Line buffer writes
    output logic                                    write,
    output logic [      YWidth-1:0]                 write_row,
    output logic [   QuadWidth-1:0]                 write_quad,
    output logic [       Lanes-1:0][PixelWidth-1:0] write_mean,
    // Rows whose means are all written
    output logic [      YWidth-1:0]                 rows_done
);

  localparam int ChunkBeats = MaxBurstBeats;
  localparam int ChunkWidth = $clog2(ChunkBeats);
  localparam int HalfBits = AxiDataWidth / 2;

  typedef logic [HalfBits-1:0] half_t;

  // ---------------------------------------------------------------------------
  // Chunk sequence
  // ---------------------------------------------------------------------------
  logic [RowBeatWidth-1:0] chunk_offset;
  logic [             4:0] chunk_beats;
  logic [  ChunkWidth-1:0] beat;
  logic                    second;
  logic                    take;
  logic                    chunk_end;
  logic                    row_end;
  logic                    half_busy;
  logic [RowBeatWidth-1:0] rest;

  assign rest        = row_beats - chunk_offset;
  assign chunk_beats = (rest > RowBeatWidth'(ChunkBeats)) ? 5'(ChunkBeats) : 5'(rest);
  assign chunk_end   = ({1'b0, beat} == chunk_beats - 1'b1);
  assign row_end     = (rest <= RowBeatWidth'(ChunkBeats));

  // A second-row beat takes two cycles of line buffer writes
  assign in_ready    = row_open && (!second || !half_busy);
  assign take        = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunk_offset <= '0;
      beat         <= '0;
      second       <= 1'b0;
      row          <= '0;
    end else if (take) begin
      beat <= chunk_end ? '0 : beat + 1'b1;
      if (chunk_end) begin
        second <= !second;
        if (second) begin
          chunk_offset <= row_end ? '0 : chunk_offset + RowBeatWidth'(ChunkBeats);
          if (row_end) begin
            row <= row + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk buffer of the first row
  // ---------------------------------------------------------------------------
  logic [AxiDataWidth-1:0] first_data;

  dgv_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(ChunkBeats)
  ) u_chunk (
      .clk       (clk),
      .write_en  (take && !second),
      .write_addr(beat),
      .write_data(in_data),
      .write_mask('1),
      .read_en   (take && second),
      .read_addr (beat),
      .read_data (first_data)
  );

  // ---------------------------------------------------------------------------
  // Means, low half then high half of each beat pair
  // ---------------------------------------------------------------------------
  logic                  low_valid_q;
  logic                  high_valid_q;
  half_t                 second_low_q;
  half_t                 first_high_q;
  half_t                 second_high_q;
  logic  [QuadWidth-1:0] quad_q;
  logic  [   YWidth-1:0] row_q;
  logic                  row_end_q;
  logic                  high_row_end_q;
  logic  [QuadWidth-1:0] high_quad_q;
  logic  [   YWidth-1:0] high_row_q;

  assign half_busy = low_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      low_valid_q  <= 1'b0;
      high_valid_q <= 1'b0;
    end else begin
      low_valid_q  <= take && second;
      high_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take && second) begin
      second_low_q  <= in_data[HalfBits-1:0];
      second_high_q <= in_data[AxiDataWidth-1:HalfBits];
      quad_q        <= QuadWidth'({chunk_offset + RowBeatWidth'(beat), 1'b0});
      row_q         <= row;
      row_end_q     <= row_end && chunk_end;
    end
    if (low_valid_q) begin
      first_high_q   <= first_data[AxiDataWidth-1:HalfBits];
      high_quad_q    <= quad_q + 1'b1;
      high_row_q     <= row_q;
      high_row_end_q <= row_end_q;
    end
  end

  // The last level-1 column of an odd width has no right guide column
  function automatic logic [Lanes-1:0][PixelWidth-1:0] means(input half_t upper, input half_t lower,
                                                             input logic [Lanes-1:0] clamp);
    logic [Lanes-1:0][PixelWidth-1:0] result;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PixelWidth+1:0] sum;
      logic [PixelWidth-1:0] first_left;
      logic [PixelWidth-1:0] first_right;
      logic [PixelWidth-1:0] second_left;
      logic [PixelWidth-1:0] second_right;
      first_left = upper[2*lane*PixelWidth+:PixelWidth];
      second_left = lower[2*lane*PixelWidth+:PixelWidth];
      first_right = clamp[lane] ? first_left : upper[(2*lane+1)*PixelWidth+:PixelWidth];
      second_right = clamp[lane] ? second_left : lower[(2*lane+1)*PixelWidth+:PixelWidth];
      sum = (PixelWidth + 2)'(first_left) + (PixelWidth + 2)'(first_right)
          + (PixelWidth + 2)'(second_left) + (PixelWidth + 2)'(second_right)
          + (PixelWidth + 2)'(2);
      result[lane] = PixelWidth'(sum >> 2);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------------
  // Each half has its own adders and the half is chosen after them, which
  // keeps the wide valid select off the adder inputs.
  logic [QuadWidth-1:0] last_quad;
  logic [    Lanes-1:0] low_clamp;
  logic [    Lanes-1:0] high_clamp;
  logic                 row_done_q;

  assign last_quad = quads - 1'b1;

  always_comb begin
    low_clamp  = '0;
    high_clamp = '0;
    if (odd_width && (quad_q == last_quad)) begin
      low_clamp[last_lane] = 1'b1;
    end
    if (odd_width && (high_quad_q == last_quad)) begin
      high_clamp[last_lane] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write      <= 1'b0;
      row_done_q <= 1'b0;
    end else begin
      write      <= (low_valid_q && (quad_q < quads)) || (high_valid_q && (high_quad_q < quads));
      row_done_q <= high_valid_q && high_row_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid_q) begin
      write_mean <= means(first_high_q, second_high_q, high_clamp);
      write_quad <= high_quad_q;
      write_row  <= high_row_q;
    end else if (low_valid_q) begin
      write_mean <= means(first_data[HalfBits-1:0], second_low_q, low_clamp);
      write_quad <= quad_q;
      write_row  <= row_q;
    end
  end

  // A row counts once its last write has left the write register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rows_done <= '0;
    end else if (row_done_q) begin
      rows_done <= rows_done + 1'b1;
    end
  end

endmodule
