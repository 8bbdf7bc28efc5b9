/* =============================================================================
 * dgv_post.c  Post-filter, 3x3 median and upsampler
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

static int clamp_int(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}

/* -----------------------------------------------------------------------------
 * Maps
 * ----------------------------------------------------------------------------- */
void dgv_map_alloc(dgv_map_t *map, int width, int height)
{
  size_t pixels = (size_t)width * height;
  map->width = width;
  map->height = height;
  map->disp = (uint16_t *)dgv_checked_calloc(pixels, sizeof(uint16_t));
  map->conf = (uint8_t *)dgv_checked_calloc(pixels, sizeof(uint8_t));
  map->disp_real = (double *)dgv_checked_calloc(pixels, sizeof(double));
  map->conf_real = (double *)dgv_checked_calloc(pixels, sizeof(double));
}

void dgv_map_free(dgv_map_t *map)
{
  free(map->disp);
  free(map->conf);
  free(map->disp_real);
  free(map->conf_real);
  memset(map, 0, sizeof(*map));
}

void dgv_map_copy(const dgv_map_t *source, dgv_map_t *target)
{
  size_t pixels = (size_t)source->width * source->height;
  dgv_map_alloc(target, source->width, source->height);
  memcpy(target->disp, source->disp, pixels * sizeof(uint16_t));
  memcpy(target->conf, source->conf, pixels * sizeof(uint8_t));
  memcpy(target->disp_real, source->disp_real, pixels * sizeof(double));
  memcpy(target->conf_real, source->conf_real, pixels * sizeof(double));
}

static void set_invalid(dgv_map_t *map, size_t index)
{
  map->disp[index] = DGV_DISP_INVALID;
  map->conf[index] = 0;
  map->disp_real[index] = -1.0;
  map->conf_real[index] = 0.0;
}

static uint16_t real_code(double disp)
{
  if (disp < 0.0) return DGV_DISP_INVALID;
  return (uint16_t)floor(disp * 16.0 + 0.5);
}

/* -----------------------------------------------------------------------------
 * Uniqueness threshold and median
 * ----------------------------------------------------------------------------- */
static int compare_codes(const void *a, const void *b)
{
  unsigned left = *(const unsigned *)a;
  unsigned right = *(const unsigned *)b;
  return (left > right) - (left < right);
}

static int compare_reals(const void *a, const void *b)
{
  double left = *(const double *)a;
  double right = *(const double *)b;
  /* invalid sorts above every valid value */
  if (left < 0.0) left = INFINITY;
  if (right < 0.0) right = INFINITY;
  return (left > right) - (left < right);
}

void dgv_postfilter(const dgv_desc_t *desc, int double_mode, const dgv_map_t *raw,
                    dgv_map_t *out)
{
  int width = raw->width;
  int height = raw->height;
  dgv_map_t unique;

  /* uniqueness */
  dgv_map_copy(raw, &unique);
  for (size_t i = 0; i < (size_t)width * height; i++) {
    int low = double_mode ? unique.conf_real[i] < desc->uniq_thresh
                          : unique.conf[i] < desc->uniq_thresh;
    if (low) set_invalid(&unique, i);
  }
  if (!desc->median_en) {
    *out = unique;
    return;
  }

  /* median of the clamped 3x3 window */
  dgv_map_alloc(out, width, height);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      size_t centre = (size_t)y * width + x;
      unsigned codes[9];
      double reals[9];
      int count = 0;
      for (int dy = -1; dy <= 1; dy++)
        for (int dx = -1; dx <= 1; dx++) {
          size_t index = (size_t)clamp_int(y + dy, 0, height - 1) * width +
                         clamp_int(x + dx, 0, width - 1);
          codes[count] = unique.disp[index];
          reals[count] = unique.disp_real[index];
          count++;
        }
      qsort(codes, 9, sizeof(unsigned), compare_codes);
      qsort(reals, 9, sizeof(double), compare_reals);

      int invalid = double_mode ? (unique.disp_real[centre] < 0.0 || reals[4] < 0.0)
                                : (unique.disp[centre] == DGV_DISP_INVALID ||
                                   codes[4] == DGV_DISP_INVALID);
      if (invalid) {
        set_invalid(out, centre);
        continue;
      }
      out->disp[centre] = (uint16_t)codes[4];
      out->conf[centre] = unique.conf[centre];
      out->disp_real[centre] = double_mode ? reals[4] : codes[4] / 16.0;
      out->conf_real[centre] = unique.conf_real[centre];
      if (double_mode) out->disp[centre] = real_code(reals[4]);
    }
  }
  dgv_map_free(&unique);
}

