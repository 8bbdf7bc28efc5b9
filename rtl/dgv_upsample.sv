// =============================================================================
// dgv_upsample.sv
// 2x joint bilateral upsampler of the post-pass
// =============================================================================

// Level-1 rows from the post-filter and their 2x2 guide means fill a ring of
// line buffer slots. The window walk then forms one full-resolution pixel per
// cycle, and the weighted mean goes through a pipelined divider to the map
// writer. Issue is held by credits for the output FIFO, so the arithmetic
// pipeline never stalls. A job without half resolution ends at once.
module dgv_upsample
  import dgv_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          dgv_post_if.post  ctrl,
          dgv_pixel_if.sink pixels,
          dgv_rd_if.client  rd,
          dgv_wr_if.client  wr
);

  localparam int Lanes = 4;
  localparam int Slots = 4;
  localparam int SlotWidth = 2;
  localparam int Taps = 9;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int RowBeatWidth = XWidth - BeatShift + 1;
  localparam int QuadWidth = XWidth - 2;
  localparam int NumWidth = 36;
  localparam int DenWidth = 20;
  localparam int OutDepth = 32;
  localparam int CreditWidth = $clog2(OutDepth + 1);
  localparam int SetupCycles = 3;

  typedef logic [AddrWidth-1:BeatShift] beat_addr_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateSetup,
    StateRun,
    StateDone,
    StateFlush
  } state_e;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  state_e                           state;
  logic                             epoch;
  logic   [$clog2(SetupCycles)-1:0] setup_count;
  logic                             clear;
  logic                             writer_finished;
  logic                             writer_drained;

  assign ctrl.start_ready = (state == StateIdle) && !ctrl.flush;
  assign ctrl.idle        = (state == StateIdle);
  assign ctrl.done        = (state == StateDone) && !ctrl.flush;
  assign clear            = (state != StateRun);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= StateIdle;
      epoch       <= 1'b0;
      setup_count <= '0;
    end else if (ctrl.flush && (state != StateIdle)) begin
      // Flush is held until idle, so a unit stays here until its writer has
      // sent the beats of every burst the DMA has taken
      state <= writer_drained ? StateIdle : StateFlush;
    end else begin
      unique case (state)
        StateIdle: begin
          if (ctrl.start_valid && ctrl.start_ready) begin
            state       <= ctrl.desc.half_res ? StateSetup : StateDone;
            epoch       <= !epoch;
            setup_count <= '0;
          end
        end
        StateSetup: begin
          setup_count <= setup_count + 1'b1;
          if (setup_count == ($clog2(SetupCycles))'(SetupCycles - 1)) begin
            state <= StateRun;
          end
        end
        StateRun: begin
          if (writer_finished) begin
            state <= StateDone;
          end
        end
        StateDone: state <= StateIdle;
        default:   state <= StateIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  // Level-1 size, groups per level-1 row and guide beats per row. The fetch
  // loads its start values in the last setup cycle.
  logic       [      XWidth-1:0] full_width;
  logic       [      YWidth-1:0] full_height;
  logic       [      XWidth-1:0] low_width;
  logic       [      YWidth-1:0] low_height;
  logic       [   QuadWidth-1:0] quads;
  logic       [             1:0] last_lane;
  logic       [RowBeatWidth-1:0] row_beats;
  logic                          odd_width;
  logic                          odd_height;
  beat_addr_t                    image_base;
  beat_addr_t                    image_stride;

  always_ff @(posedge clk) begin
    if (state == StateSetup) begin
      full_width   <= ctrl.desc.width;
      full_height  <= ctrl.desc.height;
      low_width    <= XWidth'(({1'b0, ctrl.desc.width} + 1'b1) >> 1);
      low_height   <= YWidth'(({1'b0, ctrl.desc.height} + 1'b1) >> 1);
      row_beats    <= RowBeatWidth'(({1'b0, ctrl.desc.width} + 13'd15) >> BeatShift);
      image_base   <= ctrl.desc.left_base[AddrWidth-1:BeatShift];
      image_stride <= beat_addr_t'(ctrl.desc.img_stride[StrideWidth-1:BeatShift]);
      odd_width    <= ctrl.desc.width[0];
      odd_height   <= ctrl.desc.height[0];
      quads        <= QuadWidth'(({1'b0, low_width} + 13'd3) >> 2);
      last_lane    <= low_width[1:0] - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Guide reads
  // ---------------------------------------------------------------------------
  logic                    mean_beat_valid;
  logic                    mean_beat_ready;
  logic [AxiDataWidth-1:0] mean_beat;
  logic                    guide_valid;
  logic                    guide_ready;
  logic [AxiDataWidth-1:0] guide_beat;
  logic                    unused_offsets;

  // Image base and stride are multiples of 16 bytes
  assign unused_offsets = ^{ctrl.desc.left_base[BeatShift-1:0],
                            ctrl.desc.img_stride[BeatShift-1:0]};

  dgv_upsample_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .epoch      (epoch),
      .base       (image_base),
      .stride     (image_stride),
      .pairs      (low_height),
      .rows       (full_height),
      .odd_height (odd_height),
      .row_beats  (row_beats),
      .rd         (rd),
      .mean_valid (mean_beat_valid),
      .mean_ready (mean_beat_ready),
      .mean_data  (mean_beat),
      .guide_valid(guide_valid),
      .guide_ready(guide_ready),
      .guide_data (guide_beat)
  );

  // ---------------------------------------------------------------------------
  // Line buffer writes
  // ---------------------------------------------------------------------------
  // Row j goes to slot j mod 4, which is free once centre row j - 3 is read.
  logic [   YWidth-1:0]                 released;
  logic [   YWidth-1:0]                 map_row;
  logic [QuadWidth-1:0]                 map_quad;
  logic                                 map_write;
  logic [   YWidth-1:0]                 mean_row;
  logic                                 mean_write;
  logic [   YWidth-1:0]                 mean_write_row;
  logic [QuadWidth-1:0]                 mean_quad;
  logic [    Lanes-1:0][PixelWidth-1:0] mean_value;
  logic [   YWidth-1:0]                 mean_rows;

  logic [     YWidth:0]                 open_limit;

  // The limit lags the release by a cycle, which only delays a write, and
  // keeps the adder out of the ready paths
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_limit <= (YWidth + 1)'(Slots - 2);
    end else begin
      open_limit <= {1'b0, released} + (YWidth + 1)'(Slots - 2);
    end
  end

  function automatic logic row_open(input logic [YWidth-1:0] row, input logic [YWidth:0] limit);
    return (row < YWidth'(Slots)) || ({1'b0, row} <= limit);
  endfunction

  assign pixels.ready = (state == StateRun) && row_open(map_row, open_limit);
  assign map_write    = pixels.valid && pixels.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      map_row  <= '0;
      map_quad <= '0;
    end else if (map_write) begin
      map_quad <= pixels.row_last ? '0 : map_quad + 1'b1;
      if (pixels.row_last) begin
        map_row <= map_row + 1'b1;
      end
    end
  end

  // The post-filter ends its map with the last group of the last row, and
  // only the slot bits of a mean row select a buffer
  logic unused_pixels;

  assign unused_pixels = ^{pixels.count, pixels.frame_last, mean_write_row[YWidth-1:SlotWidth]};

  dgv_upsample_mean u_mean (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .row_beats (row_beats),
      .quads     (quads),
      .last_lane (last_lane),
      .odd_width (odd_width),
      .in_valid  (mean_beat_valid),
      .in_ready  (mean_beat_ready),
      .in_data   (mean_beat),
      .row       (mean_row),
      .row_open  (row_open(mean_row, open_limit)),
      .write     (mean_write),
      .write_row (mean_write_row),
      .write_quad(mean_quad),
      .write_mean(mean_value),
      .rows_done (mean_rows)
  );

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  logic                                     issue_valid;
  logic                                     issue_room;
  logic [       Taps-1:0][DispOutWidth-1:0] tap_disp;
  logic [       Taps-1:0][  PixelWidth-1:0] tap_mean;
  logic [ PixelWidth-1:0]                   guide;
  logic [            1:0]                   phase;
  logic [  ConfWidth-1:0]                   centre_conf;
  logic                                     row_last;
  logic                                     frame_last;
  logic [CreditWidth-1:0]                   credits;
  logic                                     out_pop;

  dgv_upsample_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .width      (full_width),
      .low_width  (low_width),
      .quads      (quads),
      .last_lane  (last_lane),
      .height     (full_height),
      .low_height (low_height),
      .map_write  (map_write),
      .map_slot   (SlotWidth'(map_row)),
      .map_quad   (map_quad),
      .map_disp   (pixels.disp),
      .map_conf   (pixels.conf),
      .map_rows   (map_row),
      .mean_write (mean_write),
      .mean_slot  (SlotWidth'(mean_write_row)),
      .mean_quad  (mean_quad),
      .mean_value (mean_value),
      .mean_rows  (mean_rows),
      .released   (released),
      .guide_valid(guide_valid),
      .guide_ready(guide_ready),
      .guide_data (guide_beat),
      .issue_room (issue_room),
      .issue_valid(issue_valid),
      .tap_disp   (tap_disp),
      .tap_mean   (tap_mean),
      .guide      (guide),
      .phase      (phase),
      .conf       (centre_conf),
      .row_last   (row_last),
      .frame_last (frame_last)
  );

  // One credit per pixel from the window's issue register until it leaves
  // the output FIFO. Room also counts the pixel now in that register.
  assign issue_room = ((credits + CreditWidth'(issue_valid)) < CreditWidth'(OutDepth));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      credits <= '0;
    end else begin
      credits <= credits + CreditWidth'(issue_valid) - CreditWidth'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Weights, sums and division
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ConfWidth-1:0] conf;
    logic                 row_last;
    logic                 frame_last;
  } side_t;

  side_t                issue_side;
  logic                 sum_valid;
  logic  [NumWidth-1:0] sum_num;
  logic  [DenWidth-1:0] sum_den;
  side_t                sum_side;

  assign issue_side = '{conf: centre_conf, row_last: row_last, frame_last: frame_last};

  dgv_upsample_weight #(
      .SideWidth($bits(side_t))
  ) u_weight (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .spatial_lut(ctrl.desc.spatial_lut),
      .range_lut  (ctrl.desc.range_lut),
      .in_valid   (issue_valid),
      .in_disp    (tap_disp),
      .in_mean    (tap_mean),
      .in_guide   (guide),
      .in_phase   (phase),
      .in_side    (issue_side),
      .out_valid  (sum_valid),
      .out_num    (sum_num),
      .out_den    (sum_den),
      .out_side   (sum_side)
  );

  typedef struct packed {
    side_t side;
    logic  den_zero;
  } divide_side_t;

  divide_side_t                    divide_side;
  logic                            quotient_valid;
  logic         [DispOutWidth-1:0] quotient;
  divide_side_t                    quotient_side;

  assign divide_side = '{side: sum_side, den_zero: (sum_den == '0)};

  dgv_div_pipe #(
      .NumWidth     (NumWidth),
      .DenWidth     (DenWidth),
      .QuotientWidth(DispOutWidth),
      .SideWidth    ($bits(divide_side_t))
  ) u_divide (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (sum_valid),
      .in_num      (sum_num),
      .in_den      (sum_den),
      .in_side     (divide_side),
      .out_valid   (quotient_valid),
      .out_quotient(quotient),
      .out_side    (quotient_side)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DispOutWidth-1:0] disp;
    logic [ConfWidth-1:0]    conf;
    logic                    row_last;
    logic                    frame_last;
  } out_t;

  logic out_valid_q;
  out_t out_q;
  out_t out_head;
  logic out_empty;
  logic out_full;
  logic out_idle;
  logic writer_ready;
  logic unused_out;

  // A zero weight sum gives an invalid pixel with confidence 0
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= quotient_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (quotient_valid) begin
      out_q.disp       <= quotient_side.den_zero ? DispInvalid : quotient;
      out_q.conf       <= quotient_side.den_zero ? '0 : quotient_side.side.conf;
      out_q.row_last   <= quotient_side.side.row_last;
      out_q.frame_last <= quotient_side.side.frame_last;
    end
  end

  dgv_post_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (out_valid_q),
      .push_data(out_q),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .idle     (out_idle)
  );

  assign unused_out = out_full ^ out_idle;
  assign out_pop    = !out_empty && writer_ready;

  dgv_post_writer #(
      .Lanes(1)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state == StateSetup),
      .epoch        (epoch),
      .disp_base    (ctrl.desc.disp_base),
      .disp_stride  (ctrl.desc.disp_stride),
      .conf_base    (ctrl.desc.conf_base),
      .conf_stride  (ctrl.desc.conf_stride),
      .hold         (clear || ctrl.flush),
      .in_valid     (!out_empty),
      .in_ready     (writer_ready),
      .in_disp      (out_head.disp),
      .in_conf      (out_head.conf),
      .in_count     (1'b1),
      .in_row_last  (out_head.row_last),
      .in_frame_last(out_head.frame_last),
      .wr           (wr),
      .finished     (writer_finished),
      .drained      (writer_drained)
  );

endmodule
