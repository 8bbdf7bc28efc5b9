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

  dgv_top dut (
      .clk           (clk),
      .rst_n         (ctrl.rst_n),
      .irq           (ctrl.irq),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awlock  (axi.awlock),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arlock  (axi.arlock),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready)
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
        .clk             (clk),
        .rst_n           (ctrl.rst_n),
        .sched_state     (dut.u_sched.state),
        .sched_level     (dut.u_sched.level),
        .sched_finest    (dut.u_sched.finest),
        .sched_tile_ready(dut.u_sched.lo_ready || dut.u_sched.hi_ready),
        .sched_walking   (dut.u_sched.walking != '0),
        .sched_room      (dut.u_sched.engine_room[engine]),
        .cmd_valid       (dut.engine_tile[engine].cmd_valid),
        .cmd_ready       (dut.engine_tile[engine].cmd_ready),
        .queue_room      (dut.g_engine[engine].u_engine.queue_room),
        .queue_nonempty  (dut.g_engine[engine].u_engine.queue_nonempty),
        .seq_state       (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.state),
        .wait_count      (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.wait_count),
        .launch          (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.launch),
        .plan_valid      (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.plan_valid),
        .zig             (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.zig),
        .tile            (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.tile),
        .pairs_in        (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.pairs_in),
        .prefetch_ready  (dut.g_engine[engine].u_engine.u_nodeplane.u_seq.prefetch_ready),
        .vert_ok         (dut.g_engine[engine].u_engine.u_nodeplane.vert_ok),
        .horiz_ok        (dut.g_engine[engine].u_engine.u_nodeplane.horiz_ok),
        .horiz_export_ok (dut.g_engine[engine].u_engine.u_nodeplane.horiz_export_ok),
        .seed_ok         (dut.g_engine[engine].u_engine.u_nodeplane.seed_ok),
        .export_order_ok (dut.g_engine[engine].u_engine.u_nodeplane.export_order_ok)
    );
  end
`endif

  // ---------------------------------------------------------------------------
  // Ports in reset
  // ---------------------------------------------------------------------------
  // The block resets synchronously, so its outputs are checked from the second reset edge
  assert property (@(posedge clk) !ctrl.rst_n && $past(
      !ctrl.rst_n
  ) |-> !(axil.awready || axil.wready || axil.bvalid || axil.arready || axil.rvalid ||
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
