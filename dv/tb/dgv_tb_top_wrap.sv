// =============================================================================
// dgv_tb_top_wrap.sv  dgv_top wired to the testbench bus interfaces
// =============================================================================

module dgv_tb_top_wrap (
    input logic clk,
    input logic rst_n,
    output logic irq,
    dgv_tb_axil_if axil,
    dgv_tb_axi_if axi
);

  dgv_top u_top (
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

  // A file list may set the register hops between the core and the lane groups
  // of each store. Without the define dgv_top keeps its default, which a netlist
  // has fixed. The formatter cannot parse a parameter list inside the ifdef, so
  // a defparam sets it.
`ifdef DGV_TB_CHAIN_HOPS
  /* verilator lint_off DEFPARAM */
  defparam u_top.ChainHops = `DGV_TB_CHAIN_HOPS;
  /* verilator lint_on DEFPARAM */

  initial $display("dgv_top with ChainHops = %0d", u_top.ChainHops);
`endif

endmodule
