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
  int unsigned                  tiles_taken[NumEngines];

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

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq is unknown");
endinterface
