// =============================================================================
// dgv_sched_cover.sv
// Cover points of the tile and level scheduler
// =============================================================================

module dgv_sched_cover #(
    parameter int NumEngines = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  failed_done,
    input logic [NumEngines-1:0] engine_busy,
    input logic [NumEngines-1:0] issue_engine,
    input logic                  lo_ready,
    input logic                  running,
    input logic                  level_done,
    input logic                  in_post,
    input logic                  draining,
    input logic                  fault,
    input logic                  read_error,
    input logic                  write_error,
    input logic                  abort
);

  logic settled;
  logic checking;
  logic after_failure;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // The last job ended with an error or abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_failure <= 1'b0;
    end else if (failed_done) begin
      after_failure <= 1'b1;
    end else if (start) begin
      after_failure <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  c_both_engines_busy :
  cover property (@(posedge clk) disable iff (!checking) engine_busy == '1);

  c_issue_next_iteration :
  cover property (@(posedge clk) disable iff (!checking) (issue_engine != '0) && !lo_ready);

  c_next_level :
  cover property (@(posedge clk) disable iff (!checking) running && level_done);

  c_post_pass :
  cover property (@(posedge clk) disable iff (!checking) in_post);

  // ---------------------------------------------------------------------------
  // Errors and abort
  // ---------------------------------------------------------------------------
  c_read_error :
  cover property (@(posedge clk) disable iff (!checking) read_error && !draining);

  c_write_error :
  cover property (@(posedge clk) disable iff (!checking) write_error && !draining);

  c_abort :
  cover property (@(posedge clk) disable iff (!checking) abort && running);

  c_errors_together :
  cover property (@(posedge clk) disable iff (!checking) read_error && write_error);

  c_fault_in_post :
  cover property (@(posedge clk) disable iff (!checking) fault && in_post);

  c_start_after_failure :
  cover property (@(posedge clk) disable iff (!checking) start && after_failure);

endmodule

bind dgv_sched dgv_sched_cover #(
    .NumEngines(NumEngines)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (job.start_valid && job.start_ready),
    .failed_done (job.done_valid && cause_valid),
    .engine_busy (~engine_empty),
    .issue_engine(issue_engine),
    .lo_ready    (lo_ready),
    .running     (state == StateRun),
    .level_done  (level_turn),
    .in_post     (state == StatePost),
    .draining    (state == StateDrain),
    .fault       (fault),
    .read_error  (rd_ctrl.error),
    .write_error (wr_ctrl.error),
    .abort       (job.abort)
);
