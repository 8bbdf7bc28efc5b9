// =============================================================================
// dgv_post_writer_checker.sv
// Assertions of the post-pass map writer
// =============================================================================

module dgv_post_writer_checker
  import dgv_pkg::*;
#(
    parameter int TagWidth = 8,
    parameter int OutstandingWidth = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic                         hold,
    input logic                         req_valid,
    input logic                         req_ready,
    input addr_t                        req_addr,
    input logic  [                 4:0] req_beats,
    input logic  [        TagWidth-1:0] req_tag,
    input logic                         data_valid,
    input logic                         data_ready,
    input logic  [    AxiDataWidth-1:0] data,
    input logic  [    AxiStrbWidth-1:0] strb,
    input logic                         data_last,
    input logic                         send_empty,
    input logic                         send_idle,
    input logic                         head_beats_empty,
    input logic                         finished,
    input logic                         drained,
    input logic  [OutstandingWidth-1:0] outstanding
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
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_valid :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !req_valid && !data_valid)
  else $error("write request or data valid after reset");

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  a_request_aligned :
  assert property (req_valid |-> req_addr[3:0] == '0)
  else $error("write request at %h not 16-byte aligned", req_addr);

  a_request_beats :
  assert property (req_valid |-> req_beats inside {[1 : MaxBurstBeats]})
  else $error("write request of %0d beats", req_beats);

  a_request_page :
  assert property (req_valid |-> (int'(req_addr[11:4]) + int'(req_beats)) <= PageBeats)
  else $error("write request at %h of %0d beats crosses 4 KB", req_addr, req_beats);

  // A request may be withdrawn only when the pass stops
  a_request_stable :
  assert property (disable iff (!rst_n || !settled || hold)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_tag
  ))
  else $error("write request changed before it was taken");

  a_request_hold :
  assert property (hold |=> !req_valid)
  else $error("write request raised while the pass is held");

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  // A burst is requested only once its beats are buffered, so a taken burst
  // never waits for data.
  a_data_buffered :
  assert property (!send_empty |-> !head_beats_empty)
  else $error("taken write burst waits for its beats");

  a_data_stable :
  assert property (data_valid && !data_ready |=> data_valid && $stable(
      data
  ) && $stable(
      strb
  ) && $stable(
      data_last
  ))
  else $error("write beat changed before it was taken");

  a_data_strobes :
  assert property (data_valid |-> strb[0] && ((strb & (strb + 1'b1)) == '0))
  else $error("write strobes %b are not a run of low bytes", strb);

  a_data_full_beat :
  assert property (data_valid && !data_last |-> strb == '1)
  else $error("partial strobes %b before the last beat of a burst", strb);

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  a_finished_outstanding :
  assert property (finished |-> outstanding == '0 && send_idle && !req_valid)
  else $error("writer finished with %0d writes outstanding", outstanding);

  a_drained :
  assert property (drained |-> send_idle && !data_valid)
  else $error("writer drained while a burst is being sent");

  a_outstanding_range :
  assert property (outstanding != '1)
  else $error("outstanding write count overflows");

  a_start_idle :
  assert property (start |-> send_empty)
  else $error("writer started while a burst was being sent");

endmodule

bind dgv_post_writer dgv_post_writer_checker #(
    .TagWidth        (TagWidth),
    .OutstandingWidth(OutstandingWidth)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .hold            (hold),
    .req_valid       (wr.req_valid),
    .req_ready       (wr.req_ready),
    .req_addr        (wr.req_addr),
    .req_beats       (wr.req_beats),
    .req_tag         (wr.req_tag),
    .data_valid      (wr.data_valid),
    .data_ready      (wr.data_ready),
    .data            (wr.data),
    .strb            (wr.strb),
    .data_last       (wr.data_last),
    .send_empty      (send_empty),
    .send_idle       (send_idle),
    .head_beats_empty(beat_empty[send_head.stream]),
    .finished        (finished),
    .drained         (drained),
    .outstanding     (outstanding)
);
