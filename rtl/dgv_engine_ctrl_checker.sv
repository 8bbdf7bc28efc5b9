// =============================================================================
// dgv_engine_ctrl_checker.sv  Assertions on the engine's descriptor register
// =============================================================================

module dgv_engine_ctrl_checker
  import dgv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      cmd_valid,
    input logic      queued,
    input logic      units_idle,
    input job_desc_t desc,
    input job_desc_t desc_q
);

  default clocking @(posedge clk);
  endclocking

  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled); a_desc_current :
  assert property (cmd_valid || queued || !units_idle |-> desc_q == desc)
  else $error("descriptor register behind the shadow set while the engine has work");

endmodule

bind dgv_engine_ctrl dgv_engine_ctrl_checker u_engine_ctrl_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (tile.cmd_valid),
    .queued    (queue_nonempty != '0),
    .units_idle(unit_idle == '1),
    .desc      (tile.desc),
    .desc_q    (desc_q)
);
