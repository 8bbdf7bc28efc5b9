/* =============================================================================
 * dgv_model.h  Reference model of the stereo depth engine
 * ============================================================================= */

#ifndef DGV_MODEL_H
#define DGV_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void *dgv_checked_calloc(size_t count, size_t size);

/* -----------------------------------------------------------------------------
 * Limits
 * ----------------------------------------------------------------------------- */
#define DGV_MAX_DISP      128
#define DGV_EDGES         4
#define DGV_LEVELS        5
#define DGV_REGS          128
#define DGV_MSG_MAX       32767
#define DGV_MSG_MIN       (-32768)
#define DGV_COST_MAX      32767
#define DGV_RECIP_SHIFT   18
#define DGV_DISP_INVALID  0xFFFFu

enum { DGV_NORTH = 0, DGV_EAST = 1, DGV_SOUTH = 2, DGV_WEST = 3 };
enum { DGV_ALGO_BLOCK = 0, DGV_ALGO_TILE = 1, DGV_ALGO_HIER = 2 };
enum { DGV_CENSUS_5X5 = 0, DGV_CENSUS_7X7 = 1, DGV_CENSUS_9X7 = 2 };
enum { DGV_SCENE_RANDOM_DOT = 0, DGV_SCENE_TEXTURED = 1, DGV_SCENE_FLAT = 2,
       DGV_SCENE_NOISE = 3 };

enum {
  DGV_REASON_NONE        = 0,
  DGV_REASON_QUEUE_FULL  = 1,
  DGV_REASON_ABORTING    = 2,
  DGV_REASON_ALGORITHM   = 3,
  DGV_REASON_FRAME_SIZE  = 4,
  DGV_REASON_RANGE_L     = 5,
  DGV_REASON_ITER_T      = 6,
  DGV_REASON_TL_PRODUCT  = 7,
  DGV_REASON_CENSUS      = 8,
  DGV_REASON_LEVELS      = 9,
  DGV_REASON_OUTER       = 10,
  DGV_REASON_TILE_WIDTH  = 11,
  DGV_REASON_OVERLAP     = 12,
  DGV_REASON_ALIGN       = 13,
  DGV_REASON_SCRATCH     = 14
};

/* -----------------------------------------------------------------------------
 * Register offsets (bytes, descriptor window starts at 0x100)
 * ----------------------------------------------------------------------------- */
#define DGV_REG_BASE           0x100
#define DGV_REG_INDEX(offset)  (((offset) - DGV_REG_BASE) / 4)
#define DGV_REG_JOB_ID         0x100
#define DGV_REG_FRAME          0x104
#define DGV_REG_ALGO           0x108
#define DGV_REG_DISP           0x10C
#define DGV_REG_COST           0x110
#define DGV_REG_SMOOTH         0x114
#define DGV_REG_OUTER          0x118
#define DGV_REG_TILE01         0x11C
#define DGV_REG_TILE23         0x120
#define DGV_REG_TILE4          0x124
#define DGV_REG_POST           0x128
#define DGV_REG_LEFT_BASE      0x130
#define DGV_REG_RIGHT_BASE     0x138
#define DGV_REG_IMG_STRIDE     0x140
#define DGV_REG_DISP_BASE      0x148
#define DGV_REG_DISP_STRIDE    0x150
#define DGV_REG_CONF_BASE      0x158
#define DGV_REG_CONF_STRIDE    0x160
#define DGV_REG_SCRATCH_BASE   0x168
#define DGV_REG_SCRATCH_SIZE   0x170
#define DGV_REG_SPATIAL_LUT    0x180
#define DGV_REG_RANGE_LUT      0x1C0

/* -----------------------------------------------------------------------------
 * Job descriptor
 * ----------------------------------------------------------------------------- */
