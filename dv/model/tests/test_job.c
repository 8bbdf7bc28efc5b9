/* =============================================================================
 * test_job.c  Checks of tiles, descriptors, post-pass and whole jobs
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"
#include "test_util.h"

/* -----------------------------------------------------------------------------
 * Tile grid
 * ----------------------------------------------------------------------------- */
static void test_tile_grid(void)
{
  dgv_span_t span;

  /* 116 rows, H 64, OV 8: n = ceil((116 - 8) / 56) = 2 */
  CHECK_EQ(dgv_tile_count(116, 64, 8), 2);

  /* tile 0: 0..63, core 0..63 - 4 = 59 */
  dgv_tile_span(116, 64, 8, 0, &span);
  CHECK_EQ(span.start, 0);
  CHECK_EQ(span.start + span.extent - 1, 63);
  CHECK_EQ(span.core_start, 0);
  CHECK_EQ(span.core_end, 59);

  /* tile 1: start 56, extent min(64, 60) = 60, 56..115, core 56 + 4 = 60..115 */
  dgv_tile_span(116, 64, 8, 1, &span);
  CHECK_EQ(span.start, 56);
  CHECK_EQ(span.start + span.extent - 1, 115);
  CHECK_EQ(span.core_start, 60);
  CHECK_EQ(span.core_end, 115);

  /* a level no larger than the tile is one tile */
  CHECK_EQ(dgv_tile_count(64, 64, 8), 1);
  CHECK_EQ(dgv_tile_count(20, 64, 0), 1);
  /* 800 rows, OV 0: 12 tiles of 64 and one of 32 */
  CHECK_EQ(dgv_tile_count(800, 64, 0), 13);
  dgv_tile_span(800, 64, 0, 12, &span);
  CHECK_EQ(span.extent, 32);
}

/* Property: for every size, tile and overlap the cores cover each node exactly once */
static void test_cores_tile_once(void)
{
  int bad = 0;
  for (int size = 4; size <= 300; size++) {
    for (int tile = 8; tile <= 80; tile += 4) {
      for (int overlap = 0; overlap < tile / 2 && overlap <= 30; overlap += 2) {
        int count = dgv_tile_count(size, tile, overlap);
        unsigned char cover[300] = {0};
        for (int i = 0; i < count; i++) {
          dgv_span_t span;
          dgv_tile_span(size, tile, overlap, i, &span);
          if (span.extent <= overlap && count > 1) bad++;
          if (span.core_start < span.start || span.core_end >= span.start + span.extent) bad++;
          for (int node = span.core_start; node <= span.core_end; node++) cover[node]++;
        }
        for (int node = 0; node < size; node++)
          if (cover[node] != 1) bad++;
      }
    }
  }
  CHECK_EQ(bad, 0);
}

/* -----------------------------------------------------------------------------
 * Descriptor check and scratch size
 * ----------------------------------------------------------------------------- */
static void valid_desc(dgv_desc_t *desc)
{
  memset(desc, 0, sizeof(*desc));
  desc->width = 100;
  desc->height = 40;
  desc->algorithm = DGV_ALGO_HIER;
  desc->levels = 2;
  desc->median_en = 1;
  desc->census = DGV_CENSUS_5X5;
  desc->disp_range = 16;
  desc->iterations = 4;
  desc->outer[0] = 2;
  desc->outer[1] = 2;
  desc->tile_width[0] = 32;
  desc->tile_width[1] = 16;
  desc->overlap = 4;
  desc->img_stride = 112;
  desc->disp_stride = 208;
  desc->conf_stride = 112;
  desc->left_base = 0x1000;
  desc->right_base = 0x2000;
  desc->disp_base = 0x10000000A0ull;
  desc->conf_base = 0x30;
  desc->scratch_base = 0x8000000000ull;
  desc->scratch_size = 106496;
}

static void test_scratch_size(void)
{
  dgv_desc_t desc;
  valid_desc(&desc);

  /* R = 16 * ceil(17 / 8) = 48 */
  /* level 0, 100x40: nx = ceil(96 / 28) = 4, ny = 1 */
  /* vertical 3 * 1 * 2 * 64 * 48 = 18432 -> 20480, twice: 40960 */
  /* level 1, 50x20: nx = ceil(46 / 12) = 4, ny = 1, the same: 40960 */
  /* seed map of level 1: 64 * 20 = 1280 -> 4096 */
  /* raw disparity 208 * 40 = 8320 -> 12288, raw confidence 112 * 40 = 4480 -> 8192 */
  /* 40960 + 40960 + 4096 + 12288 + 8192 = 106496 */
  CHECK_EQ(dgv_scratch_size(&desc), 106496);

  /* 256x128 tile-based, L 64, tw 64, OV 8, no post-pass */
  /* R = 16 * 9 = 144, nx 5, ny 3 */
  /* vertical 4 * 3 * 2 * 64 * 144 = 221184, horizontal 2 * 5 * 2 * 64 * 144 = 184320 */
  /* (221184 + 184320) * 2 = 811008 */
  desc.width = 256;
  desc.height = 128;
  desc.algorithm = DGV_ALGO_TILE;
  desc.median_en = 0;
  desc.disp_range = 64;
  desc.tile_width[0] = 64;
  desc.overlap = 8;
  CHECK_EQ(dgv_scratch_size(&desc), 811008);

  /* block-based at full resolution without post-pass */
  desc.algorithm = DGV_ALGO_BLOCK;
  CHECK_EQ(dgv_scratch_size(&desc), 0);
}

