// Box test reference, stimulus and float64 slab check for the box pipeline testbench.
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "xf_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CHILDREN 4  // of an FP32 node
#define LANES 8
#define AXES 3
#define RING 256
#define LINE_BYTES 128

typedef struct {
  const char *name;
  int wide;

  // FP32 node
  uint32_t lo[CHILDREN][AXES];
  uint32_t hi[CHILDREN][AXES];

  // wide node
  uint32_t grid[AXES];
  int exponent[AXES];
  uint32_t valid;
  uint32_t qlo[LANES][AXES];
  uint32_t qhi[LANES][AXES];

  int oriented;  // byte 114 bit 0
  int rot[9];  // k of r00 to r22, value k / 16384

  uint32_t child[LANES];
  uint32_t origin[AXES];
  uint32_t dir[AXES];
  xf_t rcp[AXES];
  uint32_t tmin;
  uint32_t t_best;
  uint32_t slot;

  // rotated ray operands of an oriented node
  xf_t rot_o[AXES];
  xf_t rot_d[AXES];
  xf_t bound_o;
  xf_t bound_d;
  xf_t o_lower[AXES];
  xf_t o_upper[AXES];
  xf_t s_lower[AXES];
  xf_t s_upper[AXES];
  xf_t r_lower[AXES];
  xf_t r_upper[AXES];
  int directed;  // index of an oriented directed case, else -1

  // expected
  int tested[LANES];
  xf_t plane_lo[LANES][AXES];
  xf_t plane_hi[LANES][AXES];
  xf_t enter_w[LANES];
  xf_t exit_w[LANES];
  int entered[LANES];
  int count;
  uint32_t order[LANES];
  uint8_t line[LINE_BYTES];
} box_case_t;

static box_case_t ring[RING];
static int next_id;
static long slab64_entered;
static long property_failures;
static long self_violations;
static long planes_checked;

// RANDOM NUMBERS
// FP32 cases draw from their own stream, so they repeat the release 1.0
// sequence whatever the wide cases and the self-check draw.
enum { STREAM_FP32, STREAM_WIDE, STREAM_SELF, STREAM_ORIENTED, STREAM_ROT, STREAMS };
static uint64_t streams[STREAMS] = {1, 1, 1, 1, 1};
static int stream;

static uint64_t rng64(void) {
  uint64_t *state = &streams[stream];
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  return *state * 0x2545F4914F6CDD1Dull;
}

static uint32_t rng32(void) { return (uint32_t)(rng64() >> 32); }
static uint32_t below(uint32_t n) { return (uint32_t)(((uint64_t)rng32() * n) >> 32); }
static double unit(void) { return (double)(rng64() >> 11) * 0x1.0p-53; }
static double symmetric(void) { return 2.0 * unit() - 1.0; }

void box_seed(uint64_t seed) {
  streams[STREAM_FP32] = seed ? seed : 1;
  streams[STREAM_WIDE] = (seed ^ 0x9E3779B97F4A7C15ull) | 1;
  streams[STREAM_SELF] = (seed ^ 0xD1B54A32D192ED03ull) | 1;
  streams[STREAM_ORIENTED] = (seed ^ 0x8CB92BA72F3D8DD7ull) | 1;
  streams[STREAM_ROT] = (seed ^ 0x5851F42D4C957F2Dull) | 1;
}

// FP32 values from doubles, finite results only
static uint32_t to_fp(double value) {
  float f;
  if (value > FLT_MAX) value = FLT_MAX;
  if (value < -FLT_MAX) value = -FLT_MAX;
  f = (float)value;
  return fp_bits(f);
}

static double as_double(uint32_t bits) { return (double)fp_value(bits); }

static uint32_t next_up(uint32_t bits) { return fp_bits(nextafterf(fp_value(bits), INFINITY)); }
static uint32_t next_down(uint32_t bits) { return fp_bits(nextafterf(fp_value(bits), -INFINITY)); }

#define FP_POS_INF 0x7F800000u
#define FP_NEG_INF 0xFF800000u
#define FP_NEG_ZERO 0x80000000u

static int fp_finite(uint32_t bits) { return (bits & 0x7F800000u) != 0x7F800000u; }

// REFERENCE
// 1 - 2^-20 and 1 + 2^-20
static const xf_t WIDEN_DOWN = ((xf_t)510 << 23) | 0x7FFFF0;
static const xf_t WIDEN_UP = ((xf_t)511 << 23) | 0x000008;

static xf_t max_xf(xf_t a, xf_t b) { return xf_lt(a, b) ? b : a; }
static xf_t min_xf(xf_t a, xf_t b) { return xf_lt(b, a) ? b : a; }
static int xf_eq(xf_t a, xf_t b) { return xf_le(a, b) && xf_le(b, a); }

static int zero_times_inf(xf_t a, xf_t b) {
  return (xf_is_zero(a) && xf_is_inf(b)) || (xf_is_inf(a) && xf_is_zero(b));
}

// Lanes that reach the slab test
static int lane_tested(const box_case_t *k, int c) {
  if (!k->wide) {
    if (c >= CHILDREN) return 0;
    for (int a = 0; a < AXES; a++) {
      if (fp_is_nan(k->lo[c][a]) || fp_is_nan(k->hi[c][a])) return 0;
    }
    return 1;
  }
  if (!((k->valid >> c) & 1)) return 0;
  for (int a = 0; a < AXES; a++) {
    if (!fp_finite(k->grid[a])) return 0;
  }
  return 1;
}

static void make_planes(box_case_t *k) {
  for (int c = 0; c < LANES; c++) {
    k->tested[c] = lane_tested(k, c);
    for (int a = 0; a < AXES; a++) {
      k->plane_lo[c][a] = 0;
      k->plane_hi[c][a] = 0;
      if (!k->tested[c]) continue;
      if (k->wide) {
        k->plane_lo[c][a] = xf_dequant(k->grid[a], k->exponent[a], k->qlo[c][a], 0);
        k->plane_hi[c][a] = xf_dequant(k->grid[a], k->exponent[a], k->qhi[c][a], 1);
      } else {
        k->plane_lo[c][a] = xf_from_fp(k->lo[c][a]);
        k->plane_hi[c][a] = xf_from_fp(k->hi[c][a]);
      }
    }
  }
}

// Rotated ray of an oriented node with its directed bounds
static void rotate_ray(box_case_t *k) {
  int e_o = -1000, e_d = -1000;
  for (int a = 0; a < AXES; a++) {
    xf_t po[AXES], pd[AXES];
    for (int j = 0; j < AXES; j++) {
      xf_t r = xf_from_rot((int16_t)k->rot[3 * a + j]);
      po[j] = xf_mul(r, xf_from_fp(k->origin[j]));
      pd[j] = xf_mul(r, xf_from_fp(k->dir[j]));
    }
    k->rot_o[a] = xf_add(xf_add(po[0], po[1]), po[2]);
    k->rot_d[a] = xf_add(xf_add(pd[0], pd[1]), pd[2]);
    if (!fp_is_zero(k->origin[a]) && fp_exponent(k->origin[a]) > e_o) {
      e_o = fp_exponent(k->origin[a]);
    }
    if (!fp_is_zero(k->dir[a]) && fp_exponent(k->dir[a]) > e_d) e_d = fp_exponent(k->dir[a]);
  }
  k->bound_o = e_o == -1000 ? 0 : xf_pow2(e_o - 18);
  k->bound_d = e_d == -1000 ? 0 : xf_pow2(e_d - 18);
  for (int a = 0; a < AXES; a++) {
    k->o_lower[a] = xf_add_directed(k->rot_o[a], k->bound_o, 1);
    k->o_upper[a] = xf_add_directed(k->rot_o[a], xf_neg(k->bound_o), 0);
    k->s_lower[a] = xf_add_directed(k->rot_d[a], k->bound_d, 1);
    k->s_upper[a] = xf_add_directed(k->rot_d[a], xf_neg(k->bound_d), 0);
    k->r_lower[a] = xf_rcpx(k->s_lower[a]);
    k->r_upper[a] = xf_rcpx(k->s_upper[a]);
  }
}

// Slab test with separate lower and upper plane operands. The sign of each
// reciprocal decides whether its plane is an entry or an exit.
static void slab_xf(const box_case_t *k, int c, const xf_t o_lower[], const xf_t o_upper[],
                    const xf_t r_lower[], const xf_t r_upper[], xf_t *t_enter, xf_t *t_exit) {
  *t_enter = XF_NEG_INF;
  *t_exit = XF_POS_INF;
  for (int a = 0; a < AXES; a++) {
    for (int side = 0; side < 2; side++) {
      xf_t plane = side ? k->plane_hi[c][a] : k->plane_lo[c][a];
      xf_t o = side ? o_upper[a] : o_lower[a];
      xf_t r = side ? r_upper[a] : r_lower[a];
      int entry = (int)((r >> 33) & 1) == side;
      xf_t distance = xf_sub(plane, o);
      xf_t t;
      if (zero_times_inf(distance, r)) {
        t = entry ? XF_NEG_INF : XF_POS_INF;
      } else {
        t = xf_mul(distance, r);
      }
      if (entry) {
        *t_enter = max_xf(*t_enter, t);
      } else {
        *t_exit = min_xf(*t_exit, t);
      }
    }
  }
}

static void box_reference(box_case_t *k) {
  int order[LANES];
  int count = 0;

  make_planes(k);
  if (k->oriented) rotate_ray(k);
  for (int c = 0; c < LANES; c++) {
    xf_t t_enter = 0, t_exit = 0, lower, upper;
    k->enter_w[c] = 0;
    k->exit_w[c] = 0;
    k->entered[c] = 0;
    if (!k->tested[c]) continue;

    if (k->oriented) {
      slab_xf(k, c, k->o_lower, k->o_upper, k->r_lower, k->r_upper, &t_enter, &t_exit);
    }
    for (int a = 0; a < AXES && !k->oriented; a++) {
      int negative = (int)(k->rcp[a] >> 33) & 1;
      xf_t near = negative ? k->plane_hi[c][a] : k->plane_lo[c][a];
      xf_t far = negative ? k->plane_lo[c][a] : k->plane_hi[c][a];
      xf_t dn = xf_sub(near, xf_from_fp(k->origin[a]));
      xf_t df = xf_sub(far, xf_from_fp(k->origin[a]));
      xf_t tn = zero_times_inf(dn, k->rcp[a]) ? XF_NEG_INF : xf_mul(dn, k->rcp[a]);
      xf_t tf = zero_times_inf(df, k->rcp[a]) ? XF_POS_INF : xf_mul(df, k->rcp[a]);
      t_enter = a == 0 ? tn : max_xf(t_enter, tn);
      t_exit = a == 0 ? tf : min_xf(t_exit, tf);
    }

    k->enter_w[c] = xf_mul(t_enter, xf_lt(0, t_enter) ? WIDEN_DOWN : WIDEN_UP);
    k->exit_w[c] = xf_mul(t_exit, xf_lt(0, t_exit) ? WIDEN_UP : WIDEN_DOWN);
    lower = max_xf(k->enter_w[c], xf_from_fp(k->tmin));
    upper = min_xf(k->exit_w[c], xf_from_fp(k->t_best));
    if (!xf_le(lower, upper)) continue;
    k->entered[c] = 1;

    // insertion behind every entered child that is not farther
    {
      int place = count;
      while (place > 0 && xf_lt(k->enter_w[c], k->enter_w[order[place - 1]])) {
        order[place] = order[place - 1];
        place--;
      }
      order[place] = c;
      count++;
    }
  }

  k->count = count;
  for (int i = 0; i < LANES; i++) k->order[i] = i < count ? k->child[order[i]] : 0;
}

// A plain float64 slab test, near plane chosen by the sign of the direction.
// The planes of a wide node are its exact box rounded to float64.
static int slab64_enters(const box_case_t *k, int c) {
  double t_enter = -INFINITY, t_exit = INFINITY;
  if (!k->tested[c]) return 0;
  for (int a = 0; a < AXES; a++) {
    double o = as_double(k->origin[a]);
    double d = as_double(k->dir[a]);
    double lo, hi, tn, tf;
    if (k->wide) {
      lo = as_double(k->grid[a]) + ldexp((double)k->qlo[c][a], k->exponent[a]);
      hi = as_double(k->grid[a]) + ldexp((double)k->qhi[c][a], k->exponent[a]);
    } else {
      lo = as_double(k->lo[c][a]);
      hi = as_double(k->hi[c][a]);
    }
    if (d == 0) {
      if (o < lo || o > hi) return 0;
      continue;
    }
    tn = ((d > 0 ? lo : hi) - o) / d;
    tf = ((d > 0 ? hi : lo) - o) / d;
    if (tn > t_enter) t_enter = tn;
    if (tf < t_exit) t_exit = tf;
  }
  return fmax(t_enter, as_double(k->tmin)) <= fmin(t_exit, as_double(k->t_best));
}

// NODE LINE
static void put32(uint8_t *line, int at, uint32_t value) {
  for (int b = 0; b < 4; b++) line[at + b] = (uint8_t)(value >> (8 * b));
}

static void make_line(box_case_t *k) {
  memset(k->line, 0, sizeof k->line);
  if (!k->wide) {
    for (int c = 0; c < CHILDREN; c++) {
      for (int a = 0; a < AXES; a++) {
        put32(k->line, 16 * a + 4 * c, k->lo[c][a]);
        put32(k->line, 48 + 16 * a + 4 * c, k->hi[c][a]);
      }
      put32(k->line, 96 + 4 * c, k->child[c]);
    }
    return;
  }
  for (int a = 0; a < AXES; a++) {
    put32(k->line, 4 * a, k->grid[a]);
    k->line[12 + a] = (uint8_t)(int8_t)k->exponent[a];
  }
  k->line[15] = (uint8_t)k->valid;
  for (int c = 0; c < LANES; c++) {
    for (int a = 0; a < AXES; a++) {
      k->line[16 + 8 * a + c] = (uint8_t)k->qlo[c][a];
      k->line[16 + 8 * (3 + a) + c] = (uint8_t)k->qhi[c][a];
    }
    put32(k->line, 64 + 4 * c, k->child[c]);
  }
  for (int i = 0; i < 9; i++) {
    k->line[96 + 2 * i] = (uint8_t)(k->rot[i] & 0xFF);
    k->line[97 + 2 * i] = (uint8_t)((k->rot[i] >> 8) & 0xFF);
  }
  k->line[114] = (uint8_t)k->oriented;
}

// CASE SETUP
static int check_case_planes(const box_case_t *k);

static box_case_t *new_case(const char *name) {
  box_case_t *k = &ring[next_id % RING];
  memset(k, 0, sizeof *k);
  k->name = name;
  k->directed = -1;
  k->t_best = FP_POS_INF;
  k->slot = below(256);
  for (int c = 0; c < CHILDREN; c++) {
    k->child[c] = (rng32() & ~3u) | (uint32_t)c;  // distinct references
    for (int a = 0; a < AXES; a++) {
      k->lo[c][a] = FP_POS_INF;
      k->hi[c][a] = FP_NEG_INF;
    }
  }
  for (int a = 0; a < AXES; a++) k->dir[a] = fp_bits(1.0f);
  return k;
}

static box_case_t *new_wide(const char *name) {
  box_case_t *k = &ring[next_id % RING];
  memset(k, 0, sizeof *k);
  k->name = name;
  k->wide = 1;
  k->directed = -1;
  k->t_best = FP_POS_INF;
  k->slot = below(256);
  k->valid = 0xFF;
  for (int c = 0; c < LANES; c++) k->child[c] = (rng32() & ~7u) | (uint32_t)c;
  for (int a = 0; a < AXES; a++) k->dir[a] = fp_bits(1.0f);
  return k;
}

static void random_rotation_bytes(box_case_t *k);
static int check_must_enter(const box_case_t *k);

static int finish_case(box_case_t *k) {
  // A flag-clear wide node carries a rotation that must be ignored.
  if (k->wide && !k->oriented && k->directed < 0) random_rotation_bytes(k);
  for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->dir[a]);
  box_reference(k);
  make_line(k);
  if (k->directed >= 0 && !check_must_enter(k)) {
    self_violations++;
    printf("SELF-CHECK case %d (%s): the reference rejects a child that the case requires\n",
           next_id, k->name);
  }
  if (k->wide && !check_case_planes(k) && self_violations <= 10) {
    printf("SELF-CHECK case %d (%s): a plane misses its exact value or is not the tightest\n",
           next_id, k->name);
  }
  return next_id++;
}

static void set_box(box_case_t *k, int c, double lx, double ly, double lz, double hx, double hy,
                    double hz) {
  k->lo[c][0] = to_fp(lx);
  k->lo[c][1] = to_fp(ly);
  k->lo[c][2] = to_fp(lz);
  k->hi[c][0] = to_fp(hx);
  k->hi[c][1] = to_fp(hy);
  k->hi[c][2] = to_fp(hz);
}

static void set_vec(uint32_t v[AXES], uint32_t x, uint32_t y, uint32_t z) {
  v[0] = x;
  v[1] = y;
  v[2] = z;
}

