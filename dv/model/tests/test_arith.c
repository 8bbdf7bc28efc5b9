/* =============================================================================
 * test_arith.c  Hand-worked checks of the model arithmetic
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"
#include "test_util.h"

/* -----------------------------------------------------------------------------
 * Reciprocal table
 * ----------------------------------------------------------------------------- */
static void test_recip(void)
{
  /* (262144 + 8) / 16 = 16384.5 */
  CHECK_EQ(dgv_recip(16), 16384);
  /* (262144 + 8) / 17 = 15420.7 */
  CHECK_EQ(dgv_recip(17), 15420);
  /* (262144 + 32) / 64 = 4096.5 */
  CHECK_EQ(dgv_recip(64), 4096);
  /* (262144 + 50) / 100 = 2621.94 */
  CHECK_EQ(dgv_recip(100), 2621);
  /* (262144 + 64) / 128 = 2048.5 */
  CHECK_EQ(dgv_recip(128), 2048);
  for (int L = 16; L <= 128; L++) CHECK(dgv_recip(L) < (1 << 15));
}

/* -----------------------------------------------------------------------------
 * 16-disparity node update with saturation
 * ----------------------------------------------------------------------------- */
static void test_node_update_saturation(void)
{
  int32_t cost[DGV_MAX_DISP] = {0};
  int16_t msg[DGV_EDGES][DGV_MAX_DISP];
  int16_t norm[DGV_EDGES] = {-10, 0, 4, 100};
  int16_t out_msg[DGV_EDGES][DGV_MAX_DISP];
  int16_t out_norm[DGV_EDGES];
  int16_t total[DGV_MAX_DISP];
  static const int d_cost[16] = {5, 4, 3, 2, 1, 0, 1, 2, 3, 4, 5, 6, 0, 8, 9, 10};

  /* L 16, s 2, K 20, E is a zero edge holding junk */
  for (int d = 0; d < 16; d++) {
    cost[d] = d_cost[d];
    msg[DGV_NORTH][d] = 32767;
    msg[DGV_EAST][d] = 12345;
    msg[DGV_SOUTH][d] = (int16_t)(2 * d);
    msg[DGV_WEST][d] = -32768;
  }
  dgv_node_update(16, 2, 20, 0, cost, msg, norm, 1u << DGV_EAST, out_msg, out_norm, total);

  /* m_N = sat16(32767 + 10) = 32767, m_S = 2d - 4, m_W = sat16(-32768 - 100) = -32768 */
  /* tw = D + 32767 + 2d - 4 - 32768 = D + 2d - 5 */
  static const int expect_total[16] = {0, 1, 2, 3, 4, 5, 8, 11, 14, 17, 20, 23, 19, 29, 32, 35};
  for (int d = 0; d < 16; d++) CHECK_EQ(total[d], expect_total[d]);

  /* E: h = tw */
  /* forward s 2: 0 1 2 3 4 5 7 9 11 13 15 17 19 21 23 25 */
  /* backward unchanged, thr = 0 + 20 */
  /* out: 0 1 2 3 4 5 7 9 11 13 15 17 19 20 20 20, S = 166 */
  /* norm = floor(166 * 16384 / 2^18) = floor(10.375) = 10 */
  static const int expect_east[16] = {0, 1, 2, 3, 4, 5, 7, 9, 11, 13, 15, 17, 19, 20, 20, 20};
  for (int d = 0; d < 16; d++) CHECK_EQ(out_msg[DGV_EAST][d], expect_east[d]);
  CHECK_EQ(out_norm[DGV_EAST], 10);

  /* N: h = tw - 32767, thr = -32767 + 20 = -32747 */
  /* out = east out - 32767, S = 166 - 16 * 32767 = -524106 */
  /* norm = floor(-524106 / 16) = floor(-32756.625) = -32757 */
  for (int d = 0; d < 16; d++) CHECK_EQ(out_msg[DGV_NORTH][d], expect_east[d] - 32767);
  CHECK_EQ(out_norm[DGV_NORTH], -32757);

  /* S: h = D - 1: 4 3 2 1 0 -1 0 1 2 3 4 5 -1 7 8 9 */
  /* forward: 4 3 2 1 0 -1 0 1 2 3 4 5 -1 1 3 5 */
  /* backward: 4 3 2 1 0 -1 0 1 2 3 3 1 -1 1 3 5, thr = -1 + 20 = 19 */
  /* S = 27, norm = floor(27 / 16) = 1 */
  static const int expect_south[16] = {4, 3, 2, 1, 0, -1, 0, 1, 2, 3, 3, 1, -1, 1, 3, 5};
  for (int d = 0; d < 16; d++) CHECK_EQ(out_msg[DGV_SOUTH][d], expect_south[d]);
  CHECK_EQ(out_norm[DGV_SOUTH], 1);

  /* W: h = sat16(tw + 32768) = 32767, carry and thr saturate */
  /* S = 16 * 32767 = 524272, norm = 32767 */
  for (int d = 0; d < 16; d++) CHECK_EQ(out_msg[DGV_WEST][d], 32767);
  CHECK_EQ(out_norm[DGV_WEST], 32767);

  /* same node, passes reversed */
  int16_t reverse_msg[DGV_EDGES][DGV_MAX_DISP];
  int16_t reverse_norm[DGV_EDGES];
  int16_t reverse_total[DGV_MAX_DISP];
  dgv_node_update(16, 2, 20, 1, cost, msg, norm, 1u << DGV_EAST, reverse_msg, reverse_norm,
                  reverse_total);
  CHECK(memcmp(reverse_msg, out_msg, sizeof(out_msg)) == 0);
  CHECK(memcmp(reverse_norm, out_norm, sizeof(out_norm)) == 0);
}

