/* =============================================================================
 * dgv_run.c  Levels, outer iterations, tiles, boundaries and seeds of a job
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"
#include "dgv_sweep.h"

/* -----------------------------------------------------------------------------
 * Boundary buffers: per parity, per receiving tile and side
 * ----------------------------------------------------------------------------- */
static void boundary_alloc(dgv_boundary_t *boundary, int tiles_x, int tiles_y, int record,
                           const dgv_span_t *span_x, const dgv_span_t *span_y)
{
  boundary->tiles_x = tiles_x;
  boundary->tiles_y = tiles_y;
  boundary->record = record;
  boundary->extent_x = (int *)dgv_checked_calloc((size_t)tiles_x, sizeof(int));
  boundary->extent_y = (int *)dgv_checked_calloc((size_t)tiles_y, sizeof(int));
  for (int tx = 0; tx < tiles_x; tx++) boundary->extent_x[tx] = span_x[tx].extent;
  for (int ty = 0; ty < tiles_y; ty++) boundary->extent_y[ty] = span_y[ty].extent;
  for (int parity = 0; parity < 2; parity++) {
    boundary->written[parity] = 0;
    boundary->side[parity] =
        (double **)dgv_checked_calloc((size_t)tiles_x * tiles_y * DGV_EDGES, sizeof(double *));
    for (int ty = 0; ty < tiles_y; ty++)
      for (int tx = 0; tx < tiles_x; tx++) {
        double **sides = boundary->side[parity] + ((size_t)ty * tiles_x + tx) * DGV_EDGES;
        size_t rows = (size_t)span_y[ty].extent * record;
        size_t cols = (size_t)span_x[tx].extent * record;
        if (ty > 0) sides[DGV_NORTH] = (double *)dgv_checked_calloc(cols, sizeof(double));
        if (ty < tiles_y - 1) sides[DGV_SOUTH] = (double *)dgv_checked_calloc(cols, sizeof(double));
        if (tx > 0) sides[DGV_WEST] = (double *)dgv_checked_calloc(rows, sizeof(double));
        if (tx < tiles_x - 1) sides[DGV_EAST] = (double *)dgv_checked_calloc(rows, sizeof(double));
      }
  }
}

static void boundary_free(dgv_boundary_t *boundary)
{
  for (int parity = 0; parity < 2; parity++) {
    if (!boundary->side[parity]) continue;
    for (size_t i = 0; i < (size_t)boundary->tiles_x * boundary->tiles_y * DGV_EDGES; i++)
      free(boundary->side[parity][i]);
    free(boundary->side[parity]);
    boundary->side[parity] = NULL;
  }
  free(boundary->extent_x);
  free(boundary->extent_y);
  boundary->extent_x = NULL;
  boundary->extent_y = NULL;
}

static double *boundary_slot(const dgv_boundary_t *boundary, int parity, int tx, int ty,
                             int side)
{
  return boundary->side[parity][((size_t)ty * boundary->tiles_x + tx) * DGV_EDGES + side];
}

/* A record of the scratch layout is the import of one receiving tile side */
int dgv_boundary_value(const dgv_run_t *run, int level, int parity, int horizontal, int border,
                       int tile, int direction, int position, int index, int *value)
{
  if (level < 0 || level >= DGV_LEVELS || parity < 0 || parity > 1) return 0;
  const dgv_boundary_t *boundary = &run->boundary[level];
  if (!boundary->side[parity] || !boundary->written[parity]) return 0;
  if (index < 0 || index >= boundary->record || direction < 0 || direction > 1) return 0;

  int tx, ty, side, extent;
  if (!horizontal) {
    if (border < 0 || border >= boundary->tiles_x - 1 || tile < 0 || tile >= boundary->tiles_y)
      return 0;
    tx = direction == 0 ? border + 1 : border;
    ty = tile;
    side = direction == 0 ? DGV_WEST : DGV_EAST;
    extent = boundary->extent_y[ty];
  } else {
    if (border < 0 || border >= boundary->tiles_y - 1 || tile < 0 || tile >= boundary->tiles_x)
      return 0;
    tx = tile;
    ty = direction == 0 ? border + 1 : border;
    side = direction == 0 ? DGV_NORTH : DGV_SOUTH;
    extent = boundary->extent_x[tx];
  }
  if (position < 0 || position >= extent) return 0;
  *value = (int)boundary_slot(boundary, parity, tx, ty, side)[(size_t)position * boundary->record +
                                                              index];
  return 1;
}

