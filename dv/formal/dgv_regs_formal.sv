// =============================================================================
// dgv_regs_formal.sv
// Proof harness of the register block
// =============================================================================

module dgv_regs_formal
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite master
    input logic [  AxilAddrWidth-1:0] awaddr,
    input logic [                2:0] awprot,
    input logic                       awvalid,
    input logic [  AxilDataWidth-1:0] wdata,
    input logic [AxilDataWidth/8-1:0] wstrb,
    input logic                       wvalid,
    input logic                       bready,
    input logic [  AxilAddrWidth-1:0] araddr,
    input logic [                2:0] arprot,
    input logic                       arvalid,
    input logic                       rready,

    // Scheduler
    input logic                     start_ready,
    input logic                     done_valid,
    input status_e                  done_status,
    input logic    [CountWidth-1:0] done_cycles,
    input logic    [CountWidth-1:0] done_updates
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  dgv_axil_if axil ();
  dgv_job_if job ();
  logic irq;

  assign axil.awaddr      = awaddr;
  assign axil.awprot      = awprot;
  assign axil.awvalid     = awvalid;
  assign axil.wdata       = wdata;
  assign axil.wstrb       = wstrb;
  assign axil.wvalid      = wvalid;
  assign axil.bready      = bready;
  assign axil.araddr      = araddr;
  assign axil.arprot      = arprot;
  assign axil.arvalid     = arvalid;
  assign axil.rready      = rready;
  assign job.start_ready  = start_ready;
  assign job.done_valid   = done_valid;
  assign job.done_status  = done_status;
  assign job.done_cycles  = done_cycles;
  assign job.done_updates = done_updates;

  dgv_regs u_regs (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil),
      .job  (job),
      .irq  (irq)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The scheduler rules that the register checker states are taken as
  // assumptions by the proof script. The master keeps the AXI4-Lite rules.
  logic first_cycle = 1'b1;
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic [AxilAddrWidth-1:0] awaddr_q;
  logic [AxilDataWidth-1:0] wdata_q;
  logic [AxilDataWidth/8-1:0] wstrb_q;
  logic [AxilAddrWidth-1:0] araddr_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    aw_waiting  <= rst_n && awvalid && !axil.awready;
    w_waiting   <= rst_n && wvalid && !axil.wready;
    ar_waiting  <= rst_n && arvalid && !axil.arready;
    awaddr_q    <= awaddr;
    wdata_q     <= wdata;
    wstrb_q     <= wstrb;
    araddr_q    <= araddr;
  end

  // Accesses go to the registers that move jobs and records, to JOB_ID and to
  // an unmapped word, because the other descriptor fields only pass through
  localparam logic [AxilAddrWidth-1:0] Unmapped = 12'hFFC;

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (awaddr inside {RegCtrl, RegCompPop, RegIntStatus, RegIntEnable, RegJobId, Unmapped});
    assume (araddr inside {RegStatus, RegCompId, RegJobId, Unmapped});
    if (rst_n && aw_waiting) begin
      assume (awvalid && awaddr == awaddr_q);
    end
    if (rst_n && w_waiting) begin
      assume (wvalid && wdata == wdata_q && wstrb == wstrb_q);
    end
    if (rst_n && ar_waiting) begin
      assume (arvalid && araddr == araddr_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // State inside the unit that its checkers cannot reach, tied to their
  // tracked items so that the proofs close by k-induction
  localparam int CheckLimit = 6;
  localparam int LutBits = (SpatialEntries + RangeEntries) * LutWidth;
  localparam int ParamBits = $bits(job_desc_t) - LutBits;
  localparam int RecordBits = JobIdWidth + StatusWidth + 2 * CountWidth;

  logic [1:0] token_slot;
  logic [1:0] record_slot;

  assign token_slot  = u_regs.queue_read_ptr + u_regs.u_regs_checker.ahead[1:0];
  assign record_slot = u_regs.u_records.read_pointer + u_regs.u_regs_props.ahead[1:0];

  always_comb begin
    if (rst_n) begin
      // Descriptor check stand-in
      assert ((u_regs.u_check.busy || u_regs.u_check.done) == u_regs.u_regs_checker.check_busy);
      assert (!(u_regs.u_check.busy && u_regs.u_check.done));
      if (u_regs.u_check.busy) begin
        assert (u_regs.u_check.cycles inside {[1 : CheckLimit]});
        assert (u_regs.u_regs_checker.check_cycles == u_regs.u_check.cycles - 1);
      end
      if (u_regs.u_check.done) begin
        assert (u_regs.u_regs_checker.check_cycles == u_regs.u_check.cycles);
      end

      // Tracked job in the queue and on its way to the shadow set
      if (u_regs.u_regs_checker.token_queued) begin
        assert (u_regs.u_queue_params.g_flops.memory[token_slot][ParamBits-1-:JobIdWidth]
            == u_regs.u_regs_checker.token_id);
      end
      if (u_regs.u_regs_checker.token_loaded && u_regs.u_regs_checker.loading) begin
        assert (u_regs.head_params[ParamBits-1-:JobIdWidth] == u_regs.u_regs_checker.token_id);
      end

      // Completion records
      assert (u_regs.comp_count == u_regs.u_records.count);
      if (u_regs.u_regs_props.tracking) begin
        assert (u_regs.u_records.storage[record_slot][RecordBits-1-:JobIdWidth+StatusWidth]
            == {u_regs.u_regs_props.record_id, u_regs.u_regs_props.record_status});
      end
    end
  end

endmodule
