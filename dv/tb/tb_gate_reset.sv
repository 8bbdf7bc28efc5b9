// =============================================================================
// tb_gate_reset.sv  Reset of the gate netlist from unknown state
// =============================================================================

// Data outputs are left unread, because only the control outputs are checked
/* verilator lint_off UNUSEDSIGNAL */

module tb_gate_reset;
  import dgv_pkg::*;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;

  logic                       clk;
  logic                       rst_n;
  logic                       irq;

  logic [  AxilAddrWidth-1:0] s_axil_awaddr;
  logic [                2:0] s_axil_awprot;
  logic                       s_axil_awvalid;
  logic                       s_axil_awready;
  logic [  AxilDataWidth-1:0] s_axil_wdata;
  logic [AxilDataWidth/8-1:0] s_axil_wstrb;
  logic                       s_axil_wvalid;
  logic                       s_axil_wready;
  logic [                1:0] s_axil_bresp;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready;
  logic [  AxilAddrWidth-1:0] s_axil_araddr;
  logic [                2:0] s_axil_arprot;
  logic                       s_axil_arvalid;
  logic                       s_axil_arready;
  logic [  AxilDataWidth-1:0] s_axil_rdata;
  logic [                1:0] s_axil_rresp;
  logic                       s_axil_rvalid;
  logic                       s_axil_rready;

  logic [     AxiIdWidth-1:0] m_axi_awid;
  logic [      AddrWidth-1:0] m_axi_awaddr;
  logic [    AxiLenWidth-1:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic                       m_axi_awlock;
  logic [                3:0] m_axi_awcache;
  logic [                2:0] m_axi_awprot;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [   AxiDataWidth-1:0] m_axi_wdata;
  logic [   AxiStrbWidth-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [     AxiIdWidth-1:0] m_axi_bid;
  logic [                1:0] m_axi_bresp;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic [     AxiIdWidth-1:0] m_axi_arid;
  logic [      AddrWidth-1:0] m_axi_araddr;
  logic [    AxiLenWidth-1:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic                       m_axi_arlock;
  logic [                3:0] m_axi_arcache;
  logic [                2:0] m_axi_arprot;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [     AxiIdWidth-1:0] m_axi_rid;
  logic [   AxiDataWidth-1:0] m_axi_rdata;
  logic [                1:0] m_axi_rresp;
  logic                       m_axi_rlast;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;

  logic [               10:0] control;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  dgv_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (irq),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  assign control = {
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };

  // ---------------------------------------------------------------------------
  // Idle ports
  // ---------------------------------------------------------------------------
  initial begin
    {s_axil_awaddr, s_axil_awprot, s_axil_awvalid} = '0;
    {s_axil_wdata, s_axil_wstrb, s_axil_wvalid, s_axil_bready} = '0;
    {s_axil_araddr, s_axil_arprot, s_axil_arvalid, s_axil_rready} = '0;
    {m_axi_awready, m_axi_wready, m_axi_arready} = '0;
    {m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rvalid} = '0;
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