static void copy_child(box_case_t *k, int to, int from) {
  memcpy(k->lo[to], k->lo[from], sizeof k->lo[to]);
  memcpy(k->hi[to], k->hi[from], sizeof k->hi[to]);
}

// DIRECTED CASES
#define DIRECTED_CASES 40

int box_directed_count(void) { return DIRECTED_CASES; }

int box_make_directed(int index) {
  static const double unit_box[6] = {2, 2, 2, 3, 3, 3};
  uint32_t one = fp_bits(1.0f);
  uint32_t t_enter_w = fp_bits(2.0f - 0x1.0p-19f);  // 2 * (1 - 2^-20)
  uint32_t t_exit_w = fp_bits(3.0f + 3.0f * 0x1.0p-20f);
  box_case_t *k;
  stream = STREAM_FP32;
  k = new_case("directed");
  (void)one;

  switch (index) {
    case 0:
    case 1:
      k->name = index == 0 ? "dir x +0, origin on slab planes" : "dir x -0, origin on slab planes";
      set_vec(k->origin, fp_bits(1.0f), fp_bits(0.5f), fp_bits(0.5f));
      set_vec(k->dir, index == 0 ? 0 : FP_NEG_ZERO, fp_bits(1.0f), fp_bits(1.0f));
      set_box(k, 0, 1, 0, 0, 2, 1, 1);
      set_box(k, 1, 0, 0, 0, 1, 1, 1);
      set_box(k, 2, 1.5, 0, 0, 2, 1, 1);
      set_box(k, 3, 1, 0, 0, 1, 1, 1);
      break;
    case 2:
    case 3:
      k->name = "two zero axes, origin on an edge";
      set_vec(k->origin, fp_bits(1.0f), fp_bits(-1.0f), fp_bits(-5.0f));
      set_vec(k->dir, index == 2 ? 0 : FP_NEG_ZERO, index == 2 ? FP_NEG_ZERO : 0, fp_bits(1.0f));
      set_box(k, 0, 1, -2, 0, 2, -1, 1);
      set_box(k, 1, 0, -1, 0, 1, 0, 1);
      set_box(k, 2, 1, -1, -9, 1, -1, -7);
      set_box(k, 3, 1.0000001, -1, 0, 2, 0, 1);
      break;
    case 4:
      k->name = "zero axis, origin outside slab";
      set_vec(k->dir, fp_bits(1.0f), 0, fp_bits(1.0f));
      set_vec(k->origin, 0, fp_bits(5.0f), 0);
      set_box(k, 0, 1, 4, 1, 2, 4.999999, 2);
      set_box(k, 1, 1, 5.000001, 1, 2, 6, 2);
      set_box(k, 2, 1, 5, 1, 2, 5, 2);
      set_box(k, 3, -INFINITY, -INFINITY, -INFINITY, INFINITY, INFINITY, INFINITY);
      break;
    case 5:
    case 6:
    case 7:
      k->name = "subnormal direction";
      set_vec(k->dir, index == 7 ? 0x00000001u : 0x00000800u, fp_bits(1.0f), fp_bits(1.0f));
      if (index == 6) k->dir[0] |= 0x80000000u;
      set_box(k, 0, -1, 1, 1, 1, 2, 2);
      set_box(k, 1, 1e-30, 1, 1, 2e-30, 2, 2);
      set_box(k, 2, -2e-30, 1, 1, -1e-30, 2, 2);
      set_box(k, 3, 1e-42, 1, 1, 1e-41, 2, 2);
      break;
    case 8:
      k->name = "subnormal direction, tiny rcp product";
      set_vec(k->dir, 0x00000001u, 0x00000001u, fp_bits(1.0f));
      set_vec(k->origin, 0x00000003u, fp_bits(-1e-45f), fp_bits(-1.0f));
      set_box(k, 0, 0, 0, 0, 1e-44, 1e-44, 1);
      set_box(k, 1, -1e-45, -1e-45, -1, 1e-45, 1e-45, 1);
      set_box(k, 2, 3e38, 3e38, 0, 3.4e38, 3.4e38, 1);
      set_box(k, 3, 1e-45, 0, 0, 1e-45, 0, 0);
      break;
    case 9:
    case 10:
      k->name = "huge coordinates";
      set_vec(k->origin, to_fp(-3e38), to_fp(-3e38), to_fp(-3e38));
      if (index == 10) {
        for (int a = 0; a < AXES; a++) k->origin[a] ^= 0x80000000u;
        set_vec(k->dir, fp_bits(-1.0f), fp_bits(-1.0f), fp_bits(-1.0f));
        set_box(k, 0, -3.4e38, -3.4e38, -3.4e38, -3e38, -3e38, -3e38);
        set_box(k, 1, -FLT_MAX, -FLT_MAX, -FLT_MAX, FLT_MAX, FLT_MAX, FLT_MAX);
        set_box(k, 2, -3.4e38, -3.4e38, -3.4e38, 3.4e38, 3.4e38, -3.2e38);
        set_box(k, 3, 2.9e38, 2.9e38, 2.9e38, 3e38, 3e38, 3e38);
      } else {
        set_box(k, 0, 3e38, 3e38, 3e38, 3.4e38, 3.4e38, 3.4e38);
        set_box(k, 1, -FLT_MAX, -FLT_MAX, -FLT_MAX, FLT_MAX, FLT_MAX, FLT_MAX);
        set_box(k, 2, 1e30, 1e30, 1e30, 3e38, 3e38, 3e38);
        set_box(k, 3, -3.4e38, -3.4e38, -3.4e38, -3.1e38, -3.1e38, -3.1e38);
      }
      break;
    case 11:
      k->name = "huge coordinates, tiny direction";
      set_vec(k->origin, to_fp(-3e38), to_fp(3e38), 0);
      set_vec(k->dir, fp_bits(1e-38f), fp_bits(-1e-38f), 0x00000010u);
      set_box(k, 0, 3e38, -3.4e38, -1, 3.4e38, -3e38, 1);
      set_box(k, 1, -3.4e38, -3.4e38, -3.4e38, 3.4e38, 3.4e38, 3.4e38);
      set_box(k, 2, 0, 0, 0, 1, 1, 1e-30);
      set_box(k, 3, 1, -1, 1e-30, 2, 1, 2e-30);
      break;
    case 12:
    case 13:
    case 14:
    case 15:
    case 16:
    case 17:
      k->name = "NaN bound";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, -1, -1, -1, 1, 1, 1);
      {
        int bound = index - 12;
        uint32_t nan = bound & 1 ? 0xFFC00001u : 0x7F800001u;
        if (bound < 3) {
          k->lo[bound % CHILDREN][bound] = nan;
        } else {
          k->hi[bound % CHILDREN][bound - 3] = nan;
        }
        k->hi[(bound + 1) % CHILDREN][bound % AXES] = FP32_QNAN;
      }
      break;
    case 18:
      k->name = "all children empty";
      break;
    case 19:
      k->name = "empty children mixed";
      set_box(k, 1, 0, 0, 0, 1, 1, 1);
      set_box(k, 3, 5, 5, 5, 6, 6, 6);
      break;
    case 20:
      k->name = "four equal boxes";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 1, 1, 1, 2, 2, 2);
      break;
    case 21:
      k->name = "tie between children 1 and 3";
      set_box(k, 0, 5, 5, 5, 6, 6, 6);
      set_box(k, 3, 1, 1, 1, 2, 2, 2);
      set_box(k, 2, 3, 3, 3, 4, 4, 4);
      copy_child(k, 1, 3);
      break;
    case 22:
      k->name = "tie at widened entry, different boxes";
      set_box(k, 3, 1, 1, 1, 2, 2, 2);
      set_box(k, 0, 1, 0, 0, 9, 9, 9);
      set_box(k, 2, 0, 1, 0, 2, 5, 2);
      set_box(k, 1, 0, 0, 0.5, 3, 3, 3);
      break;
    case 23:
      k->name = "t_best equal to widened entry";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 2, 2, 2, 3, 3, 3);
      k->t_best = t_enter_w;
      break;
    case 24:
      k->name = "t_best just below widened entry";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 2, 2, 2, 3, 3, 3);
      k->t_best = next_down(t_enter_w);
      break;
    case 25:
      k->name = "tmin equal to widened exit";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 2, 2, 2, 3, 3, 3);
      k->tmin = t_exit_w;
      break;
    case 26:
      k->name = "tmin just above widened exit";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 2, 2, 2, 3, 3, 3);
      k->tmin = next_up(t_exit_w);
      break;
    case 27:
      k->name = "tmin equal to t_best inside box";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 2, 2, 2, 3, 3, 3);
      k->tmin = fp_bits(2.5f);
      k->t_best = fp_bits(2.5f);
      break;
    case 28:
      k->name = "tmin above t_best";
      for (int c = 0; c < CHILDREN; c++) set_box(k, c, 0, 0, 0, 9, 9, 9);
      k->tmin = fp_bits(2.5f);
      k->t_best = fp_bits(2.0f);
      break;
    case 29:
      k->name = "box behind the ray";
      set_box(k, 0, -3, -3, -3, -2, -2, -2);
      set_box(k, 1, -1, -1, -1, 0, 0, 0);
      set_box(k, 2, -1, -1, -1, -1e-30, -1e-30, -1e-30);
      set_box(k, 3, -1, -1, -1, 1e-30, 1e-30, 1e-30);
      break;
    case 30:
      k->name = "t_best zero, origin on the near face";
      set_box(k, 0, 0, 0, 0, 1, 1, 1);
      set_box(k, 1, -1, -1, -1, 0, 0, 0);
      set_box(k, 2, 1e-38, 0, 0, 1, 1, 1);
      set_box(k, 3, 0, 0, 0, 0, 0, 0);
      k->t_best = 0;
      break;
    case 31:
      k->name = "origin inside boxes";
      set_vec(k->origin, fp_bits(0.5f), fp_bits(0.5f), fp_bits(0.5f));
      set_vec(k->dir, fp_bits(-0.25f), fp_bits(3.0f), fp_bits(-7.0f));
      set_box(k, 0, 0, 0, 0, 1, 1, 1);
      set_box(k, 1, -10, -10, -10, 10, 10, 10);
      set_box(k, 2, 0.5, 0.5, 0.5, 0.5, 0.5, 0.5);
      set_box(k, 3, 0.25, 0.25, 0.25, 0.75, 0.75, 0.75);
      k->tmin = fp_bits(0.01f);
      break;
    case 32:
      k->name = "infinite bounds with zero direction";
      set_vec(k->dir, 0, FP_NEG_ZERO, fp_bits(1.0f));
      set_box(k, 0, -INFINITY, -INFINITY, 1, INFINITY, INFINITY, 2);
      set_box(k, 1, -INFINITY, 0, 1, 0, INFINITY, 2);
      set_box(k, 2, 0, -INFINITY, 3, INFINITY, 0, INFINITY);
      set_box(k, 3, 1, -INFINITY, -INFINITY, INFINITY, INFINITY, INFINITY);
      break;
    case 33:
      k->name = "octants with mixed direction signs";
      set_vec(k->dir, fp_bits(1.0f), fp_bits(-2.0f), fp_bits(-0.5f));
      set_box(k, 0, 1, -3, -1, 2, -1, 0);
      set_box(k, 1, 1, 1, -1, 2, 3, 0);
      set_box(k, 2, 0.5, -1.5, -0.5, 0.75, -0.75, -0.1);
      set_box(k, 3, 4, -9, -3, 5, -7, -1);
      break;
    case 34:
      k->name = "reversed nearest first";
      set_box(k, 0, 7, 7, 7, 8, 8, 8);
      set_box(k, 1, 5, 5, 5, 6, 6, 6);
      set_box(k, 2, 3, 3, 3, 4, 4, 4);
      set_box(k, 3, 1, 1, 1, 2, 2, 2);
      break;
    case 35:
      k->name = "tiny entry distances near zero";
      set_vec(k->origin, 0x80000000u, 0, 0);
      set_box(k, 0, 1e-45, 1e-45, 1e-45, 1, 1, 1);
      set_box(k, 1, 0, 0, 0, 1e-45, 1e-45, 1e-45);
      set_box(k, 2, -1e-45, -1e-45, -1e-45, 0, 0, 0);
      set_box(k, 3, 2e-45, 0, 0, 1, 1, 1);
      k->tmin = 0x00000001u;
      break;
    case 36:
      k->name = "subnormal direction with huge offset";
      set_vec(k->dir, 0x00000001u, fp_bits(1.0f), 0);
      set_vec(k->origin, to_fp(-3.4e38), 0, 0);
      set_box(k, 0, 3.4e38, 0, -1, FLT_MAX, 1, 1);
      set_box(k, 1, -FLT_MAX, -1, -1, -3.4e38, 0, 0);
      set_box(k, 2, 0, 0, 0, 1, 1, 0);
      set_box(k, 3, 0, 0, 0, 1, 1, 1e-45);
      k->t_best = to_fp(3e38);
      break;
    case 37:
      k->name = "t_best positive infinity and tmin zero boundary";
      set_box(k, 0, -INFINITY, -INFINITY, -INFINITY, 0, 0, 0);
      set_box(k, 1, 1, 1, 1, INFINITY, INFINITY, INFINITY);
      set_box(k, 2, INFINITY, INFINITY, INFINITY, INFINITY, INFINITY, INFINITY);
      set_box(k, 3, -INFINITY, -INFINITY, -INFINITY, -INFINITY, -INFINITY, -INFINITY);
      break;
    case 38:
      k->name = "negative zero bounds";
      set_vec(k->dir, fp_bits(-1.0f), FP_NEG_ZERO, fp_bits(1.0f));
      set_box(k, 0, -1, 0, 0, 0, 0, 1);
      k->lo[0][1] = FP_NEG_ZERO;
      k->hi[0][0] = FP_NEG_ZERO;
      set_box(k, 1, -1, -1, 0, 0, 0, 1);
      k->hi[1][1] = FP_NEG_ZERO;
      set_box(k, 2, 0, 0, -1, 1, 1, 0);
      k->hi[2][2] = FP_NEG_ZERO;
      set_box(k, 3, 0, 0, 0, 0, 0, 0);
      k->lo[3][0] = FP_NEG_ZERO;
      break;
    default:
      k->name = "near-parallel ray grazing a face";
      set_vec(k->origin, fp_bits(-1.0f), fp_bits(1.0f), fp_bits(0.5f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(1e-7f), 0);
      set_box(k, 0, 0, 0, 0, 1, 1, 1);
      set_box(k, 1, 0, 1.0000001, 0, 1, 2, 1);
      set_box(k, 2, 0, 0, 0.5, 1, 0.9999999, 0.5);
      set_box(k, 3, 0, 1, 0, 1, 1, 1);
      break;
  }
  return finish_case(k);
}

// RANDOM CASES
static double random_scale(void) {
  static const double scales[] = {1.0, 1.0, 1.0, 1e-3, 1e3, 1e-20, 1e20, 1e-38, 1e38, 1e-44};
  return scales[below(sizeof scales / sizeof scales[0])];
}

static uint32_t random_direction(void) {
  switch (below(16)) {
    case 0: return 0;
    case 1: return FP_NEG_ZERO;
    case 2: return (rng32() & 0x80000000u) | (1u + below(0x7FFFFF));  // subnormal
    case 3: return (rng32() & 0x80000000u) | (1u << below(23));
    case 4: return to_fp(symmetric() * 3e38);
    default: return to_fp(symmetric() * random_scale());
  }
}

static double ray_point(const box_case_t *k, int a, double t) {
  return as_double(k->origin[a]) + t * as_double(k->dir[a]);
}

