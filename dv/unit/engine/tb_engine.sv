// =============================================================================
// tb_engine.sv  Engine datapath testbench: node-plane store, PEs, selection
// =============================================================================

// The testbench plays the scheduler and the cost channel of one engine and
// the write DMA of its selection unit. Every node update seen between the
// store and the PEs is checked against the reference model on its own inputs,
// every input against the messages that the neighbours last sent, and each
// tile's final beliefs, messages and written maps against the model's sweep.
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
module tb_engine;
  import dgv_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void dgv_dpi_scene(
    input int seed,
    input int kind,
    input int width,
    input int height,
    input int max_disp
  );
  import "DPI-C" function void dgv_dpi_tile(
    input int regs[128],
    input int level,
    input int x0,
    input int y0,
    input int cols,
    input int rows,
    input int side_mask
  );
  import "DPI-C" function int dgv_dpi_tile_belief(
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function int dgv_dpi_tile_msg(
    input int x,
    input int y,
    input int edge_index,
    input int d
  );
  import "DPI-C" function int dgv_dpi_tile_norm(
    input int x,
    input int y,
    input int edge_index
  );
  import "DPI-C" function int dgv_dpi_cost(
    input int level,
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function void dgv_dpi_node_update(
    input int disp_range,
    input int slope,
    input int trunc,
    input int descending,
    input int cost[128],
    input int msg[512],
    input int norm[4],
    input int zero_mask,
    output int out_msg[512],
    output int out_norm[4],
    output int total[128]
  );
  import "DPI-C" function void dgv_dpi_run(
    input int regs[128],
    input int double_mode
  );
  import "DPI-C" function void dgv_dpi_trace_select(
    input int level,
    input int outer_iter,
    input int tile_col,
    input int tile_row
  );
  import "DPI-C" function int dgv_dpi_trace_found();
  import "DPI-C" function int dgv_dpi_trace_tile(input int field);
  import "DPI-C" function int dgv_dpi_trace_import(
    input int side,
    input int pos,
    input int index
  );
  import "DPI-C" function int dgv_dpi_trace_export(
    input int side,
    input int pos,
    input int index
  );
  import "DPI-C" function int dgv_dpi_trace_belief(
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function int dgv_dpi_trace_seed(
    input int px,
    input int py
  );
  import "DPI-C" function void dgv_dpi_select(
    input int disp_range,
    input int conf_scale,
    input int x_full,
    input int belief[128],
    output int disp,
    output int conf,
    output int seed
  );

  localparam int ModelDisp = 128;
  localparam int MaxErrorsShown = 30;
  localparam longint DispBase = 'h1_0000;
  localparam longint ConfBase = 'h8_0000;
  localparam longint ScratchBase = 'h10_0000;

  // Register hops between the store's core and its lane groups
`ifdef DGV_TB_CHAIN_HOPS
  localparam int ChainHops = `DGV_TB_CHAIN_HOPS;
`else
  localparam int ChainHops = 2;
`endif

  // Scene size and map stride, changed by the cases with wide tiles
  int     SceneWidth = 256;
  int     SceneHeight = 128;
  longint MapStride = 512;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n;
  int     cycle;
  int     watchdog_cycles;

  // The clock takes its start value in the declaration. Set by an initial
  // block, a random start of one gave a falling edge at time 0 and an extra
  // draw of the stimulus.
  initial begin
    forever #1.25ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;


  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  dgv_tile_if tile_store ();
  dgv_tile_if tile_select ();
  dgv_cost_if #(.Columns(2)) cost_bus ();
  dgv_pe_if pe ();
  dgv_belief_if belief_bus ();
  dgv_wr_if map_wr ();
  dgv_bnd_if bnd_if ();

  // The scoreboard watches the PE port of every lane, which the groups hold.
  // The groups see each beat ChainHops + 1 cycles after the core, so the
  // zigzag fields that stay in the core are delayed to match.
  localparam int Lag = ChainHops + 1;

  dgv_np_array #(
      .ChainHops(ChainHops)
  ) u_np_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .tile   (tile_store),
      .cost_in(cost_bus),
      .bnd    (bnd_if),
      .belief (belief_bus)
  );

  node_info_t info_line[Lag];

  always @(posedge clk) begin
    info_line[0] <= u_np_array.u_core.info;
    for (int k = 1; k < Lag; k++) begin
      info_line[k] <= info_line[k-1];
    end
  end

  assign pe.valid      = u_np_array.g_group[0].u_group.u_lanes.valid;
  assign pe.first      = u_np_array.g_group[0].u_group.u_lanes.first;
  assign pe.last       = u_np_array.g_group[0].u_group.u_lanes.last;
  assign pe.second     = u_np_array.g_group[0].u_group.u_lanes.second;
  assign pe.descending = u_np_array.g_group[0].u_group.u_lanes.descending;
  assign pe.d          = u_np_array.g_group[0].u_group.u_lanes.d;
  assign pe.disp_range = u_np_array.g_group[0].u_group.u_lanes.disp_range;
  assign pe.slope      = u_np_array.g_group[0].u_group.u_lanes.slope;
  assign pe.trunc      = u_np_array.g_group[0].u_group.u_lanes.trunc;
  assign pe.info       = info_line[Lag-1];
  assign pe.out_valid  = u_np_array.g_group[0].u_group.u_lanes.out_valid;
  assign pe.out_second = u_np_array.g_group[0].u_group.u_lanes.out_second;
  assign pe.out_d      = u_np_array.g_group[0].u_group.u_lanes.out_d;
  assign pe.norm_valid = u_np_array.g_group[0].u_group.u_lanes.norm_valid;

  logic unused_pe;

  assign unused_pe = pe.last;

  for (genvar g = 0; g < dgv_np_pkg::NumGroups; g++) begin : g_lanes
    localparam int First = g * dgv_np_pkg::GroupRows;
    localparam int Count = dgv_np_pkg::GroupRows;

    assign pe.lane_valid[First+:Count]     = u_np_array.g_group[g].u_group.u_lanes.lane_valid;
    assign pe.edge_zero[First+:Count]      = u_np_array.g_group[g].u_group.u_lanes.edge_zero;
    assign pe.cost[First+:Count]           = u_np_array.g_group[g].u_group.u_lanes.cost;
    assign pe.msg[First+:Count]            = u_np_array.g_group[g].u_group.u_lanes.msg;
    assign pe.norm[First+:Count]           = u_np_array.g_group[g].u_group.u_lanes.norm;
    assign pe.out_lane_valid[First+:Count] = u_np_array.g_group[g].u_group.u_lanes.out_lane_valid;
    assign pe.out_msg[First+:Count]        = u_np_array.g_group[g].u_group.u_lanes.out_msg;
    assign pe.out_norm[First+:Count]       = u_np_array.g_group[g].u_group.u_lanes.out_norm;
  end

  initial begin
    bnd_if.vert_valid  = 1'b0;
    bnd_if.vert_side   = 1'b0;
    bnd_if.vert_pos    = '0;
    bnd_if.vert_beat   = '0;
    bnd_if.vert_data   = '0;
    bnd_if.horiz_valid = 1'b0;
    bnd_if.horiz_side  = 1'b0;
    bnd_if.horiz_pos   = '0;
    bnd_if.horiz_beat  = '0;
    bnd_if.horiz_data  = '0;
    bnd_if.seed_valid  = 1'b0;
    bnd_if.seed_col    = '0;
    bnd_if.seed_data   = '0;
    bnd_if.exp_ready   = 1'b1;
  end

  logic unused_boundary;

  assign unused_boundary = ^{bnd_if.vert_ready, bnd_if.horiz_ready, bnd_if.seed_ready,
                             bnd_if.exp_valid, bnd_if.exp_side, bnd_if.exp_pos, bnd_if.exp_beat,
                             bnd_if.exp_data, bnd_if.exp_last};

  dgv_select u_select (
      .clk   (clk),
      .rst_n (rst_n),
      .tile  (tile_select),
      .belief(belief_bus),
      .map_wr(map_wr)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  int    errors;
  string tile_name;

  // Mismatches are listed, and the tile ends with $fatal when any was seen.
  // +STOP_AT_ERROR ends the run at the first, which is all a mutant run needs.
  function automatic void fail(string text);
    if (errors < MaxErrorsShown) $display("ERROR: %s: %s", tile_name, text);
    errors++;
    if ($test$plusargs("STOP_AT_ERROR")) $fatal(1, "TEST FAILED at the first error");
  endfunction

  // ---------------------------------------------------------------------------
  // Tile configuration
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int    seed;
    int    kind;
    int    level;
    int    disp_range;
    int    iterations;
    int    slope;
    int    trunc;
    int    census;
    int    w_census;
    int    w_ad;
    int    ad_thresh;
    int    conf_scale;
    int    overlap;
    int    algorithm;
    int    levels;
    int    outer;
    int    outer_iter;
    int    tile_width;
    int    tile_col;
    int    tile_row;
    int    half_resolution;
    int    x0;
    int    y0;
    int    cols;
    int    rows;
  } tile_cfg_t;

  tile_cfg_t cfg;
  logic      traced;
  logic      seeded;
  side_e     side_source  [NumEdges];
  int        import_rec   [NumEdges] [];
  int        record_beats;
  int        level_width;
  int        level_height;
  int        core_x0;
  int        core_x1;
  int        core_y0;
  int        core_y1;
  int        half_res;
  out_kind_e out_kind;
  int        regs         [     128];
  job_desc_t desc;
  tile_cmd_t cmd;

  function automatic int level_size(int size, int level);
    for (int l = 0; l < level; l++) size = (size + 1) / 2;
    return size;
  endfunction

  function automatic int round_up(int value, int unit);
    return (value + unit - 1) / unit * unit;
  endfunction

  function automatic int level_tile_width(int level);
    return (level == cfg.level && cfg.algorithm != 0) ? cfg.tile_width : 64;
  endfunction

  function automatic int level_outer(int level);
    return (level == cfg.level) ? cfg.outer : 1;
  endfunction

  // Register image of the descriptor
  task automatic build_regs();
    int outer;
    for (int i = 0; i < 128; i++) regs[i] = 0;
    regs[('h104-'h100)/4] = (SceneHeight << 16) | SceneWidth;
    regs[('h108-'h100)/4] = cfg.algorithm | (cfg.levels << 4) | (half_res << 8) | (cfg.census << 12);
    regs[('h10C-'h100)/4] = (cfg.iterations << 8) | cfg.disp_range;
    regs[('h110-'h100)/4] = (cfg.ad_thresh << 8) | (cfg.w_ad << 4) | cfg.w_census;
    regs[('h114-'h100)/4] = (cfg.trunc << 16) | cfg.slope;
    outer = 0;
    for (int l = 0; l < NumLevels; l++) outer |= level_outer(l) << (4 * l);
    regs[('h118-'h100)/4] = outer;
    regs[('h11C-'h100)/4] = (level_tile_width(1) << 16) | level_tile_width(0);
    regs[('h120-'h100)/4] = (level_tile_width(3) << 16) | level_tile_width(2);
    regs[('h124-'h100)/4] = (cfg.overlap << 16) | level_tile_width(4);
    regs[('h128-'h100)/4] = cfg.conf_scale << 8;
    regs[('h140-'h100)/4] = SceneWidth;
    regs[('h148-'h100)/4] = int'(DispBase);
    regs[('h150-'h100)/4] = int'(MapStride);
    regs[('h158-'h100)/4] = int'(ConfBase);
    regs[('h160-'h100)/4] = int'(MapStride);
    regs[('h168-'h100)/4] = int'(ScratchBase);
    regs[('h170-'h100)/4] = 32'h0100_0000;
  endtask

  task automatic build_desc();
    desc            = '0;
    desc.job_id     = 16'h0E01;
    desc.width      = XWidth'(SceneWidth);
    desc.height     = YWidth'(SceneHeight);
    desc.algorithm  = algo_e'(cfg.algorithm);
    desc.levels     = 3'(cfg.levels);
    desc.half_res   = half_res[0];
    desc.census     = census_e'(cfg.census);
    desc.disp_range = DispCntWidth'(cfg.disp_range);
    desc.iterations = IterWidth'(cfg.iterations);
    desc.w_census   = WeightWidth'(cfg.w_census);
    desc.w_ad       = WeightWidth'(cfg.w_ad);
    desc.ad_thresh  = PixelWidth'(cfg.ad_thresh);
    desc.slope      = SlopeWidth'(cfg.slope);
    desc.trunc      = TruncWidth'(cfg.trunc);
    for (int l = 0; l < NumLevels; l++) begin
      desc.outer[l]      = OuterWidth'(level_outer(l));
      desc.tile_width[l] = XWidth'(level_tile_width(l));
    end
    desc.overlap      = OverlapWidth'(cfg.overlap);
    desc.conf_scale   = ConfWidth'(cfg.conf_scale);
    desc.img_stride   = StrideWidth'(SceneWidth);
    desc.disp_base    = addr_t'(DispBase);
    desc.disp_stride  = StrideWidth'(MapStride);
    desc.conf_base    = addr_t'(ConfBase);
    desc.conf_stride  = StrideWidth'(MapStride);
    desc.scratch_base = addr_t'(ScratchBase);
    desc.scratch_size = ScratchSizeWidth'(32'h0100_0000);
  endtask

  // Core: the tile less OV/2 on every side that is not an image edge
  task automatic build_cmd();
    core_x0 = cfg.x0 + ((cfg.x0 > 0) ? cfg.overlap / 2 : 0);
    core_x1 = cfg.x0 + cfg.cols - 1 - ((cfg.x0 + cfg.cols < level_width) ? cfg.overlap / 2 : 0);
    core_y0 = cfg.y0 + ((cfg.y0 > 0) ? cfg.overlap / 2 : 0);
    core_y1 = cfg.y0 + cfg.rows - 1 - ((cfg.y0 + cfg.rows < level_height) ? cfg.overlap / 2 : 0);
    cmd = '0;
    cmd.level = LevelWidth'(cfg.level);
    cmd.x0 = XWidth'(cfg.x0);
    cmd.y0 = YWidth'(cfg.y0);
    cmd.cols = XWidth'(cfg.cols);
    cmd.rows = (RowWidth + 1)'(cfg.rows);
    cmd.core_x0 = XWidth'(core_x0);
    cmd.core_x1 = XWidth'(core_x1);
    cmd.core_y0 = YWidth'(core_y0);
    cmd.core_y1 = YWidth'(core_y1);
    cmd.level_width = XWidth'(level_width);
    cmd.level_height = YWidth'(level_height);
    for (int side = 0; side < NumEdges; side++) cmd.side[side] = side_source[side];
    cmd.seeded     = seeded;
    cmd.outer_iter = OuterWidth'(cfg.outer_iter);
    cmd.out_kind   = out_kind;
    cmd.tile_col   = XWidth'(cfg.tile_col);
    cmd.tile_row   = YWidth'(cfg.tile_row);
  endtask

  // ---------------------------------------------------------------------------
  // Per-tile state: costs, update history, final beliefs
  // ---------------------------------------------------------------------------
  int      updates_per_node;
  int      tile_cost         [];
  int      started           [];
  int      hist_done         [];
  shortint hist_msg          [];
  shortint hist_norm         [];
  shortint final_belief      [];
  int      final_count       [];
  int      zigzag_starts;
  int      previous_start;
  int      period_count      [int];
  int      cost_bound_count;
  int      late_after_costs;
  string   first_long_period;
  int      cost_taken        [int];
  int      cost_refused      [int];
  logic    cost_gaps;
  logic    skip_zero_out;

  function automatic int node_index(int x, int y);
    return (y - cfg.y0) * cfg.cols + (x - cfg.x0);
  endfunction

  function automatic logic tile_holds(int x, int y);
    return x >= cfg.x0 && x < cfg.x0 + cfg.cols && y >= cfg.y0 && y < cfg.y0 + cfg.rows;
  endfunction

  function automatic logic core_holds(int x, int y);
    return x >= core_x0 && x <= core_x1 && y >= core_y0 && y <= core_y1;
  endfunction

  function automatic logic leaves_tile(int x, int y, int j);
    return
        !tile_holds(x + ((j == 1) ? 1 : (j == 3) ? -1 : 0), y + ((j == 2) ? 1 : (j == 0) ? -1 : 0));
  endfunction

  function automatic int hist_slot(int node, int update);
    return node * updates_per_node + (update - 1);
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  task automatic clear_tile_state();
    int nodes;
    nodes             = cfg.cols * cfg.rows;
    updates_per_node  = cfg.iterations / 2;
    tile_cost         = new[nodes * cfg.disp_range];
    started           = new[nodes];
    hist_done         = new[nodes * updates_per_node];
    hist_msg          = new[nodes * updates_per_node * NumEdges * cfg.disp_range];
    hist_norm         = new[nodes * updates_per_node * NumEdges];
    final_belief      = new[nodes * cfg.disp_range];
    final_count       = new[nodes];
    zigzag_starts     = 0;
    cost_bound_count  = 0;
    late_after_costs  = 0;
    first_long_period = "";
    period_count.delete();
    cost_taken.delete();
    cost_refused.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Zigzags seen between the store and the PEs
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  class zigzag_c;
    int                     start_cycle;
    int                     descending;
    int                     disp_range;
    int                     slope;
    int                     trunc;
    node_info_t             info;
    logic       [NumPe-1:0] lanes;
    int                     x            [NumPe];
    int                     y            [NumPe];
    int                     update       [NumPe];
    int                     zero         [NumPe];
    int                     cost         [NumPe] [         ModelDisp];
    int                     msg          [NumPe] [NumEdges*ModelDisp];
    int                     norm         [NumPe] [          NumEdges];
    int                     belief       [NumPe] [         ModelDisp];
    int                     out_msg      [NumPe] [NumEdges*ModelDisp];
    int                     out_norm     [NumPe] [          NumEdges];
    int                     in_beats;
    int                     belief_beats;
    int                     out_beats;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  zigzag_c in_zigzag;
  zigzag_c belief_queue      [$];
  zigzag_c msg_queue         [$];
  zigzag_c norm_queue        [$];
  int      norm_sample_cycle;

  // Message entering across the tile border: an imported record, or the
  // initial message of an unseeded tile, which is zero
  function automatic int border_position(int x, int y, int j);
    return (j == 0 || j == 2) ? x - cfg.x0 : y - cfg.y0;
  endfunction

  // Initial message of a seeded tile from the parent seed of the sender
  function automatic int initial_message(int sender_x, int sender_y, int d);
    int seed;
    int distance;
    if (!seeded) return 0;
    seed     = dgv_dpi_trace_seed(sender_x / 2, sender_y / 2);
    distance = cfg.slope * ((d > seed) ? d - seed : seed - d);
    return (distance < cfg.trunc) ? distance : cfg.trunc;
  endfunction

  function automatic int outer_incoming(int x, int y, int j, int d);
    int base;
    if (side_source[j] == SideInit)
      return initial_message(
          x + ((j == 1) ? 1 : (j == 3) ? -1 : 0), y + ((j == 2) ? 1 : (j == 0) ? -1 : 0), d
      );
    if (side_source[j] != SideImport) return 0;
    base = border_position(x, y, j) * (cfg.disp_range + 1);
    return sat16(longint'(import_rec[j][base+d]) - longint'(import_rec[j][base+cfg.disp_range]));
  endfunction

  // Expected effective incoming message of a node from its neighbour
  function automatic int expected_incoming(int x, int y, int colour, int update, int j, int d);
    int nx;
    int ny;
    int other;
    int slot;
    int opposite;
    nx = x + ((j == 1) ? 1 : (j == 3) ? -1 : 0);
    ny = y + ((j == 2) ? 1 : (j == 0) ? -1 : 0);
    if (!tile_holds(nx, ny)) return outer_incoming(x, y, j, d);
    other = colour + update - 1;
    if (other == 0) return initial_message(nx, ny, d);
    slot = hist_slot(node_index(nx, ny), other);
    if (hist_done[slot] == 0) return -100000;
    opposite = (j + 2) % NumEdges;
    return sat16(
        longint'(hist_msg[(slot * NumEdges + opposite) * cfg.disp_range + d])
                 - longint'(hist_norm[slot * NumEdges + opposite])
    );
  endfunction

  task automatic complete_zigzag(zigzag_c z);
    int expect_msg[NumEdges*ModelDisp];
    int expect_norm[NumEdges];
    int expect_total[ModelDisp];
    int L;
    L = z.disp_range;
    if (z.in_beats != L || z.belief_beats != L || z.out_beats != L) begin
      fail($sformatf(
           "zigzag from cycle %0d: %0d in-beats, %0d belief beats, %0d final beats, L %0d",
           z.start_cycle,
           z.in_beats,
           z.belief_beats,
           z.out_beats,
           L
           ));
    end
    for (int lane = 0; lane < NumPe; lane++) begin
      int node;
      int colour;
      int slot;
      if (!z.lanes[lane]) continue;
      node   = node_index(z.x[lane], z.y[lane]);
      colour = (z.x[lane] + z.y[lane]) % 2;

      // Inputs against what the neighbours last sent
      for (int j = 0; j < NumEdges; j++) begin
        for (int d = 0; d < L; d++) begin
          int got;
          int want;
          got = (z.zero[lane] >> j) % 2 != 0 ? 0 :
              sat16(longint'(z.msg[lane][j*ModelDisp+d]) - longint'(z.norm[lane][j]));
          want = expected_incoming(z.x[lane], z.y[lane], colour, z.update[lane], j, d);
          if (want == -100000) begin
            fail($sformatf(
                 "node (%0d, %0d) update %0d reads edge %0d before the neighbour's update",
                 z.x[lane],
                 z.y[lane],
                 z.update[lane],
                 j
                 ));
            break;
          end
          if (got != want) begin
            fail($sformatf(
                 "node (%0d, %0d) update %0d edge %0d d %0d: incoming %0d (raw %0d, norm %0d, zero %0b), expected %0d",
                 z.x[lane],
                 z.y[lane],
                 z.update[lane],
                 j,
                 d,
                 got,
                 z.msg[lane][j*ModelDisp+d],
                 z.norm[lane][j],
                 z.zero[lane],
                 want
                 ));
            break;
          end
        end
      end

      // Outputs against the model on the same inputs
      dgv_dpi_node_update(L, z.slope, z.trunc, z.descending, z.cost[lane], z.msg[lane],
                          z.norm[lane], z.zero[lane], expect_msg, expect_norm, expect_total);
      for (int d = 0; d < L; d++) begin
        if (z.belief[lane][d] != expect_total[d]) begin
          fail($sformatf(
               "node (%0d, %0d) update %0d d %0d: belief %0d, expected %0d",
               z.x[lane],
               z.y[lane],
               z.update[lane],
               d,
               z.belief[lane][d],
               expect_total[d]
               ));
          break;
        end
      end
      for (int j = 0; j < NumEdges; j++) begin
        if (skip_zero_out && leaves_tile(z.x[lane], z.y[lane], j) && side_source[j] == SideZero)
          continue;
        if (z.out_norm[lane][j] != expect_norm[j]) begin
          fail($sformatf(
               "node (%0d, %0d) update %0d edge %0d: norm %0d, expected %0d",
               z.x[lane],
               z.y[lane],
               z.update[lane],
               j,
               z.out_norm[lane][j],
               expect_norm[j]
               ));
        end
        for (int d = 0; d < L; d++) begin
          if (z.out_msg[lane][j*ModelDisp+d] != expect_msg[j*ModelDisp+d]) begin
            fail($sformatf(
                 "node (%0d, %0d) update %0d edge %0d d %0d: message %0d, expected %0d",
                 z.x[lane],
                 z.y[lane],
                 z.update[lane],
                 j,
                 d,
                 z.out_msg[lane][j*ModelDisp+d],
                 expect_msg[j*ModelDisp+d]
                 ));
            break;
          end
        end
      end

      // History of what the node sent
      slot = hist_slot(node, z.update[lane]);
      hist_done[slot] = 1;
      for (int j = 0; j < NumEdges; j++) begin
        hist_norm[slot*NumEdges+j] = shortint'(z.out_norm[lane][j]);
        for (int d = 0; d < L; d++) begin
          hist_msg[(slot*NumEdges+j)*L+d] = shortint'(z.out_msg[lane][j*ModelDisp+d]);
        end
      end

      // Belief of the node's last update; final_node is required on the core's
      // last updates when the tile writes outputs, and allowed on the rest
      if (z.info.final_node[lane] && z.update[lane] != updates_per_node
          || !z.info.final_node[lane] && z.update[lane] == updates_per_node
             && core_holds(
              z.x[lane], z.y[lane]
          ) && out_kind != OutNone) begin
        fail($sformatf(
             "node (%0d, %0d) update %0d of %0d: final_node %0b",
             z.x[lane],
             z.y[lane],
             z.update[lane],
             updates_per_node,
             z.info.final_node[lane]
             ));
      end
      if (z.update[lane] == updates_per_node) begin
        final_count[node]++;
        for (int d = 0; d < L; d++) final_belief[node*L+d] = shortint'(z.belief[lane][d]);
      end
    end
  endtask

  task automatic start_zigzag();
    zigzag_c z;
    z             = new();
    z.start_cycle = cycle;
    z.descending  = int'(pe.descending);
    z.disp_range  = int'(pe.disp_range);
    z.slope       = int'(pe.slope);
    z.trunc       = int'(pe.trunc);
    z.info        = pe.info;
    z.lanes       = pe.lane_valid;
    if (z.disp_range != cfg.disp_range || z.slope != cfg.slope || z.trunc != cfg.trunc) begin
      fail($sformatf(
           "zigzag in cycle %0d: L %0d s %0d K %0d, expected %0d %0d %0d",
           cycle,
           z.disp_range,
           z.slope,
           z.trunc,
           cfg.disp_range,
           cfg.slope,
           cfg.trunc
           ));
      z.disp_range = cfg.disp_range;
    end
    if (int'(pe.info.level) != cfg.level) fail($sformatf("zigzag level %0d", pe.info.level));
    for (int lane = 0; lane < NumPe; lane++) begin
      int node;
      // x_left wraps below column 0 when a zigzag holds only the tile's column 0
      z.x[lane]    = (int'(pe.info.x_left) + int'(pe.info.col_odd[lane])) % (1 << XWidth);
      z.y[lane]    = int'(pe.info.y0) + lane;
      z.zero[lane] = int'(pe.edge_zero[lane]);
      if (!z.lanes[lane]) continue;
      if (!tile_holds(z.x[lane], z.y[lane])) begin
        fail($sformatf(
             "zigzag in cycle %0d lane %0d: node (%0d, %0d) outside the tile",
             cycle,
             lane,
             z.x[lane],
             z.y[lane]
             ));
        z.lanes[lane] = 1'b0;
        continue;
      end
      node = node_index(z.x[lane], z.y[lane]);
      started[node]++;
      z.update[lane] = started[node];
      if (started[node] > updates_per_node) begin
        fail($sformatf("node (%0d, %0d) updated %0d times", z.x[lane], z.y[lane], started[node]));
        z.lanes[lane] = 1'b0;
      end
    end

    // Period between successive zigzags of the tile. The cost channel sends a
    // column pair row by row, so the costs that a zigzag reads can arrive after
    // the previous zigzag started. Such a wait counts from the last of those
    // beats instead, unless the store refused one of them in the meantime.
    if (zigzag_starts > 0) begin
      int   limit;
      int   period;
      int   costs_in;
      logic refused;
      limit    = 2 * cfg.disp_range + 6;
      period   = cycle - previous_start;
      costs_in = previous_start;
      refused  = 1'b0;
      for (int lane = 0; lane < NumPe; lane++) begin
        if (!z.lanes[lane]) continue;
        if (cost_taken.exists(z.x[lane]) && cost_taken[z.x[lane]] > costs_in)
          costs_in = cost_taken[z.x[lane]];
        if (cost_refused.exists(z.x[lane]) && cost_refused[z.x[lane]] >= previous_start)
          refused = 1'b1;
      end
      if (period > limit && costs_in > previous_start && !refused) begin
        cost_bound_count++;
        if (cycle - costs_in > limit) begin
          late_after_costs++;
          if (first_long_period == "") begin
            first_long_period = $sformatf(
                "%0d cycles after the last cost beat before the zigzag at x_left %0d in cycle %0d",
                cycle - costs_in,
                pe.info.x_left,
                cycle
            );
          end
        end
      end else begin
        if (period_count.exists(period)) period_count[period]++;
        else period_count[period] = 1;
        if (period > limit && first_long_period == "") begin
          first_long_period = $sformatf(
              "%0d cycles before the zigzag at x_left %0d in cycle %0d",
              period,
              pe.info.x_left,
              cycle
          );
        end
      end
    end
    zigzag_starts++;
    previous_start = cycle;

    in_zigzag = z;
    norm_sample_cycle = cycle + PeNormSkew;
    belief_queue.push_back(z);
    msg_queue.push_back(z);
    norm_queue.push_back(z);
  endtask

  // One block so that a zigzag's completion is handled before the next one's
  // inputs in the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      // Cost beats by level column: the cycle each was last taken or refused
      if (cost_bus.valid) begin
        for (int column = 0; column < int'(cost_bus.col_count); column++) begin
          if (cost_bus.ready) cost_taken[int'(cost_bus.col)+column] = cycle;
          else cost_refused[int'(cost_bus.col)+column] = cycle;
        end
      end

      // New norms complete the oldest zigzag
      if (pe.norm_valid) begin
        if (norm_queue.size() == 0) begin
          fail($sformatf("norm_valid without a zigzag in cycle %0d", cycle));
        end else begin
          zigzag_c z;
          z = norm_queue.pop_front();
          for (int lane = 0; lane < NumPe; lane++)
          for (int j = 0; j < NumEdges; j++)
          z.out_norm[lane][j] = int'($signed(pe.out_norm[lane][j]));
          complete_zigzag(z);
        end
      end

      // Second-pass write-back: the outgoing messages
      if (pe.out_valid && pe.out_second) begin
        if (msg_queue.size() == 0) begin
          fail($sformatf("write-back beat without a zigzag in cycle %0d", cycle));
        end else begin
          zigzag_c z;
          z = msg_queue[0];
          if ((pe.out_lane_valid & z.lanes) != z.lanes)
            fail($sformatf("write-back lanes %h, zigzag lanes %h", pe.out_lane_valid, z.lanes));
          for (int lane = 0; lane < NumPe; lane++)
          for (int j = 0; j < NumEdges; j++)
          z.out_msg[lane][j*ModelDisp+int'(pe.out_d)] = int'($signed(pe.out_msg[lane][j]));
          z.out_beats++;
          if (z.out_beats == z.disp_range) void'(msg_queue.pop_front());
        end
      end

      // Beliefs, one per first-pass beat
      if (belief_bus.valid) begin
        if (belief_queue.size() == 0) begin
          fail($sformatf("belief beat without a zigzag in cycle %0d", cycle));
        end else begin
          zigzag_c z;
          z = belief_queue[0];
          if (z.belief_beats == 0 && (!belief_bus.first || belief_bus.info !== z.info))
            fail($sformatf("first belief beat in cycle %0d lacks first or the zigzag's info", cycle
                 ));
          for (int lane = 0; lane < NumPe; lane++)
          z.belief[lane][int'(belief_bus.d)] = int'($signed(belief_bus.belief[lane]));
          z.belief_beats++;
          if (z.belief_beats == z.disp_range) begin
            if (!belief_bus.last)
              fail($sformatf("last belief beat in cycle %0d lacks last", cycle));
            void'(belief_queue.pop_front());
          end
        end
      end

      // First-pass in-beats: costs and incoming messages
      if (pe.valid && !pe.second) begin
        if (pe.first) start_zigzag();
        if (in_zigzag == null) begin
          fail($sformatf("first-pass beat without first in cycle %0d", cycle));
        end else begin
          int d;
          d = int'(pe.d);
          for (int lane = 0; lane < NumPe; lane++) begin
            if (!in_zigzag.lanes[lane]) continue;
            in_zigzag.cost[lane][d] = int'(pe.cost[lane]);
            for (int j = 0; j < NumEdges; j++)
            in_zigzag.msg[lane][j*ModelDisp+d] = int'($signed(pe.msg[lane][j]));
            if (d < cfg.disp_range && int'(pe.cost[lane]) != tile_cost[node_index(
                    in_zigzag.x[lane], in_zigzag.y[lane]
                )*cfg.disp_range+d]) begin
              fail($sformatf(
                   "node (%0d, %0d) d %0d: cost %0d at the PE, expected %0d",
                   in_zigzag.x[lane],
                   in_zigzag.y[lane],
                   d,
                   pe.cost[lane],
                   tile_cost[node_index(
                       in_zigzag.x[lane], in_zigzag.y[lane]
                   )*cfg.disp_range+d]
                   ));
            end
          end
          in_zigzag.in_beats++;
        end
      end
      if (in_zigzag != null && cycle == norm_sample_cycle) begin
        for (int lane = 0; lane < NumPe; lane++)
        for (int j = 0; j < NumEdges; j++)
        in_zigzag.norm[lane][j] = int'($signed(pe.norm[lane][j]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cost channel
  // ---------------------------------------------------------------------------
  // Column pairs from the tile's first column, each row by row, each row by
  // groups of eight disparities; col is the level column of the pair's first.
  int   cost_beats_sent;
  int   cost_interval;

  // Least share of costs of 1024 or more, and whether zigzags must wait on costs
  int   wide_cost_percent;
  logic cost_bound_expected;

  task automatic drive_costs();
    int pairs;
    int groups;
    pairs  = (cfg.cols + 1) / 2;
    groups = (cfg.disp_range + CostLanes - 1) / CostLanes;
    for (int pair = 0; pair < pairs; pair++) begin
      for (int row = 0; row < cfg.rows; row++) begin
        for (int group = 0; group < groups; group++) begin
          int count;
          count = (cfg.cols - 2 * pair >= 2) ? 2 : 1;
          while (cost_gaps && $urandom_range(
              0, 3
          ) == 0) begin
            cost_bus.valid <= 1'b0;
            @(negedge clk);
          end
          cost_bus.valid     <= 1'b1;
          cost_bus.level     <= LevelWidth'(cfg.level);
          cost_bus.row       <= (RowWidth + 1)'(row);
          cost_bus.col       <= XWidth'(cfg.x0 + 2 * pair);
          cost_bus.col_count <= 2'(count);
          cost_bus.d_base    <= DispIdxWidth'(group * CostLanes);
          cost_bus.last      <= pair == pairs - 1 && row == cfg.rows - 1 && group == groups - 1;
          for (int column = 0; column < 2; column++) begin
            for (int lane = 0; lane < CostLanes; lane++) begin
              int d;
              d = group * CostLanes + lane;
              if (column < count && d < cfg.disp_range) begin
                cost_bus.cost[column][lane] <= CostWidth'(
                    tile_cost[(row * cfg.cols + 2 * pair + column) * cfg.disp_range + d]);
              end else begin
                cost_bus.cost[column][lane] <= CostWidth'($urandom);
              end
            end
          end
          @(posedge clk);
          while (!cost_bus.ready) @(posedge clk);
          cost_beats_sent++;
          @(negedge clk);

          // Pace of a cost channel slower than the PEs
          if (cost_interval > 1) begin
            cost_bus.valid <= 1'b0;
            repeat (cost_interval - 1) @(negedge clk);
          end
        end
      end
    end
    cost_bus.valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Boundary unit: import records in, export records out
  // ---------------------------------------------------------------------------
  typedef struct {
    int                      pos;
    int                      beat;
    logic                    last;
    logic [AxiDataWidth-1:0] data;
  } export_beat_t;

  export_beat_t export_beats  [NumEdges][$];
  logic         boundary_gaps;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AxiDataWidth-1:0] record_beat(int side, int pos, int beat);
    logic [AxiDataWidth-1:0] data;
    data = '0;
    for (int lane = 0; lane < 8; lane++) begin
      int index;
      index = 8 * beat + lane;
      if (index <= cfg.disp_range)
        data[16*lane+:16] = 16'(import_rec[side][pos*(cfg.disp_range+1)+index]);
    end
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst_n && bnd_if.exp_valid && bnd_if.exp_ready) begin
      export_beat_t beat;
      beat.pos  = int'(bnd_if.exp_pos);
      beat.beat = int'(bnd_if.exp_beat);
      beat.last = bnd_if.exp_last;
      beat.data = bnd_if.exp_data;
      export_beats[int'(bnd_if.exp_side)].push_back(beat);
    end
  end

  logic export_held;

  always @(negedge clk) begin
    bnd_if.exp_ready <= (!boundary_gaps || $urandom_range(0, 3) != 0) && !export_held;
  end

  // One record beat on the vertical or horizontal import port, after random gaps
  task automatic send_record_beat(logic horizontal, logic side, int edge_index, int pos, int beat);
    while (boundary_gaps && $urandom_range(
        0, 3
    ) == 0) begin
      if (horizontal) bnd_if.horiz_valid <= 1'b0;
      else bnd_if.vert_valid <= 1'b0;
      @(negedge clk);
    end
    if (horizontal) begin
      bnd_if.horiz_valid <= 1'b1;
      bnd_if.horiz_side  <= side;
      bnd_if.horiz_pos   <= XWidth'(pos);
      bnd_if.horiz_beat  <= 5'(beat);
      bnd_if.horiz_data  <= record_beat(edge_index, pos, beat);
      @(posedge clk);
      while (!bnd_if.horiz_ready) @(posedge clk);
    end else begin
      bnd_if.vert_valid <= 1'b1;
      bnd_if.vert_side  <= side;
      bnd_if.vert_pos   <= RowWidth'(pos);
      bnd_if.vert_beat  <= 5'(beat);
      bnd_if.vert_data  <= record_beat(edge_index, pos, beat);
      @(posedge clk);
      while (!bnd_if.vert_ready) @(posedge clk);
    end
    @(negedge clk);
  endtask

  // West records, then east, each in row order
  task automatic drive_vert();
    for (int side = 0; side < 2; side++) begin
      int edge_index;
      edge_index = (side == 0) ? 3 : 1;
      if (side_source[edge_index] != SideImport) continue;
      for (int pos = 0; pos < cfg.rows; pos++) begin
        for (int beat = 0; beat < record_beats; beat++) begin
          send_record_beat(1'b0, 1'(side), edge_index, pos, beat);
        end
      end
    end
    bnd_if.vert_valid <= 1'b0;
  endtask

  // Parent seed columns of a seeded tile
  task automatic drive_seeds();
    logic [NumPe/2+1:0][SeedWidth-1:0] seeds;
    int first_col;
    int last_col;
    int first_row;
    if (!seeded) return;
    first_col = ((cfg.x0 > 0) ? cfg.x0 - 1 : 0) / 2;
    last_col  = ((cfg.x0 + cfg.cols < level_width) ? cfg.x0 + cfg.cols : level_width - 1) / 2;
    first_row = ((cfg.y0 > 0) ? cfg.y0 - 1 : 0) / 2;
    for (int col = first_col; col <= last_col; col++) begin
      while (boundary_gaps && $urandom_range(
          0, 3
      ) == 0) begin
        bnd_if.seed_valid <= 1'b0;
        @(negedge clk);
      end
      for (int entry = 0; entry < NumPe / 2 + 2; entry++) begin
        int seed;
        seed = dgv_dpi_trace_seed(col, first_row + entry);
        seeds[entry] = SeedWidth'((seed < 0) ? 0 : seed);
      end
      bnd_if.seed_valid <= 1'b1;
      bnd_if.seed_col   <= XWidth'(col);
      bnd_if.seed_data  <= seeds;
      @(posedge clk);
      while (!bnd_if.seed_ready) @(posedge clk);
      @(negedge clk);
    end
    bnd_if.seed_valid <= 1'b0;
  endtask

  // North and south records of each column in turn
  task automatic drive_horiz();
    for (int pos = 0; pos < cfg.cols; pos++) begin
      for (int side = 0; side < 2; side++) begin
        int edge_index;
        edge_index = 2 * side;
        if (side_source[edge_index] != SideImport) continue;
        for (int beat = 0; beat < record_beats; beat++) begin
          send_record_beat(1'b1, 1'(side), edge_index, pos, beat);
        end
      end
    end
    bnd_if.horiz_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Write DMA and memory model of the selection unit's map writes
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     beats;
    int     tag;
    int     received;
  } write_req_t;

  typedef struct {
    int due;
    int tag;
  } write_done_t;

  logic        [7:0] memory      [longint];
  write_req_t        write_queue [$];
  write_done_t       done_queue  [$];
  int                writes_open;

  always @(posedge clk) begin
    if (rst_n && map_wr.req_valid && map_wr.req_ready) begin
      write_req_t request;
      request.addr     = longint'(map_wr.req_addr);
      request.beats    = int'(map_wr.req_beats);
      request.tag      = int'(map_wr.req_tag);
      request.received = 0;
      if (request.addr % 16 != 0 || request.beats < 1 || request.beats > 16
          || request.addr / 4096 != (request.addr + 16 * request.beats - 1) / 4096) begin
        fail($sformatf("write request %h, %0d beats", request.addr, request.beats));
      end
      write_queue.push_back(request);
      writes_open++;
    end
    if (rst_n && map_wr.data_valid && map_wr.data_ready) begin
      if (write_queue.size() == 0) begin
        fail($sformatf("write data without a request in cycle %0d", cycle));
      end else begin
        longint base;
        base = write_queue[0].addr + 16 * write_queue[0].received;
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (map_wr.strb[b]) memory[base+longint'(b)] = map_wr.data[8*b+:8];
        end
        write_queue[0].received++;
        if (map_wr.data_last != (write_queue[0].received == write_queue[0].beats)) begin
          fail($sformatf(
               "data_last %0b on beat %0d of %0d",
               map_wr.data_last,
               write_queue[0].received,
               write_queue[0].beats
               ));
        end
        if (write_queue[0].received == write_queue[0].beats) begin
          done_queue.push_back('{cycle + $urandom_range(2, 20), write_queue[0].tag});
          void'(write_queue.pop_front());
        end
      end
    end
  end

  // Chance in percent that the write port takes a request or beat in a cycle
  int write_ready;

  initial if (!$value$plusargs("write_ready=%d", write_ready)) write_ready = 75;

  always @(negedge clk) begin
    map_wr.req_ready  <= rst_n && $urandom_range(0, 99) < write_ready;
    map_wr.data_ready <= rst_n && write_queue.size() > 0 && $urandom_range(0, 99) < write_ready;
    map_wr.done_valid <= 1'b0;
    if (rst_n && done_queue.size() > 0 && done_queue[0].due <= cycle) begin
      map_wr.done_valid <= 1'b1;
      map_wr.done_tag   <= 8'(done_queue[0].tag);
      void'(done_queue.pop_front());
      writes_open--;
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler side
  // ---------------------------------------------------------------------------
  int store_done;
  int select_done;
  int store_updates;

  always @(posedge clk) begin
    if (rst_n && tile_store.done) begin
      store_done++;
      store_updates = int'(tile_store.updates);
    end
    if (rst_n && tile_select.done) select_done++;
  end

  // Next tile's command, issued once the current tile's last cost beat is taken
  logic      ahead_valid;
  logic      command_taken;
  tile_cmd_t ahead_cmd;
  tile_cmd_t taken_cmd;
  job_desc_t ahead_desc;

  task automatic issue_command(tile_cmd_t command, job_desc_t descriptor);
    logic store_taken;
    logic select_taken;
    tile_store.cmd        <= command;
    tile_store.desc       <= descriptor;
    tile_store.cmd_valid  <= 1'b1;
    tile_select.cmd       <= command;
    tile_select.desc      <= descriptor;
    tile_select.cmd_valid <= 1'b1;
    store_taken  = 1'b0;
    select_taken = 1'b0;
    while (!store_taken || !select_taken) begin
      @(posedge clk);
      if (tile_store.cmd_valid && tile_store.cmd_ready) store_taken = 1'b1;
      if (tile_select.cmd_valid && tile_select.cmd_ready) select_taken = 1'b1;
      @(negedge clk);
      if (store_taken) tile_store.cmd_valid <= 1'b0;
      if (select_taken) tile_select.cmd_valid <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // End-of-tile checks
  // ---------------------------------------------------------------------------
  function automatic longint disp_address(int x, int y);
    longint row;
    row = longint'(y);
    if (out_kind == OutRaw)
      return ScratchBase + row * longint'(round_up(2 * level_width, 16)) + longint'(2 * x);
    return DispBase + row * MapStride + longint'(2 * x);
  endfunction

  function automatic longint conf_address(int x, int y);
    longint row;
    longint region;
    row = longint'(y);
    if (out_kind == OutRaw) begin
      region = longint'(round_up(round_up(2 * level_width, 16) * level_height, 4096));
      return ScratchBase + region + row * longint'(round_up(level_width, 16)) + longint'(x);
    end
    return ConfBase + row * MapStride + longint'(x);
  endfunction

  function automatic int model_belief(int x, int y, int d);
    return traced ? dgv_dpi_trace_belief(x, y, d) : dgv_dpi_tile_belief(x, y, d);
  endfunction

  // Sender of each export side (design specification, section 2.5)
  function automatic void export_sender(int side, int pos, output int x, output int y);
    x = cfg.x0 + pos;
    y = cfg.y0 + pos;
    case (side)
      0: y = cfg.y0 + cfg.overlap;
      1: x = cfg.x0 + cfg.cols - cfg.overlap - 1;
      2: y = cfg.y0 + cfg.rows - cfg.overlap - 1;
      default: x = cfg.x0 + cfg.overlap;
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic exports_side(int side);
    return traced && side_source[side] != SideZero && out_kind == OutNone;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int side_length(int side);
    return (side == 0 || side == 2) ? cfg.cols : cfg.rows;
  endfunction

  function automatic logic exports_complete();
    for (int side = 0; side < NumEdges; side++) begin
      if (exports_side(side) && export_beats[side].size() < side_length(side) * record_beats)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Last messages of the senders, and the records streamed out, against the
  // model's exports
  task automatic check_exports();
    int L;
    int shown;
    L = cfg.disp_range;
    shown = 0;
    for (int side = 0; side < NumEdges; side++) begin
      int beats_seen;
      if (!exports_side(side)) begin
        if (export_beats[side].size() != 0)
          fail(
              $sformatf(
              "%0d export beats on side %0d, which exports nothing", export_beats[side].size(), side
              ));
        continue;
      end
      for (int pos = 0; pos < side_length(side); pos++) begin
        int x;
        int y;
        int slot;
        export_sender(side, pos, x, y);
        slot = hist_slot(node_index(x, y), updates_per_node);
        for (int i = 0; i <= L && shown < 8; i++) begin
          int want;
          int got;
          want = dgv_dpi_trace_export(side, pos, i);
          got  = (i == L) ? int'(hist_norm[slot*NumEdges+side]) : int'(hist_msg[(slot*NumEdges+side)*L+i]);
          if (shortint'(got) != shortint'(want)) begin
            fail($sformatf(
                 "side %0d sender (%0d, %0d) value %0d: sent %0d, model exports %0d",
                 side,
                 x,
                 y,
                 i,
                 got,
                 want
                 ));
            shown++;
          end
        end
      end

      beats_seen = export_beats[side].size();
      if (beats_seen != side_length(side) * record_beats) begin
        fail($sformatf(
             "side %0d: %0d export beats, expected %0d",
             side,
             beats_seen,
             side_length(
                 side
             ) * record_beats
             ));
        continue;
      end
      for (int k = 0; k < beats_seen && shown < 16; k++) begin
        export_beat_t beat;
        int           pos;
        beat = export_beats[side][k];
        pos  = k / record_beats;
        if (beat.pos != pos || beat.beat != k % record_beats
            || beat.last != (k == beats_seen - 1)) begin
          fail($sformatf(
               "side %0d export beat %0d: position %0d beat %0d last %0b",
               side,
               k,
               beat.pos,
               beat.beat,
               beat.last
               ));
          shown++;
          continue;
        end
        for (int lane = 0; lane < 8; lane++) begin
          int index;
          int want;
          index = 8 * (k % record_beats) + lane;
          want  = (index <= L) ? dgv_dpi_trace_export(side, pos, index) : 0;
          if (shortint'(beat.data[16*lane+:16]) != shortint'(want)) begin
            fail($sformatf(
                 "side %0d export position %0d value %0d: %0d, model %0d",
                 side,
                 pos,
                 index,
                 $signed(
                     beat.data[16*lane+:16]
                 ),
                 want
                 ));
            shown++;
            break;
          end
        end
      end
    end
  endtask

  task automatic check_tile();
    int         L;
    int         shown;
    logic [7:0] expected[longint];
    L = cfg.disp_range;

    // Every node updated T/2 times, with one final belief
    shown = 0;
    for (int y = cfg.y0; y < cfg.y0 + cfg.rows; y++) begin
      for (int x = cfg.x0; x < cfg.x0 + cfg.cols; x++) begin
        int node;
        node = node_index(x, y);
        if (started[node] != updates_per_node || final_count[node] != 1) begin
          if (shown++ < 5)
            fail($sformatf(
                 "node (%0d, %0d): %0d updates and %0d final beliefs, expected %0d and 1",
                 x,
                 y,
                 started[node],
                 final_count[node],
                 updates_per_node
                 ));
        end
      end
    end

    // Final beliefs and messages against the model's sweep
    shown = 0;
    for (int y = cfg.y0; y < cfg.y0 + cfg.rows && shown < 5; y++) begin
      for (int x = cfg.x0; x < cfg.x0 + cfg.cols && shown < 5; x++) begin
        int node;
        int slot;
        node = node_index(x, y);
        slot = hist_slot(node, updates_per_node);
        for (int d = 0; d < L; d++) begin
          if (final_belief[node*L+d] != shortint'(model_belief(x, y, d))) begin
            fail($sformatf(
                 "final belief (%0d, %0d) d %0d: got %0d, expected %0d",
                 x,
                 y,
                 d,
                 final_belief[node*L+d],
                 model_belief(
                     x, y, d
                 )
                 ));
            shown++;
            break;
          end
        end
        if (hist_done[slot] == 0 || traced) continue;
        for (int j = 0; j < NumEdges; j++) begin
          if (skip_zero_out && leaves_tile(x, y, j) && side_source[j] == SideZero) continue;
          if (hist_norm[slot*NumEdges+j] != shortint'(dgv_dpi_tile_norm(x, y, j))) begin
            fail($sformatf(
                 "final norm (%0d, %0d) edge %0d: got %0d, expected %0d",
                 x,
                 y,
                 j,
                 hist_norm[slot*NumEdges+j],
                 dgv_dpi_tile_norm(
                     x, y, j
                 )
                 ));
            shown++;
          end
          for (int d = 0; d < L; d++) begin
            if (hist_msg[(slot*NumEdges+j)*L+d] != shortint'(dgv_dpi_tile_msg(x, y, j, d))) begin
              fail($sformatf(
                   "final message (%0d, %0d) edge %0d d %0d: got %0d, expected %0d",
                   x,
                   y,
                   j,
                   d,
                   hist_msg[(slot*NumEdges+j)*L+d],
                   dgv_dpi_tile_msg(
                       x, y, j, d
                   )
                   ));
              shown++;
              break;
            end
          end
        end
      end
    end

    // Selection of the core nodes
    if (out_kind == OutMaps || out_kind == OutRaw) begin
      for (int y = core_y0; y <= core_y1; y++) begin
        for (int x = core_x0; x <= core_x1; x++) begin
          int values[ModelDisp];
          int disp;
          int conf;
          int seed;
          for (int d = 0; d < ModelDisp; d++) values[d] = (d < L) ? model_belief(x, y, d) : 0;
          dgv_dpi_select(L, cfg.conf_scale, x << half_res, values, disp, conf, seed);
          if (disp < 0 || disp > 'hFFFF || conf < 0 || conf > 255 || seed < 0)
            fail($sformatf("model selection of (%0d, %0d) out of range", x, y));
          expected[disp_address(x, y)]   = 8'(disp);
          expected[disp_address(x, y)+1] = 8'(disp >> 8);
          expected[conf_address(x, y)]   = 8'(conf);
        end
      end
    end
    shown = 0;
    foreach (memory[address]) begin
      if (!expected.exists(address)) begin
        if (shown++ < 5) fail($sformatf("byte %h written outside the core's maps", address));
      end
    end
    shown = 0;
    for (int y = core_y0; y <= core_y1 && expected.size() > 0; y++) begin
      for (int x = core_x0; x <= core_x1; x++) begin
        longint da;
        longint ca;
        da = disp_address(x, y);
        ca = conf_address(x, y);
        if (!memory.exists(da) || !memory.exists(da + 1) || !memory.exists(ca)) begin
          if (shown++ < 5) fail($sformatf("selection of (%0d, %0d) not written", x, y));
        end else if (memory[da] != expected[da] || memory[da+1] != expected[da+1]
                     || memory[ca] != expected[ca]) begin
          if (shown++ < 5)
            fail($sformatf(
                 "selection of (%0d, %0d): disp %h conf %0d, expected disp %h conf %0d",
                 x,
                 y,
                 {
                   memory[da+1], memory[da]
                 },
                 memory[ca],
                 {
                   expected[da+1], expected[da]
                 },
                 expected[ca]
                 ));
        end
      end
    end

    begin
      int saturated;
      saturated = 0;
      foreach (hist_msg[i]) if (hist_msg[i] == 32767 || hist_msg[i] == -32768) saturated++;
      if (saturated > 0) $display("%s: %0d saturated message values", tile_name, saturated);
    end

    if (store_updates != cfg.cols * cfg.rows * updates_per_node)
      fail($sformatf(
           "store reports %0d updates, expected %0d",
           store_updates,
           cfg.cols * cfg.rows * updates_per_node
           ));
  endtask

  // Costs of 1024 or more and the multiples of 1024 that the tile spans
  task automatic check_wide_costs();
    int wide;
    int multiples[int];
    if (wide_cost_percent == 0) return;
    wide = 0;
    foreach (tile_cost[i]) begin
      if (tile_cost[i] >= 1024) wide++;
      multiples[tile_cost[i]>>10] = 1;
    end
    $display("%s: %0d of %0d costs of 1024 or more, %0d multiples of 1024", tile_name, wide,
             tile_cost.size(), multiples.size());
    if (100 * wide < wide_cost_percent * tile_cost.size())
      fail($sformatf("fewer than %0d %% of the costs are 1024 or more", wide_cost_percent));
  endtask

  // Zigzag period: every interval between successive first beats of a tile

  task automatic report_period();
    int limit;
    int longest;
    int common;
    int common_count;
    int over;
    limit        = 2 * cfg.disp_range + 6;
    longest      = 0;
    common       = 0;
    common_count = 0;
    over         = 0;
    foreach (period_count[period]) begin
      if (period > longest) longest = period;
      if (period_count[period] > common_count) begin
        common       = period;
        common_count = period_count[period];
      end
      if (period > limit) over += period_count[period];
    end
    over += late_after_costs;
    $display(
        "%s: %0d zigzags, period %0d typical, %0d longest, limit 2L + 6 = %0d, %0d waits on costs",
        tile_name, zigzag_starts, common, longest, limit, cost_bound_count);
    // A slow write port holds zigzags back through selection's credits
    if (write_ready < 75) return;
    if (!cost_gaps && !boundary_gaps && over > 0) begin
      fail($sformatf(
           "%0d zigzag periods above 2L + 6 = %0d, first %s", over, limit, first_long_period));
    end
    if (common > limit) fail($sformatf("typical zigzag period %0d above %0d", common, limit));
  endtask

  // ---------------------------------------------------------------------------
  // One tile
  // ---------------------------------------------------------------------------
  task automatic setup_tile();
    int level_rows;
    level_width  = level_size(SceneWidth, cfg.level);
    level_height = level_size(SceneHeight, cfg.level);
    level_rows   = TileHeight[cfg.level];
    half_res     = (cfg.level == 1 || cfg.half_resolution != 0) ? 1 : 0;
    out_kind     = (cfg.level == 0) ? OutMaps : (cfg.level == 1) ? OutRaw : OutNone;
    if (traced && cfg.outer_iter < cfg.outer) out_kind = OutNone;

    // Model: one block-based sweep, or one traced tile of a whole job
    build_regs();
    build_desc();
    dgv_dpi_scene(cfg.seed, cfg.kind, SceneWidth, SceneHeight, cfg.disp_range);
    record_beats = (cfg.disp_range + 8) / 8;
    seeded = 1'b0;
    for (int side = 0; side < NumEdges; side++) begin
      side_source[side] = SideZero;
      import_rec[side].delete();
    end
    if (traced) begin
      dgv_dpi_trace_select(cfg.level, cfg.outer_iter, cfg.tile_col, cfg.tile_row);
      dgv_dpi_run(regs, 0);
      if (dgv_dpi_trace_found() == 0) $fatal(1, "%s: the model run has no such tile", cfg.name);
      cfg.x0   = dgv_dpi_trace_tile(0);
      cfg.y0   = dgv_dpi_trace_tile(1);
      cfg.cols = dgv_dpi_trace_tile(2);
      cfg.rows = dgv_dpi_trace_tile(3);
      seeded   = dgv_dpi_trace_tile(8) != 0;
      for (int side = 0; side < NumEdges; side++) begin
        side_source[side] = side_e'(dgv_dpi_trace_tile(4 + side));
        if (side_source[side] == SideImport) begin
          import_rec[side] = new[side_length(side) * (cfg.disp_range + 1)];
          for (int pos = 0; pos < side_length(side); pos++)
          for (int i = 0; i <= cfg.disp_range; i++)
          import_rec[side][pos*(cfg.disp_range+1)+i] = dgv_dpi_trace_import(side, pos, i);
        end
      end
    end else begin
      dgv_dpi_tile(regs, cfg.level, cfg.x0, cfg.y0, cfg.cols, cfg.rows, 15);
    end
    tile_name = $sformatf(
        "%s (level %0d, T %0d, L %0d, tile %0d,%0d %0dx%0d, scene %0d seed %0d, sides %0d%0d%0d%0d)",
        cfg.name,
        cfg.level,
        cfg.iterations,
        cfg.disp_range,
        cfg.x0,
        cfg.y0,
        cfg.cols,
        cfg.rows,
        cfg.kind,
        cfg.seed,
        side_source[0],
        side_source[1],
        side_source[2],
        side_source[3]
    );
    if (cfg.rows > level_rows || cfg.x0 + cfg.cols > level_width
        || cfg.y0 + cfg.rows > level_height || cfg.iterations * cfg.disp_range > 512
        || (cfg.x0 > 0 || cfg.x0 + cfg.cols < level_width) && cfg.cols <= cfg.overlap
        || (cfg.y0 > 0 || cfg.y0 + cfg.rows < level_height) && cfg.rows <= cfg.overlap) begin
      $fatal(1, "%s: not a legal tile", tile_name);
    end
    build_cmd();
  endtask

  task automatic run_tile();
    int timeout;
    setup_tile();
    if (command_taken && cmd != taken_cmd) fail("command issued ahead differs from the tile's");
    clear_tile_state();
    for (int y = 0; y < cfg.rows; y++)
      for (int x = 0; x < cfg.cols; x++)
        for (int d = 0; d < cfg.disp_range; d++) begin
          int value;
          value = dgv_dpi_cost(cfg.level, cfg.x0 + x, cfg.y0 + y, d);
          if (value < 0) $fatal(1, "%s: no model cost at (%0d, %0d)", tile_name, x, y);
          tile_cost[(y*cfg.cols+x)*cfg.disp_range+d] = value;
        end
    check_wide_costs();
    for (int side = 0; side < NumEdges; side++) export_beats[side].delete();
    memory.delete();
    in_zigzag   = null;

    // A tile taken ahead can report done before its own run starts, so only
    // the tile before it is taken off the counts
    store_done  = command_taken ? store_done - 1 : 0;
    select_done = command_taken ? select_done - 1 : 0;

    // Run
    $display("%s: start in cycle %0d", tile_name, cycle);
    fork
      if (!command_taken) issue_command(cmd, desc);
      begin
        drive_costs();
        if (ahead_valid) issue_command(ahead_cmd, ahead_desc);
      end
      drive_vert();
      drive_horiz();
      drive_seeds();
    join
    command_taken = ahead_valid;
    taken_cmd     = ahead_cmd;
    ahead_valid   = 1'b0;

    timeout       = cycle + 2_000_000;
    while ((store_done == 0 || select_done == 0 || writes_open > 0 || write_queue.size() > 0)
           && cycle < timeout) begin
      @(negedge clk);
    end
    if (cycle >= timeout) begin
      fail($sformatf(
           "tile not done: store done %0d, selection done %0d, %0d writes open",
           store_done,
           select_done,
           writes_open
           ));
    end
    timeout = cycle + 50_000;
    while (!exports_complete() && cycle < timeout) @(negedge clk);
    repeat (20) @(negedge clk);
    if (belief_queue.size() != 0 || msg_queue.size() != 0 || norm_queue.size() != 0)
      fail("zigzags left open at the end of the tile");

    check_tile();
    if (traced) check_exports();
    report_period();
    if (cost_bound_expected && cost_bound_count < (cfg.cols + 1) / 4) begin
      fail($sformatf(
           "only %0d zigzags waited on costs, expected one in every other column pair",
           cost_bound_count
           ));
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", tile_name, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic tile_cfg_t base_cfg(string name, int seed, int kind, int level, int iterations,
                                         int disp_range);
    tile_cfg_t c;
    c.name            = name;
    c.seed            = seed;
    c.kind            = kind;
    c.level           = level;
    c.iterations      = iterations;
    c.disp_range      = disp_range;
    c.slope           = 8;
    c.trunc           = 48;
    c.census          = 1;
    c.w_census        = 8;
    c.w_ad            = 2;
    c.ad_thresh       = 30;
    c.conf_scale      = 16;
    c.overlap         = 4;
    c.algorithm       = 0;
    c.levels          = 1;
    c.outer           = 1;
    c.outer_iter      = 1;
    c.tile_width      = 64;
    c.tile_col        = 0;
    c.tile_row        = 0;
    c.half_resolution = 0;
    return c;
  endfunction

  // One tile of a tile-based job, in outer iteration k of K
  function automatic tile_cfg_t traced_cfg(tile_cfg_t c, int tile_width, int outer, int outer_iter,
                                           int tile_col, int tile_row);
    if (c.algorithm == 0) c.algorithm = 1;
    c.tile_width = tile_width;
    c.outer      = outer;
    c.outer_iter = outer_iter;
    c.tile_col   = tile_col;
    c.tile_row   = tile_row;
    return c;
  endfunction

  task automatic run_traced(tile_cfg_t c, int tile_width, int outer, int outer_iter, int tile_col,
                            int tile_row);
    cfg    = traced_cfg(c, tile_width, outer, outer_iter, tile_col, tile_row);
    traced = 1'b1;
    run_tile();
  endtask

  // Traced tiles in turn. The store takes each command while the tile before
  // it still drains, so that it switches tiles without a gap.
  task automatic run_traced_chain(tile_cfg_t tiles[$]);
    foreach (tiles[i]) begin
      ahead_valid = 1'b0;
      if (i + 1 < tiles.size()) begin
        cfg    = tiles[i+1];
        traced = 1'b1;
        setup_tile();
        ahead_cmd   = cmd;
        ahead_desc  = desc;
        ahead_valid = 1'b1;
      end
      cfg    = tiles[i];
      traced = 1'b1;
      run_tile();
    end
  endtask

  // Tiles with a south neighbour at levels 0, 2, 3 and 4, each in the second
  // of three outer iterations. Levels 2 to 4 are the coarsest of their jobs.
  task automatic run_level_tiles(string name, int seed, int overlap, int overlap_level3,
                                 int overlap_level4);
    tile_cfg_t c;
    SceneHeight = 200;

    c = base_cfg($sformatf("%s level 0", name), seed, 0, 0, 8, 32);
    c.overlap = overlap;
    run_traced(c, 48, 3, 2, 1, 1);

    c = base_cfg($sformatf("%s level 2", name), seed + 1, 1, 2, 8, 32);
    c.algorithm = 2;
    c.levels    = 3;
    c.overlap   = overlap;
    run_traced(c, 24, 3, 2, 1, 0);

    c = base_cfg($sformatf("%s level 3", name), seed + 2, 0, 3, 8, 32);
    c.algorithm = 2;
    c.levels    = 4;
    c.overlap   = overlap_level3;
    run_traced(c, 16, 3, 2, 1, 0);

    c                 = base_cfg($sformatf("%s level 4", name), seed + 3, 1, 4, 8, 32);
    c.algorithm       = 2;
    c.levels          = 4;
    c.half_resolution = 1;
    c.overlap         = overlap_level4;
    run_traced(c, 16, 3, 2, 0, 0);
  endtask

  // A tile of noise at full weights, near the largest cost of its level, and
  // one of a scene at raised weights, whose costs span several multiples of 1024
  task automatic run_wide_costs(string name, int seed, int level, int half_resolution, int cols,
                                int rows);
    tile_cfg_t c;
    wide_cost_percent = 25;
    c                 = base_cfg(name, seed, 3, level, 8, 16);
    c.w_census        = 15;
    c.w_ad            = 15;
    c.ad_thresh       = 255;
    c.slope           = 255;
    c.trunc           = 32767;
    c.half_resolution = half_resolution;
    run_at(c, 0, 0, cols, rows);

    c                 = base_cfg($sformatf("%s scene", name), seed + 1, 1, level, 4, 64);
    c.w_census        = 15;
    c.w_ad            = 8;
    c.ad_thresh       = 120;
    c.half_resolution = half_resolution;
    run_at(c, 0, 0, cols, rows);
  endtask

  task automatic run_at(tile_cfg_t c, int x0, int y0, int cols, int rows);
    traced   = 1'b0;
    cfg      = c;
    cfg.x0   = x0;
    cfg.y0   = y0;
    cfg.cols = cols;
    cfg.rows = rows;
    run_tile();
  endtask

  // ---------------------------------------------------------------------------
  // Flush with an export beat held
  // ---------------------------------------------------------------------------
  localparam int ExportBackup = 2000;
  localparam int ExportWait = 200_000;
  localparam int FlushQuiet = 200;

  // The boundary side takes no export beat from the tile's start, so the
  // store's records back up behind its first beat. The flush comes once that
  // beat has waited ExportBackup cycles, with the tile still running.
  task automatic wait_held_export();
    int limit;
    limit = cycle + ExportWait;
    while (!bnd_if.exp_valid && cycle < limit) @(negedge clk);
    if (!bnd_if.exp_valid) begin
      fail($sformatf("no export beat offered within %0d cycles", ExportWait));
      return;
    end
    repeat (ExportBackup) @(negedge clk);
    if (!bnd_if.exp_valid || bnd_if.exp_ready) begin
      fail($sformatf("export beat not held in cycle %0d", cycle));
    end
  endtask

  task automatic flush_engine();
    int limit;
    tile_store.flush  <= 1'b1;
    tile_select.flush <= 1'b1;
    @(negedge clk);
    limit = cycle + ExportWait;
    while (!(tile_store.idle && tile_select.idle) && cycle < limit) @(negedge clk);
    if (cycle >= limit) fail("store or selection not idle after the flush");
    repeat (3) @(negedge clk);
    tile_store.flush  <= 1'b0;
    tile_select.flush <= 1'b0;
    @(negedge clk);
  endtask

  task automatic run_flushed(tile_cfg_t c, int tile_width, int outer, int outer_iter, int tile_col,
                             int tile_row);
    int limit;
    export_held = 1'b1;
    fork
      run_traced(c, tile_width, outer, outer_iter, tile_col, tile_row);
      wait_held_export();
    join_any
    disable fork;

    // The tile's drivers stop with the flush
    $display(
        "%s: flush in cycle %0d with side %0d position %0d beat %0d held, %0d zigzags, done %0d",
        tile_name, cycle, bnd_if.exp_side, bnd_if.exp_pos, bnd_if.exp_beat, zigzag_starts,
        store_done);
    tile_store.cmd_valid  <= 1'b0;
    tile_select.cmd_valid <= 1'b0;
    cost_bus.valid        <= 1'b0;
    bnd_if.vert_valid     <= 1'b0;
    bnd_if.horiz_valid    <= 1'b0;
    bnd_if.seed_valid     <= 1'b0;
    flush_engine();

    // Zigzags already launched run to their end
    limit = cycle + ExportWait;
    while ((belief_queue.size() != 0 || msg_queue.size() != 0 || norm_queue.size() != 0)
           && cycle < limit) begin
      @(negedge clk);
    end
    if (cycle >= limit) fail("zigzags left open after the flush");

    // Nothing of the flushed tile leaves the store once the ready returns
    export_held = 1'b0;
    repeat (FlushQuiet) begin
      @(negedge clk);
      if (bnd_if.exp_valid) begin
        fail($sformatf(
             "export beat side %0d position %0d beat %0d offered in cycle %0d after the flush",
             bnd_if.exp_side,
             bnd_if.exp_pos,
             bnd_if.exp_beat,
             cycle
             ));
        break;
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", tile_name, errors);
  endtask

  // Deterministic draws, the same in every simulator
  longint unsigned draw_state;

  function automatic int draw(int low, int high);
    draw_state = draw_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return low + int'((draw_state >> 33) % 64'(longint'(high) - longint'(low) + 1));
  endfunction

  task automatic run_random(int count);
    for (int i = 0; i < count; i++) begin
      tile_cfg_t c;
      int        width;
      int        height;
      int        iterations;
      int        disp_range;
      iterations = 2 * draw(2, 16);
      disp_range = draw(16, 512 / iterations < 128 ? 512 / iterations : 128);
      c = base_cfg(
          $sformatf(
              "random %0d", i
          ),
          draw(
              1, 1000
          ),
          draw(
              0, 3
          ) == 3 ? 3 : draw(
              0, 1
          ),
          draw(
              0, 2
          ),
          iterations,
          disp_range
      );
      c.slope = draw(0, 40);
      c.trunc = draw(0, 3) == 0 ? draw(0, 32767) : draw(10, 400);
      c.census = draw(0, 2);
      c.w_census = draw(0, 15);
      c.w_ad = draw(0, 15);
      c.ad_thresh = draw(0, 255);
      c.conf_scale = draw(0, 255);
      width = level_size(SceneWidth, c.level);
      height = level_size(SceneHeight, c.level);
      c.cols = draw(1, width < 72 ? width : 72);
      c.rows = draw(1, height < TileHeight[c.level] ? height : TileHeight[c.level]);
      c.x0 = draw(0, width - c.cols);
      c.y0 = draw(0, height - c.rows);
      c.overlap = 2 * draw(0, 3);
      if (c.cols <= c.overlap || c.rows <= c.overlap) c.overlap = 0;
      run_at(c, c.x0, c.y0, c.cols, c.rows);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog and test sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    wait (cycle >= watchdog_cycles);
    $display(
        "%s: %0d zigzags, %0d cost beats taken, store done %0d, select done %0d, %0d writes open",
        tile_name, zigzag_starts, cost_beats_sent, store_done, select_done, writes_open);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

  string case_name;
  int    random_tiles;
  int    draw_seed;

  initial begin
    tile_cfg_t c;
    tile_cfg_t tiles[$];

    if (!$value$plusargs("case=%s", case_name)) case_name = "t8_l64";
    if (!$value$plusargs("tiles=%d", random_tiles)) random_tiles = 6;
    if (!$value$plusargs("tile_seed=%d", draw_seed)) draw_seed = 1;
    cost_gaps             = $test$plusargs("cost_gaps");
    boundary_gaps         = $test$plusargs("boundary_gaps");
    // A message sent across a zero edge has no slot and is never read, so it is
    // checked only on request
    skip_zero_out         = !$test$plusargs("check_zero_out");
    draw_state            = longint'(draw_seed);
    export_held           = 1'b0;
    cost_interval         = 1;
    wide_cost_percent     = 0;
    cost_bound_expected   = 1'b0;
    ahead_valid           = 1'b0;
    command_taken         = 1'b0;

    // Idle scheduler, cost channel and write port
    tile_store.cmd_valid  = 1'b0;
    tile_store.cmd        = '0;
    tile_store.desc       = '0;
    tile_store.flush      = 1'b0;
    tile_select.cmd_valid = 1'b0;
    tile_select.cmd       = '0;
    tile_select.desc      = '0;
    tile_select.flush     = 1'b0;
    cost_bus.valid        = 1'b0;
    cost_bus.level        = '0;
    cost_bus.row          = '0;
    cost_bus.col          = '0;
    cost_bus.col_count    = '0;
    cost_bus.d_base       = '0;
    cost_bus.cost         = '0;
    cost_bus.last         = 1'b0;

    rst_n                 = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    $display("case %s, %0d register hops to the lane groups", case_name, ChainHops);

    case (case_name)
      "t8_l64": begin
        c = base_cfg("t8_l64", 1, 0, 0, 8, 64);
        run_at(c, 40, 16, 64, 64);
        run_at(c, 192, 64, 64, 64);
      end
      "t4_l128": begin
        c = base_cfg("t4_l128", 2, 1, 0, 4, 128);
        run_at(c, 0, 0, 48, 64);
        run_at(c, 150, 70, 40, 58);
      end
      "t32_l16": begin
        c = base_cfg("t32_l16", 3, 0, 0, 32, 16);
        run_at(c, 20, 0, 32, 64);
        run_at(c, 224, 100, 32, 28);
      end
      "t4_l16": begin
        // Zigzags back to back with final nodes in every other one
        c = base_cfg("t4_l16", 12, 0, 0, 4, 16);
        run_at(c, 20, 0, 64, 64);
        run_at(c, 150, 60, 48, 64);
      end
      "edge": begin
        // No overlap, so that tiles of one column or one row are legal last tiles
        c = base_cfg("edge", 4, 0, 0, 8, 32);
        c.overlap = 0;
        run_at(c, 100, 10, 3, 20);
        run_at(c, 255, 0, 1, 64);
        run_at(c, 0, 120, 7, 8);
        run_at(c, 17, 33, 5, 1);
        c = base_cfg("edge level 1", 4, 1, 1, 8, 32);
        run_at(c, 121, 30, 7, 34);
        c.overlap = 6;
        run_at(c, 0, 0, 7, 64);
      end
      "flat": begin
        // Constant images: costs 0 but 255 where x - d < 0
        c = base_cfg("flat", 5, 2, 0, 8, 64);
        run_at(c, 0, 0, 64, 64);
        c = base_cfg("flat level 2", 5, 2, 2, 8, 64);
        run_at(c, 8, 0, 40, 32);
      end
      "max_cost": begin
        // Noise at full weights: costs near 255 at level 0, 32767 at level 4
        c           = base_cfg("max_cost", 6, 3, 4, 8, 16);
        c.w_census  = 15;
        c.w_ad      = 15;
        c.ad_thresh = 255;
        c.slope     = 255;
        c.trunc     = 32767;
        run_at(c, 0, 0, 16, 8);
        c.level = 3;
        c.slope = 0;
        run_at(c, 2, 0, 30, 16);
      end
      "export_flush": begin
        // The middle tile of tile_ov4, flushed with its exports backed up,
        // then run again in full and followed by its second outer iteration
        c = base_cfg("export_flush", 7, 0, 0, 8, 64);
        run_flushed(c, 48, 2, 1, 1, 1);
        run_traced(c, 48, 2, 1, 1, 1);
        run_traced(c, 48, 2, 2, 1, 1);
      end
      "tile_ov4": begin
        // A middle tile: every side starts from the initial message and
        // exports, then imports and writes maps
        c = base_cfg("tile_ov4", 7, 0, 0, 8, 64);
        run_traced(c, 48, 2, 1, 1, 1);
        run_traced(c, 48, 2, 2, 1, 1);
      end
      "tile_ov0": begin
        c = base_cfg("tile_ov0", 8, 1, 0, 8, 32);
        c.overlap = 0;
        run_traced(c, 40, 3, 2, 2, 1);
        run_traced(c, 40, 3, 2, 0, 0);
        run_traced(c, 40, 3, 3, 6, 1);
      end
      "tile_edges": begin
        c = base_cfg("tile_edges", 9, 0, 1, 4, 128);
        c.overlap = 6;
        run_traced(c, 20, 3, 2, 0, 0);
        run_traced(c, 20, 3, 2, 6, 0);
        run_traced(c, 20, 3, 2, 8, 0);
      end
      "tile_long": begin
        // North and south records of 2048 columns, in and out
        SceneWidth = 2048;
        MapStride = 4096;
        c = base_cfg("tile_long", 10, 0, 0, 4, 16);
        run_traced(c, 2048, 3, 2, 0, 1);
      end
      "tile_seeded": begin
        // The finer level of a two-level hierarchical job: seeded interior
        // and initial sides, then seeded interior with imports
        c = base_cfg("tile_seeded", 11, 0, 0, 8, 32);
        c.algorithm = 2;
        c.levels    = 2;
        run_traced(c, 48, 2, 1, 1, 1);
        run_traced(c, 48, 2, 2, 2, 0);
        c.overlap = 0;
        c.slope   = 3;
        c.trunc   = 40;
        run_traced(c, 40, 2, 1, 6, 1);
      end
      "costbound_l128_t4_r21": begin
        // Edge tiles of 21 rows at levels 2 and 1 with a cost beat every fourth
        // cycle, so that the first zigzag of every step waits for its pair
        cost_interval       = 4;
        cost_bound_expected = 1'b1;
        c                   = base_cfg("costbound level 2", 21, 1, 2, 4, 128);
        run_at(c, 10, 11, 24, 21);
        c = base_cfg("costbound level 1", 22, 0, 1, 4, 128);
        run_at(c, 100, 43, 24, 21);
      end
      "heights_ns": begin
        // Tile rows of 64, 64 and 21 rows at OV = 4
        SceneHeight = 141;
        c = base_cfg("heights_ns", 23, 0, 0, 4, 32);
        tiles.push_back(traced_cfg(c, 32, 3, 1, 2, 1));
        tiles.push_back(traced_cfg(c, 32, 3, 1, 2, 2));
        tiles.push_back(traced_cfg(c, 32, 3, 2, 2, 0));
        tiles.push_back(traced_cfg(c, 32, 3, 2, 2, 2));
        tiles.push_back(traced_cfg(c, 32, 3, 2, 2, 1));
        run_traced_chain(tiles);
      end
      // The specification limits OV to less than half of H(l) at every level
      // of a job, so levels 3 and 4 take their largest legal overlap
      "tile_levels_ov0": run_level_tiles("tile_levels_ov0", 25, 0, 0, 0);
      "tile_levels_ov10": run_level_tiles("tile_levels_ov10", 29, 10, 6, 2);
      "max_cost_l2": run_wide_costs("max_cost level 2", 33, 2, 0, 40, 32);
      "max_cost_l3": run_wide_costs("max_cost level 3", 35, 3, 0, 32, 16);
      "max_cost_l4_half": run_wide_costs("max_cost level 4", 37, 4, 1, 16, 8);
      "seeded_hier": begin
        // Level 1 of a half-resolution job of three levels, ending on a
        // 25-row edge tile, and level 2 of a four-level job
        SceneHeight = 170;
        c = base_cfg("seeded_hier level 1", 41, 0, 1, 8, 32);
        c.algorithm = 2;
        c.levels    = 3;
        run_traced(c, 48, 3, 1, 1, 0);
        run_traced(c, 48, 3, 2, 2, 1);
        c = base_cfg("seeded_hier level 2", 43, 1, 2, 8, 32);
        c.algorithm = 2;
        c.levels    = 4;
        run_traced(c, 24, 3, 1, 1, 0);
        run_traced(c, 24, 3, 2, 0, 1);
      end
      "random": run_random(random_tiles);
      default:  $fatal(1, "unknown case %s", case_name);
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
