// =============================================================================
// dgv_np_array_checker.sv
// Store checks across the core and its lane groups
// =============================================================================

// The groups run every beat Lag cycles after the core, so the store checker
// takes the core's signals through a line of Lag registers and every group
// signal as it is. The checks of this module see both in their own time.
module dgv_np_array_checker
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows      = NumPe,
    parameter int ChainHops = DefaultChainHops,
    parameter int Groups    = Rows / GroupRows
) (
    input logic clk,
    input logic rst_n,

    // Tile and cost ports
    input logic                                                       cmd_valid,
    input logic                                                       cmd_ready,
    input tile_cmd_t                                                  cmd,
    input job_desc_t                                                  desc,
    input logic                                                       done,
    input logic                                                       flush,
    input logic                                                       idle,
    input logic                                                       cost_valid,
    input logic                                                       cost_ready,
    input logic      [      RowWidth:0]                               cost_row,
    input logic      [      XWidth-1:0]                               cost_col,
    input logic      [DispIdxWidth-1:0]                               cost_d_base,
    input logic      [             1:0][CostLanes-1:0][CostWidth-1:0] cost_data,

    // Boundary streams
    input logic                     vert_valid,
    input logic                     vert_ready,
    input logic                     vert_side,
    input logic  [    RowWidth-1:0] vert_pos,
    input logic  [BndBeatWidth-1:0] vert_beat,
    input logic                     horiz_valid,
    input logic                     horiz_ready,
    input logic                     horiz_side,
    input logic  [      XWidth-1:0] horiz_pos,
    input logic  [BndBeatWidth-1:0] horiz_beat,
    input logic                     seed_ready,
    input logic                     exp_valid,
    input logic                     exp_ready,
    input edge_e                    exp_side,
    input logic  [      XWidth-1:0] exp_pos,
    input logic  [BndBeatWidth-1:0] exp_beat,
    input logic  [AxiDataWidth-1:0] exp_data,
    input logic                     exp_last,

    // Results returning from the groups, and the beliefs' beat and zigzag fields
    input logic       [      Groups-1:0] result_norm_valid,
    input logic                          belief_valid,
    input logic                          belief_first,
    input logic                          belief_last,
    input logic                          belief_descending,
    input logic       [DispIdxWidth-1:0] belief_d,
    input node_info_t                    belief_info
);

  localparam int Lag = ChainHops + 1;

  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Core signals in group time
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                     rst_n;
    logic                                     cmd_valid;
    logic                                     cmd_ready;
    tile_cmd_t                                cmd;
    job_desc_t                                desc;
    logic                                     done;
    logic                                     flush;
    logic                                     idle;
    logic                                     cost_valid;
    logic                                     cost_ready;
    logic [RowWidth:0]                        cost_row;
    logic [XWidth-1:0]                        cost_col;
    logic [DispIdxWidth-1:0]                  cost_d_base;
    logic [1:0][CostLanes-1:0][CostWidth-1:0] cost_data;
    node_info_t                               info;
    logic                                     vert_valid;
    logic                                     vert_ready;
    logic                                     vert_side;
    logic [RowWidth-1:0]                      vert_pos;
    logic [BndBeatWidth-1:0]                  vert_beat;
    logic                                     horiz_valid;
    logic                                     horiz_ready;
    logic                                     horiz_side;
    logic [XWidth-1:0]                        horiz_pos;
    logic [BndBeatWidth-1:0]                  horiz_beat;
    logic                                     exp_valid;
    logic                                     exp_ready;
    edge_e                                    exp_side;
    logic [XWidth-1:0]                        exp_pos;
    logic [BndBeatWidth-1:0]                  exp_beat;
    logic [AxiDataWidth-1:0]                  exp_data;
    logic                                     exp_last;
    logic                                     vert_take_next;
    logic                                     west_dead;
    logic [1:0]                               vert_loaded;
    logic [1:0]                               vert_capture_full;
    logic [1:0]                               vert_capture_write;
    logic [1:0]                               horiz_capture_write;
    logic [1:0]                               horiz_capture_busy;
  } core_t;

  core_t now;
  core_t line[Lag];
  core_t lagged;

  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    now.rst_n               = rst_n;
    now.cmd_valid           = cmd_valid;
    now.cmd_ready           = cmd_ready;
    now.cmd                 = cmd;
    now.desc                = desc;
    now.done                = done;
    now.flush               = flush;
    now.idle                = idle;
    now.cost_valid          = cost_valid;
    now.cost_ready          = cost_ready;
    now.cost_row            = cost_row;
    now.cost_col            = cost_col;
    now.cost_d_base         = cost_d_base;
    now.cost_data           = cost_data;
    now.info                = u_core.info;
    now.vert_valid          = vert_valid;
    now.vert_ready          = vert_ready;
    now.vert_side           = vert_side;
    now.vert_pos            = vert_pos;
    now.vert_beat           = vert_beat;
    now.horiz_valid         = horiz_valid;
    now.horiz_ready         = horiz_ready;
    now.horiz_side          = horiz_side;
    now.horiz_pos           = horiz_pos;
    now.horiz_beat          = horiz_beat;
    now.exp_valid           = exp_valid && started;
    now.exp_ready           = exp_ready;
    now.exp_side            = exp_side;
    now.exp_pos             = exp_pos;
    now.exp_beat            = exp_beat;
    now.exp_data            = exp_data;
    now.exp_last            = exp_last;
    now.vert_take_next      = u_core.vert_take_next;
    now.west_dead           = u_core.west_dead;
    now.vert_loaded         = u_core.vert_loaded;
    now.vert_capture_full   = u_core.vert_capture_full;
    now.vert_capture_write  = u_core.vert_capture_write;
    now.horiz_capture_write = u_core.horiz_capture_write;
    now.horiz_capture_busy  = u_core.horiz_capture_busy;
  end

  // The line starts in reset. The export valid of the first sample is its
  // power-up value, which no reset has cleared yet, so it enters the line low.

  initial begin
    for (int k = 0; k < Lag; k++) begin
      line[k] = '0;
    end
  end

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(posedge clk) begin
    line[0] <= now;
    for (int k = 1; k < Lag; k++) begin
      line[k] <= line[k-1];
    end
  end

  assign lagged = line[Lag-1];

  // ---------------------------------------------------------------------------
  // Group signals: the PE port of every lane and the banks
  // ---------------------------------------------------------------------------
  logic     [  Rows-1:0]                           lane_valid;
  logic     [  Rows-1:0]                           out_lane_valid;
  logic     [2*Rows-1:0]                           bank_write_en;
  logic     [2*Rows-1:0][        MsgAddrWidth-1:0] bank_write_addr;
  logic     [2*Rows-1:0][            NumEdges-1:0] bank_write_mask;
  logic     [2*Rows-1:0]                           bank_read_en;
  logic     [2*Rows-1:0][        MsgAddrWidth-1:0] bank_read_addr;
  logic     [Rows/2-1:0]                           cost_write_en;
  logic     [Rows/2-1:0][$clog2(CostRamDepth)-1:0] cost_write_addr;
  np_beat_t [Groups-1:0]                           group_beat_s4;
  np_beat_t [Groups-1:0]                           group_beat_write;
  logic     [Groups-1:0][       PositionCount-1:0] group_parity_s4;
  logic     [Groups-1:0]                           group_busy;
  logic     [Groups-1:0]                           group_drain_exit;
  logic     [Groups-1:0]                           group_belief_valid;

  for (genvar g = 0; g < Groups; g++) begin : g_probe
    localparam int First = g * GroupRows;

    assign lane_valid[First+:GroupRows]          = g_group[g].u_group.u_lanes.lane_valid;
    assign out_lane_valid[First+:GroupRows]      = g_group[g].u_group.u_lanes.out_lane_valid;
    assign bank_write_en[2*First+:2*GroupRows]   = g_group[g].u_group.u_msgmem.bank_write_en;
    assign bank_write_addr[2*First+:2*GroupRows] = g_group[g].u_group.u_msgmem.bank_write_addr;
    assign bank_write_mask[2*First+:2*GroupRows] = g_group[g].u_group.u_msgmem.bank_write_mask;
    assign bank_read_en[2*First+:2*GroupRows]    = g_group[g].u_group.u_msgmem.bank_read_en;
    assign bank_read_addr[2*First+:2*GroupRows]  = g_group[g].u_group.u_msgmem.bank_read_addr;
    assign cost_write_en[First/2+:GroupRows/2]   = g_group[g].u_group.u_cost.ram_write_en;
    assign cost_write_addr[First/2+:GroupRows/2] = g_group[g].u_group.u_cost.ram_write_addr;
    assign group_beat_s4[g]                      = g_group[g].u_group.beat_s4;
    assign group_beat_write[g]                   = g_group[g].u_group.beat_write;
    assign group_parity_s4[g]                    = g_group[g].u_group.zig_s4.pos_parity;
    assign group_busy[g]                         = !g_group[g].u_group.idle;
    assign group_drain_exit[g]                   = g_group[g].u_group.drain_exit;
    assign group_belief_valid[g]                 = g_group[g].u_group.u_lanes.belief_valid;
  end

  // Group 0 enters reset one cycle after the core and ChainHops cycles before
  // the lagged core reset shows it. The checks that read group 0's beats or
  // banks stop with the earlier of the two, and the rules on lagged core
  // signals alone take the lagged core reset, which lines up with them.
  logic store_rst_n;

  assign store_rst_n = lagged.rst_n && g_group[0].group_rst_n;

  dgv_nodeplane_checker #(
      .Rows(Rows)
  ) u_checker (
      .clk                (clk),
      .rst_n              (store_rst_n),
      .core_rst_n         (lagged.rst_n),
      .cmd_valid          (lagged.cmd_valid),
      .cmd_ready          (lagged.cmd_ready),
      .cmd                (lagged.cmd),
      .desc               (lagged.desc),
      .done               (lagged.done),
      .flush              (lagged.flush),
      .idle               (lagged.idle),
      .cost_valid         (lagged.cost_valid),
      .cost_ready         (lagged.cost_ready),
      .cost_row           (lagged.cost_row),
      .cost_col           (lagged.cost_col),
      .cost_d_base        (lagged.cost_d_base),
      .cost_data          (lagged.cost_data),
      .valid              (g_group[0].u_group.u_lanes.valid),
      .first              (g_group[0].u_group.u_lanes.first),
      .last               (g_group[0].u_group.u_lanes.last),
      .second             (g_group[0].u_group.u_lanes.second),
      .d                  (g_group[0].u_group.u_lanes.d),
      .lane_valid         (lane_valid),
      .info               (lagged.info),
      .out_valid          (g_group[0].u_group.u_lanes.out_valid),
      .out_second         (g_group[0].u_group.u_lanes.out_second),
      .out_d              (g_group[0].u_group.u_lanes.out_d),
      .out_lane_valid     (out_lane_valid),
      .norm_valid         (g_group[0].u_group.u_lanes.norm_valid),
      .bank_write_en      (bank_write_en),
      .bank_write_addr    (bank_write_addr),
      .bank_write_mask    (bank_write_mask),
      .bank_read_en       (bank_read_en),
      .bank_read_addr     (bank_read_addr),
      .cost_write_en      (cost_write_en),
      .cost_write_addr    (cost_write_addr),
      .vert_valid         (lagged.vert_valid),
      .vert_ready         (lagged.vert_ready),
      .vert_side          (lagged.vert_side),
      .vert_pos           (lagged.vert_pos),
      .vert_beat          (lagged.vert_beat),
      .horiz_valid        (lagged.horiz_valid),
      .horiz_ready        (lagged.horiz_ready),
      .horiz_side         (lagged.horiz_side),
      .horiz_pos          (lagged.horiz_pos),
      .horiz_beat         (lagged.horiz_beat),
      .exp_valid          (lagged.exp_valid),
      .exp_ready          (lagged.exp_ready),
      .exp_side           (lagged.exp_side),
      .exp_pos            (lagged.exp_pos),
      .exp_beat           (lagged.exp_beat),
      .exp_data           (lagged.exp_data),
      .exp_last           (lagged.exp_last),
      .vert_take_next     (lagged.vert_take_next),
      .west_dead          (lagged.west_dead),
      .vert_loaded        (lagged.vert_loaded),
      .vert_capture_full  (lagged.vert_capture_full),
      .vert_capture_write (lagged.vert_capture_write),
      .horiz_capture_write(lagged.horiz_capture_write),
      .horiz_capture_busy (lagged.horiz_capture_busy)
  );

  // ---------------------------------------------------------------------------
  // Lane groups
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk);
  endclocking

  // The groups leave reset ChainHops cycles after the core and run stale beats
  // until then, so the checks start once the core reports them ready
  default disable iff (!rst_n || !u_core.groups_ready);

  // No port takes a transfer, and the store is not idle, while a group is in
  // reset. Cost words taken in a flush are dropped in the core.
  logic [Groups-1:0] group_in_reset;

  for (genvar g = 0; g < Groups; g++) begin : g_reset
    assign group_in_reset[g] = !g_group[g].group_rst_n;
  end

  a_reset_closed :
  assert property (disable iff (!rst_n) (group_in_reset != '0)
                   |-> !idle && !cmd_ready && !vert_ready && !horiz_ready && !seed_ready
                       && (!cost_ready || u_core.flushing))
  else $error("a store port was open or the store idle while a group was in reset");

  // The ports between groups are unregistered, so both ends must hold the
  // same beat at stage 4 (bank outputs) and at the write-back (PE outputs)
  for (genvar g = 1; g < Groups; g++) begin : g_edge
    a_edge_beat :
    assert property ((group_beat_s4[g].valid == group_beat_s4[g-1].valid)
                     && (group_beat_write[g].valid == group_beat_write[g-1].valid)
                     && (!group_beat_s4[g].valid || ((group_beat_s4[g] == group_beat_s4[g-1])
                         && (group_parity_s4[g] == group_parity_s4[g-1])))
                     && (!group_beat_write[g].valid || (group_beat_write[g] == group_beat_write[g-1])))
    else $error("groups %0d and %0d hold different beats at their shared edge", g - 1, g);
  end

  a_idle_results :
  assert property (idle |-> (result_norm_valid == '0) && !belief_valid)
  else $error("a group result reached the core while the store was idle");

  // The drain word and the beliefs share the exit bus of every group
  for (genvar g = 0; g < Groups; g++) begin : g_exit
    a_exit_shared :
    assert property (!(group_drain_exit[g] && group_belief_valid[g]))
    else $error("group %0d has a drain word and a belief for the same exit cycle", g);
  end

  // The core forms the beliefs' beat fields from its own beat. They must
  // equal the fields of the lanes, taken through the exit register and the
  // return chain.
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic                    descending;
    logic [DispIdxWidth-1:0] d;
  } lane_belief_t;

  lane_belief_t lane_belief;
  lane_belief_t lane_line        [Lag];
  lane_belief_t lane_returned;
  logic         lanes_believe;
  logic         descending_known;

  always_comb begin
    lane_belief.valid      = g_group[0].u_group.u_lanes.belief_valid;
    lane_belief.first      = g_group[0].u_group.u_lanes.belief_first;
    lane_belief.last       = g_group[0].u_group.u_lanes.belief_last;
    lane_belief.descending = g_group[0].u_group.u_lanes.belief_descending;
    lane_belief.d          = g_group[0].u_group.u_lanes.belief_d;
  end

  initial begin
    for (int k = 0; k < Lag; k++) begin
      lane_line[k] = '0;
    end
  end

  always @(posedge clk) begin
    lane_line[0] <= lane_belief;
    for (int k = 1; k < Lag; k++) begin
      lane_line[k] <= lane_line[k-1];
    end
  end

  assign lane_returned = lane_line[Lag-1];

  // The testbench of the store alone puts lanes without beliefs in place of
  // the PEs, so the fields are compared once the lanes have given a belief.
  // The direction is a register that no reset clears, known from the first
  // returned first beat on.
  //
  // Both trackers stay clear until groups_ready. Group 0 clears its lanes'
  // valid bits last at the edge ChainHops - 1 cycles after the core leaves
  // reset and the lane line adds ChainHops + 1 registers, so before the edge
  // 2 * ChainHops cycles after the core's reset, where groups_ready rises, the
  // line may still return lane state from before the group's reset, while no
  // belief is lost because the store takes no command until then.
  always @(posedge clk) begin
    if (!rst_n || !u_core.groups_ready) begin
      lanes_believe    <= 1'b0;
      descending_known <= 1'b0;
    end else begin
      if (lane_returned.valid) begin
        lanes_believe <= 1'b1;
      end
      if (lane_returned.valid && lane_returned.first) begin
        descending_known <= 1'b1;
      end
    end
  end

  a_belief_flags :
  assert property ((lanes_believe || lane_returned.valid)
                   |-> (belief_valid == lane_returned.valid) && (belief_first == lane_returned.first)
                       && (belief_last == lane_returned.last))
  else $error("the core's belief flags differ from those of the lanes");

  a_belief_d :
  assert property (lane_returned.valid |-> (belief_d == lane_returned.d))
  else $error("the core's belief d differs from that of the lanes");

  a_belief_descending :
  assert property ((descending_known || (lane_returned.valid && lane_returned.first))
                   |-> (belief_descending == lane_returned.descending))
  else $error("the core's belief direction differs from that of the lanes");

  a_idle_groups :
  assert property (idle |-> group_busy == '0)
  else $error("a group was busy while the store was idle");

  // ---------------------------------------------------------------------------
  // Zigzag fields of the beliefs
  // ---------------------------------------------------------------------------
  // The fields belong to the zigzag, so every belief beat carries those of
  // the zigzag's first beat
  node_info_t zigzag_info;
  logic       zigzag_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zigzag_open <= 1'b0;
    end else if (belief_valid && belief_first) begin
      zigzag_open <= !belief_last;
    end else if (belief_valid && belief_last) begin
      zigzag_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (belief_valid && belief_first) begin
      zigzag_info <= belief_info;
    end
  end

  a_belief_info_held :
  assert property (belief_valid && !belief_first && zigzag_open |-> belief_info == zigzag_info)
  else $error("belief zigzag fields changed within a zigzag");

  // ---------------------------------------------------------------------------
  // Norm sources of the west and east lane edges
  // ---------------------------------------------------------------------------
  // A lane edge that takes its norm from the capture register or the ring must
  // take it from a zigzag whose node in that lane had the same edge inside the
  // tile, because the norm of an edge that leaves the tile is undefined. Each
  // record holds, per lane and side, whether that zigzag's node was in the
  // tile with a neighbour on that side. The records follow the group's own
  // capture, ring writes and prefetch reads, and reset clears them.
  localparam int RingDiags = 2 ** DiagWidth;
  localparam int RingChunks = GroupRows / 2 / (NormChunkWidth / NormPairWidth);
  localparam int ChunkRows = GroupRows / RingChunks;

  typedef logic [GroupRows-1:0][1:0] across_t;

  function automatic across_t zig_across(input np_group_zig_t zig, input np_group_tile_t tile);
    for (int r = 0; r < GroupRows; r++) begin
      logic odd;
      odd = r[0] ^ tile.parity;
      zig_across[r][SideWest] = zig.col_ok[odd] && zig.west_in[odd];
      zig_across[r][SideEast] = zig.col_ok[odd] && zig.east_in[odd];
    end
  endfunction

  for (genvar g = 0; g < Groups; g++) begin : g_norm_source
    across_t                                  pending;
    across_t                                  held;
    across_t                                  fetched;
    across_t [RingChunks-1:0]                 prefetched;
    across_t [ RingDiags-1:0][RingChunks-1:0] ring;
    logic                                     source_ok;

    always_ff @(posedge clk) begin
      if (!g_group[g].group_rst_n) begin
        pending    <= '0;
        held       <= '0;
        fetched    <= '0;
        prefetched <= '0;
        ring       <= '0;
      end else begin
        if (g_group[g].u_group.beat_out.valid && g_group[g].u_group.beat_out.last) begin
          pending <= zig_across(g_group[g].u_group.zig_out, g_group[g].u_group.tile);
        end
        if (g_group[g].u_group.norm_valid) begin
          held <= pending;
        end
        if (g_group[g].u_group.u_norm.writing) begin
          ring[g_group[g].u_group.u_norm.write_diag][g_group[g].u_group.u_norm.write_chunk] <= held;
        end
        if (g_group[g].u_group.u_norm.reading) begin
          fetched <= ring[g_group[g].u_group.u_norm.plan_diag][g_group[g].u_group.u_norm.read_chunk];
        end
        if (g_group[g].u_group.u_norm.arrived) begin
          prefetched[g_group[g].u_group.u_norm.arrived_chunk] <= fetched;
        end
      end
    end

    // East edges read the capture, west edges the capture after the zigzag
    // that wrote their ring entry, else the prefetched entry
    always_comb begin
      np_group_zig_t  zig;
      np_group_tile_t tile;
      zig       = g_group[g].u_group.zig_out;
      tile      = g_group[g].u_group.tile;
      source_ok = 1'b1;
      for (int r = 0; r < GroupRows; r++) begin
        logic odd;
        logic reads;
        odd = r[0] ^ tile.parity;
        reads = zig.col_ok[odd] && !zig.first_level
            && ((RowWidth + 1)'(int'(g_group[g].u_group.first_row) + r) < tile.rows);
        if (reads && zig.east_in[odd] && !held[r][SideWest]) begin
          source_ok = 1'b0;
        end
        if (reads && zig.west_in[odd]
            && !(zig.norm_bypass ? held[r][SideEast] : prefetched[r/ChunkRows][r][SideEast])) begin
          source_ok = 1'b0;
        end
      end
    end

    a_norm_source :
    assert property (g_group[g].u_group.beat_out.valid && g_group[g].u_group.beat_out.first
                     |-> source_ok)
    else $error("group %0d: a lane edge takes the norm of a node without that edge in the tile", g);
  end

  // ---------------------------------------------------------------------------
  // West and east record control
  // ---------------------------------------------------------------------------
  // Every group captures each second-pass write-back beat. A record beat is
  // written at the end of each group of eight values in the pass direction,
  // west at once and east a cycle later, and only on a side that does not
  // carry zero, as are the sender norms. The tile constants that these rules
  // read must hold while the group works.
  for (genvar g = 0; g < Groups; g++) begin : g_record_control
    np_beat_t                                            beat;
    np_group_tile_t                                      tile;
    np_record_control_t                                  record;
    logic                                                group_end;
    logic                                                end_q;
    logic               [DispIdxWidth-1:RecordLaneWidth] end_beat;
    logic                                                control_ok;

    assign beat = g_group[g].u_group.beat_write;
    assign tile = g_group[g].u_group.tile;
    assign record = g_group[g].u_group.record;
    assign group_end = beat.valid && beat.second
        && (beat.descending ? (beat.d[RecordLaneWidth-1:0] == '0)
            : ((beat.d[RecordLaneWidth-1:0] == '1) || (DispCntWidth'(beat.d) == tile.disp_range - 1'b1)));

    always_ff @(posedge clk) begin
      end_q    <= group_end;
      end_beat <= beat.d[DispIdxWidth-1:RecordLaneWidth];
    end

    always_comb begin
      control_ok = (record.capture_beat == (beat.valid && beat.second));
      if (record.write_west && !(group_end && (tile.side[EdgeWest] != SideZero)
          && (record.write_addr[ValueBeatWidth-1:0] == beat.d[DispIdxWidth-1:RecordLaneWidth]))) begin
        control_ok = 1'b0;
      end
      if (record.write_east && !(end_q && (tile.side[EdgeEast] != SideZero)
          && (record.write_addr[ValueBeatWidth-1:0] == end_beat))) begin
        control_ok = 1'b0;
      end
      if (g_group[g].u_group.norm_valid
          && ((record.norm_sends[SideWest] && (tile.side[EdgeWest] == SideZero))
              || (record.norm_sends[SideEast] && (tile.side[EdgeEast] == SideZero)))) begin
        control_ok = 1'b0;
      end
    end

    // The tile constants change only while the group is idle and no beat
    // reaches it
    np_group_tile_t tile_in_q;
    logic           tile_free;

    always_ff @(posedge clk) begin
      tile_in_q <= g_group[g].u_group.control.tile;
    end

    assign tile_free = g_group[g].u_group.idle && !g_group[g].u_group.control.beat.valid
        && !g_group[g].u_group.beat_s2.valid;

    a_tile_held :
    assert property (!tile_free |-> (g_group[g].u_group.control.tile == tile_in_q))
    else $error("group %0d: tile constants changed while the group was busy", g);

    a_record_control :
    assert property (control_ok)
    else $error("group %0d: a record capture, write or sender norm off its beat or side", g);
  end

  // ---------------------------------------------------------------------------
  // Seed window bounds
  // ---------------------------------------------------------------------------
  // The seed writer compares against a last parent registered a cycle after the
  // tile and a window end kept beside the base. Both must give the same answer
  // as the tile and the base whenever the writer could open.
  localparam int SeedWindowDepth = 32;

  logic              seed_open;
  logic [  XWidth:0] seed_expected;
  logic [XWidth-1:0] seed_last_parent;

  assign seed_open = !u_core.u_seed.flushing && u_core.u_seed.tile_active && !u_core.u_seed.load
      && u_core.u_seed.tile.seeded && !u_core.u_seed.busy && !u_core.u_seed.write_en;
  assign seed_expected = u_core.u_seed.expected;
  assign seed_last_parent = u_core.u_seed.last_parent;

  a_seed_last_parent :
  assert property (disable iff (!rst_n) seed_open
                   |-> ((seed_expected <= (XWidth + 1)'(u_core.u_seed.last_parent_q))
                        == (seed_expected <= (XWidth + 1)'(seed_last_parent))))
  else $error("the seed writer opened on a stale last parent");

  a_seed_window_end :
  assert property (disable iff (!rst_n)
                   u_core.u_seed.window_end == u_core.u_seed.base + (XWidth + 1)'(SeedWindowDepth))
  else $error("the seed window end does not follow the window base");

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dgv_np_array dgv_np_array_checker #(
    .Rows     (Rows),
    .ChainHops(ChainHops)
) u_array_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_valid        (tile.cmd_valid),
    .cmd_ready        (tile.cmd_ready),
    .cmd              (tile.cmd),
    .desc             (tile.desc),
    .done             (tile.done),
    .flush            (tile.flush),
    .idle             (tile.idle),
    .cost_valid       (cost_in.valid),
    .cost_ready       (cost_in.ready),
    .cost_row         (cost_in.row),
    .cost_col         (cost_in.col),
    .cost_d_base      (cost_in.d_base),
    .cost_data        (cost_in.cost),
    .vert_valid       (bnd.vert_valid),
    .vert_ready       (bnd.vert_ready),
    .vert_side        (bnd.vert_side),
    .vert_pos         (bnd.vert_pos),
    .vert_beat        (bnd.vert_beat),
    .horiz_valid      (bnd.horiz_valid),
    .horiz_ready      (bnd.horiz_ready),
    .horiz_side       (bnd.horiz_side),
    .horiz_pos        (bnd.horiz_pos),
    .horiz_beat       (bnd.horiz_beat),
    .seed_ready       (bnd.seed_ready),
    .exp_valid        (bnd.exp_valid),
    .exp_ready        (bnd.exp_ready),
    .exp_side         (bnd.exp_side),
    .exp_pos          (bnd.exp_pos),
    .exp_beat         (bnd.exp_beat),
    .exp_data         (bnd.exp_data),
    .exp_last         (bnd.exp_last),
    .result_norm_valid(flags_result_norm_valid),
    .belief_valid     (belief.valid),
    .belief_first     (belief.first),
    .belief_last      (belief.last),
    .belief_descending(belief.descending),
    .belief_d         (belief.d),
    .belief_info      (belief.info)
);
