/* =============================================================================
 * dgv_dpi.c  DPI-C functions of the reference model
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

#ifdef __cplusplus
#define DGV_EXPORT extern "C"
#else
#define DGV_EXPORT
#endif

/* -----------------------------------------------------------------------------
 * Arithmetic
 * ----------------------------------------------------------------------------- */
DGV_EXPORT int dgv_dpi_recip(int disp_range)
{
  return dgv_recip(disp_range);
}

static int clamp_range(int disp_range)
{
  if (disp_range < 1) return 1;
  return disp_range > DGV_MAX_DISP ? DGV_MAX_DISP : disp_range;
}

DGV_EXPORT void dgv_dpi_node_update(int disp_range, int slope, int trunc, int descending,
                                    const int *cost, const int *msg, const int *norm,
                                    int zero_mask, int *out_msg, int *out_norm, int *total)
{
  int32_t cost_in[DGV_MAX_DISP];
  int16_t msg_in[DGV_EDGES][DGV_MAX_DISP];
  int16_t norm_in[DGV_EDGES];
  int16_t msg_out[DGV_EDGES][DGV_MAX_DISP];
  int16_t norm_out[DGV_EDGES];
  int16_t total_out[DGV_MAX_DISP] = {0};

  /* 16-bit fields take the low bits of each argument, as a bus would */
  disp_range = clamp_range(disp_range);
  for (int d = 0; d < DGV_MAX_DISP; d++) cost_in[d] = cost[d] & 0x7FFF;
  for (int j = 0; j < DGV_EDGES; j++) {
    norm_in[j] = (int16_t)norm[j];
    for (int d = 0; d < DGV_MAX_DISP; d++) msg_in[j][d] = (int16_t)msg[j * DGV_MAX_DISP + d];
  }

  dgv_node_update(disp_range, slope & 0xFF, trunc & 0x7FFF, descending != 0, cost_in, msg_in,
                  norm_in, (unsigned)zero_mask & 0xFu, msg_out, norm_out, total_out);

  for (int j = 0; j < DGV_EDGES; j++) {
    out_norm[j] = norm_out[j];
    for (int d = 0; d < DGV_MAX_DISP; d++) out_msg[j * DGV_MAX_DISP + d] = msg_out[j][d];
  }
  for (int d = 0; d < DGV_MAX_DISP; d++) total[d] = total_out[d];
}

DGV_EXPORT void dgv_dpi_select(int disp_range, int conf_scale, int x_full, const int *belief,
                               int *disp, int *conf, int *seed)
{
  int16_t values[DGV_MAX_DISP];
  dgv_select_t result;

  disp_range = clamp_range(disp_range);
  for (int d = 0; d < DGV_MAX_DISP; d++) values[d] = (int16_t)belief[d];
  dgv_select(disp_range, conf_scale & 0xFF, x_full, values, &result);
  *disp = (int)result.disp;
  *conf = (int)result.conf;
  *seed = result.seed;
}

/* -----------------------------------------------------------------------------
 * State of the current scene, the last job and the last tile
 * ----------------------------------------------------------------------------- */
static dgv_scene_t              scene;
static int                      scene_valid;
static dgv_run_t                run;
static int                      run_valid;
static dgv_cost_plane_t         tile_cost[DGV_LEVELS];
static int                      tile_cost_valid;
static dgv_desc_t               tile_cost_desc;
static int                      tile_cost_level;
static dgv_tile_result_t        tile;
static int                      tile_valid;
static dgv_trace_t              trace;
static int                      trace_selected;
static const dgv_cost_plane_t  *last_cost;
static uint32_t                *result_disp;

static void decode_regs(const int *regs, dgv_desc_t *desc)
{
  uint32_t words[DGV_REGS];
  for (int i = 0; i < DGV_REGS; i++) words[i] = (uint32_t)regs[i];
  dgv_desc_decode(words, desc);
}

static int inside(int x, int y, int width, int height)
{
  return x >= 0 && y >= 0 && x < width && y < height;
}

static void release_tile(void)
{
  if (tile_valid) dgv_tile_result_free(&tile);
  tile_valid = 0;
}

static void release_tile_cost(void)
{
  if (tile_cost_valid) dgv_costs_free(tile_cost);
  tile_cost_valid = 0;
}

static void release_run(void)
{
  if (run_valid) dgv_run_free(&run);
  run_valid = 0;
  dgv_trace_free(&trace);
}

/* -----------------------------------------------------------------------------
 * Descriptor
 * ----------------------------------------------------------------------------- */
