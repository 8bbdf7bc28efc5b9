// =============================================================================
// dgv_tb_ctrl_if.sv  Reset, interrupt and cycle count of the testbench
// =============================================================================

// The testbench classes drive these signals through virtual interfaces
/* verilator lint_off UNDRIVEN */

interface dgv_tb_ctrl_if (
    input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq is unknown");
endinterface
