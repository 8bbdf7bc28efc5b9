/* =============================================================================
 * dgv_scene.c  Seeded stereo scenes with piecewise-planar ground truth
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

#define MAX_SURFACES 4

/* -----------------------------------------------------------------------------
 * Deterministic random numbers
 * ----------------------------------------------------------------------------- */
static uint64_t mix64(uint64_t value)
{
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

typedef struct {
  uint64_t state;
} random_t;

static uint64_t random_next(random_t *random)
{
  random->state = mix64(random->state);
  return random->state;
}

static double random_real(random_t *random, double low, double high)
{
  return low + (high - low) * (double)(random_next(random) >> 11) / 9007199254740992.0;
}

static uint64_t hash3(uint64_t seed, uint64_t a, uint64_t b, uint64_t c)
{
  return mix64(seed ^ mix64(a ^ mix64(b ^ mix64(c))));
}

/* -----------------------------------------------------------------------------
 * Surfaces: a plane of disparity over a rectangle or an ellipse
 * ----------------------------------------------------------------------------- */
typedef struct {
  double base;
  double slope_x;
  double slope_y;
  double centre_x;
  double centre_y;
  double half_width;
  double half_height;
  int    ellipse;
  int    everywhere;
  double phase[4];
} surface_t;

static int surface_covers(const surface_t *surface, int x, int y)
{
  if (surface->everywhere) return 1;
  double u = (x - surface->centre_x) / surface->half_width;
  double v = (y - surface->centre_y) / surface->half_height;
  if (surface->ellipse) return u * u + v * v <= 1.0;
  return fabs(u) <= 1.0 && fabs(v) <= 1.0;
}

static int surface_disparity(const surface_t *surface, int x, int y, int max_disp)
{
  double value = surface->base + surface->slope_x * (x - surface->centre_x) +
                 surface->slope_y * (y - surface->centre_y);
  int disp = (int)floor(value + 0.5);
  if (disp < 0) disp = 0;
  if (disp > max_disp - 1) disp = max_disp - 1;
  return disp;
}

static int surface_intensity(const surface_t *surface, uint64_t seed, int index, int kind,
                             int x, int y)
{
  if (kind == DGV_SCENE_RANDOM_DOT)
    return (int)(hash3(seed, (uint64_t)index, (uint64_t)x, (uint64_t)y) & 0xFF);

  /* textured: a few gratings and fine grain */
  double value = 128.0;
  value += 40.0 * sin(0.21 * x + 0.13 * y + surface->phase[0]);
  value += 30.0 * sin(0.07 * x - 0.29 * y + surface->phase[1]);
  value += 20.0 * sin(0.53 * x + 0.41 * y + surface->phase[2]);
  value += 20.0 * ((double)(hash3(seed, (uint64_t)index, (uint64_t)x, (uint64_t)y) & 0xFF) /
                       255.0 - 0.5);
  int level = (int)floor(value + 0.5);
  return level < 0 ? 0 : (level > 255 ? 255 : level);
}

/* -----------------------------------------------------------------------------
 * Scene
 * ----------------------------------------------------------------------------- */
void dgv_scene_free(dgv_scene_t *scene)
{
  free(scene->left);
  free(scene->right);
  free(scene->truth);
  memset(scene, 0, sizeof(*scene));
}

static void scene_alloc(dgv_scene_t *scene, int width, int height)
{
  size_t pixels = (size_t)width * height;
  scene->width = width;
  scene->height = height;
  scene->left = (uint8_t *)dgv_checked_calloc(pixels, 1);
  scene->right = (uint8_t *)dgv_checked_calloc(pixels, 1);
  scene->truth = (int16_t *)dgv_checked_calloc(pixels, sizeof(int16_t));
}

void dgv_scene_make(dgv_scene_t *scene, unsigned seed, int kind, int width, int height,
                    int max_disp)
{
  random_t random = {mix64(seed) ^ (uint64_t)kind};
  surface_t surface[MAX_SURFACES];
  int surfaces = 0;

  if (max_disp < 2) max_disp = 2;
  scene_alloc(scene, width, height);

  /* flat and noise scenes have no truth */
  if (kind == DGV_SCENE_FLAT || kind == DGV_SCENE_NOISE) {
    for (size_t i = 0; i < (size_t)width * height; i++) {
      scene->left[i] = kind == DGV_SCENE_FLAT ? 128 : (uint8_t)(random_next(&random) & 0xFF);
      scene->right[i] = kind == DGV_SCENE_FLAT ? 128 : (uint8_t)(random_next(&random) & 0xFF);
      scene->truth[i] = -1;
    }
    return;
  }

  /* background and two or three foreground planes, nearer ones later */
  memset(surface, 0, sizeof(surface));
  surface[0].everywhere = 1;
  surface[0].centre_x = width / 2.0;
  surface[0].centre_y = height / 2.0;
  surface[0].base = random_real(&random, 0.15, 0.3) * max_disp;
  surface[0].slope_x = random_real(&random, -0.03, 0.03) * max_disp / 64.0;
  surface[0].slope_y = random_real(&random, -0.05, 0.05) * max_disp / 64.0;
  surfaces = 1;
  int foreground = 2 + (int)(random_next(&random) % 2);
  for (int i = 0; i < foreground; i++) {
    surface_t *s = &surface[surfaces++];
    s->centre_x = random_real(&random, 0.2, 0.8) * width;
    s->centre_y = random_real(&random, 0.2, 0.8) * height;
    s->half_width = random_real(&random, 0.1, 0.22) * width;
    s->half_height = random_real(&random, 0.15, 0.3) * height;
    s->ellipse = (int)(random_next(&random) % 2);
    s->base = (0.4 + 0.15 * i + random_real(&random, 0.0, 0.1)) * max_disp;
    s->slope_x = random_real(&random, -0.04, 0.04) * max_disp / 64.0;
    s->slope_y = random_real(&random, -0.04, 0.04) * max_disp / 64.0;
  }
  for (int i = 0; i < surfaces; i++)
    for (int p = 0; p < 4; p++) surface[i].phase[p] = random_real(&random, 0.0, 6.283);

  /* left view over an extended row, right view by warping with a depth test */
  int extended = width + max_disp;
  int *disp = (int *)dgv_checked_calloc((size_t)extended, sizeof(int));
  int *level = (int *)dgv_checked_calloc((size_t)extended, sizeof(int));
  int *depth = (int *)dgv_checked_calloc((size_t)width, sizeof(int));
  int *owner = (int *)dgv_checked_calloc((size_t)width, sizeof(int));
  uint64_t texture_seed = random_next(&random);

  for (int y = 0; y < height; y++) {
    for (int x = 0; x < extended; x++) {
      int best = 0;
      int best_disp = surface_disparity(&surface[0], x, y, max_disp);
      for (int i = 1; i < surfaces; i++) {
        if (!surface_covers(&surface[i], x, y)) continue;
        int d = surface_disparity(&surface[i], x, y, max_disp);
        if (d > best_disp) {
          best = i;
          best_disp = d;
        }
      }
      disp[x] = best_disp;
      level[x] = surface_intensity(&surface[best], texture_seed, best, kind, x, y);
    }

    /* warp: the nearest surface wins each right pixel */
    for (int xr = 0; xr < width; xr++) {
      depth[xr] = -1;
      owner[xr] = -1;
    }
    for (int x = 0; x < extended; x++) {
      int xr = x - disp[x];
      if (xr < 0 || xr >= width || disp[x] <= depth[xr]) continue;
      depth[xr] = disp[x];
      owner[xr] = x;
    }

    /* hidden background seen only by the right camera */
    for (int xr = 0; xr < width; xr++) {
      size_t index = (size_t)y * width + xr;
      if (owner[xr] >= 0) {
        scene->right[index] = (uint8_t)level[owner[xr]];
        continue;
      }
      int x = xr + surface_disparity(&surface[0], xr, y, max_disp);
      scene->right[index] = (uint8_t)surface_intensity(&surface[0], texture_seed, 0, kind, x, y);
    }

    /* left image and truth */
    for (int x = 0; x < width; x++) {
      size_t index = (size_t)y * width + x;
      int xr = x - disp[x];
      scene->left[index] = (uint8_t)level[x];
      scene->truth[index] = (int16_t)disp[x];
      if (xr >= 0 && owner[xr] != x) scene->truth[index] = -1;
    }
  }

  free(disp);
  free(level);
  free(depth);
  free(owner);
}

/* -----------------------------------------------------------------------------
 * Accuracy
 * ----------------------------------------------------------------------------- */
void dgv_accuracy(const dgv_scene_t *scene, const uint32_t *disp, int tolerance_x16,
                  int max_print, dgv_accuracy_t *result)
{
  int printed = 0;

  memset(result, 0, sizeof(*result));
  for (int y = 0; y < scene->height; y++) {
    for (int x = 0; x < scene->width; x++) {
      size_t index = (size_t)y * scene->width + x;
      int truth = scene->truth[index];
      if (truth < 0 || x - truth < 0) continue;
      result->counted++;
      uint32_t value = disp[index];
      int error = value == DGV_DISP_INVALID ? -1 : abs((int)value - 16 * truth);
      if (value == DGV_DISP_INVALID) result->invalid++;
      if (error >= 0 && error <= tolerance_x16) {
        result->within++;
        continue;
      }
      if (printed < max_print) {
        if (value == DGV_DISP_INVALID)
          printf("miss (%d, %d): truth %d, result invalid\n", x, y, truth);
        else
          printf("miss (%d, %d): truth %d, result %.4f\n", x, y, truth, value / 16.0);
        printed++;
      }
    }
  }
}
