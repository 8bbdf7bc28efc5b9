/* =============================================================================
 * test_dpi.c  DPI functions called from C, and an in-place sweep reference
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"
#include "test_util.h"

/* DPI functions as the simulator sees them */
int  dgv_dpi_check_desc(const int *regs);
int  dgv_dpi_scratch_size(const int *regs);
void dgv_dpi_scene(int seed, int kind, int width, int height, int max_disp);
int  dgv_dpi_scene_pixel(int image, int x, int y);
int  dgv_dpi_scene_truth(int x, int y);
void dgv_dpi_run(const int *regs, int double_mode);
int  dgv_dpi_disp(int x, int y);
int  dgv_dpi_conf(int x, int y);
int  dgv_dpi_raw_disp(int x, int y);
int  dgv_dpi_raw_conf(int x, int y);
int  dgv_dpi_seed(int level, int x, int y);
int  dgv_dpi_cost(int level, int x, int y, int d);
void dgv_dpi_node_update(int disp_range, int slope, int trunc, int descending, const int *cost,
                         const int *msg, const int *norm, int zero_mask, int *out_msg,
                         int *out_norm, int *total);
void dgv_dpi_select(int disp_range, int conf_scale, int x_full, const int *belief, int *disp,
                    int *conf, int *seed);
int  dgv_dpi_recip(int disp_range);
void dgv_dpi_tile(const int *regs, int level, int x0, int y0, int cols, int rows, int side_mask);
int  dgv_dpi_tile_belief(int x, int y, int d);
int  dgv_dpi_tile_msg(int x, int y, int edge, int d);
int  dgv_dpi_tile_norm(int x, int y, int edge);
void dgv_dpi_set_result(int x, int y, int disp);
int  dgv_dpi_accuracy(int tolerance_x16);

static void make_regs(int *regs, int width, int height, unsigned algorithm, int disp_range,
                      int iterations)
{
  dgv_desc_t desc;
  uint32_t words[DGV_REGS];

  memset(&desc, 0, sizeof(desc));
  desc.width = (unsigned)width;
  desc.height = (unsigned)height;
  desc.algorithm = algorithm;
  desc.levels = 2;
  desc.census = DGV_CENSUS_7X7;
  desc.disp_range = (unsigned)disp_range;
  desc.iterations = (unsigned)iterations;
  desc.w_census = 8;
  desc.w_ad = 2;
  desc.ad_thresh = 30;
  desc.slope = 8;
  desc.trunc = 48;
  desc.overlap = 2;
  desc.conf_scale = 16;
  for (int level = 0; level < DGV_LEVELS; level++) {
    desc.outer[level] = 2;
    desc.tile_width[level] = 32;
  }
  desc.img_stride = (uint32_t)((width + 15) & ~15);
  desc.disp_stride = (uint32_t)((2 * width + 15) & ~15);
  desc.conf_stride = desc.img_stride;
  desc.scratch_size = (uint32_t)dgv_scratch_size(&desc);
  dgv_desc_encode(&desc, words);
  for (int i = 0; i < DGV_REGS; i++) regs[i] = (int)words[i];
}

/* -----------------------------------------------------------------------------
 * DPI round trip
 * ----------------------------------------------------------------------------- */
static void test_dpi_job(void)
{
  int regs[DGV_REGS];

  make_regs(regs, 96, 48, DGV_ALGO_HIER, 32, 8);
  CHECK_EQ(dgv_dpi_check_desc(regs), 0);
  CHECK(dgv_dpi_scratch_size(regs) > 0);
  dgv_dpi_scene(11, DGV_SCENE_RANDOM_DOT, 96, 48, 32);
  CHECK(dgv_dpi_scene_pixel(0, 5, 5) >= 0);
  CHECK_EQ(dgv_dpi_scene_pixel(1, 96, 5), -1);
  dgv_dpi_run(regs, 0);

  /* without a post-pass the final map is the raw map */
  int same = 1;
  for (int y = 0; y < 48; y++)
    for (int x = 0; x < 96; x++) {
      same &= dgv_dpi_disp(x, y) == dgv_dpi_raw_disp(x, y);
      same &= dgv_dpi_conf(x, y) == dgv_dpi_raw_conf(x, y);
      dgv_dpi_set_result(x, y, dgv_dpi_disp(x, y));
    }
  CHECK(same);
  CHECK(dgv_dpi_seed(1, 10, 10) >= 0);
  CHECK_EQ(dgv_dpi_seed(0, 10, 10), -1);
  CHECK(dgv_dpi_cost(1, 3, 3, 5) >= 0);
  CHECK_EQ(dgv_dpi_cost(0, 0, 0, 31), 255);
  int per_mille = dgv_dpi_accuracy(16);
  CHECK(per_mille >= 900);

  /* a rejected descriptor runs nothing */
  regs[DGV_REG_INDEX(DGV_REG_DISP)] = 15 | (8 << 8);
  CHECK_EQ(dgv_dpi_check_desc(regs), DGV_REASON_RANGE_L);
  dgv_dpi_run(regs, 0);
  CHECK_EQ(dgv_dpi_disp(0, 0), -1);
}

