#ifndef XRT_REF_H
#define XRT_REF_H

#include <stdint.h>
#include <stddef.h>

#ifdef __cplusplus
extern "C" {
#endif

/* FORMATS */

typedef uint64_t xf_t;  /* sign 33, exponent 32:23 (bias 511), fraction 22:0 */

#define XF_QNAN    ((xf_t)0x1FFC00000ull)
#define XF_POS_INF ((xf_t)0x1FF800000ull)
#define XF_NEG_INF ((xf_t)0x3FF800000ull)
#define FP32_QNAN  0x7FC00000u

float    xrt_f32(uint32_t bits);
uint32_t xrt_bits(float value);

/* FP32 operations, canonical NaN */
float xrt_fadd(float a, float b);
float xrt_fsub(float a, float b);
float xrt_fmul(float a, float b);

/* XF operations */
xf_t   xrt_x(float a);
float  xrt_f(xf_t a);
xf_t   xrt_xadd(xf_t a, xf_t b);
xf_t   xrt_xsub(xf_t a, xf_t b);
xf_t   xrt_xmul(xf_t a, xf_t b);
xf_t   xrt_rcpx(float a);
xf_t   xrt_xadd_directed(xf_t a, xf_t b, int up);  /* toward +inf when up, else toward -inf */
xf_t   xrt_xadd_toward(xf_t a, xf_t b, int up);    /* the same with the zeros of IEEE 754 */
xf_t   xrt_rcpx_xf(xf_t a);
double xrt_xf_to_double(xf_t a);  /* exact, every XF value fits a double */
int    xrt_xf_is_nan(xf_t a);
int    xrt_xf_is_inf(xf_t a);
int    xrt_xf_is_zero(xf_t a);

/* CODES */

enum {
  XRT_HIT = 0, XRT_MISS, XRT_BAD_ORIGIN, XRT_BAD_DIRECTION, XRT_ZERO_DIRECTION,
  XRT_BAD_INTERVAL, XRT_BAD_FLAGS, XRT_MASK_ZERO, XRT_VISIT_LIMIT, XRT_WINDOW,
  XRT_NESTED_INSTANCE, XRT_AXI_READ, XRT_AXI_WRITE, XRT_STACK_OVERFLOW,
  XRT_BAD_MATRIX, XRT_BAD_RESUME, XRT_BAD_TIME
};
#define XRT_NUM_STATUS 17

enum {
  XRT_RF_FORCE_OPAQUE = 1u << 0,
  XRT_RF_FORCE_NON_OPAQUE = 1u << 1,
  XRT_RF_TERMINATE_ON_FIRST_HIT = 1u << 2,
  XRT_RF_CULL_BACK = 1u << 3,
  XRT_RF_CULL_FRONT = 1u << 4,
  XRT_RF_CULL_OPAQUE = 1u << 5,
  XRT_RF_CULL_NON_OPAQUE = 1u << 6,
  XRT_RF_SKIP_TRIANGLES = 1u << 7,
  XRT_RF_SKIP_PROCEDURAL = 1u << 8
};

enum {
  XRT_IF_FORCE_OPAQUE = 1u << 0,
  XRT_IF_FORCE_NON_OPAQUE = 1u << 1,
  XRT_IF_DISABLE_CULL = 1u << 2,
  XRT_IF_FLIP_FACING = 1u << 3
};

enum { XRT_REF_NODE = 0, XRT_REF_TRI = 1, XRT_REF_PROC = 2, XRT_REF_INST = 3 };

/* type 3 references: kind in bit 29, offset in 28:0 */
#define XRT_INST_MOTION (1u << 29)
#define XRT_INST_OFFSET 0x1FFFFFFFu

/* type 0 references: format in bit 29, line in 28:0 */
#define XRT_NODE_WIDE (1u << 29)
#define XRT_NODE_LINE 0x1FFFFFFFu
enum { XRT_CMD_ACCEPT = 0, XRT_CMD_IGNORE = 1, XRT_CMD_END = 2 };

/* Wide node events of a walk, one bit each in wide_events */
enum {
  XRT_WIDE_EXP_MIN,          /* a tested child with an exponent of -128 */
  XRT_WIDE_EXP_MAX,          /* a tested child with an exponent of 127 */
  XRT_WIDE_VALID_NONE,       /* valid mask 0x00 */
  XRT_WIDE_VALID_ALL,        /* valid mask 0xFF */
  XRT_WIDE_ORIGIN_NAN,
  XRT_WIDE_ORIGIN_INF,
  XRT_WIDE_LO_MOVED,         /* a tested lo plane off its exact sum */
  XRT_WIDE_HI_MOVED,
  XRT_WIDE_INVERTED_ENTERED,
  XRT_WIDE_FP32_PARENT,      /* an FP32 node enters a wide child */
  XRT_WIDE_WIDE_PARENT,      /* a wide node enters an FP32 child */
  XRT_WIDE_TLAS_ROOT,
  XRT_WIDE_BLAS_ROOT,
  XRT_WIDE_PUSH7_CROSS,      /* seven pushes across a half boundary */
  XRT_WIDE_PUSH7_REFILL,     /* seven pushes into the half of a TLAS refill */
  XRT_WIDE_SLOPES_POSITIVE,  /* oriented node, sL and sU of an axis both above zero */
  XRT_WIDE_SLOPES_NEGATIVE,  /* both below zero */
  XRT_WIDE_SLOPES_OPPOSITE,  /* sL above zero, sU below */
  XRT_WIDE_SLOPE_POS_ZERO,   /* sL = +0 */
  XRT_WIDE_SLOPE_NEG_ZERO,   /* sU = -0 */
  XRT_WIDE_ORIENTED_ENTERED,
  XRT_WIDE_ORIENTED_REJECTED,
  XRT_WIDE_ORIENTED_NONE,    /* oriented node with valid mask 0x00 */
  XRT_WIDE_EVENTS
};
enum { XRT_VISIT_BOX = 0, XRT_VISIT_TRI = 1, XRT_VISIT_XFORM = 2 };

#define XRT_STACK_SPEC 256
#define XRT_STACK_RING 16

/* PAYLOADS */

typedef struct {
  float origin[3];
  float dir[3];
  float tmin;
  float tmax;
  float time;  /* 0 to 1, interpolates motion records */
  uint16_t flags;
  uint8_t mask;
  uint32_t tlas_root;
  uint16_t tag;
} xrt_ray_t;

typedef struct {
  float t, u, v;
  uint32_t prim_id;
  int prim_kind;   /* 1 procedural */
  int front_face;
  int inst_valid;
  uint32_t inst_id;  /* 30 bits */
  uint32_t user_id;  /* 24 bits */
} xrt_hit_t;

/* Response as seen at the port, handle excluded */
typedef struct {
  int kind;  /* 0 final, 1 candidate */
  uint16_t tag;
  int status;
  int hit;
  xrt_hit_t fields;
  uint32_t line;  /* model only: the line of a triangle candidate */
} xrt_resp_t;

/* Per-ray constants */
typedef struct {
  float origin[3];
  float dir[3];
  xf_t rcp[3];
  int kx, ky, kz;
  float shear_x, shear_y;
  xf_t shear_z;
} xrt_consts_t;

/* Wide node as stored: q[p][i] is plane p (qlo x, y, z, qhi x, y, z) of child i */
typedef struct {
  float origin[3];
  int8_t exp[3];
  uint8_t valid;
  uint8_t q[6][8];
  uint32_t ref[8];
  int16_t rot[9];    /* R row-major, k / 16384, bytes 96-113 */
  uint8_t flags;     /* byte 114, bit 0 oriented */
} xrt_wide_t;

#define XRT_WIDE_ORIENTED 0x01u

void xrt_wide_read(xrt_wide_t *node, const uint8_t line[128]);
void xrt_wide_write(const xrt_wide_t *node, uint8_t line[128]);  /* bytes 115-127 untouched */
int  xrt_wide_origin_ok(const xrt_wide_t *node);

/* Rotated ray of an oriented node, shared by its eight children */
typedef struct {
  xf_t origin[3], dir[3];                 /* o' and d' */
  xf_t origin_bound, dir_bound;           /* Eo and Ed */
  xf_t lower_origin[3], upper_origin[3];  /* oL and oU */
  xf_t lower_slope[3], upper_slope[3];    /* sL and sU */
  xf_t lower_rcp[3], upper_rcp[3];        /* rL and rU */
} xrt_rotated_t;

xf_t xrt_rot_entry(int16_t k);  /* k / 16384, exact */
xf_t xrt_rot_bound(const float v[3]);
void xrt_rotate(xrt_rotated_t *r, const int16_t rot[9], const float origin[3],
                const float dir[3]);

/* Dequantized plane X(origin) x+ (q x 2^e), rounded outward */
xf_t   xrt_dequant(float origin, int e, int q, int up);
/* The exact plane origin + q x 2^e, rounded to float64 */
double xrt_plane64(float origin, int e, int q);

/* MEMORY */

/* Line reader: copies the window-relative line into data and returns 0, or
   returns 1 for an AXI error response on that line. */
typedef int (*xrt_line_fn)(void *context, uint32_t line, uint8_t data[128]);

typedef struct {
  xrt_line_fn read_line;
  void *context;
  uint64_t window_lines;
  uint32_t visit_limit;
  int stack_limit;          /* XRT_STACK_SPEC unless the ring-only option is built */
  int shader_cmd;           /* every candidate gets this command, or -1 for the seeded policy */
  uint32_t spill_outside;   /* spill blocks of the ray's slot that lie outside the window */
} xrt_env_t;

/* WALK */

typedef struct {
  int code;
  uint32_t info;
} xrt_event_t;

/* What a spill block outside the window did to the walk */
enum {
  XRT_FAULT_NONE = 0,
  XRT_FAULT_PENDING,    /* recorded, acted on at the next step */
  XRT_FAULT_ENDED,      /* the ray ended with WINDOW, info 0 */
  XRT_FAULT_SAME_STEP,  /* the spilling step ended the ray, the fault may be logged */
  XRT_FAULT_NEXT_LINE   /* the next line ended the ray, the fault is logged */
};

#define XRT_MAX_EVENTS 64
#define XRT_MAX_STACK 512

typedef void (*xrt_visit_fn)(void *context, int kind, uint32_t line, int reread);

typedef struct {
  const xrt_env_t *env;
  xrt_ray_t ray;
  xrt_consts_t world;
  xrt_consts_t object;
  float w0;  /* 1 - time */

  int phase;
  uint32_t next_ref;
  int next_role;
  int mode;  /* 0 TLAS, 1 BLAS */
  uint32_t stack[XRT_MAX_STACK];
  int depth;
  int boundary;
  int blas_base;
  int cont_valid;
  uint32_t cont;
  uint32_t visits;
  int overflowed;  /* a push was dropped at the stack limit */

  int has_hit;
  xrt_hit_t hit;
  float t_best;

  uint32_t inst_id;
  uint32_t user_id;
  uint8_t inst_flags;

  /* triangle leaf in progress */
  uint32_t leaf_ref;
  int leaf_line;
  int leaf_next_tri;  /* next slot of the current line to test */
  uint8_t line_data[128];

  /* candidate in flight */
  int cand_kind;  /* 0 triangle, 1 procedural */
  xrt_hit_t cand;
  int cand_count;

  xrt_resp_t final;
  xrt_event_t events[XRT_MAX_EVENTS];
  int num_events;

  /* counts */
  uint32_t visit_count[3];
  uint32_t rereads;
  uint32_t box_tests;
  int max_depth;
  int self_check_errors;

  /* cover counts */
  uint32_t plane_zero[2];       /* zero direction component (+0, -0) with the origin on a bound */
  uint32_t revisits;            /* node line taken twice within one TLAS or BLAS segment */
  uint32_t inst_flag_tests[5];  /* triangle tests under each instance flag, [4] both force flags */
  uint32_t masked_instances;
  uint32_t motion_records;      /* motion records read */
  uint32_t motion_entered;      /* motion instances entered */
  uint32_t motion_bad;          /* motion instances rejected by the matrix check */
  uint32_t dropped_pushes;
  uint32_t wide_nodes;          /* wide node lines visited */
  uint32_t wide_inverted;       /* wide children tested with qlo > qhi on an axis */
  uint32_t wide_inverted_entered;
  int max_pushes;               /* most pushes of one node step */
  uint32_t wide_entered;        /* bit n: a wide node entered n children */
  uint32_t wide_events;         /* XRT_WIDE_* bits */
  int refill_entry;             /* entry whose push claims a TLAS refill's half, or -1 */
  uint32_t seg_lines[256];
  int seg_count;

  /* spill blocks */
  uint32_t spilled;         /* blocks written inside the window */
  int fault;                /* XRT_FAULT_* */
  int fault_block;
  int fault_at_entry;       /* the block held older TLAS entries in the BLAS half */
  int fault_kind;           /* line kind that the fault ended, -1 at a resume */
  uint32_t spilled_before_fault;

  xrt_visit_fn on_visit;
  void *visit_context;
} xrt_walk_t;

void xrt_consts(xrt_consts_t *c, const float origin[3], const float dir[3]);
int  xrt_intake_status(const xrt_ray_t *ray);  /* 0 when good, else a code 2 to 7 or 16 */
int  xrt_flags_bad(uint16_t flags);

/* Box test of one child, also checked against a float64 slab test.
   Returns 1 when entered and the widened entry distance in *t_enter. */
int xrt_box_test(const xrt_consts_t *c, const float lo[3], const float hi[3],
                 float tmin, float t_best, xf_t *t_enter, int *self_check_error);

/* Box test of child i of a wide node with a finite origin and the valid bit
   set, checked against a float64 slab test of the exact box. An oriented
   node takes the oriented test and rotates the ray for this child alone. */
int xrt_wide_box_test(const xrt_consts_t *c, const xrt_wide_t *node, int i, float tmin,
                      float t_best, xf_t *t_enter, int *self_check_error);

/* Child i of an oriented node, checked against the float64 slab test of the
   ray rotated by the stored R. */
int xrt_oriented_box_test(const xrt_consts_t *c, const xrt_rotated_t *rotated,
                          const xrt_wide_t *node, int i, float tmin, float t_best,
                          xf_t *t_enter, int *self_check_error);

/* Slab test with its own origin and reciprocal for each plane. The sign of
   the reciprocal makes the plane an entry or an exit. t_exit may be NULL. */
int xrt_slab_roles(const xf_t lo[3], const xf_t hi[3], const xf_t lower_origin[3],
                   const xf_t upper_origin[3], const xf_t lower_rcp[3], const xf_t upper_rcp[3],
                   float tmin, float t_best, xf_t *t_enter, xf_t *t_exit);

/* Triangle test up to the hit decision. Returns 1 on a hit. */
typedef struct {
  float t, u, v;
  int front_face;
  int opaque;
} xrt_tri_result_t;

int xrt_tri_test(const xrt_consts_t *c, const float v0[3], const float v1[3],
                 const float v2[3], uint32_t geom_flags, uint16_t ray_flags,
                 uint8_t inst_flags, float tmin, float t_best, int has_hit,
                 xrt_tri_result_t *result);

/* Matrix of a motion record at a time, w0 = 1 - time */
void xrt_interpolate(const float m0[12], const float m1[12], float time, float w0, float m[12]);

/* Instance transform: 0 enter, 1 masked out, 2 bad */
int xrt_inst_transform(const float matrix[12], uint8_t inst_mask, const xrt_ray_t *ray,
                       const float origin[3], const float dir[3], xrt_consts_t *object);

void xrt_walk_start(xrt_walk_t *w, const xrt_env_t *env, const xrt_ray_t *ray);
/* Runs to the next candidate (returns 1) or the final response (returns 0).
   The response is written to out. */
int  xrt_walk_run(xrt_walk_t *w, xrt_resp_t *out);
void xrt_walk_resume(xrt_walk_t *w, int cmd, float t);

/* Shader policy shared by the model and the testbench */
void xrt_policy(uint32_t seed, int fixed_cmd, uint16_t tag, int cand_index, int kind,
                uint32_t prim_id, float cand_t, int *cmd, float *t);

/* Whole ray under the policy: candidates into cands (up to max_cands), final into
   final. Returns the number of candidates. */
int xrt_walk_ray(xrt_walk_t *w, const xrt_env_t *env, const xrt_ray_t *ray, uint32_t seed,
                 xrt_resp_t *cands, int max_cands, xrt_resp_t *final);

const char *xrt_status_name(int code);
int         xrt_status_code(const char *name);  /* -1 for an unknown name */

/* RAY BINNING */

enum { XRT_BIN_OFF = 0, XRT_BIN_CELL = 1, XRT_BIN_CELL_OCTANT = 2 };
#define XRT_BINS 64
#define XRT_BIN_EPOCH 32

/* Bin of a ray with a finite origin under BIN_CTRL.MODE (0 to 3) and
   BIN_CTRL.CELL_EXP (-128 to 127) */
int xrt_bin_key(int mode, int cell_exp, const float origin[3], const float dir[3]);

/* Bin of the next turn from the counts and skip counters of a cycle, the
   bin of the last turn started (63 after reset) and BIN_SKIP, or -1 when
   every bin is empty */
int xrt_bin_choice(const int count[XRT_BINS], const int skip[XRT_BINS], int current,
                   int skip_limit);

#ifdef __cplusplus
}
#endif

#endif
