/* =============================================================================
 * dgv_desc.c  Register decode, descriptor check, scratch size, tile grid
 * ============================================================================= */

#include <string.h>

#include "dgv_model.h"

static const int tile_heights[DGV_LEVELS] = {64, 64, 32, 16, 8};

static uint32_t reg(const uint32_t regs[DGV_REGS], unsigned offset)
{
  return regs[DGV_REG_INDEX(offset)];
}

static unsigned field(uint32_t word, int low, int width)
{
  return (unsigned)((word >> low) & ((1u << width) - 1u));
}

static uint64_t reg40(const uint32_t regs[DGV_REGS], unsigned offset)
{
  return (uint64_t)reg(regs, offset) | ((uint64_t)(reg(regs, offset + 4) & 0xFFu) << 32);
}

/* -----------------------------------------------------------------------------
 * Decode and encode
 * ----------------------------------------------------------------------------- */
void dgv_desc_decode(const uint32_t regs[DGV_REGS], dgv_desc_t *desc)
{
  uint32_t word;

  memset(desc, 0, sizeof(*desc));
  desc->job_id = field(reg(regs, DGV_REG_JOB_ID), 0, 16);
  word = reg(regs, DGV_REG_FRAME);
  desc->width = field(word, 0, 12);
  desc->height = field(word, 16, 11);
  word = reg(regs, DGV_REG_ALGO);
  desc->algorithm = field(word, 0, 2);
  desc->levels = field(word, 4, 3);
  desc->half_res = field(word, 8, 1);
  desc->median_en = field(word, 9, 1);
  desc->census = field(word, 12, 2);
  word = reg(regs, DGV_REG_DISP);
  desc->disp_range = field(word, 0, 8);
  desc->iterations = field(word, 8, 6);
  word = reg(regs, DGV_REG_COST);
  desc->w_census = field(word, 0, 4);
  desc->w_ad = field(word, 4, 4);
  desc->ad_thresh = field(word, 8, 8);
  word = reg(regs, DGV_REG_SMOOTH);
  desc->slope = field(word, 0, 8);
  desc->trunc = field(word, 16, 15);
  word = reg(regs, DGV_REG_OUTER);
  for (int level = 0; level < DGV_LEVELS; level++) desc->outer[level] = field(word, 4 * level, 4);
  desc->tile_width[0] = field(reg(regs, DGV_REG_TILE01), 0, 12);
  desc->tile_width[1] = field(reg(regs, DGV_REG_TILE01), 16, 12);
  desc->tile_width[2] = field(reg(regs, DGV_REG_TILE23), 0, 12);
  desc->tile_width[3] = field(reg(regs, DGV_REG_TILE23), 16, 12);
  desc->tile_width[4] = field(reg(regs, DGV_REG_TILE4), 0, 12);
  desc->overlap = field(reg(regs, DGV_REG_TILE4), 16, 5);
  word = reg(regs, DGV_REG_POST);
  desc->uniq_thresh = field(word, 0, 8);
  desc->conf_scale = field(word, 8, 8);
  desc->left_base = reg40(regs, DGV_REG_LEFT_BASE);
  desc->right_base = reg40(regs, DGV_REG_RIGHT_BASE);
  desc->img_stride = reg(regs, DGV_REG_IMG_STRIDE);
  desc->disp_base = reg40(regs, DGV_REG_DISP_BASE);
  desc->disp_stride = reg(regs, DGV_REG_DISP_STRIDE);
  desc->conf_base = reg40(regs, DGV_REG_CONF_BASE);
  desc->conf_stride = reg(regs, DGV_REG_CONF_STRIDE);
  desc->scratch_base = reg40(regs, DGV_REG_SCRATCH_BASE);
  desc->scratch_size = reg(regs, DGV_REG_SCRATCH_SIZE);
  for (int entry = 0; entry < 36; entry++)
    desc->spatial_lut[entry / 9][entry % 9] =
        (uint8_t)(reg(regs, DGV_REG_SPATIAL_LUT + 4 * (entry / 4)) >> (8 * (entry % 4)));
  for (int entry = 0; entry < 32; entry++)
    desc->range_lut[entry] =
        (uint8_t)(reg(regs, DGV_REG_RANGE_LUT + 4 * (entry / 4)) >> (8 * (entry % 4)));
}

