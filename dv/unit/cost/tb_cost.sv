// =============================================================================
// tb_cost.sv  Unit testbench of the cost channel and the pyramid unit
// =============================================================================

// Testbench arithmetic mixes int, longint and bus widths, and keeps whole words
// of which it reads only some bits
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// Monitors and models update their state in place within one clocked process
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off PROCASSINIT */

// The channel reads a model scene from a memory with random latency and
// interleaved beats. Every level-0 beat of the channel and every beat of the
// pyramid is compared with the reference model's data cost, and the order,
// column counts and last flags are checked against the tile walk. The tiles
// of each level follow the job's tile grid.
module tb_cost;
  import dgv_pkg::*;

  import "DPI-C" function void dgv_dpi_scene(
    input int seed,
    input int kind,
    input int width,
    input int height,
    input int max_disp
  );
  import "DPI-C" function int dgv_dpi_scene_pixel(
    input int image,
    input int x,
    input int y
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
  import "DPI-C" function int dgv_dpi_cost(
    input int level,
    input int x,
    input int y,
    input int d
  );

  localparam int TagWidth = 8;
  localparam int MaxErrorsShown = 20;
  localparam int Regs = 128;
  localparam int Columns = CostLanes;

  // Read footprint: 64-byte chunks under the 9x7 census window, in which the
  // smaller windows are also formed
  localparam int ChunkBytes = 64;
  localparam int WindowHalfCols = 4;
  localparam int WindowHalfRows = 3;
  localparam longint ImageSpacing = 64'h10_0000;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int width;
  int height;
  int disp_range;
  int census;
  int w_census;
  int w_ad;
  int ad_thresh;
  int scene_kind;
  int seed;
  int level_low;
  int level_high;
  int tile_width;
  int level_tile_width[5];
  int overlap;
  int latency;
  int in_flight;
  int req_ready_percent;
  int out_ready_percent;
  int beat_percent;
  int flush_after;
  int stride_pad;
  int watchdog;
  int check_rate;
  int check_reads;
  int reset_after;
  longint left_base;
  longint right_base;
  longint image_base;
  int image_base_given;
  int stride;

  initial begin
    if (!$value$plusargs("W=%d", width)) width = 100;
    if (!$value$plusargs("H=%d", height)) height = 40;
    if (!$value$plusargs("L=%d", disp_range)) disp_range = 24;
    if (!$value$plusargs("census=%d", census)) census = 2;
    if (!$value$plusargs("wc=%d", w_census)) w_census = 4;
    if (!$value$plusargs("wa=%d", w_ad)) w_ad = 2;
    if (!$value$plusargs("thresh=%d", ad_thresh)) ad_thresh = 40;
    if (!$value$plusargs("kind=%d", scene_kind)) scene_kind = 1;
    if (!$value$plusargs("level_low=%d", level_low)) level_low = 0;
    if (!$value$plusargs("level_high=%d", level_high)) level_high = 0;
    if (!$value$plusargs("tw=%d", tile_width)) tile_width = 32;
    foreach (level_tile_width[level]) begin
      if (!$value$plusargs($sformatf("tw%0d=%%d", level), level_tile_width[level])) begin
        level_tile_width[level] = tile_width;
      end
    end
    if (!$value$plusargs("ov=%d", overlap)) overlap = 4;
    if (!$value$plusargs("latency=%d", latency)) latency = 30;
    if (!$value$plusargs("inflight=%d", in_flight)) in_flight = 16;
    if (!$value$plusargs("req_ready=%d", req_ready_percent)) req_ready_percent = 70;
    if (!$value$plusargs("out_ready=%d", out_ready_percent)) out_ready_percent = 80;
    if (!$value$plusargs("beat_rate=%d", beat_percent)) beat_percent = 100;
    if (!$value$plusargs("flush_after=%d", flush_after)) flush_after = 0;
    if (!$value$plusargs("stride_pad=%d", stride_pad)) stride_pad = 48;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 4_000_000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Steady-state issue rate at levels 0 to 2, checked against ceil(L/8) per row
    if (!$value$plusargs("check_rate=%d", check_rate)) check_rate = 0;
    if (!$value$plusargs("check_reads=%d", check_reads)) check_reads = 0;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    // Left image base in hex, with the right image 1 MB above it
    image_base_given = $value$plusargs("base=%h", image_base);
  end

  // ---------------------------------------------------------------------------
  // Clock, reset and the units
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  dgv_tile_if cost_tile ();
  dgv_tile_if pyramid_tile ();
  dgv_rd_if #(.TagWidth(TagWidth)) img_rd ();
  dgv_cost_if #(.Columns(CostLanes)) level0 ();
  dgv_cost_if #(.Columns(2)) level_cost ();

  dgv_cost u_cost (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (cost_tile),
      .img_rd  (img_rd),
      .cost_out(level0)
  );

  dgv_pyramid u_pyramid (
      .clk     (clk),
      .rst_n   (rst_n),
      .tile    (pyramid_tile),
      .cost_in (level0),
      .cost_out(level_cost)
  );

  tb_cost_mem #(
      .TagWidth(TagWidth)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (img_rd)
  );

  int errors;

  function automatic void fail(string text);
    if (errors < MaxErrorsShown) $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Job, scene and model costs
  // ---------------------------------------------------------------------------
  job_desc_t desc;
  int        regs        [Regs];
  int        group_count;

  function automatic int level_size(int size, int level);
    return (size + (1 << level) - 1) >> level;
  endfunction

  task automatic setup_job();
    desc = '0;
    desc.width = XWidth'(width);
    desc.height = YWidth'(height);
    desc.census = census_e'(census);
    desc.disp_range = DispCntWidth'(disp_range);
    desc.iterations = IterWidth'(4);
    desc.w_census = WeightWidth'(w_census);
    desc.w_ad = WeightWidth'(w_ad);
    desc.ad_thresh = PixelWidth'(ad_thresh);

    stride = ((width + 15) / 16) * 16 + ((stride_pad / 16) * 16);
    if (image_base_given != 0) begin
      left_base  = image_base;
      right_base = image_base + ImageSpacing;
      if (left_base % 16 != 0 || longint'(stride) * height > ImageSpacing
          || right_base + ImageSpacing > (64'd1 << AddrWidth)) begin
        $fatal(1,
               "base %h is not 16-byte aligned, or the images overlap or leave the address space",
               image_base);
      end
    end else begin
      left_base  = 64'h0012_3450_0000 + 64'(16 * $urandom_range(3, 250));
      right_base = left_base + longint'(stride) * height + 64'(16 * $urandom_range(1, 97)) + 4096;
    end
    desc.left_base = addr_t'(left_base);
    desc.right_base = addr_t'(right_base);
    desc.img_stride = StrideWidth'(stride);
    group_count = (disp_range + 7) / 8;

    dgv_dpi_scene(seed, scene_kind, width, height, disp_range);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        u_mem.write_byte(left_base + longint'(y) * stride + x, 8'(dgv_dpi_scene_pixel(0, x, y)));
        u_mem.write_byte(right_base + longint'(y) * stride + x, 8'(dgv_dpi_scene_pixel(1, x, y)));
      end
    end
    u_mem.add_region(left_base, longint'(height - 1) * stride + ((width + 15) / 16) * 16);
    u_mem.add_region(right_base, longint'(height - 1) * stride + ((width + 15) / 16) * 16);

    // Register image of the job. A one-node block sweep makes the model build its
    // cost planes up to the highest level tested, which dgv_dpi_cost then reads.
    foreach (regs[index]) regs[index] = 0;
    regs[(RegFrame-RegJobId)/4]  = width | (height << 16);
    regs[(RegAlgo-RegJobId)/4]   = (1 << 4) | (census << 12);
    regs[(RegDisp-RegJobId)/4]   = disp_range | (4 << 8);
    regs[(RegCost-RegJobId)/4]   = w_census | (w_ad << 4) | (ad_thresh << 8);
    regs[(RegSmooth-RegJobId)/4] = 8 | (200 << 16);
    dgv_dpi_tile(regs, level_high, 0, 0, 1, 1, 0);
    if (dgv_dpi_cost(level_high, 0, 0, 0) < 0) begin
      $fatal(1, "the model has no level-%0d costs", level_high);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tile grid
  // ---------------------------------------------------------------------------
  tile_cmd_t tiles[$];

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int tile_count(int size, int extent);
    if (size <= extent) return 1;
    return (size - overlap + (extent - overlap) - 1) / (extent - overlap);
  endfunction

  task automatic make_tiles();
    tiles.delete();
    for (int level = level_low; level <= level_high; level++) begin
      int level_width;
      int level_height;
      int columns;
      int rows;
      level_width  = level_size(width, level);
      level_height = level_size(height, level);
      columns      = tile_count(level_width, level_tile_width[level]);
      rows         = tile_count(level_height, TileHeight[level]);
      for (int tile_row = 0; tile_row < rows; tile_row++) begin
        for (int tile_col = 0; tile_col < columns; tile_col++) begin
          tile_cmd_t cmd;
          int        x0;
          int        y0;
          cmd = '0;
          x0 = tile_col * (level_tile_width[level] - overlap);
          y0 = tile_row * (TileHeight[level] - overlap);
          cmd.level = LevelWidth'(level);
          cmd.x0 = XWidth'(x0);
          cmd.y0 = YWidth'(y0);
          cmd.cols = XWidth'(min_int(level_width - x0, level_tile_width[level]));
          cmd.rows = (RowWidth + 1)'(min_int(level_height - y0, TileHeight[level]));
          cmd.level_width = XWidth'(level_width);
          cmd.level_height = YWidth'(level_height);
          cmd.tile_col = XWidth'(tile_col);
          cmd.tile_row = YWidth'(tile_row);
          tiles.push_back(cmd);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected beat order
  // ---------------------------------------------------------------------------
  typedef struct {
    int level;
    int row;
    int col;
    int col_count;
    int d_base;
    bit last;
    int image_row;
    int pair_rows;
    bit pair_end;
  } beat_t;

  beat_t level0_expect[$];
  beat_t level_expect [$];

  function automatic string beat_text(int level, int row, int col, int count, int d_base, bit last);
    return $sformatf("level %0d row %0d col %0d count %0d d %0d last %0d", level, row, col, count,
                     d_base, last);
  endfunction

  task automatic expect_tile(tile_cmd_t cmd);
    int level;
    int scale;
    int pairs;
    int first_row;
    int rows0;
    int passes;
    int pass_cols;
    level     = int'(cmd.level);
    scale     = 1 << level;
    pairs     = (int'(cmd.cols) + 1) / 2;
    first_row = int'(cmd.y0) * scale;
    rows0     = int'(cmd.rows) * scale;
    if (rows0 > height - first_row) rows0 = height - first_row;
    passes    = (level < 3) ? 1 : (1 << (level - 2));
    pass_cols = (level < 2) ? 2 * scale : 8;
    for (int pair = 0; pair < pairs; pair++) begin
      int pair_col;
      pair_col = (int'(cmd.x0) + 2 * pair) * scale;
      for (int row = 0; row < rows0; row++) begin
        for (int pass = 0; pass < passes; pass++) begin
          for (int group = 0; group < group_count; group++) begin
            beat_t beat;
            int    col;
            col = pair_col + 8 * pass;
            beat.level = level;
            beat.row = row;
            beat.col = col;
            beat.col_count  = (col >= width) ? 0 : (width - col < pass_cols) ? width - col
                                                                             : pass_cols;
            beat.d_base = 8 * group;
            beat.last       = pair == pairs - 1 && row == rows0 - 1 && pass == passes - 1
                           && group == group_count - 1;
            beat.image_row = first_row + row;
            beat.pair_rows = rows0 * passes;
            beat.pair_end = row == rows0 - 1 && pass == passes - 1 && group == group_count - 1;
            level0_expect.push_back(beat);
          end
        end
      end
      for (int row = 0; row < (level == 0 ? rows0 : int'(cmd.rows)); row++) begin
        for (int group = 0; group < group_count; group++) begin
          beat_t beat;
          int    col;
          col = (level == 0) ? pair_col : int'(cmd.x0) + 2 * pair;
          beat.level = level;
          beat.row = row;
          beat.col = col;
          beat.col_count = (col + 1 < level_size(width, level)) ? 2 : 1;
          beat.d_base = 8 * group;
          beat.last      = pair == pairs - 1 && group == group_count - 1
                         && row == (level == 0 ? rows0 : int'(cmd.rows)) - 1;
          beat.image_row = int'(cmd.y0) + row;
          level_expect.push_back(beat);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected reads
  // ---------------------------------------------------------------------------
  // Beats of one image row from the chunk that holds column low to the chunk
  // that holds column high, cut at the row's last 16-byte word
  function automatic longint span_beats(int low, int high);
    int row_end;
    int first;
    int last;
    row_end = ((width + BeatBytes - 1) / BeatBytes) * BeatBytes;
    if (low < 0) low = 0;
    if (high > width - 1) high = width - 1;
    first = (low / ChunkBytes) * ChunkBytes;
    last  = (high / ChunkBytes + 1) * ChunkBytes;
    if (last > row_end) last = row_end;
    return longint'((last - first) / BeatBytes);
  endfunction

  // The census windows of a tile's level-0 columns, in the left image and up to
  // L - 1 columns further left in the right image, over the tile's rows and the
  // halo rows around them. A halo row outside the image is read again from the
  // edge row.
  function automatic longint tile_read_beats(tile_cmd_t cmd);
    int     scale;
    int     first_col;
    int     last_col;
    int     rows0;
    longint left_beats;
    longint right_beats;
    scale     = 1 << int'(cmd.level);
    first_col = int'(cmd.x0) * scale;
    last_col  = first_col + ((int'(cmd.cols) + 1) / 2) * 2 * scale - 1;
    rows0     = int'(cmd.rows) * scale;
    if (rows0 > height - int'(cmd.y0) * scale) rows0 = height - int'(cmd.y0) * scale;
    left_beats = span_beats(first_col - WindowHalfCols, last_col + WindowHalfCols);
    right_beats =
        span_beats(first_col - disp_range + 1 - WindowHalfCols, last_col + WindowHalfCols);
    return longint'(rows0 + 2 * WindowHalfRows) * (left_beats + right_beats);
  endfunction

  // ---------------------------------------------------------------------------
  // Command drivers
  // ---------------------------------------------------------------------------
  int cost_sent;
  int pyramid_sent;
  int cost_done;
  int pyramid_done;
  bit driving;

  always @(posedge clk) begin
    if (!rst_n || cost_tile.flush) begin
      cost_tile.cmd_valid <= 1'b0;
    end else if (driving) begin
      if (cost_tile.cmd_valid && cost_tile.cmd_ready) begin
        cost_sent = cost_sent + 1;
      end
      if (cost_sent < tiles.size() && $urandom_range(99) < 90) begin
        cost_tile.cmd_valid <= 1'b1;
        cost_tile.cmd       <= tiles[cost_sent];
      end else if (!(cost_tile.cmd_valid && !cost_tile.cmd_ready)) begin
        cost_tile.cmd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || pyramid_tile.flush) begin
      pyramid_tile.cmd_valid <= 1'b0;
    end else if (driving) begin
      if (pyramid_tile.cmd_valid && pyramid_tile.cmd_ready) begin
        pyramid_sent = pyramid_sent + 1;
      end
      if (pyramid_sent < tiles.size() && $urandom_range(99) < 90) begin
        pyramid_tile.cmd_valid <= 1'b1;
        pyramid_tile.cmd       <= tiles[pyramid_sent];
      end else if (!(pyramid_tile.cmd_valid && !pyramid_tile.cmd_ready)) begin
        pyramid_tile.cmd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !cost_tile.flush && cost_tile.done) cost_done++;
    if (rst_n && !pyramid_tile.flush && pyramid_tile.done) pyramid_done++;
    if (rst_n && (cost_tile.updates != '0 || pyramid_tile.updates != '0)) begin
      fail("a cost unit reports node updates");
    end
  end

  assign cost_tile.desc    = desc;
  assign pyramid_tile.desc = desc;

  // ---------------------------------------------------------------------------
  // Level-0 scoreboard and throughput
  // ---------------------------------------------------------------------------
  longint level0_beats;
  longint level0_values;
  longint pair_cycles   [5];
  longint pair_rows     [5];
  longint pair_count    [5];
  longint last_pair_end;
  bit     pair_follows;

  always @(posedge clk) begin
    if (rst_n && !cost_tile.flush && level0.valid && level0.ready) begin
      beat_t expected;
      if (level0_expect.size() == 0) begin
        fail($sformatf("level-0 beat row %0d col %0d beyond the tiles", level0.row, level0.col));
      end else begin
        expected = level0_expect.pop_front();
        if (int'(level0.level) != expected.level || int'(level0.row) != expected.row
            || int'(level0.col) != expected.col || int'(level0.col_count) != expected.col_count
            || int'(level0.d_base) != expected.d_base || level0.last != expected.last) begin
          fail({
               "level-0 beat ",
               beat_text(
                   int'(level0.level),
                   int'(level0.row),
                   int'(level0.col),
                   int'(level0.col_count),
                   int'(level0.d_base),
                   level0.last
               ),
               ", expected ",
               beat_text(
                   expected.level,
                   expected.row,
                   expected.col,
                   expected.col_count,
                   expected.d_base,
                   expected.last
               )
               });
        end
        for (int column = 0; column < expected.col_count; column++) begin
          for (int lane = 0; lane < CostLanes; lane++) begin
            int d;
            int model;
            d = expected.d_base + lane;
            if (d < disp_range) begin
              model = dgv_dpi_cost(0, expected.col + column, expected.image_row, d);
              level0_values++;
              if (int'(level0.cost[column][lane]) != model) begin
                fail($sformatf(
                     "level-0 cost x %0d y %0d d %0d is %0d, model %0d",
                     expected.col + column,
                     expected.image_row,
                     d,
                     level0.cost[column][lane],
                     model
                     ));
              end
            end
          end
        end
        if (expected.pair_end) begin
          if (pair_follows) begin
            pair_cycles[expected.level] += cycle - last_pair_end;
            pair_rows[expected.level] += expected.pair_rows;
            pair_count[expected.level]++;
          end
          pair_follows  = !expected.last;
          last_pair_end = cycle;
        end
      end
      level0_beats++;
    end
  end

  // ---------------------------------------------------------------------------
  // Pyramid scoreboard
  // ---------------------------------------------------------------------------
  longint level_beats;
  longint level_values;

  always @(posedge clk) begin
    if (rst_n && !pyramid_tile.flush && level_cost.valid && level_cost.ready) begin
      beat_t expected;
      if (level_expect.size() == 0) begin
        fail($sformatf(
             "pyramid beat row %0d col %0d beyond the tiles", level_cost.row, level_cost.col));
      end else begin
        expected = level_expect.pop_front();
        if (int'(level_cost.level) != expected.level || int'(level_cost.row) != expected.row
            || int'(level_cost.col) != expected.col
            || int'(level_cost.col_count) != expected.col_count
            || int'(level_cost.d_base) != expected.d_base
            || level_cost.last != expected.last) begin
          fail({
               "pyramid beat ",
               beat_text(
                   int'(level_cost.level),
                   int'(level_cost.row),
                   int'(level_cost.col),
                   int'(level_cost.col_count),
                   int'(level_cost.d_base),
                   level_cost.last
               ),
               ", expected ",
               beat_text(
                   expected.level,
                   expected.row,
                   expected.col,
                   expected.col_count,
                   expected.d_base,
                   expected.last
               )
               });
        end
        for (int column = 0; column < expected.col_count; column++) begin
          for (int lane = 0; lane < CostLanes; lane++) begin
            int d;
            int model;
            d = expected.d_base + lane;
            if (d < disp_range) begin
              model = dgv_dpi_cost(expected.level, expected.col + column, expected.image_row, d);
              level_values++;
              if (int'(level_cost.cost[column][lane]) != model) begin
                fail($sformatf(
                     "level-%0d cost x %0d y %0d d %0d is %0d, model %0d",
                     expected.level,
                     expected.col + column,
                     expected.image_row,
                     d,
                     level_cost.cost[column][lane],
                     model
                     ));
              end
            end
          end
        end
      end
      level_beats++;
    end
  end

  always @(posedge clk) begin
    level_cost.ready <= (out_ready_percent >= 100) || ($urandom_range(99) < out_ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  // As the scheduler does, the flush lasts until the reads in flight are back,
  // and the read DMA takes no request meanwhile
  task automatic flush_units();
    cost_tile.flush    <= 1'b1;
    pyramid_tile.flush <= 1'b1;
    u_mem.stopped = 1'b1;
    u_mem.drop_unsent();
    @(posedge clk);
    while (!(cost_tile.idle && pyramid_tile.idle && u_mem.idle())) @(posedge clk);
    cost_tile.flush    <= 1'b0;
    pyramid_tile.flush <= 1'b0;
    u_mem.stopped = 1'b0;
    @(posedge clk);
  endtask

  // A reset of one cycle, in the cycle after the pyramid takes a beat. The
  // memory model is reset with the units and forgets its reads, as the
  // interconnect does.
  task automatic pulse_reset();
    do @(negedge clk); while (!(level0.valid && level0.ready));
    @(negedge clk);
    driving = 1'b0;
    rst_n   = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    if (!cost_tile.idle || !pyramid_tile.idle)
      fail("units not idle in the first cycle after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic run_tiles();
    level0_expect.delete();
    level_expect.delete();
    foreach (tiles[index]) expect_tile(tiles[index]);
    cost_sent    = 0;
    pyramid_sent = 0;
    cost_done    = 0;
    pyramid_done = 0;
    pair_follows = 1'b0;
    driving      = 1'b1;
  endtask

  longint start_cycle;
  longint start_beats;
  longint ideal_cycles;
  longint expected_beats;

  initial begin
    void'($urandom(seed));
    rst_n                  = 1'b0;
    driving                = 1'b0;
    errors                 = 0;
    cost_tile.cmd_valid    = 1'b0;
    cost_tile.flush        = 1'b0;
    pyramid_tile.cmd_valid = 1'b0;
    pyramid_tile.flush     = 1'b0;
    u_mem.mean_latency     = latency;
    u_mem.max_in_flight    = in_flight;
    u_mem.ready_percent    = req_ready_percent;
    u_mem.beat_percent     = beat_percent;

    setup_job();
    make_tiles();
    $display(
        "tb_cost: %0dx%0d L %0d census %0d weights %0d %0d thresh %0d, levels %0d..%0d, %0d tiles",
        width, height, disp_range, census, w_census, w_ad, ad_thresh, level_low, level_high,
        tiles.size());

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // A flush part way through the first tiles, then the whole set again
    if (flush_after > 0) begin
      run_tiles();
      wait (level0_beats >= flush_after);
      @(posedge clk);
      driving = 1'b0;
      flush_units();
      $display("tb_cost: flushed after %0d level-0 beats", level0_beats);
    end

    // A one-cycle reset part way through the first tiles, then the whole set again
    if (reset_after > 0) begin
      run_tiles();
      wait (level0_beats >= reset_after);
      pulse_reset();
      $display("tb_cost: reset after %0d level-0 beats", level0_beats);
    end

    start_cycle = cycle;
    start_beats = u_mem.beats;
    run_tiles();
    wait (cost_done == tiles.size() && pyramid_done == tiles.size());
    driving = 1'b0;
    repeat (20) @(posedge clk);

    if (level0_expect.size() != 0)
      fail($sformatf("%0d level-0 beats missing", level0_expect.size()));
    if (level_expect.size() != 0) fail($sformatf("%0d pyramid beats missing", level_expect.size()));
    if (!cost_tile.idle || !pyramid_tile.idle) fail("units not idle at the end");
    if (!u_mem.idle()) fail("reads outstanding at the end");
    errors += u_mem.errors;

    ideal_cycles = 0;
    foreach (tiles[index]) begin
      int scale;
      int rows0;
      scale = 1 << int'(tiles[index].level);
      rows0 = int'(tiles[index].rows) * scale;
      if (rows0 > height - int'(tiles[index].y0) * scale)
        rows0 = height - int'(tiles[index].y0) * scale;
      ideal_cycles += longint'((int'(tiles[index].cols) + 1) / 2) * rows0 * group_count
                    * ((tiles[index].level < 3) ? 1 : (1 << (int'(tiles[index].level) - 2)));
    end
    $display("tb_cost: %0d level-0 beats, %0d values; %0d pyramid beats, %0d values", level0_beats,
             level0_values, level_beats, level_values);
    $display("tb_cost: %0d reads, %0d beats, %0d reads below four beats", u_mem.requests,
             u_mem.beats, u_mem.short_requests);
    $display("tb_cost: %0d cycles for %0d issue cycles of work (%0d%%), ceil(L/8) = %0d",
             cycle - start_cycle, ideal_cycles, 100 * ideal_cycles / (cycle - start_cycle),
             group_count);
    for (int level = 0; level < 5; level++) begin
      if (pair_count[level] != 0) begin
        $display("tb_cost: level %0d, %0d pairs past a tile's first: %0.2f cycles per row and pass",
                 level, pair_count[level], real'(pair_cycles[level]) / real'(pair_rows[level]));
      end
    end

    if (check_rate != 0) begin
      for (int level = 0; level < 3; level++) begin
        if (pair_count[level] != 0
            && 100 * pair_cycles[level] > 101 * pair_rows[level] * group_count) begin
          fail($sformatf("level %0d runs below one row per ceil(L/8) cycles", level));
        end
      end
    end

    if (check_reads != 0) begin
      expected_beats = 0;
      foreach (tiles[index]) expected_beats += tile_read_beats(tiles[index]);
      if (u_mem.beats - start_beats != expected_beats) begin
        fail($sformatf(
             "%0d beats read for the tiles, %0d expected", u_mem.beats - start_beats, expected_beats
             ));
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_cost failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles (%0d of %0d tiles done)", watchdog, cost_done,
           tiles.size());
  end

endmodule
