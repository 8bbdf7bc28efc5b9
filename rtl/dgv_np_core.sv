// =============================================================================
// dgv_np_core.sv
// Core of the node-plane store: control, costs, boundary
// =============================================================================

module dgv_np_core
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter  int Rows         = NumPe,
    parameter  int ChainHops    = DefaultChainHops,
    parameter  int Credits      = 4,
    localparam int Groups       = Rows / GroupRows,
    localparam int Parents      = GroupRows / 2 + 2,
    localparam int ProductWidth = SlopeWidth + DispIdxWidth
) (
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_cost_if.sink   cost_in,
          dgv_bnd_if.store   bnd,
    input logic              credit_return,

    // Streams to the groups, before their chains
    output np_control_t                                                      control,
    output logic        [CostWordWidth-1:0]                                  cost_word,
    output logic        [ AxiDataWidth-1:0]                                  import_data,
    output logic        [       Groups-1:0][  Parents-1:0][ProductWidth-1:0] terms,
    output logic        [              1:0][ MsgWidth-1:0]                   horiz_value,
    output logic        [              1:0][NormWidth-1:0]                   horiz_norm,

    // Results of the groups, after their return chains
    input logic                                   result_norm_valid,
    input logic [             1:0][ MsgWidth-1:0] sender_msg,
    input logic [             1:0][NormWidth-1:0] sender_norm,
    input logic [AxiDataWidth-1:0]                drain_word,
    input logic [   NormWidth-1:0]                drain_norm,
    input logic [      Groups-1:0]                group_idle,

    // Beat and zigzag fields of the returning beliefs
    output logic                          belief_valid,
    output logic                          belief_first,
    output logic                          belief_last,
    output logic                          belief_descending,
    output logic       [DispIdxWidth-1:0] belief_d,
    output node_info_t                    belief_info
);

  // A result of the groups reaches the core this many cycles after the core
  // issued the beat that formed it
  localparam int RoundTrip = 2 * ChainHops + 2;

  // Returning results and the beat and zigzag that formed them
  np_beat_t   [             RoundTrip:1]             late_line;
  np_beat_t                                          beat_late;
  np_zig_t                                           zig_late;
  node_info_t                                        info;
  logic                                              groups_idle;
  logic                                              groups_ready;
  logic                                              belief_exit;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  np_tile_t                                          tile_const;
  np_tile_t                                          writer_tile;
  logic                                              start;
  logic                                              writer_reset;
  logic                                              writer_next;
  logic                                              promote;
  logic                                              writer_free;
  logic                                              tile_active;
  logic                                              flushing;
  logic       [           PairWidth-1:0]             pairs_in;
  logic       [           PairWidth-1:0]             pairs_freed;
  logic                                              plan_valid;
  np_zig_t                                           plan_zig;
  logic                                              launch;
  logic                                              prefetch_ready;
  logic                                              boundary_ready;
  np_beat_t                                          beat_s1;
  np_zig_t                                           zig_s1;
  logic                                              horiz_export_ok;
  logic       [                     1:0]             vert_export_ready;
  logic       [                     1:0][RowWidth:0] vert_export_rows;
  logic                                              vert_drain_req;
  logic                                              vert_drain_side;
  logic       [            RowWidth-1:0]             vert_drain_row;
  logic                                              vert_drain_done;
  logic                                              vert_drain_grant;
  logic       [        AxiDataWidth-1:0]             vert_drain_data;
  logic       [        BndBeatWidth-1:0]             drain_beat;
  logic       [                     1:0]             vert_capture_full;
  logic                                              seed_ok;
  logic       [                     1:0]             vert_capture_write;
  logic       [                     1:0]             horiz_capture_write;
  logic       [                     1:0]             horiz_capture_busy;
  np_zig_t                                           zig_cost;
  logic                                              fetch_a;
  logic                                              fetch_b;
  logic       [$clog2(CostRamDepth)-1:0]             fetch_addr;
  np_beat_t                                          beat_s2;
  np_beat_t                                          beat_s3;
  np_beat_t                                          beat_s4;
  np_zig_t                                           zig_s2;
  np_zig_t                                           zig_s4;
  np_beat_t                                          beat_out;
  logic       [        DispIdxWidth-1:0]             index_out;
  np_zig_t                                           zig_out;
  np_beat_t                                          beat_write;
  np_zig_t                                           zig_write;
  logic       [           DiagWidth-1:0]             capture_diag;
  logic                                              sample;

  dgv_np_seq #(
      .Rows   (Rows),
      .Credits(Credits)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_port     (tile),
      .credit_return (credit_return),
      .groups_idle   (groups_idle && groups_ready),
      .groups_ready  (groups_ready),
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
      .index_out     (index_out),
      .zig_out       (zig_out),
      .beat_write    (beat_write),
      .zig_write     (zig_write),
      .capture_diag  (capture_diag),
      .sample        (sample),
      .info          (info)
  );

  // ---------------------------------------------------------------------------
  // Cost store
  // ---------------------------------------------------------------------------
  logic                     cost_write;
  logic [       RowWidth:0] cost_row;
  logic [CostRingWidth-1:0] cost_ring;

  dgv_np_cost u_cost (
      .clk         (clk),
      .rst_n       (rst_n),
      .cost_in     (cost_in),
      .tile        (tile_const),
      .writer_tile (writer_tile),
      .start       (start),
      .writer_reset(writer_reset),
      .writer_next (writer_next),
      .promote     (promote),
      .tile_active (tile_active),
      .flushing    (flushing),
      .writer_free (writer_free),
      .pairs_in    (pairs_in),
      .pairs_freed (pairs_freed),
      .write_valid (cost_write),
      .write_row   (cost_row),
      .write_ring  (cost_ring),
      .write_word  (cost_word)
  );

  // ---------------------------------------------------------------------------
  // Imports
  // ---------------------------------------------------------------------------
  logic                       vert_ok;
  logic                       horiz_ok;
  logic                       vert_take;
  logic                       vert_take_next;
  logic                       west_dead;
  logic [                1:0] vert_loaded;
  logic                       horiz_take;
  logic [           XWidth:0] horiz_columns;
  logic                       record_read_next;
  logic [RecordAddrWidth-1:0] record_read_addr;
  logic                       import_write;
  logic                       import_norm;
  logic [RecordLaneWidth-1:0] import_lane;
  logic                       export_write_west;
  logic                       export_write_east;
  logic [RecordAddrWidth-1:0] record_write_addr;
  logic                       capture_beat;
  logic [                1:0] capture_row_bit;
  logic [                1:0] norm_sends;
  logic [                1:0] norm_row_bit;
  logic                       core_norm_valid;

  // The groups' norms come PeNormLatency cycles after the beat leaves stage 4.
  // The record control runs in core time, so it takes the same point from
  // its own copy of the beat.
  logic [    PeNormLatency:1] norm_line;

  dgv_np_delay #(
      .Depth     (PeNormLatency),
      .ResetWidth(1)
  ) u_norm_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_out.valid && beat_out.last),
      .tap  (norm_line)
  );

  assign core_norm_valid = norm_line[PeNormLatency];

  dgv_np_vimp #(
      .Rows        (Rows),
      .DrainLatency(RoundTrip + 1)
  ) u_vimp (
      .clk            (clk),
      .rst_n          (rst_n),
      .vert_valid     (bnd.vert_valid),
      .vert_ready     (bnd.vert_ready),
      .vert_side      (bnd.vert_side),
      .vert_pos       (bnd.vert_pos),
      .vert_beat      (bnd.vert_beat),
      .tile           (tile_const),
      .writer_tile    (writer_tile),
      .writer_next    (writer_next),
      .start          (start),
      .promote        (promote),
      .tile_active    (tile_active),
      .flushing       (flushing),
      .plan_zig       (plan_zig),
      .launch         (launch),
      .plan_ok        (vert_ok),
      .beat_s2        (beat_s2),
      .zig_s2         (zig_s2),
      .read_next      (record_read_next),
      .read_addr_next (record_read_addr),
      .beat_write     (beat_write),
      .zig_write      (zig_write),
      .norm_valid     (core_norm_valid),
      .import_write   (import_write),
      .import_norm    (import_norm),
      .import_lane    (import_lane),
      .write_west     (export_write_west),
      .write_east     (export_write_east),
      .write_addr     (record_write_addr),
      .capture_beat   (capture_beat),
      .capture_row_bit(capture_row_bit),
      .norm_sends     (norm_sends),
      .norm_row_bit   (norm_row_bit),
      .export_ready   (vert_export_ready),
      .export_rows    (vert_export_rows),
      .drain_req      (vert_drain_req && !belief_exit),
      .drain_side     (vert_drain_side),
      .drain_beat     (drain_beat),
      .drain_done     (vert_drain_done),
      .drain_grant    (vert_drain_grant),
      .drain_data     (vert_drain_data),
      .record_word    (drain_word),
      .record_norm    (drain_norm),
      .take           (vert_take),
      .take_next      (vert_take_next),
      .west_dead      (west_dead),
      .loaded         (vert_loaded),
      .capture_full   (vert_capture_full),
      .capture_write  (vert_capture_write)
  );

  assign import_data = bnd.vert_data;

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
  localparam int ExportBeatWidth = ExportRecordWidth + BndBeatWidth;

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
      .beat_write   (beat_late),
      .zig_write    (zig_late),
      .sender_msg   (sender_msg),
      .norm_valid   (result_norm_valid && groups_ready),
      .sender_norm  (sender_norm),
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

  dgv_np_export #(
      .ReadLatency(RoundTrip + 1)
  ) u_export (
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
  logic       term_valid;
  logic [1:0] term_column;
  logic       term_left_odd;
  logic       unused_boundary;

  dgv_np_seed #(
      .Rows(Rows)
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
      .terms        (terms)
  );

  assign unused_boundary = ^{vert_take, vert_take_next, west_dead, vert_loaded, horiz_take,
                             horiz_columns, vert_capture_full, vert_capture_write,
                             horiz_capture_write, horiz_capture_busy};

  // ---------------------------------------------------------------------------
  // Norm prefetch timing
  // ---------------------------------------------------------------------------
  localparam int Chunks = (GroupRows / 2) / (NormChunkWidth / NormPairWidth);
  localparam int ChunkWidth = (Chunks > 1) ? $clog2(Chunks) : 1;

  logic                  unused_reading;
  logic [ChunkWidth-1:0] unused_read_chunk;
  logic                  unused_arrived;
  logic [ChunkWidth-1:0] unused_arrived_chunk;

  dgv_np_prefetch #(
      .Chunks(Chunks)
  ) u_prefetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .plan_valid   (plan_valid),
      .plan_prefetch(plan_zig.prefetch),
      .launch       (launch),
      .sample       (sample),
      .reading      (unused_reading),
      .read_chunk   (unused_read_chunk),
      .arrived      (unused_arrived),
      .arrived_chunk(unused_arrived_chunk),
      .ready        (prefetch_ready)
  );

  // ---------------------------------------------------------------------------
  // Control word of the chains (stage 2)
  // ---------------------------------------------------------------------------
  logic [RecipWidth-1:0] recip;

  dgv_recip_rom u_recip_rom (
      .disp_range(tile_const.disp_range),
      .recip     (recip)
  );

  always_comb begin
    control                        = '0;
    control.beat                   = beat_s2;
    control.zig                    = group_zig(zig_s2);
    control.tile.parity            = tile_const.parity;
    control.tile.rows              = tile_const.rows;
    control.tile.side              = tile_const.side;
    control.tile.disp_range        = tile_const.disp_range;
    control.tile.slope             = tile_const.slope;
    control.tile.trunc             = tile_const.trunc;
    control.tile.recip             = recip;
    control.plan_valid             = plan_valid;
    control.plan_prefetch          = plan_zig.prefetch;
    control.plan_diag              = plan_zig.diag;
    control.launch                 = launch;
    control.tile.overlap           = tile_const.overlap;
    control.tile.seeded            = tile_const.seeded;
    control.tile.y0_odd            = tile_const.y0[0];
    control.tile.top               = (tile_const.y0 == '0);

    control.cost.write             = cost_write;
    control.cost.row               = cost_row;
    control.cost.ring              = cost_ring;
    control.cost.fetch_a           = fetch_a;
    control.cost.fetch_b           = fetch_b;
    control.cost.fetch_addr        = fetch_addr;
    control.cost.col_half          = zig_cost.col_half;

    control.record.import_write    = import_write;
    control.record.import_norm     = import_norm;
    control.record.import_side     = bnd.vert_side;
    control.record.import_row      = bnd.vert_pos;
    control.record.import_lane     = import_lane;
    control.record.write_west      = export_write_west;
    control.record.write_east      = export_write_east;
    control.record.write_addr      = record_write_addr;
    control.record.capture_beat    = capture_beat;
    control.record.capture_row_bit = capture_row_bit;
    control.record.norm_sends      = norm_sends;
    control.record.norm_row_bit    = norm_row_bit;
    control.record.read_next       = record_read_next;
    control.record.read_addr_next  = record_read_addr;
    control.record.drain_grant     = vert_drain_grant;
    control.record.drain_side      = vert_drain_side;
    control.record.drain_row       = vert_drain_row;
    control.record.drain_beat      = drain_beat;

    control.term.valid             = term_valid;
    control.term.column            = term_column;
    control.term.left_odd          = term_left_odd;
  end

  // ---------------------------------------------------------------------------
  // Beat and zigzag of the returning results
  // ---------------------------------------------------------------------------
  // The records take the groups' write-back and norms with copies of the
  // write-back beat and zigzag delayed by the round trip

  dgv_np_delay #(
      .Width     ($bits(np_beat_t)),
      .Depth     (RoundTrip),
      .ResetWidth(1)
  ) u_late_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_write),
      .tap  (late_line)
  );

  always_ff @(posedge clk) begin
    if (late_line[RoundTrip-1].valid && late_line[RoundTrip-1].first) begin
      zig_late <= zig_write;
    end
  end

  assign beat_late = late_line[RoundTrip];


  // The beliefs of a zigzag return a round trip after its first beat
  logic [RoundTrip:1] first_line;

  dgv_np_delay #(
      .Depth     (RoundTrip),
      .ResetWidth(1)
  ) u_first_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_out.valid && beat_out.first),
      .tap  (first_line)
  );

  always_ff @(posedge clk) begin
    if (first_line[RoundTrip]) begin
      belief_info <= info;
    end
  end

  // The lanes give a belief two cycles after the beat is presented, and it
  // returns a round trip later. The fields are formed here as the lanes form
  // them, and the direction is that of the zigzag's first beat.
  localparam int BeliefTrip = RoundTrip + PeBeliefLatency;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [DispIdxWidth-1:0] d;
  } belief_beat_t;

  belief_beat_t                belief_next;
  belief_beat_t [BeliefTrip:1] belief_line;
  logic                        descending_q;
  logic         [ RoundTrip:1] descending_line;

  always_comb begin
    belief_next.valid = beat_out.valid && !beat_out.second;
    belief_next.first = beat_out.valid && beat_out.first;
    belief_next.last  = beat_out.valid && !beat_out.second
        && (index_out == DispIdxWidth'(tile_const.disp_range - 1'b1));
    belief_next.d = beat_out.d;
  end

  dgv_np_delay #(
      .Width     ($bits(belief_beat_t)),
      .Depth     (BeliefTrip),
      .ResetWidth(3)
  ) u_belief_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (belief_next),
      .tap  (belief_line)
  );

  always_ff @(posedge clk) begin
    if (beat_out.valid && beat_out.first) begin
      descending_q <= beat_out.descending;
    end
  end

  dgv_np_delay #(
      .Depth(RoundTrip)
  ) u_descending_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (descending_q),
      .tap  (descending_line)
  );

  // A drain word leaves a group's exit one cycle after the beat that shares
  // its exit cycle has been presented, so the drain waits while that beat
  // gives beliefs
  assign belief_exit       = belief_line[1].valid;

  assign belief_valid      = belief_line[BeliefTrip].valid;
  assign belief_first      = belief_line[BeliefTrip].first;
  assign belief_last       = belief_line[BeliefTrip].last;
  assign belief_d          = belief_line[BeliefTrip].d;
  assign belief_descending = descending_line[RoundTrip];

  // ---------------------------------------------------------------------------
  // Reset and idle bits of the groups
  // ---------------------------------------------------------------------------
  // A group leaves reset ChainHops cycles after the core, and its first idle
  // bit from after its reset returns ChainHops + 1 cycles later. Until then the
  // returning flags are stale, so the store takes no command and is not idle.
  localparam int ResetTrip = 2 * ChainHops + 1;

  logic [ResetTrip:1] reset_line;

  dgv_np_delay #(
      .Depth     (ResetTrip),
      .ResetWidth(1)
  ) u_reset_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (1'b1),
      .tap  (reset_line)
  );

  assign groups_ready = reset_line[ResetTrip];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_idle <= 1'b1;
    end else begin
      groups_idle <= &group_idle;
    end
  end

  logic unused_ports;

  assign unused_ports = ^{tile.cmd, tile.desc, cost_in.level, cost_in.col, cost_in.col_count,
                          cost_in.last, beat_s4, zig_s4, beat_out, zig_out, zig_cost, capture_diag};

endmodule