static void put(uint32_t regs[DGV_REGS], unsigned offset, uint32_t value)
{
  regs[DGV_REG_INDEX(offset)] = value;
}

static void put40(uint32_t regs[DGV_REGS], unsigned offset, uint64_t value)
{
  put(regs, offset, (uint32_t)value);
  put(regs, offset + 4, (uint32_t)(value >> 32) & 0xFFu);
}

void dgv_desc_encode(const dgv_desc_t *desc, uint32_t regs[DGV_REGS])
{
  uint32_t outer = 0;

  memset(regs, 0, sizeof(uint32_t) * DGV_REGS);
  put(regs, DGV_REG_JOB_ID, desc->job_id & 0xFFFFu);
  put(regs, DGV_REG_FRAME, (desc->width & 0xFFFu) | (desc->height & 0x7FFu) << 16);
  put(regs, DGV_REG_ALGO, (desc->algorithm & 3u) | (desc->levels & 7u) << 4 |
                              (desc->half_res & 1u) << 8 | (desc->median_en & 1u) << 9 |
                              (desc->census & 3u) << 12);
  put(regs, DGV_REG_DISP, (desc->disp_range & 0xFFu) | (desc->iterations & 0x3Fu) << 8);
  put(regs, DGV_REG_COST, (desc->w_census & 0xFu) | (desc->w_ad & 0xFu) << 4 |
                              (desc->ad_thresh & 0xFFu) << 8);
  put(regs, DGV_REG_SMOOTH, (desc->slope & 0xFFu) | (desc->trunc & 0x7FFFu) << 16);
  for (int level = 0; level < DGV_LEVELS; level++) outer |= (desc->outer[level] & 0xFu) << (4 * level);
  put(regs, DGV_REG_OUTER, outer);
  put(regs, DGV_REG_TILE01, (desc->tile_width[0] & 0xFFFu) | (desc->tile_width[1] & 0xFFFu) << 16);
  put(regs, DGV_REG_TILE23, (desc->tile_width[2] & 0xFFFu) | (desc->tile_width[3] & 0xFFFu) << 16);
  put(regs, DGV_REG_TILE4, (desc->tile_width[4] & 0xFFFu) | (desc->overlap & 0x1Fu) << 16);
  put(regs, DGV_REG_POST, (desc->uniq_thresh & 0xFFu) | (desc->conf_scale & 0xFFu) << 8);
  put40(regs, DGV_REG_LEFT_BASE, desc->left_base);
  put40(regs, DGV_REG_RIGHT_BASE, desc->right_base);
  put(regs, DGV_REG_IMG_STRIDE, desc->img_stride);
  put40(regs, DGV_REG_DISP_BASE, desc->disp_base);
  put(regs, DGV_REG_DISP_STRIDE, desc->disp_stride);
  put40(regs, DGV_REG_CONF_BASE, desc->conf_base);
  put(regs, DGV_REG_CONF_STRIDE, desc->conf_stride);
  put40(regs, DGV_REG_SCRATCH_BASE, desc->scratch_base);
  put(regs, DGV_REG_SCRATCH_SIZE, desc->scratch_size);
  for (int entry = 0; entry < 36; entry++)
    regs[DGV_REG_INDEX(DGV_REG_SPATIAL_LUT) + entry / 4] |=
        (uint32_t)desc->spatial_lut[entry / 9][entry % 9] << (8 * (entry % 4));
  for (int entry = 0; entry < 32; entry++)
    regs[DGV_REG_INDEX(DGV_REG_RANGE_LUT) + entry / 4] |=
        (uint32_t)desc->range_lut[entry] << (8 * (entry % 4));
}

/* -----------------------------------------------------------------------------
 * Levels
 * ----------------------------------------------------------------------------- */
int dgv_tile_height(int level)
{
  return tile_heights[level];
}

int dgv_finest_level(const dgv_desc_t *desc)
{
  return desc->half_res ? 1 : 0;
}

int dgv_level_count(const dgv_desc_t *desc)
{
  return desc->algorithm == DGV_ALGO_HIER ? (int)desc->levels : 1;
}

int dgv_outer_iterations(const dgv_desc_t *desc, int level)
{
  return desc->algorithm == DGV_ALGO_BLOCK ? 1 : (int)desc->outer[level];
}