/* -----------------------------------------------------------------------------
 * Flat texture at the top of the cost range
 * ----------------------------------------------------------------------------- */
static void test_node_update_flat(void)
{
  int32_t cost[DGV_MAX_DISP];
  int16_t msg[DGV_EDGES][DGV_MAX_DISP];
  int16_t norm[DGV_EDGES] = {0, 0, 0, 0};
  int16_t out_msg[DGV_EDGES][DGV_MAX_DISP];
  int16_t out_norm[DGV_EDGES];
  int16_t total[DGV_MAX_DISP];

  /* L 32, D = 32767 everywhere, every incoming 20000 */
  /* tw = 32767 + 80000 = 112767, total = 32767 */
  /* h = sat16(112767 - 20000) = 32767, out = 32767, norm = 32767 */
  for (int d = 0; d < DGV_MAX_DISP; d++) {
    cost[d] = 32767;
    for (int j = 0; j < DGV_EDGES; j++) msg[j][d] = 20000;
  }
  dgv_node_update(32, 255, 32767, 0, cost, msg, norm, 0, out_msg, out_norm, total);
  for (int d = 0; d < 32; d++) {
    CHECK_EQ(total[d], 32767);
    for (int t = 0; t < DGV_EDGES; t++) CHECK_EQ(out_msg[t][d], 32767);
  }
  for (int t = 0; t < DGV_EDGES; t++) CHECK_EQ(out_norm[t], 32767);

  /* next update sees m = 32767 - 32767 = 0 on every edge, total = D */
  dgv_node_update(32, 255, 32767, 0, cost, out_msg, out_norm, 0, msg, norm, total);
  for (int d = 0; d < 32; d++) CHECK_EQ(total[d], 32767);
  for (int t = 0; t < DGV_EDGES; t++) CHECK_EQ(norm[t], 32767);
}

/* -----------------------------------------------------------------------------
 * Selection
 * ----------------------------------------------------------------------------- */
