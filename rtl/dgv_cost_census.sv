// =============================================================================
// dgv_cost_census.sv
// Edge replication and census codes of one item
// =============================================================================

// Codes keep the bit positions of the 9x7 window, and the 5x5 and 7x7 windows
// clear the bits outside them. Both images use the same positions, so every
// Hamming distance equals that of the packed code.
module dgv_cost_census
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         flush,
    input  logic                                                         advance,
    input  cost_job_t                                                    job,
    input  cost_item_t                                                   item_in,
    input  logic       [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_window,
    input  logic       [WindowRows-1:0][ LeftWindow-1:0][PixelWidth-1:0] left_window,
    output cost_item_t                                                   item_out,
    output logic       [RightCodes-1:0][   CodeBits-1:0]                 right_code,
    output logic       [RightCodes-1:0][ PixelWidth-1:0]                 right_pixel,
    output logic       [ LeftCodes-1:0][   CodeBits-1:0]                 left_code,
    output logic       [ LeftCodes-1:0][ PixelWidth-1:0]                 left_pixel
);

  localparam int CentreRow = HaloRows;
  localparam int WindowBits = WindowRows * CensusCols;
  localparam int CentreBit = CentreRow * CensusCols + CensusHalfCols;

  // ---------------------------------------------------------------------------
  // Window mask of the census shape
  // ---------------------------------------------------------------------------
  logic [CodeBits-1:0] code_mask;

  always_comb begin
    int bit_index;
    code_mask = '0;
    bit_index = 0;
    for (int position = 0; position < WindowBits; position++) begin
      int dy;
      int dx;
      dy = position / CensusCols - HaloRows;
      dx = position % CensusCols - CensusHalfCols;
      if (position != CentreBit) begin
        case (job.census)
          Census5x5: code_mask[bit_index] = (dx >= -2 && dx <= 2 && dy >= -2 && dy <= 2);
          Census7x7: code_mask[bit_index] = (dx >= -3 && dx <= 3);
          default:   code_mask[bit_index] = 1'b1;
        endcase
        bit_index++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge replication
  // ---------------------------------------------------------------------------
  // Positions left of column 0 take column 0, and positions right of W0 - 1 take
  // W0 - 1. When the edge column lies outside the window, every copied position
  // feeds only codes that are never used.
  function automatic logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] replicate_right(
      input logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] window,
      input logic [EdgeWidth-1:0] low_edge, input logic [EdgeWidth-1:0] high_edge);
    logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] result;
    logic [31:0][PixelWidth-1:0] padded;
    logic [4:0] low_position;
    logic [4:0] high_position;
    low_position  = (low_edge > EdgeWidth'(RightWindow - 1)) ? 5'(RightWindow - 1) : low_edge;
    high_position = (high_edge == '0) ? 5'd0 : high_edge - 1'b1;
    for (int window_row = 0; window_row < WindowRows; window_row++) begin
      padded = (32 * PixelWidth)'(window[window_row]);
      for (int position = 0; position < RightWindow; position++) begin
        if (EdgeWidth'(position) < low_edge) begin
          result[window_row][position] = padded[low_position];
        end else if (EdgeWidth'(position) >= high_edge) begin
          result[window_row][position] = padded[high_position];
        end else begin
          result[window_row][position] = window[window_row][position];
        end
      end
    end
    return result;
  endfunction

  function automatic logic [WindowRows-1:0][LeftWindow-1:0][PixelWidth-1:0] replicate_left(
      input logic [WindowRows-1:0][LeftWindow-1:0][PixelWidth-1:0] window,
      input logic [EdgeWidth-1:0] low_edge, input logic [EdgeWidth-1:0] high_edge);
    logic [WindowRows-1:0][LeftWindow-1:0][PixelWidth-1:0] result;
    logic [15:0][PixelWidth-1:0] padded;
    logic [3:0] low_position;
    logic [3:0] high_position;
    low_position  = (low_edge > EdgeWidth'(LeftWindow - 1)) ? 4'(LeftWindow - 1) : 4'(low_edge);
    high_position = (high_edge == '0) ? 4'd0 : 4'(high_edge - 1'b1);
    for (int window_row = 0; window_row < WindowRows; window_row++) begin
      padded = window[window_row];
      for (int position = 0; position < LeftWindow; position++) begin
        if (EdgeWidth'(position) < low_edge) begin
          result[window_row][position] = padded[low_position];
        end else if (EdgeWidth'(position) >= high_edge) begin
          result[window_row][position] = padded[high_position];
        end else begin
          result[window_row][position] = window[window_row][position];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_pixels;
  logic [WindowRows-1:0][ LeftWindow-1:0][PixelWidth-1:0] left_pixels;
  logic [RightCodes-1:0][   CodeBits-1:0]                 right_next;
  logic [ LeftCodes-1:0][   CodeBits-1:0]                 left_next;

  logic                                                   unused_job;
  assign unused_job = ^{job.width, job.height, job.disp_range, job.w_census, job.w_ad,
                        job.ad_thresh,
                        job.left_base, job.right_base, job.img_stride};

  assign right_pixels = replicate_right(
      right_window, item_in.right_low_edge, item_in.right_high_edge
  );
  assign left_pixels = replicate_left(left_window, item_in.left_low_edge, item_in.left_high_edge);

  always_comb begin
    for (int code = 0; code < RightCodes; code++) begin
      int bit_index;
      bit_index = 0;
      for (int position = 0; position < WindowBits; position++) begin
        if (position != CentreBit) begin
          right_next[code][bit_index] =
              right_pixels[position / CensusCols][code + position % CensusCols]
              < right_pixels[CentreRow][code + CensusHalfCols];
          bit_index++;
        end
      end
      right_next[code] = right_next[code] & code_mask;
    end
    for (int code = 0; code < LeftCodes; code++) begin
      int bit_index;
      bit_index = 0;
      for (int position = 0; position < WindowBits; position++) begin
        if (position != CentreBit) begin
          left_next[code][bit_index] =
              left_pixels[position / CensusCols][code + position % CensusCols]
              < left_pixels[CentreRow][code + CensusHalfCols];
          bit_index++;
        end
      end
      left_next[code] = left_next[code] & code_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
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
      item_q     <= item_in;
      right_code <= right_next;
      left_code  <= left_next;
      for (int code = 0; code < RightCodes; code++) begin
        right_pixel[code] <= right_pixels[CentreRow][code+CensusHalfCols];
      end
      for (int code = 0; code < LeftCodes; code++) begin
        left_pixel[code] <= left_pixels[CentreRow][code+CensusHalfCols];
      end
    end
  end

  always_comb begin
    item_out       = item_q;
    item_out.valid = valid_q;
  end

endmodule
