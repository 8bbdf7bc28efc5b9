// =============================================================================
// dgv_postfilter_flat.sv
// Post-filter behind flat ports for lint and synthesis
// =============================================================================

module dgv_postfilter_flat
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
    input  logic  [    TagWidth-1:0] wr_done_tag,

    // Level-1 pixels
    output logic                                    pixel_valid,
    input  logic                                    pixel_ready,
    output logic [     Lanes-1:0][DispOutWidth-1:0] pixel_disp,
    output logic [     Lanes-1:0][   ConfWidth-1:0] pixel_conf,
    output logic [GroupWidth-1:0]                   pixel_count,
    output logic                                    pixel_row_last,
    output logic                                    pixel_frame_last
);

  dgv_post_if ctrl ();
  dgv_rd_if #(.TagWidth(TagWidth)) rd ();
  dgv_wr_if #(.TagWidth(TagWidth)) wr ();
  dgv_pixel_if #(.Lanes(Lanes)) pixels ();

  assign ctrl.start_valid = start_valid;
  assign start_ready      = ctrl.start_ready;
  assign ctrl.desc        = desc;
  assign ctrl.raw_base    = raw_base;
  assign done             = ctrl.done;
  assign ctrl.flush       = flush;
  assign idle             = ctrl.idle;

  assign rd_req_valid     = rd.req_valid;
  assign rd.req_ready     = rd_req_ready;
  assign rd_req_addr      = rd.req_addr;
  assign rd_req_beats     = rd.req_beats;
  assign rd_req_tag       = rd.req_tag;
  assign rd.data_valid    = rd_data_valid;
  assign rd.data          = rd_data;
  assign rd.data_last     = rd_data_last;
  assign rd.data_tag      = rd_data_tag;

  assign wr_req_valid     = wr.req_valid;
  assign wr.req_ready     = wr_req_ready;
  assign wr_req_addr      = wr.req_addr;
  assign wr_req_beats     = wr.req_beats;
  assign wr_req_tag       = wr.req_tag;
  assign wr_data_valid    = wr.data_valid;
  assign wr.data_ready    = wr_data_ready;
  assign wr_data          = wr.data;
  assign wr_strb          = wr.strb;
  assign wr_data_last     = wr.data_last;
  assign wr.done_valid    = wr_done_valid;
  assign wr.done_tag      = wr_done_tag;

  assign pixel_valid      = pixels.valid;
  assign pixels.ready     = pixel_ready;
  assign pixel_disp       = pixels.disp;
  assign pixel_conf       = pixels.conf;
  assign pixel_count      = pixels.count;
  assign pixel_row_last   = pixels.row_last;
  assign pixel_frame_last = pixels.frame_last;

  dgv_postfilter u_postfilter (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (ctrl),
      .rd    (rd),
      .wr    (wr),
      .pixels(pixels)
  );

endmodule