static void test_parabola(void)
{
  int16_t belief[DGV_MAX_DISP];
  dgv_select_t result;

  /* B(4) 30, B(5) 10, B(6) 20, else 100 */
  for (int d = 0; d < 16; d++) belief[d] = 100;
  belief[4] = 30;
  belief[5] = 10;
  belief[6] = 20;
  dgv_select(16, 32, 100, belief, &result);

  /* d* 5, second 100, margin 90, conf = (90 * 32) >> 4 = 180 */
  /* den = 30 + 20 - 20 = 30, num = 10, frac = floor(80 / 30) = 2 */
  /* disp = 16 * 5 + 2 = 82 */
  CHECK_EQ(result.best, 5);
  CHECK_EQ(result.margin, 90);
  CHECK_EQ(result.conf, 180);
  CHECK_EQ(result.frac, 2);
  CHECK_EQ(result.disp, 82);

  /* mirrored: num = -10, frac = -2, disp 78 */
  belief[4] = 20;
  belief[6] = 30;
  dgv_select(16, 32, 100, belief, &result);
  CHECK_EQ(result.frac, -2);
  CHECK_EQ(result.disp, 78);

  /* conf = (90 * 255) >> 4 = 1434, saturates to 255 */
  dgv_select(16, 255, 100, belief, &result);
  CHECK_EQ(result.conf, 255);

  /* exact vertex: 5 - 10 / 60 */
  dgv_select_double(16, 32, 100, (const double[16]){100, 100, 100, 100, 20, 10, 30, 100, 100,
                                                    100, 100, 100, 100, 100, 100, 100},
                    &result);
  CHECK(result.disp_real > 4.8333 && result.disp_real < 4.8334);

  /* d* 5 beyond column 4: invalid, seed kept */
  dgv_select(16, 32, 4, belief, &result);
  CHECK_EQ(result.disp, 0xFFFF);
  CHECK_EQ(result.conf, 0);
  CHECK_EQ(result.seed, 5);

  /* fraction at its limit of 8 */
  for (int d = 0; d < 16; d++) belief[d] = 100;
  belief[9] = 0;
  belief[8] = 0 + 16;
  belief[10] = 0;
  dgv_select(16, 16, 100, belief, &result);
  /* tie of d 9 and 10: d* 9, cm 16, cp 0, den 16, num 16, frac 8, disp 152 */
  CHECK_EQ(result.best, 9);
  CHECK_EQ(result.frac, 8);
  CHECK_EQ(result.disp, 152);
}

static void test_argmin_tie(void)
{
  int16_t belief[DGV_MAX_DISP];
  dgv_select_t result;

  /* B(3) = B(9) = 0, else 50 */
  for (int d = 0; d < 16; d++) belief[d] = 50;
  belief[3] = 0;
  belief[9] = 0;
  dgv_select(16, 64, 100, belief, &result);

  /* d* 3 (lowest), second = B(9) = 0, margin 0, conf 0 */
  /* den = 50 + 50 - 0 = 100, num 0, frac 0, disp 48 */
  CHECK_EQ(result.best, 3);
  CHECK_EQ(result.second, 0);
  CHECK_EQ(result.conf, 0);
  CHECK_EQ(result.disp, 48);

  /* winner at d 0 and L - 1 have no fraction */
  for (int d = 0; d < 16; d++) belief[d] = 50;
  belief[0] = -5;
  belief[1] = -4;
  dgv_select(16, 64, 100, belief, &result);
  CHECK_EQ(result.best, 0);
  CHECK_EQ(result.disp, 0);
  /* second skips d 1: min over d >= 2 = 50, margin 55, conf = (55 * 64) >> 4 = 220 */
  CHECK_EQ(result.margin, 55);
  CHECK_EQ(result.conf, 220);
  belief[0] = 50;
  belief[15] = -7;
  dgv_select(16, 64, 100, belief, &result);
  CHECK_EQ(result.best, 15);
  CHECK_EQ(result.disp, 240);
}

/* -----------------------------------------------------------------------------
 * Census and data cost
 * ----------------------------------------------------------------------------- */