static void test_reject_codes(void)
{
  dgv_desc_t desc;

#define EXPECT_REASON(change, reason) \
  do {                                \
    valid_desc(&desc);                \
    change;                           \
    CHECK_EQ(dgv_desc_check(&desc), reason); \
  } while (0)

  EXPECT_REASON((void)0, DGV_REASON_NONE);
  EXPECT_REASON(desc.algorithm = 3, DGV_REASON_ALGORITHM);
  EXPECT_REASON((desc.algorithm = 3, desc.width = 10), DGV_REASON_ALGORITHM);
  EXPECT_REASON(desc.width = 63, DGV_REASON_FRAME_SIZE);
  EXPECT_REASON(desc.height = 1281, DGV_REASON_FRAME_SIZE);
  EXPECT_REASON((desc.width = 2049, desc.disp_range = 0), DGV_REASON_FRAME_SIZE);
  EXPECT_REASON(desc.disp_range = 15, DGV_REASON_RANGE_L);
  EXPECT_REASON(desc.disp_range = 129, DGV_REASON_RANGE_L);
  EXPECT_REASON(desc.iterations = 5, DGV_REASON_ITER_T);
  EXPECT_REASON(desc.iterations = 2, DGV_REASON_ITER_T);
  EXPECT_REASON(desc.iterations = 34, DGV_REASON_ITER_T);
  /* 32 * 17 = 544 > 512 */
  EXPECT_REASON((desc.iterations = 32, desc.disp_range = 17), DGV_REASON_TL_PRODUCT);
  EXPECT_REASON((desc.iterations = 32, desc.disp_range = 16), DGV_REASON_NONE);
  EXPECT_REASON(desc.census = 3, DGV_REASON_CENSUS);
  EXPECT_REASON(desc.levels = 0, DGV_REASON_LEVELS);
  EXPECT_REASON(desc.levels = 5, DGV_REASON_LEVELS);
  /* tile-based ignores N */
  EXPECT_REASON((desc.algorithm = DGV_ALGO_TILE, desc.levels = 7, desc.scratch_size = 1 << 20),
                DGV_REASON_NONE);
  /* 64x32 half resolution, N 4: level 4 is 4x2 */
  EXPECT_REASON((desc.width = 64, desc.height = 32, desc.half_res = 1, desc.levels = 4),
                DGV_REASON_LEVELS);
  EXPECT_REASON(desc.outer[1] = 0, DGV_REASON_OUTER);
  /* block-based ignores outer */
  EXPECT_REASON((desc.algorithm = DGV_ALGO_BLOCK, desc.outer[0] = 0), DGV_REASON_NONE);
  /* outer of a level not run */
  EXPECT_REASON(desc.outer[2] = 0, DGV_REASON_NONE);
  EXPECT_REASON(desc.tile_width[0] = 17, DGV_REASON_TILE_WIDTH);
  EXPECT_REASON(desc.tile_width[1] = 14, DGV_REASON_TILE_WIDTH);
  EXPECT_REASON(desc.tile_width[0] = 2050, DGV_REASON_TILE_WIDTH);
  EXPECT_REASON(desc.overlap = 3, DGV_REASON_OVERLAP);
  /* 8 >= tw[1] / 2 = 8 */
  EXPECT_REASON(desc.overlap = 8, DGV_REASON_OVERLAP);
  /* R6: 1280x800, N 4, OV 16: 16 >= H_3 / 2 = 8 */
  EXPECT_REASON((desc.width = 1280, desc.height = 800, desc.levels = 4, desc.outer[2] = 1,
                 desc.outer[3] = 1, desc.tile_width[0] = 256, desc.tile_width[1] = 64,
                 desc.tile_width[2] = 64, desc.tile_width[3] = 64, desc.overlap = 16),
                DGV_REASON_OVERLAP);
  EXPECT_REASON(desc.left_base = 0x1008, DGV_REASON_ALIGN);
  EXPECT_REASON(desc.scratch_base = 0x8000000004ull, DGV_REASON_ALIGN);
  EXPECT_REASON(desc.img_stride = 120, DGV_REASON_ALIGN);
  EXPECT_REASON(desc.img_stride = 96, DGV_REASON_ALIGN);
  /* 2 * 100 = 200 > 192 */
  EXPECT_REASON(desc.disp_stride = 192, DGV_REASON_ALIGN);
  EXPECT_REASON(desc.conf_stride = 104, DGV_REASON_ALIGN);
  EXPECT_REASON(desc.scratch_size = 106495, DGV_REASON_SCRATCH);
  EXPECT_REASON((desc.scratch_size = 0, desc.overlap = 5), DGV_REASON_OVERLAP);
#undef EXPECT_REASON
}

