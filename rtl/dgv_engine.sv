// =============================================================================
// dgv_engine.sv
// One engine: cost channel, pyramid, store, PEs, selection, boundary
// =============================================================================

module dgv_engine
  import dgv_pkg::*;
#(
    parameter int ChainHops = dgv_np_pkg::DefaultChainHops
) (
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_rd_if.client   img_rd,
          dgv_wr_if.client   map_wr
);

  // ---------------------------------------------------------------------------
  // Unit resets
  // ---------------------------------------------------------------------------
  logic cost_rst_n;
  logic pyramid_rst_n;
  logic store_rst_n;
  logic boundary_rst_n;
  logic select_rst_n;
  logic ctrl_rst_n;

  dgv_reset_stage u_cost_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(cost_rst_n)
  );

  dgv_reset_stage u_pyramid_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(pyramid_rst_n)
  );

  dgv_reset_stage u_store_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(store_rst_n)
  );

  dgv_reset_stage u_boundary_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(boundary_rst_n)
  );

  dgv_reset_stage u_select_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(select_rst_n)
  );

  dgv_reset_stage u_ctrl_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(ctrl_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Unit tile ports
  // ---------------------------------------------------------------------------
  dgv_tile_if cost_tile ();
  dgv_tile_if pyramid_tile ();
  dgv_tile_if store_tile ();
  dgv_tile_if select_tile ();
  dgv_tile_if boundary_tile ();

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  dgv_cost_if #(.Columns(CostLanes)) level0_cost ();
  dgv_cost_if #(.Columns(2)) level_cost ();
  dgv_belief_if node_belief ();
  dgv_bnd_if bnd ();

  // Each unit's client has one tag bit less than the engine's
  localparam int ReadTagWidth = img_rd.TagWidth;
  localparam int WriteTagWidth = map_wr.TagWidth;

  dgv_rd_if #(.TagWidth(ReadTagWidth - 1)) cost_rd ();
  dgv_rd_if #(.TagWidth(ReadTagWidth - 1)) boundary_rd ();
  dgv_wr_if #(.TagWidth(WriteTagWidth - 1)) select_wr ();
  dgv_wr_if #(.TagWidth(WriteTagWidth - 1)) boundary_wr ();

  dgv_cost u_cost (
      .clk     (clk),
      .rst_n   (cost_rst_n),
      .tile    (cost_tile),
      .img_rd  (cost_rd),
      .cost_out(level0_cost)
  );

  dgv_pyramid u_pyramid (
      .clk     (clk),
      .rst_n   (pyramid_rst_n),
      .tile    (pyramid_tile),
      .cost_in (level0_cost),
      .cost_out(level_cost)
  );

  dgv_np_array #(
      .ChainHops(ChainHops)
  ) u_np_array (
      .clk    (clk),
      .rst_n  (store_rst_n),
      .tile   (store_tile),
      .cost_in(level_cost),
      .bnd    (bnd),
      .belief (node_belief)
  );

  dgv_boundary u_boundary (
      .clk  (clk),
      .rst_n(boundary_rst_n),
      .tile (boundary_tile),
      .bnd  (bnd),
      .rd   (boundary_rd),
      .wr   (boundary_wr)
  );

  dgv_select u_select (
      .clk   (clk),
      .rst_n (select_rst_n),
      .tile  (select_tile),
      .belief(node_belief),
      .map_wr(select_wr)
  );

  // ---------------------------------------------------------------------------
  // Command queues, client multiplexers and completion
  // ---------------------------------------------------------------------------
  dgv_engine_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (ctrl_rst_n),
      .tile         (tile),
      .cost_tile    (cost_tile),
      .pyramid_tile (pyramid_tile),
      .store_tile   (store_tile),
      .select_tile  (select_tile),
      .boundary_tile(boundary_tile),
      .img_rd       (img_rd),
      .map_wr       (map_wr),
      .cost_rd      (cost_rd),
      .boundary_rd  (boundary_rd),
      .select_wr    (select_wr),
      .boundary_wr  (boundary_wr)
  );

endmodule
