/* =============================================================================
 * dgv_arith.c  Census, data cost, node update and selection arithmetic
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

/* Zeroed allocation that ends the run when memory is out */
void *dgv_checked_calloc(size_t count, size_t size)
{
  void *pointer = calloc(count ? count : 1, size);
  if (!pointer) {
    fprintf(stderr, "dgv_model: out of memory (%zu x %zu bytes)\n", count, size);
    exit(2);
  }
  return pointer;
}

/* -----------------------------------------------------------------------------
 * Saturation and reciprocal
 * ----------------------------------------------------------------------------- */
int dgv_sat16(int64_t value)
{
  if (value > DGV_MSG_MAX) return DGV_MSG_MAX;
  if (value < DGV_MSG_MIN) return DGV_MSG_MIN;
  return (int)value;
}

int dgv_recip(int disp_range)
{
  if (disp_range <= 0) return 0;
  return (int)(((1L << DGV_RECIP_SHIFT) + disp_range / 2) / disp_range);
}

/* Arithmetic shift right that floors for negative values on every compiler */
static int64_t shift_floor(int64_t value, int shift)
{
  int64_t divisor = (int64_t)1 << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

/* -----------------------------------------------------------------------------
 * Census and data cost
 * ----------------------------------------------------------------------------- */
static void census_window(unsigned census, int *half_x, int *half_y)
{
  switch (census) {
    case DGV_CENSUS_7X7: *half_x = 3; *half_y = 3; break;
    case DGV_CENSUS_9X7: *half_x = 4; *half_y = 3; break;
    default:             *half_x = 2; *half_y = 2; break;
  }
}

int dgv_census_bits(unsigned census)
{
  int half_x, half_y;
  census_window(census, &half_x, &half_y);
  return (2 * half_x + 1) * (2 * half_y + 1) - 1;
}

static int clamp_int(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}

uint64_t dgv_census_code(const uint8_t *image, int width, int height, int x, int y,
                         unsigned census)
{
  int half_x, half_y;
  uint64_t code = 0;
  int bit = 0;
  int centre = image[(size_t)y * width + x];

  census_window(census, &half_x, &half_y);
  for (int dy = -half_y; dy <= half_y; dy++) {
    int row = clamp_int(y + dy, 0, height - 1);
    for (int dx = -half_x; dx <= half_x; dx++) {
      if (dx == 0 && dy == 0) continue;
      int column = clamp_int(x + dx, 0, width - 1);
      if (image[(size_t)row * width + column] < centre) code |= (uint64_t)1 << bit;
      bit++;
    }
  }
  return code;
}

static int popcount64(uint64_t value)
{
  int count = 0;
  while (value) {
    value &= value - 1;
    count++;
  }
  return count;
}

int dgv_cost0(uint64_t code_left, uint64_t code_right, int pixel_left, int pixel_right,
              unsigned w_census, unsigned w_ad, unsigned ad_thresh)
{
  int ham = popcount64(code_left ^ code_right);
  int ad = abs(pixel_left - pixel_right);
  if (ad > (int)ad_thresh) ad = (int)ad_thresh;
  int blend = ((int)w_census * ham + (int)w_ad * ad) >> 2;
  return blend > 255 ? 255 : blend;
}

/* -----------------------------------------------------------------------------
 * Node update, fixed point
 * ----------------------------------------------------------------------------- */
void dgv_node_update(int disp_range, int slope, int trunc, int descending,
                     const int32_t cost[DGV_MAX_DISP],
                     const int16_t msg[DGV_EDGES][DGV_MAX_DISP],
                     const int16_t norm[DGV_EDGES], unsigned zero_mask,
                     int16_t out_msg[DGV_EDGES][DGV_MAX_DISP],
                     int16_t out_norm[DGV_EDGES], int16_t *total)
{
  int32_t incoming[DGV_EDGES][DGV_MAX_DISP];
  int32_t sum[DGV_MAX_DISP];
  int32_t h[DGV_MAX_DISP];
  int32_t forward[DGV_MAX_DISP];
  int recip = dgv_recip(disp_range);
  int first_d = descending ? disp_range - 1 : 0;
  int step = descending ? -1 : 1;

  /* incoming and total */
  for (int j = 0; j < DGV_EDGES; j++)
    for (int d = 0; d < disp_range; d++)
      incoming[j][d] = (zero_mask >> j) & 1 ? 0 : dgv_sat16((int64_t)msg[j][d] - norm[j]);

  for (int d = 0; d < disp_range; d++) {
    sum[d] = cost[d] + incoming[0][d] + incoming[1][d] + incoming[2][d] + incoming[3][d];
    total[d] = (int16_t)dgv_sat16(sum[d]);
  }

  for (int t = 0; t < DGV_EDGES; t++) {
    int32_t hmin = DGV_MSG_MAX;
    int64_t message_sum = 0;

    /* h and first pass */
    for (int d = 0; d < disp_range; d++) {
      h[d] = dgv_sat16((int64_t)sum[d] - incoming[t][d]);
      if (h[d] < hmin) hmin = h[d];
    }
    int d = first_d;
    forward[d] = h[d];
    for (int i = 1; i < disp_range; i++) {
      int previous = d;
      d += step;
      int32_t carried = dgv_sat16((int64_t)forward[previous] + slope);
      forward[d] = h[d] < carried ? h[d] : carried;
    }

    /* second pass, truncation and sum */
    int32_t threshold = dgv_sat16((int64_t)hmin + trunc);
    int32_t backward = forward[d];
    for (int i = 0; i < disp_range; i++) {
      if (i > 0) {
        d -= step;
        int32_t carried = dgv_sat16((int64_t)backward + slope);
        backward = forward[d] < carried ? forward[d] : carried;
      }
      int32_t out = backward < threshold ? backward : threshold;
      out_msg[t][d] = (int16_t)out;
      message_sum += out;
    }

    /* norm */
    out_norm[t] = (int16_t)dgv_sat16(shift_floor(message_sum * recip, DGV_RECIP_SHIFT));
    for (int e = disp_range; e < DGV_MAX_DISP; e++) out_msg[t][e] = 0;
  }
}

/* -----------------------------------------------------------------------------
 * Node update, real arithmetic
 * ----------------------------------------------------------------------------- */
void dgv_node_update_double(int disp_range, double slope, double trunc,
                            const double cost[DGV_MAX_DISP],
                            const double msg[DGV_EDGES][DGV_MAX_DISP],
                            const double norm[DGV_EDGES], unsigned zero_mask,
                            double out_msg[DGV_EDGES][DGV_MAX_DISP],
                            double out_norm[DGV_EDGES], double *total)
{
  double incoming[DGV_EDGES][DGV_MAX_DISP];
  double h[DGV_MAX_DISP];
  double envelope[DGV_MAX_DISP];

  for (int j = 0; j < DGV_EDGES; j++)
    for (int d = 0; d < disp_range; d++)
      incoming[j][d] = (zero_mask >> j) & 1 ? 0.0 : msg[j][d] - norm[j];

  for (int d = 0; d < disp_range; d++)
    total[d] = cost[d] + incoming[0][d] + incoming[1][d] + incoming[2][d] + incoming[3][d];

  for (int t = 0; t < DGV_EDGES; t++) {
    double hmin = 0.0;
    double message_sum = 0.0;

    for (int d = 0; d < disp_range; d++) {
      h[d] = total[d] - incoming[t][d];
      if (d == 0 || h[d] < hmin) hmin = h[d];
    }

    /* lower envelope by two passes */
    envelope[0] = h[0];
    for (int d = 1; d < disp_range; d++) {
      double carried = envelope[d - 1] + slope;
      envelope[d] = h[d] < carried ? h[d] : carried;
    }
    for (int d = disp_range - 2; d >= 0; d--) {
      double carried = envelope[d + 1] + slope;
      if (carried < envelope[d]) envelope[d] = carried;
    }

    for (int d = 0; d < disp_range; d++) {
      double out = envelope[d] < hmin + trunc ? envelope[d] : hmin + trunc;
      out_msg[t][d] = out;
      message_sum += out;
    }
    out_norm[t] = message_sum / disp_range;
    for (int e = disp_range; e < DGV_MAX_DISP; e++) out_msg[t][e] = 0.0;
  }
}

/* -----------------------------------------------------------------------------
 * Selection
 * ----------------------------------------------------------------------------- */
void dgv_select(int disp_range, int conf_scale, int x_full, const int16_t *belief,
                dgv_select_t *result)
{
  int best = 0;
  int second = 0;
  int have_second = 0;

  /* winner and second best */
  for (int d = 1; d < disp_range; d++)
    if (belief[d] < belief[best]) best = d;
  for (int d = 0; d < disp_range; d++) {
    if (abs(d - best) < 2) continue;
    if (!have_second || belief[d] < second) second = belief[d];
    have_second = 1;
  }
  result->best = best;
  result->seed = best;
  result->second = second;
  result->margin = have_second ? second - belief[best] : 0;

  /* confidence */
  int64_t scaled = ((int64_t)result->margin * conf_scale) >> 4;
  result->conf = scaled > 255 ? 255u : (unsigned)scaled;

  /* parabola vertex, 4 fractional bits */
  result->frac = 0;
  if (best > 0 && best < disp_range - 1) {
    int cm = belief[best - 1];
    int c0 = belief[best];
    int cp = belief[best + 1];
    int den = cm + cp - 2 * c0;
    int num = cm - cp;
    if (den != 0) {
      int magnitude = (8 * abs(num)) / den;
      result->frac = num < 0 ? -magnitude : magnitude;
    }
  }
  result->disp = (unsigned)(16 * best + result->frac);
  result->disp_real = result->disp / 16.0;

  /* invalid beyond the left image edge */
  if (best > x_full) {
    result->disp = DGV_DISP_INVALID;
    result->conf = 0;
    result->disp_real = -1.0;
  }
}

void dgv_select_double(int disp_range, int conf_scale, int x_full, const double *belief,
                       dgv_select_t *result)
{
  int best = 0;
  double second = 0.0;
  int have_second = 0;

  for (int d = 1; d < disp_range; d++)
    if (belief[d] < belief[best]) best = d;
  for (int d = 0; d < disp_range; d++) {
    if (abs(d - best) < 2) continue;
    if (!have_second || belief[d] < second) second = belief[d];
    have_second = 1;
  }
  double margin = have_second ? second - belief[best] : 0.0;
  double scaled = margin * conf_scale / 16.0;

  result->best = best;
  result->seed = best;
  result->second = (int)second;
  result->margin = (int)margin;
  result->conf = scaled >= 255.0 ? 255u : (unsigned)scaled;

  /* exact vertex */
  double offset = 0.0;
  if (best > 0 && best < disp_range - 1) {
    double cm = belief[best - 1];
    double c0 = belief[best];
    double cp = belief[best + 1];
    double den = cm + cp - 2.0 * c0;
    if (den > 0.0) offset = (cm - cp) / (2.0 * den);
  }
  result->disp_real = best + offset;
  result->frac = (int)(offset * 16.0);
  double rounded = result->disp_real * 16.0 + 0.5;
  result->disp = rounded < 0.0 ? 0u : (unsigned)rounded;

  if (best > x_full) {
    result->disp = DGV_DISP_INVALID;
    result->conf = 0;
    result->disp_real = -1.0;
  }
}