static void test_register_image(void)
{
  dgv_desc_t desc;
  dgv_desc_t decoded;
  uint32_t regs[DGV_REGS];

  valid_desc(&desc);
  desc.job_id = 0xBEEF;
  desc.slope = 200;
  desc.trunc = 32767;
  desc.uniq_thresh = 7;
  desc.conf_scale = 9;
  desc.outer[4] = 15;
  desc.tile_width[4] = 2048;
  for (int i = 0; i < 36; i++) desc.spatial_lut[i / 9][i % 9] = (uint8_t)(i + 1);
  for (int i = 0; i < 32; i++) desc.range_lut[i] = (uint8_t)(255 - i);
  dgv_desc_encode(&desc, regs);

  /* FRAME: width 100 in [11:0], height 40 in [26:16] */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_FRAME)], (40u << 16) | 100u);
  /* ALGO: algorithm 2, N 2 at [6:4], median at [9] */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_ALGO)], 2u | (2u << 4) | (1u << 9));
  /* SMOOTH: K in [30:16] */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_SMOOTH)], 200u | (32767u << 16));
  /* OUTER: 2, 2, 0, 0, 15 */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_OUTER)], 0xF0022u);
  /* DISP_BASE 0x10_000000A0: lo then hi */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_DISP_BASE)], 0xA0u);
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_DISP_BASE) + 1], 0x10u);
  /* SPATIAL_LUT entry 0..3 in the first word, little-endian */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_SPATIAL_LUT)], 0x04030201u);
  /* entry 35 = phase 3, k 8 at byte 3 of word 8 */
  CHECK_EQ(regs[DGV_REG_INDEX(DGV_REG_SPATIAL_LUT) + 8], 36u << 24 | 35u << 16 | 34u << 8 | 33u);
  CHECK_EQ(DGV_REG_INDEX(DGV_REG_RANGE_LUT), 48);

  dgv_desc_decode(regs, &decoded);
  CHECK(memcmp(&desc, &decoded, sizeof(desc)) == 0);
}

/* -----------------------------------------------------------------------------
 * Post-filter and upsampler
 * ----------------------------------------------------------------------------- */
static void test_median(void)
{
  dgv_desc_t desc;
  dgv_map_t raw;
  dgv_map_t out;

  memset(&desc, 0, sizeof(desc));
  desc.median_en = 1;
  desc.uniq_thresh = 10;
  dgv_map_alloc(&raw, 3, 3);

  /* 16 32 48 / 64 80 96 / 112 128 144, conf 20, (2, 0) conf 5 */
  for (int i = 0; i < 9; i++) {
    raw.disp[i] = (uint16_t)(16 * (i + 1));
    raw.conf[i] = 20;
    raw.disp_real[i] = i + 1;
    raw.conf_real[i] = 20;
  }
  raw.conf[2] = 5;
  raw.conf_real[2] = 5;
  dgv_postfilter(&desc, 0, &raw, &out);

  /* (2, 0) below threshold: invalid */
  CHECK_EQ(out.disp[2], 0xFFFF);
  CHECK_EQ(out.conf[2], 0);
  /* centre: 16 32 64 80 96 112 128 144 F, 5th = 96 */
  CHECK_EQ(out.disp[4], 96);
  CHECK_EQ(out.conf[4], 20);
  /* (0, 0): 16 16 16 16 32 32 64 64 80, 5th = 32 */
  CHECK_EQ(out.disp[0], 32);
  /* (1, 0): 16 16 32 32 64 80 96 F F, 5th = 64 */
  CHECK_EQ(out.disp[1], 64);
  dgv_map_free(&out);

  /* double mode follows the same order */
  dgv_postfilter(&desc, 1, &raw, &out);
  CHECK(out.disp_real[2] < 0.0);
  CHECK(out.disp_real[4] == 6.0);
  CHECK(out.disp_real[1] == 4.0);
  dgv_map_free(&out);

  /* five invalid neighbours make a valid centre invalid */
  for (int i = 0; i < 9; i++) raw.conf[i] = (i == 4 || i > 6) ? 20 : 1;
  dgv_postfilter(&desc, 0, &raw, &out);
  CHECK_EQ(out.disp[4], 0xFFFF);
  CHECK_EQ(out.conf[4], 0);
  dgv_map_free(&out);
  dgv_map_free(&raw);
}

