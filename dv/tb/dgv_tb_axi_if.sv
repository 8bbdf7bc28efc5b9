// =============================================================================
// dgv_tb_axi_if.sv  AXI4 memory bus and its master-side checks
// =============================================================================

// The testbench classes drive these signals through virtual interfaces
/* verilator lint_off UNDRIVEN */

interface dgv_tb_axi_if
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic [  AxiIdWidth-1:0] awid;
  logic [   AddrWidth-1:0] awaddr;
  logic [ AxiLenWidth-1:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awlock;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic                    awvalid;
  logic                    awready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic [  AxiIdWidth-1:0] bid;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    bready;
  logic [  AxiIdWidth-1:0] arid;
  logic [   AddrWidth-1:0] araddr;
  logic [ AxiLenWidth-1:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    arlock;
  logic [             3:0] arcache;
  logic [             2:0] arprot;
  logic                    arvalid;
  logic                    arready;
  logic [  AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else $error("memory: AR changed or dropped before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("memory: AW changed or dropped before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("memory: W changed or dropped before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else $error("memory: unknown valid or ready from the master");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else $error("memory: unknown AR payload");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("memory: unknown AW payload");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("memory: unknown W strobes or last");
endinterface