static void test_dpi_arith(void)
{
  int cost[128] = {0};
  int msg[512] = {0};
  int norm[4] = {0};
  int out_msg[512];
  int out_norm[4];
  int total[128];
  int belief[128];
  int disp, conf, seed;

  /* D(d) = |d - 7|, no messages: total = D, out = min(D, 0 + K) with s >= 1 */
  for (int d = 0; d < 16; d++) cost[d] = abs(d - 7);
  dgv_dpi_node_update(16, 1, 5, 0, cost, msg, norm, 0xF, out_msg, out_norm, total);
  CHECK_EQ(total[7], 0);
  CHECK_EQ(total[0], 7);
  CHECK_EQ(out_msg[2 * 128 + 0], 5);
  CHECK_EQ(out_msg[2 * 128 + 6], 1);
  CHECK_EQ(total[16], 0);
  /* out: 5 5 5 4 3 2 1 0 1 2 3 4 5 5 5 5, S = 55, norm = floor(55 / 16) = 3 */
  CHECK_EQ(out_norm[3], 3);
  CHECK_EQ(dgv_dpi_recip(48), 5461);

  for (int d = 0; d < 128; d++) belief[d] = total[d];
  dgv_dpi_select(16, 16, 200, belief, &disp, &conf, &seed);
  /* d* 7, cm = cp = 1: frac 0, disp 112, second = 2, conf = (2 * 16) >> 4 = 2 */
  CHECK_EQ(disp, 112);
  CHECK_EQ(conf, 2);
  CHECK_EQ(seed, 7);
}

/* -----------------------------------------------------------------------------
 * Tile sweep against an in-place bipartite reference
 * ----------------------------------------------------------------------------- */
#define REF_COLS 5
#define REF_ROWS 3
#define REF_L    16

static void test_tile_reference(void)
{
  static const int step_x[4] = {0, 1, 0, -1};
  static const int step_y[4] = {-1, 0, 1, 0};
  int regs[DGV_REGS];
  int16_t msg[REF_ROWS][REF_COLS][4][DGV_MAX_DISP];
  int16_t norm[REF_ROWS][REF_COLS][4];
  int16_t belief[REF_ROWS][REF_COLS][DGV_MAX_DISP];
  int x0 = 9;
  int y0 = 6;
  int mismatches = 0;

  make_regs(regs, 64, 32, DGV_ALGO_BLOCK, REF_L, 6);
  dgv_dpi_scene(4, DGV_SCENE_TEXTURED, 64, 32, REF_L);
  dgv_dpi_tile(regs, 1, x0, y0, REF_COLS, REF_ROWS, 0xF);

  /* iteration i updates colour (i - 1) mod 2; same-colour nodes never read each other */
  memset(msg, 0, sizeof(msg));
  memset(norm, 0, sizeof(norm));
  for (int iteration = 1; iteration <= 6; iteration++) {
    for (int row = 0; row < REF_ROWS; row++)
      for (int col = 0; col < REF_COLS; col++) {
        if ((x0 + col + y0 + row) % 2 != (iteration - 1) % 2) continue;
        int32_t cost[DGV_MAX_DISP];
        int16_t in_msg[4][DGV_MAX_DISP] = {{0}};
        int16_t in_norm[4] = {0, 0, 0, 0};
        unsigned zero = 0;
        for (int d = 0; d < REF_L; d++) cost[d] = dgv_dpi_cost(1, x0 + col, y0 + row, d);
        for (int j = 0; j < 4; j++) {
          int c = col + step_x[j];
          int r = row + step_y[j];
          if (c < 0 || r < 0 || c >= REF_COLS || r >= REF_ROWS) {
            zero |= 1u << j;
            continue;
          }
          memcpy(in_msg[j], msg[r][c][(j + 2) % 4], sizeof(in_msg[j]));
          in_norm[j] = norm[r][c][(j + 2) % 4];
        }
        dgv_node_update(REF_L, 8, 48, iteration & 1, cost,
                        (const int16_t(*)[DGV_MAX_DISP])in_msg, in_norm, zero, msg[row][col],
                        norm[row][col], belief[row][col]);
      }
  }

  for (int row = 0; row < REF_ROWS; row++)
    for (int col = 0; col < REF_COLS; col++) {
      for (int d = 0; d < REF_L; d++) {
        mismatches += dgv_dpi_tile_belief(x0 + col, y0 + row, d) != belief[row][col][d];
        for (int edge = 0; edge < 4; edge++)
          mismatches += dgv_dpi_tile_msg(x0 + col, y0 + row, edge, d) != msg[row][col][edge][d];
      }
      for (int edge = 0; edge < 4; edge++)
        mismatches += dgv_dpi_tile_norm(x0 + col, y0 + row, edge) != norm[row][col][edge];
    }
  CHECK_EQ(mismatches, 0);
  CHECK_EQ(dgv_dpi_tile_belief(x0 - 1, y0, 0), -1);
}

