// =============================================================================
// dgv_pyramid_checker.sv
// Assertions of the pyramid unit
// =============================================================================

module dgv_pyramid_checker
  import dgv_pkg::*;
#(
    parameter int OutCountWidth = 2,
    parameter int OutDepth = 6,
    parameter int OutCounterWidth = 3,
    parameter int GroupIndexWidth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input logic                       done,
    input logic                       idle,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [     LevelWidth-1:0] in_level,
    input logic                       in_last,
    input logic [     LevelWidth-1:0] ctx_level,
    input logic [                1:0] ctx_count,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [     LevelWidth-1:0] out_level,
    input logic [         RowWidth:0] out_row,
    input logic [         XWidth-1:0] out_col,
    input logic [  OutCountWidth-1:0] out_col_count,
    input logic [   DispIdxWidth-1:0] out_d_base,
    input logic                       out_last,
    input logic [OutCounterWidth-1:0] out_count,
    input logic                       out_push,
    input logic                       acc_read,
    input logic [GroupIndexWidth-1:0] read_group,
    input logic                       acc_write,
    input logic [GroupIndexWidth-1:0] write_group
);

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

  default disable iff (!rst_n || !settled); a_reset_out :
  assert property (@(posedge clk) disable iff (1'b0) reset_taken && !settled |-> !out_valid)
  else $error("pyramid beat out of reset");

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  a_in_context :
  assert property (in_valid && in_ready |-> ctx_count != '0 && in_level == ctx_level)
  else $error("level-%0d beat taken for a level-%0d tile", in_level, ctx_level);

  a_in_flush :
  assert property (flush |-> !in_ready && !cmd_ready)
  else $error("input or command taken during flush");

  // ---------------------------------------------------------------------------
  // Output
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
  else $error("pyramid beat changed before it was taken");

  a_out_columns :
  assert property (out_valid |-> out_col_count inside {OutCountWidth'(1), OutCountWidth'(2)})
  else $error("pyramid beat with %0d columns", out_col_count);

  a_out_pair :
  assert property (out_valid && out_level != '0 |-> !out_col[0])
  else $error("coarse beat at odd column %0d", out_col);

  a_buffer_room :
  assert property (out_push |-> out_count < OutCounterWidth'(OutDepth))
  else $error("pyramid output buffer overflow");

  a_done_after_last :
  assert property (out_valid && out_ready && out_last && !flush |=> flush || done)
  else $error("last pyramid beat taken without done");

  a_no_done_in_flush :
  assert property (flush |-> !done)
  else $error("pyramid tile done during flush");

  a_idle_quiet :
  assert property (idle |-> !out_valid && ctx_count == '0)
  else $error("pyramid idle with work held");

  // The accumulator entry written in a cycle is never the one read, because the
  // beats of one d group are at least two cycles apart
  a_acc_hazard :
  assert property (acc_read && acc_write |-> read_group != write_group)
  else $error("accumulator entry %0d read while it is written", read_group);

  logic unused_checker;
  assign unused_checker = ^{cmd_valid, in_last};

endmodule

bind dgv_pyramid dgv_pyramid_checker #(
    .OutCountWidth  (OutCountWidth),
    .OutDepth       (OutDepth),
    .OutCounterWidth(OutCounterWidth),
    .GroupIndexWidth(GroupIndexWidth)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (tile.flush),
    .cmd_valid    (tile.cmd_valid),
    .cmd_ready    (tile.cmd_ready),
    .done         (tile.done),
    .idle         (tile.idle),
    .in_valid     (cost_in.valid),
    .in_ready     (cost_in.ready),
    .in_level     (cost_in.level),
    .in_last      (cost_in.last),
    .ctx_level    (ctx.level),
    .ctx_count    (ctx_count),
    .out_valid    (cost_out.valid),
    .out_ready    (cost_out.ready),
    .out_level    (cost_out.level),
    .out_row      (cost_out.row),
    .out_col      (cost_out.col),
    .out_col_count(cost_out.col_count),
    .out_d_base   (cost_out.d_base),
    .out_last     (cost_out.last),
    .out_count    (out_count),
    .out_push     (out_push),
    .acc_read     (weigh_valid),
    .read_group   (read_group),
    .acc_write    (acc_write),
    .write_group  (write_group)
);
