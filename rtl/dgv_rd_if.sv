// =============================================================================
// dgv_rd_if.sv
// Read DMA client port
// =============================================================================

interface dgv_rd_if #(
    parameter int TagWidth = 8
);
  import dgv_pkg::*;

  // Request: 16-byte aligned, 1..16 beats, never across a 4 KB boundary.
  // A client raises req_valid only when it has room for every beat. On a flush
  // the client withdraws an untaken request and forgets its outstanding reads.
  logic                     req_valid;
  logic                     req_ready;
  addr_t                    req_addr;
  logic  [             4:0] req_beats;
  logic  [    TagWidth-1:0] req_tag;

  // Data: never back-pressured; beats of one request in order, requests may interleave
  logic                     data_valid;
  logic  [AxiDataWidth-1:0] data;
  logic                     data_last;
  logic  [    TagWidth-1:0] data_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_tag,
      input data_valid,
      input data,
      input data_last,
      input data_tag
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      output data_valid,
      output data,
      output data_last,
      output data_tag
  );
endinterface
