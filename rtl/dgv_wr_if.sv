// =============================================================================
// dgv_wr_if.sv
// Write DMA client port
// =============================================================================

interface dgv_wr_if #(
    parameter int TagWidth = 8
);
  import dgv_pkg::*;

  // Request: 16-byte aligned, 1..16 beats, never across a 4 KB boundary.
  // Its data beats follow on the data channel in request order.
  logic                     req_valid;
  logic                     req_ready;
  addr_t                    req_addr;
  logic  [             4:0] req_beats;
  logic  [    TagWidth-1:0] req_tag;

  // Data
  logic                     data_valid;
  logic                     data_ready;
  logic  [AxiDataWidth-1:0] data;
  logic  [AxiStrbWidth-1:0] strb;
  logic                     data_last;

  // Write response received for the request with done_tag, in request order
  logic                     done_valid;
  logic  [    TagWidth-1:0] done_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_tag,
      output data_valid,
      input data_ready,
      output data,
      output strb,
      output data_last,
      input done_valid,
      input done_tag
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input data_valid,
      output data_ready,
      input data,
      input strb,
      input data_last,
      output done_valid,
      output done_tag
  );
endinterface
