// =============================================================================
// tb_gate_reset.sv  Reset of the gate netlist from unknown state
// =============================================================================

// Data outputs are left unread, because only the control outputs are checked
/* verilator lint_off UNUSEDSIGNAL */

module tb_gate_reset;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;

  logic        clk;
  logic        rst_n;
  logic        irq;
  logic [10:0] control;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  dgv_tb_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dgv_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dgv_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (irq),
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
  // Control outputs
  // ---------------------------------------------------------------------------
  assign control = {
    irq,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    axi.awvalid,
    axi.wvalid,
    axi.bready,
    axi.arvalid,
    axi.rready
  };

  // ---------------------------------------------------------------------------
  // Idle ports
  // ---------------------------------------------------------------------------
  initial begin
    {axil.awaddr, axil.awprot, axil.awvalid} = '0;
    {axil.wdata, axil.wstrb, axil.wvalid, axil.bready} = '0;
    {axil.araddr, axil.arprot, axil.arvalid, axil.rready} = '0;
    {axi.awready, axi.wready, axi.arready} = '0;
    {axi.bid, axi.bresp, axi.bvalid} = '0;
    {axi.rid, axi.rdata, axi.rresp, axi.rlast, axi.rvalid} = '0;
  end

  // ---------------------------------------------------------------------------
  // Reset and checks
  // ---------------------------------------------------------------------------
  int errors = 0;

  // The block resets synchronously, so the outputs are checked from the second
  // edge in reset on
  initial begin
    rst_n = 1'b0;
    #1ps $display("control outputs at the start %b", control);
    repeat (2) @(posedge clk);
    repeat (ResetCycles) begin
      @(negedge clk);
      if ($isunknown(control) || control != '0) begin
        $error("control outputs %b in reset", control);
        errors++;
      end
    end

    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $error("control outputs %b after reset", control);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
