// =============================================================================
// tb_top.sv  Top-level testbench of dgv_top
// =============================================================================

// Testbench arithmetic mixes int, longint and bus widths, and keeps whole words
// of which it reads only some bits
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module tb_top;
  import dgv_pkg::*;
  import dgv_tb_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  dgv_tb_ctrl_if ctrl (.clk(clk));

  dgv_tb_axil_if axil (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  dgv_tb_axi_if axi (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  dgv_tb_top_wrap dut (
      .clk  (clk),
      .rst_n(ctrl.rst_n),
      .irq  (ctrl.irq),
      .axil (axil),
      .axi  (axi)
  );

  // ---------------------------------------------------------------------------
  // Loss account of each engine
  // ---------------------------------------------------------------------------
  // The monitor reads RTL state that a gate netlist does not keep
`ifndef DGV_GATE_NETLIST
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_loss
    dgv_tb_loss #(
        .Engine(engine)
    ) u_loss (
        .clk(clk),
        .rst_n(ctrl.rst_n),
        .sched_state(dut.u_top.u_sched.state),
        .sched_level(dut.u_top.u_sched.level),
        .sched_finest(dut.u_top.u_sched.finest),
        .sched_tile_ready(dut.u_top.u_sched.lo_ready || dut.u_top.u_sched.hi_ready),
        .sched_walking(dut.u_top.u_sched.walking != '0),
        .sched_room(dut.u_top.u_sched.engine_room[engine]),
        .cmd_valid(dut.u_top.engine_tile[engine].cmd_valid),
        .cmd_ready(dut.u_top.engine_tile[engine].cmd_ready),
        .queue_room(dut.u_top.g_engine[engine].u_engine.u_ctrl.queue_room),
        .queue_nonempty(dut.u_top.g_engine[engine].u_engine.u_ctrl.queue_nonempty),
        .seq_state(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.state),
        .wait_count(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.wait_count),
        .launch(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.launch),
        .plan_valid(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.plan_valid),
        .zig(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.zig),
        .tile(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.tile),
        .pairs_in(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.pairs_in),
        .prefetch_ready(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.u_seq.prefetch_ready),
        .vert_ok(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.vert_ok),
        .horiz_ok(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.horiz_ok),
        .horiz_export_ok(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.horiz_export_ok),
        .seed_ok(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.seed_ok),
        .export_order_ok(dut.u_top.g_engine[engine].u_engine.u_np_array.u_core.export_order_ok)
    );
  end
`endif

  // ---------------------------------------------------------------------------
  // Tile commands of each engine
  // ---------------------------------------------------------------------------
`ifndef DGV_GATE_NETLIST
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_tile_taken
    assign ctrl.tile_taken[engine] = dut.u_top.engine_tile[engine].cmd_valid &&
        dut.u_top.engine_tile[engine].cmd_ready;
    assign ctrl.tile_waiting[engine] = dut.u_top.engine_tile[engine].cmd_valid &&
        !dut.u_top.engine_tile[engine].cmd_ready;
  end
`else
  assign ctrl.tile_taken   = '0;
  assign ctrl.tile_waiting = '0;
`endif

  // The loss account reads the same scheduler signals
`ifndef DGV_GATE_NETLIST
  assign ctrl.sched_tile_ready = dut.u_top.u_sched.lo_ready || dut.u_top.u_sched.hi_ready;
  assign ctrl.sched_room       = dut.u_top.u_sched.engine_room;
`else
  assign ctrl.sched_tile_ready = 1'b0;
  assign ctrl.sched_room       = '0;
`endif

  // ---------------------------------------------------------------------------
  // Request muxes of each engine
  // ---------------------------------------------------------------------------
  `define DGV_TB_MUX_HOME(engine) dut.u_top.g_engine[engine].u_engine.u_ctrl

`ifndef DGV_GATE_NETLIST
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_mux
    dgv_tb_mux_monitor #(
        .Engine(engine),
        .Kind  ("read")
    ) u_read_monitor (
        .clk(clk),
        .rst_n(ctrl.rst_n),
        .clear(`DGV_TB_MUX_HOME(engine).u_read_mux.clear),
        .valid(`DGV_TB_MUX_HOME(engine).u_read_mux.in_valid),
        .ready(`DGV_TB_MUX_HOME(engine).u_read_mux.in_ready),
        .address({
          `DGV_TB_MUX_HOME(engine).u_read_mux.in_addr[1],
          `DGV_TB_MUX_HOME(engine).u_read_mux.in_addr[0]
        }),
        .beats({
          `DGV_TB_MUX_HOME(engine).u_read_mux.in_beats[1],
          `DGV_TB_MUX_HOME(engine).u_read_mux.in_beats[0]
        }),
        .tag({
          16'(`DGV_TB_MUX_HOME(engine).u_read_mux.in_tag[1]),
          16'(`DGV_TB_MUX_HOME(engine).u_read_mux.in_tag[0])
        }),
        .both_cycles(ctrl.mux_both[2*engine]),
        .shared_grants(ctrl.mux_grants[2*engine]),
        .faults(ctrl.mux_faults[2*engine])
    );

    dgv_tb_mux_monitor #(
        .Engine(engine),
        .Kind  ("write")
    ) u_write_monitor (
        .clk(clk),
        .rst_n(ctrl.rst_n),
        .clear(`DGV_TB_MUX_HOME(engine).u_write_mux.clear),
        .valid(`DGV_TB_MUX_HOME(engine).u_write_mux.in_valid),
        .ready(`DGV_TB_MUX_HOME(engine).u_write_mux.in_ready),
        .address({
          `DGV_TB_MUX_HOME(engine).u_write_mux.in_addr[1],
          `DGV_TB_MUX_HOME(engine).u_write_mux.in_addr[0]
        }),
        .beats({
          `DGV_TB_MUX_HOME(engine).u_write_mux.in_beats[1],
          `DGV_TB_MUX_HOME(engine).u_write_mux.in_beats[0]
        }),
        .tag({
          16'(`DGV_TB_MUX_HOME(engine).u_write_mux.in_tag[1]),
          16'(`DGV_TB_MUX_HOME(engine).u_write_mux.in_tag[0])
        }),
        .both_cycles(ctrl.mux_both[2*engine+1]),
        .shared_grants(ctrl.mux_grants[2*engine+1]),
        .faults(ctrl.mux_faults[2*engine+1])
    );
  end