typedef struct {
  unsigned job_id;
  unsigned width;
  unsigned height;
  unsigned algorithm;
  unsigned levels;
  unsigned half_res;
  unsigned median_en;
  unsigned census;
  unsigned disp_range;
  unsigned iterations;
  unsigned w_census;
  unsigned w_ad;
  unsigned ad_thresh;
  unsigned slope;
  unsigned trunc;
  unsigned outer[DGV_LEVELS];
  unsigned tile_width[DGV_LEVELS];
  unsigned overlap;
  unsigned uniq_thresh;
  unsigned conf_scale;
  uint64_t left_base;
  uint64_t right_base;
  uint32_t img_stride;
  uint64_t disp_base;
  uint32_t disp_stride;
  uint64_t conf_base;
  uint32_t conf_stride;
  uint64_t scratch_base;
  uint32_t scratch_size;
  uint8_t  spatial_lut[4][9];
  uint8_t  range_lut[32];
} dgv_desc_t;

void     dgv_desc_decode(const uint32_t regs[DGV_REGS], dgv_desc_t *desc);
void     dgv_desc_encode(const dgv_desc_t *desc, uint32_t regs[DGV_REGS]);
int      dgv_desc_check(const dgv_desc_t *desc);
uint64_t dgv_scratch_size(const dgv_desc_t *desc);

/* Levels the job runs: finest, count, and per level the outer iterations */
int  dgv_finest_level(const dgv_desc_t *desc);
int  dgv_level_count(const dgv_desc_t *desc);
int  dgv_outer_iterations(const dgv_desc_t *desc, int level);
int  dgv_post_pass(const dgv_desc_t *desc);
void dgv_level_size(const dgv_desc_t *desc, int level, int *width, int *height);
int  dgv_tile_height(int level);

/* -----------------------------------------------------------------------------
 * Tile grid along one axis
 * ----------------------------------------------------------------------------- */
typedef struct {
  int start;
  int extent;
  int core_start;
  int core_end;   /* inclusive */
} dgv_span_t;

int  dgv_tile_count(int size, int tile, int overlap);
void dgv_tile_span(int size, int tile, int overlap, int index, dgv_span_t *span);

/* -----------------------------------------------------------------------------
 * Arithmetic
 * ----------------------------------------------------------------------------- */
int      dgv_recip(int disp_range);
int      dgv_sat16(int64_t value);
uint64_t dgv_census_code(const uint8_t *image, int width, int height, int x, int y,
                         unsigned census);
int      dgv_census_bits(unsigned census);
int      dgv_cost0(uint64_t code_left, uint64_t code_right, int pixel_left,
                   int pixel_right, unsigned w_census, unsigned w_ad, unsigned ad_thresh);

/* One node update. msg, out_msg: [edge][d]; zero_mask bit j = incoming edge j is zero */
void dgv_node_update(int disp_range, int slope, int trunc, int descending,
                     const int32_t cost[DGV_MAX_DISP],
                     const int16_t msg[DGV_EDGES][DGV_MAX_DISP],
                     const int16_t norm[DGV_EDGES], unsigned zero_mask,
                     int16_t out_msg[DGV_EDGES][DGV_MAX_DISP],
                     int16_t out_norm[DGV_EDGES], int16_t *total);

void dgv_node_update_double(int disp_range, double slope, double trunc,
                            const double cost[DGV_MAX_DISP],
                            const double msg[DGV_EDGES][DGV_MAX_DISP],
                            const double norm[DGV_EDGES], unsigned zero_mask,
                            double out_msg[DGV_EDGES][DGV_MAX_DISP],
                            double out_norm[DGV_EDGES], double *total);

typedef struct {
  int      best;       /* d* */
  int      second;     /* B at the second best, |d - d*| >= 2 */
  int      margin;
  int      frac;       /* 1/16 disparity, -8..8 */
  unsigned disp;       /* 12.4, or DGV_DISP_INVALID */
  unsigned conf;
  int      seed;
  double   disp_real;  /* disparity in pixels, negative when invalid */
} dgv_select_t;

void dgv_select(int disp_range, int conf_scale, int x_full, const int16_t *belief,
                dgv_select_t *result);
void dgv_select_double(int disp_range, int conf_scale, int x_full, const double *belief,
                       dgv_select_t *result);

/* -----------------------------------------------------------------------------
 * Scenes
 * ----------------------------------------------------------------------------- */
