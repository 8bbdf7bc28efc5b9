/* =============================================================================
 * dgv_sweep.c  Bipartite sweep over one tile
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_sweep.h"

/* -----------------------------------------------------------------------------
 * Message buffers: 16-bit in fixed point, double in real arithmetic
 * ----------------------------------------------------------------------------- */
static void buffer_alloc(dgv_buffer_t *buffer, int double_mode, size_t count)
{
  buffer->double_mode = double_mode;
  buffer->count = count;
  buffer->fixed = double_mode ? NULL : (int16_t *)dgv_checked_calloc(count, sizeof(int16_t));
  buffer->real = double_mode ? (double *)dgv_checked_calloc(count, sizeof(double)) : NULL;
}

void dgv_buffer_free(dgv_buffer_t *buffer)
{
  free(buffer->fixed);
  free(buffer->real);
  buffer->fixed = NULL;
  buffer->real = NULL;
}

double dgv_buffer_get(const dgv_buffer_t *buffer, size_t index)
{
  return buffer->double_mode ? buffer->real[index] : buffer->fixed[index];
}

static void buffer_set(dgv_buffer_t *buffer, size_t index, double value)
{
  if (buffer->double_mode)
    buffer->real[index] = value;
  else
    buffer->fixed[index] = (int16_t)value;
}

/* -----------------------------------------------------------------------------
 * Initial message of an edge, by its sender
 * ----------------------------------------------------------------------------- */
double dgv_initial_message(const dgv_sweep_t *sweep, int x, int y, int d)
{
  if (!sweep->seed) return 0.0;
  int seed = sweep->seed[(size_t)(y / 2) * sweep->seed_width + x / 2];
  double value = (double)sweep->slope * abs(d - seed);
  return value < sweep->trunc ? value : (double)sweep->trunc;
}

static size_t slot(const dgv_sweep_t *sweep, int col, int row, int edge)
{
  return (((size_t)row * sweep->cols + col) * DGV_EDGES + edge) * (size_t)(sweep->disp_range + 1);
}

/* -----------------------------------------------------------------------------
 * Sweep
 * ----------------------------------------------------------------------------- */
