// =============================================================================
// dgv_regs_checker.sv  Assertions of the register block
// =============================================================================

module dgv_regs_checker
  import dgv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          awready,
    input logic                          wready,
    input logic                          bvalid,
    input logic                          bready,
    input logic      [              1:0] bresp,
    input logic                          arready,
    input logic                          rvalid,
    input logic                          rready,
    input logic      [AxilDataWidth-1:0] rdata,
    input logic      [              1:0] rresp,
    input logic                          start_valid,
    input logic                          start_ready,
    input job_desc_t                     desc,
    input logic                          done_valid,
    input logic                          abort,
    input logic                          irq,
    input logic                          running,
    input logic                          started,
    input logic      [              2:0] queue_count,
    input logic      [              2:0] comp_count,
    input logic                          abort_active,
    input logic      [      IntBits-1:0] int_status,
    input logic      [      IntBits-1:0] int_enable,
    input logic                          check_busy
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!rst_n) begin
      assert (!awready && !wready && !arready && !bvalid && !rvalid)
      else $error("register port ready or valid during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite responses
  // ---------------------------------------------------------------------------
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("write response dropped before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("read response dropped or changed before rready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !awready && !wready)
  else $error("write accepted while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !arready)
  else $error("read accepted while a response is pending");

  a_check_blocks_response :
  assert property (@(posedge clk) disable iff (!rst_n) check_busy |-> !bvalid)
  else $error("write response before the descriptor check finished");

  // The specification bounds the descriptor check at 256 cycles
  localparam int CheckLimit = 256;

  int check_cycles;
  int check_longest;

  always_ff @(posedge clk) begin
    if (!rst_n || !check_busy) begin
      check_cycles <= 0;
    end else begin
      check_cycles <= check_cycles + 1;
    end
    if (!rst_n) begin
      check_longest <= 0;
    end else if (check_cycles > check_longest) begin
      check_longest <= check_cycles;
    end
  end

  a_check_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check_cycles < CheckLimit)
  else $error("descriptor check longer than %0d cycles", CheckLimit);

  final $display("dgv_regs_checker: longest descriptor check %0d cycles", check_longest);

  // ---------------------------------------------------------------------------
  // Queue and completion records
  // ---------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(QueueDepth))
  else $error("job queue count %0d", queue_count);

  a_record_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(comp_count) + 32'(running) <= CompDepth)
  else $error("completion records %0d with a running job %0d", comp_count, running);

  a_record_lost :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> comp_count < 3'(CompDepth))
  else $error("job done with every completion record full");

  // ---------------------------------------------------------------------------
  // Job interface
  // ---------------------------------------------------------------------------
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> start_valid)
  else $error("start_valid dropped before start_ready");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> $stable(
      desc
  ))
  else $error("descriptor changed while start is pending");

  a_desc_running :
  assert property (@(posedge clk) disable iff (!rst_n) started && !done_valid |=> $stable(desc))
  else $error("shadow set changed while a job runs");

  a_done_running :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> started)
  else $error("job done without a running job");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !done_valid |=> abort)
  else $error("abort dropped before the job ended");

  a_abort_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active |-> queue_count == '0)
  else $error("queued job kept during an abort");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(int_status & int_enable)))
  else $error("irq does not follow the enabled status bits");

endmodule

bind dgv_regs dgv_regs_checker u_regs_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .awready     (axil.awready),
    .wready      (axil.wready),
    .bvalid      (axil.bvalid),
    .bready      (axil.bready),
    .bresp       (axil.bresp),
    .arready     (axil.arready),
    .rvalid      (axil.rvalid),
    .rready      (axil.rready),
    .rdata       (axil.rdata),
    .rresp       (axil.rresp),
    .start_valid (job.start_valid),
    .start_ready (job.start_ready),
    .desc        (job.desc),
    .done_valid  (job.done_valid),
    .abort       (job.abort),
    .irq         (irq),
    .running     (shadow_state != ShadowEmpty),
    .started     (shadow_state == ShadowRunning),
    .queue_count (queue_count),
    .comp_count  (comp_count),
    .abort_active(abort_active),
    .int_status  (int_status),
    .int_enable  (int_enable),
    .check_busy  (write_state == WriteCheck)
);
