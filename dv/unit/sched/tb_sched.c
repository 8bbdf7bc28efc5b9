/* =============================================================================
 * tb_sched.c  Tile grid and level shape from the reference model
 * ============================================================================= */

#include <string.h>

#include "dgv_model.h"

static void job_desc(int width, int height, int algorithm, int levels, int half_res,
                     int median_en, int uniq_thresh, dgv_desc_t *desc)
{
  memset(desc, 0, sizeof(*desc));
  desc->width = (unsigned)width;
  desc->height = (unsigned)height;
  desc->algorithm = (unsigned)algorithm;
  desc->levels = (unsigned)levels;
  desc->half_res = (unsigned)half_res;
  desc->median_en = (unsigned)median_en;
  desc->uniq_thresh = (unsigned)uniq_thresh;
}

/* Finest level, level count and post-pass of a job */
void tb_sched_job_shape(int algorithm, int levels, int half_res, int median_en, int uniq_thresh,
                        int *finest, int *count, int *post_pass)
{
  dgv_desc_t desc;
  job_desc(64, 32, algorithm, levels, half_res, median_en, uniq_thresh, &desc);
  *finest = dgv_finest_level(&desc);
  *count = dgv_level_count(&desc);
  *post_pass = dgv_post_pass(&desc);
}

int tb_sched_outer_iterations(int algorithm, int outer, int level)
{
  dgv_desc_t desc;
  job_desc(64, 32, algorithm, 1, 0, 0, 0, &desc);
  desc.outer[level] = (unsigned)outer;
  return dgv_outer_iterations(&desc, level);
}

void tb_sched_level_size(int width, int height, int level, int *level_width, int *level_height)
{
  dgv_desc_t desc;
  job_desc(width, height, 0, 1, 0, 0, 0, &desc);
  dgv_level_size(&desc, level, level_width, level_height);
}

int tb_sched_tile_height(int level)
{
  return dgv_tile_height(level);
}

int tb_sched_tile_count(int size, int tile, int overlap)
{
  return dgv_tile_count(size, tile, overlap);
}

void tb_sched_tile_span(int size, int tile, int overlap, int index, int *start, int *extent,
                        int *core_start, int *core_end)
{
  dgv_span_t span;
  dgv_tile_span(size, tile, overlap, index, &span);
  *start = span.start;
  *extent = span.extent;
  *core_start = span.core_start;
  *core_end = span.core_end;
}

/* Scratch offset of the raw disparity map of a post-pass job; the raw
 * disparity and confidence maps are the last two regions */
long long tb_sched_raw_offset(int width, int height, int algorithm, int levels, int half_res,
                              int disp_range, int overlap, const int *tile_width)
{
  dgv_desc_t desc;
  int level_width, level_height;
  uint64_t disp_bytes, conf_bytes;
  job_desc(width, height, algorithm, levels, half_res, 1, 0, &desc);
  desc.disp_range = (unsigned)disp_range;
  desc.overlap = (unsigned)overlap;
  for (int level = 0; level < DGV_LEVELS; level++) desc.tile_width[level] = (unsigned)tile_width[level];
  dgv_level_size(&desc, dgv_finest_level(&desc), &level_width, &level_height);
  disp_bytes = ((2u * (uint64_t)level_width + 15u) & ~(uint64_t)15u) * (uint64_t)level_height;
  conf_bytes = (((uint64_t)level_width + 15u) & ~(uint64_t)15u) * (uint64_t)level_height;
  disp_bytes = (disp_bytes + 4095u) & ~(uint64_t)4095u;
  conf_bytes = (conf_bytes + 4095u) & ~(uint64_t)4095u;
  return (long long)(dgv_scratch_size(&desc) - disp_bytes - conf_bytes);
}