void dgv_sweep_run(const dgv_sweep_t *sweep, dgv_sweep_result_t *result)
{
  static const int step_x[DGV_EDGES] = {0, 1, 0, -1};
  static const int step_y[DGV_EDGES] = {-1, 0, 1, 0};
  int L = sweep->disp_range;
  size_t record = (size_t)L + 1;
  size_t nodes = (size_t)sweep->cols * sweep->rows;
  dgv_buffer_t buffer[2];

  buffer_alloc(&buffer[0], sweep->double_mode, nodes * DGV_EDGES * record);
  buffer_alloc(&buffer[1], sweep->double_mode, nodes * DGV_EDGES * record);
  result->belief = (double *)dgv_checked_calloc(nodes * L, sizeof(double));
  result->updates = 0;

  /* every edge starts at the initial message with norm 0 */
  for (int row = 0; row < sweep->rows; row++)
    for (int col = 0; col < sweep->cols; col++)
      for (int edge = 0; edge < DGV_EDGES; edge++) {
        size_t base = slot(sweep, col, row, edge);
        for (int d = 0; d < L; d++)
          buffer_set(&buffer[0], base + d,
                     dgv_initial_message(sweep, sweep->x0 + col, sweep->y0 + row, d));
        buffer_set(&buffer[0], base + L, 0.0);
      }

  for (int iteration = 1; iteration <= sweep->iterations; iteration++) {
    const dgv_buffer_t *current = &buffer[(iteration - 1) % 2];
    dgv_buffer_t *next = &buffer[iteration % 2];
    int colour = (iteration - 1) % 2;

    for (int row = 0; row < sweep->rows; row++) {
      for (int col = 0; col < sweep->cols; col++) {
        int x = sweep->x0 + col;
        int y = sweep->y0 + row;

        /* nodes of the other colour keep their messages */
        if ((x + y) % 2 != colour) {
          size_t base = slot(sweep, col, row, 0);
          for (size_t i = 0; i < DGV_EDGES * record; i++)
            buffer_set(next, base + i, dgv_buffer_get(current, base + i));
          continue;
        }

        /* gather what the four neighbours sent */
        double msg[DGV_EDGES][DGV_MAX_DISP];
        double norm[DGV_EDGES];
        double cost[DGV_MAX_DISP];
        unsigned zero_mask = 0;
        for (int j = 0; j < DGV_EDGES; j++) {
          int nx = x + step_x[j];
          int ny = y + step_y[j];
          int ncol = col + step_x[j];
          int nrow = row + step_y[j];
          norm[j] = 0.0;
          for (int d = 0; d < L; d++) msg[j][d] = 0.0;
          if (nx < 0 || ny < 0 || nx >= sweep->level_width || ny >= sweep->level_height) {
            zero_mask |= 1u << j;
          } else if (ncol < 0 || nrow < 0 || ncol >= sweep->cols || nrow >= sweep->rows) {
            if (sweep->side_zero[j] || !sweep->import[j]) {
              zero_mask |= 1u << j;
            } else {
              int position = (j == DGV_NORTH || j == DGV_SOUTH) ? col : row;
              const double *import = sweep->import[j] + (size_t)position * record;
              for (int d = 0; d < L; d++) msg[j][d] = import[d];
              norm[j] = import[L];
            }
          } else {
            size_t base = slot(sweep, ncol, nrow, (j + 2) % DGV_EDGES);
            for (int d = 0; d < L; d++) msg[j][d] = dgv_buffer_get(current, base + d);
            norm[j] = dgv_buffer_get(current, base + L);
          }
        }
        for (int d = 0; d < L; d++) cost[d] = dgv_cost_at(sweep->cost, x, y, d);

        /* update */
        double out_msg[DGV_EDGES][DGV_MAX_DISP];
        double out_norm[DGV_EDGES];
        double *total = result->belief + ((size_t)row * sweep->cols + col) * L;
        if (sweep->double_mode) {
          dgv_node_update_double(L, sweep->slope, sweep->trunc, cost,
                                 (const double(*)[DGV_MAX_DISP])msg, norm, zero_mask, out_msg,
                                 out_norm, total);
        } else {
          int32_t cost_fixed[DGV_MAX_DISP];
          int16_t msg_fixed[DGV_EDGES][DGV_MAX_DISP];
          int16_t norm_fixed[DGV_EDGES];
          int16_t out_fixed[DGV_EDGES][DGV_MAX_DISP];
          int16_t out_norm_fixed[DGV_EDGES];
          int16_t total_fixed[DGV_MAX_DISP];
          for (int j = 0; j < DGV_EDGES; j++) {
            norm_fixed[j] = (int16_t)norm[j];
            for (int d = 0; d < L; d++) msg_fixed[j][d] = (int16_t)msg[j][d];
          }
          for (int d = 0; d < L; d++) cost_fixed[d] = (int32_t)cost[d];
          dgv_node_update(L, sweep->slope, sweep->trunc, 0, cost_fixed,
                          (const int16_t(*)[DGV_MAX_DISP])msg_fixed, norm_fixed, zero_mask,
                          out_fixed, out_norm_fixed, total_fixed);
          for (int j = 0; j < DGV_EDGES; j++) {
            out_norm[j] = out_norm_fixed[j];
            for (int d = 0; d < L; d++) out_msg[j][d] = out_fixed[j][d];
          }
          for (int d = 0; d < L; d++) total[d] = total_fixed[d];
        }
        result->updates++;

        /* outgoing messages */
        for (int t = 0; t < DGV_EDGES; t++) {
          size_t base = slot(sweep, col, row, t);
          for (int d = 0; d < L; d++) buffer_set(next, base + d, out_msg[t][d]);
          buffer_set(next, base + L, out_norm[t]);
        }
      }
    }
  }

  result->messages = buffer[sweep->iterations % 2];
  dgv_buffer_free(&buffer[(sweep->iterations + 1) % 2]);
}

/* Message sent by tile node (col, row) on edge: L values then the norm */
void dgv_sweep_message(const dgv_sweep_t *sweep, const dgv_sweep_result_t *result, int col,
                       int row, int edge, double *record)
{
  size_t base = slot(sweep, col, row, edge);
  for (int d = 0; d <= sweep->disp_range; d++)
    record[d] = dgv_buffer_get(&result->messages, base + d);
}

void dgv_sweep_result_free(dgv_sweep_result_t *result)
{
  free(result->belief);
  result->belief = NULL;
  dgv_buffer_free(&result->messages);
}
