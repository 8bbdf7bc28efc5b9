// =============================================================================
// dgv_upsample_checker.sv
// Assertions of the upsampler
// =============================================================================

module dgv_upsample_checker
  import dgv_pkg::*;
#(
    parameter int OutDepth = 32,
    parameter int CreditWidth = 6,
    parameter int NumWidth = 36,
    parameter int DenWidth = 20,
    parameter int Slots = 4
) (
    input logic                                clk,
    input logic                                rst_n,
          dgv_post_if.post                     ctrl,
          dgv_pixel_if.sink                    pixels,
          dgv_rd_if.client                     rd,
    input logic                                clear,
    input logic             [      YWidth-1:0] map_row,
    input logic                                mean_write,
    input logic             [      YWidth-1:0] mean_write_row,
    input logic             [      YWidth-1:0] released,
    input logic             [ CreditWidth-1:0] credits,
    input logic                                sum_valid,
    input logic             [    NumWidth-1:0] sum_num,
    input logic             [    DenWidth-1:0] sum_den,
    input logic                                quotient_valid,
    input logic             [DispOutWidth-1:0] quotient,
    input logic                                den_zero,
    input logic                                writer_finished
);

  localparam int PageBeats = 256;
  localparam int QuotientWidth = DispOutWidth;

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
      !rst_n |=> !rd.req_valid && !pixels.ready && !ctrl.done && ctrl.idle)
  else $error("upsampler not idle after reset");

  a_done_pulse :
  assert property (ctrl.done |=> !ctrl.done)
  else $error("done longer than one cycle");

  a_start_idle :
  assert property (ctrl.start_ready |-> ctrl.idle)
  else $error("start taken while a pass runs");

  a_done_written :
  assert property (ctrl.done && ctrl.desc.half_res |-> $past(writer_finished))
  else $error("done before every write has its response");

  a_flush_no_done :
  assert property (ctrl.flush |-> !ctrl.done)
  else $error("done during a flush");

  // ---------------------------------------------------------------------------
  // Guide reads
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
  // Line buffer slots
  // ---------------------------------------------------------------------------
  // Row j overwrites row j - 4, whose last reader is centre row j - 3
  a_map_slot_free :
  assert property (pixels.valid && pixels.ready
      |-> (map_row < YWidth'(Slots)) || (map_row <= released + YWidth'(Slots - 2)))
  else $error("level-1 row %0d written before row %0d is read", map_row, map_row - 4);

  a_mean_slot_free :
  assert property (mean_write |-> (mean_write_row < YWidth'(Slots))
      || (mean_write_row <= released + YWidth'(Slots - 2)))
  else
    $error(
        "guide means of row %0d written before row %0d is read", mean_write_row, mean_write_row - 4
    );

  a_credits :
  assert property (credits <= CreditWidth'(OutDepth))
  else $error("%0d output credits in use of %0d", credits, OutDepth);

  // ---------------------------------------------------------------------------
  // Division
  // ---------------------------------------------------------------------------
  // The weighted mean of 16-bit disparities fits the quotient, which the
  // divider needs, and it is never the invalid code.
  a_divider_range :
  assert property (sum_valid && (sum_den != '0)
      |-> (NumWidth - QuotientWidth)'(sum_num >> QuotientWidth) < (NumWidth - QuotientWidth)'(sum_den))
  else $error("quotient %0d / %0d does not fit 16 bits", sum_num, sum_den);

  a_quotient_valid :
  assert property (quotient_valid && !den_zero |-> quotient != DispInvalid)
  else $error("weighted mean equals the invalid code");

endmodule

bind dgv_upsample dgv_upsample_checker #(
    .OutDepth   (OutDepth),
    .CreditWidth(CreditWidth),
    .NumWidth   (NumWidth),
    .DenWidth   (DenWidth),
    .Slots      (Slots)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl           (ctrl),
    .pixels         (pixels),
    .rd             (rd),
    .clear          (clear),
    .map_row        (map_row),
    .mean_write     (mean_write),
    .mean_write_row (mean_write_row),
    .released       (released),
    .credits        (credits),
    .sum_valid      (sum_valid),
    .sum_num        (sum_num),
    .sum_den        (sum_den),
    .quotient_valid (quotient_valid),
    .quotient       (quotient),
    .den_zero       (quotient_side.den_zero),
    .writer_finished(writer_finished)
);