DGV_EXPORT int dgv_dpi_check_desc(const int *regs)
{
  dgv_desc_t desc;
  decode_regs(regs, &desc);
  return dgv_desc_check(&desc);
}

DGV_EXPORT int dgv_dpi_scratch_size(const int *regs)
{
  dgv_desc_t desc;
  decode_regs(regs, &desc);
  uint64_t size = dgv_scratch_size(&desc);
  if (size > 0x7FFFFFFFu) {
    printf("dgv_dpi_scratch_size: %llu bytes do not fit an int\n", (unsigned long long)size);
    return -1;
  }
  return (int)size;
}

/* -----------------------------------------------------------------------------
 * Scene
 * ----------------------------------------------------------------------------- */
DGV_EXPORT void dgv_dpi_scene(int seed, int kind, int width, int height, int max_disp)
{
  if (scene_valid) dgv_scene_free(&scene);
  release_run();
  release_tile();
  release_tile_cost();
  last_cost = NULL;
  free(result_disp);

  dgv_scene_make(&scene, (unsigned)seed, kind, width, height, max_disp);
  scene_valid = 1;
  result_disp = (uint32_t *)calloc((size_t)width * height, sizeof(uint32_t));
  for (size_t i = 0; i < (size_t)width * height; i++) result_disp[i] = DGV_DISP_INVALID;
}

DGV_EXPORT int dgv_dpi_scene_pixel(int image, int x, int y)
{
  if (!scene_valid || !inside(x, y, scene.width, scene.height)) return -1;
  const uint8_t *pixels = image ? scene.right : scene.left;
  return pixels[(size_t)y * scene.width + x];
}

DGV_EXPORT int dgv_dpi_scene_truth(int x, int y)
{
  if (!scene_valid || !inside(x, y, scene.width, scene.height)) return -1;
  return scene.truth[(size_t)y * scene.width + x];
}

/* -----------------------------------------------------------------------------
 * Whole job
 * ----------------------------------------------------------------------------- */
DGV_EXPORT void dgv_dpi_run(const int *regs, int double_mode)
{
  dgv_desc_t desc;

  release_run();
  last_cost = NULL;
  decode_regs(regs, &desc);
  if (!scene_valid) {
    printf("dgv_dpi_run: no scene\n");
    return;
  }
  if ((int)desc.width != scene.width || (int)desc.height != scene.height) {
    printf("dgv_dpi_run: frame %ux%u differs from the scene %dx%d\n", desc.width, desc.height,
           scene.width, scene.height);
    return;
  }
  int reason = dgv_desc_check(&desc);
  if (reason != DGV_REASON_NONE) {
    printf("dgv_dpi_run: descriptor rejected with reason %d\n", reason);
    return;
  }
  dgv_run_job_traced(&run, &desc, &scene, double_mode != 0, trace_selected ? &trace : NULL);
  run_valid = 1;
  last_cost = run.cost;
}

static int map_disp(const dgv_map_t *map, int x, int y)
{
  if (!run_valid || !inside(x, y, map->width, map->height)) return -1;
  return map->disp[(size_t)y * map->width + x];
}

static int map_conf(const dgv_map_t *map, int x, int y)
{
  if (!run_valid || !inside(x, y, map->width, map->height)) return -1;
  return map->conf[(size_t)y * map->width + x];
}

DGV_EXPORT int dgv_dpi_disp(int x, int y)
{
  return map_disp(&run.final, x, y);
}

DGV_EXPORT int dgv_dpi_conf(int x, int y)
{
  return map_conf(&run.final, x, y);
}

DGV_EXPORT int dgv_dpi_raw_disp(int x, int y)
{
  return map_disp(&run.raw, x, y);
}

DGV_EXPORT int dgv_dpi_raw_conf(int x, int y)
{
  return map_conf(&run.raw, x, y);
}

DGV_EXPORT int dgv_dpi_seed(int level, int x, int y)
{
  if (!run_valid || level < 0 || level >= DGV_LEVELS || !run.seed[level]) return -1;
  if (!inside(x, y, run.seed_width[level], run.seed_height[level])) return -1;
  return run.seed[level][(size_t)y * run.seed_width[level] + x];
}

DGV_EXPORT int dgv_dpi_cost(int level, int x, int y, int d)
{
  if (!last_cost || level < 0 || level >= DGV_LEVELS) return -1;
  const dgv_cost_plane_t *plane = &last_cost[level];
  if (!plane->cost || !inside(x, y, plane->width, plane->height) || d < 0 ||
      d >= plane->disp_range)
    return -1;
  return dgv_cost_at(plane, x, y, d);
}

/* -----------------------------------------------------------------------------
 * Trace of one tile sweep of the next runs
 * ----------------------------------------------------------------------------- */