/* -----------------------------------------------------------------------------
 * Traced tile of a hierarchical job against an in-place reference fed with its imports
 * ----------------------------------------------------------------------------- */
#define TRACE_L 16
#define TRACE_T 6

static int trace_initial(int sender_x, int sender_y, int d)
{
  int seed = dgv_dpi_trace_seed(sender_x / 2, sender_y / 2);
  int value = 8 * abs(d - seed);
  return value < 48 ? value : 48;
}

static void test_dpi_trace(void)
{
  static const int step_x[4] = {0, 1, 0, -1};
  static const int step_y[4] = {-1, 0, 1, 0};
  static int16_t msg[48][32][4][DGV_MAX_DISP];
  static int16_t norm[48][32][4];
  static int16_t belief[48][32][DGV_MAX_DISP];
  int regs[DGV_REGS];
  int mismatches = 0;

  /* level 0 of 96x48, TW 32, OV 2, K(0) 3: tile 1 is columns 30 to 61, all 48 rows */
  make_regs(regs, 96, 48, DGV_ALGO_HIER, TRACE_L, TRACE_T);
  regs[DGV_REG_INDEX(DGV_REG_OUTER)] = (regs[DGV_REG_INDEX(DGV_REG_OUTER)] & ~0xF) | 3;
  CHECK_EQ(dgv_dpi_check_desc(regs), 0);
  dgv_dpi_scene(21, DGV_SCENE_TEXTURED, 96, 48, TRACE_L);
  dgv_dpi_trace_select(0, 2, 1, 0);
  dgv_dpi_run(regs, 0);
  CHECK(dgv_dpi_trace_found());
  int x0 = dgv_dpi_trace_tile(DGV_TRACE_X0);
  int y0 = dgv_dpi_trace_tile(DGV_TRACE_Y0);
  int cols = dgv_dpi_trace_tile(DGV_TRACE_COLS);
  int rows = dgv_dpi_trace_tile(DGV_TRACE_ROWS);
  CHECK_EQ(x0, 30);
  CHECK_EQ(y0, 0);
  CHECK_EQ(cols, 32);
  CHECK_EQ(rows, 48);
  CHECK_EQ(dgv_dpi_trace_tile(DGV_TRACE_NORTH), DGV_SIDE_ZERO);
  CHECK_EQ(dgv_dpi_trace_tile(DGV_TRACE_EAST), DGV_SIDE_IMPORT);
  CHECK_EQ(dgv_dpi_trace_tile(DGV_TRACE_WEST), DGV_SIDE_IMPORT);
  CHECK_EQ(dgv_dpi_trace_tile(DGV_TRACE_SEEDED), 1);
  CHECK_EQ(dgv_dpi_trace_seed(3, 4), dgv_dpi_seed(1, 3, 4));
  CHECK_EQ(dgv_dpi_trace_cost(40, 7, 5), dgv_dpi_cost(0, 40, 7, 5));
  CHECK_EQ(dgv_dpi_trace_cost(29, 7, 5), -1);
  CHECK_EQ(dgv_dpi_trace_export(DGV_NORTH, 3, 0), 0);
  CHECK_EQ(dgv_dpi_trace_export(DGV_EAST, 48, 0), -1);

  /* the west import is the east export of tile 0 in the first iteration, at parity 1 */
  int differ = 0;
  for (int pos = 0; pos < rows; pos++)
    for (int index = 0; index <= TRACE_L; index++)
      differ += (dgv_dpi_trace_import(DGV_WEST, pos, index) & 0xFFFF) !=
                dgv_dpi_boundary_value(0, 1, 0, 0, 0, 0, pos, index);
  CHECK_EQ(differ, 0);
  CHECK_EQ(dgv_dpi_boundary_value(0, 0, 0, 0, 0, 0, 48, 0), -1);
  CHECK_EQ(dgv_dpi_boundary_shape(0, 0, 0), 3);
  CHECK_EQ(dgv_dpi_boundary_shape(0, 0, 2), 64);
  CHECK_EQ(dgv_dpi_boundary_shape(0, 0, 3), 48);
  CHECK_EQ(dgv_dpi_boundary_shape(0, 1, 0), 0);

  /* every interior edge starts at the seeded initial message of its sender */
  for (int row = 0; row < rows; row++)
    for (int col = 0; col < cols; col++)
      for (int edge = 0; edge < 4; edge++) {
        for (int d = 0; d < TRACE_L; d++)
          msg[row][col][edge][d] = (int16_t)trace_initial(x0 + col, y0 + row, d);
        norm[row][col][edge] = 0;
      }

  for (int iteration = 1; iteration <= TRACE_T; iteration++) {
    for (int row = 0; row < rows; row++)
      for (int col = 0; col < cols; col++) {
        int x = x0 + col;
        int y = y0 + row;
        if ((x + y) % 2 != (iteration - 1) % 2) continue;
        int32_t cost[DGV_MAX_DISP];
        int16_t in_msg[4][DGV_MAX_DISP] = {{0}};
        int16_t in_norm[4] = {0, 0, 0, 0};
        unsigned zero = 0;
        for (int d = 0; d < TRACE_L; d++) cost[d] = dgv_dpi_trace_cost(x, y, d);
        for (int j = 0; j < 4; j++) {
          int c = col + step_x[j];
          int r = row + step_y[j];
          if (x + step_x[j] < 0 || x + step_x[j] >= 96 || y + step_y[j] < 0 ||
              y + step_y[j] >= 48) {
            zero |= 1u << j;
          } else if (c < 0 || r < 0 || c >= cols || r >= rows) {
            int pos = (j == DGV_NORTH || j == DGV_SOUTH) ? col : row;
            for (int d = 0; d < TRACE_L; d++)
              in_msg[j][d] = (int16_t)dgv_dpi_trace_import(j, pos, d);
            in_norm[j] = (int16_t)dgv_dpi_trace_import(j, pos, TRACE_L);
          } else {
            memcpy(in_msg[j], msg[r][c][(j + 2) % 4], sizeof(in_msg[j]));
            in_norm[j] = norm[r][c][(j + 2) % 4];
          }
        }
        dgv_node_update(TRACE_L, 8, 48, iteration & 1, cost,
                        (const int16_t(*)[DGV_MAX_DISP])in_msg, in_norm, zero, msg[row][col],
                        norm[row][col], belief[row][col]);
      }
  }

  for (int row = 0; row < rows; row++)
    for (int col = 0; col < cols; col++)
      for (int d = 0; d < TRACE_L; d++)
        mismatches += dgv_dpi_trace_belief(x0 + col, y0 + row, d) != belief[row][col][d];
  CHECK_EQ(mismatches, 0);

  /* exports: east from column cols - 3, west from column 2 */
  mismatches = 0;
  for (int row = 0; row < rows; row++) {
    for (int d = 0; d < TRACE_L; d++) {
      mismatches += dgv_dpi_trace_export(DGV_EAST, row, d) != msg[row][cols - 3][DGV_EAST][d];
      mismatches += dgv_dpi_trace_export(DGV_WEST, row, d) != msg[row][2][DGV_WEST][d];
    }
    mismatches += dgv_dpi_trace_export(DGV_EAST, row, TRACE_L) != norm[row][cols - 3][DGV_EAST];
    mismatches += dgv_dpi_trace_export(DGV_WEST, row, TRACE_L) != norm[row][2][DGV_WEST];
  }
  CHECK_EQ(mismatches, 0);

  /* a sweep that the job does not run is not found */
  dgv_dpi_trace_select(0, 4, 1, 0);
  dgv_dpi_run(regs, 0);
  CHECK(!dgv_dpi_trace_found());
  CHECK_EQ(dgv_dpi_trace_tile(DGV_TRACE_X0), -1);
}

int main(void)
{
  test_dpi_arith();
  test_dpi_job();
  test_tile_reference();
  test_dpi_trace();
  return test_summary("test_dpi");
}