static int make_random_fp32(void) {
  box_case_t *k = new_case("random");
  double scale = random_scale();
  double t_span;

  for (int a = 0; a < AXES; a++) {
    switch (below(8)) {
      case 0: k->origin[a] = 0; break;
      case 1: k->origin[a] = to_fp(symmetric() * 3.4e38); break;
      default: k->origin[a] = to_fp(symmetric() * scale); break;
    }
    k->dir[a] = random_direction();
  }
  if (fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2])) {
    k->dir[below(AXES)] = fp_bits(1.0f);
  }

  // distances along the ray that reach the scale of the coordinates
  {
    double longest = 0;
    for (int a = 0; a < AXES; a++) longest = fmax(longest, fabs(as_double(k->dir[a])));
    t_span = scale / longest;
    if (!isfinite(t_span) || t_span > 1e38) t_span = 1e38;
  }

  switch (below(4)) {
    case 0: k->tmin = 0; break;
    case 1: k->tmin = to_fp(unit() * t_span * 0.5); break;
    default: k->tmin = below(2) ? FP_NEG_ZERO : 0; break;
  }
  switch (below(3)) {
    case 0: k->t_best = FP_POS_INF; break;
    default: k->t_best = to_fp(as_double(k->tmin) + unit() * t_span * 2); break;
  }

  for (int c = 0; c < CHILDREN; c++) {
    double t = symmetric() * t_span * 2;
    double extent = scale * (below(8) == 0 ? 0 : unit());
    switch (below(16)) {
      case 0:
      case 1:
        break;  // empty
      case 2: {
        double centre[AXES];
        for (int a = 0; a < AXES; a++) centre[a] = symmetric() * scale;
        set_box(k, c, centre[0] - extent, centre[1] - extent, centre[2] - extent, centre[0] + extent,
                centre[1] + extent, centre[2] + extent);
        break;
      }
      case 3:
        for (int a = 0; a < AXES; a++) {
          k->lo[c][a] = to_fp(ray_point(k, a, t) - unit() * extent);
          k->hi[c][a] = to_fp(ray_point(k, a, t) + unit() * extent);
        }
        if (below(2)) {
          k->lo[c][below(AXES)] = 0x7F800000u | (1u + below(0x7FFFFF)) | (rng32() & 0x80000000u);
        } else {
          k->hi[c][below(AXES)] = FP32_QNAN | (rng32() & 0x80000000u);
        }
        break;
      case 4:
      case 5:
        if (c > 0) {
          copy_child(k, c, (int)below((uint32_t)c));
          break;
        }
        /* fall through */
      case 6: {
        // a face on the origin plane of one axis
        int axis = (int)below(AXES);
        for (int a = 0; a < AXES; a++) {
          k->lo[c][a] = to_fp(ray_point(k, a, t) - unit() * extent);
          k->hi[c][a] = to_fp(ray_point(k, a, t) + unit() * extent);
        }
        if (below(2)) {
          k->lo[c][axis] = k->origin[axis];
        } else {
          k->hi[c][axis] = k->origin[axis];
        }
        break;
      }
      case 7:
        for (int a = 0; a < AXES; a++) {
          k->lo[c][a] = below(3) ? FP_NEG_INF : to_fp(ray_point(k, a, t) - extent);
          k->hi[c][a] = below(3) ? FP_POS_INF : to_fp(ray_point(k, a, t) + extent);
        }
        break;
      default:
        for (int a = 0; a < AXES; a++) {
          double centre = ray_point(k, a, t) + symmetric() * extent * 0.5;
          k->lo[c][a] = to_fp(centre - unit() * extent);
          k->hi[c][a] = to_fp(centre + unit() * extent);
        }
        break;
    }
  }

  // Put tmin or t_best on an interval end of some child.
  if (below(5) == 0) {
    box_case_t probe = *k;
    int c = (int)below(CHILDREN);
    probe.t_best = FP_POS_INF;
    probe.tmin = 0;
    double t_enter = -INFINITY, t_exit = INFINITY;
    for (int a = 0; a < AXES; a++) {
      double d = as_double(k->dir[a]);
      if (d == 0) continue;
      double tn = (as_double(d > 0 ? k->lo[c][a] : k->hi[c][a]) - as_double(k->origin[a])) / d;
      double tf = (as_double(d > 0 ? k->hi[c][a] : k->lo[c][a]) - as_double(k->origin[a])) / d;
      t_enter = fmax(t_enter, tn);
      t_exit = fmin(t_exit, tf);
    }
    switch (below(4)) {
      case 0: k->t_best = to_fp(t_enter); break;
      case 1: k->t_best = next_down(to_fp(t_enter * (1 - 0x1.0p-20))); break;
      case 2: k->tmin = to_fp(fmax(t_exit, 0)); break;
      default: k->tmin = next_up(to_fp(fmax(t_exit * (1 + 0x1.0p-20), 0))); break;
    }
    if (fp_is_nan(k->tmin) || fp_value(k->tmin) < 0) k->tmin = 0;
    if (fp_is_nan(k->t_best)) k->t_best = FP_POS_INF;
  }
  return finish_case(k);
}

int box_make_random(void) {
  stream = STREAM_FP32;
  return make_random_fp32();
}

// WIDE NODE SETUP
static void set_grid(box_case_t *k, int a, uint32_t origin, int exponent) {
  k->grid[a] = origin;
  k->exponent[a] = exponent;
}

static void set_q(box_case_t *k, int c, int lx, int ly, int lz, int hx, int hy, int hz) {
  k->qlo[c][0] = (uint32_t)lx;
  k->qlo[c][1] = (uint32_t)ly;
  k->qlo[c][2] = (uint32_t)lz;
  k->qhi[c][0] = (uint32_t)hx;
  k->qhi[c][1] = (uint32_t)hy;
  k->qhi[c][2] = (uint32_t)hz;
}

static void set_q_axis(box_case_t *k, int c, int a, int lo, int hi) {
  k->qlo[c][a] = (uint32_t)lo;
  k->qhi[c][a] = (uint32_t)hi;
}

// Coordinate of q on axis a, in float64
static double grid_point(const box_case_t *k, int a, double q) {
  return as_double(k->grid[a]) + ldexp(q, k->exponent[a]);
}

// Child c spans q = 30c to 30c + 40 on every axis, along the main diagonal.
static void diagonal(box_case_t *k, int reversed) {
  for (int c = 0; c < LANES; c++) {
    int place = reversed ? LANES - 1 - c : c;
    set_q(k, c, 30 * place, 30 * place, 30 * place, 30 * place + 40, 30 * place + 40,
          30 * place + 40);
  }
}

// Grid at zero with 1/16 steps, every child the cube [lo, hi] / 16
static void cubes(box_case_t *k, int lo, int hi) {
  for (int a = 0; a < AXES; a++) set_grid(k, a, 0, -4);
  for (int c = 0; c < LANES; c++) set_q(k, c, lo, lo, lo, hi, hi, hi);
}

// DIRECTED WIDE CASES
#define WIDE_DIRECTED_CASES 28

int box_wide_directed_count(void) { return WIDE_DIRECTED_CASES; }

int box_make_wide_directed(int index) {
  box_case_t *k;
  stream = STREAM_WIDE;
  k = new_wide("wide directed");

  switch (index) {
    case 0:
      k->name = "exponent -128, subnormal and zero grid origins";
      set_grid(k, 0, 0x00000003u, -128);
      set_grid(k, 1, 0, -128);
      set_grid(k, 2, FP_NEG_ZERO, -128);
      diagonal(k, 0);
      set_vec(k->origin, to_fp(-1e-37), to_fp(-1e-37), to_fp(-1e-37));
      break;
    case 1:
      k->name = "exponent 127";
      set_grid(k, 0, 0, 127);
      set_grid(k, 1, to_fp(-3e38), 127);
      set_grid(k, 2, fp_bits(1.0f), 127);
      diagonal(k, 0);
      set_vec(k->origin, 0, to_fp(-3e38), fp_bits(1.0f));
      break;
    case 2:
      // The ray passes q = s on every axis at t = s + 1.
      k->name = "exponents -128, 127 and 0 on one node";
      set_grid(k, 0, 0, -128);
      set_grid(k, 1, 0, 127);
      set_grid(k, 2, 0, 0);
      diagonal(k, 0);
      set_vec(k->origin, fp_bits(-0x1.0p-128f), fp_bits(-0x1.0p127f), fp_bits(-1.0f));
      set_vec(k->dir, fp_bits(0x1.0p-128f), fp_bits(0x1.0p127f), fp_bits(1.0f));
      break;
    case 3:
    case 4:
      k->name = index == 3 ? "x plane on the origin, dir x +0" : "x plane on the origin, dir x -0";
      cubes(k, 0, 32);
      set_vec(k->origin, fp_bits(1.0f), fp_bits(-1.0f), fp_bits(-1.0f));
      set_vec(k->dir, index == 3 ? 0 : FP_NEG_ZERO, fp_bits(1.0f), fp_bits(1.0f));
      set_q_axis(k, 0, 0, 16, 32);
      set_q_axis(k, 1, 0, 0, 16);
      set_q_axis(k, 2, 0, 17, 40);
      set_q_axis(k, 3, 0, 0, 15);
      set_q_axis(k, 4, 0, 16, 16);
      set_q_axis(k, 5, 0, 15, 17);
      set_q_axis(k, 6, 0, 0, 255);
      set_q(k, 7, 16, 48, 48, 16, 64, 64);
      break;
    case 5:
      k->name = "y and z planes on the origin, dir y -0 and z +0";
      set_grid(k, 0, fp_bits(-1.0f), -4);
      set_grid(k, 1, 0, -3);
      set_grid(k, 2, 0, -3);
      set_vec(k->origin, fp_bits(-2.0f), fp_bits(2.0f), fp_bits(3.0f));
      set_vec(k->dir, fp_bits(1.0f), FP_NEG_ZERO, 0);
      for (int c = 0; c < LANES; c++) set_q(k, c, 4 * c, 0, 0, 4 * c + 8, 255, 255);
      set_q_axis(k, 0, 1, 16, 20);
      set_q_axis(k, 1, 1, 10, 16);
      set_q_axis(k, 2, 2, 24, 24);
      set_q_axis(k, 3, 2, 0, 24);
      set_q_axis(k, 4, 1, 17, 20);
      set_q_axis(k, 5, 2, 25, 30);
      set_q(k, 6, 0, 16, 24, 255, 16, 24);
      set_q(k, 7, 0, 15, 23, 255, 15, 23);
      break;
    case 6:
      // -1 + q 2^-30 rounds outward to a step of 2^-24.
      k->name = "hi plane rounded up onto the origin";
      cubes(k, 0, 32);
      set_grid(k, 0, fp_bits(-1.0f), -30);
      set_vec(k->origin, 0xBF7FFFFFu, fp_bits(-1.0f), fp_bits(-1.0f));
      set_vec(k->dir, 0, fp_bits(1.0f), fp_bits(1.0f));
      set_q_axis(k, 0, 0, 0, 1);
      set_q_axis(k, 1, 0, 1, 1);
      set_q_axis(k, 2, 0, 0, 0);
      set_q_axis(k, 3, 0, 2, 255);
      set_q_axis(k, 4, 0, 64, 64);
      set_q_axis(k, 5, 0, 65, 100);
      set_q_axis(k, 6, 0, 129, 200);
      set_q_axis(k, 7, 0, 63, 63);
      break;
    case 7:
      // 1 + 3 2^-24 rounds to nearest upward, and the lo plane goes down.
      k->name = "lo plane rounded down onto the origin";
      cubes(k, 0, 32);
      set_grid(k, 0, fp_bits(1.0f), -24);
      set_vec(k->origin, 0x3F800001u, fp_bits(-1.0f), fp_bits(-1.0f));
      set_vec(k->dir, FP_NEG_ZERO, fp_bits(1.0f), fp_bits(1.0f));
      set_q_axis(k, 0, 0, 3, 8);
      set_q_axis(k, 1, 0, 1, 2);
      set_q_axis(k, 2, 0, 5, 255);
      set_q_axis(k, 3, 0, 0, 1);
      set_q_axis(k, 4, 0, 0, 0);
      set_q_axis(k, 5, 0, 2, 2);
      set_q_axis(k, 6, 0, 3, 3);
      set_q_axis(k, 7, 0, 4, 4);
      break;
    case 8:
      // x: 2 - 2^-23 + 2^-40 rounds up to 2. y: -(2 + 2^-22) + 17 2^-26 rounds
      // down to -2. Both carry into the next binade.
      k->name = "rounding carries out of the significand";
      cubes(k, 0, 32);
      set_grid(k, 0, 0x3FFFFFFFu, -40);
      set_grid(k, 1, 0xC0000001u, -26);
      set_vec(k->origin, fp_bits(2.0f), fp_bits(-2.0f), fp_bits(-1.0f));
      set_vec(k->dir, 0, FP_NEG_ZERO, fp_bits(1.0f));
      for (int c = 0; c < LANES; c++) {
        set_q_axis(k, c, 0, 0, 255);
        set_q_axis(k, c, 1, 0, 255);
      }
      set_q_axis(k, 0, 0, 0, 1);
      set_q_axis(k, 1, 0, 0, 0);
      set_q_axis(k, 2, 0, 1, 255);
      set_q_axis(k, 3, 1, 17, 40);
      set_q_axis(k, 4, 1, 18, 40);
      set_q_axis(k, 5, 1, 24, 255);
      set_q_axis(k, 6, 1, 0, 15);
      set_q_axis(k, 7, 1, 0, 12);
      break;
    case 9:
      k->name = "exact cancellation to +0";
      cubes(k, 0, 32);
      set_grid(k, 0, fp_bits(-0.5f), -8);
      set_grid(k, 1, fp_bits(-3.0f * 0x1.0p-10f), -10);
      set_vec(k->origin, FP_NEG_ZERO, 0, fp_bits(-1.0f));
      set_vec(k->dir, 0, FP_NEG_ZERO, fp_bits(1.0f));
      for (int c = 0; c < LANES; c++) set_q_axis(k, c, 1, 0, 255);
      set_q_axis(k, 0, 0, 128, 200);
      set_q_axis(k, 1, 0, 0, 128);
      set_q_axis(k, 2, 0, 129, 255);
      set_q_axis(k, 3, 0, 0, 127);
      set_q_axis(k, 4, 0, 128, 128);
      set_q_axis(k, 5, 0, 0, 255);
      set_q(k, 6, 0, 4, 0, 255, 10, 32);
      set_q(k, 7, 0, 3, 0, 255, 3, 32);
      break;
    case 10:
      k->name = "q zero on grid origins -0 and +0";
      set_grid(k, 0, FP_NEG_ZERO, 0);
      set_grid(k, 1, 0, 0);
      set_grid(k, 2, 0, -4);
      set_vec(k->origin, 0, FP_NEG_ZERO, fp_bits(-1.0f));
      set_vec(k->dir, 0, FP_NEG_ZERO, fp_bits(1.0f));
      for (int c = 0; c < LANES; c++) set_q(k, c, 0, 0, 8 * c, 0, 0, 8 * c + 16);
      set_q_axis(k, 1, 0, 0, 3);
      set_q_axis(k, 2, 0, 1, 3);
      set_q_axis(k, 3, 1, 1, 1);
      set_q_axis(k, 4, 1, 0, 2);
      break;
    case 11:
      k->name = "eight equal children";
      cubes(k, 8, 24);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      set_vec(k->dir, fp_bits(0.01f), fp_bits(0.02f), fp_bits(1.0f));
      break;
    case 12:
      k->name = "ties, odd children nearer";
      cubes(k, 0, 255);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      set_vec(k->dir, 0, 0, fp_bits(1.0f));
      for (int c = 0; c < LANES; c++) set_q_axis(k, c, 2, c & 1 ? 8 : 32, c & 1 ? 24 : 48);
      break;
    case 13:
      k->name = "ties at widened entry, different far planes";
      cubes(k, 0, 255);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      set_vec(k->dir, fp_bits(0.01f), FP_NEG_ZERO, fp_bits(1.0f));
      for (int c = 0; c < LANES; c++) set_q(k, c, 0, 0, 16, 100 + c, 255 - c, 255 - 20 * c);
      break;
    case 14:
      k->name = "valid mask 0";
      cubes(k, 8, 24);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      k->valid = 0;
      break;
    case 15:
    case 16:
      k->name = index == 15 ? "valid mask 0x5A" : "valid mask 0x80";
      cubes(k, 0, 0);
      diagonal(k, 0);
      set_vec(k->origin, fp_bits(-1.0f), fp_bits(-1.0f), fp_bits(-1.0f));
      k->valid = index == 15 ? 0x5A : 0x80;
      break;
    case 17:
    case 18:
    case 19:
    case 20:
    case 21:
      k->name = index < 19 ? "NaN grid origin" : "infinite grid origin";
      cubes(k, 8, 24);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      if (index == 17) k->grid[0] = FP32_QNAN;
      if (index == 18) k->grid[2] = 0xFF800001u;
      if (index == 19) k->grid[1] = FP_POS_INF;
      if (index == 20) k->grid[0] = FP_NEG_INF;
      if (index == 21) k->grid[2] = FP_POS_INF;
      break;
    case 22:
      // 2^30 + 5 2^-10 and 2^30 + 4 2^-10 round out to 2^30 and 2^30 + 128.
      k->name = "inverted children at 2^30";
      for (int a = 0; a < AXES; a++) set_grid(k, a, fp_bits(0x1.0p30f), -10);
      set_vec(k->origin, fp_bits(0x1.0p30f - 0x1.0p20f), fp_bits(0x1.0p30f - 0x1.0p20f),
              fp_bits(0x1.0p30f - 0x1.0p20f));
      set_q(k, 0, 5, 5, 5, 4, 4, 4);
      set_q(k, 1, 4, 4, 4, 5, 5, 5);
      set_q(k, 2, 200, 5, 5, 100, 4, 4);
      set_q(k, 3, 255, 255, 255, 0, 0, 0);
      set_q(k, 4, 5, 0, 5, 4, 0, 4);
      set_q(k, 5, 255, 255, 255, 1, 1, 1);
      set_q(k, 6, 1, 1, 1, 0, 0, 0);
      set_q(k, 7, 5, 5, 5, 4, 4, 4);
      break;
    case 23:
      k->name = "inverted children with exact planes";
      cubes(k, 0, 32);
      set_vec(k->origin, fp_bits(-1.0f), fp_bits(0.5f), fp_bits(0.5f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(0.001f), fp_bits(0.002f));
      set_q_axis(k, 0, 0, 20, 10);
      set_q_axis(k, 2, 0, 17, 16);
      set_q_axis(k, 4, 1, 9, 8);
      set_q_axis(k, 6, 2, 255, 0);
      break;
    case 24:
      k->name = "nearest child last";
      cubes(k, 0, 0);
      diagonal(k, 1);
      set_vec(k->origin, fp_bits(-1.0f), fp_bits(-1.0f), fp_bits(-1.0f));
      break;
    case 25:
      k->name = "children behind the ray";
      cubes(k, 0, 0);
      diagonal(k, 0);
      set_vec(k->origin, fp_bits(17.0f), fp_bits(17.0f), fp_bits(17.0f));
      break;
    case 26:
      k->name = "t_best and tmin cut the diagonal";
      cubes(k, 0, 0);
      diagonal(k, 0);
      set_vec(k->origin, fp_bits(-1.0f), fp_bits(-1.0f), fp_bits(-1.0f));
      k->tmin = fp_bits(4.0f);
      k->t_best = fp_bits(9.0f);
      break;
    default:
      k->name = "negative grid origins, negative directions";
      set_grid(k, 0, fp_bits(-100.0f), -2);
      set_grid(k, 1, fp_bits(-0.1f), -12);
      set_grid(k, 2, fp_bits(-3e-30f), -110);
      diagonal(k, 1);
      for (int a = 0; a < AXES; a++) {
        k->origin[a] = to_fp(grid_point(k, a, 300));
        k->dir[a] = fp_bits(-ldexpf(1.0f, k->exponent[a]));
      }
      break;
  }
  return finish_case(k);
}

// RANDOM WIDE CASES
static int clamp_exponent(int e) { return e < -128 ? -128 : e > 127 ? 127 : e; }

static int make_random_wide(void) {
  box_case_t *k = new_wide("random wide");
  double scale = random_scale();
  int target = (int)below(LANES);
  double point[AXES];

  for (int a = 0; a < AXES; a++) {
    switch (below(16)) {
      case 0: k->exponent[a] = (int)below(256) - 128; break;
      case 1: k->exponent[a] = below(2) ? -128 : 127; break;
      default: k->exponent[a] = clamp_exponent(ilogb(scale) - 8 + (int)below(5) - 2); break;
    }
    switch (below(12)) {
      case 0: k->grid[a] = below(2) ? FP_NEG_ZERO : 0; break;
      case 1: k->grid[a] = (rng32() & 0x80000000u) | below(0x800000); break;
      case 2: k->grid[a] = to_fp(symmetric() * 3.4e38); break;
      case 3:
        // cancels q 2^e exactly where the FP32 range allows
        k->grid[a] = to_fp(-ldexp(1.0 + below(255), k->exponent[a]));
        break;
      default: k->grid[a] = to_fp(symmetric() * scale); break;
    }
  }

  switch (below(8)) {
    case 0: k->valid = 0; break;
    case 1:
    case 2:
    case 3: k->valid = below(256); break;
    default: k->valid = 0xFF; break;
  }

  for (int c = 0; c < LANES; c++) {
    if (c > 0 && below(8) == 0) {
      int from = (int)below((uint32_t)c);
      memcpy(k->qlo[c], k->qlo[from], sizeof k->qlo[c]);
      memcpy(k->qhi[c], k->qhi[from], sizeof k->qhi[c]);
      continue;
    }
    for (int a = 0; a < AXES; a++) {
      uint32_t lo = below(256);
      switch (below(12)) {
        case 0: set_q_axis(k, c, a, (int)lo, (int)below(256)); break;
        case 1: set_q_axis(k, c, a, 0, 255); break;
        case 2: set_q_axis(k, c, a, (int)lo, (int)lo); break;
        default: set_q_axis(k, c, a, (int)lo, (int)(lo + below(256 - lo))); break;
      }
    }
  }

  // The ray aims at a point of one child and reaches it at t = 1.
  for (int a = 0; a < AXES; a++) {
    double lo = k->qlo[target][a], hi = k->qhi[target][a];
    double extent = ldexp(255.0, k->exponent[a]);
    point[a] = grid_point(k, a, lo + unit() * (hi - lo));
    switch (below(8)) {
      case 0:
        // on a plane of the target, parallel to it
        k->origin[a] = to_fp(grid_point(k, a, below(2) ? lo : hi));
        k->dir[a] = below(2) ? 0 : FP_NEG_ZERO;
        continue;
      case 1: k->origin[a] = to_fp(point[a] + symmetric() * extent * 8); break;
      default: k->origin[a] = to_fp(point[a] + symmetric() * extent * 2); break;
    }
    k->dir[a] = to_fp(point[a] - as_double(k->origin[a]));
  }
  if (below(16) == 0) {
    for (int a = 0; a < AXES; a++) k->dir[a] = random_direction();
  }
  if (fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2])) {
    k->dir[below(AXES)] = fp_bits(1.0f);
  }

  switch (below(4)) {
    case 0: k->tmin = to_fp(unit() * 1.2); break;
    case 1: k->tmin = FP_NEG_ZERO; break;
    default: k->tmin = 0; break;
  }
  if (below(3) != 0) k->t_best = to_fp(as_double(k->tmin) + unit() * 3);

  // t_best or tmin on a widened interval end of the target
  if (below(5) == 0) {
    for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->dir[a]);
    box_reference(k);
    if (k->tested[target]) {
      switch (below(4)) {
        case 0: k->t_best = xf_to_fp(k->enter_w[target]); break;
        case 1: k->t_best = next_down(xf_to_fp(k->enter_w[target])); break;
        case 2: k->tmin = xf_to_fp(k->exit_w[target]); break;
        default: k->tmin = next_up(xf_to_fp(k->exit_w[target])); break;
      }
      if (fp_is_nan(k->tmin) || fp_value(k->tmin) < 0) k->tmin = 0;
      if (fp_is_nan(k->t_best)) k->t_best = FP_POS_INF;
    }
  }

  // a grid origin that no child may be entered under
  if (below(48) == 0) {
    uint32_t sign = rng32() & 0x80000000u;
    k->grid[below(AXES)] = sign | (below(2) ? FP_POS_INF : FP_POS_INF | (1u + below(0x7FFFFF)));
  }
  return finish_case(k);
}