typedef struct {
  int      width;
  int      height;
  uint8_t *left;
  uint8_t *right;
  int16_t *truth;   /* integer disparity, -1 occluded or undefined */
} dgv_scene_t;

void dgv_scene_make(dgv_scene_t *scene, unsigned seed, int kind, int width, int height,
                    int max_disp);
void dgv_scene_free(dgv_scene_t *scene);

/* -----------------------------------------------------------------------------
 * Job runs
 * ----------------------------------------------------------------------------- */
typedef struct {
  int       width;
  int       height;
  int       disp_range;
  uint16_t *cost;   /* [y][x][d] */
} dgv_cost_plane_t;

typedef struct {
  int       width;
  int       height;
  uint16_t *disp;        /* 12.4 code or DGV_DISP_INVALID */
  uint8_t  *conf;
  double   *disp_real;   /* pixels, negative when invalid */
  double   *conf_real;
} dgv_map_t;

/* Final contents of the boundary buffers of one level, by receiving tile and side */
typedef struct {
  int      tiles_x;
  int      tiles_y;
  int      record;       /* L + 1 */
  int      written[2];   /* the parity holds exports of some outer iteration */
  int     *extent_x;     /* tile extents along each axis */
  int     *extent_y;
  double **side[2];      /* [parity][tile * 4 + side], NULL where the side has no neighbour */
} dgv_boundary_t;

typedef struct {
  dgv_desc_t       desc;
  int              double_mode;
  int              finest;
  int              level_count;
  dgv_cost_plane_t cost[DGV_LEVELS];
  uint8_t         *seed[DGV_LEVELS];
  int              seed_width[DGV_LEVELS];
  int              seed_height[DGV_LEVELS];
  dgv_map_t        raw;     /* level f */
  dgv_map_t        final;   /* full resolution */
  dgv_boundary_t   boundary[DGV_LEVELS];
  uint64_t         updates;
} dgv_run_t;

void dgv_costs_build(const dgv_desc_t *desc, const dgv_scene_t *scene, int top_level,
                     dgv_cost_plane_t cost[DGV_LEVELS]);
void dgv_costs_free(dgv_cost_plane_t cost[DGV_LEVELS]);
void dgv_cost_pyramid_step(const dgv_cost_plane_t *fine, dgv_cost_plane_t *coarse);
int  dgv_cost_at(const dgv_cost_plane_t *plane, int x, int y, int d);

void dgv_map_alloc(dgv_map_t *map, int width, int height);
void dgv_map_copy(const dgv_map_t *source, dgv_map_t *target);
void dgv_map_free(dgv_map_t *map);
void dgv_postfilter(const dgv_desc_t *desc, int double_mode, const dgv_map_t *raw,
                    dgv_map_t *out);
void dgv_upsample(const dgv_desc_t *desc, const dgv_scene_t *scene, int double_mode,
                  const dgv_map_t *low, dgv_map_t *out);
void dgv_post_run(const dgv_desc_t *desc, const dgv_scene_t *scene, int double_mode,
                  const dgv_map_t *raw, dgv_map_t *final);

/* -----------------------------------------------------------------------------
 * Trace of one tile sweep inside a job run
 * ----------------------------------------------------------------------------- */
enum { DGV_SIDE_ZERO = 0, DGV_SIDE_INIT = 1, DGV_SIDE_IMPORT = 2 };

/* Fields of the traced tile; the four side sources are in edge order */
enum {
  DGV_TRACE_X0     = 0,
  DGV_TRACE_Y0     = 1,
  DGV_TRACE_COLS   = 2,
  DGV_TRACE_ROWS   = 3,
  DGV_TRACE_NORTH  = 4,
  DGV_TRACE_EAST   = 5,
  DGV_TRACE_SOUTH  = 6,
  DGV_TRACE_WEST   = 7,
  DGV_TRACE_SEEDED = 8,
  DGV_TRACE_FIELDS = 9
};