DGV_EXPORT void dgv_dpi_trace_select(int level, int outer_iter, int tile_col, int tile_row)
{
  dgv_trace_free(&trace);
  dgv_trace_select(&trace, level, outer_iter, tile_col, tile_row);
  trace_selected = 1;
}

DGV_EXPORT int dgv_dpi_trace_found(void)
{
  return run_valid && trace.found;
}

DGV_EXPORT int dgv_dpi_trace_tile(int field)
{
  if (!dgv_dpi_trace_found() || field < 0 || field >= DGV_TRACE_FIELDS) return -1;
  return trace.field[field];
}

static int trace_along(int side)
{
  return side == DGV_NORTH || side == DGV_SOUTH ? trace.field[DGV_TRACE_COLS]
                                                : trace.field[DGV_TRACE_ROWS];
}

static int trace_record(const double *const records[DGV_EDGES], int side, int pos, int index)
{
  if (!dgv_dpi_trace_found() || side < 0 || side >= DGV_EDGES) return -1;
  if (pos < 0 || pos >= trace_along(side) || index < 0 || index > trace.disp_range) return -1;
  if (!records[side]) return 0;
  return (int)records[side][(size_t)pos * (trace.disp_range + 1) + index];
}

DGV_EXPORT int dgv_dpi_trace_import(int side, int pos, int index)
{
  return trace_record((const double *const *)trace.imported, side, pos, index);
}

DGV_EXPORT int dgv_dpi_trace_export(int side, int pos, int index)
{
  return trace_record((const double *const *)trace.exported, side, pos, index);
}

DGV_EXPORT int dgv_dpi_trace_seed(int px, int py)
{
  if (!dgv_dpi_trace_found() || !trace.field[DGV_TRACE_SEEDED]) return -1;
  return dgv_dpi_seed(trace.level + 1, px, py);
}

static int trace_node(int x, int y)
{
  int col = x - trace.field[DGV_TRACE_X0];
  int row = y - trace.field[DGV_TRACE_Y0];
  if (!dgv_dpi_trace_found()) return -1;
  if (!inside(col, row, trace.field[DGV_TRACE_COLS], trace.field[DGV_TRACE_ROWS])) return -1;
  return row * trace.field[DGV_TRACE_COLS] + col;
}

DGV_EXPORT int dgv_dpi_trace_belief(int x, int y, int d)
{
  int node = trace_node(x, y);
  if (node < 0 || d < 0 || d >= trace.disp_range) return -1;
  return (int)trace.belief[(size_t)node * trace.disp_range + d];
}

DGV_EXPORT int dgv_dpi_trace_cost(int x, int y, int d)
{
  if (trace_node(x, y) < 0) return -1;
  return dgv_dpi_cost(trace.level, x, y, d);
}

/* -----------------------------------------------------------------------------
 * Boundary buffers of the last run, by scratch record
 * ----------------------------------------------------------------------------- */
DGV_EXPORT int dgv_dpi_boundary_region(int level, int parity, int horizontal)
{
  if (!run_valid) return -1;
  int64_t offset = dgv_boundary_region(&run.desc, level, parity, horizontal);
  return offset > 0x7FFFFFFF ? -1 : (int)offset;
}

DGV_EXPORT int dgv_dpi_seed_region(const int *regs, int level)
{
  dgv_desc_t desc;
  decode_regs(regs, &desc);
  int64_t offset = dgv_seed_region(&desc, level);
  return offset > 0x7FFFFFFF ? -1 : (int)offset;
}

/* Shape of a border kind: 0 borders, 1 tiles along a border, 2 positions, 3 record bytes */
DGV_EXPORT int dgv_dpi_boundary_shape(int level, int horizontal, int what)
{
  if (!run_valid || level < 0 || level >= DGV_LEVELS) return -1;
  const dgv_boundary_t *boundary = &run.boundary[level];
  if (!boundary->side[0]) return -1;
  switch (what) {
    case 0: return horizontal ? boundary->tiles_y - 1 : boundary->tiles_x - 1;
    case 1: return horizontal ? boundary->tiles_x : boundary->tiles_y;
    case 2: return horizontal ? (int)run.desc.tile_width[level] : dgv_tile_height(level);
    case 3: return 16 * ((boundary->record + 7) / 8);
    default: return -1;
  }
}

/* Value of a record as the job leaves it (0 to 65535), or -1 when the job never writes it */
DGV_EXPORT int dgv_dpi_boundary_value(int level, int parity, int horizontal, int border,
                                      int tile, int direction, int position, int index)
{
  int value;
  if (!run_valid) return -1;
  if (!dgv_boundary_value(&run, level, parity, horizontal, border, tile, direction, position,
                          index, &value))
    return -1;
  return value & 0xFFFF;
}