int box_make_random_wide(void) {
  stream = STREAM_WIDE;
  return make_random_wide();
}

// EXACT ARITHMETIC
// Two's complement fixed point in units of 2^-240. It holds every grid
// origin, q 2^e, exact sum and neighbouring XF value of a wide node, and
// every rotated ray product, bound and directed sum with its neighbours.
#define EXACT_LIMBS 8
#define EXACT_UNIT (-240)

typedef struct {
  uint64_t limb[EXACT_LIMBS];
} exact_t;

static void exact_negate(exact_t *x) {
  int carry = 1;
  for (int i = 0; i < EXACT_LIMBS; i++) {
    x->limb[i] = ~x->limb[i] + (uint64_t)carry;
    carry = carry && x->limb[i] == 0;
  }
}

static exact_t exact_add(exact_t a, const exact_t *b) {
  unsigned __int128 carry = 0;
  for (int i = 0; i < EXACT_LIMBS; i++) {
    carry += (unsigned __int128)a.limb[i] + b->limb[i];
    a.limb[i] = (uint64_t)carry;
    carry >>= 64;
  }
  return a;
}

static int exact_sign(const exact_t *x) {
  if (x->limb[EXACT_LIMBS - 1] >> 63) return -1;
  for (int i = 0; i < EXACT_LIMBS; i++) {
    if (x->limb[i]) return 1;
  }
  return 0;
}

static int exact_compare(exact_t a, exact_t b) {
  exact_negate(&b);
  a = exact_add(a, &b);
  return exact_sign(&a);
}

// magnitude * 2^exponent; 0 when out of range
static int exact_make(exact_t *x, int negative, uint64_t magnitude, int exponent) {
  int shift = exponent - EXACT_UNIT;
  memset(x, 0, sizeof *x);
  if (magnitude == 0) return 1;
  while (shift < 0 && (magnitude & 1) == 0) {
    magnitude >>= 1;
    shift++;
  }
  if (shift < 0 || shift > 64 * EXACT_LIMBS - 65) return 0;
  x->limb[shift / 64] = (uint64_t)magnitude << (shift % 64);
  if (shift % 64 != 0 && shift / 64 + 1 < EXACT_LIMBS) {
    x->limb[shift / 64 + 1] = (uint64_t)magnitude >> (64 - shift % 64);
  }
  if (negative) exact_negate(x);
  return 1;
}

static int exact_from_fp(exact_t *x, uint32_t bits) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint32_t frac = bits & 0x7FFFFF;
  if (field == 0xFF) return 0;
  if (field == 0) return exact_make(x, (int)(bits >> 31), frac, -149);
  return exact_make(x, (int)(bits >> 31), frac | 0x800000u, (int)field - 150);
}

static int exact_from_xf(exact_t *x, xf_t v) {
  unsigned field = (unsigned)(v >> 23) & 0x3FF;
  if ((v >> 34) != 0 || field == 0x3FF) return 0;
  if (field == 0) {
    memset(x, 0, sizeof *x);
    return (v & 0x7FFFFF) == 0;
  }
  return exact_make(x, (int)(v >> 33) & 1, (uint32_t)(v & 0x7FFFFF) | 0x800000u,
                    (int)field - 511 - 23);
}

// XF orders as sign and magnitude, so one step of the magnitude bits is one
// step to the neighbouring value, across a change of exponent too.
static xf_t xf_step_up(xf_t v) {
  if (xf_is_zero(v)) return (xf_t)1 << 23;
  return (v & XF_SIGN) ? v - 1 : v + 1;
}

static xf_t xf_step_down(xf_t v) {
  if (xf_is_zero(v)) return XF_SIGN | ((xf_t)1 << 23);
  return (v & XF_SIGN) ? v + 1 : v - 1;
}

// ORIENTED NODES
static const int ROT_IDENTITY[9] = {16384, 0, 0, 0, 16384, 0, 0, 0, 16384};
static const int ROT_45[9] = {11585, 11585, 0, -11585, 11585, 0, 0, 0, 16384};

static long oriented_printed;

static void set_rot(box_case_t *k, const int rot[9]) {
  for (int i = 0; i < 9; i++) k->rot[i] = rot[i];
}

static int rot_entry(double value) {
  double k = nearbyint(value * 16384.0);
  return k < -32768 ? -32768 : k > 32767 ? 32767 : (int)k;
}

// Rotation of a random unit quaternion, rounded to 14 fraction bits
static void random_rotation(int rot[9], double scale) {
  double q[4], norm = 0, m[9];
  for (int i = 0; i < 4; i++) {
    q[i] = symmetric();
    norm += q[i] * q[i];
  }
  norm = sqrt(norm);
  if (norm < 1e-3) {
    q[0] = 1;
    norm = 1;
  }
  for (int i = 0; i < 4; i++) q[i] /= norm;
  m[0] = 1 - 2 * (q[2] * q[2] + q[3] * q[3]);
  m[1] = 2 * (q[1] * q[2] - q[0] * q[3]);
  m[2] = 2 * (q[1] * q[3] + q[0] * q[2]);
  m[3] = 2 * (q[1] * q[2] + q[0] * q[3]);
  m[4] = 1 - 2 * (q[1] * q[1] + q[3] * q[3]);
  m[5] = 2 * (q[2] * q[3] - q[0] * q[1]);
  m[6] = 2 * (q[1] * q[3] - q[0] * q[2]);
  m[7] = 2 * (q[2] * q[3] + q[0] * q[1]);
  m[8] = 1 - 2 * (q[1] * q[1] + q[2] * q[2]);
  for (int i = 0; i < 9; i++) rot[i] = rot_entry(m[i] * scale);
}

static void random_rotation_bytes(box_case_t *k) {
  int saved = stream;
  stream = STREAM_ROT;
  switch (below(4)) {
    case 0: memset(k->rot, 0, sizeof k->rot); break;
    case 1: random_rotation(k->rot, 1.0); break;
    default:
      for (int i = 0; i < 9; i++) k->rot[i] = (int)(int16_t)rng32();
      break;
  }
  stream = saved;
}

static double rot_value(const box_case_t *k, int a, int j) { return k->rot[3 * a + j] / 16384.0; }

static double xf_double(xf_t v) {
  int sign = (int)(v >> 33) & 1;
  unsigned field = (unsigned)(v >> 23) & 0x3FF;
  double magnitude;
  if (field == 0x3FF) return (v & 0x7FFFFF) ? NAN : sign ? -INFINITY : INFINITY;
  if (field == 0) return sign ? -0.0 : 0.0;
  magnitude = ldexp((double)((v & 0x7FFFFF) | 0x800000), (int)field - 511 - 23);
  return sign ? -magnitude : magnitude;
}

// R o and R d in float64 from the FP32 ray and the exact entries
static void rotate64(const box_case_t *k, double o[AXES], double d[AXES]) {
  for (int a = 0; a < AXES; a++) {
    o[a] = rot_value(k, a, 0) * as_double(k->origin[0]);
    o[a] = o[a] + rot_value(k, a, 1) * as_double(k->origin[1]);
    o[a] = o[a] + rot_value(k, a, 2) * as_double(k->origin[2]);
    d[a] = rot_value(k, a, 0) * as_double(k->dir[0]);
    d[a] = d[a] + rot_value(k, a, 1) * as_double(k->dir[1]);
    d[a] = d[a] + rot_value(k, a, 2) * as_double(k->dir[2]);
  }
}

// Float64 slab test of the rotated ray, on the dequantized planes or on the
// exact planes rounded to float64
static int slab64_oriented(const box_case_t *k, int c, int exact_planes) {
  double o[AXES], d[AXES];
  double t_enter = -INFINITY, t_exit = INFINITY;
  if (!k->tested[c]) return 0;
  rotate64(k, o, d);
  for (int a = 0; a < AXES; a++) {
    double lo, hi, tn, tf;
    if (exact_planes) {
      lo = as_double(k->grid[a]) + ldexp((double)k->qlo[c][a], k->exponent[a]);
      hi = as_double(k->grid[a]) + ldexp((double)k->qhi[c][a], k->exponent[a]);
    } else {
      lo = xf_double(k->plane_lo[c][a]);
      hi = xf_double(k->plane_hi[c][a]);
    }
    if (d[a] == 0) {
      if (o[a] < lo || o[a] > hi) return 0;
      continue;
    }
    tn = ((d[a] > 0 ? lo : hi) - o[a]) / d[a];
    tf = ((d[a] > 0 ? hi : lo) - o[a]) / d[a];
    if (tn > t_enter) t_enter = tn;
    if (tf < t_exit) t_exit = tf;
  }
  return fmax(t_enter, as_double(k->tmin)) <= fmin(t_exit, as_double(k->t_best));
}

// CHILDREN ALONG THE ROTATED RAY
// Child c is placed around the rotated ray point at t[c], half[c] wide on
// each side, and moved by shift[c] on axis axis[c]. The grid of each axis
// is the tightest one that holds every child.
typedef struct {
  double t[LANES];
  double half[LANES];
  int axis[LANES];
  double shift[LANES];
  int random_q[LANES];
} aim_t;

// Grid and q of every axis for the wanted intervals, rounded outward
static void fit_boxes(box_case_t *k, double want_lo[LANES][AXES], double want_hi[LANES][AXES],
                      const int random_q[LANES], const double centre[AXES]) {
  for (int a = 0; a < AXES; a++) {
    double low = INFINITY, high = -INFINITY, step;
    uint32_t grid;
    int e;
    for (int c = 0; c < LANES; c++) {
      if (random_q[c]) continue;
      low = fmin(low, want_lo[c][a]);
      high = fmax(high, want_hi[c][a]);
    }
    if (!(low <= high)) {
      low = centre[a];
      high = centre[a];
    }
    grid = to_fp(low);
    while (fp_finite(grid) && as_double(grid) > low && grid != 0xFF7FFFFFu) grid = next_down(grid);
    for (e = -128; e < 127 && ldexp(255.0, e) < high - as_double(grid); e++) {
    }
    k->grid[a] = grid;
    k->exponent[a] = e;
    step = ldexp(1.0, e);
    for (int c = 0; c < LANES; c++) {
      double qlo = floor((want_lo[c][a] - as_double(grid)) / step);
      double qhi = ceil((want_hi[c][a] - as_double(grid)) / step);
      if (random_q[c]) {
        uint32_t lo = below(256);
        set_q_axis(k, c, a, (int)lo, below(4) ? (int)(lo + below(256 - lo)) : (int)below(256));
        continue;
      }
      qlo = fmax(0, fmin(255, qlo));
      qhi = fmax(0, fmin(255, qhi));
      set_q_axis(k, c, a, (int)qlo, (int)qhi);
    }
  }
}

