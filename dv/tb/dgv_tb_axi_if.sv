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
  logic [                       AxiIdWidth-1:0] awid;
  logic [                        AddrWidth-1:0] awaddr;
  logic [                      AxiLenWidth-1:0] awlen;
  logic [                                  2:0] awsize;
  logic [                                  1:0] awburst;
  logic                                         awlock;
  logic [                                  3:0] awcache;
  logic [                                  2:0] awprot;
  logic                                         awvalid;
  logic                                         awready;
  logic [                     AxiDataWidth-1:0] wdata;
  logic [                     AxiStrbWidth-1:0] wstrb;
  logic                                         wlast;
  logic                                         wvalid;
  logic                                         wready;
  logic [                       AxiIdWidth-1:0] bid;
  logic [                                  1:0] bresp;
  logic                                         bvalid;
  logic                                         bready;
  logic [                       AxiIdWidth-1:0] arid;
  logic [                        AddrWidth-1:0] araddr;
  logic [                      AxiLenWidth-1:0] arlen;
  logic [                                  2:0] arsize;
  logic [                                  1:0] arburst;
  logic                                         arlock;
  logic [                                  3:0] arcache;
  logic [                                  2:0] arprot;
  logic                                         arvalid;
  logic                                         arready;
  logic [                       AxiIdWidth-1:0] rid;
  logic [                     AxiDataWidth-1:0] rdata;
  logic [                                  1:0] rresp;
  logic                                         rlast;
  logic                                         rvalid;
  logic                                         rready;

  // ---------------------------------------------------------------------------
  // Master-side protocol
  // ---------------------------------------------------------------------------
  logic [AxiIdWidth+AddrWidth+AxiLenWidth+12:0] ar_payload;
  logic [AxiIdWidth+AddrWidth+AxiLenWidth+12:0] aw_payload;
  logic [          AxiDataWidth+AxiStrbWidth:0] w_payload;

  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot};
  assign w_payload  = {wdata, wstrb, wlast};

  // verilog_format: off
  property hold_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  property known_when_valid(valid, payload);
    @(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload);
  endproperty
  // verilog_format: on

  assert property (hold_until_ready(arvalid, arready, ar_payload))
  else $error("memory: AR changed or dropped before it was accepted");

  assert property (hold_until_ready(awvalid, awready, aw_payload))
  else $error("memory: AW changed or dropped before it was accepted");

  assert property (hold_until_ready(wvalid, wready, w_payload))
  else $error("memory: W changed or dropped before it was accepted");

  assert property (known_when_valid(rst_n, {arvalid, awvalid, wvalid, rready, bready}))
  else $error("memory: unknown valid or ready from the master");

  assert property (known_when_valid(arvalid, ar_payload))
  else $error("memory: unknown AR payload");

  assert property (known_when_valid(awvalid, aw_payload))
  else $error("memory: unknown AW payload");

  assert property (known_when_valid(wvalid, {wstrb, wlast}))
  else $error("memory: unknown W strobes or last");
endinterface