/* -----------------------------------------------------------------------------
 * Trace of one tile sweep
 * ----------------------------------------------------------------------------- */
void dgv_trace_select(dgv_trace_t *trace, int level, int outer, int tile_col, int tile_row)
{
  memset(trace, 0, sizeof(*trace));
  trace->level = level;
  trace->outer = outer;
  trace->tile_col = tile_col;
  trace->tile_row = tile_row;
}

/* Keeps the selection, drops what the last run recorded */
void dgv_trace_free(dgv_trace_t *trace)
{
  for (int side = 0; side < DGV_EDGES; side++) {
    free(trace->imported[side]);
    free(trace->exported[side]);
    trace->imported[side] = NULL;
    trace->exported[side] = NULL;
  }
  free(trace->belief);
  trace->belief = NULL;
  trace->found = 0;
}

static double *copy_records(const double *records, int count, int record)
{
  double *copy = (double *)dgv_checked_calloc((size_t)count * record, sizeof(double));
  memcpy(copy, records, (size_t)count * record * sizeof(double));
  return copy;
}

/* -----------------------------------------------------------------------------
 * Selection of one node into the level's outputs
 * ----------------------------------------------------------------------------- */
static void select_node(dgv_run_t *run, int level, int x, int y, const double *belief)
{
  const dgv_desc_t *desc = &run->desc;
  int L = (int)desc->disp_range;
  int x_full = x << run->finest;
  dgv_select_t result;

  if (run->double_mode) {
    dgv_select_double(L, (int)desc->conf_scale, x_full, belief, &result);
  } else {
    int16_t fixed[DGV_MAX_DISP];
    for (int d = 0; d < L; d++) fixed[d] = (int16_t)belief[d];
    dgv_select(L, (int)desc->conf_scale, x_full, fixed, &result);
  }

  if (level > run->finest) {
    run->seed[level][(size_t)y * run->seed_width[level] + x] = (uint8_t)result.seed;
    return;
  }
  size_t index = (size_t)y * run->raw.width + x;
  run->raw.disp[index] = (uint16_t)result.disp;
  run->raw.conf[index] = (uint8_t)result.conf;
  run->raw.disp_real[index] = result.disp_real;
  if (result.disp == DGV_DISP_INVALID) {
    run->raw.conf_real[index] = 0.0;
  } else if (run->double_mode) {
    double margin = 0.0;
    double second = 0.0;
    int have_second = 0;
    for (int d = 0; d < L; d++) {
      if (abs(d - result.best) < 2) continue;
      if (!have_second || belief[d] < second) second = belief[d];
      have_second = 1;
    }
    margin = have_second ? second - belief[result.best] : 0.0;
    double conf = margin * desc->conf_scale / 16.0;
    run->raw.conf_real[index] = conf > 255.0 ? 255.0 : conf;
  } else {
    run->raw.conf_real[index] = result.conf;
  }
}

/* -----------------------------------------------------------------------------
 * One level: outer iterations over the tile grid
 * ----------------------------------------------------------------------------- */
/* Sender and receiver of the export on one side, in tile-local coordinates of the sender's
 * tile; the neighbour on that side spans the full tile size or starts OV before our end */
static void export_side(const dgv_sweep_t *sweep, const dgv_sweep_result_t *result, int side,
                        int overlap, double *records)
{
  int record = sweep->disp_range + 1;
  if (side == DGV_EAST || side == DGV_WEST) {
    int col = side == DGV_EAST ? sweep->cols - overlap - 1 : overlap;
    for (int row = 0; row < sweep->rows; row++)
      dgv_sweep_message(sweep, result, col, row, side, records + (size_t)row * record);
  } else {
    int row = side == DGV_SOUTH ? sweep->rows - overlap - 1 : overlap;
    for (int col = 0; col < sweep->cols; col++)
      dgv_sweep_message(sweep, result, col, row, side, records + (size_t)col * record);
  }
}

