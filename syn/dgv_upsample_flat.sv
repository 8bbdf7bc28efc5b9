// =============================================================================
// dgv_upsample_flat.sv
// Upsampler behind flat ports for lint and synthesis
// =============================================================================

module dgv_upsample_flat
  import dgv_pkg::*;
#(
    parameter int TagWidth = 8,
    localparam int Lanes = 4,
    localparam int GroupWidth = $clog2(Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    // Control
    input  logic      start_valid,
    output logic      start_ready,
    input  job_desc_t desc,
    input  addr_t     raw_base,
    output logic      done,
    input  logic      flush,
    output logic      idle,

    // Level-1 pixels
    input  logic                                    pixel_valid,
    output logic                                    pixel_ready,
    input  logic [     Lanes-1:0][DispOutWidth-1:0] pixel_disp,
    input  logic [     Lanes-1:0][   ConfWidth-1:0] pixel_conf,
    input  logic [GroupWidth-1:0]                   pixel_count,
    input  logic                                    pixel_row_last,
    input  logic                                    pixel_frame_last,

    // Read client
    output logic                     rd_req_valid,
    input  logic                     rd_req_ready,
    output addr_t                    rd_req_addr,
    output logic  [             4:0] rd_req_beats,
    output logic  [    TagWidth-1:0] rd_req_tag,
    input  logic                     rd_data_valid,
    input  logic  [AxiDataWidth-1:0] rd_data,
    input  logic                     rd_data_last,
    input  logic  [    TagWidth-1:0] rd_data_tag,

    // Write client
    output logic                     wr_req_valid,
    input  logic                     wr_req_ready,
    output addr_t                    wr_req_addr,
    output logic  [             4:0] wr_req_beats,
    output logic  [    TagWidth-1:0] wr_req_tag,
    output logic                     wr_data_valid,
    input  logic                     wr_data_ready,
    output logic  [AxiDataWidth-1:0] wr_data,
    output logic  [AxiStrbWidth-1:0] wr_strb,
    output logic                     wr_data_last,
    input  logic                     wr_done_valid,
    input  logic  [    TagWidth-1:0] wr_done_tag
);

  dgv_post_if ctrl ();
  dgv_pixel_if #(.Lanes(Lanes)) pixels ();
  dgv_rd_if #(.TagWidth(TagWidth)) rd ();
  dgv_wr_if #(.TagWidth(TagWidth)) wr ();

  // The upsampler reads no raw map
  logic unused_raw_base;

  assign unused_raw_base   = ^ctrl.raw_base;
  assign ctrl.start_valid  = start_valid;
  assign start_ready       = ctrl.start_ready;
  assign ctrl.desc         = desc;
  assign ctrl.raw_base     = raw_base;
  assign done              = ctrl.done;
  assign ctrl.flush        = flush;
  assign idle              = ctrl.idle;

  assign pixels.valid      = pixel_valid;
  assign pixel_ready       = pixels.ready;
  assign pixels.disp       = pixel_disp;
  assign pixels.conf       = pixel_conf;
  assign pixels.count      = pixel_count;
  assign pixels.row_last   = pixel_row_last;
  assign pixels.frame_last = pixel_frame_last;

  assign rd_req_valid      = rd.req_valid;
  assign rd.req_ready      = rd_req_ready;
  assign rd_req_addr       = rd.req_addr;
  assign rd_req_beats      = rd.req_beats;
  assign rd_req_tag        = rd.req_tag;
  assign rd.data_valid     = rd_data_valid;
  assign rd.data           = rd_data;
  assign rd.data_last      = rd_data_last;
  assign rd.data_tag       = rd_data_tag;

  assign wr_req_valid      = wr.req_valid;
  assign wr.req_ready      = wr_req_ready;
  assign wr_req_addr       = wr.req_addr;
  assign wr_req_beats      = wr.req_beats;
  assign wr_req_tag        = wr.req_tag;
  assign wr_data_valid     = wr.data_valid;
  assign wr.data_ready     = wr_data_ready;
  assign wr_data           = wr.data;
  assign wr_strb           = wr.strb;
  assign wr_data_last      = wr.data_last;
  assign wr.done_valid     = wr_done_valid;
  assign wr.done_tag       = wr_done_tag;

  dgv_upsample u_upsample (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (ctrl),
      .pixels(pixels),
      .rd    (rd),
      .wr    (wr)
  );

endmodule
