// =============================================================================
// dgv_select_flat.sv  Disparity selection with flat ports for unit builds
// =============================================================================

module dgv_select_flat
  import dgv_pkg::*;
#(
    parameter int TagWidth = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        cmd_valid,
    output logic                                        cmd_ready,
    input  tile_cmd_t                                   cmd,
    input  job_desc_t                                   desc,
    output logic                                        done,
    output logic       [  CountWidth-1:0]               updates,
    input  logic                                        flush,
    output logic                                        idle,
    input  logic                                        belief_valid,
    input  logic                                        belief_first,
    input  logic                                        belief_last,
    input  logic                                        belief_descending,
    input  logic       [DispIdxWidth-1:0]               belief_d,
    input  logic       [       NumPe-1:0][MsgWidth-1:0] belief,
    input  node_info_t                                  belief_info,
    output logic                                        belief_credit,
    output logic                                        req_valid,
    input  logic                                        req_ready,
    output addr_t                                       req_addr,
    output logic       [             4:0]               req_beats,
    output logic       [    TagWidth-1:0]               req_tag,
    output logic                                        data_valid,
    input  logic                                        data_ready,
    output logic       [AxiDataWidth-1:0]               data,
    output logic       [AxiStrbWidth-1:0]               strb,
    output logic                                        data_last,
    input  logic                                        done_valid,
    input  logic       [    TagWidth-1:0]               done_tag
);

  dgv_tile_if tile ();
  dgv_belief_if beliefs ();
  dgv_wr_if #(.TagWidth(TagWidth)) map_wr ();

  assign tile.cmd_valid     = cmd_valid;
  assign cmd_ready          = tile.cmd_ready;
  assign tile.cmd           = cmd;
  assign tile.desc          = desc;
  assign done               = tile.done;
  assign updates            = tile.updates;
  assign tile.flush         = flush;
  assign idle               = tile.idle;

  assign beliefs.valid      = belief_valid;
  assign beliefs.first      = belief_first;
  assign beliefs.last       = belief_last;
  assign beliefs.descending = belief_descending;
  assign beliefs.d          = belief_d;
  assign beliefs.belief     = belief;
  assign beliefs.info       = belief_info;
  assign belief_credit      = beliefs.credit;

  assign req_valid          = map_wr.req_valid;
  assign map_wr.req_ready   = req_ready;
  assign req_addr           = map_wr.req_addr;
  assign req_beats          = map_wr.req_beats;
  assign req_tag            = map_wr.req_tag;
  assign data_valid         = map_wr.data_valid;
  assign map_wr.data_ready  = data_ready;
  assign data               = map_wr.data;
  assign strb               = map_wr.strb;
  assign data_last          = map_wr.data_last;
  assign map_wr.done_valid  = done_valid;
  assign map_wr.done_tag    = done_tag;

  dgv_select u_select (
      .clk   (clk),
      .rst_n (rst_n),
      .tile  (tile),
      .belief(beliefs),
      .map_wr(map_wr)
  );

endmodule
