// =============================================================================
// dgv_postfilter.sv
// Uniqueness threshold and 3x3 median of the raw maps
// =============================================================================

// The map is processed in passes of one row each, four pixels per cycle. Pass
// p brings in raw row p and puts out filtered row p - 1, with the two rows
// before it held in a line buffer, so a map of H rows takes H + 1 passes.
// Without the median the same path puts out the centre pixels.
module dgv_postfilter
  import dgv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          dgv_post_if.post    ctrl,
          dgv_rd_if.client    rd,
          dgv_wr_if.client    wr,
          dgv_pixel_if.source pixels
);

  localparam int Lanes = 4;
  localparam int Columns = Lanes + 2;
  localparam int Rows = 3;
  localparam int QuadWidth = XWidth - 1;
  localparam int MaxQuads = MaxWidth / Lanes;
  localparam int LineAddrWidth = $clog2(MaxQuads);
  localparam int TotalWidth = 19;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageShift = 12;
  localparam int PageBeatShift = PageShift - BeatShift;
  localparam int OutDepth = 16;
  localparam int CreditWidth = $clog2(OutDepth + 1);
  localparam int SetupCycles = 5;
  localparam int GroupWidth = $clog2(Lanes + 1);

  typedef logic [Lanes-1:0][DispOutWidth-1:0] disp_group_t;
  typedef logic [Lanes-1:0][ConfWidth-1:0] conf_group_t;
  typedef logic [Rows-1:0][DispOutWidth-1:0] column_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateSetup,
    StateRun,
    StateFinish,
    StateDone,
    StateFlush
  } state_e;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  state_e                           state;
  logic                             epoch;
  logic   [$clog2(SetupCycles)-1:0] setup_count;
  logic                             frame_sent;
  logic                             frame_out;
  logic                             writer_finished;
  logic                             writer_drained;
  logic                             clear;
  logic                             half_res;

  assign ctrl.start_ready = (state == StateIdle) && !ctrl.flush;
  assign ctrl.idle        = (state == StateIdle);
  assign ctrl.done        = (state == StateDone) && !ctrl.flush;
  assign clear            = (state != StateRun) && (state != StateFinish);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= StateIdle;
      epoch       <= 1'b0;
      setup_count <= '0;
    end else if (ctrl.flush && (state != StateIdle)) begin
      // Flush is held until idle, so a unit stays here until its writer has
      // sent the beats of every burst the DMA has taken
      state <= (writer_drained || ctrl.desc.half_res) ? StateIdle : StateFlush;
    end else begin
      unique case (state)
        StateIdle: begin
          if (ctrl.start_valid && ctrl.start_ready) begin
            state       <= StateSetup;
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
          if (frame_out) begin
            state <= StateFinish;
          end
        end
        StateFinish: begin
          if (half_res ? frame_sent : writer_finished) begin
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
  // Map size at level f, groups and beats per row, and the region sizes, one
  // step per cycle. The confidence region follows the disparity region on the
  // next 4 KB boundary. The read path loads its start values in the last
  // setup cycle.
  logic  [    XWidth-1:0] map_width;
  logic  [    YWidth-1:0] map_height;
  logic  [ QuadWidth-1:0] quads;
  logic  [ QuadWidth-2:0] disp_row_beats;
  logic  [ QuadWidth-3:0] conf_row_beats;
  logic  [TotalWidth-1:0] disp_total;
  logic  [TotalWidth-1:0] conf_total;
  addr_t                  conf_region;
  logic  [           1:0] last_lane;
  logic                   median_en;
  logic  [TotalWidth-1:0] disp_pages;

  assign disp_pages = (disp_total + TotalWidth'((1 << PageBeatShift) - 1)) >> PageBeatShift;

  always_ff @(posedge clk) begin
    if (state == StateSetup) begin
      if (ctrl.desc.half_res) begin
        map_width  <= XWidth'(({1'b0, ctrl.desc.width} + 1'b1) >> 1);
        map_height <= YWidth'(({1'b0, ctrl.desc.height} + 1'b1) >> 1);
      end else begin
        map_width  <= ctrl.desc.width;
        map_height <= ctrl.desc.height;
      end
      quads          <= QuadWidth'(({1'b0, map_width} + 13'd3) >> 2);
      disp_row_beats <= (QuadWidth - 1)'(({1'b0, map_width} + 13'd7) >> 3);
      conf_row_beats <= (QuadWidth - 2)'(({1'b0, map_width} + 13'd15) >> 4);
      disp_total     <= TotalWidth'(map_height) * TotalWidth'(disp_row_beats);
      conf_total     <= TotalWidth'(map_height) * TotalWidth'(conf_row_beats);
      conf_region    <= ctrl.raw_base + (addr_t'(disp_pages) << PageShift);
      last_lane      <= map_width[1:0] - 1'b1;
    end
  end

  // Modes of the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      median_en <= 1'b0;
      half_res  <= 1'b0;
    end else if (state == StateSetup) begin
      median_en <= ctrl.desc.median_en;
      half_res  <= ctrl.desc.half_res;
    end
  end

  // ---------------------------------------------------------------------------
  // Raw rows
  // ---------------------------------------------------------------------------
  logic        in_valid;
  logic        in_ready;
  disp_group_t in_disp;
  conf_group_t in_conf;

  dgv_postfilter_read u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .epoch      (epoch),
      .disp_region(ctrl.raw_base),
      .conf_region(conf_region),
      .disp_total (disp_total),
      .conf_total (conf_total),
      .quads      (quads),
      .threshold  (ctrl.desc.uniq_thresh),
      .rd         (rd),
      .out_valid  (in_valid),
      .out_ready  (in_ready),
      .out_disp   (in_disp),
      .out_conf   (in_conf)
  );

  // ---------------------------------------------------------------------------
  // Pass and group issue
  // ---------------------------------------------------------------------------
  logic [     YWidth-1:0] pass;
  logic [  QuadWidth-1:0] quad;
  logic                   pass_input;
  logic                   pass_output;
  logic                   issue;
  logic                   last_quad;
  logic                   last_pass;
  logic [CreditWidth-1:0] credits;
  logic                   out_pop;

  assign pass_input = (pass != map_height);
  assign pass_output = (pass != '0);
  assign last_quad = (quad == quads - 1'b1);
  assign last_pass = (pass == map_height);
  assign issue       = (state == StateRun) && !frame_out
      && (!pass_input || in_valid)
      && (!pass_output || (credits != CreditWidth'(OutDepth)));
  assign in_ready = issue && pass_input;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pass      <= '0;
      quad      <= '0;
      frame_out <= 1'b0;
    end else if (issue) begin
      quad <= last_quad ? '0 : quad + 1'b1;
      if (last_quad) begin
        pass <= pass + 1'b1;
      end
      if (last_quad && last_pass) begin
        frame_out <= 1'b1;
      end
    end
  end

  // Output credits, one per group from issue until it leaves the output FIFO
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      credits <= '0;
    end else begin
      credits <= credits + CreditWidth'(issue && pass_output) - CreditWidth'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------
  // A word holds the disparities of rows p - 2 and p - 1 and the confidences
  // of row p - 1 for one group. It is read at issue and written back one
  // cycle later with row p - 1 and row p.
  typedef struct packed {
    disp_group_t older;
    disp_group_t newer;
    conf_group_t newer_conf;
  } line_t;

  typedef struct packed {
    logic                 has_input;
    logic                 has_output;
    logic                 first_row;
    logic                 first_quad;
    logic                 last_quad;
    logic                 last_pass;
    logic [QuadWidth-1:0] quad;
    disp_group_t          disp;
    conf_group_t          conf;
  } issued_t;

  logic    issued_valid_q;
  issued_t issued_q;
  line_t   line_read;
  line_t   line_write;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issued_valid_q <= 1'b0;
    end else begin
      issued_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_q <= '{
          has_input: pass_input,
          has_output: pass_output,
          first_row: (pass == YWidth'(1)),
          first_quad: (quad == '0),
          last_quad: last_quad,
          last_pass: last_pass,
          quad: quad,
          disp: in_disp,
          conf: in_conf
      };
    end
  end

  assign line_write = '{older: line_read.newer, newer: issued_q.disp, newer_conf: issued_q.conf};

  dgv_ram_1r1w #(
      .Width($bits(line_t)),
      .Depth(MaxQuads)
  ) u_line (
      .clk       (clk),
      .write_en  (issued_valid_q && issued_q.has_input),
      .write_addr(LineAddrWidth'(issued_q.quad)),
      .write_data(line_write),
      .write_mask('1),
      .read_en   (issue),
      .read_addr (LineAddrWidth'(quad)),
      .read_data (line_read)
  );

  // Rows above and below clamp to the map
  typedef struct packed {
    column_t [Lanes-1:0] column;
    conf_group_t         conf;
    logic                first_quad;
    logic                last_quad;
    logic                last_frame;
  } group_t;

  group_t arrive;
  logic   arrive_valid;

  assign arrive_valid = issued_valid_q && issued_q.has_output;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      arrive.column[lane][0] = issued_q.first_row ? line_read.newer[lane] : line_read.older[lane];
      arrive.column[lane][1] = line_read.newer[lane];
      arrive.column[lane][2] = issued_q.has_input ? issued_q.disp[lane] : line_read.newer[lane];
    end
    arrive.conf       = line_read.newer_conf;
    arrive.first_quad = issued_q.first_quad;
    arrive.last_quad  = issued_q.last_quad;
    arrive.last_frame = issued_q.last_pass && issued_q.last_quad;
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // A group waits in hold until the next one brings its right neighbour
  // column. The last group of a row clamps instead, and the last of the map
  // leaves on its own.
  typedef struct packed {
    logic [GroupWidth-1:0] count;
    logic                  row_last;
    logic                  frame_last;
    disp_group_t           centre;
    conf_group_t           conf;
  } side_t;

  logic                  hold_valid;
  group_t                hold;
  column_t               left_column;
  logic                  emit;
  logic    [        1:0] hold_last_lane;
  logic                  window_valid_q;
  column_t [Columns-1:0] window_q;
  side_t                 window_side_q;
  column_t [Columns-1:0] window;
  side_t                 window_side;

  assign emit           = hold_valid && (arrive_valid || hold.last_frame);
  assign hold_last_lane = hold.last_quad ? last_lane : 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid <= 1'b0;
    end else if (arrive_valid) begin
      hold_valid <= 1'b1;
    end else if (emit) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      hold        <= arrive;
      left_column <= hold.column[Lanes-1];
    end
  end

  always_comb begin
    window[0] = hold.first_quad ? hold.column[0] : left_column;
    for (int lane = 0; lane < Lanes; lane++) begin
      window[lane+1] = (2'(lane) <= hold_last_lane) ? hold.column[lane]
                                                     : hold.column[hold_last_lane];
    end
    window[Columns-1] = hold.last_quad ? hold.column[hold_last_lane] : arrive.column[0];
    for (int lane = 0; lane < Lanes; lane++) begin
      window_side.centre[lane] = hold.column[lane][1];
    end
    window_side.conf       = hold.conf;
    window_side.count      = GroupWidth'(hold_last_lane) + 1'b1;
    window_side.row_last   = hold.last_quad;
    window_side.frame_last = hold.last_frame;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      window_q      <= window;
      window_side_q <= window_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Median and output
  // ---------------------------------------------------------------------------
  logic        median_valid;
  disp_group_t median;
  side_t       median_side;

  dgv_median9 #(
      .Lanes(Lanes),
      .Width(DispOutWidth),
      .SideWidth($bits(side_t))
  ) u_median (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (window_valid_q),
      .in_column (window_q),
      .in_side   (window_side_q),
      .out_valid (median_valid),
      .out_median(median),
      .out_side  (median_side)
  );

  typedef struct packed {
    disp_group_t           disp;
    conf_group_t           conf;
    logic [GroupWidth-1:0] count;
    logic                  row_last;
    logic                  frame_last;
  } out_t;

  logic out_valid_q;
  out_t out_q;
  out_t out_head;
  logic out_empty;
  logic out_full;
  logic out_idle;
  logic unused_out;

  // An invalid centre stays invalid, and five or more invalid pixels give an
  // invalid median. The centre's confidence goes with a valid result.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= median_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (median_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!median_en) begin
          out_q.disp[lane] <= median_side.centre[lane];
          out_q.conf[lane] <= median_side.conf[lane];
        end else if ((median_side.centre[lane] == DispInvalid) || (median[lane] == DispInvalid)) begin
          out_q.disp[lane] <= DispInvalid;
          out_q.conf[lane] <= '0;
        end else begin
          out_q.disp[lane] <= median[lane];
          out_q.conf[lane] <= median_side.conf[lane];
        end
      end
      out_q.count      <= median_side.count;
      out_q.row_last   <= median_side.row_last;
      out_q.frame_last <= median_side.frame_last;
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

  // ---------------------------------------------------------------------------
  // Destinations
  // ---------------------------------------------------------------------------
  // Level-1 maps go to the upsampler, full-resolution maps to memory.
  logic writer_ready;
  logic to_writer;

  assign to_writer         = !half_res;
  assign out_pop           = !out_empty && (to_writer ? writer_ready : pixels.ready);

  assign pixels.valid      = !out_empty && !to_writer;
  assign pixels.disp       = out_head.disp;
  assign pixels.conf       = out_head.conf;
  assign pixels.count      = out_head.count;
  assign pixels.row_last   = out_head.row_last;
  assign pixels.frame_last = out_head.frame_last;

  dgv_post_writer #(
      .Lanes(Lanes)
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
      .in_valid     (!out_empty && to_writer),
      .in_ready     (writer_ready),
      .in_disp      (out_head.disp),
      .in_conf      (out_head.conf),
      .in_count     (out_head.count),
      .in_row_last  (out_head.row_last),
      .in_frame_last(out_head.frame_last),
      .wr           (wr),
      .finished     (writer_finished),
      .drained      (writer_drained)
  );

  // The upsampler has every group once the last one is taken
  always_ff @(posedge clk) begin
    if (!rst_n || (state == StateSetup)) begin
      frame_sent <= 1'b0;
    end else if (out_pop && out_head.frame_last && !to_writer) begin
      frame_sent <= 1'b1;
    end
  end

endmodule
