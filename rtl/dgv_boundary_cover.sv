// =============================================================================
// dgv_boundary_cover.sv
// Cover points of the boundary unit
// =============================================================================

module dgv_boundary_cover
  import dgv_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  flush,
    input logic  idle,
    input logic  vert_valid,
    input logic  vert_ready,
    input logic  vert_side,
    input logic  horiz_valid,
    input logic  horiz_ready,
    input logic  horiz_side,
    input logic  seed_valid,
    input logic  seed_ready,
    input logic  exp_valid,
    input logic  exp_ready,
    input edge_e exp_side,
    input logic  exp_last,
    input logic  rd_req_valid,
    input logic  rd_req_ready,
    input logic  wr_req_valid,
    input logic  wr_req_ready,
    input logic  wr_data_valid,
    input logic  wr_data_ready
);

  logic settled;
  logic checking;
  logic vert_sent;
  logic horiz_sent;
  logic side_written;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking     = rst_n && settled;
  assign vert_sent    = vert_valid && vert_ready;
  assign horiz_sent   = horiz_valid && horiz_ready;
  assign side_written = exp_valid && exp_ready && exp_last;

  // ---------------------------------------------------------------------------
  // Fetched records and seeds
  // ---------------------------------------------------------------------------
  c_fetch_west :
  cover property (@(posedge clk) disable iff (!checking) vert_sent && !vert_side);

  c_fetch_east :
  cover property (@(posedge clk) disable iff (!checking) vert_sent && vert_side);

  c_fetch_north :
  cover property (@(posedge clk) disable iff (!checking) horiz_sent && !horiz_side);

  c_fetch_south :
  cover property (@(posedge clk) disable iff (!checking) horiz_sent && horiz_side);

  c_fetch_seed :
  cover property (@(posedge clk) disable iff (!checking) seed_valid && seed_ready);

  // ---------------------------------------------------------------------------
  // Written records
  // ---------------------------------------------------------------------------
  c_write_north :
  cover property (@(posedge clk) disable iff (!checking) side_written && (exp_side == EdgeNorth));

  c_write_east :
  cover property (@(posedge clk) disable iff (!checking) side_written && (exp_side == EdgeEast));

  c_write_south :
  cover property (@(posedge clk) disable iff (!checking) side_written && (exp_side == EdgeSouth));

  c_write_west :
  cover property (@(posedge clk) disable iff (!checking) side_written && (exp_side == EdgeWest));

  // ---------------------------------------------------------------------------
  // Held transfers and flush
  // ---------------------------------------------------------------------------
  c_read_held :
  cover property (@(posedge clk) disable iff (!checking) rd_req_valid && !rd_req_ready);

  c_write_held :
  cover property (@(posedge clk) disable iff (!checking)
      (wr_req_valid && !wr_req_ready) || (wr_data_valid && !wr_data_ready));

  c_store_holds_import :
  cover property (@(posedge clk) disable iff (!checking)
      (vert_valid && !vert_ready) || (horiz_valid && !horiz_ready));

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!checking) flush && !idle);

endmodule

bind dgv_boundary dgv_boundary_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (tile.flush),
    .idle         (tile.idle),
    .vert_valid   (bnd.vert_valid),
    .vert_ready   (bnd.vert_ready),
    .vert_side    (bnd.vert_side),
    .horiz_valid  (bnd.horiz_valid),
    .horiz_ready  (bnd.horiz_ready),
    .horiz_side   (bnd.horiz_side),
    .seed_valid   (bnd.seed_valid),
    .seed_ready   (bnd.seed_ready),
    .exp_valid    (bnd.exp_valid),
    .exp_ready    (bnd.exp_ready),
    .exp_side     (bnd.exp_side),
    .exp_last     (bnd.exp_last),
    .rd_req_valid (rd.req_valid),
    .rd_req_ready (rd.req_ready),
    .wr_req_valid (wr.req_valid),
    .wr_req_ready (wr.req_ready),
    .wr_data_valid(wr.data_valid),
    .wr_data_ready(wr.data_ready)
);
