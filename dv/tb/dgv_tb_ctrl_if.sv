// =============================================================================
// dgv_tb_ctrl_if.sv  Reset, interrupt and cycle count of the testbench
// =============================================================================

// The testbench classes drive and read these signals through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

interface dgv_tb_ctrl_if
  import dgv_pkg::*;
(
    input logic clk
);
  logic                         rst_n;
  logic                         irq;
  longint                       cycle;

  // ---------------------------------------------------------------------------
  // Tile commands taken by each engine
  // ---------------------------------------------------------------------------
  logic        [NumEngines-1:0] tile_taken;
  int unsigned                  tiles_taken      [NumEngines];

  // ---------------------------------------------------------------------------
  // Tile commands offered to an engine that does not take them
  // ---------------------------------------------------------------------------
  logic        [NumEngines-1:0] tile_waiting;
  logic        [NumEngines-1:0] was_waiting;
  int unsigned                  waiting_cycles   [NumEngines];
  int unsigned                  withdrawn        [NumEngines];

  // ---------------------------------------------------------------------------
  // Scheduler with a tile ready and no engine room
  // ---------------------------------------------------------------------------
  logic                         sched_tile_ready;
  logic        [NumEngines-1:0] sched_room;
  logic                         tile_held;
  int unsigned                  held_cycles;

  // ---------------------------------------------------------------------------
  // Request mux monitors, read then write mux of each engine
  // ---------------------------------------------------------------------------
  localparam int NumMuxes = 2 * NumEngines;

  int unsigned mux_both  [NumMuxes];
  int unsigned mux_grants[NumMuxes];
  int unsigned mux_faults[NumMuxes];

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial tiles_taken = '{default: 0};
  always @(posedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!rst_n) tiles_taken[engine] <= 0;
      else if (tile_taken[engine]) tiles_taken[engine] <= tiles_taken[engine] + 1;
    end
  end

  assign tile_held = sched_tile_ready && sched_room == '0;

  initial held_cycles = 0;
  always @(posedge clk) if (rst_n && tile_held) held_cycles <= held_cycles + 1;

  // A command that leaves the port untaken was withdrawn
  initial waiting_cycles = '{default: 0};
  initial withdrawn = '{default: 0};
  always @(posedge clk) begin
    was_waiting <= rst_n ? tile_waiting : '0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (rst_n && tile_waiting[engine]) waiting_cycles[engine] <= waiting_cycles[engine] + 1;
      if (rst_n && was_waiting[engine] && !tile_waiting[engine] && !tile_taken[engine]) begin
        withdrawn[engine] <= withdrawn[engine] + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq is unknown");
endinterface
