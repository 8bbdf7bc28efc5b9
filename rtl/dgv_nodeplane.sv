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
    input logic               clk,
    input logic               rst_n,
          dgv_tile_if.engine  tile,
          dgv_cost_if.sink    cost_in,
          dgv_pe_if.store     pe,
          dgv_bnd_if.store    bnd,
          dgv_belief_if.store belief
);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  np_tile_t                                                         tile_const;
  np_tile_t                                                         writer_tile;
  logic                                                             start;
  logic                                                             writer_reset;
  logic                                                             writer_next;
  logic                                                             promote;
  logic                                                             writer_free;
  logic                                                             tile_active;
  logic                                                             flushing;
  logic     [           PairWidth-1:0]                              pairs_in;
  logic     [           PairWidth-1:0]                              pairs_freed;
  logic                                                             plan_valid;
  np_zig_t                                                          plan_zig;
  logic                                                             launch;
  logic                                                             prefetch_ready;
  logic                                                             boundary_ready;
  np_beat_t                                                         beat_s1;
  np_zig_t                                                          zig_s1;
  logic     [               NumPe-1:0][NumEdges-1:0][ MsgWidth-1:0] outer_msg;
  logic     [               NumPe-1:0][NumEdges-1:0][NormWidth-1:0] outer_norm;
  logic     [            NumEdges-1:0]                              border_bank;
  logic                                                             horiz_export_ok;
  logic     [                     1:0]                              vert_export_ready;
  logic     [                     1:0][  RowWidth:0]                vert_export_rows;
  logic                                                             vert_drain_req;
  logic                                                             vert_drain_side;
  logic     [            RowWidth-1:0]                              vert_drain_row;
  logic                                                             vert_drain_done;
  logic                                                             vert_drain_grant;
  logic     [        AxiDataWidth-1:0]                              vert_drain_data;
  logic     [        BndBeatWidth-1:0]                              drain_beat;
  logic     [                     1:0]                              vert_capture_full;
  logic                                                             seed_ok;
  logic     [               NumPe-1:0][NumEdges-1:0][ MsgWidth-1:0] init_msg;
  logic     [                     1:0]                              vert_capture_write;
  logic     [                     1:0]                              horiz_capture_write;
  logic     [                     1:0]                              horiz_capture_busy;
  np_zig_t                                                          zig_cost;
  logic                                                             fetch_a;
  logic                                                             fetch_b;
  logic     [$clog2(CostRamDepth)-1:0]                              fetch_addr;
  np_beat_t                                                         beat_s2;
  np_beat_t                                                         beat_s3;
  np_beat_t                                                         beat_s4;
  np_zig_t                                                          zig_s2;
  np_zig_t                                                          zig_s4;
  np_beat_t                                                         beat_out;
  np_zig_t                                                          zig_out;
  np_beat_t                                                         beat_write;
  np_zig_t                                                          zig_write;
  logic     [           DiagWidth-1:0]                              capture_diag;
  logic                                                             sample;

  dgv_np_seq #(
      .Rows   (Rows),
      .Credits(belief.Credits)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_port     (tile),
      .credit_return (belief.credit),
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
      .boundary_ready(boundary_ready),
      .zig_cost      (zig_cost),
      .fetch_a       (fetch_a),
      .fetch_b       (fetch_b),
      .fetch_addr    (fetch_addr),
      .beat_s2       (beat_s2),
      .beat_s3       (beat_s3),
      .beat_s1       (beat_s1),
      .zig_s1        (zig_s1),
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
  logic [2*Rows-1:0][    NumEdges-1:0] bank_write_mask;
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
      .outer_msg      (outer_msg),
      .border_bank    (border_bank),
      .init_msg       (init_msg),
      .beat_out       (beat_out),
      .zig_out        (zig_out),
      .beat_write     (beat_write),
      .zig_write      (zig_write),
      .out_msg        (pe.out_msg),
      .bank_write_en  (bank_write_en),
      .bank_write_addr(bank_write_addr),
      .bank_write_mask(bank_write_mask),
      .bank_read_en   (bank_read_en),
      .bank_read_addr (bank_read_addr)
  );

  // Bank ports are observed by the bound checker only. The write-back follows
  // the store's own copy of each beat, which the checker compares with the PE's.
  logic unused_probes;
  logic unused_ports;

  assign unused_probes = ^{beat_out, cost_write_en, cost_write_addr, bank_write_en, bank_write_addr,
                           bank_write_mask, bank_read_en, bank_read_addr};
  assign unused_ports = ^{tile.cmd, tile.desc, cost_in.level, cost_in.col, cost_in.col_count,
                          cost_in.last, pe.out_valid, pe.out_second, pe.out_d, pe.out_lane_valid};

  // ---------------------------------------------------------------------------
  // Imports
  // ---------------------------------------------------------------------------
  logic                                            vert_ok;
  logic                                            horiz_ok;
  logic [Rows/2-1:0][ MsgWidth-1:0]                pair_value;
  logic [       1:0][     Rows-1:0][NormWidth-1:0] side_norm;
  logic [       1:0][ MsgWidth-1:0]                horiz_value;
  logic [       1:0][NormWidth-1:0]                horiz_norm;
  logic                                            vert_take;
  logic                                            vert_take_next;
  logic                                            west_dead;
  logic [       1:0]                               vert_loaded;
  logic                                            horiz_take;
  logic [  XWidth:0]                               horiz_columns;

  dgv_np_vimp #(
      .Rows(Rows)
  ) u_vimp (
      .clk          (clk),
      .rst_n        (rst_n),
      .vert_valid   (bnd.vert_valid),
      .vert_ready   (bnd.vert_ready),
      .vert_side    (bnd.vert_side),
      .vert_pos     (bnd.vert_pos),
      .vert_beat    (bnd.vert_beat),
      .vert_data    (bnd.vert_data),
      .tile         (tile_const),
      .writer_tile  (writer_tile),
      .writer_next  (writer_next),
      .start        (start),
      .promote      (promote),
      .tile_active  (tile_active),
      .flushing     (flushing),
      .plan_zig     (plan_zig),
      .launch       (launch),
      .plan_ok      (vert_ok),
      .beat_s2      (beat_s2),
      .zig_s2       (zig_s2),
      .pair_value   (pair_value),
      .side_norm    (side_norm),
      .beat_write   (beat_write),
      .zig_write    (zig_write),
      .out_msg      (pe.out_msg),
      .norm_valid   (pe.norm_valid),
      .out_norm     (pe.out_norm),
      .export_ready (vert_export_ready),
      .export_rows  (vert_export_rows),
      .drain_req    (vert_drain_req),
      .drain_side   (vert_drain_side),
      .drain_row    (vert_drain_row),
      .drain_beat   (drain_beat),
      .drain_done   (vert_drain_done),
      .drain_grant  (vert_drain_grant),
      .drain_data   (vert_drain_data),
      .take         (vert_take),
      .take_next    (vert_take_next),
      .west_dead    (west_dead),
      .loaded       (vert_loaded),
      .capture_full (vert_capture_full),
      .capture_write(vert_capture_write)
  );

  dgv_np_himp u_himp (
      .clk        (clk),
      .rst_n      (rst_n),
      .horiz_valid(bnd.horiz_valid),
      .horiz_ready(bnd.horiz_ready),
      .horiz_side (bnd.horiz_side),
      .horiz_pos  (bnd.horiz_pos),
      .horiz_beat (bnd.horiz_beat),
      .horiz_data (bnd.horiz_data),
      .tile       (tile_const),
      .start      (start),
      .promote    (promote),
      .tile_active(tile_active),
      .flushing   (flushing),
      .plan_zig   (plan_zig),
      .launch     (launch),
      .plan_ok    (horiz_ok),
      .beat_s1    (beat_s1),
      .zig_s1     (zig_s1),
      .beat_s2    (beat_s2),
      .zig_s2     (zig_s2),
      .beat_s3    (beat_s3),
      .beat_write (beat_write),
      .out_msg    (pe.out_msg),
      .value      (horiz_value),
      .norm       (horiz_norm),
      .take       (horiz_take),
      .columns_in (horiz_columns)
  );

  // ---------------------------------------------------------------------------
  // Export order across tiles
  // ---------------------------------------------------------------------------
  // The boundary unit takes a tile's export beats only after every beat of the
  // tile before, so a zigzag that can capture waits while beats of an earlier
  // tile are unsent. The first capture of a sweep comes at its final levels,
  // so the wait rarely costs a cycle.
  localparam int ExportRecordWidth = XWidth + 3;
  localparam int ExportBeatWidth   = ExportRecordWidth + BndBeatWidth;

  logic [ExportRecordWidth-1:0] export_records;
  logic [  ExportBeatWidth-1:0] export_current;
  logic [  ExportBeatWidth-1:0] export_earlier;
  logic                         export_merge;
  logic                         export_load;
  logic                         export_sent;
  logic                         export_from_earlier;
  logic                         export_order_ok;

  always_comb begin
    export_records = '0;
    if (tile_const.out_kind == OutNone) begin
      for (int side = 0; side < NumEdges; side++) begin
        if (tile_const.side[side] != SideZero) begin
          export_records += ((edge_e'(side) == EdgeNorth) || (edge_e'(side) == EdgeSouth))
              ? ExportRecordWidth'(tile_const.cols) : ExportRecordWidth'(tile_const.rows);
        end
      end
    end
  end

  assign export_sent         = bnd.exp_valid && bnd.exp_ready;
  assign export_from_earlier = export_earlier != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      export_merge   <= 1'b0;
      export_load    <= 1'b0;
      export_current <= '0;
      export_earlier <= '0;
    end else begin
      export_merge <= start || promote;
      export_load  <= export_merge;
      if (export_merge) begin
        export_earlier <= export_earlier + export_current - ExportBeatWidth'(export_sent);
        export_current <= '0;
      end else if (export_load) begin
        export_earlier <= export_earlier - ExportBeatWidth'(export_sent && export_from_earlier);
        export_current <= ExportBeatWidth'(export_records * tile_const.record_beats)
                        - ExportBeatWidth'(export_sent && !export_from_earlier);
      end else begin
        export_earlier <= export_earlier - ExportBeatWidth'(export_sent && export_from_earlier);
        export_current <= export_current - ExportBeatWidth'(export_sent && !export_from_earlier);
      end
    end
  end

  assign export_order_ok = !(plan_zig.final_level && (export_records != '0)
                             && (export_merge || export_load || export_from_earlier));

  assign boundary_ready = vert_ok && horiz_ok && horiz_export_ok && seed_ok && export_order_ok;

  // Outer values by side source: an import, or the initial message, which is
  // zero in an unseeded tile. The north and south second pass reads back the
  // border copies. Outer norms go ungated, because the norm store's lane
  // selects already hold which sides are imported.
  always_comb begin
    logic [NumEdges-1:0] imported;
    logic [NumEdges-1:0] kept;
    for (int j = 0; j < NumEdges; j++) begin
      imported[j]    = (tile_const.side[j] == SideImport);
      kept[j]        = (tile_const.side[j] != SideZero);
      border_bank[j] = kept[j] && ((j == int'(EdgeEast)) || (j == int'(EdgeWest)));
    end
    outer_msg  = '0;
    outer_norm = '0;
    for (int r = 0; r < Rows; r++) begin
      if (beat_s4.second) begin
        outer_msg[r][EdgeNorth] = kept[EdgeNorth] ? horiz_value[SideNorth] : '0;
        outer_msg[r][EdgeSouth] = kept[EdgeSouth] ? horiz_value[SideSouth] : '0;
      end else begin
        outer_msg[r] = init_msg[r];
        if (imported[EdgeNorth]) begin
          outer_msg[r][EdgeNorth] = horiz_value[SideNorth];
        end
        if (imported[EdgeSouth]) begin
          outer_msg[r][EdgeSouth] = horiz_value[SideSouth];
        end
        if (imported[EdgeWest]) begin
          outer_msg[r][EdgeWest] = pair_value[r/2];
        end
        if (imported[EdgeEast]) begin
          outer_msg[r][EdgeEast] = pair_value[r/2];
        end
      end
      outer_norm[r][EdgeNorth] = horiz_norm[SideNorth];
      outer_norm[r][EdgeSouth] = horiz_norm[SideSouth];
      outer_norm[r][EdgeWest]  = side_norm[SideWest][r];
      outer_norm[r][EdgeEast]  = side_norm[SideEast][r];
    end
  end

  // ---------------------------------------------------------------------------
  // Exports
  // ---------------------------------------------------------------------------
  logic [             1:0]           horiz_record_ready;
  logic [             1:0][XWidth:0] horiz_next_position;
  logic [             1:0][XWidth:0] horiz_positions;
  logic                              horiz_drain_req;
  logic                              horiz_drain_side;
  logic                              horiz_drain_next;
  logic [AxiDataWidth-1:0]           horiz_drain_data;

  dgv_np_hexp u_hexp (
      .clk          (clk),
      .rst_n        (rst_n),
      .tile         (tile_const),
      .start        (start),
      .promote      (promote),
      .flushing     (flushing),
      .plan_zig     (plan_zig),
      .plan_ok      (horiz_export_ok),
      .beat_write   (beat_write),
      .zig_write    (zig_write),
      .out_msg      (pe.out_msg),
      .norm_valid   (pe.norm_valid),
      .out_norm     (pe.out_norm),
      .record_ready (horiz_record_ready),
      .next_position(horiz_next_position),
      .positions    (horiz_positions),
      .drain_req    (horiz_drain_req),
      .drain_side   (horiz_drain_side),
      .drain_beat   (drain_beat),
      .drain_next   (horiz_drain_next),
      .drain_data   (horiz_drain_data),
      .capture_write(horiz_capture_write),
      .capture_busy (horiz_capture_busy)
  );

  dgv_np_export u_export (
      .clk              (clk),
      .rst_n            (rst_n),
      .tile             (tile_const),
      .flushing         (flushing),
      .vert_ready       (vert_export_ready),
      .vert_rows        (vert_export_rows),
      .vert_req         (vert_drain_req),
      .vert_side        (vert_drain_side),
      .vert_row         (vert_drain_row),
      .vert_done        (vert_drain_done),
      .vert_grant       (vert_drain_grant),
      .vert_data        (vert_drain_data),
      .horiz_ready      (horiz_record_ready),
      .horiz_next       (horiz_next_position),
      .horiz_total      (horiz_positions),
      .horiz_req        (horiz_drain_req),
      .horiz_side       (horiz_drain_side),
      .horiz_next_record(horiz_drain_next),
      .horiz_data       (horiz_drain_data),
      .beat             (drain_beat),
      .exp_valid        (bnd.exp_valid),
      .exp_ready        (bnd.exp_ready),
      .exp_side         (bnd.exp_side),
      .exp_pos          (bnd.exp_pos),
      .exp_beat         (bnd.exp_beat),
      .exp_data         (bnd.exp_data),
      .exp_last         (bnd.exp_last)
  );

  // ---------------------------------------------------------------------------
  // Seeds
  // ---------------------------------------------------------------------------
  localparam int SeedGroupRows = 8;
  localparam int SeedGroups = Rows / SeedGroupRows;
  localparam int SeedProductWidth = SlopeWidth + DispIdxWidth;

  logic                                                                           term_valid;
  logic [           1:0]                                                          term_column;
  logic                                                                           term_left_odd;
  logic [SeedGroups-1:0][SeedGroupRows/2+1:0][SeedProductWidth-1:0]               seed_terms;
  logic [SeedGroups-1:0][  SeedGroupRows-1:0][        NumEdges-1:0][MsgWidth-1:0] group_msg;
  logic                                                                           seed_top;
  logic                                                                           unused_boundary;

  dgv_np_seed #(
      .Rows     (Rows),
      .GroupRows(SeedGroupRows)
  ) u_seed (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed_valid   (bnd.seed_valid),
      .seed_ready   (bnd.seed_ready),
      .seed_col     (bnd.seed_col),
      .seed_data    (bnd.seed_data),
      .tile         (tile_const),
      .start        (start),
      .promote      (promote),
      .tile_active  (tile_active),
      .flushing     (flushing),
      .plan_valid   (plan_valid),
      .plan_zig     (plan_zig),
      .launch       (launch),
      .plan_ok      (seed_ok),
      .beat_s2      (beat_s2),
      .term_valid   (term_valid),
      .term_column  (term_column),
      .term_left_odd(term_left_odd),
      .terms        (seed_terms)
  );

  assign seed_top = (tile_const.y0 == '0);

  for (genvar g = 0; g < SeedGroups; g++) begin : g_seed
    dgv_np_group_seed #(
        .Rows    (SeedGroupRows),
        .FirstRow(SeedGroupRows * g)
    ) u_group_seed (
        .clk          (clk),
        .rst_n        (rst_n),
        .seeded       (tile_const.seeded),
        .slope        (tile_const.slope),
        .trunc        (tile_const.trunc),
        .parity       (tile_const.parity),
        .y0_odd       (tile_const.y0[0]),
        .top          (seed_top),
        .term_valid   (term_valid),
        .term_column  (term_column),
        .term_left_odd(term_left_odd),
        .terms        (seed_terms[g]),
        .beat_s2      (beat_s2),
        .init_msg     (group_msg[g])
    );
  end

  always_comb begin
    init_msg = '0;
    init_msg[Rows-1:0] = group_msg;
  end

  assign unused_boundary = ^{vert_take, vert_take_next, west_dead, vert_loaded, horiz_take,
                             horiz_columns, vert_capture_full, vert_capture_write,
                             horiz_capture_write, horiz_capture_busy};

  // ---------------------------------------------------------------------------
  // Norms
  // ---------------------------------------------------------------------------
  logic start_s4;

  assign start_s4 = beat_s4.valid && beat_s4.first;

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
      .load_select   (start_s4),
      .zig_s4        (zig_s4),
      .outer_norm    (outer_norm),
      .lane_norm     (pe.norm)
  );

endmodule
