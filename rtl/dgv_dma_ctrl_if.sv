// =============================================================================
// dgv_dma_ctrl_if.sv
// Scheduler control of one DMA: stop, error, idle
// =============================================================================

interface dgv_dma_ctrl_if;
  import dgv_pkg::*;

  // Stop issuing new bursts; outstanding ones are still collected
  logic stop;

  // An error response (SLVERR or DECERR) was received, one cycle
  logic error;

  // No burst outstanding and nothing buffered
  logic idle;

  modport sched(
      output stop,
      input error,
      input idle
  );

  modport dma(
      input stop,
      output error,
      output idle
  );
endinterface