static void test_upsample(void)
{
  dgv_desc_t desc;
  dgv_scene_t scene;
  dgv_map_t low;
  dgv_map_t out;

  memset(&desc, 0, sizeof(desc));
  for (int phase = 0; phase < 4; phase++)
    for (int k = 0; k < 9; k++) desc.spatial_lut[phase][k] = (uint8_t)(k + 1);
  desc.range_lut[0] = 2;
  dgv_scene_make(&scene, 1, DGV_SCENE_FLAT, 4, 4, 16);
  for (int i = 0; i < 16; i++) scene.left[i] = 100;

  /* low map 2x2: 16 32 / 48 F */
  dgv_map_alloc(&low, 2, 2);
  static const uint16_t codes[4] = {16, 32, 48, 0xFFFF};
  for (int i = 0; i < 4; i++) {
    low.disp[i] = codes[i];
    low.conf[i] = (uint8_t)(10 * (i + 1));
    low.disp_real[i] = codes[i] == 0xFFFF ? -1.0 : codes[i] / 16.0;
    low.conf_real[i] = low.conf[i];
  }
  low.conf[3] = 0;
  dgv_upsample(&desc, &scene, 0, &low, &out);

  /* guide flat: ridx 0, w = 2 (k + 1) */
  /* (0, 0): k 0 1 3 4 -> 16, k 2 5 -> 32, k 6 7 -> 48, k 8 invalid */
  /* den = 2 + 4 + 6 + 8 + 10 + 12 + 14 + 16 = 72 */
  /* num = 16 * 24 + 32 * 18 + 48 * 30 = 2400, 2400 / 72 = 33.3 -> 33 */
  CHECK_EQ(out.disp[0], 33);
  CHECK_EQ(out.conf[0], 10);
  /* (3, 3): k 0 -> 16, k 1 2 -> 32, k 3 6 -> 48, others invalid */
  /* den = 2 + 4 + 6 + 8 + 14 = 34, num = 32 + 320 + 1056 = 1408 -> 41 */
  CHECK_EQ(out.disp[15], 41);
  CHECK_EQ(out.conf[15], 0);
  dgv_map_free(&out);

  /* an empty range LUT leaves no weight: invalid */
  desc.range_lut[0] = 0;
  dgv_upsample(&desc, &scene, 0, &low, &out);
  CHECK_EQ(out.disp[5], 0xFFFF);
  dgv_map_free(&out);
  dgv_map_free(&low);
  dgv_scene_free(&scene);
}

/* -----------------------------------------------------------------------------
 * Node update properties
 * ----------------------------------------------------------------------------- */
static unsigned long long random_state = 12345;

static int random_int(int low, int high)
{
  random_state = random_state * 6364136223846793005ull + 1442695040888963407ull;
  return low + (int)((random_state >> 33) % (unsigned long long)(high - low + 1));
}

static void test_pass_direction(void)
{
  int differ = 0;
  for (int trial = 0; trial < 2000; trial++) {
    int32_t cost[DGV_MAX_DISP];
    int16_t msg[DGV_EDGES][DGV_MAX_DISP];
    int16_t norm[DGV_EDGES];
    int16_t out_a[DGV_EDGES][DGV_MAX_DISP], out_b[DGV_EDGES][DGV_MAX_DISP];
    int16_t norm_a[DGV_EDGES], norm_b[DGV_EDGES];
    int16_t total_a[DGV_MAX_DISP], total_b[DGV_MAX_DISP];
    int L = random_int(16, 128);
    int wide = trial % 3 == 0;
    int slope = random_int(0, 255);
    int trunc = random_int(0, 32767);

    for (int d = 0; d < DGV_MAX_DISP; d++) {
      cost[d] = random_int(0, wide ? 32767 : 1020);
      for (int j = 0; j < DGV_EDGES; j++)
        msg[j][d] = (int16_t)(wide ? random_int(-32768, 32767) : random_int(-500, 2000));
    }
    for (int j = 0; j < DGV_EDGES; j++)
      norm[j] = (int16_t)(wide ? random_int(-32768, 32767) : random_int(-300, 300));
    unsigned mask = (unsigned)random_int(0, 15);
    dgv_node_update(L, slope, trunc, 0, cost, msg, norm, mask, out_a, norm_a, total_a);
    dgv_node_update(L, slope, trunc, 1, cost, msg, norm, mask, out_b, norm_b, total_b);
    if (memcmp(out_a, out_b, sizeof(out_a)) || memcmp(norm_a, norm_b, sizeof(norm_a)) ||
        memcmp(total_a, total_b, (size_t)L * sizeof(int16_t)))
      differ++;
  }
  CHECK_EQ(differ, 0);
}