static void trace_sweep(dgv_trace_t *trace, const dgv_sweep_t *sweep,
                        dgv_sweep_result_t *result, int outer, int seeded,
                        double *const exported[DGV_EDGES])
{
  int record = sweep->disp_range + 1;

  trace->found = 1;
  trace->disp_range = sweep->disp_range;
  trace->field[DGV_TRACE_X0] = sweep->x0;
  trace->field[DGV_TRACE_Y0] = sweep->y0;
  trace->field[DGV_TRACE_COLS] = sweep->cols;
  trace->field[DGV_TRACE_ROWS] = sweep->rows;
  trace->field[DGV_TRACE_SEEDED] = seeded;
  for (int side = 0; side < DGV_EDGES; side++) {
    int along = (side == DGV_NORTH || side == DGV_SOUTH) ? sweep->cols : sweep->rows;
    trace->field[DGV_TRACE_NORTH + side] = sweep->side_zero[side] ? DGV_SIDE_ZERO
                                           : outer == 1          ? DGV_SIDE_INIT
                                                                 : DGV_SIDE_IMPORT;
    if (sweep->import[side])
      trace->imported[side] = copy_records(sweep->import[side], along, record);
    if (exported[side]) trace->exported[side] = copy_records(exported[side], along, record);
  }

  /* the belief array moves to the trace */
  trace->belief = result->belief;
  result->belief = NULL;
}