int dgv_post_pass(const dgv_desc_t *desc)
{
  return desc->half_res || desc->median_en || desc->uniq_thresh > 0;
}

void dgv_level_size(const dgv_desc_t *desc, int level, int *width, int *height)
{
  int w = (int)desc->width;
  int h = (int)desc->height;
  for (int l = 0; l < level; l++) {
    w = (w + 1) / 2;
    h = (h + 1) / 2;
  }
  *width = w;
  *height = h;
}

/* -----------------------------------------------------------------------------
 * Tile grid
 * ----------------------------------------------------------------------------- */
int dgv_tile_count(int size, int tile, int overlap)
{
  if (size <= tile) return 1;
  int pitch = tile - overlap;
  return (size - overlap + pitch - 1) / pitch;
}

void dgv_tile_span(int size, int tile, int overlap, int index, dgv_span_t *span)
{
  int count = dgv_tile_count(size, tile, overlap);
  span->start = index * (tile - overlap);
  span->extent = size - span->start < tile ? size - span->start : tile;
  span->core_start = span->start + (index > 0 ? overlap / 2 : 0);
  span->core_end = span->start + span->extent - 1 - (index < count - 1 ? overlap / 2 : 0);
}

/* -----------------------------------------------------------------------------
 * Scratch size
 * ----------------------------------------------------------------------------- */
static uint64_t round_4k(uint64_t bytes)
{
  return (bytes + 4095u) & ~(uint64_t)4095u;
}

static uint64_t padded_row(uint64_t bytes)
{
  return (bytes + 15u) & ~(uint64_t)15u;
}

/* Rounded sizes of the vertical and horizontal border regions of one level and parity */
static void boundary_sizes(const dgv_desc_t *desc, int level, uint64_t *vertical,
                           uint64_t *horizontal)
{
  uint64_t record = 16u * ((desc->disp_range + 1u + 7u) / 8u);
  int width, height;
  dgv_level_size(desc, level, &width, &height);
  int tile_width = (int)desc->tile_width[level];
  int tile_height = tile_heights[level];
  uint64_t nx = (uint64_t)dgv_tile_count(width, tile_width, (int)desc->overlap);
  uint64_t ny = (uint64_t)dgv_tile_count(height, tile_height, (int)desc->overlap);
  *vertical = round_4k((nx - 1) * ny * 2u * (uint64_t)tile_height * record);
  *horizontal = round_4k((ny - 1) * nx * 2u * (uint64_t)tile_width * record);
}

static int exchanges(const dgv_desc_t *desc)
{
  return desc->algorithm == DGV_ALGO_TILE || desc->algorithm == DGV_ALGO_HIER;
}

uint64_t dgv_scratch_size(const dgv_desc_t *desc)
{
  int finest = dgv_finest_level(desc);
  int count = dgv_level_count(desc);
  uint64_t total = 0;

  /* boundary buffers, two parities per level */
  if (exchanges(desc)) {
    for (int level = finest; level < finest + count; level++) {
      uint64_t vertical, horizontal;
      boundary_sizes(desc, level, &vertical, &horizontal);
      total += 2u * (vertical + horizontal);
    }
  }

  /* seed maps */
  for (int level = finest + 1; level < finest + count; level++) {
    int width, height;
    dgv_level_size(desc, level, &width, &height);
    total += round_4k(padded_row((uint64_t)width) * (uint64_t)height);
  }

  /* raw maps */
  if (dgv_post_pass(desc)) {
    int width, height;
    dgv_level_size(desc, finest, &width, &height);
    total += round_4k(padded_row(2u * (uint64_t)width) * (uint64_t)height);
    total += round_4k(padded_row((uint64_t)width) * (uint64_t)height);
  }
  return total;
}

/* Seed maps follow the boundary regions, finer parent level first */
int64_t dgv_seed_region(const dgv_desc_t *desc, int level)
{
  int finest = dgv_finest_level(desc);
  int count = dgv_level_count(desc);
  uint64_t offset = 0;

  if (level <= finest || level >= finest + count) return -1;
  if (exchanges(desc)) {
    for (int l = finest; l < finest + count; l++) {
      uint64_t vertical, horizontal;
      boundary_sizes(desc, l, &vertical, &horizontal);
      offset += 2u * (vertical + horizontal);
    }
  }
  for (int l = finest + 1; l < level; l++) {
    int width, height;
    dgv_level_size(desc, l, &width, &height);
    offset += round_4k(padded_row((uint64_t)width) * (uint64_t)height);
  }
  return (int64_t)offset;
}

