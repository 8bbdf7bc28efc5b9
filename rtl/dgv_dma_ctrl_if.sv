// =============================================================================
// dgv_dma_ctrl_if.sv
// Scheduler control of one DMA: stop, error, idle
// =============================================================================

interface dgv_dma_ctrl_if;
  import dgv_pkg::*;

  // Stop issuing new bursts; outstanding ones are still collected
  logic stop;

  // Drop every accepted request that has not been issued, with its buffered
  // data; raised only together with stop
  logic flush;

  // An error response (SLVERR or DECERR) was received, one cycle
  logic error;

  // No burst outstanding and nothing buffered
  logic idle;

  modport sched(output stop, output flush, input error, input idle);

  modport dma(input stop, input flush, output error, output idle);
endinterface
