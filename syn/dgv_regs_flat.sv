// =============================================================================
// dgv_regs_flat.sv  Register block with flat ports for unit builds
// =============================================================================

module dgv_regs_flat
  import dgv_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            irq,
    input  logic      [  AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic      [                2:0] s_axil_awprot,
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic      [  AxilDataWidth-1:0] s_axil_wdata,
    input  logic      [AxilDataWidth/8-1:0] s_axil_wstrb,
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    output logic      [                1:0] s_axil_bresp,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    input  logic      [  AxilAddrWidth-1:0] s_axil_araddr,
    input  logic      [                2:0] s_axil_arprot,
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    output logic      [  AxilDataWidth-1:0] s_axil_rdata,
    output logic      [                1:0] s_axil_rresp,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    output logic                            job_start_valid,
    input  logic                            job_start_ready,
    output job_desc_t                       job_desc,
    input  logic                            job_done_valid,
    input  status_e                         job_done_status,
    input  logic      [     CountWidth-1:0] job_done_cycles,
    input  logic      [     CountWidth-1:0] job_done_updates,
    output logic                            job_abort
);

  dgv_axil_if axil ();
  dgv_job_if job ();

  assign axil.awaddr      = s_axil_awaddr;
  assign axil.awprot      = s_axil_awprot;
  assign axil.awvalid     = s_axil_awvalid;
  assign s_axil_awready   = axil.awready;
  assign axil.wdata       = s_axil_wdata;
  assign axil.wstrb       = s_axil_wstrb;
  assign axil.wvalid      = s_axil_wvalid;
  assign s_axil_wready    = axil.wready;
  assign s_axil_bresp     = axil.bresp;
  assign s_axil_bvalid    = axil.bvalid;
  assign axil.bready      = s_axil_bready;
  assign axil.araddr      = s_axil_araddr;
  assign axil.arprot      = s_axil_arprot;
  assign axil.arvalid     = s_axil_arvalid;
  assign s_axil_arready   = axil.arready;
  assign s_axil_rdata     = axil.rdata;
  assign s_axil_rresp     = axil.rresp;
  assign s_axil_rvalid    = axil.rvalid;
  assign axil.rready      = s_axil_rready;

  assign job_start_valid  = job.start_valid;
  assign job.start_ready  = job_start_ready;
  assign job_desc         = job.desc;
  assign job.done_valid   = job_done_valid;
  assign job.done_status  = job_done_status;
  assign job.done_cycles  = job_done_cycles;
  assign job.done_updates = job_done_updates;
  assign job_abort        = job.abort;

  dgv_regs u_regs (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil),
      .job  (job),
      .irq  (irq)
  );

endmodule
