// =============================================================================
// dgv_tb_loss.sv  Lost element-cycles of one engine by cause
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
// The counts are package variables that the test reads after the job, so they
// are updated in place
/* verilator lint_off BLKSEQ */

// A launch is charged for the whole period of its zigzag, so every other
// cycle of the job window that starts no zigzag and lies outside a period
// is charged to exactly one cause, 64 element-cycles at a time. The first
// cause that applies wins, in the order of the checks below.
module dgv_tb_loss
  import dgv_pkg::*;
  import dgv_np_pkg::*;
  import dgv_tb_loss_pkg::*;
#(
    parameter int Engine = 0
) (
    input logic clk,

    // Scheduler
    input logic [           2:0] sched_state,
    input logic [LevelWidth-1:0] sched_level,
    input logic                  sched_finest,
    input logic                  sched_tile_ready,
    input logic                  sched_walking,
    input logic                  sched_room,

    // Engine command port and unit queues
    input logic       cmd_valid,
    input logic       cmd_ready,
    input logic [4:0] queue_room,
    input logic [4:0] queue_nonempty,

    // Store sequencer
    input logic     [            1:0] seq_state,
    input logic     [PeriodWidth-1:0] wait_count,
    input logic                       launch,
    input logic                       plan_valid,
    input np_zig_t                    zig,
    input np_tile_t                   tile,
    input logic     [  PairWidth-1:0] pairs_in,
    input logic                       prefetch_ready,
    input logic                       vert_ok,
    input logic                       horiz_ok,
    input logic                       horiz_export_ok,
    input logic                       seed_ok,
    input logic                       export_order_ok
);

  // State codes of dgv_sched and dgv_np_seq
  localparam logic [2:0] SchedIdle = 3'd0;
  localparam logic [2:0] SchedLevelSetup = 3'd1;
  localparam logic [2:0] SchedLevelArm = 3'd2;
  localparam logic [2:0] SchedRun = 3'd3;
  localparam logic [2:0] SchedPost = 3'd5;
  localparam logic [1:0] SeqIdle = 2'd0;
  localparam logic [1:0] SeqRun = 2'd1;

  // Engine unit queues
  localparam int UnitCost = 0;
  localparam int UnitPyramid = 1;
  localparam int UnitStore = 2;
  localparam int UnitSelect = 3;
  localparam int UnitBoundary = 4;

  logic [LevelWidth-1:0] first_level;
  bit                    launched;
  bit                    in_job;

  function automatic loss_e idle_cause();
    if (sched_state == SchedPost) return LossPost;
    if (!launched && sched_level == first_level) return LossJobStart;
    if (sched_state > SchedRun) return LossJobEnd;
    if (seq_state == SeqRun) begin
      if (!plan_valid) return LossTurnaround;
      if (!vert_ok || !horiz_ok) return LossImports;
      if (!seed_ok) return LossSeeds;
      if (!horiz_export_ok || !export_order_ok) return LossExports;
      if (pairs_in < zig.need_pairs) return LossCosts;
      if (zig.prefetch && !prefetch_ready) return LossNorms;
      return LossOther;
    end
    if (seq_state != SeqIdle) return LossTurnaround;
    if (queue_nonempty[UnitStore]) return LossTurnaround;
    if (cmd_valid && !cmd_ready) begin
      if (!queue_room[UnitSelect]) return LossSelect;
      if (!queue_room[UnitCost] || !queue_room[UnitPyramid]) return LossCosts;
      if (!queue_room[UnitBoundary]) return LossBoundaryQueue;
      return LossOther;
    end
    if (cmd_valid) return LossTurnaround;
    if (sched_tile_ready) return sched_room ? LossTurnaround : LossResponses;
    if (sched_state == SchedRun && sched_walking) return LossDependency;
    if (sched_state == SchedLevelSetup || sched_state == SchedLevelArm) return LossLevel;
    if (sched_level != LevelWidth'(sched_finest)) return LossLevel;
    return LossJobEnd;
  endfunction

  int at_level;
  int last_level;

  function automatic void charge(input loss_e cause, input longint amount);
    lost[Engine][cause] += amount;
    lost_at[Engine][at_level][cause] += amount;
  endfunction

  always @(posedge clk) begin
    if (sched_state == SchedIdle) begin
      in_job = 0;
    end else begin
      if (!in_job) begin
        in_job      = 1;
        launched    = 0;
        first_level = sched_level;
        foreach (lost[Engine][cause]) lost[Engine][cause] = 0;
        foreach (lost_at[Engine][level, cause]) lost_at[Engine][level][cause] = 0;
        useful[Engine] = 0;
        window[Engine] = 0;
        last_level     = -1;
      end
      window[Engine]++;

      // Progress of long jobs, from the first engine only
      if (Engine == 0 && int'(sched_level) != last_level) begin
        last_level = int'(sched_level);
        $display("loss account: level %0d starts at job cycle %0d", last_level, window[Engine]);
      end

      at_level = (seq_state != SeqIdle) ? int'(tile.level) : int'(sched_level);
      if (launch) begin
        longint work;
        longint height;
        work     = 2 * longint'(tile.disp_range) + 4;
        height   = longint'(TileHeight[tile.level]);
        launched = 1;
        useful[Engine] += longint'(zig.lanes) * work;
        charge(LossEdgeColumn, (longint'(tile.rows) - longint'(zig.lanes)) * work);
        charge(LossShortTile, (height - longint'(tile.rows)) * work);
        charge(LossLowTile, (NumPe - height) * work);
        charge(LossPeriod, NumPe * (longint'(tile.period) - work));
      end else if (wait_count == '0) begin
        charge(idle_cause(), NumPe);
      end
    end
  end

endmodule