/* The envelope equals min over d' of h(d') + s |d - d'| when nothing saturates */
static void test_envelope_definition(void)
{
  int wrong = 0;
  for (int trial = 0; trial < 300; trial++) {
    int32_t cost[DGV_MAX_DISP];
    int16_t msg[DGV_EDGES][DGV_MAX_DISP] = {{0}};
    int16_t norm[DGV_EDGES] = {0, 0, 0, 0};
    int16_t out[DGV_EDGES][DGV_MAX_DISP];
    int16_t out_norm[DGV_EDGES];
    int16_t total[DGV_MAX_DISP];
    int L = random_int(16, 64);
    int slope = random_int(1, 40);
    int trunc = random_int(10, 400);
    for (int d = 0; d < L; d++) cost[d] = random_int(0, 255);
    dgv_node_update(L, slope, trunc, trial & 1, cost, msg, norm, 0xF, out, out_norm, total);
    int hmin = cost[0];
    for (int d = 1; d < L; d++) hmin = cost[d] < hmin ? cost[d] : hmin;
    for (int d = 0; d < L; d++) {
      int best = hmin + trunc;
      for (int e = 0; e < L; e++) {
        int value = cost[e] + slope * abs(d - e);
        if (value < best) best = value;
      }
      if (out[0][d] != best) wrong++;
    }
  }
  CHECK_EQ(wrong, 0);
}

/* -----------------------------------------------------------------------------
 * Whole jobs
 * ----------------------------------------------------------------------------- */
static void job_desc(dgv_desc_t *desc, int width, int height, unsigned algorithm)
{
  memset(desc, 0, sizeof(*desc));
  desc->width = (unsigned)width;
  desc->height = (unsigned)height;
  desc->algorithm = algorithm;
  desc->levels = 2;
  desc->census = DGV_CENSUS_5X5;
  desc->disp_range = 32;
  desc->iterations = 8;
  desc->w_census = 8;
  desc->w_ad = 2;
  desc->ad_thresh = 30;
  desc->slope = 8;
  desc->trunc = 48;
  desc->overlap = 4;
  desc->conf_scale = 16;
  for (int level = 0; level < DGV_LEVELS; level++) {
    desc->outer[level] = 2;
    desc->tile_width[level] = 32;
  }
  desc->img_stride = (uint32_t)((width + 15) & ~15);
  desc->disp_stride = (uint32_t)((2 * width + 15) & ~15);
  desc->conf_stride = desc->img_stride;
  desc->scratch_size = (uint32_t)dgv_scratch_size(desc);
}

static int split_count(const dgv_map_t *fixed, const dgv_map_t *real)
{
  int count = 0;
  for (size_t i = 0; i < (size_t)fixed->width * fixed->height; i++) {
    int fixed_invalid = fixed->disp[i] == DGV_DISP_INVALID;
    if (fixed_invalid != (real->disp_real[i] < 0.0)) {
      count++;
    } else if (!fixed_invalid) {
      double difference = fixed->disp[i] / 16.0 - real->disp_real[i];
      if (difference > 1.0 || difference < -1.0) count++;
    }
  }
  return count;
}

static void test_fixed_vs_double(void)
{
  static const unsigned algorithms[3] = {DGV_ALGO_BLOCK, DGV_ALGO_TILE, DGV_ALGO_HIER};
  dgv_scene_t scene;

  dgv_scene_make(&scene, 7, DGV_SCENE_RANDOM_DOT, 128, 64, 32);
  for (int i = 0; i < 3; i++) {
    dgv_desc_t desc;
    dgv_run_t fixed;
    dgv_run_t real;
    job_desc(&desc, 128, 64, algorithms[i]);
    CHECK_EQ(dgv_desc_check(&desc), 0);
    dgv_run_job(&fixed, &desc, &scene, 0);
    dgv_run_job(&real, &desc, &scene, 1);

    /* at most 1 % of pixels more than one disparity apart */
    int split = split_count(&fixed.final, &real.final);
    printf("fixed vs double, algorithm %u: %d of %d pixels apart\n", algorithms[i], split,
           128 * 64);
    CHECK(split * 100 <= 128 * 64);
    dgv_run_free(&fixed);
    dgv_run_free(&real);
  }
  dgv_scene_free(&scene);
}

/* Tile-based with one outer iteration and no overlap equals block-based */
static void test_tile_one_iteration(void)
{
  dgv_scene_t scene;
  dgv_desc_t desc;
  dgv_run_t block;
  dgv_run_t tile;

  dgv_scene_make(&scene, 3, DGV_SCENE_TEXTURED, 96, 40, 32);
  job_desc(&desc, 96, 40, DGV_ALGO_BLOCK);
  dgv_run_job(&block, &desc, &scene, 0);
  job_desc(&desc, 96, 40, DGV_ALGO_TILE);
  desc.outer[0] = 1;
  desc.scratch_size = (uint32_t)dgv_scratch_size(&desc);
  dgv_run_job(&tile, &desc, &scene, 0);
  CHECK(memcmp(block.final.disp, tile.final.disp, 96 * 40 * sizeof(uint16_t)) == 0);
  CHECK_EQ(block.updates, tile.updates);

  /* a second outer iteration imports and changes the result */
  dgv_run_free(&tile);
  desc.outer[0] = 3;
  dgv_run_job(&tile, &desc, &scene, 0);
  CHECK(memcmp(block.raw.conf, tile.raw.conf, 96 * 40) != 0);
  CHECK_EQ(tile.updates, 3 * block.updates);
  dgv_run_free(&block);
  dgv_run_free(&tile);
  dgv_scene_free(&scene);
}

