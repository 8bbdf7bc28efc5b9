// =============================================================================
// dgv_regs_checker.sv  Assertions of the register block
// =============================================================================

// Implications are written with the -> operator and $past, because the
// prover's front end takes no sequence operators.
module dgv_regs_checker
  import dgv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          awvalid,
    input logic                          awready,
    input logic                          wvalid,
    input logic                          wready,
    input logic                          bvalid,
    input logic                          bready,
    input logic      [              1:0] bresp,
    input logic                          arvalid,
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
    input logic                          check_busy,
    input logic                          submit_accept,
    input logic      [   JobIdWidth-1:0] submit_id,
    input logic                          queue_pop,
    input logic                          abort_request,
    input logic                          comp_full,
    input logic                          aw_held,
    input logic                          w_held,
    input logic                          ar_held,
    input logic                          read_valid,
    input logic                          write_collect,
    input logic                          check_done,
    input logic                          loading,
    input logic      [              1:0] queue_write_ptr,
    input logic      [              1:0] queue_read_ptr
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
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && bvalid && !bready
  ) -> bvalid && bresp == $past(
      bresp
  ))
  else $error("write response dropped before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && rvalid && !rready
  ) -> rvalid && rdata == $past(
      rdata
  ) && rresp == $past(
      rresp
  ))
  else $error("read response dropped or changed before rready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid -> !awready && !wready)
  else $error("write accepted while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid -> !arready)
  else $error("read accepted while a response is pending");

  a_check_blocks_response :
  assert property (@(posedge clk) disable iff (!rst_n) check_busy -> !bvalid)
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

`ifndef FORMAL
  final $display("dgv_regs_checker: longest descriptor check %0d cycles", check_longest);
`endif

  // One response for each request, one request at a time
  int reads_open;
  int write_addresses;
  int write_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addresses <= 0;
      write_words     <= 0;
      reads_open      <= 0;
    end else begin
      write_addresses <= write_addresses + int'(awvalid && awready) - int'(bvalid && bready);
      write_words     <= write_words + int'(wvalid && wready) - int'(bvalid && bready);
      reads_open      <= reads_open + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  a_write_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_addresses inside {[0 : 1]} && write_words inside {[0 : 1]})
  else $error("%0d write addresses and %0d words open", write_addresses, write_words);

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid -> write_addresses == 1 && write_words == 1)
  else $error("write response without its address and data");

  a_read_requests :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open inside {[0 : 1]})
  else $error("%0d reads open", reads_open);

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid -> reads_open == 1)
  else $error("read response without its request");

  // Open counts against the held channels, which k-induction needs
  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_collect) + 32'(check_busy) + 32'(bvalid) == 1
      && (!write_collect -> aw_held && w_held) && (check_done -> check_busy))
  else $error("write state out of step with the held address and data");

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_addresses == int'(aw_held) && write_words == int'(w_held))
  else $error("write counts %0d and %0d against the held channels", write_addresses, write_words);

  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ar_held && read_valid) && reads_open == int'(ar_held || read_valid))
  else $error("read count %0d against the held channel", reads_open);

  // ---------------------------------------------------------------------------
  // Queue and completion records
  // ---------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(QueueDepth))
  else $error("job queue count %0d", queue_count);

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write_ptr == queue_read_ptr + queue_count[1:0])
  else $error("queue pointers %0d, %0d at count %0d", queue_write_ptr, queue_read_ptr, queue_count);

  a_record_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(comp_count) + 32'(running) <= CompDepth)
  else $error("completion records %0d with a running job %0d", comp_count, running);

  a_record_lost :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid -> comp_count < 3'(CompDepth))
  else $error("job done with every completion record full");

  // A job leaves the queue only while a record is free (design review R10)
  a_pop_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop -> !comp_full && !running)
  else $error("job taken from the queue with no completion record free");

  // One accepted job is followed through the queue. The prover picks it
  // freely. The simulation follows each job accepted while none is followed.
