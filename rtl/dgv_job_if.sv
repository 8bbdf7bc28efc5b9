// =============================================================================
// dgv_job_if.sv
// Register block to scheduler: job start, completion, abort
// =============================================================================

interface dgv_job_if;
  import dgv_pkg::*;

  // Job start: desc is the shadow set, held stable until done_valid
  logic                       start_valid;
  logic                       start_ready;
  job_desc_t                  desc;

  // Completion, one cycle; the register block always has a record free
  logic                       done_valid;
  status_e                    done_status;
  logic      [CountWidth-1:0] done_cycles;
  logic      [CountWidth-1:0] done_updates;

  // Abort request, held until the running job has ended
  logic                       abort;

  modport regs(
      output start_valid,
      input start_ready,
      output desc,
      input done_valid,
      input done_status,
      input done_cycles,
      input done_updates,
      output abort
  );

  modport sched(
      input start_valid,
      output start_ready,
      input desc,
      output done_valid,
      output done_status,
      output done_cycles,
      output done_updates,
      input abort
  );
endinterface