static void run_level(dgv_run_t *run, int level, dgv_trace_t *trace)
{
  const dgv_desc_t *desc = &run->desc;
  int L = (int)desc->disp_range;
  int record = L + 1;
  int width, height;
  int overlap = (int)desc->overlap;
  int exchange = desc->algorithm != DGV_ALGO_BLOCK;
  int outer = dgv_outer_iterations(desc, level);
  int seeded = desc->algorithm == DGV_ALGO_HIER && level < run->finest + run->level_count - 1;

  dgv_level_size(desc, level, &width, &height);
  int tile_width = (int)desc->tile_width[level];
  int tile_height = dgv_tile_height(level);
  int tiles_x = dgv_tile_count(width, tile_width, overlap);
  int tiles_y = dgv_tile_count(height, tile_height, overlap);
  dgv_span_t *span_x = (dgv_span_t *)dgv_checked_calloc((size_t)tiles_x, sizeof(dgv_span_t));
  dgv_span_t *span_y = (dgv_span_t *)dgv_checked_calloc((size_t)tiles_y, sizeof(dgv_span_t));
  for (int i = 0; i < tiles_x; i++) dgv_tile_span(width, tile_width, overlap, i, &span_x[i]);
  for (int i = 0; i < tiles_y; i++) dgv_tile_span(height, tile_height, overlap, i, &span_y[i]);

  dgv_boundary_t *boundary = &run->boundary[level];
  boundary_alloc(boundary, tiles_x, tiles_y, record, span_x, span_y);

  for (int k = 1; k <= outer; k++) {
    for (int ty = 0; ty < tiles_y; ty++) {
      for (int tx = 0; tx < tiles_x; tx++) {
        dgv_sweep_t sweep;
        dgv_sweep_result_t result;
        double *initial[DGV_EDGES] = {NULL, NULL, NULL, NULL};
        double *exported[DGV_EDGES] = {NULL, NULL, NULL, NULL};

        memset(&sweep, 0, sizeof(sweep));
        sweep.double_mode = run->double_mode;
        sweep.disp_range = L;
        sweep.slope = (int)desc->slope;
        sweep.trunc = (int)desc->trunc;
        sweep.iterations = (int)desc->iterations;
        sweep.level_width = width;
        sweep.level_height = height;
        sweep.x0 = span_x[tx].start;
        sweep.y0 = span_y[ty].start;
        sweep.cols = span_x[tx].extent;
        sweep.rows = span_y[ty].extent;
        sweep.cost = &run->cost[level];
        sweep.seed = seeded ? run->seed[level + 1] : NULL;
        sweep.seed_width = seeded ? run->seed_width[level + 1] : 0;

        /* imports: initial message at k = 1, else the other parity */
        for (int side = 0; side < DGV_EDGES; side++) {
          double *slot = boundary_slot(boundary, (k - 1) % 2, tx, ty, side);
          sweep.side_zero[side] = !exchange || !slot;
          if (sweep.side_zero[side]) continue;
          if (k > 1) {
            sweep.import[side] = slot;
            continue;
          }
          int along = (side == DGV_NORTH || side == DGV_SOUTH) ? sweep.cols : sweep.rows;
          initial[side] = (double *)dgv_checked_calloc((size_t)along * record, sizeof(double));
          for (int i = 0; i < along; i++) {
            int sx = side == DGV_WEST ? sweep.x0 - 1
                     : side == DGV_EAST ? sweep.x0 + sweep.cols : sweep.x0 + i;
            int sy = side == DGV_NORTH ? sweep.y0 - 1
                     : side == DGV_SOUTH ? sweep.y0 + sweep.rows : sweep.y0 + i;
            for (int d = 0; d < L; d++)
              initial[side][(size_t)i * record + d] = dgv_initial_message(&sweep, sx, sy, d);
          }
          sweep.import[side] = initial[side];
        }

        dgv_sweep_run(&sweep, &result);
        run->updates += result.updates;

        /* exports to parity k mod 2, in every outer iteration but the last */
        if (exchange && k < outer) {
          int parity = k % 2;
          boundary->written[parity] = 1;
          if (tx < tiles_x - 1)
            exported[DGV_EAST] = boundary_slot(boundary, parity, tx + 1, ty, DGV_WEST);
          if (tx > 0) exported[DGV_WEST] = boundary_slot(boundary, parity, tx - 1, ty, DGV_EAST);
          if (ty < tiles_y - 1)
            exported[DGV_SOUTH] = boundary_slot(boundary, parity, tx, ty + 1, DGV_NORTH);
          if (ty > 0) exported[DGV_NORTH] = boundary_slot(boundary, parity, tx, ty - 1, DGV_SOUTH);
          for (int side = 0; side < DGV_EDGES; side++)
            if (exported[side]) export_side(&sweep, &result, side, overlap, exported[side]);
        }

        /* outputs of the core at the final outer iteration */
        if (k == outer) {
          for (int y = span_y[ty].core_start; y <= span_y[ty].core_end; y++)
            for (int x = span_x[tx].core_start; x <= span_x[tx].core_end; x++) {
              size_t node = (size_t)(y - sweep.y0) * sweep.cols + (x - sweep.x0);
              select_node(run, level, x, y, result.belief + node * L);
            }
        }

        if (trace && trace->level == level && trace->outer == k && trace->tile_col == tx &&
            trace->tile_row == ty)
          trace_sweep(trace, &sweep, &result, k, seeded, exported);

        dgv_sweep_result_free(&result);
        for (int side = 0; side < DGV_EDGES; side++) free(initial[side]);
      }
    }
  }

  free(span_x);
  free(span_y);
}

/* -----------------------------------------------------------------------------
 * Whole job
 * ----------------------------------------------------------------------------- */
void dgv_run_job(dgv_run_t *run, const dgv_desc_t *desc, const dgv_scene_t *scene,
                 int double_mode)
{
  dgv_run_job_traced(run, desc, scene, double_mode, NULL);
}

