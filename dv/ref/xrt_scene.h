#ifndef XRT_SCENE_H
#define XRT_SCENE_H

#include "xrt_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* CASE FILE */

#define XRT_CFG_MAX 64

typedef struct {
  int count;
  char key[XRT_CFG_MAX][32];
  char value[XRT_CFG_MAX][96];
} xrt_cfg_t;

int         xrt_cfg_load(xrt_cfg_t *cfg, const char *path);
const char *xrt_cfg_str(const xrt_cfg_t *cfg, const char *key, const char *fallback);
double      xrt_cfg_num(const xrt_cfg_t *cfg, const char *key, double fallback);

/* SCENE */

/* A plane of an oriented child: the points x with row . x = value, row in k / 16384 */
typedef struct {
  int16_t row[3];
  double value;     /* the dequantized plane, exact */
  float anchor[3];  /* a point under the child */
} xrt_plane_t;

typedef struct {
  uint64_t window_base;
  uint64_t window_limit;
  uint64_t spill_base;      /* 256 slots x 1 KB after the scene, inside the window unless spill_in_window cuts it */
  uint8_t *image;           /* window contents, window_limit - window_base bytes */
  uint64_t scene_bytes;     /* lines below this hold the scene */
  uint32_t tlas_root;
  int corrupt;              /* loops or bad references, no brute-force check */

  /* AXI read errors by window-relative line */
  uint32_t *error_lines;
  int num_error_lines;

  /* closed mesh targets for the watertight rays */
  float (*targets)[3];
  int num_targets;
  float mesh_center[3];
  float mesh_radius;

  float bounds_lo[3], bounds_hi[3];
  int num_instances;
  uint32_t record_line;  /* first line of the instance records, two a line */
  int num_blas;
  int num_triangles;
  uint64_t tlas_lines;
  uint64_t blas_lines;

  /* oriented wide nodes */
  uint8_t *oriented_lines;  /* per scene line, 1 when written as an oriented node */
  int num_oriented;
  long expect_oriented_visits;  /* fewest box visits of oriented nodes the ray set must make */
  xrt_plane_t *planes;          /* planes of oriented children in world space */
  int num_planes;
} xrt_scene_t;

typedef struct {
  xrt_ray_t *rays;
  int count;
} xrt_rayset_t;

uint32_t xrt_rand(uint64_t *state);
double   xrt_unit(uint64_t *state);

int  xrt_scene_build(xrt_scene_t *scene, const xrt_cfg_t *cfg);
void xrt_scene_free(xrt_scene_t *scene);
/* rays of a bin order round that take every slot */
#define XRT_BIN_FILL 256

void xrt_rays_build(xrt_rayset_t *rays, const xrt_scene_t *scene, const xrt_cfg_t *cfg);

/* Line reader for the model over a scene */
int xrt_scene_read_line(void *context, uint32_t line, uint8_t data[128]);
int xrt_scene_line_error(const xrt_scene_t *scene, uint32_t line);
void xrt_scene_env(xrt_env_t *env, xrt_scene_t *scene, const xrt_cfg_t *cfg);
/* Spill blocks of a slot that lie outside the window, one bit each */
uint32_t xrt_scene_spill_outside(const xrt_scene_t *scene, int slot);

/* World box of an instance over every time of the frame, from the matrices
   as stored: M0 alone for a static reference, M(t) for t in [0, 1] for a
   motion one. Returns 0 with a finite box, 1 when M(t) is singular somewhere
   (the box is infinite), or -1 when a matrix element is not finite. */
int xrt_instance_box(const float m0[12], const float m1[12], int motion, const float blas_lo[3],
                     const float blas_hi[3], float lo[3], float hi[3]);

/* Brute force over every reachable triangle. Returns -1 when the ray can see a
   candidate (no check possible), else the number of hits, with the smallest t. */
int xrt_brute_force(const xrt_env_t *env, const xrt_ray_t *ray, float *t_min);

typedef struct {
  long status[XRT_NUM_STATUS];
  long candidates;
  long visits;
  long brute_checked;
  long spilling;  /* rays whose stack outgrew the on-chip ring */
  long spill_faults;  /* rays that met a spill block outside the window, slot i mod 256 for ray i */
  int max_depth;
  long wide_nodes;     /* wide node lines visited */
  long wide_inverted;  /* wide children tested with qlo > qhi */
  long wide_inverted_entered;
  int max_pushes;      /* most pushes of one node step */
  uint32_t wide_entered;
  uint32_t wide_events;
  long motion_records;  /* motion records read */
  long motion_entered;
  long motion_bad;
  long oriented_visits;  /* box visits of oriented wide nodes */
} xrt_stats_t;

/* Model run of a ray set with every self-check. Returns the number of errors. */
int xrt_check_rays(const xrt_env_t *env, const xrt_scene_t *scene, const xrt_rayset_t *rays,
                   uint32_t seed, int require_hit, int verbose, xrt_stats_t *stats);

#ifdef __cplusplus
}
#endif

#endif
