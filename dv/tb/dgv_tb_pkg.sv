// =============================================================================
// dgv_tb_pkg.sv  Top-level testbench package, model imports and job class
// =============================================================================

// Testbench arithmetic mixes int, longint and bus widths, and keeps whole words
// of which it reads only some bits
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// The classes live in the package that uses them
/* verilator lint_off DECLFILENAME */

package dgv_tb_pkg;
  import dgv_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model over DPI
  // ---------------------------------------------------------------------------
  import "DPI-C" function int dgv_dpi_check_desc(input int regs[128]);
  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);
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
  import "DPI-C" function void dgv_dpi_run(
    input int regs[128],
    input int double_mode
  );
  import "DPI-C" function int dgv_dpi_disp(
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_conf(
    input int x,
    input int y
  );
  import "DPI-C" function void dgv_dpi_set_result(
    input int x,
    input int y,
    input int disp
  );
  import "DPI-C" function int dgv_dpi_accuracy(input int tolerance_x16);
  import "DPI-C" function int dgv_dpi_boundary_region(
    input int level,
    input int parity,
    input int horizontal
  );
  import "DPI-C" function int dgv_dpi_seed_region(
    input int regs [128],
    input int level
  );
  import "DPI-C" function int dgv_dpi_boundary_shape(
    input int level,
    input int horizontal,
    input int what
  );
  import "DPI-C" function int dgv_dpi_boundary_value(
    input int level,
    input int parity,
    input int horizontal,
    input int border,
    input int tile,
    input int direction,
    input int position,
    input int index
  );

  // ---------------------------------------------------------------------------
  // Register image
  // ---------------------------------------------------------------------------
  localparam int RegImageWords = 128;
  localparam int RegImageBase = 'h100;

  typedef int reg_image_t[RegImageWords];

  // Scene kinds of the model
  localparam int SceneRandomDot = 0;
  localparam int SceneTextured = 1;
  localparam int SceneFlat = 2;
  localparam int SceneNoise = 3;

  // AXI responses
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  function automatic int reg_index(input logic [AxilAddrWidth-1:0] offset);
    return (int'(offset) - RegImageBase) / 4;
  endfunction

  // Descriptor registers that exist, in offset order
  function automatic bit is_descriptor_reg(input int offset);
    if (offset >= 'h100 && offset <= 'h128) return 1;
    if (offset >= 'h130 && offset <= 'h140) return 1;
    if (offset >= 'h148 && offset <= 'h150) return 1;
    if (offset >= 'h158 && offset <= 'h160) return 1;
    if (offset >= 'h168 && offset <= 'h170) return 1;
    if (offset >= 'h180 && offset <= 'h1A0) return 1;
    if (offset >= 'h1C0 && offset <= 'h1DC) return 1;
    return 0;
  endfunction

  // Bits a descriptor register stores
  function automatic logic [31:0] descriptor_mask(input int offset);
    case (offset)
      'h100: return 32'h0000_FFFF;
      'h104: return 32'h07FF_0FFF;
      'h108: return 32'h0000_3373;
      'h10C: return 32'h0000_3FFF;
      'h110: return 32'h0000_FFFF;
      'h114: return 32'h7FFF_00FF;
      'h118: return 32'h000F_FFFF;
      'h11C: return 32'h0FFF_0FFF;
      'h120: return 32'h0FFF_0FFF;
      'h124: return 32'h001F_0FFF;
      'h128: return 32'h0000_FFFF;
      'h134, 'h13C, 'h14C, 'h15C, 'h16C: return 32'h0000_00FF;
      default: return is_descriptor_reg(offset) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  function automatic longint ceil_div(input longint a, input longint b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint round_up(input longint a, input longint b);
    return ceil_div(a, b) * b;
  endfunction

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return a > b ? a : b;
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int random_even(input int low, input int high);
    return 2 * random_range((low + 1) / 2, high / 2);
  endfunction

  // Tile count along one axis
  function automatic int tile_count(input int size, input int zone, input int overlap);
    if (size <= zone) return 1;
    return int'(ceil_div(size - overlap, zone - overlap));
  endfunction

  // Sum of the tile extents along one axis
  function automatic longint tile_extent_sum(input int size, input int zone, input int overlap);
    int     count = tile_count(size, zone, overlap);
    longint sum = 0;
    for (int i = 0; i < count; i++) begin
      sum += min_int(zone, size - i * (zone - overlap));
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  class dgv_tb_job;
    // Descriptor fields
    int         job_id;
    int         width;
    int         height;
    int         algorithm;
    int         levels;
    int         half_res;
    int         median_en;
    int         census;
    int         disp_range;
    int         iterations;
    int         w_census;
    int         w_ad;
    int         ad_thresh;
    int         slope;
    int         trunc;
    int         outer              [     NumLevels];
    int         tile_width         [     NumLevels];
    int         overlap;
    int         uniq_thresh;
    int         conf_scale;
    longint     left_base;
    longint     right_base;
    longint     disp_base;
    longint     conf_base;
    longint     scratch_base;
    longint     img_stride;
    longint     disp_stride;
    longint     conf_stride;
    longint     scratch_size;
    int         spatial_lut        [SpatialEntries];
    int         range_lut          [  RangeEntries];

    // Scene
    int         scene_seed;
    int         scene_kind;
    int         scene_max_disp;

    // Expected outcome and what was seen
    int         expect_status;
    bit         check_maps;
    bit         placed;
    longint     submit_cycle;
    longint     done_cycle;
    longint     comp_cycles;
    longint     comp_updates;
    int         comp_status;
    int         accuracy_tolerance;

    reg_image_t regs;

    function new();
      job_id     = 0;
      width      = 64;
      height     = 32;
      algorithm  = AlgoBlock;
      levels     = 1;
      half_res   = 0;
      median_en  = 0;
      census     = Census5x5;
      disp_range = 16;
      iterations = 4;
      w_census   = 4;
      w_ad       = 2;
      ad_thresh  = 32;
      slope      = 8;
      trunc      = 64;
      for (int l = 0; l < NumLevels; l++) begin
        outer[l]      = 1;
        tile_width[l] = 64;
      end
      overlap      = 0;
      uniq_thresh  = 0;
      conf_scale   = 16;
      left_base    = 0;
      right_base   = 0;
      disp_base    = 0;
      conf_base    = 0;
      scratch_base = 0;
      img_stride   = 0;
      disp_stride  = 0;
      conf_stride  = 0;
      scratch_size = 0;
      default_luts();
      scene_seed         = 1;
      scene_kind         = SceneRandomDot;
      scene_max_disp     = 12;
      expect_status      = StatusOk;
      check_maps         = 1;
      placed             = 0;
      submit_cycle       = 0;
      done_cycle         = 0;
      comp_cycles        = 0;
      comp_updates       = 0;
      comp_status        = -1;
      accuracy_tolerance = 0;
    endfunction

    // Copy of the descriptor, placement and scene; the outcome starts afresh
    function dgv_tb_job clone();
      dgv_tb_job copy = new();
      copy.job_id             = job_id;
      copy.width              = width;
      copy.height             = height;
      copy.algorithm          = algorithm;
      copy.levels             = levels;
      copy.half_res           = half_res;
      copy.median_en          = median_en;
      copy.census             = census;
      copy.disp_range         = disp_range;
      copy.iterations         = iterations;
      copy.w_census           = w_census;
      copy.w_ad               = w_ad;
      copy.ad_thresh          = ad_thresh;
      copy.slope              = slope;
      copy.trunc              = trunc;
      copy.outer              = outer;
      copy.tile_width         = tile_width;
      copy.overlap            = overlap;
      copy.uniq_thresh        = uniq_thresh;
      copy.conf_scale         = conf_scale;
      copy.left_base          = left_base;
      copy.right_base         = right_base;
      copy.disp_base          = disp_base;
      copy.conf_base          = conf_base;
      copy.scratch_base       = scratch_base;
      copy.img_stride         = img_stride;
      copy.disp_stride        = disp_stride;
      copy.conf_stride        = conf_stride;
      copy.scratch_size       = scratch_size;
      copy.spatial_lut        = spatial_lut;
      copy.range_lut          = range_lut;
      copy.scene_seed         = scene_seed;
      copy.scene_kind         = scene_kind;
      copy.scene_max_disp     = scene_max_disp;
      copy.check_maps         = check_maps;
      copy.accuracy_tolerance = accuracy_tolerance;
      copy.pack();
      return copy;
    endfunction

    // Spatial weights fall with the distance to the low-resolution centre
    function void default_luts();
      int weight[2][3] = '{'{2, 4, 1}, '{1, 4, 2}};
      for (int phase = 0; phase < 4; phase++) begin
        for (int k = 0; k < 9; k++) begin
          spatial_lut[phase*9+k] = 4 * weight[phase&1][k%3] * weight[phase>>1][k/3];
        end
      end
      for (int r = 0; r < RangeEntries; r++) begin
        range_lut[r] = 255 >> (r / 4);
      end
    endfunction

    function void random_luts();
      for (int i = 0; i < SpatialEntries; i++) spatial_lut[i] = int'($urandom_range(255));
      for (int i = 0; i < RangeEntries; i++) range_lut[i] = int'($urandom_range(255));
    endfunction

    // Levels the job runs
    function int finest_level();
      return half_res;
    endfunction

    function int job_levels();
      return algorithm == AlgoHierarchical ? levels : 1;
    endfunction

    function int level_width(input int level);
      int size = width;
      for (int l = 0; l < level; l++) size = (size + 1) / 2;
      return size;
    endfunction

    function int level_height(input int level);
      int size = height;
      for (int l = 0; l < level; l++) size = (size + 1) / 2;
      return size;
    endfunction

    function bit has_post_pass();
      return half_res != 0 || median_en != 0 || uniq_thresh > 0;
    endfunction

    // Node updates: every sweep updates each node of its tile T/2 times
    function longint expected_updates();
      longint total = 0;
      int     first = finest_level();
      for (int l = first; l < first + job_levels(); l++) begin
        longint columns = tile_extent_sum(level_width(l), tile_width[l], overlap);
        longint rows = tile_extent_sum(level_height(l), TileHeight[l], overlap);
        longint sweeps = algorithm == AlgoBlock ? 1 : outer[l];
        total += sweeps * (iterations / 2) * columns * rows;
      end
      return total;
    endfunction

    // Cycle bound for the watchdog: four times the PE work at full use, plus the pixel
    // traffic with 16 bursts of four beats in flight
    function longint cycle_bound(input int read_latency);
      longint work = expected_updates() * (2 * disp_range + 8) / 128;
      longint pixels = longint'(width) * height;
      longint beats = pixels / 2;
      return 20_000 + 4 * work + 4 * pixels + beats * (read_latency + 16) / 16;
    endfunction

    // A level of at least 8 columns by 4 rows
    function bit level_fits(input int level);
      return level_width(level) >= MinLevelWidth && level_height(level) >= MinLevelHeight;
    endfunction

    // Legal random parameters for a small frame
    function void randomize_legal(input int algorithm_mask, input int max_width,
                                  input int max_height, input bit post_pass = 1);
      int allowed[$];
      for (int a = 0; a < 3; a++) if (algorithm_mask[a]) allowed.push_back(a);
      algorithm = allowed[$urandom_range(allowed.size()-1)];
      width     = random_range(MinWidth, max_width);
      height    = random_range(MinHeight, max_height);
      half_res  = 0;
      levels    = 1;
      if (algorithm == AlgoHierarchical) begin
        levels = random_range(1, 3);
        while (levels > 1 && !level_fits(levels - 1)) levels--;
      end
      if (post_pass && $urandom_range(7) == 0) begin
        half_res = 1;
        if (!level_fits(finest_level() + job_levels() - 1)) half_res = 0;
      end
      median_en  = post_pass && $urandom_range(3) == 0;
      census     = random_range(0, 2);
      disp_range = random_range(MinDisp, 64);
      iterations = random_even(MinIter, min_int(MaxIter, MaxIterDisp / disp_range));
      w_census   = random_range(0, 15);
      w_ad       = random_range(0, 15);
      ad_thresh  = random_range(0, 255);
      slope      = random_range(0, 64);
      trunc      = random_range(0, 2000);
      for (int l = 0; l < NumLevels; l++) begin
        outer[l]      = random_range(1, 3);
        tile_width[l] = random_even(MinTileWidth, max_int(MinTileWidth, level_width(l)));
      end
      overlap = 0;
      if ($urandom_range(1) == 1) begin
        int limit = MaxOverlap;
        for (int l = finest_level(); l < finest_level() + job_levels(); l++) begin
          limit = min_int(limit, (TileHeight[l] / 2) - 1);
          limit = min_int(limit, (tile_width[l] / 2) - 1);
        end
        overlap = limit >= 2 ? random_even(2, limit) : 0;
      end
      uniq_thresh    = post_pass && $urandom_range(3) == 0 ? random_range(1, 40) : 0;
      conf_scale     = random_range(0, 255);
      scene_kind     = random_range(0, 1);
      scene_max_disp = random_range(1, disp_range - 1);
      scene_seed     = int'($urandom);
      if (half_res != 0 && $urandom_range(1) == 1) random_luts();
      else default_luts();
    endfunction

    // Register image, offsets 0x100 up
    function void pack();
      foreach (regs[i]) regs[i] = 0;
      regs[reg_index(RegJobId)] = job_id & 'hFFFF;
      regs[reg_index(RegFrame)] = (width & 'hFFF) | ((height & 'h7FF) << 16);
      regs[reg_index(RegAlgo)] = (algorithm & 3) | ((levels & 7) << 4) | ((half_res & 1) << 8) |
          ((median_en & 1) << 9) | ((census & 3) << 12);
      regs[reg_index(RegDisp)] = (disp_range & 'hFF) | ((iterations & 'h3F) << 8);
      regs[reg_index(RegCost)] = (w_census & 'hF) | ((w_ad & 'hF) << 4) | ((ad_thresh & 'hFF) << 8);
      regs[reg_index(RegSmooth)] = (slope & 'hFF) | ((trunc & 'h7FFF) << 16);
      regs[reg_index(RegOuter)] = 0;
      for (int l = 0; l < NumLevels; l++) begin
        regs[reg_index(RegOuter)] |= (outer[l] & 'hF) << (4 * l);
      end
      regs[reg_index(RegTile01)]      = (tile_width[0] & 'hFFF) | ((tile_width[1] & 'hFFF) << 16);
      regs[reg_index(RegTile23)]      = (tile_width[2] & 'hFFF) | ((tile_width[3] & 'hFFF) << 16);
      regs[reg_index(RegTile4)]       = (tile_width[4] & 'hFFF) | ((overlap & 'h1F) << 16);
      regs[reg_index(RegPost)]        = (uniq_thresh & 'hFF) | ((conf_scale & 'hFF) << 8);
      regs[reg_index(RegLeftBaseLo)]  = int'(left_base[31:0]);
      regs[reg_index(RegLeftBaseHi)]  = int'(left_base[39:32]);
      regs[reg_index(RegRightBaseLo)] = int'(right_base[31:0]);
      regs[reg_index(RegRightBaseHi)] = int'(right_base[39:32]);
      regs[reg_index(RegImgStride)]   = int'(img_stride[31:0]);
      regs[reg_index(RegDispBaseLo)]  = int'(disp_base[31:0]);
      regs[reg_index(RegDispBaseHi)]  = int'(disp_base[39:32]);
      regs[reg_index(RegDispStride)]  = int'(disp_stride[31:0]);
      regs[reg_index(RegConfBaseLo)]  = int'(conf_base[31:0]);
      regs[reg_index(RegConfBaseHi)]  = int'(conf_base[39:32]);
      regs[reg_index(RegConfStride)]  = int'(conf_stride[31:0]);
      regs[reg_index(RegScratchLo)]   = int'(scratch_base[31:0]);
      regs[reg_index(RegScratchHi)]   = int'(scratch_base[39:32]);
      regs[reg_index(RegScratchSize)] = int'(scratch_size[31:0]);
      for (int i = 0; i < SpatialEntries; i++) begin
        regs[reg_index(RegSpatialLut)+i/4] |= (spatial_lut[i] & 'hFF) << (8 * (i % 4));
      end
      for (int i = 0; i < RangeEntries; i++) begin
        regs[reg_index(RegRangeLut)+i/4] |= (range_lut[i] & 'hFF) << (8 * (i % 4));
      end
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "job %0d: %0dx%0d algo %0d N %0d half %0d median %0d census %0d L %0d T %0d",
          job_id,
          width,
          height,
          algorithm,
          levels,
          half_res,
          median_en,
          census,
          disp_range,
          iterations
      );
      text = {
        text,
        $sformatf(
            " wc %0d wad %0d adt %0d s %0d K %0d OV %0d uniq %0d cs %0d",
            w_census,
            w_ad,
            ad_thresh,
            slope,
            trunc,
            overlap,
            uniq_thresh,
            conf_scale
        )
      };
      text = {
        text,
        $sformatf(
            " outer %0d,%0d,%0d,%0d,%0d tw %0d,%0d,%0d,%0d,%0d",
            outer[0],
            outer[1],
            outer[2],
            outer[3],
            outer[4],
            tile_width[0],
            tile_width[1],
            tile_width[2],
            tile_width[3],
            tile_width[4]
        )
      };
      text = {text, $sformatf(" scene %0d/%0d/%0d", scene_kind, scene_seed, scene_max_disp)};
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Memory, register driver, environment and sequences
  // ---------------------------------------------------------------------------
  `include "dgv_tb_axi_mem.svh"
  `include "dgv_tb_axil_driver.svh"
  `include "dgv_tb_env.svh"
  `include "dgv_tb_tests.svh"

endpackage