static void aim(box_case_t *k, const aim_t *plan) {
  double o[AXES], d[AXES], want_lo[LANES][AXES], want_hi[LANES][AXES];
  rotate64(k, o, d);
  for (int c = 0; c < LANES; c++) {
    for (int a = 0; a < AXES; a++) {
      double point = o[a] + plan->t[c] * d[a] + (plan->axis[c] == a ? plan->shift[c] : 0);
      want_lo[c][a] = point - plan->half[c];
      want_hi[c][a] = point + plan->half[c];
    }
  }
  fit_boxes(k, want_lo, want_hi, plan->random_q, o);
}

static void plan_child(aim_t *plan, int c, double t, double half, int axis, double shift) {
  plan->t[c] = t;
  plan->half[c] = half;
  plan->axis[c] = axis;
  plan->shift[c] = shift;
  plan->random_q[c] = 0;
}

// Eight children along the ray from t = 0.5, the last four moved off it
static void aim_spread(box_case_t *k, double half) {
  aim_t plan;
  for (int c = 0; c < LANES; c++) {
    plan_child(&plan, c, 0.5 + 0.75 * c, half, c % AXES, c < 4 ? 0 : 4 * half * (c - 3));
  }
  aim(k, &plan);
}

static box_case_t *new_oriented(const char *name, const int rot[9]) {
  box_case_t *k = new_wide(name);
  k->oriented = 1;
  if (rot) set_rot(k, rot);
  return k;
}

// DIRECTED ORIENTED CASES
#define ORIENTED_DIRECTED_CASES 22

static const char *oriented_names[ORIENTED_DIRECTED_CASES];
static int oriented_status[ORIENTED_DIRECTED_CASES];  // 0 not run, 1 passed, 2 failed
static int oriented_must[ORIENTED_DIRECTED_CASES];  // children the case requires entered
static int oriented_entered[ORIENTED_DIRECTED_CASES];

int box_oriented_directed_count(void) { return ORIENTED_DIRECTED_CASES; }

// Thin slabs along x' for the cases whose rotated direction is (s, 0, 0)
static void thin_slabs(box_case_t *k) {
  set_grid(k, 0, 0, 12);
  set_grid(k, 1, fp_bits(-0x1.0p-13f), -20);
  set_grid(k, 2, fp_bits(-1.0f), -4);
  set_q(k, 0, 1, 128, 16, 1, 128, 32);
  set_q(k, 1, 10, 128, 16, 10, 128, 32);
  set_q(k, 2, 100, 128, 16, 100, 128, 32);
  set_q(k, 3, 255, 128, 16, 255, 128, 32);
  set_q(k, 4, 255, 127, 16, 255, 129, 32);
  set_q(k, 5, 1, 130, 16, 1, 131, 32);
  set_q(k, 6, 1, 128, 26, 1, 128, 32);
  set_q(k, 7, 0, 128, 16, 0, 128, 32);
}

int box_make_oriented_directed(int index) {
  static const int rank2[9] = {9000, -3000, 12000, 1000, 15000, -2000, 10000, 12000, 10000};
  static const int rank1[9] = {4000, 8000, -2000, -4000, -8000, 2000, 8000, 16000, -4000};
  static const int extremes[9] = {-32768, 32767, 0, 32767, -32768, 32767, 0, -32768, -32768};
  static const int zero[9] = {0};
  static const int slope_row[9] = {16384, 0, 0, 11585, 11585, -11585, 0, 0, 0};
  static const int permutation[9] = {0, 0, -16384, 16384, 0, 0, 0, -16384, 0};
  static const int first_row[9] = {16384, 0, 0, 0, 0, 0, 0, 0, 0};
  static const int huge_rot[9] = {32767, 32767, 0, 0, 16384, 0, 0, 0, -32768};
  box_case_t *k;
  int must = 0;
  stream = STREAM_ORIENTED;
  k = new_oriented("oriented directed", NULL);
  k->directed = index;

  switch (index) {
    case 0:
      k->name = "45 degree R, d (1, 1, 0), thin slabs far along the ray";
      set_rot(k, ROT_45);
      set_vec(k->origin, fp_bits(3.0f), fp_bits(3.0f), fp_bits(0.5f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(1.0f), 0);
      thin_slabs(k);
      must = 0x1F;
      break;
    case 1:
      // d'y is 2^-23 after rounding and 0 in exact arithmetic.
      k->name = "rotated slope 0 exactly, 2^-23 after rounding";
      set_rot(k, slope_row);
      set_vec(k->origin, fp_bits(1.0f), fp_bits(1.0f), fp_bits(2.0f));
      set_vec(k->dir, 0x3F800002u, fp_bits(1.0f), 0x40000001u);
      thin_slabs(k);
      must = 0x1F;
      break;
    case 2:
    case 3: {
      // o' = (57925 2^-13, 0, 2), on plane q 64 of every axis
      k->name = index == 2 ? "origin on rotated planes, ray along the y' planes"
                           : "origin on rotated planes, oblique ray";
      set_rot(k, ROT_45);
      set_vec(k->origin, fp_bits(5.0f), fp_bits(5.0f), fp_bits(2.0f));
      if (index == 2) {
        set_vec(k->dir, fp_bits(1.0f), fp_bits(1.0f), fp_bits(1.0f));
      } else {
        set_vec(k->dir, fp_bits(1.0f), fp_bits(-1.0f), fp_bits(0.5f));
      }
      set_grid(k, 0, fp_bits(-7611.0f * 0x1.0p-13f), -3);
      set_grid(k, 1, fp_bits(-8.0f), -3);
      set_grid(k, 2, fp_bits(-6.0f), -3);
      set_q(k, 0, 64, 64, 64, 128, 128, 128);
      set_q(k, 1, 0, 0, 0, 64, 64, 64);
      set_q(k, 2, 64, 64, 64, 64, 64, 64);
      set_q(k, 3, 0, 64, 64, 64, 128, 128);
      set_q(k, 4, 0, 65, 0, 128, 128, 128);
      set_q(k, 5, 0, 0, 0, 128, 63, 128);
      set_q(k, 6, 65, 0, 65, 128, 128, 128);
      set_q(k, 7, 0, 0, 0, 128, 128, 63);
      must = 0x0F;
      break;
    }
    case 4: {
      aim_t plan;
      k->name = "far origin, boxes 2^-10 wide";
      random_rotation(k->rot, 1.0);
      set_vec(k->origin, to_fp(1.2e6), to_fp(-7.5e5), to_fp(3.3e5));
      set_vec(k->dir, to_fp(0.3), to_fp(0.5), to_fp(-0.81));
      for (int c = 0; c < LANES; c++) plan_child(&plan, c, 100, 0x1.0p-11, 0, 0);
      plan.shift[1] = 0x1.0p-9;
      plan.axis[2] = 1;
      plan.shift[2] = 0x1.0p-6;
      plan.axis[3] = 2;
      plan.shift[3] = 0.1;
      plan.t[4] = 100.02;
      plan.t[5] = 99.98;
      plan.axis[6] = 2;
      plan.shift[6] = -0x1.0p-9;
      plan.t[7] = 100.1;
      aim(k, &plan);
      set_q(k, 7, 0, 0, 0, 255, 255, 255);
      must = 0x81;
      break;
    }
    case 5:
      k->name = "zero R, t_best +inf, no exit on any axis";
      set_rot(k, zero);
      set_vec(k->origin, fp_bits(1.0f), fp_bits(1.0f), fp_bits(1.0f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(2.0f), fp_bits(3.0f));
      cubes(k, 0, 32);
      for (int a = 0; a < AXES; a++) set_grid(k, a, fp_bits(-1.0f), -4);
      diagonal(k, 0);
      set_q(k, 0, 0, 0, 0, 16, 16, 16);
      set_q(k, 1, 16, 16, 16, 16, 16, 16);
      set_q(k, 2, 17, 0, 0, 32, 32, 32);
      must = 0x03;
      break;
    case 6:
      k->name = "zero R, origin -0, t_best 10";
      set_rot(k, zero);
      set_vec(k->origin, FP_NEG_ZERO, FP_NEG_ZERO, FP_NEG_ZERO);
      set_vec(k->dir, fp_bits(1.0f), fp_bits(-1.0f), fp_bits(2.0f));
      set_grid(k, 0, 0, -4);
      set_grid(k, 1, FP_NEG_ZERO, -4);
      set_grid(k, 2, fp_bits(-1.0f), -4);
      for (int c = 0; c < LANES; c++) set_q(k, c, 0, 0, 16, 2 * c, 2 * c, 16 + 2 * c);
      set_q(k, 7, 1, 0, 0, 4, 4, 15);
      k->t_best = fp_bits(10.0f);
      must = 0x7F;
      break;
    case 7:
    case 8:
      k->name = index == 7 ? "singular R of rank 2" : "singular R of rank 1";
      set_rot(k, index == 7 ? rank2 : rank1);
      set_vec(k->origin, fp_bits(0.25f), fp_bits(-1.5f), fp_bits(2.0f));
      set_vec(k->dir, fp_bits(0.5f), fp_bits(0.75f), fp_bits(-0.25f));
      aim_spread(k, 0.01);
      must = 0x0F;
      break;
    case 9:
    case 10:
      // R bytes present, flag clear: exactly the axis-aligned test
      k->name = index == 9 ? "flag clear, 45 degree R" : "flag clear, R entries -2";
      k->oriented = 0;
      set_rot(k, index == 9 ? ROT_45 : extremes);
      cubes(k, 8, 24);
      set_q(k, 3, 0, 0, 0, 4, 4, 4);
      set_q(k, 5, 24, 24, 24, 30, 30, 30);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      set_vec(k->dir, fp_bits(0.01f), fp_bits(0.02f), fp_bits(1.0f));
      break;
    case 11:
      k->name = "identity R, flag set";
      set_rot(k, ROT_IDENTITY);
      cubes(k, 8, 24);
      set_q(k, 3, 0, 0, 0, 4, 4, 4);
      set_q(k, 5, 24, 24, 24, 30, 30, 30);
      set_vec(k->origin, fp_bits(0.75f), fp_bits(0.75f), fp_bits(-1.0f));
      set_vec(k->dir, fp_bits(0.01f), fp_bits(0.02f), fp_bits(1.0f));
      must = 0xD7;
      break;
    case 12:
      k->name = "R entries -2 (0x8000) and 2 - 2^-14 (0x7FFF)";
      set_rot(k, extremes);
      set_vec(k->origin, fp_bits(-3.0f), fp_bits(1.25f), fp_bits(0.5f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(-0.5f), fp_bits(0.125f));
      aim_spread(k, 0.05);
      must = 0x0F;
      break;
    case 13: {
      // y: d' = Ed, so sU = -0 and the upper plane is an entry. z: d' = -Ed,
      // so sL = +0 and the lower plane is an entry. Row x is zero, so no axis
      // has an exit, and with t_best +inf child 4 below the ray on y and
      // child 5 above it on z are entered at +inf.
      static const int no_x[9] = {0, 0, 0, 0, 16384, 0, 0, 0, 16384};
      aim_t plan;
      k->name = "slopes equal to +Ed and -Ed";
      set_rot(k, no_x);
      set_vec(k->origin, fp_bits(0.5f), fp_bits(0.25f), fp_bits(0.25f));
      set_vec(k->dir, fp_bits(1.0f), fp_bits(0x1.0p-18f), fp_bits(-0x1.0p-18f));
      for (int c = 0; c < LANES; c++) plan_child(&plan, c, 0.5 + 0.75 * c, 0.001, 0, 0);
      plan.axis[4] = 1;
      plan.shift[4] = -0.004;
      plan.axis[5] = 2;
      plan.shift[5] = 0.008;
      plan.axis[6] = 1;
      plan.shift[6] = 0.008;
      plan.axis[7] = 2;
      plan.shift[7] = -0.004;
      aim(k, &plan);
      must = 0xFF;
      break;
    }
    case 14:
      // y: o' = Eo, so oU = -0. z: o' = -Eo, so oL = +0.
      k->name = "origin offsets equal to +Eo and -Eo";
      set_rot(k, ROT_IDENTITY);
      set_vec(k->origin, fp_bits(1.0f), fp_bits(0x1.0p-18f), fp_bits(-0x1.0p-18f));
      set_vec(k->dir, fp_bits(1.0f), 0, FP_NEG_ZERO);
      set_grid(k, 0, 0, -2);
      set_grid(k, 1, FP_NEG_ZERO, -20);
      set_grid(k, 2, 0, -20);
      for (int c = 0; c < LANES; c++) set_q(k, c, 8 + c, 0, 0, 12 + c, c & 1, c >> 1);
      set_q(k, 7, 8, 0, 0, 12, 0, 0);
      must = 0xFF;
      break;
    case 15:
    case 16:
      k->name = index == 15 ? "zero slopes -0, direction all negative"
                            : "zero slopes +0, direction all positive";
      set_rot(k, first_row);
      set_vec(k->origin, fp_bits(-2.0f), fp_bits(0.5f), fp_bits(-0.5f));
      if (index == 15) {
        set_vec(k->dir, fp_bits(-1.0f), fp_bits(-0.5f), fp_bits(-0.25f));
      } else {
        set_vec(k->dir, fp_bits(1.0f), fp_bits(0.5f), fp_bits(0.25f));
      }
      set_grid(k, 0, fp_bits(-8.0f), -4);
      set_grid(k, 1, fp_bits(-1.0f), -4);
      set_grid(k, 2, fp_bits(-1.0f), -4);
      for (int c = 0; c < LANES; c++) set_q(k, c, 16 * c, 0, 0, 16 * c + 8, 32, 32);
      set_q(k, 6, 0, 17, 0, 255, 32, 32);
      set_q(k, 7, 0, 16, 16, 255, 16, 16);
      must = 0x80;
      break;
    case 17:
    case 18:
      // Ed and Eo are +0, so sL = +0 and sU = -0 on every axis.
      k->name = index == 17 ? "zero direction and origin, t_best 100"
                            : "zero direction and origin, t_best +inf";
      random_rotation(k->rot, 1.0);
      set_vec(k->origin, 0, FP_NEG_ZERO, 0);
      set_vec(k->dir, FP_NEG_ZERO, FP_NEG_ZERO, 0);
      set_grid(k, 0, fp_bits(-1.0f), -4);
      set_grid(k, 1, fp_bits(-1.0f), -4);
      set_grid(k, 2, FP_NEG_ZERO, -4);
      for (int c = 0; c < LANES; c++) set_q(k, c, 2 * c, 2 * c, 0, 16 + 2 * c, 16 + 2 * c, 4);
      set_q(k, 7, 17, 0, 0, 20, 16, 4);
      if (index == 17) k->t_best = fp_bits(100.0f);
      must = 0x01;
      break;
    case 19:
      k->name = "subnormal ray components";
      random_rotation(k->rot, 1.0);
      set_vec(k->origin, 0x00000001u, to_fp(-1e-40), to_fp(3e-39));
      set_vec(k->dir, 0x00400000u, to_fp(-1e-38), 0x80000003u);
      aim_spread(k, 1e-39);
      break;
    case 20:
      k->name = "huge ray components, R entries 2 - 2^-14 and -2";
      set_rot(k, huge_rot);
      set_vec(k->origin, to_fp(3e38), to_fp(3e38), to_fp(-1e38));
      set_vec(k->dir, to_fp(1e38), to_fp(1e37), to_fp(-1e37));
      aim_spread(k, 1e37);
      must = 0x0F;
      break;
    default:
      k->name = "signed permutation R";
      set_rot(k, permutation);
      set_vec(k->origin, fp_bits(0.5f), fp_bits(-2.0f), fp_bits(1.5f));
      set_vec(k->dir, fp_bits(-1.0f), fp_bits(0.25f), fp_bits(2.0f));
      aim_spread(k, 0.125);
      must = 0x0F;
      break;
  }
  oriented_names[index] = k->name;
  oriented_must[index] = must;
  return finish_case(k);
}

static int check_must_enter(const box_case_t *k) {
  for (int c = 0; c < LANES; c++) {
    if (((oriented_must[k->directed] >> c) & 1) && !k->entered[c]) return 0;
  }
  return 1;
}

// RANDOM ORIENTED CASES
static void signed_permutation(box_case_t *k);

static void random_rot(box_case_t *k) {
  switch (below(16)) {
    case 0:
    case 1:
    case 2:
    case 3:
    case 4:
    case 5:
    case 6: random_rotation(k->rot, 1.0); break;
    case 7: random_rotation(k->rot, 0.3 + 1.69 * unit()); break;
    case 8:
      for (int i = 0; i < 9; i++) k->rot[i] = (int)(int16_t)rng32();
      break;
    case 9: {
      // rank 2: one row the sum or difference of the others, halved to fit
      random_rotation(k->rot, 0.5 + 0.49 * unit());
      int row = (int)below(3), sign = below(2) ? 1 : -1;
      for (int j = 0; j < AXES; j++) {
        int first = k->rot[3 * ((row + 1) % 3) + j], second = k->rot[3 * ((row + 2) % 3) + j];
        k->rot[3 * row + j] = first + sign * second;
      }
      break;
    }
    case 10: {
      int base[AXES], scale[AXES];
      for (int j = 0; j < AXES; j++) base[j] = (int)below(16385) - 8192;
      for (int a = 0; a < AXES; a++) scale[a] = (int)below(5) - 2;
      for (int a = 0; a < AXES; a++) {
        for (int j = 0; j < AXES; j++) k->rot[3 * a + j] = scale[a] * base[j] / 2;
      }
      break;
    }
    case 11: memset(k->rot, 0, sizeof k->rot); break;
    case 12: set_rot(k, ROT_IDENTITY); break;
    case 13: signed_permutation(k); break;
    case 14: {
      static const int values[] = {-32768, 32767, 0, 1, -1, 16384, -16384, 11585, -11585};
      for (int i = 0; i < 9; i++) k->rot[i] = values[below(sizeof values / sizeof values[0])];
      break;
    }
    default:
      random_rotation(k->rot, 1.0);
      k->rot[below(9)] = below(2) ? -32768 : 32767;
      break;
  }
}

static uint32_t random_component(double scale) {
  switch (below(24)) {
    case 0: return 0;
    case 1: return FP_NEG_ZERO;
    case 2: return (rng32() & 0x80000000u) | (1u + below(0x7FFFFF));
    case 3: return to_fp(symmetric() * 3e38);
    default: return to_fp(symmetric() * scale);
  }
}

// Row a = (r, r, -r) with d2 = d0 + d1 exactly: the slope is 0 in exact
// arithmetic, and the rounded products often leave a residue.
static void cancelling_row(box_case_t *k) {
  int a = (int)below(AXES), r;
  float d0 = (float)(symmetric() * 4), d1;
  do {
    d1 = (float)(d0 * (0.5 + unit()));
  } while ((double)d0 + (double)d1 != (double)(d0 + d1));
  do {
    r = (int)(int16_t)rng32();
  } while (r == 0 || r == -32768);
  k->rot[3 * a] = r;
  k->rot[3 * a + 1] = r;
  k->rot[3 * a + 2] = -r;
  set_vec(k->dir, fp_bits(d0), fp_bits(d1), fp_bits(d0 + d1));
}

// A unit row picks one component, which is set to plus or minus its bound,
// so a directed sum cancels to a zero.
static void pin_to_bound(box_case_t *k) {
  int a = (int)below(AXES), j = (int)below(AXES), origin = below(2);
  uint32_t *v = origin ? k->origin : k->dir;
  int e = -1000;
  for (int i = 0; i < AXES; i++) {
    if (i == j || fp_is_zero(v[i]) || !fp_finite(v[i])) continue;
    if (fp_exponent(v[i]) > e) e = fp_exponent(v[i]);
  }
  if (e < -100 || e > 127) {
    v[(j + 1) % AXES] = fp_bits(1.0f);
    e = 0;
  }
  for (int i = 0; i < AXES; i++) k->rot[3 * a + i] = i == j ? (below(2) ? 16384 : -16384) : 0;
  v[j] = fp_bits(ldexpf(below(2) ? 1.0f : -1.0f, e - 18));
}

static void signed_permutation(box_case_t *k) {
  int first = (int)below(3), second = (first + 1 + (int)below(2)) % 3;
  int column[AXES] = {first, second, 3 - first - second};
  memset(k->rot, 0, sizeof k->rot);
  for (int a = 0; a < AXES; a++) k->rot[3 * a + column[a]] = below(2) ? 16384 : -16384;
}

// A ray along one rotated axis with a slope far below Ed on another, so the
// directed sums of that axis round. Children sit just off the ray on that
// axis, where its entries decide t_enter, and t_best or tmin lands on a
// widened end of one of them.
static int make_near_axis(box_case_t *k) {
  int main_axis = (int)below(AXES), small_axis = (main_axis + 1 + (int)below(2)) % AXES;
  int random_q[LANES] = {0};
  double o[AXES], d[AXES], want_lo[LANES][AXES], want_hi[LANES][AXES], eo, ed;
  int target = (int)below(LANES), column;
  k->name = "random oriented, near-axis ray";
  signed_permutation(k);
  for (int a = 0; a < AXES; a++) k->origin[a] = to_fp(symmetric() * random_scale());
  for (column = 0; k->rot[3 * small_axis + column] == 0; column++) {
  }
  for (int j = 0; j < AXES; j++) {
    double size = ldexp(1.0 + unit(), -18 - (int)below(24));
    k->dir[j] = to_fp((below(2) ? size : -size) * (j == column ? 1.0 : below(3) ? 0.0 : 1.0));
  }
  for (int j = 0; j < AXES; j++) {
    if (k->rot[3 * main_axis + j] != 0) k->dir[j] = to_fp((below(2) ? 1 : -1) * (0.5 + unit()));
  }
  rotate_ray(k);
  rotate64(k, o, d);
  eo = xf_double(k->bound_o);
  ed = xf_double(k->bound_d);

  for (int c = 0; c < LANES; c++) {
    double t = 0.5 + 3 * unit();
    double side = below(2) ? 1.0 : -1.0;
    double offset = side * (eo + (ed + fabs(d[small_axis])) * t * (0.9 + 0.2 * unit()));
    double width = ed * (below(2) ? 4 : 0.25);
    for (int a = 0; a < AXES; a++) {
      double span = fabs(d[a]) * 8 + eo * 64 + ldexp(fabs(o[a]), -10);
      want_lo[c][a] = o[a] - span;
      want_hi[c][a] = o[a] + span;
    }
    want_lo[c][small_axis] = o[small_axis] + offset - (side > 0 ? 0 : width);
    want_hi[c][small_axis] = o[small_axis] + offset + (side > 0 ? width : 0);
  }
  fit_boxes(k, want_lo, want_hi, random_q, o);

  for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->dir[a]);
  box_reference(k);
  if (k->tested[target]) {
    switch (below(4)) {
      case 0:
      case 1: k->t_best = xf_to_fp(k->enter_w[target]); break;
      case 2: k->t_best = next_down(xf_to_fp(k->enter_w[target])); break;
      default: k->tmin = xf_to_fp(k->exit_w[target]); break;
    }
    if (fp_is_nan(k->tmin) || !(fp_value(k->tmin) >= 0)) k->tmin = 0;
    if (fp_is_nan(k->t_best) || fp_value(k->t_best) < 0) k->t_best = FP_POS_INF;
  }
  return finish_case(k);
}

static int make_random_oriented(void) {
  box_case_t *k = new_oriented("random oriented", NULL);
  if (below(6) == 0) return make_near_axis(k);
  double scale = random_scale();
  int target = (int)below(LANES);
  aim_t plan;
  random_rot(k);

  // ray
  switch (below(8)) {
    case 0:
      // far origin with a unit direction
      for (int a = 0; a < AXES; a++) {
        k->origin[a] = to_fp(symmetric() * 2e6);
        k->dir[a] = to_fp(symmetric());
      }
      break;
    case 1:
      for (int a = 0; a < AXES; a++) {
        k->origin[a] = random_component(scale);
        k->dir[a] = random_direction();
      }
      break;
    default:
      for (int a = 0; a < AXES; a++) {
        k->origin[a] = below(10) ? to_fp(symmetric() * scale) : random_component(scale);
        k->dir[a] = below(10) ? to_fp(symmetric() * scale) : random_component(scale);
      }
      break;
  }
  if (fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2]) && below(8)) {
    k->dir[below(AXES)] = to_fp(scale);
  }
  switch (below(16)) {
    case 0: cancelling_row(k); break;
    case 1: pin_to_bound(k); break;
    default: break;
  }

  // children along the rotated ray
  {
    double o[AXES], d[AXES], reach = 0, t_scale;
    rotate64(k, o, d);
    for (int a = 0; a < AXES; a++) reach = fmax(reach, fabs(d[a]));
    t_scale = below(4) ? 1.0 : ldexp(1.0, (int)below(40) - 20);
    for (int c = 0; c < LANES; c++) {
      double t = t_scale * (below(8) ? unit() * 3 : symmetric() * 2);
      double half = reach * t_scale * (below(6) ? unit() * 0.3 : 0);
      if (half == 0 && below(2)) half = fabs(o[below(AXES)]) * ldexp(1.0, -(int)below(30));
      plan_child(&plan, c, t, half, (int)below(AXES), 0);
      switch (below(8)) {
        case 0: plan.shift[c] = half * (1 + unit()) * (below(2) ? 1 : -1); break;
        case 1: plan.shift[c] = half * 8 * symmetric(); break;
        case 2: plan.random_q[c] = c != target; break;
        default: break;
      }
    }
    aim(k, &plan);
  }
  for (int c = 1; c < LANES; c++) {
    if (below(10) == 0) {
      int from = (int)below((uint32_t)c);
      memcpy(k->qlo[c], k->qlo[from], sizeof k->qlo[c]);
      memcpy(k->qhi[c], k->qhi[from], sizeof k->qhi[c]);
    }
  }

  switch (below(8)) {
    case 0: k->valid = below(256); break;
    case 1: k->valid = 0; break;
    default: k->valid = 0xFF; break;
  }
  switch (below(4)) {
    case 0: k->tmin = to_fp(unit() * 1.5 * plan.t[target]); break;
    case 1: k->tmin = FP_NEG_ZERO; break;
    default: k->tmin = 0; break;
  }
  if (fp_is_nan(k->tmin) || !(fp_value(k->tmin) >= 0)) k->tmin = 0;
  if (below(3) == 0) k->t_best = to_fp(as_double(k->tmin) + unit() * 3 * fabs(plan.t[target]));

  // t_best or tmin on a widened interval end of the target
  if (below(5) == 0) {
    for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->dir[a]);
    box_reference(k);
    if (k->tested[target]) {
      switch (below(4)) {
        case 0: k->t_best = xf_to_fp(k->enter_w[target]); break;
        case 1: k->t_best = next_down(xf_to_fp(k->enter_w[target])); break;
        case 2: k->tmin = xf_to_fp(k->exit_w[target]); break;
        default: k->tmin = next_up(xf_to_fp(k->exit_w[target])); break;
      }
      if (fp_is_nan(k->tmin) || !(fp_value(k->tmin) >= 0)) k->tmin = 0;
      if (fp_is_nan(k->t_best) || fp_value(k->t_best) < 0) k->t_best = FP_POS_INF;
    }
  }
  if (below(48) == 0) {
    uint32_t sign = rng32() & 0x80000000u;
    k->grid[below(AXES)] = sign | (below(2) ? FP_POS_INF : FP_POS_INF | (1u + below(0x7FFFFF)));
  }
  return finish_case(k);
}

