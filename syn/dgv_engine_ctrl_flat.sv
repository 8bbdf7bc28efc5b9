// =============================================================================
// dgv_engine_ctrl_flat.sv  Engine control with flat ports for unit builds
// =============================================================================

module dgv_engine_ctrl_flat
  import dgv_pkg::*;
#(
    parameter  int TagWidth = 8,
    localparam int NumUnits = 5
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           cmd_valid,
    output logic                                           cmd_ready,
    input  tile_cmd_t                                      cmd,
    input  job_desc_t                                      desc,
    input  logic                                           proceed,
    output logic                                           done,
    output logic      [  CountWidth-1:0]                   updates,
    input  logic                                           flush,
    output logic                                           idle,
    output logic      [    NumUnits-1:0]                   unit_cmd_valid,
    input  logic      [    NumUnits-1:0]                   unit_cmd_ready,
    output tile_cmd_t [    NumUnits-1:0]                   unit_cmd,
    output job_desc_t                                      unit_desc,
    output logic      [    NumUnits-1:0]                   unit_proceed,
    input  logic      [    NumUnits-1:0]                   unit_done,
    input  logic      [    NumUnits-1:0][  CountWidth-1:0] unit_updates,
    output logic      [    NumUnits-1:0]                   unit_flush,
    input  logic      [    NumUnits-1:0]                   unit_idle,
    output logic                                           rd_req_valid,
    input  logic                                           rd_req_ready,
    output addr_t                                          rd_req_addr,
    output logic      [             4:0]                   rd_req_beats,
    output logic      [    TagWidth-1:0]                   rd_req_tag,
    input  logic                                           rd_data_valid,
    input  logic      [AxiDataWidth-1:0]                   rd_data,
    input  logic                                           rd_data_last,
    input  logic      [    TagWidth-1:0]                   rd_data_tag,
    output logic                                           wr_req_valid,
    input  logic                                           wr_req_ready,
    output addr_t                                          wr_req_addr,
    output logic      [             4:0]                   wr_req_beats,
    output logic      [    TagWidth-1:0]                   wr_req_tag,
    output logic                                           wr_data_valid,
    input  logic                                           wr_data_ready,
    output logic      [AxiDataWidth-1:0]                   wr_data,
    output logic      [AxiStrbWidth-1:0]                   wr_strb,
    output logic                                           wr_data_last,
    input  logic                                           wr_done_valid,
    input  logic      [    TagWidth-1:0]                   wr_done_tag,
    input  logic      [             1:0]                   client_rd_req_valid,
    output logic      [             1:0]                   client_rd_req_ready,
    input  addr_t     [             1:0]                   client_rd_req_addr,
    input  logic      [             1:0][             4:0] client_rd_req_beats,
    input  logic      [             1:0][    TagWidth-2:0] client_rd_req_tag,
    output logic      [             1:0]                   client_rd_data_valid,
    output logic      [             1:0][AxiDataWidth-1:0] client_rd_data,
    output logic      [             1:0]                   client_rd_data_last,
    output logic      [             1:0][    TagWidth-2:0] client_rd_data_tag,
    input  logic      [             1:0]                   client_wr_req_valid,
    output logic      [             1:0]                   client_wr_req_ready,
    input  addr_t     [             1:0]                   client_wr_req_addr,
    input  logic      [             1:0][             4:0] client_wr_req_beats,
    input  logic      [             1:0][    TagWidth-2:0] client_wr_req_tag,
    input  logic      [             1:0]                   client_wr_data_valid,
    output logic      [             1:0]                   client_wr_data_ready,
    input  logic      [             1:0][AxiDataWidth-1:0] client_wr_data,
    input  logic      [             1:0][AxiStrbWidth-1:0] client_wr_strb,
    input  logic      [             1:0]                   client_wr_data_last,
    output logic      [             1:0]                   client_wr_done_valid,
    output logic      [             1:0][    TagWidth-2:0] client_wr_done_tag
);

  // Unit order of the unit ports, and client order of the client ports
  localparam int UnitCost = 0;
  localparam int UnitPyramid = 1;
  localparam int UnitStore = 2;
  localparam int UnitSelect = 3;
  localparam int UnitBoundary = 4;
  localparam int ReadCost = 0;
  localparam int ReadBoundary = 1;
  localparam int WriteSelect = 0;
  localparam int WriteBoundary = 1;

  dgv_tile_if tile ();
  dgv_tile_if unit_tile[NumUnits] ();
  dgv_rd_if #(.TagWidth(TagWidth)) img_rd ();
  dgv_wr_if #(.TagWidth(TagWidth)) map_wr ();
  dgv_rd_if #(.TagWidth(TagWidth - 1)) client_rd[2] ();
  dgv_wr_if #(.TagWidth(TagWidth - 1)) client_wr[2] ();

  // ---------------------------------------------------------------------------
  // Engine tile port
  // ---------------------------------------------------------------------------
  assign tile.cmd_valid = cmd_valid;
  assign cmd_ready      = tile.cmd_ready;
  assign tile.cmd       = cmd;
  assign tile.desc      = desc;
  assign tile.proceed   = proceed;
  assign done           = tile.done;
  assign updates        = tile.updates;
  assign tile.flush     = flush;
  assign idle           = tile.idle;

  // ---------------------------------------------------------------------------
  // Unit tile ports
  // ---------------------------------------------------------------------------
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    assign unit_cmd_valid[unit]      = unit_tile[unit].cmd_valid;
    assign unit_tile[unit].cmd_ready = unit_cmd_ready[unit];
    assign unit_cmd[unit]            = unit_tile[unit].cmd;
    assign unit_proceed[unit]        = unit_tile[unit].proceed;
    assign unit_tile[unit].done      = unit_done[unit];
    assign unit_tile[unit].updates   = unit_updates[unit];
    assign unit_flush[unit]          = unit_tile[unit].flush;
    assign unit_tile[unit].idle      = unit_idle[unit];
  end

  // Every unit receives the same registered descriptor, so the unit takes
  // one copy out instead of five identical sets of pins
  assign unit_desc         = unit_tile[UnitCost].desc;

  // ---------------------------------------------------------------------------
  // Engine clients
  // ---------------------------------------------------------------------------
  assign rd_req_valid      = img_rd.req_valid;
  assign img_rd.req_ready  = rd_req_ready;
  assign rd_req_addr       = img_rd.req_addr;
  assign rd_req_beats      = img_rd.req_beats;
  assign rd_req_tag        = img_rd.req_tag;
  assign img_rd.data_valid = rd_data_valid;
  assign img_rd.data       = rd_data;
  assign img_rd.data_last  = rd_data_last;
  assign img_rd.data_tag   = rd_data_tag;

  assign wr_req_valid      = map_wr.req_valid;
  assign map_wr.req_ready  = wr_req_ready;
  assign wr_req_addr       = map_wr.req_addr;
  assign wr_req_beats      = map_wr.req_beats;
  assign wr_req_tag        = map_wr.req_tag;
  assign wr_data_valid     = map_wr.data_valid;
  assign map_wr.data_ready = wr_data_ready;
  assign wr_data           = map_wr.data;
  assign wr_strb           = map_wr.strb;
  assign wr_data_last      = map_wr.data_last;
  assign map_wr.done_valid = wr_done_valid;
  assign map_wr.done_tag   = wr_done_tag;

  // ---------------------------------------------------------------------------
  // Unit clients
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < 2; client++) begin : g_client
    assign client_rd[client].req_valid  = client_rd_req_valid[client];
    assign client_rd_req_ready[client]  = client_rd[client].req_ready;
    assign client_rd[client].req_addr   = client_rd_req_addr[client];
    assign client_rd[client].req_beats  = client_rd_req_beats[client];
    assign client_rd[client].req_tag    = client_rd_req_tag[client];
    assign client_rd_data_valid[client] = client_rd[client].data_valid;
    assign client_rd_data[client]       = client_rd[client].data;
    assign client_rd_data_last[client]  = client_rd[client].data_last;
    assign client_rd_data_tag[client]   = client_rd[client].data_tag;

    assign client_wr[client].req_valid  = client_wr_req_valid[client];
    assign client_wr_req_ready[client]  = client_wr[client].req_ready;
    assign client_wr[client].req_addr   = client_wr_req_addr[client];
    assign client_wr[client].req_beats  = client_wr_req_beats[client];
    assign client_wr[client].req_tag    = client_wr_req_tag[client];
    assign client_wr[client].data_valid = client_wr_data_valid[client];
    assign client_wr_data_ready[client] = client_wr[client].data_ready;
    assign client_wr[client].data       = client_wr_data[client];
    assign client_wr[client].strb       = client_wr_strb[client];
    assign client_wr[client].data_last  = client_wr_data_last[client];
    assign client_wr_done_valid[client] = client_wr[client].done_valid;
    assign client_wr_done_tag[client]   = client_wr[client].done_tag;
  end

  dgv_engine_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tile         (tile),
      .cost_tile    (unit_tile[UnitCost]),
      .pyramid_tile (unit_tile[UnitPyramid]),
      .store_tile   (unit_tile[UnitStore]),
      .select_tile  (unit_tile[UnitSelect]),
      .boundary_tile(unit_tile[UnitBoundary]),
      .img_rd       (img_rd),
      .map_wr       (map_wr),
      .cost_rd      (client_rd[ReadCost]),
      .boundary_rd  (client_rd[ReadBoundary]),
      .select_wr    (client_wr[WriteSelect]),
      .boundary_wr  (client_wr[WriteBoundary])
  );

endmodule
