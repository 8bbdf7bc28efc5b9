// =============================================================================
// dgv_regs_props.sv  Completion records of the register block, one per job
// =============================================================================

// Records leave in push order through COMP_POP, so the tracked record is found
// by counting the records ahead of it.
module dgv_regs_props
  import dgv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        arvalid,
    input logic                        arready,
    input logic    [AxilAddrWidth-1:2] araddr,
    input logic                        rvalid,
    input logic                        rready,
    input logic    [AxilDataWidth-1:0] rdata,
    input logic                        start_valid,
    input logic                        start_ready,
    input logic    [   JobIdWidth-1:0] job_id,
    input logic                        done_valid,
    input status_e                     done_status,
    input logic                        started,
    input logic                        comp_push,
    input logic                        comp_pop,
    input logic    [              2:0] comp_count,
    input logic                        ar_held,
    input logic                        read_valid,
    input logic    [AxilAddrWidth-1:2] ar_word
);

  // Every job that starts ends with one done, and every done adds one record
  logic running_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_job <= 1'b0;
    end else if (start_valid && start_ready) begin
      running_job <= 1'b1;
    end else if (done_valid) begin
      running_job <= 1'b0;
    end
  end

  a_started_matches :
  assert property (@(posedge clk) disable iff (!rst_n) running_job == started)
  else $error("job start and the running state disagree");

  a_record_per_done :
  assert property (@(posedge clk) disable iff (!rst_n) comp_push == (done_valid && started))
  else $error("record pushed without the end of a running job, or a job ended without one");

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) -> comp_count == $past(
      comp_count
  ) + 3'($past(
      comp_push
  )) - 3'($past(
      comp_pop
  )))
  else $error("record count %0d after a push or pop", comp_count);

  // ---------------------------------------------------------------------------
  // Tracked record
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  assign pick = 1'b1;
`endif

  logic                     tracking;
  logic    [JobIdWidth-1:0] record_id;
  status_e                  record_status;
  logic    [           2:0] ahead;
  logic                     read_checked;
  logic                     reading;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracking && comp_pop && (ahead == '0)) begin
      tracking <= 1'b0;
    end else if (!tracking && comp_push && pick) begin
      tracking      <= 1'b1;
      record_id     <= job_id;
      record_status <= done_status;
      ahead         <= comp_count - 3'(comp_pop);
    end else if (tracking && comp_pop) begin
      ahead <= ahead - 1'b1;
    end
  end

  // A COMP_ID read taken while the tracked record was already the head, with
  // no pop until its answer, must return that record. A read that meets a pop
  // may return either record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading      <= 1'b0;
      read_checked <= 1'b0;
    end else if (arvalid && arready) begin
      reading <= 1'b1;
      read_checked <= (araddr == RegCompId[AxilAddrWidth-1:2]) && tracking && (ahead == '0)
          && !comp_pop;
    end else begin
      if (rvalid && rready) begin
        reading <= 1'b0;
      end
      if (comp_pop) begin
        read_checked <= 1'b0;
      end
    end
  end

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tracking -> 3'(ahead) < comp_count)
  else $error("tracked record lost, %0d ahead of it and %0d held", ahead, comp_count);

  a_record_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && reading && read_checked
      -> rdata[31] && rdata[JobIdWidth-1:0] == record_id && rdata[18:16] == record_status)
  else $error("COMP_ID reads %h where the head record is job %h", rdata, record_id);

  // Read state against the register block, which k-induction needs
  a_read_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading == (ar_held || read_valid)
      && (read_checked && reading -> tracking && (ahead == '0))
      && (read_checked && ar_held -> ar_word == RegCompId[AxilAddrWidth-1:2]))
  else $error("COMP_ID read out of step with the read channel");

  c_record_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      rvalid && reading && read_checked && record_id != '0);

endmodule

bind dgv_regs dgv_regs_props u_regs_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .arvalid    (axil.arvalid),
    .arready    (axil.arready),
    .araddr     (axil.araddr[AxilAddrWidth-1:2]),
    .rvalid     (axil.rvalid),
    .rready     (axil.rready),
    .rdata      (axil.rdata),
    .start_valid(job.start_valid),
    .start_ready(job.start_ready),
    .job_id     (job.desc.job_id),
    .done_valid (job.done_valid),
    .done_status(job.done_status),
    .started    (shadow_state == ShadowRunning),
    .comp_push  (comp_push),
    .comp_pop   (comp_pop),
    .comp_count (comp_count),
    .ar_held    (ar_held),
    .read_valid (read_valid),
    .ar_word    (ar_word)
);
