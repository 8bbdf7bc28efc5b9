// =============================================================================
// dgv_tb_axil_if.sv  AXI4-Lite register bus and its slave-side checks
// =============================================================================

// The testbench classes drive these signals through virtual interfaces
/* verilator lint_off UNDRIVEN */

interface dgv_tb_axil_if
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic        [  AxilAddrWidth-1:0] awaddr;
  logic        [                2:0] awprot;
  logic                              awvalid;
  logic                              awready;
  logic        [  AxilDataWidth-1:0] wdata;
  logic        [AxilDataWidth/8-1:0] wstrb;
  logic                              wvalid;
  logic                              wready;
  logic        [                1:0] bresp;
  logic                              bvalid;
  logic                              bready;
  logic        [  AxilAddrWidth-1:0] araddr;
  logic        [                2:0] arprot;
  logic                              arvalid;
  logic                              arready;
  logic        [  AxilDataWidth-1:0] rdata;
  logic        [                1:0] rresp;
  logic                              rvalid;
  logic                              rready;

  // ---------------------------------------------------------------------------
  // Responses only for requests
  // ---------------------------------------------------------------------------
  int unsigned                       address_writes;
  int unsigned                       data_writes;
  int unsigned                       responses;
  int unsigned                       address_reads;
  int unsigned                       data_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      address_writes <= 0;
      data_writes    <= 0;
      responses      <= 0;
      address_reads  <= 0;
      data_reads     <= 0;
    end else begin
      if (awvalid && awready) address_writes <= address_writes + 1;
      if (wvalid && wready) data_writes <= data_writes + 1;
      if (arvalid && arready) address_reads <= address_reads + 1;
      if (bvalid && bready) begin
        responses <= responses + 1;
        if (responses >= address_writes || responses >= data_writes) begin
          $error("axil: write response without a write");
        end
      end
      if (rvalid && rready) begin
        data_reads <= data_reads + 1;
        if (data_reads >= address_reads) $error("axil: read data without a read");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slave-side protocol
  // ---------------------------------------------------------------------------
  // verilog_format: off
  property hold_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  property known_when_valid(valid, payload);
    @(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload);
  endproperty
  // verilog_format: on

  assert property (hold_until_ready(bvalid, bready, bresp))
  else $error("axil: B changed or dropped before it was taken");

  assert property (hold_until_ready(rvalid, rready, {rdata, rresp}))
  else $error("axil: R changed or dropped before it was taken");

  assert property (known_when_valid(rst_n, {awready, wready, bvalid, arready, rvalid}))
  else $error("axil: unknown ready or valid from the slave");

  assert property (known_when_valid(bvalid, bresp))
  else $error("axil: unknown write response");

  assert property (known_when_valid(rvalid, {rdata, rresp}))
  else $error("axil: unknown read data");
endinterface
