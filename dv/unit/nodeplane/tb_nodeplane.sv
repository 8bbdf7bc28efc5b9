// =============================================================================
// tb_nodeplane.sv
// Unit testbench of the node-plane store
// =============================================================================

/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_nodeplane;
  import dgv_pkg::*;
  import tb_nodeplane_pkg::*;

  localparam int WatchdogCycles = 4_000_000;
  localparam int DrainCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n;

  dgv_tile_if tile_if ();
  dgv_cost_if #(.Columns(2)) cost_if ();
  dgv_pe_if pe_if ();
  dgv_bnd_if bnd_if ();
  dgv_belief_if belief_if ();

  tile_t current;
  bit    checking;
  bit    stop_costs;
  int    stall_percent;
  int    iterations;
  int    disp_range;
  string scenario;
  int    tiles_run;
  int    export_stall;
  int    export_hold;
  int    done_hold;
  bit    trace_exports;
  int    held_flush_tile;
  int    promote_west_tile;
  int    promote_west_takes;
  int    held_flush_beats;
  bit    ready_held;

  // ---------------------------------------------------------------------------
  // Design, behavioural PE
  // ---------------------------------------------------------------------------
  // The build replaces the groups' PEs with a stand-in that takes its
  // results from pe_if, and pe_if gathers the lanes of every group. The
  // groups see each beat ChainHops + 1 cycles after the core, so the zigzag
  // fields that stay in the core are delayed to match.
  localparam int ChainHops = dgv_np_pkg::DefaultChainHops;
  localparam int Lag = ChainHops + 1;

  dgv_np_array #(
      .ChainHops(ChainHops)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile_if),
      .cost_in(cost_if),
      .bnd    (bnd_if),
      .belief (belief_if)
  );

  node_info_t info_line[Lag];

  always @(posedge clk) begin
    info_line[0] <= u_dut.u_core.info;
    for (int k = 1; k < Lag; k++) begin
      info_line[k] <= info_line[k-1];
    end
  end

  assign pe_if.valid      = u_dut.g_group[0].u_group.u_lanes.valid;
  assign pe_if.first      = u_dut.g_group[0].u_group.u_lanes.first;
  assign pe_if.last       = u_dut.g_group[0].u_group.u_lanes.last;
  assign pe_if.second     = u_dut.g_group[0].u_group.u_lanes.second;
  assign pe_if.descending = u_dut.g_group[0].u_group.u_lanes.descending;
  assign pe_if.d          = u_dut.g_group[0].u_group.u_lanes.d;
  assign pe_if.disp_range = u_dut.g_group[0].u_group.u_lanes.disp_range;
  assign pe_if.slope      = u_dut.g_group[0].u_group.u_lanes.slope;
  assign pe_if.trunc      = u_dut.g_group[0].u_group.u_lanes.trunc;
  assign pe_if.info       = info_line[Lag-1];

  for (genvar g = 0; g < dgv_np_pkg::NumGroups; g++) begin : g_lanes
    localparam int First = g * dgv_np_pkg::GroupRows;

    assign pe_if.lane_valid[First+:dgv_np_pkg::GroupRows] = u_dut.g_group[g].u_group.u_lanes.lane_valid;
    assign pe_if.edge_zero[First+:dgv_np_pkg::GroupRows]  = u_dut.g_group[g].u_group.u_lanes.edge_zero;
    assign pe_if.cost[First+:dgv_np_pkg::GroupRows] = u_dut.g_group[g].u_group.u_lanes.cost;
    assign pe_if.msg[First+:dgv_np_pkg::GroupRows] = u_dut.g_group[g].u_group.u_lanes.msg;
    assign pe_if.norm[First+:dgv_np_pkg::GroupRows] = u_dut.g_group[g].u_group.u_lanes.norm;
  end

  // Selection credits come back as soon as a zigzag with final nodes is
  // presented, so the store never waits for them here
  always @(posedge clk) begin
    belief_if.credit <= rst_n && pe_if.valid && pe_if.first && (pe_if.info.final_node != '0);
  end

  logic unused_beliefs;

  assign unused_beliefs = ^{belief_if.valid, belief_if.first, belief_if.last, belief_if.descending,
                            belief_if.d, belief_if.belief, belief_if.info};

  // Import record ports
  tb_nodeplane_import_if #(.PosWidth(RowWidth)) vert_import (.clk(clk));
  tb_nodeplane_import_if #(.PosWidth(XWidth)) horiz_import (.clk(clk));

  assign bnd_if.vert_valid  = vert_import.valid;
  assign bnd_if.vert_side   = vert_import.side;
  assign bnd_if.vert_pos    = vert_import.pos;
  assign bnd_if.vert_beat   = vert_import.beat;
  assign bnd_if.vert_data   = vert_import.data;
  assign vert_import.ready  = bnd_if.vert_ready;
  assign vert_import.stop   = stop_costs;
  assign bnd_if.horiz_valid = horiz_import.valid;
  assign bnd_if.horiz_side  = horiz_import.side;
  assign bnd_if.horiz_pos   = horiz_import.pos;
  assign bnd_if.horiz_beat  = horiz_import.beat;
  assign bnd_if.horiz_data  = horiz_import.data;
  assign horiz_import.ready = bnd_if.horiz_ready;
  assign horiz_import.stop  = stop_costs;

  initial begin
    bnd_if.seed_valid = 1'b0;
    bnd_if.seed_col   = '0;
    bnd_if.seed_data  = '0;
  end

  logic unused_boundary;

  assign unused_boundary = bnd_if.seed_ready;

  tb_nodeplane_pe u_pe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pe      (pe_if),
      .tile    (current),
      .checking(checking)
  );

  // The clock takes its start value in the declaration. Set by an initial
  // block, a random start of one gave a falling edge at time 0 and an extra
  // draw of the stimulus.
  initial begin
    forever #1.25ns clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Cost source: column pairs in order, each row's disparity groups in turn
  // ---------------------------------------------------------------------------
  task automatic send_costs(tile_t t);
    for (int k = 0; k < (t.cols + 1) / 2; k++) begin
      for (int row = 0; row < t.rows; row++) begin
        for (int base = 0; base < t.disp_range; base += CostLanes) begin
          while ($urandom_range(
              99
          ) < stall_percent) begin
            @(negedge clk);
          end
          if (stop_costs) begin
            return;
          end
          cost_if.valid = 1'b1;
          cost_if.level = LevelWidth'(t.level);
          cost_if.row = (RowWidth + 1)'(row);
          cost_if.col = XWidth'(t.x0 + 2 * k);
          cost_if.col_count = (t.cols - 2 * k >= 2) ? 2'd2 : 2'd1;
          cost_if.d_base = DispIdxWidth'(base);
          cost_if.last      = (2 * k + 2 >= t.cols) && (row == t.rows - 1)
              && (base + CostLanes >= t.disp_range);
          for (int c = 0; c < 2; c++) begin
            for (int lane = 0; lane < CostLanes; lane++) begin
              if (2 * k + c < t.cols && base + lane < t.disp_range) begin
                cost_if.cost[c][lane] =
                    CostWidth'(cost_of(t.level, t.x0 + 2 * k + c, t.y0 + row, base + lane));
              end else begin
                cost_if.cost[c][lane] = CostWidth'($urandom);
              end
            end
          end
          do begin
            @(posedge clk);
          end while (!cost_if.ready && !stop_costs);
          @(negedge clk);
          cost_if.valid = 1'b0;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Import records of the SideImport sides, in each stream's tile order
  // ---------------------------------------------------------------------------
  // The last west beat of tile promote_west_tile waits for the cycle in which
  // the tile before it ends and the tile is promoted, so that the store takes
  // it in that cycle
  task automatic wait_promote(tile_t t);
    for (int waited = 0; !u_dut.u_core.u_seq.promote; waited++) begin
      if (stop_costs) begin
        return;
      end
      if (waited >= DrainCycles) begin
        fail($sformatf(
             "tile %0d: no promotion within %0d cycles of its last west beat", t.id, DrainCycles));
        stop_costs = 1;
        return;
      end
      @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.u_core.u_seq.promote && u_dut.u_core.vert_take_next
        && u_dut.u_core.u_vimp.take_last) begin
      promote_west_takes++;
    end
  end

  task automatic send_record(bit horizontal, tile_t t, int edge_index, int pos, bit at_promote = 0);
    int x;
    int y;
    receiver(t, edge_index, pos, x, y);
    for (int beat = 0; beat < record_beats(t.disp_range); beat++) begin
      logic [AxiDataWidth-1:0] data;
      while ($urandom_range(
          99
      ) < stall_percent) begin
        @(negedge clk);
      end
      if (at_promote && beat == record_beats(t.disp_range) - 1) begin
        wait_promote(t);
      end
      if (stop_costs) begin
        return;
      end
      for (int lane = 0; lane < 8; lane++) begin
        int index;
        index = 8 * beat + lane;
        data[16*lane+:16] = (index <= t.disp_range) ?
            import_value(x, y, edge_index, index, t.disp_range) : 16'($urandom);
      end
      if (horizontal) horiz_import.send(edge_index == 2, pos, beat, data);
      else vert_import.send(edge_index == 1, pos, beat, data);
    end
  endtask

  // West records, then east, each in row order
  task automatic stream_vertical(tile_t group[$]);
    foreach (group[i]) begin
      for (int k = 0; k < 2; k++) begin
        int edge_index;
        edge_index = (k == 0) ? 3 : 1;
        if (side_e'(group[i].side[edge_index]) != SideImport) begin
          continue;
        end
        for (int pos = 0; pos < group[i].rows; pos++) begin
          send_record(0, group[i], edge_index, pos,
                      (group[i].id == promote_west_tile) && (k == 0) && (pos == group[i].rows - 1));
          if (stop_costs) begin
            return;
          end
        end
      end
    end
  endtask

  // North and south records of each column in turn
  task automatic stream_horizontal(tile_t group[$]);
    foreach (group[i]) begin
      for (int pos = 0; pos < group[i].cols; pos++) begin
        for (int edge_index = 0; edge_index <= 2; edge_index += 2) begin
          if (side_e'(group[i].side[edge_index]) != SideImport) begin
            continue;
          end
          send_record(1, group[i], edge_index, pos);
          if (stop_costs) begin
            return;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Export records: every beat against the sender's tags, in command order
  // ---------------------------------------------------------------------------
  tile_t exporting      [       $];
  int    export_count   [NumEdges];
  int    export_beats;
  int    tiles_exported;
  int    ready_low;
  int    hold_left;

  function automatic bit tile_exports(tile_t t);
    for (int j = 0; j < NumEdges; j++) begin
      if (side_exports(t.out_kind, t.side[j])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int export_total(tile_t t, int edge_index);
    return side_exports(t.out_kind, t.side[edge_index]) ?
        side_length(t, edge_index) * record_beats(t.disp_range) : 0;
  endfunction

  function automatic bit exports_complete(tile_t t);
    for (int j = 0; j < NumEdges; j++) begin
      if (export_count[j] < export_total(t, j)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic check_export_beat();
    tile_t t;
    int    j;
    int    beats;
    int    count;
    int    pos;
    int    beat;
    j = int'(bnd_if.exp_side);
    if (trace_exports) begin
      $display("export: cycle %0d side %0d position %0d beat %0d last %b", now_cycle, j,
               bnd_if.exp_pos, bnd_if.exp_beat, bnd_if.exp_last);
    end
    if (exporting.size() == 0) begin
      fail($sformatf("cycle %0d: export beat on side %0d with no exporting tile", now_cycle, j));
      return;
    end
    t     = exporting[0];
    beats = record_beats(t.disp_range);
    count = export_count[j];
    if (count >= export_total(t, j)) begin
      fail($sformatf(
           "cycle %0d: tile %0d side %0d: export beat %0d of %0d",
           now_cycle,
           t.id,
           j,
           count,
           export_total(
               t, j
           )
           ));
      return;
    end
    pos  = count / beats;
    beat = count % beats;
    if (int'(bnd_if.exp_pos) != pos || int'(bnd_if.exp_beat) != beat
        || bnd_if.exp_last !== (count == export_total(
            t, j
        ) - 1)) begin
      fail($sformatf(
           "cycle %0d: tile %0d side %0d: position %0d beat %0d last %b, expected %0d %0d",
           now_cycle,
           t.id,
           j,
           bnd_if.exp_pos,
           bnd_if.exp_beat,
           bnd_if.exp_last,
           pos,
           beat
           ));
    end
    for (int lane = 0; lane < 8; lane++) begin
      logic [MsgWidth-1:0] expected;
      expected = export_value(t, j, pos, 8 * beat + lane);
      if (bnd_if.exp_data[16*lane+:16] !== expected) begin
        fail($sformatf(
             "cycle %0d: tile %0d side %0d position %0d value %0d: %h, expected %h",
             now_cycle,
             t.id,
             j,
             pos,
             8 * beat + lane,
             bnd_if.exp_data[16*lane+:16],
             expected
             ));
        break;
      end
    end
    export_count[j]++;
    export_beats++;
    if (exports_complete(t)) begin
      void'(exporting.pop_front());
      export_count = '{default: 0};
      tiles_exported++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && bnd_if.exp_valid && bnd_if.exp_ready && !tile_if.flush) begin
      check_export_beat();
    end
  end

  // Ready drops at random, with a rare hold of up to export_hold cycles
  always @(negedge clk) begin
    if (ready_held) begin
      bnd_if.exp_ready = 1'b0;
    end else if (hold_left > 0) begin
      hold_left--;
      bnd_if.exp_ready = 1'b0;
    end else if (export_hold > 0 && $urandom_range(3999) == 0) begin
      hold_left        = $urandom_range(export_hold);
      bnd_if.exp_ready = 1'b0;
    end else if (export_stall > 0) begin
      bnd_if.exp_ready = ($urandom_range(99) >= export_stall);
    end else begin
      bnd_if.exp_ready = 1'b1;
    end
    ready_low += !bnd_if.exp_ready;
  end

  // ---------------------------------------------------------------------------
  // Tile command, completion and the sweep's update counts
  // ---------------------------------------------------------------------------
  task automatic command(tile_t t);
    tile_if.cmd              = '0;
    tile_if.cmd.level        = LevelWidth'(t.level);
    tile_if.cmd.x0           = XWidth'(t.x0);
    tile_if.cmd.y0           = YWidth'(t.y0);
    tile_if.cmd.cols         = XWidth'(t.cols);
    tile_if.cmd.rows         = (RowWidth + 1)'(t.rows);
    tile_if.cmd.core_x0      = XWidth'(t.core_x0);
    tile_if.cmd.core_x1      = XWidth'(t.core_x1);
    tile_if.cmd.core_y0      = YWidth'(t.core_y0);
    tile_if.cmd.core_y1      = YWidth'(t.core_y1);
    tile_if.cmd.level_width  = XWidth'(t.level_width);
    tile_if.cmd.level_height = YWidth'(t.level_height);
    tile_if.cmd.side         = t.side;
    tile_if.cmd.outer_iter   = OuterWidth'(t.outer_iter);
    tile_if.cmd.out_kind     = t.out_kind;
    tile_if.desc             = '0;
    tile_if.desc.disp_range  = DispCntWidth'(t.disp_range);
    tile_if.desc.iterations  = IterWidth'(t.iterations);
    tile_if.desc.slope       = SlopeWidth'(t.slope);
    tile_if.desc.trunc       = TruncWidth'(t.trunc);
    tile_if.desc.overlap     = OverlapWidth'(overlap);
    tile_if.desc.algorithm   = (t.side != '0) ? AlgoTile : AlgoBlock;
    tile_if.cmd_valid        = 1'b1;
    do begin
      @(posedge clk);
    end while (!tile_if.cmd_ready);
    if (tile_exports(t)) begin
      exporting.push_back(t);
    end
    @(negedge clk);
    tile_if.cmd_valid = 1'b0;
  endtask

  // Counts of the sweep just completed, from the PE's view
  task automatic check_tile(tile_t t);
    int expected_total;
    if (int'(tile_if.updates) != update_total) begin
      fail($sformatf("tile %0d: updates %0d, the PE saw %0d", t.id, tile_if.updates, update_total));
    end
    expected_total = t.cols * t.rows * t.iterations / 2;
    if (update_total != expected_total) begin
      fail($sformatf("tile %0d: %0d updates, expected %0d", t.id, update_total, expected_total));
    end
    for (int x = t.x0; x < t.x0 + t.cols; x++) begin
      for (int y = t.y0; y < t.y0 + t.rows; y++) begin
        int key;
        key = node_key(x, y);
        if (!updates.exists(key) || updates[key] != t.iterations / 2) begin
          fail($sformatf(
               "tile %0d: node (%0d, %0d) updated %0d times",
               t.id,
               x,
               y,
               updates.exists(
                   key
               ) ? updates[key] : 0
               ));
        end
      end
    end
  endtask

  function automatic string period_summary(int disp);
    int low;
    int high;
    int steady;
    int count  [int];
    int best;
    low  = 1 << 30;
    high = 0;
    foreach (intervals[i]) begin
      low = (intervals[i] < low) ? intervals[i] : low;
      high = (intervals[i] > high) ? intervals[i] : high;
      count[intervals[i]] = count.exists(intervals[i]) ? count[intervals[i]] + 1 : 1;
    end
    best   = 0;
    steady = 0;
    foreach (count[value]) begin
      if (count[value] > best) begin
        best   = count[value];
        steady = value;
      end
    end
    return $sformatf(
        "%0d cycles (2L + %0d) in %0d of %0d zigzags, range %0d to %0d",
        steady,
        steady - 2 * disp,
        best,
        intervals.size(),
        low,
        high
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Groups of tiles, commanded back to back; a tile with flush_after ends its
  // group with a flush that drops every tile still in the store
  // ---------------------------------------------------------------------------
  bit flush_started;
  int flush_cycle;
  int done_cycle;

  localparam int HeldBeforeFlush = 6;

  // Ready goes low once the tile has had held_flush_beats export beats taken
  // and offers the next one, so that the flush meets a beat not yet taken
  task automatic hold_export_beat(tile_t t);
    int first_beat;
    int waited;
    first_beat = export_beats;
    waited     = 0;
    while (!(export_beats - first_beat >= held_flush_beats && bnd_if.exp_valid)) begin
      if (waited++ >= t.flush_after) begin
        fail($sformatf(
             "tile %0d: no export beat offered after %0d beats within %0d cycles",
             t.id,
             held_flush_beats,
             t.flush_after
             ));
        return;
      end
      @(negedge clk);
    end
    ready_held       = 1;
    bnd_if.exp_ready = 1'b0;
    repeat (HeldBeforeFlush) @(negedge clk);
    if (!bnd_if.exp_valid) begin
      fail($sformatf("tile %0d: export beat withdrawn before the flush", t.id));
      return;
    end
    $display("tile %0d: flush with side %0d position %0d beat %0d held, %0d beats taken", t.id,
             bnd_if.exp_side, bnd_if.exp_pos, bnd_if.exp_beat, export_beats - first_beat);
  endtask

  task automatic issue_commands(tile_t group[$]);
    foreach (group[i]) begin
      repeat ($urandom_range(4)) @(negedge clk);
      command(group[i]);
      if (group[i].flush_after > 0) begin
        int command_cycle;
        command_cycle = now_cycle;
        if (group[i].id == held_flush_tile) begin
          hold_export_beat(group[i]);
        end else begin
          repeat (group[i].flush_after) @(negedge clk);
        end
        flush_cycle   = now_cycle;
        flush_started = 1;
        checking      = 0;
        stop_costs    = 1;
        tile_if.flush = 1'b1;
        exporting.delete();
        export_count = '{default: 0};
        while (!tile_if.idle) begin
          if (tile_if.done) begin
            fail("done pulse during a flush");
          end
          @(negedge clk);
        end
        repeat (3) @(negedge clk);
        tile_if.flush = 1'b0;
        ready_held    = 0;
        $display("tile %0d flushed %0d cycles after its command", group[i].id,
                 flush_cycle - command_cycle);
        return;
      end
    end
  endtask

  task automatic stream_costs(tile_t group[$]);
    foreach (group[i]) begin
      send_costs(group[i]);
      if (stop_costs) begin
        return;
      end
    end
  endtask

  task automatic collect(tile_t group[$]);
    foreach (group[i]) begin
      bit done;
      current      = group[i];
      update_total = 0;
      updates.delete();
      intervals.delete();
      step_intervals.delete();
      do begin
        done = tile_if.done;
        if (!done && !flush_started) begin
          @(negedge clk);
        end
      end while (!done && !flush_started);
      if (!done) begin
        return;
      end
      check_tile(group[i]);
      tiles_run++;

      // A hold from the done on keeps this tile's last records in the store
      // while the next tile reaches its final levels
      if (done_hold > 0 && tile_exports(group[i])) begin
        hold_left = (hold_left > done_hold) ? hold_left : done_hold;
      end
      $display("tile %0d: level %0d at (%0d, %0d), %0d x %0d, T %0d, L %0d, %0d updates, %s%s",
               group[i].id, group[i].level, group[i].x0, group[i].y0, group[i].cols, group[i].rows,
               group[i].iterations, group[i].disp_range, update_total, (i > 0) ? $sformatf
               ("first beat %0d cycles after the previous done, ", tile_first_cycle - done_cycle)
               : "", $sformatf("period %s", period_summary(group[i].disp_range)));
      done_cycle = now_cycle;
      @(negedge clk);
    end
  endtask

  task automatic run_group(tile_t group[$]);
    flush_started = 0;
    checking      = 1;
    stop_costs    = 0;
    fork
      issue_commands(group);
      stream_costs(group);
      stream_vertical(group);
      stream_horizontal(group);
      collect(group);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  function automatic tile_t make_tile(int id, int level, int x0, int y0, int cols, int rows);
    tile_t t;
    t.id           = id;
    t.level        = level;
    t.x0           = x0;
    t.y0           = y0;
    t.cols         = cols;
    t.rows         = rows;
    t.core_x0      = x0 + ((cols > 4) ? 2 : 0);
    t.core_x1      = x0 + cols - 1 - ((cols > 6) ? 1 : 0);
    t.core_y0      = y0 + ((rows > 4) ? 1 : 0);
    t.core_y1      = y0 + rows - 1 - ((rows > 8) ? 3 : 0);
    t.out_kind     = out_kind_e'(2'(id % 4));
    t.disp_range   = disp_range;
    t.iterations   = iterations;
    t.slope        = 13 + id;
    t.trunc        = 900 + id;
    t.flush_after  = 0;
    t.side         = '0;
    t.level_width  = x0 + cols;
    t.level_height = y0 + rows;
    t.outer_iter   = 1;
    return t;
  endfunction

  // A tile of a tile-based job: every side with a neighbour takes the initial
  // message at the first outer iteration and imports at later ones, and
  // exports unless the tile writes outputs
  function automatic tile_t make_exchange_tile(int id, int level, int x0, int y0, int cols,
                                               int rows, int level_width, int level_height,
                                               side_e source, out_kind_e out_kind);
    tile_t t;
    t              = make_tile(id, level, x0, y0, cols, rows);
    t.level_width  = level_width;
    t.level_height = level_height;
    t.side[0]      = (y0 > 0) ? source : SideZero;
    t.side[1]      = (x0 + cols < level_width) ? source : SideZero;
    t.side[2]      = (y0 + rows < level_height) ? source : SideZero;
    t.side[3]      = (x0 > 0) ? source : SideZero;
    t.outer_iter   = (source == SideImport) ? 2 : 1;
    t.out_kind     = out_kind;
    t.core_x0      = x0 + ((x0 > 0) ? overlap / 2 : 0);
    t.core_x1      = x0 + cols - 1 - ((x0 + cols < level_width) ? overlap / 2 : 0);
    t.core_y0      = y0 + ((y0 > 0) ? overlap / 2 : 0);
    t.core_y1      = y0 + rows - 1 - ((y0 + rows < level_height) ? overlap / 2 : 0);
    return t;
  endfunction

  // A tile with an east or south neighbour spans a whole tile, TW(l) columns
  // (even, 16 or more) or H(l) rows, and the overlap stays below half of
  // both and below the extent of a last tile
  function automatic bit tile_legal(tile_t t);
    bit width_ok;
    bit height_ok;
    if (side_e'(t.side[1]) != SideZero) begin
      width_ok = (t.cols % 2 == 0) && (t.cols >= MinTileWidth) && (2 * overlap < t.cols);
    end else begin
      width_ok = (t.cols > overlap);
    end
    if (side_e'(t.side[2]) != SideZero) begin
      height_ok = (t.rows == TileHeight[t.level]);
    end else begin
      height_ok = (t.rows > overlap);
    end
    return width_ok && height_ok && (2 * overlap < TileHeight[t.level]);
  endfunction

  tile_t tiles  [$];
  tile_t groups [$][$];
  int    expected_tiles;

  task automatic build_scenario();
    int    id;
    tile_t group [$];
    id                = 0;
    promote_west_tile = -1;
    if (scenario == "period") begin
      tiles.push_back(make_tile(id++, 0, 0, 0, 2 * iterations + 24, 64));
    end else if (scenario == "flush") begin
      tile_t t;
      t = make_tile(id++, 0, 0, 0, 20, 64);
      t.flush_after = 2000;
      tiles.push_back(t);
      tiles.push_back(make_tile(id++, 0, 2, 0, 11, 64));
      t = make_tile(id++, 1, 5, 3, 9, 21);
      t.flush_after = 150;
      tiles.push_back(t);
      tiles.push_back(make_tile(id++, 1, 5, 3, 9, 21));
      tiles.push_back(make_tile(id++, 0, 30, 7, 2 * iterations + 3, 64));
    end else if (scenario == "export") begin
      tile_t candidates[$];
      int    width;
      width = 2 * iterations + 8;
      candidates.push_back(make_exchange_tile(
                           id++, 0, 96, 64, width, 64, 320, 256, SideInit, OutNone));
      candidates.push_back(make_exchange_tile(id++, 0, 0, 0, 24, 64, 320, 256, SideImport, OutNone
                           ));
      candidates.push_back(make_exchange_tile(
                           id++, 0, 200, 192, 120, 37, 320, 229, SideInit, OutNone));
      candidates.push_back(make_exchange_tile(id++, 0, 40, 0, 34, 64, 320, 256, SideImport, OutNone
                           ));
      candidates.push_back(make_exchange_tile(id++, 0, 317, 64, 3, 64, 320, 256, SideInit, OutNone
                           ));
      candidates.push_back(make_exchange_tile(id++, 0, 64, 64, 20, 64, 320, 256, SideImport, OutMaps
                           ));
      candidates.push_back(make_exchange_tile(id++, 1, 8, 12, 16, 64, 160, 128, SideImport, OutNone
                           ));
      candidates.push_back(make_exchange_tile(id++, 1, 150, 64, 10, 64, 160, 128, SideInit, OutNone
                           ));
      candidates.push_back(make_exchange_tile(id++, 2, 30, 32, 16, 32, 80, 80, SideImport, OutNone
                           ));
      candidates.push_back(make_exchange_tile(id++, 2, 0, 32, 200, 32, 200, 96, SideInit, OutNone));
      candidates.push_back(
          make_exchange_tile(
          id++, 3, 0, 16, iterations + 3, 11, iterations + 3, 27, SideImport, OutNone));
      candidates.push_back(make_exchange_tile(id++, 3, 0, 0, 6, 16, 6, 40, SideInit, OutNone));
      candidates.push_back(make_exchange_tile(id++, 4, 8, 8, 16, 8, 40, 24, SideImport, OutNone));
      candidates.push_back(make_exchange_tile(id++, 2, 16, 0, 16, 32, 80, 64, SideImport, OutRaw));
      candidates.push_back(make_exchange_tile(id++, 0, 160, 64, 2, 64, 162, 256, SideImport, OutNone
                           ));

      // Flushes ahead of the run: one in the sweep of a tile that imports,
      // one late enough to find a short tile done with records still unsent.
      // With +flush_held the second flush instead meets an export beat held
      // after the given number of beats, waiting at most flush_after cycles.
      if ($test$plusargs("flush_export")) begin
        tile_t t;
        t             = candidates[1];
        t.id          = id++;
        t.flush_after = 3000;
        tiles.push_back(t);
        t             = candidates[11];
        t.id          = id++;
        t.flush_after = 30000;
        if ($value$plusargs("flush_held=%d", held_flush_beats)) begin
          held_flush_tile = t.id;
        end
        tiles.push_back(t);
      end

      foreach (candidates[i]) begin
        if (tile_legal(candidates[i])) begin
          tiles.push_back(candidates[i]);
        end
      end
    end else if (scenario == "promote_west") begin
      // Three tiles of a 100x183 frame at TW = 48 and OV = 4 that import at
      // the second outer iteration. The last west beat of the second tile is
      // taken in the cycle in which the first tile ends, and the third tile's
      // west records follow its east records.
      tiles.push_back(make_exchange_tile(id++, 0, 88, 0, 12, 64, 100, 183, SideImport, OutNone));
      promote_west_tile = id;
      tiles.push_back(make_exchange_tile(id++, 0, 44, 60, 48, 64, 100, 183, SideImport, OutNone));
      tiles.push_back(make_exchange_tile(id++, 0, 44, 120, 48, 63, 100, 183, SideImport, OutNone));
      foreach (tiles[i]) begin
        if (!tile_legal(tiles[i])) begin
          fail($sformatf("tile %0d is not legal at OV = %0d", tiles[i].id, overlap));
        end
      end
    end else if (scenario == "stream") begin
      // Many short tiles of few rows back to back, so that the next tile's
      // pairs complete around every change of tile
      for (int i = 0; i < 40; i++) begin
        int level;
        level = $urandom_range(4);
        tiles.push_back(make_tile(
                        id++,
                        level,
                        $urandom_range(
                            200
                        ),
                        $urandom_range(
                            200
                        ),
                        $urandom_range(
                            1, 12
                        ),
                        $urandom_range(
                            1, (level == 4) ? 8 : 6)
                        ));
      end
    end else begin
      tiles.push_back(make_tile(id++, 0, 0, 0, 2 * iterations + 7, 64));
      tiles.push_back(make_tile(id++, 0, 64, 64, iterations - 1, 64));
      tiles.push_back(make_tile(id++, 1, 7, 13, 9, 37));
      tiles.push_back(make_tile(id++, 0, 5, 0, 1, 64));
      tiles.push_back(make_tile(id++, 0, 10, 3, 17, 1));
      tiles.push_back(make_tile(id++, 1, 3, 8, 1, 1));
      tiles.push_back(make_tile(id++, 2, 3, 2, 12, 32));
      tiles.push_back(make_tile(id++, 3, 6, 1, 6, 16));
      tiles.push_back(make_tile(id++, 4, 1, 1, 5, 8));
      tiles.push_back(make_tile(id++, 2, 20, 9, 2, 2));
      tiles.push_back(make_tile(id++, 0, 33, 0, 2, 63));
      tiles.push_back(make_tile(id++, 3, 0, 0, iterations + 3, 11));
    end

    // Tiles run back to back; a flush closes its group, and every tile of a
    // group without one must complete
    expected_tiles = 0;
    foreach (tiles[i]) begin
      group.push_back(tiles[i]);
      if (tiles[i].flush_after > 0) begin
        groups.push_back(group);
        group.delete();
      end else if (i == tiles.size() - 1) begin
        expected_tiles += group.size();
        groups.push_back(group);
        group.delete();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Idle bit of one group held low
  // ---------------------------------------------------------------------------
  // With +idle_hold the idle bit of group HeldGroup is forced low where it
  // reaches the core, once the store has been busy for HoldSettle cycles, and
  // released when the sequencer has waited on it for idle_hold cycles in its
  // wait or flush state with the drain count run out. The core ANDs the idle
  // bits of all groups, so the store must neither report done nor return to
  // idle while the bit is held.
  localparam int HeldGroup = 5;
  localparam int HoldSettle = 2 * Lag + 2;
  localparam logic [dgv_np_pkg::NumGroups-1:0] HeldMask = 1 << HeldGroup;

  // The force takes the whole vector, because a bit of a variable cannot be
  // forced alone
  logic [dgv_np_pkg::NumGroups-1:0] returned_idle;

  for (genvar g = 0; g < dgv_np_pkg::NumGroups; g++) begin : g_returned_idle
    assign returned_idle[g] = u_dut.flags_back[g].idle;
  end

  int idle_hold;
  bit idle_held;
  int idle_held_cycle;
  int idle_holds;
  int idle_holds_ended;

  function automatic bit store_draining();
    return (u_dut.u_core.u_seq.state.name() == "StateWait"
            || u_dut.u_core.u_seq.state.name() == "StateFlush")
        && (u_dut.u_core.u_seq.drain == '0);
  endfunction

  initial begin
    int busy;
    int waited;
    int since;
    if (!$value$plusargs("idle_hold=%d", idle_hold)) begin
      idle_hold = 0;
    end
    idle_held = 0;
    if (idle_hold > 0) begin
      busy = 0;
      forever begin
        @(negedge clk);
        busy = (rst_n && !tile_if.idle) ? busy + 1 : 0;
        if (busy < HoldSettle) begin
          continue;
        end

        force u_dut.group_idle = returned_idle & ~HeldMask;
        idle_held       = 1;
        idle_held_cycle = now_cycle;
        waited          = 0;
        while (waited < idle_hold && rst_n) begin
          @(negedge clk);
          waited = store_draining() ? waited + 1 : 0;
        end
        release u_dut.group_idle;
        idle_held = 0;
        idle_holds++;

        // The held end follows once the released bit has come back
        since = 0;
        while (store_draining() && since <= HoldSettle) begin
          @(negedge clk);
          since++;
        end
        if (!store_draining()) begin
          idle_holds_ended++;
        end
        busy = 0;
      end
    end
  end

  always @(negedge clk) begin
    if (idle_held && rst_n && now_cycle >= idle_held_cycle + HoldSettle) begin
      if (tile_if.done) begin
        fail($sformatf(
             "cycle %0d: done while group %0d holds its idle bit low", now_cycle, HeldGroup));
      end
      if (tile_if.idle) begin
        fail($sformatf(
             "cycle %0d: store idle while group %0d holds its idle bit low", now_cycle, HeldGroup));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "mixed";
    end
    if (!$value$plusargs("iterations=%d", iterations)) begin
      iterations = 8;
    end
    if (!$value$plusargs("disp=%d", disp_range)) begin
      disp_range = 64;
    end
    if (!$value$plusargs("stall=%d", stall_percent)) begin
      stall_percent = 0;
    end
    if (!$value$plusargs("overlap=%d", overlap)) begin
      overlap = 0;
    end
    if (!$value$plusargs("exp_stall=%d", export_stall)) begin
      export_stall = 0;
    end
    if (!$value$plusargs("exp_hold=%d", export_hold)) begin
      export_hold = 0;
    end
    if (!$value$plusargs("done_hold=%d", done_hold)) begin
      done_hold = 0;
    end
    trace_exports     = $test$plusargs("trace_exports");
    held_flush_tile   = -1;
    ready_held        = 0;

    rst_n             = 1'b0;
    tile_if.cmd_valid = 1'b0;
    tile_if.flush     = 1'b0;
    tile_if.cmd       = '0;
    tile_if.desc      = '0;
    cost_if.valid     = 1'b0;
    cost_if.cost      = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    build_scenario();
    foreach (groups[g]) begin
      run_group(groups[g]);
    end

    // Within a front no zigzag waits for costs, so every interval there is the
    // store's own period; across fronts the window fill can wait for the cost
    // channel
    if (scenario == "period") begin
      int limit;
      int waits;
      limit = 2 * disp_range + 6;
      foreach (step_intervals[i]) begin
        if (step_intervals[i] > limit) begin
          fail($sformatf("zigzag period %0d above 2L + 6 = %0d", step_intervals[i], limit));
        end
      end
      waits = 0;
      foreach (intervals[i]) begin
        waits += (intervals[i] > limit);
      end
      $display(
          "period: %0d intervals within a front, all at most %0d; %0d of %0d intervals waited for costs",
          step_intervals.size(), limit, waits, intervals.size());
      if (step_intervals.size() < 10) begin
        fail("too few zigzags to measure the period");
      end
    end

    // The last exports may still wait for ready after the last done
    for (int cycle = 0; cycle < DrainCycles && exporting.size() != 0; cycle++) begin
      @(negedge clk);
    end
    foreach (exporting[i]) begin
      fail($sformatf(
           "tile %0d: exports incomplete, %0d, %0d, %0d and %0d beats of sides 0 to 3",
           exporting[i].id,
           (i == 0) ? export_count[0] : 0,
           (i == 0) ? export_count[1] : 0,
           (i == 0) ? export_count[2] : 0,
           (i == 0) ? export_count[3] : 0
           ));
    end
    $display("exports: %0d beats of %0d tiles, ready low in %0d cycles", export_beats,
             tiles_exported, ready_low);

    $display("macros: %0d message, %0d cost, %0d norm, %0d other", message_macros, cost_macros,
             norm_macros, other_macros);
    if (promote_west_tile >= 0) begin
      $display("west records completed in a promotion cycle: %0d", promote_west_takes);
      if (promote_west_takes == 0) begin
        fail("no west record of a next tile completed in a promotion cycle");
      end
    end
    if (idle_hold > 0) begin
      $display("idle holds: %0d of group %0d, %0d ended by the release", idle_holds, HeldGroup,
               idle_holds_ended);
      if (idle_holds_ended == 0) begin
        fail("no tile end or flush waited on the held idle bit");
      end
    end
    repeat (20) @(negedge clk);
    if (errors != 0 || tiles_run < expected_tiles) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog, WatchdogCycles unless +watchdog gives a count
  initial begin
    int watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = WatchdogCycles;
    end
    repeat (watchdog_cycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", watchdog_cycles);
  end

endmodule