/* -----------------------------------------------------------------------------
 * Joint bilateral upsampler, level 1 to full resolution
 * ----------------------------------------------------------------------------- */
static int guide_at(const dgv_scene_t *scene, int x, int y)
{
  x = clamp_int(x, 0, scene->width - 1);
  y = clamp_int(y, 0, scene->height - 1);
  return scene->left[(size_t)y * scene->width + x];
}

void dgv_upsample(const dgv_desc_t *desc, const dgv_scene_t *scene, int double_mode,
                  const dgv_map_t *low, dgv_map_t *out)
{
  int width = scene->width;
  int height = scene->height;

  dgv_map_alloc(out, width, height);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      size_t index = (size_t)y * width + x;
      int xc = x >> 1;
      int yc = y >> 1;
      int phase = (x & 1) + 2 * (y & 1);
      int guide = guide_at(scene, x, y);
      uint64_t den = 0;
      uint64_t num = 0;
      double num_real = 0.0;

      /* weights over the 3x3 low-resolution window */
      for (int dy = -1; dy <= 1; dy++) {
        for (int dx = -1; dx <= 1; dx++) {
          int xl = clamp_int(xc + dx, 0, low->width - 1);
          int yl = clamp_int(yc + dy, 0, low->height - 1);
          size_t low_index = (size_t)yl * low->width + xl;
          int k = 3 * (dy + 1) + (dx + 1);
          int mean = (guide_at(scene, 2 * xl, 2 * yl) + guide_at(scene, 2 * xl + 1, 2 * yl) +
                      guide_at(scene, 2 * xl, 2 * yl + 1) +
                      guide_at(scene, 2 * xl + 1, 2 * yl + 1) + 2) >> 2;
          int range = abs(guide - mean) >> 3;
          if (range > 31) range = 31;
          int invalid = double_mode ? low->disp_real[low_index] < 0.0
                                    : low->disp[low_index] == DGV_DISP_INVALID;
          if (invalid) continue;
          uint64_t weight = (uint64_t)desc->spatial_lut[phase][k] * desc->range_lut[range];
          den += weight;
          num += weight * low->disp[low_index];
          num_real += (double)weight * low->disp_real[low_index];
        }
      }

      /* normalize, confidence of the centre */
      size_t centre = (size_t)yc * low->width + xc;
      if (den == 0) {
        set_invalid(out, index);
        continue;
      }
      if (double_mode) {
        out->disp_real[index] = num_real / (double)den;
        out->disp[index] = real_code(out->disp_real[index]);
      } else {
        out->disp[index] = (uint16_t)(num / den);
        out->disp_real[index] = out->disp[index] / 16.0;
      }
      out->conf[index] = low->conf[centre];
      out->conf_real[index] = low->conf_real[centre];
    }
  }
}

/* -----------------------------------------------------------------------------
 * Whole post-pass
 * ----------------------------------------------------------------------------- */
void dgv_post_run(const dgv_desc_t *desc, const dgv_scene_t *scene, int double_mode,
                  const dgv_map_t *raw, dgv_map_t *final)
{
  dgv_map_t filtered;

  dgv_postfilter(desc, double_mode, raw, &filtered);
  if (!desc->half_res) {
    *final = filtered;
    return;
  }
  dgv_upsample(desc, scene, double_mode, &filtered, final);
  dgv_map_free(&filtered);
}
