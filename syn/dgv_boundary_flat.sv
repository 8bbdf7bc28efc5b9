// =============================================================================
// dgv_boundary_flat.sv  Boundary unit with flat ports for unit builds
// =============================================================================

module dgv_boundary_flat
  import dgv_pkg::*;
#(
    parameter  int TagWidth = 7,
    localparam int SeedRows = NumPe / 2 + 2
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        cmd_valid,
    output logic                                        cmd_ready,
    input  tile_cmd_t                                   cmd,
    input  job_desc_t                                   desc,
    input  logic                                        proceed,
    output logic                                        done,
    output logic      [  CountWidth-1:0]                updates,
    input  logic                                        flush,
    output logic                                        idle,
    output logic                                        vert_valid,
    input  logic                                        vert_ready,
    output logic                                        vert_side,
    output logic      [    RowWidth-1:0]                vert_pos,
    output logic      [             4:0]                vert_beat,
    output logic      [AxiDataWidth-1:0]                vert_data,
    output logic                                        horiz_valid,
    input  logic                                        horiz_ready,
    output logic                                        horiz_side,
    output logic      [      XWidth-1:0]                horiz_pos,
    output logic      [             4:0]                horiz_beat,
    output logic      [AxiDataWidth-1:0]                horiz_data,
    output logic                                        seed_valid,
    input  logic                                        seed_ready,
    output logic      [      XWidth-1:0]                seed_col,
    output logic      [    SeedRows-1:0][SeedWidth-1:0] seed_data,
    input  logic                                        exp_valid,
    output logic                                        exp_ready,
    input  edge_e                                       exp_side,
    input  logic      [      XWidth-1:0]                exp_pos,
    input  logic      [             4:0]                exp_beat,
    input  logic      [AxiDataWidth-1:0]                exp_data,
    input  logic                                        exp_last,
    output logic                                        rd_req_valid,
    input  logic                                        rd_req_ready,
    output addr_t                                       rd_req_addr,
    output logic      [             4:0]                rd_req_beats,
    output logic      [    TagWidth-1:0]                rd_req_tag,
    input  logic                                        rd_data_valid,
    input  logic      [AxiDataWidth-1:0]                rd_data,
    input  logic                                        rd_data_last,
    input  logic      [    TagWidth-1:0]                rd_data_tag,
    output logic                                        wr_req_valid,
    input  logic                                        wr_req_ready,
    output addr_t                                       wr_req_addr,
    output logic      [             4:0]                wr_req_beats,
    output logic      [    TagWidth-1:0]                wr_req_tag,
    output logic                                        wr_data_valid,
    input  logic                                        wr_data_ready,
    output logic      [AxiDataWidth-1:0]                wr_data,
    output logic      [AxiStrbWidth-1:0]                wr_strb,
    output logic                                        wr_data_last,
    input  logic                                        wr_done_valid,
    input  logic      [    TagWidth-1:0]                wr_done_tag
);

  dgv_tile_if tile ();
  dgv_bnd_if bnd ();
  dgv_rd_if #(.TagWidth(TagWidth)) rd ();
  dgv_wr_if #(.TagWidth(TagWidth)) wr ();

  assign tile.cmd_valid  = cmd_valid;
  assign cmd_ready       = tile.cmd_ready;
  assign tile.cmd        = cmd;
  assign tile.desc       = desc;
  assign tile.proceed    = proceed;
  assign done            = tile.done;
  assign updates         = tile.updates;
  assign tile.flush      = flush;
  assign idle            = tile.idle;

  assign vert_valid      = bnd.vert_valid;
  assign bnd.vert_ready  = vert_ready;
  assign vert_side       = bnd.vert_side;
  assign vert_pos        = bnd.vert_pos;
  assign vert_beat       = bnd.vert_beat;
  assign vert_data       = bnd.vert_data;
  assign horiz_valid     = bnd.horiz_valid;
  assign bnd.horiz_ready = horiz_ready;
  assign horiz_side      = bnd.horiz_side;
  assign horiz_pos       = bnd.horiz_pos;
  assign horiz_beat      = bnd.horiz_beat;
  assign horiz_data      = bnd.horiz_data;
  assign seed_valid      = bnd.seed_valid;
  assign bnd.seed_ready  = seed_ready;
  assign seed_col        = bnd.seed_col;
  assign seed_data       = bnd.seed_data;
  assign bnd.exp_valid   = exp_valid;
  assign exp_ready       = bnd.exp_ready;
  assign bnd.exp_side    = exp_side;
  assign bnd.exp_pos     = exp_pos;
  assign bnd.exp_beat    = exp_beat;
  assign bnd.exp_data    = exp_data;
  assign bnd.exp_last    = exp_last;

  assign rd_req_valid    = rd.req_valid;
  assign rd.req_ready    = rd_req_ready;
  assign rd_req_addr     = rd.req_addr;
  assign rd_req_beats    = rd.req_beats;
  assign rd_req_tag      = rd.req_tag;
  assign rd.data_valid   = rd_data_valid;
  assign rd.data         = rd_data;
  assign rd.data_last    = rd_data_last;
  assign rd.data_tag     = rd_data_tag;

  assign wr_req_valid    = wr.req_valid;
  assign wr.req_ready    = wr_req_ready;
  assign wr_req_addr     = wr.req_addr;
  assign wr_req_beats    = wr.req_beats;
  assign wr_req_tag      = wr.req_tag;
  assign wr_data_valid   = wr.data_valid;
  assign wr.data_ready   = wr_data_ready;
  assign wr_data         = wr.data;
  assign wr_strb         = wr.strb;
  assign wr_data_last    = wr.data_last;
  assign wr.done_valid   = wr_done_valid;
  assign wr.done_tag     = wr_done_tag;

  dgv_boundary u_boundary (
      .clk  (clk),
      .rst_n(rst_n),
      .tile (tile),
      .bnd  (bnd),
      .rd   (rd),
      .wr   (wr)
  );

endmodule
