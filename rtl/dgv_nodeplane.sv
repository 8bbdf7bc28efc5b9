// =============================================================================
// dgv_nodeplane.sv
// Node-plane store of one engine
// =============================================================================

module dgv_nodeplane
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_cost_if.sink   cost_in,
          dgv_pe_if.store    pe,
          dgv_bnd_if.store   bnd
);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  np_tile_t                            tile_const;
  np_tile_t                            writer_tile;
  logic                                start;
  logic                                writer_reset;
  logic                                writer_next;
  logic                                promote;
  logic                                writer_free;
  logic                                tile_active;
  logic                                flushing;
  logic     [           PairWidth-1:0] pairs_in;
  logic     [           PairWidth-1:0] pairs_freed;
  logic                                plan_valid;
  np_zig_t                             plan_zig;
  logic                                launch;
  logic                                prefetch_ready;
  np_zig_t                             zig_cost;
  logic                                fetch_a;
  logic                                fetch_b;
  logic     [$clog2(CostRamDepth)-1:0] fetch_addr;
  np_beat_t                            beat_s2;
  np_beat_t                            beat_s3;
  np_beat_t                            beat_s4;
  np_zig_t                             zig_s2;
  np_zig_t                             zig_s4;
  np_beat_t                            beat_out;
  np_zig_t                             zig_out;
  np_beat_t                            beat_write;
  np_zig_t                             zig_write;
  logic     [           DiagWidth-1:0] capture_diag;
  logic                                sample;

  dgv_np_seq #(
      .Rows(Rows)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_port     (tile),
      .tile          (tile_const),
      .writer_tile   (writer_tile),
      .start         (start),
      .writer_reset  (writer_reset),
      .writer_next   (writer_next),
      .promote       (promote),
      .tile_active   (tile_active),
      .flushing      (flushing),
      .writer_free   (writer_free),
      .pairs_in      (pairs_in),
      .pairs_freed   (pairs_freed),
      .plan_valid    (plan_valid),
      .plan_zig      (plan_zig),
      .launch        (launch),
      .prefetch_ready(prefetch_ready),
      .zig_cost      (zig_cost),
      .fetch_a       (fetch_a),
      .fetch_b       (fetch_b),
      .fetch_addr    (fetch_addr),
      .beat_s2       (beat_s2),
      .beat_s3       (beat_s3),
      .zig_s2        (zig_s2),
      .zig_s4        (zig_s4),
      .beat_s4       (beat_s4),
      .beat_out      (beat_out),
      .zig_out       (zig_out),
      .beat_write    (beat_write),
      .zig_write     (zig_write),
      .capture_diag  (capture_diag),
      .sample        (sample),
      .lane_valid    (pe.lane_valid),
      .edge_zero     (pe.edge_zero),
      .info          (pe.info)
  );

  assign pe.valid      = beat_out.valid;
  assign pe.first      = beat_out.first;
  assign pe.last       = beat_out.last;
  assign pe.second     = beat_out.second;
  assign pe.descending = beat_out.descending;
  assign pe.d          = beat_out.d;
  assign pe.disp_range = tile_const.disp_range;
  assign pe.slope      = tile_const.slope;
  assign pe.trunc      = tile_const.trunc;

  // ---------------------------------------------------------------------------
  // Cost store
  // ---------------------------------------------------------------------------
  logic [Rows/2-1:0]                           cost_write_en;
  logic [Rows/2-1:0][$clog2(CostRamDepth)-1:0] cost_write_addr;

  dgv_np_cost #(
      .Rows(Rows)
  ) u_cost (
      .clk           (clk),
      .rst_n         (rst_n),
      .cost_in       (cost_in),
      .tile          (tile_const),
      .writer_tile   (writer_tile),
      .start         (start),
      .writer_reset  (writer_reset),
      .writer_next   (writer_next),
      .promote       (promote),
      .tile_active   (tile_active),
      .flushing      (flushing),
      .writer_free   (writer_free),
      .pairs_in      (pairs_in),
      .pairs_freed   (pairs_freed),
      .zig_cost      (zig_cost),
      .fetch_a       (fetch_a),
      .fetch_b       (fetch_b),
      .fetch_addr    (fetch_addr),
      .beat_s2       (beat_s2),
      .beat_s3       (beat_s3),
      .lane_cost     (pe.cost),
      .ram_write_en  (cost_write_en),
      .ram_write_addr(cost_write_addr)
  );

  // ---------------------------------------------------------------------------
  // Message banks
  // ---------------------------------------------------------------------------
  logic [2*Rows-1:0]                   bank_write_en;
  logic [2*Rows-1:0][MsgAddrWidth-1:0] bank_write_addr;
  logic [2*Rows-1:0]                   bank_read_en;
  logic [2*Rows-1:0][MsgAddrWidth-1:0] bank_read_addr;

  dgv_np_msgmem #(
      .Rows(Rows)
  ) u_msgmem (
      .clk            (clk),
      .rst_n          (rst_n),
      .tile           (tile_const),
      .beat_s2        (beat_s2),
      .beat_s4        (beat_s4),
      .zig_s2         (zig_s2),
      .zig_s4         (zig_s4),
      .lane_msg       (pe.msg),
      .beat_write     (beat_write),
      .zig_write      (zig_write),
      .out_msg        (pe.out_msg),
      .bank_write_en  (bank_write_en),
      .bank_write_addr(bank_write_addr),
      .bank_read_en   (bank_read_en),
      .bank_read_addr (bank_read_addr)
  );

  // Bank ports are observed by the bound checker only. The write-back follows
  // the store's own copy of each beat, which the checker compares with the PE's.
  logic unused_probes;
  logic unused_ports;

  assign unused_probes = ^{beat_out, cost_write_en, cost_write_addr, bank_write_en, bank_write_addr,
                           bank_read_en, bank_read_addr};
  assign unused_ports = ^{tile.cmd, tile.desc, cost_in.level, cost_in.col, cost_in.col_count,
                          cost_in.last, pe.out_valid, pe.out_second, pe.out_d, pe.out_lane_valid};

  // ---------------------------------------------------------------------------
  // Boundary streams
  // ---------------------------------------------------------------------------
  logic                               unused_boundary;
  logic [SeedRows-1:0][SeedWidth-1:0] seed_window;

  assign bnd.vert_ready = 1'b1;
  assign bnd.horiz_ready = 1'b1;
  assign bnd.seed_ready = 1'b1;
  assign bnd.exp_valid = 1'b0;
  assign bnd.exp_side = EdgeNorth;
  assign bnd.exp_pos = '0;
  assign bnd.exp_beat = BndBeatWidth'(0);
  assign bnd.exp_data = '0;
  assign bnd.exp_last = 1'b0;

  assign unused_boundary = ^{bnd.vert_valid, bnd.vert_side, bnd.vert_pos, bnd.vert_beat,
                             bnd.vert_data, bnd.horiz_valid, bnd.horiz_side, bnd.horiz_pos,
                             bnd.horiz_beat, bnd.horiz_data, bnd.seed_valid, bnd.seed_col,
                             seed_window, bnd.exp_ready};
  assign seed_window = bnd.seed_data;

  // ---------------------------------------------------------------------------
  // Norms
  // ---------------------------------------------------------------------------
  dgv_np_norm #(
      .Rows(Rows)
  ) u_norm (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile          (tile_const),
      .norm_valid    (pe.norm_valid),
      .out_norm      (pe.out_norm),
      .capture_diag  (capture_diag),
      .plan_valid    (plan_valid),
      .plan_zig      (plan_zig),
      .launch        (launch),
      .sample        (sample),
      .prefetch_ready(prefetch_ready),
      .zig_out       (zig_out),
      .lane_norm     (pe.norm)
  );

endmodule
