/* =============================================================================
 * accuracy.c  Accuracy and fixed-versus-double measurement
 * ============================================================================= */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgv_model.h"

/* -----------------------------------------------------------------------------
 * Targets
 * ----------------------------------------------------------------------------- */
#define ACCURACY_TARGET_PER_MILLE  950   /* within one disparity, non-occluded pixels */
#define SPLIT_LIMIT_PER_MILLE      10    /* fixed and double more than one apart */
#define MISSES_PRINTED             10

typedef struct {
  const char *name;
  unsigned    algorithm;
  unsigned    levels;
  unsigned    outer;
  unsigned    tile_width[DGV_LEVELS];
} job_t;

static const job_t jobs[] = {
    {"block", DGV_ALGO_BLOCK, 1, 1, {64, 64, 64, 64, 64}},
    {"tile", DGV_ALGO_TILE, 1, 4, {64, 64, 64, 64, 64}},
    {"hierarchical", DGV_ALGO_HIER, 3, 2, {256, 64, 32, 32, 32}},
};

static void base_desc(dgv_desc_t *desc, int width, int height, const job_t *job)
{
  memset(desc, 0, sizeof(*desc));
  desc->width = (unsigned)width;
  desc->height = (unsigned)height;
  desc->algorithm = job->algorithm;
  desc->levels = job->levels;
  desc->census = DGV_CENSUS_7X7;
  desc->disp_range = 64;
  desc->iterations = 8;
  desc->w_census = 8;
  desc->w_ad = 2;
  desc->ad_thresh = 30;
  desc->slope = 8;
  desc->trunc = 48;
  desc->overlap = 8;
  desc->conf_scale = 16;
  for (int level = 0; level < DGV_LEVELS; level++) {
    desc->outer[level] = job->outer;
    desc->tile_width[level] = job->tile_width[level];
  }
  desc->img_stride = (uint32_t)((width + 15) & ~15);
  desc->disp_stride = (uint32_t)((2 * width + 15) & ~15);
  desc->conf_stride = desc->img_stride;
  desc->scratch_size = (uint32_t)dgv_scratch_size(desc);
}

static void disp_codes(const dgv_map_t *map, uint32_t *codes)
{
  for (size_t i = 0; i < (size_t)map->width * map->height; i++) codes[i] = map->disp[i];
}

/* Pixels where fixed and double differ by more than one disparity */
static int split_pixels(const dgv_map_t *fixed, const dgv_map_t *real, double *largest)
{
  int count = 0;
  *largest = 0.0;
  for (size_t i = 0; i < (size_t)fixed->width * fixed->height; i++) {
    int fixed_invalid = fixed->disp[i] == DGV_DISP_INVALID;
    int real_invalid = real->disp_real[i] < 0.0;
    double difference = 0.0;
    if (!fixed_invalid && !real_invalid) {
      difference = fixed->disp[i] / 16.0 - real->disp_real[i];
      if (difference < 0.0) difference = -difference;
      if (difference > *largest) *largest = difference;
    }
    if (fixed_invalid == real_invalid && difference <= 1.0) continue;

    if (count < MISSES_PRINTED) {
      int x = (int)(i % fixed->width);
      int y = (int)(i / fixed->width);
      if (fixed_invalid)
        printf("apart (%d, %d): fixed invalid, double %.4f\n", x, y, real->disp_real[i]);
      else if (real_invalid)
        printf("apart (%d, %d): fixed %.4f, double invalid\n", x, y, fixed->disp[i] / 16.0);
      else
        printf("apart (%d, %d): fixed %.4f, double %.4f\n", x, y, fixed->disp[i] / 16.0,
               real->disp_real[i]);
    }
    count++;
  }
  return count;
}

int main(int argc, char **argv)
{
  int width = 256;
  int height = 128;
  int seeds = 2;
  int failed = 0;
  int passed = 0;

  if (argc > 1) seeds = atoi(argv[1]);
  printf("scene %dx%d, L 64, T 8, census 7x7, s 8, K 48, %d seeds per scene kind\n", width,
         height, seeds);

  for (size_t j = 0; j < sizeof(jobs) / sizeof(jobs[0]); j++) {
    for (int kind = DGV_SCENE_RANDOM_DOT; kind <= DGV_SCENE_TEXTURED; kind++) {
      for (int seed = 1; seed <= seeds; seed++) {
        dgv_scene_t scene;
        dgv_desc_t desc;
        dgv_run_t fixed;
        dgv_run_t real;
        dgv_accuracy_t accuracy;
        dgv_accuracy_t accuracy_real;
        uint32_t *codes = (uint32_t *)calloc((size_t)width * height, sizeof(uint32_t));

        dgv_scene_make(&scene, (unsigned)seed, kind, width, height, 64);
        base_desc(&desc, width, height, &jobs[j]);
        if (dgv_desc_check(&desc) != DGV_REASON_NONE) {
          printf("%s: descriptor rejected with reason %d\n", jobs[j].name, dgv_desc_check(&desc));
          failed++;
          continue;
        }
        printf("-- %s, %s scene, seed %d\n", jobs[j].name,
               kind == DGV_SCENE_RANDOM_DOT ? "random-dot" : "textured", seed);
        dgv_run_job(&fixed, &desc, &scene, 0);
        dgv_run_job(&real, &desc, &scene, 1);

        /* accuracy of both modes */
        disp_codes(&fixed.final, codes);
        dgv_accuracy(&scene, codes, 16, MISSES_PRINTED, &accuracy);
        disp_codes(&real.final, codes);
        dgv_accuracy(&scene, codes, 16, 0, &accuracy_real);
        double largest;
        int split = split_pixels(&fixed.final, &real.final, &largest);
        int pixels = width * height;

        printf("%s %s seed %d: fixed %d/%d within 1 (%.2f %%, %d missed, %d invalid), "
               "double %.2f %%, apart %d of %d (%.3f %%, largest %.4f), %llu updates\n",
               jobs[j].name, kind == DGV_SCENE_RANDOM_DOT ? "random-dot" : "textured", seed,
               accuracy.within, accuracy.counted, 100.0 * accuracy.within / accuracy.counted,
               accuracy.counted - accuracy.within, accuracy.invalid,
               100.0 * accuracy_real.within / accuracy_real.counted, split, pixels,
               100.0 * split / pixels, largest, (unsigned long long)fixed.updates);

        /* targets, compared exactly in whole pixels */
        if (accuracy.counted > 0 &&
            (int64_t)accuracy.within * 1000 >= (int64_t)ACCURACY_TARGET_PER_MILLE * accuracy.counted) {
          passed++;
        } else {
          printf("ACCURACY MISSED: %.2f %% below the target of %.1f %%\n",
                 accuracy.counted ? 100.0 * accuracy.within / accuracy.counted : 0.0,
                 ACCURACY_TARGET_PER_MILLE / 10.0);
          failed++;
        }
        if ((int64_t)split * 1000 <= (int64_t)SPLIT_LIMIT_PER_MILLE * pixels) {
          passed++;
        } else {
          printf("FIXED VS DOUBLE MISSED: %.3f %% above the limit of %.1f %%\n",
                 100.0 * split / pixels, SPLIT_LIMIT_PER_MILLE / 10.0);
          failed++;
        }

        free(codes);
        dgv_run_free(&fixed);
        dgv_run_free(&real);
        dgv_scene_free(&scene);
      }
    }
  }
  printf("accuracy: %d passed, %d failed\n", passed, failed);
  return failed || !passed ? 1 : 0;
}
