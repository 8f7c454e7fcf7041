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

#define CHILDREN 4
#define AXES 3
#define RING 256

typedef struct {
  const char *name;
  uint32_t lo[CHILDREN][AXES];
  uint32_t hi[CHILDREN][AXES];
  uint32_t child[CHILDREN];
  uint32_t origin[AXES];
  uint32_t dir[AXES];
  xf_t rcp[AXES];
  uint32_t tmin;
  uint32_t t_best;
  uint32_t slot;
  int count;  // expected
  uint32_t order[CHILDREN];
} box_case_t;

static box_case_t ring[RING];
static int next_id;
static long slab64_entered;
static long property_failures;

// RANDOM NUMBERS
static uint64_t rng_state = 1;

static uint64_t rng64(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1Dull;
}

static uint32_t rng32(void) { return (uint32_t)(rng64() >> 32); }
static uint32_t below(uint32_t n) { return (uint32_t)(((uint64_t)rng32() * n) >> 32); }
static double unit(void) { return (double)(rng64() >> 11) * 0x1.0p-53; }
static double symmetric(void) { return 2.0 * unit() - 1.0; }

void box_seed(uint64_t seed) { rng_state = seed ? seed : 1; }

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

// REFERENCE
// 1 - 2^-20 and 1 + 2^-20
static const xf_t WIDEN_DOWN = ((xf_t)510 << 23) | 0x7FFFF0;
static const xf_t WIDEN_UP = ((xf_t)511 << 23) | 0x000008;

static xf_t max_xf(xf_t a, xf_t b) { return xf_lt(a, b) ? b : a; }
static xf_t min_xf(xf_t a, xf_t b) { return xf_lt(b, a) ? b : a; }

static int zero_times_inf(xf_t a, xf_t b) {
  return (xf_is_zero(a) && xf_is_inf(b)) || (xf_is_inf(a) && xf_is_zero(b));
}

static void box_reference(box_case_t *k) {
  xf_t enter_w[CHILDREN];
  int order[CHILDREN];
  int count = 0;

  for (int c = 0; c < CHILDREN; c++) {
    int has_nan = 0;
    xf_t t_enter = 0, t_exit = 0, exit_w, lower, upper;
    for (int a = 0; a < AXES; a++) {
      has_nan |= fp_is_nan(k->lo[c][a]) || fp_is_nan(k->hi[c][a]);
    }
    if (has_nan) continue;

    for (int a = 0; a < AXES; a++) {
      int negative = (int)(k->rcp[a] >> 33) & 1;
      uint32_t near = negative ? k->hi[c][a] : k->lo[c][a];
      uint32_t far = negative ? k->lo[c][a] : k->hi[c][a];
      xf_t dn = xf_sub(xf_from_fp(near), xf_from_fp(k->origin[a]));
      xf_t df = xf_sub(xf_from_fp(far), xf_from_fp(k->origin[a]));
      xf_t tn = zero_times_inf(dn, k->rcp[a]) ? XF_NEG_INF : xf_mul(dn, k->rcp[a]);
      xf_t tf = zero_times_inf(df, k->rcp[a]) ? XF_POS_INF : xf_mul(df, k->rcp[a]);
      t_enter = a == 0 ? tn : max_xf(t_enter, tn);
      t_exit = a == 0 ? tf : min_xf(t_exit, tf);
    }

    enter_w[c] = xf_mul(t_enter, xf_lt(0, t_enter) ? WIDEN_DOWN : WIDEN_UP);
    exit_w = xf_mul(t_exit, xf_lt(0, t_exit) ? WIDEN_UP : WIDEN_DOWN);
    lower = max_xf(enter_w[c], xf_from_fp(k->tmin));
    upper = min_xf(exit_w, xf_from_fp(k->t_best));
    if (!xf_le(lower, upper)) continue;

    // insertion behind every entered child that is not farther
    {
      int place = count;
      while (place > 0 && xf_lt(enter_w[c], enter_w[order[place - 1]])) {
        order[place] = order[place - 1];
        place--;
      }
      order[place] = c;
      count++;
    }
  }

  k->count = count;
  for (int i = 0; i < CHILDREN; i++) k->order[i] = i < count ? k->child[order[i]] : 0;
}

