// =============================================================================
// dgv_top.sv
// Dungarvan-SDE stereo depth engine top level
// =============================================================================

module dgv_top
  import dgv_pkg::*;
#(
    parameter int ChainHops = dgv_np_pkg::DefaultChainHops
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // AXI4-Lite slave
    input  logic [  AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  AxilDataWidth-1:0] s_axil_wdata,
    input  logic [AxilDataWidth/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [  AxilAddrWidth-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [  AxilDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    // AXI4 master
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [   AddrWidth-1:0] m_axi_awaddr,
    output logic [ AxiLenWidth-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [   AddrWidth-1:0] m_axi_araddr,
    output logic [ AxiLenWidth-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready
);

  // ---------------------------------------------------------------------------
  // Port bundles
  // ---------------------------------------------------------------------------
  dgv_axil_if axil ();
  dgv_axi_if axi ();

  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awprot    = s_axil_awprot;
  assign axil.awvalid   = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign axil.wvalid    = s_axil_wvalid;
  assign s_axil_wready  = axil.wready;
  assign s_axil_bresp   = axil.bresp;
  assign s_axil_bvalid  = axil.bvalid;
  assign axil.bready    = s_axil_bready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arprot    = s_axil_arprot;
  assign axil.arvalid   = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;
  assign s_axil_rvalid  = axil.rvalid;
  assign axil.rready    = s_axil_rready;

  assign m_axi_awid     = axi.awid;
  assign m_axi_awaddr   = axi.awaddr;
  assign m_axi_awlen    = axi.awlen;
  assign m_axi_awsize   = axi.awsize;
  assign m_axi_awburst  = axi.awburst;
  assign m_axi_awlock   = axi.awlock;
  assign m_axi_awcache  = axi.awcache;
  assign m_axi_awprot   = axi.awprot;
  assign m_axi_awvalid  = axi.awvalid;
  assign axi.awready    = m_axi_awready;
  assign m_axi_wdata    = axi.wdata;
  assign m_axi_wstrb    = axi.wstrb;
  assign m_axi_wlast    = axi.wlast;
  assign m_axi_wvalid   = axi.wvalid;
  assign axi.wready     = m_axi_wready;
  assign axi.bid        = m_axi_bid;
  assign axi.bresp      = m_axi_bresp;
  assign axi.bvalid     = m_axi_bvalid;
  assign m_axi_bready   = axi.bready;
  assign m_axi_arid     = axi.arid;
  assign m_axi_araddr   = axi.araddr;
  assign m_axi_arlen    = axi.arlen;
  assign m_axi_arsize   = axi.arsize;
  assign m_axi_arburst  = axi.arburst;
  assign m_axi_arlock   = axi.arlock;
  assign m_axi_arcache  = axi.arcache;
  assign m_axi_arprot   = axi.arprot;
  assign m_axi_arvalid  = axi.arvalid;
  assign axi.arready    = m_axi_arready;
  assign axi.rid        = m_axi_rid;
  assign axi.rdata      = m_axi_rdata;
  assign axi.rresp      = m_axi_rresp;
  assign axi.rlast      = m_axi_rlast;
  assign axi.rvalid     = m_axi_rvalid;
  assign m_axi_rready   = axi.rready;

  // ---------------------------------------------------------------------------
  // Unit resets
  // ---------------------------------------------------------------------------
  logic regs_rst_n;
  logic sched_rst_n;
  logic rdma_rst_n;
  logic wdma_rst_n;
  logic postfilter_rst_n;
  logic upsample_rst_n;

  dgv_reset_stage u_regs_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(regs_rst_n)
  );

  dgv_reset_stage u_sched_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(sched_rst_n)
  );

  dgv_reset_stage u_rdma_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(rdma_rst_n)
  );

  dgv_reset_stage u_wdma_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(wdma_rst_n)
  );

  dgv_reset_stage u_postfilter_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(postfilter_rst_n)
  );

  dgv_reset_stage u_upsample_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(upsample_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  dgv_job_if job ();
  dgv_tile_if engine_tile[NumEngines] ();
  dgv_post_if filter_ctrl ();
  dgv_post_if upsample_ctrl ();
  dgv_dma_ctrl_if rd_ctrl ();
  dgv_dma_ctrl_if wr_ctrl ();

  dgv_regs u_regs (
      .clk  (clk),
      .rst_n(regs_rst_n),
      .axil (axil),
      .job  (job),
      .irq  (irq)
  );

  dgv_sched u_sched (
      .clk          (clk),
      .rst_n        (sched_rst_n),
      .job          (job),
      .engine       (engine_tile),
      .post_filter  (filter_ctrl),
      .post_upsample(upsample_ctrl),
      .rd_ctrl      (rd_ctrl),
      .wr_ctrl      (wr_ctrl)
  );

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  // Engines first, then the post-filter and the upsampler
  localparam int FilterClient = NumEngines;
  localparam int UpsampleClient = NumEngines + 1;
  localparam int NumClients = NumEngines + 2;

  dgv_rd_if mem_rd[NumClients] ();
  dgv_wr_if mem_wr[NumClients] ();
  dgv_hazard_if hazard ();

  dgv_rdma #(
      .NumClients(NumClients)
  ) u_rdma (
      .clk   (clk),
      .rst_n (rdma_rst_n),
      .client(mem_rd),
      .axi   (axi),
      .ctrl  (rd_ctrl),
      .hazard(hazard)
  );

  dgv_wdma #(
      .NumClients(NumClients)
  ) u_wdma (
      .clk   (clk),
      .rst_n (wdma_rst_n),
      .client(mem_wr),
      .axi   (axi),
      .ctrl  (wr_ctrl),
      .hazard(hazard)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    dgv_engine #(
        .ChainHops(ChainHops)
    ) u_engine (
        .clk   (clk),
        .rst_n (rst_n),
        .tile  (engine_tile[engine]),
        .img_rd(mem_rd[engine]),
        .map_wr(mem_wr[engine])
    );
  end

  // ---------------------------------------------------------------------------
  // Post-pass
  // ---------------------------------------------------------------------------
  dgv_pixel_if filtered ();

  dgv_postfilter u_postfilter (
      .clk   (clk),
      .rst_n (postfilter_rst_n),
      .ctrl  (filter_ctrl),
      .rd    (mem_rd[FilterClient]),
      .wr    (mem_wr[FilterClient]),
      .pixels(filtered)
  );

  dgv_upsample u_upsample (
      .clk   (clk),
      .rst_n (upsample_rst_n),
      .ctrl  (upsample_ctrl),
      .pixels(filtered),
      .rd    (mem_rd[UpsampleClient]),
      .wr    (mem_wr[UpsampleClient])
  );

endmodule
