// =============================================================================
// dgv_axi_if.sv
// AXI4 memory port, 128-bit data
// =============================================================================

interface dgv_axi_if;
  import dgv_pkg::*;

  // Write address
  logic  [  AxiIdWidth-1:0] awid;
  addr_t                    awaddr;
  logic  [ AxiLenWidth-1:0] awlen;
  logic  [             2:0] awsize;
  logic  [             1:0] awburst;
  logic                     awlock;
  logic  [             3:0] awcache;
  logic  [             2:0] awprot;
  logic                     awvalid;
  logic                     awready;

  // Write data
  logic  [AxiDataWidth-1:0] wdata;
  logic  [AxiStrbWidth-1:0] wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;

  // Write response
  logic  [  AxiIdWidth-1:0] bid;
  logic  [             1:0] bresp;
  logic                     bvalid;
  logic                     bready;

  // Read address
  logic  [  AxiIdWidth-1:0] arid;
  addr_t                    araddr;
  logic  [ AxiLenWidth-1:0] arlen;
  logic  [             2:0] arsize;
  logic  [             1:0] arburst;
  logic                     arlock;
  logic  [             3:0] arcache;
  logic  [             2:0] arprot;
  logic                     arvalid;
  logic                     arready;

  // Read data
  logic  [  AxiIdWidth-1:0] rid;
  logic  [AxiDataWidth-1:0] rdata;
  logic  [             1:0] rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;

  // Write side of the master (write DMA)
  modport write_master(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );

  // Read side of the master (read DMA)
  modport read_master(
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );
endinterface