int box_make_random_oriented(void) {
  stream = STREAM_ORIENTED;
  return make_random_oriented();
}

// ORIENTED SELF-CHECK
// Exact sum of the products of one rotated row with an FP32 vector
static int exact_row(exact_t *sum, const box_case_t *k, int a, const uint32_t v[AXES]) {
  memset(sum, 0, sizeof *sum);
  for (int j = 0; j < AXES; j++) {
    exact_t term;
    uint32_t field = (v[j] >> 23) & 0xFF;
    uint64_t m = field ? (v[j] & 0x7FFFFF) | 0x800000u : v[j] & 0x7FFFFF;
    int e = field ? (int)field - 150 : -149;
    int r = k->rot[3 * a + j];
    int negative = (r < 0) != (int)(v[j] >> 31);
    if (!exact_make(&term, negative, m * (uint64_t)(r < 0 ? -r : r), e - 14)) return 0;
    *sum = exact_add(*sum, &term);
  }
  return 1;
}

// Directed sum: on the exact sum or beyond it in the rounding direction, and
// the neighbour toward the exact sum falls short of it
static int check_directed(xf_t a, xf_t b, int up) {
  xf_t sum = xf_add_directed(a, b, up);
  exact_t x, y, value, inward;
  if (!exact_from_xf(&x, a) || !exact_from_xf(&y, b)) return 1;
  x = exact_add(x, &y);
  if (exact_sign(&x) == 0) {
    int same = xf_is_zero(a) && xf_is_zero(b) && ((a ^ b) & XF_SIGN) == 0;
    int sign = same ? (int)(a >> 33) & 1 : !up;
    return sum == (sign ? XF_SIGN : 0);
  }
  if (xf_is_zero(sum) || !exact_from_xf(&value, sum)) return 0;
  if (!exact_from_xf(&inward, up ? xf_step_down(sum) : xf_step_up(sum))) return 0;
  if (up) return exact_compare(value, x) >= 0 && exact_compare(inward, x) < 0;
  return exact_compare(value, x) <= 0 && exact_compare(inward, x) > 0;
}

// |1 - c x| of two finite XF values
static int exact_defect(exact_t *defect, xf_t c, xf_t x) {
  exact_t one;
  uint64_t sig_c = (c & 0x7FFFFF) | 0x800000u, sig_x = (x & 0x7FFFFF) | 0x800000u;
  int e = (int)((c >> 23) & 0x3FF) + (int)((x >> 23) & 0x3FF) - 2 * (511 + 23);
  if (!exact_make(defect, 0, sig_c * sig_x, e) || !exact_make(&one, 1, 1, 0)) return 0;
  *defect = exact_add(*defect, &one);
  if (exact_sign(defect) < 0) exact_negate(defect);
  return 1;
}

// Reciprocal: no neighbour is nearer to 1/x, and a tie goes to the even one
static int check_rcpx(xf_t x) {
  xf_t r = xf_rcpx(x), neighbours[2];
  exact_t own, other;
  if (xf_is_zero(r) || xf_is_inf(r) || xf_is_nan(r)) return 0;
  if (((r ^ x) & XF_SIGN) != 0) return 0;
  if (!exact_defect(&own, r & ~XF_SIGN, x & ~XF_SIGN)) return 0;
  neighbours[0] = xf_step_up(r & ~XF_SIGN);
  neighbours[1] = xf_step_down(r & ~XF_SIGN);
  for (int i = 0; i < 2; i++) {
    int order;
    if (xf_is_zero(neighbours[i]) || xf_is_inf(neighbours[i])) continue;
    if (!exact_defect(&other, neighbours[i], x & ~XF_SIGN)) return 0;
    order = exact_compare(own, other);
    if (order > 0 || (order == 0 && (r & 1))) return 0;
  }
  return 1;
}

static xf_t random_xf(int low, int high) {
  int e = low + (int)below((uint32_t)(high - low + 1));
  xf_t v = ((xf_t)(e + 511) << 23) | (rng32() & 0x7FFFFF);
  if (below(4) == 0) v &= ~(((xf_t)1 << below(24)) - 1);
  return below(2) ? v | XF_SIGN : v;
}

static void oriented_violation(const char *what, long *violations) {
  (*violations)++;
  if (*violations <= 10) printf("SELF-CHECK oriented: %s\n", what);
}

