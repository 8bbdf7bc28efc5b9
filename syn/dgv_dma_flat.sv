// =============================================================================
// dgv_dma_flat.sv
// Both DMAs behind flat ports for lint and synthesis
// =============================================================================

module dgv_dma_flat
  import dgv_pkg::*;
#(
    parameter int NumReadClients  = 6,
    parameter int NumWriteClients = 5,
    parameter int TagWidth        = 8
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic  [NumReadClients-1:0]               rd_req_valid,
    output logic  [NumReadClients-1:0]               rd_req_ready,
    input  addr_t [NumReadClients-1:0]               rd_req_addr,
    input  logic  [NumReadClients-1:0][         4:0] rd_req_beats,
    input  logic  [NumReadClients-1:0][TagWidth-1:0] rd_req_tag,
    output logic  [NumReadClients-1:0]               rd_data_valid,
    output logic  [  AxiDataWidth-1:0]               rd_data,
    output logic                                     rd_data_last,
    output logic  [      TagWidth-1:0]               rd_data_tag,
    input  logic                                     rd_stop,
    input  logic                                     rd_flush,
    output logic                                     rd_error,
    output logic                                     rd_idle,

    // Write clients
    input  logic  [NumWriteClients-1:0]                   wr_req_valid,
    output logic  [NumWriteClients-1:0]                   wr_req_ready,
    input  addr_t [NumWriteClients-1:0]                   wr_req_addr,
    input  logic  [NumWriteClients-1:0][             4:0] wr_req_beats,
    input  logic  [NumWriteClients-1:0][    TagWidth-1:0] wr_req_tag,
    input  logic  [NumWriteClients-1:0]                   wr_data_valid,
    output logic  [NumWriteClients-1:0]                   wr_data_ready,
    input  logic  [NumWriteClients-1:0][AxiDataWidth-1:0] wr_data,
    input  logic  [NumWriteClients-1:0][AxiStrbWidth-1:0] wr_strb,
    input  logic  [NumWriteClients-1:0]                   wr_data_last,
    output logic  [NumWriteClients-1:0]                   wr_done_valid,
    output logic  [       TagWidth-1:0]                   wr_done_tag,
    input  logic                                          wr_stop,
    input  logic                                          wr_flush,
    output logic                                          wr_error,
    output logic                                          wr_idle,

    // AXI4 master
    output logic  [  AxiIdWidth-1:0] m_axi_awid,
    output addr_t                    m_axi_awaddr,
    output logic  [ AxiLenWidth-1:0] m_axi_awlen,
    output logic  [             2:0] m_axi_awsize,
    output logic  [             1:0] m_axi_awburst,
    output logic                     m_axi_awlock,
    output logic  [             3:0] m_axi_awcache,
    output logic  [             2:0] m_axi_awprot,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic  [AxiDataWidth-1:0] m_axi_wdata,
    output logic  [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic  [  AxiIdWidth-1:0] m_axi_bid,
    input  logic  [             1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic  [  AxiIdWidth-1:0] m_axi_arid,
    output addr_t                    m_axi_araddr,
    output logic  [ AxiLenWidth-1:0] m_axi_arlen,
    output logic  [             2:0] m_axi_arsize,
    output logic  [             1:0] m_axi_arburst,
    output logic                     m_axi_arlock,
    output logic  [             3:0] m_axi_arcache,
    output logic  [             2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic  [  AxiIdWidth-1:0] m_axi_rid,
    input  logic  [AxiDataWidth-1:0] m_axi_rdata,
    input  logic  [             1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  dgv_rd_if #(.TagWidth(TagWidth)) read_port[NumReadClients] ();
  dgv_wr_if #(.TagWidth(TagWidth)) write_port[NumWriteClients] ();
  dgv_axi_if axi ();
  dgv_dma_ctrl_if read_ctrl ();
  dgv_dma_ctrl_if write_ctrl ();
  dgv_hazard_if hazard ();

  for (genvar index = 0; index < NumReadClients; index++) begin : g_read_port
    assign read_port[index].req_valid = rd_req_valid[index];
    assign read_port[index].req_addr  = rd_req_addr[index];
    assign read_port[index].req_beats = rd_req_beats[index];
    assign read_port[index].req_tag   = rd_req_tag[index];
    assign rd_req_ready[index]        = read_port[index].req_ready;
    assign rd_data_valid[index]       = read_port[index].data_valid;
  end

  assign rd_data      = read_port[0].data;
  assign rd_data_last = read_port[0].data_last;
  assign rd_data_tag  = read_port[0].data_tag;

  for (genvar index = 0; index < NumWriteClients; index++) begin : g_write_port
    assign write_port[index].req_valid  = wr_req_valid[index];
    assign write_port[index].req_addr   = wr_req_addr[index];
    assign write_port[index].req_beats  = wr_req_beats[index];
    assign write_port[index].req_tag    = wr_req_tag[index];
    assign write_port[index].data_valid = wr_data_valid[index];
    assign write_port[index].data       = wr_data[index];
    assign write_port[index].strb       = wr_strb[index];
    assign write_port[index].data_last  = wr_data_last[index];
    assign wr_req_ready[index]          = write_port[index].req_ready;
    assign wr_data_ready[index]         = write_port[index].data_ready;
    assign wr_done_valid[index]         = write_port[index].done_valid;
  end

  assign wr_done_tag      = write_port[0].done_tag;

  assign read_ctrl.stop   = rd_stop;
  assign read_ctrl.flush  = rd_flush;
  assign rd_error         = read_ctrl.error;
  assign rd_idle          = read_ctrl.idle;
  assign write_ctrl.stop  = wr_stop;
  assign write_ctrl.flush = wr_flush;
  assign wr_error         = write_ctrl.error;
  assign wr_idle          = write_ctrl.idle;

  // ---------------------------------------------------------------------------
  // DMAs
  // ---------------------------------------------------------------------------
  dgv_rdma #(
      .NumClients(NumReadClients)
  ) u_rdma (
      .clk   (clk),
      .rst_n (rst_n),
      .client(read_port),
      .axi   (axi),
      .ctrl  (read_ctrl),
      .hazard(hazard)
  );

  dgv_wdma #(
      .NumClients(NumWriteClients)
  ) u_wdma (
      .clk   (clk),
      .rst_n (rst_n),
      .client(write_port),
      .axi   (axi),
      .ctrl  (write_ctrl),
      .hazard(hazard)
  );

  // ---------------------------------------------------------------------------
  // AXI4 master
  // ---------------------------------------------------------------------------
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awlock  = axi.awlock;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot  = axi.awprot;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arlock  = axi.arlock;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot  = axi.arprot;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;

endmodule
