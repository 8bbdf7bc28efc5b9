// =============================================================================
// dgv_engine_ctrl_checker.sv  Assertions on the engine's command store
// =============================================================================

module dgv_engine_ctrl_checker
  import dgv_pkg::*;
#(
    parameter  int NumUnits    = 5,
    parameter  int CmdDepth    = 2,
    localparam int CmdPtrWidth = $clog2(CmdDepth)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     flush,
    input logic                                     cmd_valid,
    input logic                                     cmd_take,
    input logic                                     done,
    input logic                                     queued,
    input logic                                     units_idle,
    input logic                                     pending,
    input job_desc_t                                desc,
    input job_desc_t                                desc_q,
    input logic      [CmdPtrWidth:0]                write_ptr,
    input logic      [ NumUnits-1:0][CmdPtrWidth:0] read_ptr,
    input logic      [ NumUnits-1:0]                unit_valid,
    input logic      [ NumUnits-1:0]                unit_pop
);

  // Every property carries its own clock and disable condition, and the
  // implications use -> and $past, so that the prover's front end reads them
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // ---------------------------------------------------------------------------
  // Descriptor register
  // ---------------------------------------------------------------------------
  a_desc_current :
  assert property (@(posedge clk) disable iff (!checking)
      cmd_valid || queued || !units_idle -> desc_q == desc)
  else $error("descriptor register behind the shadow set while the engine has work");

  // ---------------------------------------------------------------------------
  // Command store
  // ---------------------------------------------------------------------------
  // Entries that each unit has still to read, set on the write and cleared on
  // that unit's read
  logic [NumUnits-1:0][CmdDepth-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed <= '0;
    end else begin
      for (int unit = 0; unit < NumUnits; unit++) begin
        if (unit_pop[unit]) begin
          owed[unit][read_ptr[unit][CmdPtrWidth-1:0]] <= 1'b0;
        end
        if (cmd_take) begin
          owed[unit][write_ptr[CmdPtrWidth-1:0]] <= 1'b1;
        end
      end
    end
  end

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    logic [CmdPtrWidth:0] ahead;

    assign ahead = write_ptr - read_ptr[unit];

    a_read_written :
    assert property (@(posedge clk) disable iff (!checking)
        unit_valid[unit] -> owed[unit][read_ptr[unit][CmdPtrWidth-1:0]])
    else $error("unit %0d offered an entry that is not written or already read", unit);

    a_write_free :
    assert property (@(posedge clk) disable iff (!checking)
        cmd_take -> !owed[unit][write_ptr[CmdPtrWidth-1:0]])
    else $error("command written over an entry that unit %0d has still to read", unit);

    a_ahead_bound :
    assert property (@(posedge clk) disable iff (!checking) ahead <= (CmdPtrWidth + 1)'(CmdDepth))
    else $error("write pointer more than the store's depth ahead of unit %0d", unit);

    a_ahead_owed :
    assert property (@(posedge clk) disable iff (!checking) 32'(ahead) == $countones(owed[unit]))
    else $error("read pointer of unit %0d disagrees with the entries it owes", unit);

    a_flush_empties :
    assert property (@(posedge clk) disable iff (!checking) $past(
        flush
    ) -> read_ptr[unit] == write_ptr)
    else $error("unit %0d still has commands after a flush", unit);
  end

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!checking) flush -> unit_valid == '0 && !cmd_take)
  else $error("command offered or taken during a flush");

  a_flush_done :
  assert property (@(posedge clk) disable iff (!checking) $past(flush) -> !pending)
  else $error("tile completion still pending after a flush");

  a_flush_no_done :
  assert property (@(posedge clk) disable iff (!checking) flush -> !done)
  else $error("tile done toward the scheduler during a flush");

endmodule

bind dgv_engine_ctrl dgv_engine_ctrl_checker #(
    .NumUnits(NumUnits),
    .CmdDepth(CmdDepth)
) u_engine_ctrl_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (tile.flush),
    .cmd_valid (tile.cmd_valid),
    .cmd_take  (cmd_take),
    .done      (tile.done),
    .queued    (queue_nonempty != '0),
    .units_idle(unit_idle == '1),
    .pending   (store_pending != '0 || select_pending != '0 || boundary_pending != '0),
    .desc      (tile.desc),
    .desc_q    (desc_q),
    .write_ptr (write_ptr),
    .read_ptr  (read_ptr),
    .unit_valid(unit_valid),
    .unit_pop  (unit_pop)
);