static long oriented_self_check(int nodes) {
  long violations = 0, rcp_checked = 0, sums_checked = 0, aligned_checked = 0;
  long float64_checked = 0, float64_entered = 0;

  // worked examples
  {
    box_case_t probe;
    struct {
      xf_t got, expected;
      const char *what;
    } examples[] = {
        {(xf_t)fp_exponent(0x00000001u), (xf_t)-149, "exponent of 2^-149"},
        {(xf_t)fp_exponent(0x00400000u), (xf_t)-127, "exponent of 2^-127"},
        {(xf_t)fp_exponent(0x00800000u), (xf_t)-126, "exponent of 2^-126"},
        {(xf_t)fp_exponent(0xBF800000u), 0, "exponent of -1"},
        {(xf_t)fp_exponent(0x7F7FFFFFu), 127, "exponent of FLT_MAX"},
        {xf_from_rot(-32768), xf_from_fp(fp_bits(-2.0f)), "entry 0x8000"},
        {xf_from_rot(32767), xf_from_fp(fp_bits(2.0f - 0x1.0p-14f)), "entry 0x7FFF"},
        {xf_from_rot(0), 0, "entry 0"},
        {xf_rcpx(xf_from_fp(fp_bits(3.0f))), xf_from_fp(0x3EAAAAABu), "1/3"},
        {xf_rcpx(XF_SIGN), XF_NEG_INF, "1/-0"},
        {xf_rcpx(XF_NEG_INF), XF_SIGN, "1/-inf"},
        {xf_rcpx(XF_QNAN | 1), XF_QNAN, "1/NaN"},
        {xf_add_directed(xf_pow2(-18), XF_SIGN | xf_pow2(-18), 1), 0, "Eo - Eo up"},
        {xf_add_directed(xf_pow2(-18), XF_SIGN | xf_pow2(-18), 0), XF_SIGN, "Eo - Eo down"},
        {xf_add_directed(0, XF_SIGN, 1), 0, "+0 + -0 up"},
        {xf_add_directed(0, XF_SIGN, 0), XF_SIGN, "+0 + -0 down"},
        {xf_add_directed(XF_SIGN, XF_SIGN, 1), XF_SIGN, "-0 + -0 up"},
        {xf_add_directed(0, 0, 0), 0, "+0 + +0 down"},
        {xf_add_directed(xf_pow2(0), xf_pow2(-30), 1), xf_pow2(0) + 1, "1 + 2^-30 up"},
        {xf_add_directed(xf_pow2(0), xf_pow2(-30), 0), xf_pow2(0), "1 + 2^-30 down"},
        {xf_add_directed(xf_pow2(0), XF_SIGN | xf_pow2(-30), 0), xf_pow2(0) - 1, "1 - 2^-30 down"},
        {xf_add_directed(XF_SIGN | xf_pow2(0), XF_SIGN | xf_pow2(-30), 0),
         XF_SIGN | (xf_pow2(0) + 1), "-1 - 2^-30 down"},
    };
    for (unsigned i = 0; i < sizeof examples / sizeof examples[0]; i++) {
      if (examples[i].got == examples[i].expected) continue;
      violations++;
      printf("SELF-CHECK oriented example %s: %09llx, expected %09llx\n", examples[i].what,
             (unsigned long long)examples[i].got, (unsigned long long)examples[i].expected);
    }

    // the 45 degree and rounded-slope rows, worked by hand
    memset(&probe, 0, sizeof probe);
    probe.oriented = 1;
    set_rot(&probe, ROT_45);
    set_vec(probe.origin, fp_bits(3.0f), fp_bits(3.0f), fp_bits(0.5f));
    set_vec(probe.dir, fp_bits(1.0f), fp_bits(1.0f), 0);
    rotate_ray(&probe);
    if (probe.rot_d[0] != xf_from_fp(fp_bits(11585.0f * 0x1.0p-13f)) || probe.rot_d[1] != 0 ||
        probe.rot_o[1] != 0 || probe.bound_o != xf_pow2(-17) || probe.bound_d != xf_pow2(-18) ||
        probe.s_lower[1] != xf_pow2(-18) || probe.s_upper[1] != (XF_SIGN | xf_pow2(-18)) ||
        probe.r_lower[1] != xf_pow2(18) || probe.rot_d[2] != 0) {
      oriented_violation("45 degree rotation differs from the worked values", &violations);
    }
    set_vec(probe.origin, fp_bits(1.0f), fp_bits(1.0f), fp_bits(2.0f));
    set_vec(probe.dir, 0x3F800002u, fp_bits(1.0f), 0x40000001u);
    {
      static const int slope_row[9] = {16384, 0, 0, 11585, 11585, -11585, 0, 0, 0};
      set_rot(&probe, slope_row);
    }
    rotate_ray(&probe);
    if (probe.rot_d[1] != xf_pow2(-23) || probe.rot_o[1] != 0 || probe.bound_d != xf_pow2(-17)) {
      oriented_violation("rounded slope differs from 2^-23", &violations);
    }
  }

  stream = STREAM_SELF;

  // reciprocal against the FP32 reciprocal and against the exact quotient
  for (int i = 0; i < 20 * nodes; i++) {
    uint32_t a = rng32();
    if (!fp_finite(a) || fp_is_zero(a)) continue;
    rcp_checked++;
    if (xf_rcpx(xf_from_fp(a)) != xf_rcp(a)) {
      char text[80];
      snprintf(text, sizeof text, "rcpx of %08x differs from the FP32 reciprocal", a);
      oriented_violation(text, &violations);
    }
  }
  for (int i = 0; i < 5 * nodes; i++) {
    xf_t x = random_xf(-500, 500);
    rcp_checked++;
    if (!check_rcpx(x)) {
      char text[80];
      snprintf(text, sizeof text, "rcpx of %09llx is not the nearest", (unsigned long long)x);
      oriented_violation(text, &violations);
    }
  }

  // directed sums: far apart, close together, cancelling, and zeros
  for (int i = 0; i < 10 * nodes; i++) {
    xf_t a = random_xf(-170, 160), b;
    int e_a = (int)((a >> 23) & 0x3FF) - 511;
    switch (below(5)) {
      case 0: b = random_xf(-170, 160); break;
      case 1: b = a ^ XF_SIGN; break;
      case 2: b = below(2) ? 0 : XF_SIGN; break;
      default: {
        int low = e_a - 30 < -170 ? -170 : e_a - 30;
        b = random_xf(low, e_a + 1 > 160 ? 160 : e_a + 1);
        break;
      }
    }
    if (below(16) == 0) a = below(2) ? 0 : XF_SIGN;
    for (int up = 0; up < 2; up++) {
      sums_checked++;
      if (!check_directed(a, b, up)) {
        char text[100];
        snprintf(text, sizeof text, "%09llx + %09llx rounded %s", (unsigned long long)a,
                 (unsigned long long)b, up ? "up" : "down");
        oriented_violation(text, &violations);
      }
    }
  }

  // the oriented slab with the operands of an axis-aligned node is the axis-aligned test
  for (int i = 0; i < nodes / 4; i++) {
    int id = (i & 1) ? make_random_wide() : make_random_fp32();
    box_case_t *k = &ring[id % RING];
    xf_t o[AXES];
    for (int a = 0; a < AXES; a++) o[a] = xf_from_fp(k->origin[a]);
    for (int c = 0; c < LANES; c++) {
      xf_t t_enter, t_exit, enter_w, exit_w;
      if (!k->tested[c]) continue;
      aligned_checked++;
      slab_xf(k, c, o, o, k->rcp, k->rcp, &t_enter, &t_exit);
      enter_w = xf_mul(t_enter, xf_lt(0, t_enter) ? WIDEN_DOWN : WIDEN_UP);
      exit_w = xf_mul(t_exit, xf_lt(0, t_exit) ? WIDEN_UP : WIDEN_DOWN);
      if (enter_w != k->enter_w[c] || exit_w != k->exit_w[c]) {
        char text[100];
        snprintf(text, sizeof text, "case %d child %d: aligned operands change the interval", id,
                 c);
        oriented_violation(text, &violations);
      }
    }
  }

  // float64 slab test of the rotated ray against the reference
  stream = STREAM_SELF;
  for (int i = 0; i < nodes / 2; i++) {
    int id = make_random_oriented();
    const box_case_t *k = &ring[id % RING];
    for (int c = 0; c < LANES; c++) {
      for (int exact = 0; exact < 2; exact++) {
        if (!k->tested[c]) continue;
        float64_checked++;
        if (!slab64_oriented(k, c, exact)) continue;
        float64_entered++;
        if (k->entered[c]) continue;
        {
          char text[120];
          snprintf(text, sizeof text, "case %d child %d entered by float64 (%s planes), rejected",
                   id, c, exact ? "exact" : "dequantized");
          oriented_violation(text, &violations);
        }
      }
    }
  }

  printf("oriented self-check: %ld reciprocals, %ld directed sums, %ld aligned intervals, %ld "
         "float64 tests (%ld entered), %ld violations\n",
         rcp_checked, sums_checked, aligned_checked, float64_checked, float64_entered, violations);
  return violations;
}

// SELF-CHECK
// A plane rounded down must lie on or below the exact sum with its upper
// neighbour above it, and the converse for a plane rounded up.
static int check_rounded(uint32_t grid, int exponent, unsigned q, xf_t plane, int up) {
  exact_t sum, term, value, inward;
  planes_checked++;
  if (!exact_from_fp(&sum, grid) || !exact_make(&term, 0, q, exponent)) return 0;
  if (!exact_from_xf(&value, plane)) return 0;
  if (q == 0) {
    return (int)((plane >> 33) & 1) == (int)(grid >> 31) && exact_compare(value, sum) == 0;
  }

  sum = exact_add(sum, &term);
  if (exact_sign(&sum) == 0) return plane == 0;
  if (xf_is_zero(plane)) return 0;
  if (!exact_from_xf(&inward, up ? xf_step_down(plane) : xf_step_up(plane))) return 0;
  if (up) return exact_compare(value, sum) >= 0 && exact_compare(inward, sum) < 0;
  return exact_compare(value, sum) <= 0 && exact_compare(inward, sum) > 0;
}

static int report_rounding(uint32_t grid, int exponent, unsigned q, xf_t plane, int up) {
  if (check_rounded(grid, exponent, q, plane, up)) return 1;
  self_violations++;
  if (self_violations <= 10) {
    printf("SELF-CHECK plane: origin %08x e %d q %u rounded %s gives %09llx\n", grid, exponent, q,
           up ? "up" : "down", (unsigned long long)plane);
  }
  return 0;
}

static int check_both(uint32_t grid, int exponent, unsigned q) {
  int good = report_rounding(grid, exponent, q, xf_dequant(grid, exponent, q, 0), 0);
  return report_rounding(grid, exponent, q, xf_dequant(grid, exponent, q, 1), 1) && good;
}

static int check_case_planes(const box_case_t *k) {
  int good = 1;
  for (int c = 0; c < LANES; c++) {
    if (!k->tested[c]) continue;
    for (int a = 0; a < AXES; a++) {
      good &= report_rounding(k->grid[a], k->exponent[a], k->qlo[c][a], k->plane_lo[c][a], 0);
      good &= report_rounding(k->grid[a], k->exponent[a], k->qhi[c][a], k->plane_hi[c][a], 1);
    }
  }
  return good;
}

// Returns the violations found: planes that miss their exact value or are
// not the tightest, and children that the float64 slab test enters but the
// reference rejects.
int box_self_check(int nodes) {
  static const uint32_t origins[] = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x00000003u, 0x007FFFFFu,
      0x807FFFFFu, 0x00800000u, 0x80800001u, 0x3F800000u, 0xBF800000u, 0x3FFFFFFFu,
      0xBFFFFFFFu, 0xC0000001u, 0x4E800000u, 0xCE800001u, 0x7F7FFFFFu, 0xFF7FFFFFu,
      0x0C000000u, 0x8C7FFFFFu};
  static const unsigned steps[] = {1, 2, 3, 5, 17, 127, 128, 129, 254, 255};
  long before = self_violations;
  long planes_before = planes_checked;
  long entered = 0, fp32_nodes = 0, wide_nodes = 0;
  stream = STREAM_SELF;

  // worked examples: -1 + 2^-30 and 2^30 + q 2^-10
  {
    static const struct {
      uint32_t origin;
      int exponent;
      unsigned q;
      int up;
      xf_t plane;
    } examples[] = {
        {0xBF800000u, -30, 1, 0, XF_SIGN | (xf_t)511 << 23},
        {0xBF800000u, -30, 1, 1, XF_SIGN | (xf_t)510 << 23 | 0x7FFFFF},
        {0x4E800000u, -10, 5, 0, (xf_t)541 << 23},
        {0x4E800000u, -10, 4, 1, (xf_t)541 << 23 | 1},
    };
    for (unsigned i = 0; i < sizeof examples / sizeof examples[0]; i++) {
      xf_t plane =
          xf_dequant(examples[i].origin, examples[i].exponent, examples[i].q, examples[i].up);
      if (plane == examples[i].plane) continue;
      self_violations++;
      printf("SELF-CHECK example %u: %09llx, expected %09llx\n", i, (unsigned long long)plane,
             (unsigned long long)examples[i].plane);
    }
  }

  // chosen origins at every exponent
  for (unsigned i = 0; i < sizeof origins / sizeof origins[0]; i++) {
    for (int e = -128; e <= 127; e++) {
      for (unsigned s = 0; s < sizeof steps / sizeof steps[0]; s++) {
        check_both(origins[i], e, steps[s]);
      }
      check_both(origins[i], e, 0);
    }
  }

  // origins that cancel q 2^e exactly
  for (int e = -128; e <= 120; e++) {
    for (unsigned q = 1; q < 256; q++) {
      uint32_t origin = to_fp(-ldexp((double)q, e));
      if (as_double(origin) == -ldexp((double)q, e)) check_both(origin, e, q);
    }
  }

  // any finite origin
  for (int i = 0; i < 20 * nodes; i++) {
    uint32_t origin = rng32();
    if (!fp_finite(origin)) continue;
    check_both(origin, (int)below(256) - 128, below(256));
  }

  // float64 slab test against the reference
  for (int i = 0; i < nodes; i++) {
    int id = (i & 3) == 3 ? make_random_fp32() : make_random_wide();
    const box_case_t *k = &ring[id % RING];
    if (k->wide) {
      wide_nodes++;
    } else {
      fp32_nodes++;
    }
    for (int c = 0; c < LANES; c++) {
      if (!slab64_enters(k, c)) continue;
      entered++;
      if (k->entered[c]) continue;
      self_violations++;
      if (self_violations <= 10) {
        printf("SELF-CHECK float64: case %d (%s) child %d entered by float64, rejected by the "
               "reference\n",
               id, k->name, c);
      }
    }
  }

  printf("reference self-check: %ld planes, %ld wide and %ld FP32 nodes, float64 entered %ld "
         "children, %ld violations\n",
         planes_checked - planes_before, wide_nodes, fp32_nodes, entered, self_violations - before);
  self_violations += oriented_self_check(nodes);
  return (int)(self_violations - before);
}

// ACCESSORS
static const box_case_t *at(int id) { return &ring[id % RING]; }

int box_is_wide(int id) { return at(id)->wide; }
uint32_t box_line_word(int id, int word) {
  const uint8_t *bytes = at(id)->line + 4 * word;
  return bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 | (uint32_t)bytes[3] << 24;
}
uint32_t box_lo(int id, int c, int a) { return at(id)->lo[c][a]; }
uint32_t box_hi(int id, int c, int a) { return at(id)->hi[c][a]; }
uint32_t box_child(int id, int c) { return at(id)->child[c]; }
uint32_t box_grid(int id, int a) { return at(id)->grid[a]; }
int box_exponent(int id, int a) { return at(id)->exponent[a]; }
uint32_t box_valid(int id) { return at(id)->valid; }
uint32_t box_q(int id, int plane, int c) {
  return plane < 3 ? at(id)->qlo[c][plane] : at(id)->qhi[c][plane - 3];
}
uint32_t box_origin(int id, int a) { return at(id)->origin[a]; }
uint64_t box_rcp(int id, int a) { return at(id)->rcp[a]; }
uint32_t box_tmin(int id) { return at(id)->tmin; }
uint32_t box_t_best(int id) { return at(id)->t_best; }
uint32_t box_slot(int id) { return at(id)->slot; }
uint32_t box_dir(int id, int a) { return at(id)->dir[a]; }
int box_rot(int id, int i) { return at(id)->rot[i]; }
int box_oriented(int id) { return at(id)->oriented; }

// 0 FP32 node, 1 wide node with the flag clear, 2 oriented node
int box_kind(int id) { return at(id)->wide + at(id)->oriented; }

// Line bits that the node leaves reserved, filled with noise by the testbench
uint32_t box_reserved_mask(int id, int word) {
  if (!at(id)->wide) return word >= 28 ? 0xFFFFFFFFu : 0;
  if (word == 28) return 0xFFFE0000u;  // byte 114 bits 7:1 and byte 115
  return word > 28 ? 0xFFFFFFFFu : 0;
}

// CATEGORIES
// Occurrences among the cases checked against the pipeline
enum {
  CAT_FP32,
  CAT_EXPONENT_MIN,
  CAT_EXPONENT_MAX,
  CAT_ON_PLANE_POS_ZERO,
  CAT_ON_PLANE_NEG_ZERO,
  CAT_ROUNDING_MOVES,
  CAT_CARRY,
  CAT_CANCELLATION,
  CAT_Q_ZERO_POS_ZERO,
  CAT_Q_ZERO_NEG_ZERO,
  CAT_TIE,
  CAT_TIE_EIGHT,
  CAT_VALID_NONE,
  CAT_VALID_ALL,
  CAT_VALID_SOME,
  CAT_GRID_NAN,
  CAT_GRID_INF,
  CAT_INVERTED_ENTERED,
  CAT_INVERTED_REJECTED,
  CAT_T_BEST_AT_ENTRY,
  CAT_TMIN_AT_EXIT,
  CATEGORIES
};

static const char *const category_names[CATEGORIES] = {
    "FP32 nodes",
    "exponent -128",
    "exponent 127",
    "plane on the origin, dir +0",
    "plane on the origin, dir -0",
    "rounding moves a plane off round to nearest",
    "rounding carries into the exponent",
    "exact cancellation",
    "q 0 on grid origin +0",
    "q 0 on grid origin -0",
    "tie in the order",
    "tie on all eight children",
    "valid mask 0",
    "valid mask 0xFF",
    "valid mask other",
    "NaN grid origin",
    "infinite grid origin",
    "child with qlo above qhi entered",
    "child with qlo above qhi rejected",
    "t_best on a widened entry",
    "tmin on a widened exit",
};

static long categories[CATEGORIES];
static long counts[3][LANES + 1];

// q 2^e in XF, exact
static xf_t xf_scaled(unsigned q, int e) {
  int msb = 31 - __builtin_clz(q);
  return ((xf_t)(e + msb + 511) << 23) | (((xf_t)q << (23 - msb)) & 0x7FFFFF);
}