/* Hierarchical seeds: the coarse seed map is read and changes the fine level */
static void test_seeds_read(void)
{
  dgv_scene_t scene;
  dgv_desc_t desc;
  dgv_run_t seeded;
  dgv_run_t unseeded;

  dgv_scene_make(&scene, 5, DGV_SCENE_RANDOM_DOT, 128, 64, 32);
  job_desc(&desc, 128, 64, DGV_ALGO_HIER);
  desc.half_res = 1;
  desc.tile_width[1] = 32;
  desc.tile_width[2] = 16;
  desc.scratch_size = (uint32_t)dgv_scratch_size(&desc);
  CHECK_EQ(dgv_desc_check(&desc), 0);

  /* R is 80. Level 2 (32x16, TW 16, OV 4) comes first with 3 by 1 tiles, 2 * 2 * 32 * 80 =
   * 10240 bytes, 12288 rounded, per parity. Level 1 (64x32, TW 32) has 3 by 1 tiles,
   * 2 * 2 * 64 * 80 = 20480 per parity. Then the level-2 seed map and the two raw maps. */
  CHECK_EQ(dgv_boundary_region(&desc, 2, 0, 0), 0);
  CHECK_EQ(dgv_boundary_region(&desc, 2, 1, 0), 12288);
  CHECK_EQ(dgv_boundary_region(&desc, 2, 0, 1), -1);
  CHECK_EQ(dgv_boundary_region(&desc, 1, 0, 0), 24576);
  CHECK_EQ(dgv_boundary_region(&desc, 1, 1, 0), 45056);
  CHECK_EQ(dgv_seed_region(&desc, 2), 65536);
  CHECK_EQ(dgv_seed_region(&desc, 1), -1);
  CHECK_EQ(dgv_scratch_size(&desc), 65536 + 4096 + 4096 + 4096);
  dgv_run_job(&seeded, &desc, &scene, 0);
  CHECK(seeded.seed[2] != NULL);
  CHECK(seeded.seed[1] == NULL);
  CHECK_EQ(seeded.raw.width, 64);
  CHECK_EQ(seeded.final.width, 128);

  /* one level at the same finest level, same outer iterations */
  desc.levels = 1;
  desc.scratch_size = (uint32_t)dgv_scratch_size(&desc);
  dgv_run_job(&unseeded, &desc, &scene, 0);
  CHECK(memcmp(seeded.raw.conf, unseeded.raw.conf, 64 * 32) != 0);
  dgv_run_free(&seeded);
  dgv_run_free(&unseeded);
  dgv_scene_free(&scene);
}

/* -----------------------------------------------------------------------------
 * Exchange worked by hand
 * ----------------------------------------------------------------------------- */
/* With s = 0 and L = 16 every message of a node is its smallest data cost h at every d,
 * and its norm is (16 h RECIP(16)) >> 18 = h, so every incoming message is 0 after the
 * norm, every belief equals the data cost, and a record names its sender by value. */
static int smallest_cost(const dgv_run_t *run, int x, int y)
{
  int best = dgv_cost_at(&run->cost[0], x, y, 0);
  for (int d = 1; d < 16; d++) {
    int cost = dgv_cost_at(&run->cost[0], x, y, d);
    if (cost < best) best = cost;
  }
  return best;
}

static void exchange_desc(dgv_desc_t *desc, int overlap)
{
  job_desc(desc, 96, 100, DGV_ALGO_TILE);
  desc->disp_range = 16;
  desc->iterations = 4;
  desc->slope = 0;
  desc->trunc = 100;
  desc->overlap = (unsigned)overlap;
  desc->outer[0] = 3;
  desc->scratch_size = (uint32_t)dgv_scratch_size(desc);
}

/* Wrong records along one side: value d and the norm must both be the sender's h */
static int record_errors(const dgv_run_t *run, const double *records, int count, int vertical,
                         int sender_x, int sender_y)
{
  int wrong = 0;
  for (int pos = 0; pos < count; pos++) {
    int x = vertical ? sender_x : sender_x + pos;
    int y = vertical ? sender_y + pos : sender_y;
    int expect = smallest_cost(run, x, y);
    for (int index = 0; index <= 16; index++)
      wrong += records[(size_t)pos * 17 + index] != (double)expect;
  }
  return wrong;
}

