// =============================================================================
// dgv_tile_if.sv
// Tile command and completion between scheduler and engine units
// =============================================================================

interface dgv_tile_if;
  import dgv_pkg::*;

  // Command: desc is the running job's shadow set, stable for the whole job
  logic                       cmd_valid;
  logic                       cmd_ready;
  tile_cmd_t                  cmd;
  job_desc_t                  desc;

  // Release: one pulse per command, in command order, at or after its issue
  logic                       proceed;

  // Completion, one cycle per accepted command, in command order
  logic                       done;
  logic      [CountWidth-1:0] updates;

  // Flush: drop any tile in progress and return to idle; held until idle
  logic                       flush;
  logic                       idle;

  modport sched(
      output cmd_valid,
      input cmd_ready,
      output cmd,
      output desc,
      output proceed,
      input done,
      input updates,
      output flush,
      input idle
  );

  modport engine(
      input cmd_valid,
      output cmd_ready,
      input cmd,
      input desc,
      input proceed,
      output done,
      output updates,
      input flush,
      output idle
  );
endinterface