// A plain float64 slab test, near plane chosen by the sign of the direction
static int slab64_enters(const box_case_t *k, int c) {
  double t_enter = -INFINITY, t_exit = INFINITY;
  for (int a = 0; a < AXES; a++) {
    if (fp_is_nan(k->lo[c][a]) || fp_is_nan(k->hi[c][a])) return 0;
  }
  for (int a = 0; a < AXES; a++) {
    double o = as_double(k->origin[a]);
    double d = as_double(k->dir[a]);
    double lo = as_double(k->lo[c][a]);
    double hi = as_double(k->hi[c][a]);
    double tn, tf;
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

// CASE SETUP
static box_case_t *new_case(const char *name) {
  box_case_t *k = &ring[next_id % RING];
  memset(k, 0, sizeof *k);
  k->name = name;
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

static int finish_case(box_case_t *k) {
  for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->dir[a]);
  box_reference(k);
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
  box_case_t *k = new_case("directed");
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

int box_make_random(void) {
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

// ACCESSORS
static const box_case_t *at(int id) { return &ring[id % RING]; }

uint32_t box_lo(int id, int c, int a) { return at(id)->lo[c][a]; }
uint32_t box_hi(int id, int c, int a) { return at(id)->hi[c][a]; }
uint32_t box_child(int id, int c) { return at(id)->child[c]; }
uint32_t box_origin(int id, int a) { return at(id)->origin[a]; }
uint64_t box_rcp(int id, int a) { return at(id)->rcp[a]; }
uint32_t box_tmin(int id) { return at(id)->tmin; }
uint32_t box_t_best(int id) { return at(id)->t_best; }
uint32_t box_slot(int id) { return at(id)->slot; }

// CHECK
static void dump_case(const box_case_t *k) {
  printf("  origin %08x %08x %08x dir %08x %08x %08x tmin %08x t_best %08x\n", k->origin[0],
         k->origin[1], k->origin[2], k->dir[0], k->dir[1], k->dir[2], k->tmin, k->t_best);
  for (int c = 0; c < CHILDREN; c++) {
    printf("  child %d ref %08x lo %08x %08x %08x hi %08x %08x %08x\n", c, k->child[c], k->lo[c][0],
           k->lo[c][1], k->lo[c][2], k->hi[c][0], k->hi[c][1], k->hi[c][2]);
  }
  printf("  expected count %d: %08x %08x %08x %08x\n", k->count, k->order[0], k->order[1],
         k->order[2], k->order[3]);
}

// Returns 0 when the hardware result matches the reference and keeps every
// child that the float64 test enters.
int box_check(int id, int slot, int count, uint32_t out0, uint32_t out1, uint32_t out2,
              uint32_t out3) {
  const box_case_t *k = at(id);
  uint32_t out[CHILDREN] = {out0, out1, out2, out3};
  int status = 0;

  if ((uint32_t)slot != k->slot || count != k->count || memcmp(out, k->order, sizeof out) != 0) {
    printf("MISMATCH case %d (%s): slot %d count %d: %08x %08x %08x %08x\n", id, k->name, slot, count,
           out0, out1, out2, out3);
    status = 1;
  }

  for (int c = 0; c < CHILDREN; c++) {
    int kept = 0;
    if (!slab64_enters(k, c)) continue;
    slab64_entered++;
    for (int i = 0; i < count && i < CHILDREN; i++) kept |= out[i] == k->child[c];
    if (!kept) {
      printf("FLOAT64 PROPERTY case %d (%s): child %d entered by the float64 test was rejected\n", id,
             k->name, c);
      property_failures++;
      status = 1;
    }
  }
  if (status) dump_case(k);
  return status;
}

void box_report(void) {
  printf("float64 slab test entered %ld children, %ld rejected by the pipeline\n", slab64_entered,
         property_failures);
}

#ifdef __cplusplus
}
#endif