static void test_exchange_by_hand(void)
{
  dgv_scene_t scene;
  dgv_desc_t desc;
  dgv_run_t run;
  dgv_trace_t trace;

  /* OV 4: columns 0-31, 28-59, 56-87, 84-95; rows 0-63, 60-99 */
  dgv_scene_make(&scene, 9, DGV_SCENE_NOISE, 96, 100, 12);
  exchange_desc(&desc, 4);
  CHECK_EQ(dgv_desc_check(&desc), 0);

  /* R 48 bytes: vertical 3 * 2 * 2 * 64 * 48 = 36864, horizontal 1 * 4 * 2 * 32 * 48 = 12288 */
  CHECK_EQ(dgv_scratch_size(&desc), 2 * (36864 + 12288));
  CHECK_EQ(dgv_boundary_region(&desc, 0, 0, 0), 0);
  CHECK_EQ(dgv_boundary_region(&desc, 0, 0, 1), 36864);
  CHECK_EQ(dgv_boundary_region(&desc, 0, 1, 0), 49152);
  CHECK_EQ(dgv_boundary_region(&desc, 0, 1, 1), 86016);
  CHECK_EQ(dgv_boundary_region(&desc, 1, 0, 0), -1);
  CHECK_EQ(dgv_seed_region(&desc, 1), -1);

  /* second outer iteration of tile (1, 1): x0 28, y0 60, 32 by 40 */
  dgv_trace_select(&trace, 0, 2, 1, 1);
  dgv_run_job_traced(&run, &desc, &scene, 0, &trace);
  CHECK(trace.found);
  CHECK_EQ(trace.field[DGV_TRACE_X0], 28);
  CHECK_EQ(trace.field[DGV_TRACE_Y0], 60);
  CHECK_EQ(trace.field[DGV_TRACE_COLS], 32);
  CHECK_EQ(trace.field[DGV_TRACE_ROWS], 40);
  CHECK_EQ(trace.field[DGV_TRACE_NORTH], DGV_SIDE_IMPORT);
  CHECK_EQ(trace.field[DGV_TRACE_EAST], DGV_SIDE_IMPORT);
  CHECK_EQ(trace.field[DGV_TRACE_SOUTH], DGV_SIDE_ZERO);
  CHECK_EQ(trace.field[DGV_TRACE_WEST], DGV_SIDE_IMPORT);
  CHECK_EQ(trace.field[DGV_TRACE_SEEDED], 0);

  /* exports: east (55, y) -> (56, y), west (32, y) -> (31, y), north (x, 64) -> (x, 63) */
  CHECK(trace.exported[DGV_SOUTH] == NULL);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_EAST], 40, 1, 55, 60), 0);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_WEST], 40, 1, 32, 60), 0);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_NORTH], 32, 0, 28, 64), 0);

  /* imports: east export of tile (0, 1) from column 27, west export of tile (2, 1) from
   * column 60, south export of tile (1, 0) from row 59 */
  CHECK(trace.imported[DGV_SOUTH] == NULL);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_WEST], 40, 1, 27, 60), 0);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_EAST], 40, 1, 60, 60), 0);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_NORTH], 32, 0, 28, 59), 0);

  /* a sender one column off would give other records */
  int differ = 0;
  for (int pos = 0; pos < 40; pos++)
    differ += smallest_cost(&run, 27, 60 + pos) != smallest_cost(&run, 28, 60 + pos);
  CHECK(differ > 10);

  int wrong = 0;
  for (int row = 0; row < 40; row++)
    for (int col = 0; col < 32; col++)
      for (int d = 0; d < 16; d++)
        wrong += trace.belief[((size_t)row * 32 + col) * 16 + d] !=
                 dgv_cost_at(&run.cost[0], 28 + col, 60 + row, d);
  CHECK_EQ(wrong, 0);

  /* scratch records: border 0, tile row 1, direction 0 is the east export of tile (0, 1);
   * border 0, tile column 3, direction 1 is the north export of tile (3, 1) from row 64 */
  int value = -1;
  CHECK(dgv_boundary_value(&run, 0, 1, 0, 0, 1, 0, 7, 16, &value));
  CHECK_EQ(value, smallest_cost(&run, 27, 67));
  CHECK(dgv_boundary_value(&run, 0, 0, 1, 0, 3, 1, 11, 3, &value));
  CHECK_EQ(value, smallest_cost(&run, 95, 64));
  CHECK(!dgv_boundary_value(&run, 0, 0, 1, 0, 3, 1, 12, 3, &value));
  CHECK(!dgv_boundary_value(&run, 0, 0, 0, 0, 1, 0, 40, 3, &value));
  dgv_run_free(&run);

  /* the last outer iteration exports nothing, the first imports the initial message */
  dgv_trace_select(&trace, 0, 3, 1, 1);
  dgv_run_job_traced(&run, &desc, &scene, 0, &trace);
  CHECK(trace.found);
  for (int side = 0; side < DGV_EDGES; side++) CHECK(trace.exported[side] == NULL);
  dgv_run_free(&run);
  dgv_trace_free(&trace);

  /* edge tile (3, 0), 12 columns: west export from column 84 + 4 */
  dgv_trace_select(&trace, 0, 1, 3, 0);
  dgv_run_job_traced(&run, &desc, &scene, 0, &trace);
  CHECK_EQ(trace.field[DGV_TRACE_COLS], 12);
  CHECK_EQ(trace.field[DGV_TRACE_WEST], DGV_SIDE_INIT);
  CHECK_EQ(trace.field[DGV_TRACE_SOUTH], DGV_SIDE_INIT);
  CHECK_EQ(trace.field[DGV_TRACE_EAST], DGV_SIDE_ZERO);
  wrong = 0;
  for (int i = 0; i < 64 * 17; i++) wrong += trace.imported[DGV_WEST][i] != 0.0;
  CHECK_EQ(wrong, 0);
  CHECK(trace.exported[DGV_EAST] == NULL);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_WEST], 64, 1, 88, 0), 0);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_SOUTH], 12, 0, 84, 59), 0);
  dgv_run_free(&run);
  dgv_trace_free(&trace);

  /* OV 0: columns 0-31, 32-63, 64-95, rows 0-63, 64-99; the sender is the edge node */
  exchange_desc(&desc, 0);
  CHECK_EQ(dgv_desc_check(&desc), 0);
  dgv_trace_select(&trace, 0, 2, 1, 1);
  dgv_run_job_traced(&run, &desc, &scene, 0, &trace);
  CHECK_EQ(trace.field[DGV_TRACE_X0], 32);
  CHECK_EQ(trace.field[DGV_TRACE_ROWS], 36);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_EAST], 36, 1, 63, 64), 0);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_WEST], 36, 1, 32, 64), 0);
  CHECK_EQ(record_errors(&run, trace.exported[DGV_NORTH], 32, 0, 32, 64), 0);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_WEST], 36, 1, 31, 64), 0);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_EAST], 36, 1, 64, 64), 0);
  CHECK_EQ(record_errors(&run, trace.imported[DGV_NORTH], 32, 0, 32, 63), 0);
  dgv_run_free(&run);
  dgv_trace_free(&trace);
  dgv_scene_free(&scene);
}

