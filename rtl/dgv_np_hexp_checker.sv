// =============================================================================
// dgv_np_hexp_checker.sv  Norm slot checks of the north and south exports
// =============================================================================

// A zigzag's norm slot and sending sides are taken at its last write beat. The
// sequencer keeps that beat's last flag while no beat follows, so the sides and
// columns seen at the capture must hold until the norms arrive.
module dgv_np_hexp_checker
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flushing,
    input logic          write_valid,
    input logic          write_last,
    input logic          norm_valid,
    input logic    [1:0] write_sends,
    input column_t [1:0] write_column
);

  property p_norm_target_held;
    @(posedge clk) disable iff (!rst_n || flushing) write_valid && write_last |=> ($stable(
        write_sends
    ) && $stable(
        write_column
    )) until norm_valid;
  endproperty

  a_norm_target_held :
  assert property (p_norm_target_held)
  else $error("norm slot or sides changed between the last write beat and the norms");

endmodule

bind dgv_np_hexp dgv_np_hexp_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flushing    (flushing),
    .write_valid (beat_write.valid),
    .write_last  (beat_write.last),
    .norm_valid  (norm_valid),
    .write_sends (write_sends),
    .write_column(write_column)
);
