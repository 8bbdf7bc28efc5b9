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
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               flush,
    input  logic                                                               advance,
    input  cost_job_t                                                          job,
    input  cost_item_t                                                         item_in,
    input  logic             [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_window,
    input  logic             [WindowRows-1:0][ LeftWindow-1:0][PixelWidth-1:0] left_window,
    input  cost_right_edge_t                                                   right_edge,
    input  cost_left_edge_t                                                    left_edge,
    output cost_item_t                                                         item_out,
    output logic             [RightCodes-1:0][   CodeBits-1:0]                 right_code,
    output logic             [RightCodes-1:0][ PixelWidth-1:0]                 right_pixel,
    output logic             [ LeftCodes-1:0][   CodeBits-1:0]                 left_code,
    output logic             [ LeftCodes-1:0][ PixelWidth-1:0]                 left_pixel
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
  logic [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_pixels;
  logic [WindowRows-1:0][ LeftWindow-1:0][PixelWidth-1:0] left_pixels;
  logic [RightCodes-1:0][   CodeBits-1:0]                 right_next;
  logic [ LeftCodes-1:0][   CodeBits-1:0]                 left_next;

  logic                                                   unused_job;
  assign unused_job = ^{job.width, job.height, job.disp_range, job.w_census, job.w_ad,
                        job.ad_thresh,
                        job.left_base, job.right_base, job.img_stride};

  // Positions left of column 0 take column 0, and positions right of W0 - 1 take
  // W0 - 1. When the edge column lies outside the window, every copied position
  // takes the nearest window pixel and feeds only codes that are never used.
  logic [WindowRows-1:0][PixelWidth-1:0] right_low;
  logic [WindowRows-1:0][PixelWidth-1:0] right_high;
  logic [WindowRows-1:0][PixelWidth-1:0] left_low;
  logic [WindowRows-1:0][PixelWidth-1:0] left_high;

  always_comb begin
    for (int window_row = 0; window_row < WindowRows; window_row++) begin
      right_low[window_row] = right_edge.low_full ? right_window[window_row][RightWindow-1]
                                                  : right_edge.low_pixel[window_row];
      right_high[window_row] = right_edge.high_empty ? right_window[window_row][0]
                                                     : right_edge.high_pixel[window_row];
      left_low[window_row] = left_edge.low_full ? left_window[window_row][LeftWindow-1]
                                                : left_edge.low_pixel[window_row];
      left_high[window_row] = left_edge.high_empty ? left_window[window_row][0]
                                                   : left_edge.high_pixel[window_row];
      for (int position = 0; position < RightWindow; position++) begin
        if (right_edge.low_select[position]) begin
          right_pixels[window_row][position] = right_low[window_row];
        end else if (right_edge.high_select[position]) begin
          right_pixels[window_row][position] = right_high[window_row];
        end else begin
          right_pixels[window_row][position] = right_window[window_row][position];
        end
      end
      for (int position = 0; position < LeftWindow; position++) begin
        if (left_edge.low_select[position]) begin
          left_pixels[window_row][position] = left_low[window_row];
        end else if (left_edge.high_select[position]) begin
          left_pixels[window_row][position] = left_high[window_row];
        end else begin
          left_pixels[window_row][position] = left_window[window_row][position];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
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
