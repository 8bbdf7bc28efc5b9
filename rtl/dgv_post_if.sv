// =============================================================================
// dgv_post_if.sv
// Scheduler control of one post-pass unit
// =============================================================================

interface dgv_post_if;
  import dgv_pkg::*;

  // Start: desc and raw_base are held stable until done or the end of a flush.
  // raw_base is the scratch address of the raw disparity region (4 KB aligned).
  logic      start_valid;
  logic      start_ready;
  job_desc_t desc;
  addr_t     raw_base;

  // One cycle, once every write of the pass has its response
  logic      done;

  // Flush: drop the pass in progress and return to idle; held until idle
  logic      flush;
  logic      idle;

  // A unit reads only the descriptor fields of its own part of the pass
  logic      unused_desc;

  assign unused_desc = ^desc;

  modport sched(
      output start_valid,
      input start_ready,
      output desc,
      output raw_base,
      input done,
      output flush,
      input idle
  );

  modport post(
      input start_valid,
      output start_ready,
      input desc,
      input raw_base,
      output done,
      input flush,
      output idle
  );
endinterface
