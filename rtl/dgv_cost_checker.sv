// =============================================================================
// dgv_cost_checker.sv
// Assertions of the cost channel
// =============================================================================

module dgv_cost_checker
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
#(
    parameter int TagWidth = 8,
    parameter int CountOutWidth = 4
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               flush,
    input logic  [        XWidth-1:0]                                         width,
    input logic  [  DispCntWidth-1:0]                                         disp_range,
    input logic                                                               cmd_valid,
    input logic                                                               cmd_ready,
    input logic                                                               done,
    input logic                                                               idle,
    input logic                                                               req_valid,
    input logic                                                               req_ready,
    input addr_t                                                              req_addr,
    input logic  [               4:0]                                         req_beats,
    input logic  [      TagWidth-1:0]                                         req_tag,
    input logic                                                               data_valid,
    input logic                                                               data_last,
    input logic  [      TagWidth-1:0]                                         data_tag,
    input logic                                                               out_valid,
    input logic                                                               out_ready,
    input logic  [    LevelWidth-1:0]                                         out_level,
    input logic  [  TileRowWidth-1:0]                                         out_row,
    input logic  [        XWidth-1:0]                                         out_col,
    input logic  [ CountOutWidth-1:0]                                         out_col_count,
    input logic  [  DispIdxWidth-1:0]                                         out_d_base,
    input logic                                                               out_last,
    input logic                                                               advance,
    input logic  [               1:0]                                         buffer_count,
    input logic                                                               push,
    input logic  [  RowBankWidth-1:0]                                         read_row_bank,
    input logic                                                               right_read_en,
    input logic  [      RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] right_read_addr,
    input logic                                                               left_read_en,
    input logic  [      RowBanks-1:0][ LeftWordBanks-1:0][ LeftAddrWidth-1:0] left_read_addr,
    input logic                                                               write_valid,
    input logic                                                               write_right,
    input logic  [  RowBankWidth-1:0]                                         write_bank,
    input logic                                                               write_odd,
    input logic  [RightAddrWidth-1:0]                                         right_write_addr,
    input logic  [ LeftAddrWidth-1:0]                                         left_write_addr,
    input logic                                                               release_valid,
    input logic                                                               ctx_pop,
    input logic                                                               ctx_draining,
    input logic                                                               walk_fire,
    input logic  [  RowBankWidth-1:0]                                         walk_row_bank,
    input logic                                                               walk_right_ready,
    input logic                                                               walk_left_ready
);

  localparam int PageShift = 12;
  localparam int BeatShift = 4;
  localparam int Tags = 1 << TagWidth;
  localparam int PageBeatWidth = PageShift - BeatShift + 1;
  localparam int PageBeats = 1 << (PageShift - BeatShift);

  default clocking @(posedge clk);
  endclocking

  logic settled;
  logic reset_taken;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // Outputs are registers with a synchronous reset, so they are known from the
  // first clock edge in reset on
  initial reset_taken = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_taken <= 1'b1;
    end
  end

  default disable iff (!rst_n || !settled);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_req :
  assert property (@(posedge clk) disable iff (1'b0) reset_taken && !settled |-> !req_valid)
  else $error("read request out of reset");

  a_reset_out :
  assert property (@(posedge clk) disable iff (1'b0) reset_taken && !settled |-> !out_valid)
  else $error("cost beat out of reset");

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic [PageShift-BeatShift:0] end_beat;

  assign end_beat = {1'b0, req_addr[PageShift-1:BeatShift]} + PageBeatWidth'(req_beats);

  a_req_aligned :
  assert property (req_valid |-> req_addr[BeatShift-1:0] == '0)
  else $error("read request %h not 16-byte aligned", req_addr);

  a_req_beats :
  assert property (req_valid |-> req_beats inside {[1 : MaxBurstBeats]})
  else $error("read request of %0d beats", req_beats);

  a_req_page :
  assert property (req_valid |-> end_beat <= PageBeatWidth'(PageBeats))
  else $error("read request %h of %0d beats crosses 4 KB", req_addr, req_beats);

  a_req_stable :
  assert property (req_valid && !req_ready && !flush |=> req_valid && $stable(
      {req_addr, req_beats, req_tag}
  ))
  else $error("read request changed before it was taken");

  // Beats of every tag: a tag is reused only after its last beat, and every
  // request returns exactly the beats it asked for
  logic [Tags-1:0]      tag_busy;
  logic [Tags-1:0][4:0] tag_left;

  // A flush forgets every read, so the tags start afresh after it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_busy <= '0;
    end else begin
      if (data_valid) begin
        tag_left[data_tag] <= tag_left[data_tag] - 1'b1;
        if (data_last) begin
          tag_busy[data_tag] <= 1'b0;
        end
      end
      if (req_valid && req_ready) begin
        tag_busy[req_tag] <= 1'b1;
        tag_left[req_tag] <= req_beats;
      end
    end
  end

  a_tag_free :
  assert property (req_valid && req_ready |-> !tag_busy[req_tag])
  else $error("tag %0d issued while in flight", req_tag);

  a_data_tag :
  assert property (data_valid && !flush |-> tag_busy[data_tag])
  else $error("beat for tag %0d, which has no read in flight", data_tag);

  a_data_last :
  assert property (data_valid && !flush |-> data_last == (tag_left[data_tag] == 5'd1))
  else $error("last flag of tag %0d with %0d beats left", data_tag, tag_left[data_tag]);

  // ---------------------------------------------------------------------------
  // Cost beats
  // ---------------------------------------------------------------------------
  a_out_stable :
  assert property (out_valid && !out_ready |=> flush || (out_valid && $stable(
      out_level
  ) && $stable(
      out_row
  ) && $stable(
      out_col
  ) && $stable(
      out_col_count
  ) && $stable(
      out_d_base
  ) && $stable(
      out_last
  )))
  else $error("cost beat changed before it was taken");

  a_out_columns :
  assert property (out_valid |-> out_col_count <= CountOutWidth'(CostLanes)
                   && (out_col_count == '0 || XWidth'(out_col) + XWidth'(out_col_count)
                       <= width))
  else $error("beat at column %0d with %0d columns beyond the frame", out_col, out_col_count);

  a_out_disparity :
  assert property (out_valid |-> out_d_base[2:0] == '0 && DispCntWidth'(out_d_base) < disp_range)
  else $error("beat at d %0d", out_d_base);

  a_done_after_last :
  assert property (out_valid && out_ready && out_last && !flush |=> flush || done)
  else $error("last beat taken without done");

  a_done_only :
  assert property (done |-> $past(out_valid && out_ready && out_last))
  else $error("done without a last beat");

  a_no_cmd_in_flush :
  assert property (flush |-> !cmd_ready)
  else $error("command taken during flush");

  a_no_done_in_flush :
  assert property (flush |-> !done)
  else $error("tile done during flush");

  a_idle_quiet :
  assert property (idle |-> !req_valid && !out_valid)
  else $error("idle with a request or a beat pending");

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  a_buffer_room :
  assert property (push |-> buffer_count < 2'd2)
  else $error("output buffer overflow");

  a_stall_full :
  assert property (!advance |-> buffer_count == 2'd2)
  else $error("pipeline stalled with room in the output buffer");

  a_issue_ready :
  assert property (walk_fire |-> walk_right_ready && walk_left_ready)
  else $error("item issued before its rows arrived");

  a_one_draining :
  assert property (ctx_pop |-> !ctx_draining)
  else $error("a tile finished its walk while the one before it still drains");

  a_release_moves :
  assert property (release_valid |-> advance)
  else $error("pair released while its last read is held");

  // A buffer word is never read in the cycle it is written, except in the row
  // bank that an item does not use (buffer row seven below its first row)
  logic [RowBankWidth-1:0] read_bank;
  logic [RowBankWidth-1:0] spare_bank;
  logic                    right_clash;
  logic                    left_clash;
  assign read_bank = advance ? walk_row_bank : read_row_bank;
  assign spare_bank = read_bank + RowBankWidth'(WindowRows);

  assign right_clash = write_valid && write_right && right_read_en && write_bank != spare_bank
                     && right_read_addr[write_bank][{write_odd, 1'b0}] == right_write_addr;
  assign left_clash  = write_valid && !write_right && left_read_en && write_bank != spare_bank
                     && left_read_addr[write_bank][write_odd] == left_write_addr;

  a_no_right_clash :
  assert property (!right_clash)
  else
    $error(
        "right buffer word %0d of row bank %0d read while it is written",
        right_write_addr,
        write_bank
    );

  a_no_left_clash :
  assert property (!left_clash)
  else
    $error(
        "left buffer word %0d of row bank %0d read while it is written", left_write_addr, write_bank
    );

  logic unused_checker;
  assign unused_checker = cmd_valid;

endmodule

bind dgv_cost dgv_cost_checker #(
    .TagWidth     (TagWidth),
    .CountOutWidth(CountOutWidth)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (tile.flush),
    .width           (job.width),
    .disp_range      (job.disp_range),
    .cmd_valid       (tile.cmd_valid),
    .cmd_ready       (tile.cmd_ready),
    .done            (tile.done),
    .idle            (tile.idle),
    .req_valid       (img_rd.req_valid),
    .req_ready       (img_rd.req_ready),
    .req_addr        (img_rd.req_addr),
    .req_beats       (img_rd.req_beats),
    .req_tag         (img_rd.req_tag),
    .data_valid      (img_rd.data_valid),
    .data_last       (img_rd.data_last),
    .data_tag        (img_rd.data_tag),
    .out_valid       (cost_out.valid),
    .out_ready       (cost_out.ready),
    .out_level       (cost_out.level),
    .out_row         (cost_out.row),
    .out_col         (cost_out.col),
    .out_col_count   (cost_out.col_count),
    .out_d_base      (cost_out.d_base),
    .out_last        (cost_out.last),
    .advance         (advance),
    .buffer_count    (buffer_count),
    .push            (push),
    .read_row_bank   (read_item.row_bank),
    .right_read_en   (right_read_en),
    .right_read_addr (right_read_addr),
    .left_read_en    (left_read_en),
    .left_read_addr  (left_read_addr),
    .write_valid     (write_valid),
    .write_right     (write_right),
    .write_bank      (write_bank),
    .write_odd       (write_odd),
    .right_write_addr(write_right_addr),
    .left_write_addr (write_left_addr),
    .release_valid   (release_valid),
    .ctx_pop         (ctx_pop),
    .ctx_draining    (u_tile.draining),
    .walk_fire       (u_walk.fire),
    .walk_row_bank   (walk_row[RowBankWidth-1:0]),
    .walk_right_ready(right_ready),
    .walk_left_ready (left_ready)
);