/* -----------------------------------------------------------------------------
 * One block-based tile
 * ----------------------------------------------------------------------------- */
static int same_cost_fields(const dgv_desc_t *a, const dgv_desc_t *b)
{
  return a->census == b->census && a->disp_range == b->disp_range &&
         a->w_census == b->w_census && a->w_ad == b->w_ad && a->ad_thresh == b->ad_thresh;
}

DGV_EXPORT void dgv_dpi_tile(const int *regs, int level, int x0, int y0, int cols, int rows,
                             int side_mask)
{
  dgv_desc_t desc;

  release_tile();
  if (!scene_valid || level < 0 || level >= DGV_LEVELS) {
    printf("dgv_dpi_tile: no scene or level %d out of range\n", level);
    return;
  }
  decode_regs(regs, &desc);
  desc.width = (unsigned)scene.width;
  desc.height = (unsigned)scene.height;
  if (desc.disp_range < 1 || desc.disp_range > DGV_MAX_DISP) {
    printf("dgv_dpi_tile: disparity range %u out of range\n", desc.disp_range);
    return;
  }

  /* costs up to the tile's level, kept while the cost fields stay the same */
  if (!tile_cost_valid || !same_cost_fields(&desc, &tile_cost_desc) || tile_cost_level < level) {
    release_tile_cost();
    dgv_costs_build(&desc, &scene, level, tile_cost);
    tile_cost_valid = 1;
    tile_cost_desc = desc;
    tile_cost_level = level;
  }
  last_cost = tile_cost;

  int width, height;
  dgv_level_size(&desc, level, &width, &height);
  if (x0 < 0 || y0 < 0 || cols < 1 || rows < 1 || x0 + cols > width || y0 + rows > height) {
    printf("dgv_dpi_tile: tile (%d, %d) %dx%d outside level %d of %dx%d\n", x0, y0, cols, rows,
           level, width, height);
    return;
  }
  dgv_tile_block(&desc, &tile_cost[level], level, x0, y0, cols, rows, (unsigned)side_mask,
                 &tile);
  tile_valid = 1;
}

static int tile_node(int x, int y)
{
  if (!tile_valid) return -1;
  int col = x - tile.x0;
  int row = y - tile.y0;
  if (!inside(col, row, tile.cols, tile.rows)) return -1;
  return row * tile.cols + col;
}

DGV_EXPORT int dgv_dpi_tile_belief(int x, int y, int d)
{
  int node = tile_node(x, y);
  if (node < 0 || d < 0 || d >= tile.disp_range) return -1;
  return tile.belief[(size_t)node * tile.disp_range + d];
}

DGV_EXPORT int dgv_dpi_tile_msg(int x, int y, int edge, int d)
{
  int node = tile_node(x, y);
  if (node < 0 || edge < 0 || edge >= DGV_EDGES || d < 0 || d >= tile.disp_range) return -1;
  return tile.msg[((size_t)node * DGV_EDGES + edge) * tile.disp_range + d];
}

DGV_EXPORT int dgv_dpi_tile_norm(int x, int y, int edge)
{
  int node = tile_node(x, y);
  if (node < 0 || edge < 0 || edge >= DGV_EDGES) return -1;
  return tile.norm[(size_t)node * DGV_EDGES + edge];
}

/* -----------------------------------------------------------------------------
 * Accuracy of a design result against the scene truth
 * ----------------------------------------------------------------------------- */
DGV_EXPORT void dgv_dpi_set_result(int x, int y, int disp)
{
  if (!scene_valid || !inside(x, y, scene.width, scene.height)) {
    printf("dgv_dpi_set_result: pixel (%d, %d) outside the scene\n", x, y);
    return;
  }
  result_disp[(size_t)y * scene.width + x] = (uint32_t)disp & 0xFFFFu;
}

DGV_EXPORT int dgv_dpi_accuracy(int tolerance_x16)
{
  dgv_accuracy_t accuracy;

  if (!scene_valid) return -1;
  dgv_accuracy(&scene, result_disp, tolerance_x16, 10, &accuracy);
  printf("dgv_dpi_accuracy: %d of %d pixels within %d/16, %d missed (%d invalid)\n",
         accuracy.within, accuracy.counted, tolerance_x16, accuracy.counted - accuracy.within,
         accuracy.invalid);
  if (accuracy.counted == 0) return -1;
  return (int)((int64_t)accuracy.within * 1000 / accuracy.counted);
}