`else
  assign ctrl.mux_both   = '{default: 0};
  assign ctrl.mux_grants = '{default: 0};
  assign ctrl.mux_faults = '{default: 0};
`endif

  `undef DGV_TB_MUX_HOME

  // ---------------------------------------------------------------------------
  // Ports in reset
  // ---------------------------------------------------------------------------
  // The reset registers in front of the units power up unknown and take rst_n
  // at the first edge, and the store clears its lane groups' reset chains at
  // the second. A unit or a lane group can run from its power-up state until
  // then, and the store checker sees the core ChainHops + 1 cycles late, so
  // assertions are switched on, and in Verilator the coverage counts are
  // restarted, once those samples have passed. A netlist carries no checkers.
`ifndef DGV_GATE_NETLIST
`ifdef VERILATOR
  import "DPI-C" function void dgv_tb_coverage_restart();
`endif

  initial begin
    $assertoff;
    repeat (dut.u_top.ChainHops + 4) @(posedge clk);
    @(negedge clk);
    $asserton;
`ifdef VERILATOR
    dgv_tb_coverage_restart();
`endif
  end
`endif

  // The reset registers take rst_n at an edge, and the handshake outputs follow
  // them. The outputs are low in every cycle after an edge at which rst_n was
  // low, up to and including the first edge at which it is high.
  logic stage_in_reset;

  initial stage_in_reset = 1'b0;
  always @(posedge clk) stage_in_reset <= !ctrl.rst_n;

  assert property (@(posedge clk) stage_in_reset |->
      !(axil.awready || axil.wready || axil.bvalid || axil.arready || axil.rvalid ||
        axi.awvalid || axi.wvalid || axi.bready || axi.arvalid || axi.rready))
  else $error("a ready or valid output of the block is high in reset");

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    dgv_tb_tests tests;
    tests = new(ctrl, axil, axi);
    tests.main();
  end

endmodule