`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  assign pick = 1'b1;
`endif

  logic                  token_queued;
  logic                  token_loaded;
  logic [JobIdWidth-1:0] token_id;
  logic [           2:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_queued <= 1'b0;
      token_loaded <= 1'b0;
    end else begin
      if (token_queued && queue_pop && (ahead == '0)) begin
        token_queued <= 1'b0;
        token_loaded <= 1'b1;
      end else if (token_queued && abort_request) begin
        token_queued <= 1'b0;
      end else if (token_queued && queue_pop) begin
        ahead <= ahead - 1'b1;
      end else if (!token_queued && !token_loaded && submit_accept && pick) begin
        token_queued <= 1'b1;
        token_id     <= submit_id;
        ahead        <= queue_count - 3'(queue_pop);
      end
      if (token_loaded && done_valid) begin
        token_loaded <= 1'b0;
      end
    end
  end

  a_token_queued :
  assert property (@(posedge clk) disable iff (!rst_n) token_queued -> ahead < queue_count)
  else
    $error("accepted job lost from the queue, %0d ahead of it and %0d queued", ahead, queue_count);

  a_token_running :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && token_loaded
  ) && token_loaded -> running && desc.job_id == token_id)
  else $error("job %h started with descriptor of job %h", token_id, desc.job_id);

  a_token_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(token_queued && token_loaded) && (token_loaded -> running)
      && (token_loaded && !loading -> desc.job_id == token_id))
  else $error("tracked job %h out of step with the shadow set", token_id);

  c_token_started :
  cover property (@(posedge clk) disable iff (!rst_n) token_loaded && started && (token_id != '0));

  c_records_full :
  cover property (@(posedge clk) disable iff (!rst_n) comp_full && queue_count != '0);

  // ---------------------------------------------------------------------------
  // Job interface
  // ---------------------------------------------------------------------------
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && start_valid && !start_ready
  ) -> start_valid)
  else $error("start_valid dropped before start_ready");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && start_valid && !start_ready
  ) -> desc == $past(
      desc
  ))
  else $error("descriptor changed while start is pending");

  a_desc_running :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && started && !done_valid
  ) -> desc == $past(
      desc
  ))
  else $error("shadow set changed while a job runs");

  a_done_running :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid -> started)
  else $error("job done without a running job");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && abort && !done_valid
  ) -> abort)
  else $error("abort dropped before the job ended");

  a_abort_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) abort_active -> queue_count == '0)
  else $error("queued job kept during an abort");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) -> irq == $past(
      |(int_status & int_enable)
  ))
  else $error("irq does not follow the enabled status bits");

endmodule

bind dgv_regs dgv_regs_checker u_regs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .awvalid        (axil.awvalid),
    .awready        (axil.awready),
    .wvalid         (axil.wvalid),
    .wready         (axil.wready),
    .bvalid         (axil.bvalid),
    .bready         (axil.bready),
    .bresp          (axil.bresp),
    .arvalid        (axil.arvalid),
    .arready        (axil.arready),
    .rvalid         (axil.rvalid),
    .rready         (axil.rready),
    .rdata          (axil.rdata),
    .rresp          (axil.rresp),
    .start_valid    (job.start_valid),
    .start_ready    (job.start_ready),
    .desc           (job.desc),
    .done_valid     (job.done_valid),
    .abort          (job.abort),
    .irq            (irq),
    .running        (shadow_state != ShadowEmpty),
    .started        (shadow_state == ShadowRunning),
    .queue_count    (queue_count),
    .comp_count     (comp_count),
    .abort_active   (abort_active),
    .int_status     (int_status),
    .int_enable     (int_enable),
    .check_busy     (write_state == WriteCheck),
    .submit_accept  (submit_accept),
    .submit_id      (staged.job_id),
    .queue_pop      (queue_pop),
    .abort_request  (abort_request),
    .comp_full      (comp_full),
    .aw_held        (aw_held),
    .w_held         (w_held),
    .ar_held        (ar_held),
    .read_valid     (read_valid),
    .write_collect  (write_state == WriteCollect),
    .check_done     (check_done),
    .loading        (shadow_state == ShadowLoad),
    .queue_write_ptr(queue_write_ptr),
    .queue_read_ptr (queue_read_ptr)
);