/* Boundary regions come first, coarsest level first, and per parity vertical then horizontal */
int64_t dgv_boundary_region(const dgv_desc_t *desc, int level, int parity, int horizontal)
{
  int finest = dgv_finest_level(desc);
  int count = dgv_level_count(desc);
  uint64_t offset = 0;

  if (!exchanges(desc) || level < finest || level >= finest + count || parity < 0 || parity > 1)
    return -1;
  for (int l = finest + count - 1; l > level; l--) {
    uint64_t vertical, horizontal_size;
    boundary_sizes(desc, l, &vertical, &horizontal_size);
    offset += 2u * (vertical + horizontal_size);
  }
  uint64_t vertical, horizontal_size;
  boundary_sizes(desc, level, &vertical, &horizontal_size);
  offset += (uint64_t)parity * (vertical + horizontal_size);
  if (horizontal) offset += vertical;
  if ((horizontal ? horizontal_size : vertical) == 0) return -1;
  return (int64_t)offset;
}

/* -----------------------------------------------------------------------------
 * Descriptor check, first failing reason wins
 * ----------------------------------------------------------------------------- */
static int misaligned(uint64_t base)
{
  return (base & 15u) != 0;
}

static int bad_stride(uint32_t stride, uint64_t row_bytes)
{
  return (stride & 15u) != 0 || stride < row_bytes;
}

int dgv_desc_check(const dgv_desc_t *desc)
{
  if (desc->algorithm > DGV_ALGO_HIER) return DGV_REASON_ALGORITHM;
  if (desc->width < 64 || desc->width > 2048 || desc->height < 32 || desc->height > 1280)
    return DGV_REASON_FRAME_SIZE;
  if (desc->disp_range < 16 || desc->disp_range > 128) return DGV_REASON_RANGE_L;
  if ((desc->iterations & 1u) || desc->iterations < 4 || desc->iterations > 32)
    return DGV_REASON_ITER_T;
  if (desc->iterations * desc->disp_range > 512) return DGV_REASON_TL_PRODUCT;
  if (desc->census > DGV_CENSUS_9X7) return DGV_REASON_CENSUS;

  /* levels run */
  if (desc->algorithm == DGV_ALGO_HIER && (desc->levels < 1 || desc->levels > 4))
    return DGV_REASON_LEVELS;
  int finest = dgv_finest_level(desc);
  int count = dgv_level_count(desc);
  for (int level = finest; level < finest + count; level++) {
    int width, height;
    dgv_level_size(desc, level, &width, &height);
    if (width < 8 || height < 4) return DGV_REASON_LEVELS;
  }
  if (desc->algorithm != DGV_ALGO_BLOCK)
    for (int level = finest; level < finest + count; level++)
      if (desc->outer[level] == 0) return DGV_REASON_OUTER;
  for (int level = finest; level < finest + count; level++) {
    unsigned tile_width = desc->tile_width[level];
    if ((tile_width & 1u) || tile_width < 16 || tile_width > 2048) return DGV_REASON_TILE_WIDTH;
  }
  for (int level = finest; level < finest + count; level++) {
    if ((desc->overlap & 1u) || desc->overlap >= (unsigned)tile_heights[level] / 2 ||
        desc->overlap >= desc->tile_width[level] / 2)
      return DGV_REASON_OVERLAP;
  }

  /* memory */
  if (misaligned(desc->left_base) || misaligned(desc->right_base) ||
      misaligned(desc->disp_base) || misaligned(desc->conf_base) ||
      (desc->scratch_base & 0xFFFu) != 0 || bad_stride(desc->img_stride, desc->width) ||
      bad_stride(desc->disp_stride, 2u * (uint64_t)desc->width) ||
      bad_stride(desc->conf_stride, desc->width))
    return DGV_REASON_ALIGN;
  if ((uint64_t)desc->scratch_size < dgv_scratch_size(desc)) return DGV_REASON_SCRATCH;
  return DGV_REASON_NONE;
}