void dgv_run_job_traced(dgv_run_t *run, const dgv_desc_t *desc, const dgv_scene_t *scene,
                        int double_mode, dgv_trace_t *trace)
{
  memset(run, 0, sizeof(*run));
  run->desc = *desc;
  run->double_mode = double_mode;
  run->finest = dgv_finest_level(desc);
  run->level_count = dgv_level_count(desc);
  int coarsest = run->finest + run->level_count - 1;

  dgv_costs_build(desc, scene, coarsest, run->cost);
  for (int level = run->finest + 1; level <= coarsest; level++) {
    dgv_level_size(desc, level, &run->seed_width[level], &run->seed_height[level]);
    run->seed[level] = (uint8_t *)dgv_checked_calloc(
        (size_t)run->seed_width[level] * run->seed_height[level], sizeof(uint8_t));
  }
  int width, height;
  dgv_level_size(desc, run->finest, &width, &height);
  dgv_map_alloc(&run->raw, width, height);

  /* coarsest level first */
  if (trace) dgv_trace_free(trace);
  for (int level = coarsest; level >= run->finest; level--) run_level(run, level, trace);

  if (dgv_post_pass(desc))
    dgv_post_run(desc, scene, double_mode, &run->raw, &run->final);
  else
    dgv_map_copy(&run->raw, &run->final);
}

void dgv_run_free(dgv_run_t *run)
{
  dgv_costs_free(run->cost);
  for (int level = 0; level < DGV_LEVELS; level++) {
    free(run->seed[level]);
    run->seed[level] = NULL;
  }
  dgv_map_free(&run->raw);
  dgv_map_free(&run->final);
  for (int level = 0; level < DGV_LEVELS; level++) boundary_free(&run->boundary[level]);
}

/* -----------------------------------------------------------------------------
 * One block-based tile sweep
 * ----------------------------------------------------------------------------- */
void dgv_tile_block(const dgv_desc_t *desc, const dgv_cost_plane_t *cost, int level, int x0,
                    int y0, int cols, int rows, unsigned side_mask, dgv_tile_result_t *result)
{
  dgv_sweep_t sweep;
  dgv_sweep_result_t sweep_result;
  int L = (int)desc->disp_range;
  int width, height;

  (void)side_mask;
  dgv_level_size(desc, level, &width, &height);
  memset(&sweep, 0, sizeof(sweep));
  sweep.disp_range = L;
  sweep.slope = (int)desc->slope;
  sweep.trunc = (int)desc->trunc;
  sweep.iterations = (int)desc->iterations;
  sweep.level_width = width;
  sweep.level_height = height;
  sweep.x0 = x0;
  sweep.y0 = y0;
  sweep.cols = cols;
  sweep.rows = rows;
  sweep.cost = cost;
  for (int side = 0; side < DGV_EDGES; side++) sweep.side_zero[side] = 1;
  dgv_sweep_run(&sweep, &sweep_result);

  /* beliefs and final messages */
  result->x0 = x0;
  result->y0 = y0;
  result->cols = cols;
  result->rows = rows;
  result->disp_range = L;
  result->updates = sweep_result.updates;
  size_t nodes = (size_t)cols * rows;
  result->belief = (int16_t *)dgv_checked_calloc(nodes * L, sizeof(int16_t));
  result->msg = (int16_t *)dgv_checked_calloc(nodes * DGV_EDGES * L, sizeof(int16_t));
  result->norm = (int16_t *)dgv_checked_calloc(nodes * DGV_EDGES, sizeof(int16_t));
  for (size_t i = 0; i < nodes * L; i++) result->belief[i] = (int16_t)sweep_result.belief[i];
  for (int row = 0; row < rows; row++)
    for (int col = 0; col < cols; col++)
      for (int edge = 0; edge < DGV_EDGES; edge++) {
        double record[DGV_MAX_DISP + 1];
        size_t node = (size_t)row * cols + col;
        dgv_sweep_message(&sweep, &sweep_result, col, row, edge, record);
        for (int d = 0; d < L; d++)
          result->msg[(node * DGV_EDGES + edge) * L + d] = (int16_t)record[d];
        result->norm[node * DGV_EDGES + edge] = (int16_t)record[L];
      }
  dgv_sweep_result_free(&sweep_result);
}

void dgv_tile_result_free(dgv_tile_result_t *result)
{
  free(result->belief);
  free(result->msg);
  free(result->norm);
  result->belief = NULL;
  result->msg = NULL;
  result->norm = NULL;
}