static void test_census(void)
{
  static const uint8_t patch[25] = {
      10, 60, 50, 40, 90,
      70, 20, 80, 50, 30,
      45, 55, 50, 49, 51,
      0, 255, 100, 50, 12,
      50, 50, 51, 3, 49};

  /* below 50, raster order, centre skipped */
  /* row 0: 1 0 0 1 0       bits 0 3 */
  /* row 1: 0 1 0 0 1       bits 6 9 */
  /* row 2: 1 0 . 1 0       bits 10 12 */
  /* row 3: 1 0 0 0 1       bits 14 18 */
  /* row 4: 0 0 0 1 1       bits 22 23 */
  /* code = 0xC45649 */
  CHECK_EQ(dgv_census_code(patch, 5, 5, 2, 2, DGV_CENSUS_5X5), 0xC45649u);

  /* corner of a 100 field with 200 at (0, 0) */
  /* 8 clamped reads hit (0, 0) itself: bits 0 1 2 5 6 7 10 11 clear */
  /* code = 0x18 + 0x300 + 0x3000 + 0xFFC000 = 0xFFF318 */
  uint8_t field[25];
  memset(field, 100, sizeof(field));
  field[0] = 200;
  CHECK_EQ(dgv_census_code(field, 5, 5, 0, 0, DGV_CENSUS_5X5), 0xFFF318u);

  /* window sizes */
  CHECK_EQ(dgv_census_bits(DGV_CENSUS_5X5), 24);
  CHECK_EQ(dgv_census_bits(DGV_CENSUS_7X7), 48);
  CHECK_EQ(dgv_census_bits(DGV_CENSUS_9X7), 62);

  /* 9x7 of a field below its centre sets all 62 bits */
  uint8_t ramp[81];
  memset(ramp, 0, sizeof(ramp));
  ramp[4 * 9 + 4] = 1;
  CHECK_EQ(dgv_census_code(ramp, 9, 9, 4, 4, DGV_CENSUS_9X7), 0x3FFFFFFFFFFFFFFFull);
}

static void test_cost0(void)
{
  /* xor 0xC45649 ^ 0xFFF318 = 0x3BA551, popcount 5 + 4 + 3 = 12 */
  /* ad = min(|50 - 80|, 20) = 20 */
  /* (4 * 12 + 2 * 20) >> 2 = 88 >> 2 = 22 */
  CHECK_EQ(dgv_cost0(0xC45649u, 0xFFF318u, 50, 80, 4, 2, 20), 22);

  /* (15 * 62 + 15 * 255) >> 2 = 1188, saturates to 255 */
  CHECK_EQ(dgv_cost0(0x3FFFFFFFFFFFFFFFull, 0, 255, 0, 15, 15, 255), 255);

  /* zero threshold drops the intensity term: (3 * 1) >> 2 = 0 */
  CHECK_EQ(dgv_cost0(1, 0, 0, 200, 3, 15, 0), 0);
}

/* -----------------------------------------------------------------------------
 * Pyramid sum at an odd edge
 * ----------------------------------------------------------------------------- */
static void test_pyramid_odd_edge(void)
{
  uint16_t fine_cost[3 * 3 * 2];
  dgv_cost_plane_t fine = {3, 3, 2, fine_cost};
  dgv_cost_plane_t coarse;

  /* cost(x, y, 0) = 10 y + x, cost(x, y, 1) = 9000 at (2, 2), else 1 */
  for (int y = 0; y < 3; y++)
    for (int x = 0; x < 3; x++) {
      fine_cost[(y * 3 + x) * 2 + 0] = (uint16_t)(10 * y + x);
      fine_cost[(y * 3 + x) * 2 + 1] = (x == 2 && y == 2) ? 9000 : 1;
    }
  dgv_cost_pyramid_step(&fine, &coarse);
  CHECK_EQ(coarse.width, 2);
  CHECK_EQ(coarse.height, 2);

  /* (0, 0): 0 + 1 + 10 + 11 = 22 */
  CHECK_EQ(dgv_cost_at(&coarse, 0, 0, 0), 22);
  /* (1, 0): column 3 clamps to 2: 2 + 2 + 12 + 12 = 28 */
  CHECK_EQ(dgv_cost_at(&coarse, 1, 0, 0), 28);
  /* (0, 1): row 3 clamps to 2: 20 + 21 + 20 + 21 = 82 */
  CHECK_EQ(dgv_cost_at(&coarse, 0, 1, 0), 82);
  /* (1, 1): four copies of (2, 2): 4 * 22 = 88 */
  CHECK_EQ(dgv_cost_at(&coarse, 1, 1, 0), 88);
  /* (1, 1), d 1: 4 * 9000 = 36000, saturates to 32767 */
  CHECK_EQ(dgv_cost_at(&coarse, 1, 1, 1), 32767);
  free(coarse.cost);
}

int main(void)
{
  test_recip();
  test_node_update_saturation();
  test_node_update_flat();
  test_parabola();
  test_argmin_tie();
  test_census();
  test_cost0();
  test_pyramid_odd_edge();
  return test_summary("test_arith");
}
