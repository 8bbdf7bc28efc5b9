// =============================================================================
// dgv_sched_flat.sv  Scheduler with flat ports for unit builds
// =============================================================================

module dgv_sched_flat
  import dgv_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       job_start_valid,
    output logic                                       job_start_ready,
    input  job_desc_t                                  job_desc,
    output logic                                       job_done_valid,
    output status_e                                    job_done_status,
    output logic      [CountWidth-1:0]                 job_done_cycles,
    output logic      [CountWidth-1:0]                 job_done_updates,
    input  logic                                       job_abort,
    output logic      [NumEngines-1:0]                 engine_cmd_valid,
    input  logic      [NumEngines-1:0]                 engine_cmd_ready,
    output tile_cmd_t [NumEngines-1:0]                 engine_cmd,
    output job_desc_t [NumEngines-1:0]                 engine_desc,
    input  logic      [NumEngines-1:0]                 engine_done,
    input  logic      [NumEngines-1:0][CountWidth-1:0] engine_updates,
    output logic      [NumEngines-1:0]                 engine_flush,
    output logic      [NumEngines-1:0]                 engine_proceed,
    input  logic      [NumEngines-1:0]                 engine_idle,
    output logic      [           1:0]                 post_start_valid,
    input  logic      [           1:0]                 post_start_ready,
    output job_desc_t [           1:0]                 post_desc,
    output addr_t     [           1:0]                 post_raw_base,
    input  logic      [           1:0]                 post_done,
    output logic      [           1:0]                 post_flush,
    input  logic      [           1:0]                 post_idle,
    output logic                                       rd_stop,
    output logic                                       rd_flush,
    input  logic                                       rd_error,
    input  logic                                       rd_idle,
    output logic                                       wr_stop,
    output logic                                       wr_flush,
    input  logic                                       wr_error,
    input  logic                                       wr_idle
);

  dgv_job_if job ();
  dgv_tile_if engine[NumEngines] ();
  dgv_post_if post[2] ();
  dgv_dma_ctrl_if rd_ctrl ();
  dgv_dma_ctrl_if wr_ctrl ();

  assign job.start_valid  = job_start_valid;
  assign job_start_ready  = job.start_ready;
  assign job.desc         = job_desc;
  assign job_done_valid   = job.done_valid;
  assign job_done_status  = job.done_status;
  assign job_done_cycles  = job.done_cycles;
  assign job_done_updates = job.done_updates;
  assign job.abort        = job_abort;

  for (genvar index = 0; index < NumEngines; index++) begin : g_engine
    assign engine_cmd_valid[index] = engine[index].cmd_valid;
    assign engine[index].cmd_ready = engine_cmd_ready[index];
    assign engine_cmd[index]       = engine[index].cmd;
    assign engine_desc[index]      = engine[index].desc;
    assign engine[index].done      = engine_done[index];
    assign engine[index].updates   = engine_updates[index];
    assign engine_flush[index]     = engine[index].flush;
    assign engine_proceed[index]   = engine[index].proceed;
    assign engine[index].idle      = engine_idle[index];
  end

  for (genvar index = 0; index < 2; index++) begin : g_post
    assign post_start_valid[index] = post[index].start_valid;
    assign post[index].start_ready = post_start_ready[index];
    assign post_desc[index]        = post[index].desc;
    assign post_raw_base[index]    = post[index].raw_base;
    assign post[index].done        = post_done[index];
    assign post_flush[index]       = post[index].flush;
    assign post[index].idle        = post_idle[index];
  end

  assign rd_stop       = rd_ctrl.stop;
  assign rd_flush      = rd_ctrl.flush;
  assign rd_ctrl.error = rd_error;
  assign rd_ctrl.idle  = rd_idle;
  assign wr_stop       = wr_ctrl.stop;
  assign wr_flush      = wr_ctrl.flush;
  assign wr_ctrl.error = wr_error;
  assign wr_ctrl.idle  = wr_idle;

  dgv_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .engine       (engine),
      .post_filter  (post[0]),
      .post_upsample(post[1]),
      .rd_ctrl      (rd_ctrl),
      .wr_ctrl      (wr_ctrl)
  );

endmodule
