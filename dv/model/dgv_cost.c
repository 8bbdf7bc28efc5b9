/* =============================================================================
 * dgv_cost.c  Data cost at full resolution and the cost pyramid
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

int dgv_cost_at(const dgv_cost_plane_t *plane, int x, int y, int d)
{
  return plane->cost[((size_t)y * plane->width + x) * plane->disp_range + d];
}

/* -----------------------------------------------------------------------------
 * Level 0
 * ----------------------------------------------------------------------------- */
static void build_level0(const dgv_desc_t *desc, const dgv_scene_t *scene,
                         dgv_cost_plane_t *plane)
{
  int width = scene->width;
  int height = scene->height;
  int disp_range = (int)desc->disp_range;
  size_t pixels = (size_t)width * height;
  uint64_t *code_left = (uint64_t *)dgv_checked_calloc(pixels, sizeof(uint64_t));
  uint64_t *code_right = (uint64_t *)dgv_checked_calloc(pixels, sizeof(uint64_t));

  /* census codes */
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) {
      code_left[(size_t)y * width + x] =
          dgv_census_code(scene->left, width, height, x, y, desc->census);
      code_right[(size_t)y * width + x] =
          dgv_census_code(scene->right, width, height, x, y, desc->census);
    }

  /* blended cost */
  plane->width = width;
  plane->height = height;
  plane->disp_range = disp_range;
  plane->cost = (uint16_t *)dgv_checked_calloc(pixels * disp_range, sizeof(uint16_t));
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) {
      size_t left = (size_t)y * width + x;
      uint16_t *out = plane->cost + left * disp_range;
      for (int d = 0; d < disp_range; d++) {
        if (x - d < 0) {
          out[d] = 255;
          continue;
        }
        size_t right = left - d;
        out[d] = (uint16_t)dgv_cost0(code_left[left], code_right[right], scene->left[left],
                                     scene->right[right], desc->w_census, desc->w_ad,
                                     desc->ad_thresh);
      }
    }

  free(code_left);
  free(code_right);
}

/* -----------------------------------------------------------------------------
 * 2x2 sums with the odd edge replicated
 * ----------------------------------------------------------------------------- */
void dgv_cost_pyramid_step(const dgv_cost_plane_t *fine, dgv_cost_plane_t *coarse)
{
  int disp_range = fine->disp_range;
  coarse->width = (fine->width + 1) / 2;
  coarse->height = (fine->height + 1) / 2;
  coarse->disp_range = disp_range;
  coarse->cost = (uint16_t *)dgv_checked_calloc((size_t)coarse->width * coarse->height * disp_range,
                                            sizeof(uint16_t));

  for (int y = 0; y < coarse->height; y++) {
    int y0 = 2 * y;
    int y1 = 2 * y + 1 < fine->height ? 2 * y + 1 : fine->height - 1;
    for (int x = 0; x < coarse->width; x++) {
      int x0 = 2 * x;
      int x1 = 2 * x + 1 < fine->width ? 2 * x + 1 : fine->width - 1;
      uint16_t *out = coarse->cost + ((size_t)y * coarse->width + x) * disp_range;
      for (int d = 0; d < disp_range; d++) {
        int sum = dgv_cost_at(fine, x0, y0, d) + dgv_cost_at(fine, x1, y0, d) +
                  dgv_cost_at(fine, x0, y1, d) + dgv_cost_at(fine, x1, y1, d);
        out[d] = (uint16_t)(sum > DGV_COST_MAX ? DGV_COST_MAX : sum);
      }
    }
  }
}

void dgv_costs_build(const dgv_desc_t *desc, const dgv_scene_t *scene, int top_level,
                     dgv_cost_plane_t cost[DGV_LEVELS])
{
  memset(cost, 0, sizeof(dgv_cost_plane_t) * DGV_LEVELS);
  build_level0(desc, scene, &cost[0]);
  for (int level = 1; level <= top_level && level < DGV_LEVELS; level++)
    dgv_cost_pyramid_step(&cost[level - 1], &cost[level]);
}

void dgv_costs_free(dgv_cost_plane_t cost[DGV_LEVELS])
{
  for (int level = 0; level < DGV_LEVELS; level++) {
    free(cost[level].cost);
    cost[level].cost = NULL;
  }
}
