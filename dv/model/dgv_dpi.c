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
  int16_t total_out[DGV_MAX_DISP];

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
