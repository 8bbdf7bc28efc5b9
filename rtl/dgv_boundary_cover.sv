// =============================================================================
// dgv_boundary_cover.sv
// Cover points of the boundary unit
// =============================================================================

module dgv_boundary_cover (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic idle,
    input logic vert_valid,
    input logic vert_ready,
    input logic horiz_valid,
    input logic horiz_ready,
    input logic seed_valid,
    input logic seed_ready,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic wr_data_valid,
    input logic wr_data_ready
);

  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // ---------------------------------------------------------------------------
  // Seeds
  // ---------------------------------------------------------------------------
  // The record sides of the store port are covered at the store's end
  // (dgv_nodeplane_cover), because they are the same handshakes in an engine.
  c_fetch_seed :
  cover property (@(posedge clk) disable iff (!checking) seed_valid && seed_ready);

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
    .horiz_valid  (bnd.horiz_valid),
    .horiz_ready  (bnd.horiz_ready),
    .seed_valid   (bnd.seed_valid),
    .seed_ready   (bnd.seed_ready),
    .rd_req_valid (rd.req_valid),
    .rd_req_ready (rd.req_ready),
    .wr_req_valid (wr.req_valid),
    .wr_req_ready (wr.req_ready),
    .wr_data_valid(wr.data_valid),
    .wr_data_ready(wr.data_ready)
);
