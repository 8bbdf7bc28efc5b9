// =============================================================================
// dgv_postfilter_checker.sv
// Assertions of the post-filter
// =============================================================================

module dgv_postfilter_checker
  import dgv_pkg::*;
#(
    parameter int OutDepth = 16,
    parameter int CreditWidth = 5,
    parameter int LineAddrWidth = 9
) (
    input logic                                   clk,
    input logic                                   rst_n,
          dgv_post_if.post                        ctrl,
          dgv_rd_if.client                        rd,
          dgv_pixel_if.source                     pixels,
    input logic                                   line_write,
    input logic               [LineAddrWidth-1:0] line_write_addr,
    input logic                                   line_read,
    input logic               [LineAddrWidth-1:0] line_read_addr,
    input logic               [  CreditWidth-1:0] credits,
    input logic                                   clear,
    input logic                                   writer_finished
);

  localparam int PageBeats = 256;

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled);

  // ---------------------------------------------------------------------------
  // Reset and control
  // ---------------------------------------------------------------------------
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> !rd.req_valid && !pixels.valid && !ctrl.done && ctrl.idle)
  else $error("post-filter not idle after reset");

  a_done_pulse :
  assert property (ctrl.done |=> !ctrl.done)
  else $error("done longer than one cycle");

  a_start_idle :
  assert property (ctrl.start_ready |-> ctrl.idle)
  else $error("start taken while a pass runs");

  // Every map write has its response before done
  a_done_written :
  assert property (ctrl.done && !ctrl.desc.half_res |-> $past(writer_finished))
  else $error("done before every write has its response");

  a_flush_idle :
  assert property (ctrl.flush && ctrl.desc.half_res |=> ctrl.idle)
  else $error("half-resolution pass not idle one cycle after flush");

  a_flush_no_done :
  assert property (ctrl.flush |-> !ctrl.done)
  else $error("done during a flush");

  // ---------------------------------------------------------------------------
  // Raw map reads
  // ---------------------------------------------------------------------------
  a_read_aligned :
  assert property (rd.req_valid |-> rd.req_addr[3:0] == '0)
  else $error("read request at %h not 16-byte aligned", rd.req_addr);

  a_read_beats :
  assert property (rd.req_valid |-> rd.req_beats inside {[1 : MaxBurstBeats]})
  else $error("read request of %0d beats", rd.req_beats);

  a_read_page :
  assert property (rd.req_valid |-> (int'(rd.req_addr[11:4]) + int'(rd.req_beats)) <= PageBeats)
  else $error("read request at %h of %0d beats crosses 4 KB", rd.req_addr, rd.req_beats);

  // Regions start on 4 KB boundaries and are read in bursts of 16 beats, so
  // every burst starts on a 256-byte boundary
  a_read_burst :
  assert property (rd.req_valid |-> rd.req_addr[7:0] == '0)
  else $error("read burst at %h off a 256-byte boundary", rd.req_addr);

  a_read_stable :
  assert property (disable iff (!rst_n || !settled || clear)
      rd.req_valid && !rd.req_ready |=> rd.req_valid && $stable(
      rd.req_addr
  ) && $stable(
      rd.req_beats
  ) && $stable(
      rd.req_tag
  ))
  else $error("read request changed before it was taken");

  // ---------------------------------------------------------------------------
  // Pixels to the upsampler
  // ---------------------------------------------------------------------------
  a_pixels_half :
  assert property (pixels.valid |-> ctrl.desc.half_res)
  else $error("pixel stream used at full resolution");

  a_pixels_stable :
  assert property (disable iff (!rst_n || !settled || clear)
      pixels.valid && !pixels.ready |=> pixels.valid && $stable(
      pixels.disp
  ) && $stable(
      pixels.conf
  ) && $stable(
      pixels.count
  ) && $stable(
      pixels.row_last
  ) && $stable(
      pixels.frame_last
  ))
  else $error("pixel group changed before it was taken");

  a_pixels_count :
  assert property (pixels.valid |-> pixels.count inside {[1 : 4]}
      && (pixels.row_last || (pixels.count == 3'd4)))
  else $error("group of %0d pixels inside a row", pixels.count);

  // ---------------------------------------------------------------------------
  // Line buffer and output credits
  // ---------------------------------------------------------------------------
  // The write-back never meets the read of the same group, so the RAM's
  // same-address behaviour is not relied on.
  a_line_hazard :
  assert property (line_write && line_read |-> line_write_addr != line_read_addr)
  else $error("line buffer read and written at group %0d in one cycle", line_read_addr);

  a_credits :
  assert property (credits <= CreditWidth'(OutDepth))
  else $error("%0d output credits in use of %0d", credits, OutDepth);

endmodule

bind dgv_postfilter dgv_postfilter_checker #(
    .OutDepth     (OutDepth),
    .CreditWidth  (CreditWidth),
    .LineAddrWidth(LineAddrWidth)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl           (ctrl),
    .rd             (rd),
    .pixels         (pixels),
    .line_write     (issued_valid_q && issued_q.has_input),
    .line_write_addr(LineAddrWidth'(issued_q.quad)),
    .line_read      (issue),
    .line_read_addr (LineAddrWidth'(quad)),
    .credits        (credits),
    .clear          (clear),
    .writer_finished(writer_finished)
);
