/* =============================================================================
 * dgv_sweep.h  Tile sweep of the reference model (internal)
 * ============================================================================= */

#ifndef DGV_SWEEP_H
#define DGV_SWEEP_H

#include <stddef.h>

#include "dgv_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int      double_mode;
  size_t   count;
  int16_t *fixed;
  double  *real;
} dgv_buffer_t;

typedef struct {
  int                     double_mode;
  int                     disp_range;
  int                     slope;
  int                     trunc;
  int                     iterations;
  int                     level_width;
  int                     level_height;
  int                     x0;
  int                     y0;
  int                     cols;
  int                     rows;
  const dgv_cost_plane_t *cost;
  const uint8_t          *seed;         /* seed map of the next coarser level, or NULL */
  int                     seed_width;
  int                     side_zero[DGV_EDGES];
  const double           *import[DGV_EDGES];   /* records of L + 1 along each side */
} dgv_sweep_t;

typedef struct {
  double      *belief;     /* [row][col][d], total of each node's last update */
  dgv_buffer_t messages;   /* [row][col][edge][L values, norm] */
  uint64_t     updates;
} dgv_sweep_result_t;

void   dgv_sweep_run(const dgv_sweep_t *sweep, dgv_sweep_result_t *result);
void   dgv_sweep_message(const dgv_sweep_t *sweep, const dgv_sweep_result_t *result, int col,
                         int row, int edge, double *record);
void   dgv_sweep_result_free(dgv_sweep_result_t *result);
double dgv_initial_message(const dgv_sweep_t *sweep, int x, int y, int d);
double dgv_buffer_get(const dgv_buffer_t *buffer, size_t index);
void   dgv_buffer_free(dgv_buffer_t *buffer);

#ifdef __cplusplus
}
#endif

#endif