/* Block tile sweep: flat texture at the top of the cost range saturates every message */
static void test_flat_tile(void)
{
  dgv_scene_t scene;
  dgv_desc_t desc;
  dgv_cost_plane_t cost[DGV_LEVELS];
  dgv_tile_result_t result;

  /* left 128, right 228: ham 0, ad = min(100, 255) = 100 */
  /* cost0 = min(255, (15 * 100) >> 2 = 375) = 255, level 4: 256 * 255 -> 32767 */
  dgv_scene_make(&scene, 1, DGV_SCENE_FLAT, 256, 128, 16);
  memset(scene.right, 228, 256 * 128);
  job_desc(&desc, 256, 128, DGV_ALGO_BLOCK);
  desc.disp_range = 16;
  desc.w_census = 15;
  desc.w_ad = 15;
  desc.ad_thresh = 255;
  dgv_costs_build(&desc, &scene, 4, cost);
  CHECK_EQ(dgv_cost_at(&cost[4], 5, 3, 7), 32767);

  /* every update: m = 0, h = 32767, thr = sat16(32767 + 48), out = 32767, norm 32767 */
  dgv_tile_block(&desc, &cost[4], 4, 0, 0, 16, 8, 0xF, &result);
  int wrong = 0;
  for (int i = 0; i < 16 * 8 * DGV_EDGES * 16; i++) wrong += result.msg[i] != 32767;
  for (int i = 0; i < 16 * 8 * DGV_EDGES; i++) wrong += result.norm[i] != 32767;
  for (int i = 0; i < 16 * 8 * 16; i++) wrong += result.belief[i] != 32767;
  CHECK_EQ(wrong, 0);
  /* 128 nodes, T 8: four updates each */
  CHECK_EQ(result.updates, 16 * 8 * 4);
  dgv_tile_result_free(&result);
  dgv_costs_free(cost);
  dgv_scene_free(&scene);
}

int main(void)
{
  test_tile_grid();
  test_cores_tile_once();
  test_scratch_size();
  test_reject_codes();
  test_register_image();
  test_median();
  test_upsample();
  test_pass_direction();
  test_envelope_definition();
  test_tile_one_iteration();
  test_seeds_read();
  test_exchange_by_hand();
  test_flat_tile();
  test_fixed_vs_double();
  return test_summary("test_job");
}