static void classify(const box_case_t *k) {
  int hit[CATEGORIES] = {0};
  int ties = 0, eight = k->count == LANES;

  counts[k->wide + k->oriented][k->count]++;
  if (!k->wide) {
    categories[CAT_FP32]++;
    return;
  }

  hit[k->valid == 0 ? CAT_VALID_NONE : k->valid == 0xFF ? CAT_VALID_ALL : CAT_VALID_SOME] = 1;
  for (int a = 0; a < AXES; a++) {
    if (fp_is_nan(k->grid[a])) hit[CAT_GRID_NAN] = 1;
    if (fp_is_inf(k->grid[a])) hit[CAT_GRID_INF] = 1;
  }

  for (int c = 0; c < LANES; c++) {
    int inverted = 0;
    if (!k->tested[c]) continue;
    for (int a = 0; a < AXES; a++) {
      uint32_t grid = k->grid[a];
      int e = k->exponent[a];
      xf_t origin = xf_from_fp(k->origin[a]);
      for (int side = 0; side < 2; side++) {
        unsigned q = side ? k->qhi[c][a] : k->qlo[c][a];
        xf_t plane = side ? k->plane_hi[c][a] : k->plane_lo[c][a];
        exact_t sum, term, value;
        if (e == -128) hit[CAT_EXPONENT_MIN] = 1;
        if (e == 127) hit[CAT_EXPONENT_MAX] = 1;
        if (xf_eq(plane, origin) && k->dir[a] == 0) hit[CAT_ON_PLANE_POS_ZERO] = 1;
        if (xf_eq(plane, origin) && k->dir[a] == FP_NEG_ZERO) hit[CAT_ON_PLANE_NEG_ZERO] = 1;
        if (q == 0) {
          if (grid == 0) hit[CAT_Q_ZERO_POS_ZERO] = 1;
          if (grid == FP_NEG_ZERO) hit[CAT_Q_ZERO_NEG_ZERO] = 1;
          continue;
        }
        if (plane != xf_add(xf_from_fp(grid), xf_scaled(q, e))) hit[CAT_ROUNDING_MOVES] = 1;
        exact_from_fp(&sum, grid);
        exact_make(&term, 0, q, e);
        sum = exact_add(sum, &term);
        exact_from_xf(&value, plane);
        if (exact_sign(&sum) == 0) hit[CAT_CANCELLATION] = 1;
        if ((plane & 0x7FFFFF) == 0 && !xf_is_zero(plane) &&
            (side ? exact_sign(&sum) > 0 && exact_compare(value, sum) > 0
                  : exact_sign(&sum) < 0 && exact_compare(value, sum) < 0)) {
          hit[CAT_CARRY] = 1;
        }
      }
      inverted |= k->qlo[c][a] > k->qhi[c][a];
    }
    if (inverted) hit[k->entered[c] ? CAT_INVERTED_ENTERED : CAT_INVERTED_REJECTED] = 1;
    if (xf_eq(xf_from_fp(k->t_best), k->enter_w[c])) hit[CAT_T_BEST_AT_ENTRY] = 1;
    if (xf_eq(xf_from_fp(k->tmin), k->exit_w[c])) hit[CAT_TMIN_AT_EXIT] = 1;
    for (int other = 0; other < c; other++) {
      if (k->entered[c] && k->entered[other] && xf_eq(k->enter_w[c], k->enter_w[other])) ties++;
    }
    if (eight && !xf_eq(k->enter_w[c], k->enter_w[0])) eight = 0;
  }
  hit[CAT_TIE] = ties > 0;
  hit[CAT_TIE_EIGHT] = eight;
  for (int i = 0; i < CATEGORIES; i++) categories[i] += hit[i];
}

// ORIENTED CATEGORIES
enum {
  OC_NODES,
  OC_FLAG_CLEAR_ROT,
  OC_SINGULAR,
  OC_ZERO,
  OC_IDENTITY,
  OC_EXTREME,
  OC_TWO_ENTRIES,
  OC_SLOPE_ROUNDED,
  OC_SLOPE_POS_ZERO,
  OC_SLOPE_NEG_ZERO,
  OC_DIRECTED_ZERO,
  OC_ZERO_TIMES_INF,
  OC_ON_PLANE,
  OC_FAR,
  OC_SUBNORMAL,
  OC_HUGE,
  OC_ZERO_DIR,
  OC_T_BEST_INF,
  OC_CONSERVATIVE,
  OC_TIE,
  OC_VALID_SOME,
  OC_GRID_NONFINITE,
  OC_T_BEST_AT_ENTRY,
  OC_TMIN_AT_EXIT,
  ORIENTED_CATEGORIES
};

static const char *const oriented_category_names[ORIENTED_CATEGORIES] = {
    "oriented nodes",
    "flag-clear wide node with a nonzero R",
    "singular R, not zero",
    "zero R",
    "identity R with the flag set",
    "R entry 0x8000 or 0x7FFF",
    "axis with two entries",
    "slope 0 exactly, nonzero after rounding",
    "rotated slope +0",
    "rotated slope -0",
    "directed sum cancelling to a zero",
    "zero times infinity",
    "origin exactly on a rotated plane",
    "origin of 2^19 or more",
    "subnormal ray component",
    "ray component of 2^120 or more",
    "zero direction",
    "t_best +inf",
    "entered, float64 test rejects",
    "tie in the order",
    "valid mask other than 0xFF",
    "NaN or infinite grid origin",
    "t_best on a widened entry",
    "tmin on a widened exit",
};

static long oriented_categories[ORIENTED_CATEGORIES];
static long oriented_children_entered, oriented_children_rejected;
static long float64_oriented_checks, float64_oriented_entered, float64_oriented_failures;

static long long rot_determinant(const int *r) {
  return (long long)r[0] * ((long long)r[4] * r[8] - (long long)r[5] * r[7]) -
         (long long)r[1] * ((long long)r[3] * r[8] - (long long)r[5] * r[6]) +
         (long long)r[2] * ((long long)r[3] * r[7] - (long long)r[4] * r[6]);
}

static void classify_oriented(const box_case_t *k) {
  int hit[ORIENTED_CATEGORIES] = {0};
  int zero = 1, identity = 1, ties = 0;
  for (int i = 0; i < 9; i++) {
    zero &= k->rot[i] == 0;
    identity &= k->rot[i] == ROT_IDENTITY[i];
    if (k->rot[i] == -32768 || k->rot[i] == 32767) hit[OC_EXTREME] = 1;
  }
  if (!k->oriented) {
    if (!zero) oriented_categories[OC_FLAG_CLEAR_ROT]++;
    return;
  }
  hit[OC_NODES] = 1;
  hit[OC_ZERO] = zero;
  hit[OC_IDENTITY] = identity;
  hit[OC_SINGULAR] = !zero && rot_determinant(k->rot) == 0;
  hit[OC_T_BEST_INF] = k->t_best == FP_POS_INF;
  hit[OC_VALID_SOME] = k->valid != 0xFF;
  hit[OC_ZERO_DIR] = fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2]);

  for (int a = 0; a < AXES; a++) {
    exact_t slope;
    if (!fp_is_zero(k->origin[a]) && fp_exponent(k->origin[a]) >= 19) hit[OC_FAR] = 1;
    if (!fp_finite(k->grid[a])) hit[OC_GRID_NONFINITE] = 1;
    for (int side = 0; side < 2; side++) {
      uint32_t v = side ? k->dir[a] : k->origin[a];
      if (!fp_is_zero(v) && (v & 0x7F800000u) == 0) hit[OC_SUBNORMAL] = 1;
      if (fp_finite(v) && !fp_is_zero(v) && fp_exponent(v) >= 120) hit[OC_HUGE] = 1;
    }
    if (!(k->r_lower[a] >> 33) && (k->r_upper[a] >> 33)) hit[OC_TWO_ENTRIES] = 1;
    if (k->rot_d[a] == 0) hit[OC_SLOPE_POS_ZERO] = 1;
    if (k->rot_d[a] == XF_SIGN) hit[OC_SLOPE_NEG_ZERO] = 1;
    if (exact_row(&slope, k, a, k->dir) && exact_sign(&slope) == 0 && !xf_is_zero(k->rot_d[a])) {
      hit[OC_SLOPE_ROUNDED] = 1;
    }
    if ((xf_is_zero(k->s_lower[a]) || xf_is_zero(k->s_upper[a])) && !xf_is_zero(k->bound_d)) {
      hit[OC_DIRECTED_ZERO] = 1;
    }
    if ((xf_is_zero(k->o_lower[a]) || xf_is_zero(k->o_upper[a])) && !xf_is_zero(k->bound_o)) {
      hit[OC_DIRECTED_ZERO] = 1;
    }
  }

  for (int c = 0; c < LANES; c++) {
    if (!k->tested[c]) continue;
    for (int a = 0; a < AXES; a++) {
      exact_t rotated;
      int have = exact_row(&rotated, k, a, k->origin);
      for (int side = 0; side < 2; side++) {
        xf_t plane = side ? k->plane_hi[c][a] : k->plane_lo[c][a];
        xf_t o = side ? k->o_upper[a] : k->o_lower[a];
        xf_t r = side ? k->r_upper[a] : k->r_lower[a];
        unsigned q = side ? k->qhi[c][a] : k->qlo[c][a];
        exact_t exact_plane, term;
        if (zero_times_inf(xf_sub(plane, o), r)) hit[OC_ZERO_TIMES_INF] = 1;
        if (!have || !exact_from_fp(&exact_plane, k->grid[a])) continue;
        if (!exact_make(&term, 0, q, k->exponent[a])) continue;
        exact_plane = exact_add(exact_plane, &term);
        if (exact_compare(exact_plane, rotated) == 0) hit[OC_ON_PLANE] = 1;
      }
    }
    if (k->entered[c] && !slab64_oriented(k, c, 0) && !slab64_oriented(k, c, 1)) {
      hit[OC_CONSERVATIVE] = 1;
    }
    if (xf_eq(xf_from_fp(k->t_best), k->enter_w[c])) hit[OC_T_BEST_AT_ENTRY] = 1;
    if (xf_eq(xf_from_fp(k->tmin), k->exit_w[c])) hit[OC_TMIN_AT_EXIT] = 1;
    for (int other = 0; other < c; other++) {
      if (k->entered[c] && k->entered[other] && xf_eq(k->enter_w[c], k->enter_w[other])) ties++;
    }
    if (k->entered[c]) {
      oriented_children_entered++;
    } else {
      oriented_children_rejected++;
    }
  }
  hit[OC_TIE] = ties > 0;
  for (int i = 0; i < ORIENTED_CATEGORIES; i++) oriented_categories[i] += hit[i];
}

// CHECK
static void dump_case(const box_case_t *k) {
  printf("  origin %08x %08x %08x dir %08x %08x %08x tmin %08x t_best %08x\n", k->origin[0],
         k->origin[1], k->origin[2], k->dir[0], k->dir[1], k->dir[2], k->tmin, k->t_best);
  if (k->wide) {
    printf("  grid %08x %08x %08x exponents %d %d %d valid %02x\n", k->grid[0], k->grid[1],
           k->grid[2], k->exponent[0], k->exponent[1], k->exponent[2], k->valid);
    for (int c = 0; c < LANES; c++) {
      printf("  child %d ref %08x qlo %3u %3u %3u qhi %3u %3u %3u%s\n", c, k->child[c],
             k->qlo[c][0], k->qlo[c][1], k->qlo[c][2], k->qhi[c][0], k->qhi[c][1], k->qhi[c][2],
             k->entered[c] ? " entered" : "");
    }
  } else {
    for (int c = 0; c < CHILDREN; c++) {
      printf("  child %d ref %08x lo %08x %08x %08x hi %08x %08x %08x\n", c, k->child[c],
             k->lo[c][0], k->lo[c][1], k->lo[c][2], k->hi[c][0], k->hi[c][1], k->hi[c][2]);
    }
  }
  if (k->wide) {
    printf("  R");
    for (int i = 0; i < 9; i++) printf(" %d", k->rot[i]);
    printf(" (k / 16384), byte 114 bit 0 %d\n", k->oriented);
  }
  if (k->oriented) {
    printf("  Eo %09llx Ed %09llx\n", (unsigned long long)k->bound_o,
           (unsigned long long)k->bound_d);
    for (int a = 0; a < AXES; a++) {
      printf("  axis %d: o' %09llx d' %09llx oL %09llx oU %09llx rL %09llx rU %09llx\n", a,
             (unsigned long long)k->rot_o[a], (unsigned long long)k->rot_d[a],
             (unsigned long long)k->o_lower[a], (unsigned long long)k->o_upper[a],
             (unsigned long long)k->r_lower[a], (unsigned long long)k->r_upper[a]);
    }
  }
  if (k->wide) {
    for (int c = 0; c < LANES; c++) {
      if (!k->tested[c]) continue;
      printf("  child %d expected t_enter_w %09llx t_exit_w %09llx\n", c,
             (unsigned long long)k->enter_w[c], (unsigned long long)k->exit_w[c]);
    }
  }
  printf("  expected count %d:", k->count);
  for (int i = 0; i < LANES; i++) printf(" %08x", k->order[i]);
  printf("\n");
}

// Returns 0 when the pipeline result matches the reference, lanes past the
// count included, and keeps every child that the float64 test enters.
int box_check(int id, int slot, int count, uint32_t out0, uint32_t out1, uint32_t out2,
              uint32_t out3, uint32_t out4, uint32_t out5, uint32_t out6, uint32_t out7) {
  const box_case_t *k = at(id);
  uint32_t out[LANES] = {out0, out1, out2, out3, out4, out5, out6, out7};
  int status = 0;

  int quiet = k->oriented && oriented_printed >= 20;

  classify(k);
  if (k->wide) classify_oriented(k);
  if ((uint32_t)slot != k->slot || count != k->count || memcmp(out, k->order, sizeof out) != 0) {
    if (!quiet) {
      printf("MISMATCH case %d (%s): slot %d count %d:", id, k->name, slot, count);
      for (int i = 0; i < LANES; i++) printf(" %08x", out[i]);
      printf("\n");
    }
    status = 1;
  }

  // An oriented child entered by either float64 test must be kept.
  for (int c = 0; c < LANES && k->oriented; c++) {
    int kept = 0, float64 = 0;
    for (int exact = 0; exact < 2 && k->tested[c]; exact++) {
      float64_oriented_checks++;
      float64 |= slab64_oriented(k, c, exact);
    }
    if (!float64) continue;
    float64_oriented_entered++;
    for (int i = 0; i < count && i < LANES; i++) kept |= out[i] == k->child[c];
    if (!kept) {
      if (!quiet) {
        printf("FLOAT64 PROPERTY case %d (%s): child %d entered by the float64 test of the rotated "
               "ray was rejected\n", id, k->name, c);
      }
      float64_oriented_failures++;
      status = 1;
    }
  }

  if (k->directed >= 0) {
    if (status || oriented_status[k->directed] == 2) {
      oriented_status[k->directed] = 2;
    } else {
      oriented_status[k->directed] = 1;
    }
    oriented_entered[k->directed] = k->count;
  }

  for (int c = 0; c < LANES && !k->oriented; c++) {
    int kept = 0;
    if (!slab64_enters(k, c)) continue;
    slab64_entered++;
    for (int i = 0; i < count && i < LANES; i++) kept |= out[i] == k->child[c];
    if (!kept) {
      printf("FLOAT64 PROPERTY case %d (%s): child %d entered by the float64 test was rejected\n", id,
             k->name, c);
      property_failures++;
      status = 1;
    }
  }
  if (status && !quiet) dump_case(k);
  if (status && k->oriented) oriented_printed++;
  return status;
}

int box_violations(void) { return (int)self_violations; }

// Prints the category counts and returns the number of categories that never occurred.
int box_report(void) {
  int missing = 0;
  printf("float64 slab test entered %ld children, %ld rejected by the pipeline\n", slab64_entered,
         property_failures);
  printf("planes checked against their exact sums: %ld, violations %ld\n", planes_checked,
         self_violations);
  for (int kind = 0; kind < 3; kind++) {
    static const char *const kinds[3] = {"FP32", "wide", "oriented"};
    printf("%s counts:", kinds[kind]);
    for (int n = 0; n <= LANES; n++) printf(" %d:%ld", n, counts[kind][n]);
    printf("\n");
  }
  for (int i = 0; i < CATEGORIES; i++) {
    printf("  %-46s %8ld%s\n", category_names[i], categories[i], categories[i] ? "" : "  NONE");
    missing += categories[i] == 0;
  }

  printf("oriented children entered %ld, rejected %ld; float64 tests %ld, entered %ld children, "
         "%ld of them rejected by the pipeline\n",
         oriented_children_entered, oriented_children_rejected, float64_oriented_checks,
         float64_oriented_entered, float64_oriented_failures);
  for (int i = 0; i < ORIENTED_CATEGORIES; i++) {
    printf("  %-46s %8ld%s\n", oriented_category_names[i], oriented_categories[i],
           oriented_categories[i] ? "" : "  NONE");
    missing += oriented_categories[i] == 0;
  }
  printf("oriented directed cases:\n");
  for (int i = 0; i < ORIENTED_DIRECTED_CASES; i++) {
    static const char *const states[3] = {"NOT RUN", "pass", "FAIL"};
    printf("  %2d %-56s %-7s count %d\n", i, oriented_names[i] ? oriented_names[i] : "",
           states[oriented_status[i]], oriented_entered[i]);
    missing += oriented_status[i] == 0;
  }
  return missing;
}

#ifdef __cplusplus
}
#endif