typedef struct {
  /* selection: outer iteration from 1, tile column and row in the level's grid */
  int     level;
  int     outer;
  int     tile_col;
  int     tile_row;

  int     found;
  int     disp_range;
  int     field[DGV_TRACE_FIELDS];
  double *imported[DGV_EDGES];   /* [position][L values, norm], NULL for SideZero */
  double *exported[DGV_EDGES];   /* NULL for a side without export */
  double *belief;                /* [row][col][d] */
} dgv_trace_t;

void dgv_trace_select(dgv_trace_t *trace, int level, int outer, int tile_col, int tile_row);
void dgv_trace_free(dgv_trace_t *trace);

void dgv_run_job(dgv_run_t *run, const dgv_desc_t *desc, const dgv_scene_t *scene,
                 int double_mode);
void dgv_run_job_traced(dgv_run_t *run, const dgv_desc_t *desc, const dgv_scene_t *scene,
                        int double_mode, dgv_trace_t *trace);
void dgv_run_free(dgv_run_t *run);

/* -----------------------------------------------------------------------------
 * Boundary buffers in the scratch area
 * ----------------------------------------------------------------------------- */
/* Byte offset of the vertical (horizontal = 0) or horizontal border region of a level and
 * parity from the scratch base, or -1 when the job has no such region */
int64_t dgv_boundary_region(const dgv_desc_t *desc, int level, int parity, int horizontal);

/* Byte offset of the seed map of a parent level from the scratch base, or -1 */
int64_t dgv_seed_region(const dgv_desc_t *desc, int level);

/* One value of a scratch record as a run leaves it: 1 and the value when the job writes it,
 * else 0. Border b lies between tiles b and b + 1, tile counts along the border, direction 0
 * is towards increasing coordinate, index L is the norm. */
int dgv_boundary_value(const dgv_run_t *run, int level, int parity, int horizontal, int border,
                       int tile, int direction, int position, int index, int *value);

/* -----------------------------------------------------------------------------
 * One block-based tile sweep (engine tests)
 * ----------------------------------------------------------------------------- */
typedef struct {
  int      x0;
  int      y0;
  int      cols;
  int      rows;
  int      disp_range;
  int16_t *belief;     /* [row][col][d] */
  int16_t *msg;        /* [row][col][edge][d], sent by the node on edge */
  int16_t *norm;       /* [row][col][edge] */
  uint64_t updates;
} dgv_tile_result_t;

void dgv_tile_block(const dgv_desc_t *desc, const dgv_cost_plane_t *cost, int level,
                    int x0, int y0, int cols, int rows, unsigned side_mask,
                    dgv_tile_result_t *result);
void dgv_tile_result_free(dgv_tile_result_t *result);

/* -----------------------------------------------------------------------------
 * DPI functions of the tile trace and the boundary buffers (dgv_dpi.c)
 * ----------------------------------------------------------------------------- */
/* Selects the sweep that the next runs trace, outer iteration counted from 1 */
void dgv_dpi_trace_select(int level, int outer_iter, int tile_col, int tile_row);
int  dgv_dpi_trace_found(void);
int  dgv_dpi_trace_tile(int field);
int  dgv_dpi_trace_import(int side, int pos, int index);
int  dgv_dpi_trace_export(int side, int pos, int index);
int  dgv_dpi_trace_seed(int px, int py);
int  dgv_dpi_trace_belief(int x, int y, int d);
int  dgv_dpi_trace_cost(int x, int y, int d);

int  dgv_dpi_boundary_region(int level, int parity, int horizontal);
int  dgv_dpi_seed_region(const int *regs, int level);
int  dgv_dpi_boundary_shape(int level, int horizontal, int what);
int  dgv_dpi_boundary_value(int level, int parity, int horizontal, int border, int tile,
                            int direction, int position, int index);

/* -----------------------------------------------------------------------------
 * Accuracy against the scene truth
 * ----------------------------------------------------------------------------- */
typedef struct {
  int counted;
  int within;
  int invalid;
} dgv_accuracy_t;

/* disp in 1/16 pixel, DGV_DISP_INVALID for invalid; prints up to max_print misses */
void dgv_accuracy(const dgv_scene_t *scene, const uint32_t *disp, int tolerance_x16,
                  int max_print, dgv_accuracy_t *result);

#ifdef __cplusplus
}
#endif

#endif
