// Screening and per-ray constant reference, and ray stimulus, for the intake testbench.
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "xf_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

// Rays can wait in the bin buffer while thousands of later rays pass, so
// the ring keeps as many rays as there are tags.
#define RING 65536
#define AXES 3

enum {
  ST_MISS = 1,
  ST_BAD_ORIGIN = 2,
  ST_BAD_DIRECTION = 3,
  ST_ZERO_DIRECTION = 4,
  ST_BAD_INTERVAL = 5,
  ST_BAD_FLAGS = 6,
  ST_MASK_ZERO = 7,
  ST_BAD_TIME = 16
};

typedef struct {
  uint32_t origin[AXES];
  uint32_t dir[AXES];
  uint32_t tmin;
  uint32_t tmax;
  uint32_t time;
  uint32_t flags;
  uint32_t mask;
  uint32_t root;
  uint32_t tag;
  // expected
  int status;
  xf_t rcp[AXES];
  int kx, ky, kz;
  uint32_t shear_x, shear_y;
  xf_t shear_z;
  uint32_t w0;
} ray_case_t;

static ray_case_t ring[RING];
static int next_id;
static int unique_tags;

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
static double symmetric(void) { return 2.0 * ((double)(rng64() >> 11) * 0x1.0p-53) - 1.0; }

void intake_seed(uint64_t seed) { rng_state = seed ? seed : 1; }

// Tags taken from the ray number, so no two of RING consecutive rays share one
void intake_unique_tags(int on) { unique_tags = on; }

int intake_live(int id) { return id >= 0 && id < next_id && next_id - id <= RING; }

#define POS_INF 0x7F800000u
#define NEG_INF 0xFF800000u
#define NEG_ZERO 0x80000000u
#define ONE 0x3F800000u

static uint32_t random_nan(void) { return 0x7F800000u | (1u + below(0x7FFFFF)) | (rng32() & 0x80000000u); }

static uint32_t random_finite(void) {
  static const double scales[] = {1.0, 1e-20, 1e20, 1e-40, 3e38, 1e-3};
  switch (below(10)) {
    case 0: return 0;
    case 1: return NEG_ZERO;
    case 2: return (rng32() & 0x80000000u) | (1u + below(0x7FFFFF));
    case 3: return rng32() & 0xFF7FFFFFu;  // any finite pattern
    default: {
      float f = (float)(symmetric() * scales[below(sizeof scales / sizeof scales[0])]);
      return fp_bits(f);
    }
  }
}

// REFERENCE
static int fp_less(uint32_t a, uint32_t b) {
  if (fp_is_nan(a) || fp_is_nan(b)) return 0;
  return fp_value(a) < fp_value(b);
}

static int flags_bad(uint32_t flags) {
  int opacity = (flags & 1) + (flags >> 1 & 1) + (flags >> 5 & 1) + (flags >> 6 & 1);
  int back = flags >> 3 & 1, front = flags >> 4 & 1;
  int skip_tri = flags >> 7 & 1, skip_proc = flags >> 8 & 1;
  if (flags & 0xFE00) return 1;
  if (opacity > 1) return 1;
  if (back && front) return 1;
  if (skip_tri && skip_proc) return 1;
  if (skip_tri && (back || front)) return 1;
  return 0;
}

static int not_finite(uint32_t a) { return fp_is_nan(a) || fp_is_inf(a); }

static int time_bad(uint32_t time) {
  float t = fp_value(time);
  return isnan(t) || t < 0.0f || t > 1.0f;
}

static void reference(ray_case_t *k) {
  uint32_t magnitude[AXES];
  int swap;

  if (not_finite(k->origin[0]) || not_finite(k->origin[1]) || not_finite(k->origin[2])) {
    k->status = ST_BAD_ORIGIN;
  } else if (not_finite(k->dir[0]) || not_finite(k->dir[1]) || not_finite(k->dir[2])) {
    k->status = ST_BAD_DIRECTION;
  } else if (fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2])) {
    k->status = ST_ZERO_DIRECTION;
  } else if (fp_is_nan(k->tmin) || fp_is_nan(k->tmax) || fp_less(k->tmin, 0) ||
             fp_less(k->tmax, k->tmin) || k->tmin == POS_INF) {
    k->status = ST_BAD_INTERVAL;
  } else if (flags_bad(k->flags)) {
    k->status = ST_BAD_FLAGS;
  } else if (time_bad(k->time)) {
    k->status = ST_BAD_TIME;
  } else if ((k->mask & 0xFF) == 0) {
    k->status = ST_MASK_ZERO;
  } else {
    k->status = ST_MISS;
  }
  if (k->status != ST_MISS) return;

  k->w0 = fp_bits(1.0f - fp_value(k->time));

  for (int a = 0; a < AXES; a++) {
    k->rcp[a] = xf_rcp(k->dir[a]);
    magnitude[a] = k->dir[a] & 0x7FFFFFFFu;
  }
  k->kz = 0;
  for (int a = 1; a < AXES; a++) {
    if (fp_value(magnitude[a]) > fp_value(magnitude[k->kz])) k->kz = a;
  }
  k->kx = (k->kz + 1) % 3;
  k->ky = (k->kx + 1) % 3;
  swap = (int)(k->dir[k->kz] >> 31);
  if (swap) {
    int t = k->kx;
    k->kx = k->ky;
    k->ky = t;
  }
  k->shear_x = xf_to_fp(xf_mul(xf_from_fp(k->dir[k->kx]), k->rcp[k->kz]));
  k->shear_y = xf_to_fp(xf_mul(xf_from_fp(k->dir[k->ky]), k->rcp[k->kz]));
  k->shear_z = k->rcp[k->kz];
}

// STIMULUS
// Times in [0, 1], with both ends, -0, subnormals and values next to 1
static uint32_t good_time(void) {
  switch (below(10)) {
    case 0: return 0;
    case 1: return NEG_ZERO;
    case 2: return ONE;
    case 3: return ONE - 1u - below(4);
    case 4: return 1u + below(0x7FFFFF);
    case 5: return fp_bits(0.5f);
    case 6: return below(ONE + 1u);
    default: return fp_bits((float)fabs(symmetric()));
  }
}

// Times that BAD_TIME refuses
static uint32_t bad_time(void) {
  switch (below(7)) {
    case 0: return random_nan();
    case 1: return POS_INF;
    case 2: return NEG_INF;
    case 3: return ONE + 1u + below(8);
    case 4: return NEG_ZERO | (1u + below(0x7FFFFF));
    case 5: return fp_bits(-(float)fabs(symmetric()) - 1e-30f);
    default: return (ONE + 1u + below(0x7F800000u - ONE - 1u)) | (rng32() & 0x80000000u);
  }
}

static uint32_t good_flags(void) {
  static const uint32_t choices[] = {0x000, 0x001, 0x002, 0x004, 0x008, 0x010, 0x020, 0x040,
                                     0x080, 0x100, 0x105, 0x10C, 0x0A4, 0x14A, 0x021, 0x084};
  return choices[below(sizeof choices / sizeof choices[0])];
}

static ray_case_t *new_case(void) {
  ray_case_t *k = &ring[next_id % RING];
  memset(k, 0, sizeof *k);
  for (int a = 0; a < AXES; a++) {
    k->origin[a] = fp_bits((float)(symmetric() * 100));
    k->dir[a] = fp_bits((float)symmetric());
  }
  k->tmin = 0;
  k->tmax = POS_INF;
  k->time = good_time();
  k->flags = good_flags();
  k->mask = 1u + below(255);
  k->root = rng32();
  k->tag = rng32() & 0xFFFF;
  if (unique_tags) k->tag = ((uint32_t)next_id ^ 0x5A5Au) & 0xFFFF;
  return k;
}

static int finish(ray_case_t *k) {
  reference(k);
  return next_id++;
}

// A good ray with extreme but legal values
int intake_make_good(void) {
  ray_case_t *k = new_case();
  for (int a = 0; a < AXES; a++) {
    if (below(2)) k->origin[a] = random_finite();
    if (below(2)) k->dir[a] = random_finite();
  }
  if (below(8) == 0) {
    // equal magnitudes exercise the lowest-index tie rule
    uint32_t m = k->dir[below(AXES)] & 0x7FFFFFFFu;
    for (int a = 0; a < AXES; a++) {
      if (below(2)) k->dir[a] = m | (rng32() & 0x80000000u);
    }
  }
  if (fp_is_zero(k->dir[0]) && fp_is_zero(k->dir[1]) && fp_is_zero(k->dir[2])) {
    k->dir[below(AXES)] = 0x00000001u;
  }
  switch (below(4)) {
    case 0: k->tmin = NEG_ZERO; break;
    case 1: k->tmin = fp_bits((float)fabs(symmetric())); break;
    case 2: k->tmin = 0x00000001u; break;
    default: break;
  }
  switch (below(4)) {
    case 0: k->tmax = k->tmin; break;
    case 1: k->tmax = fp_bits(fp_value(k->tmin) + 1.0f); break;
    case 2: k->tmax = fp_bits(FLT_MAX); break;
    default: break;
  }
  if (fp_value(k->tmax) < fp_value(k->tmin)) k->tmax = POS_INF;
  return finish(k);
}

// Any ray, most of them bad in one or more ways
int intake_make_random(void) {
  ray_case_t *k = new_case();
  if (below(3) == 0) return intake_make_good();
  if (below(6) == 0) k->origin[below(AXES)] = below(2) ? random_nan() : (POS_INF | (rng32() & 0x80000000u));
  if (below(6) == 0) k->dir[below(AXES)] = below(2) ? random_nan() : (POS_INF | (rng32() & 0x80000000u));
  if (below(6) == 0) {
    for (int a = 0; a < AXES; a++) k->dir[a] = below(2) ? 0 : NEG_ZERO;
  }
  switch (below(10)) {
    case 0: k->tmin = random_nan(); break;
    case 1: k->tmax = random_nan(); break;
    case 2: k->tmin = fp_bits(-(float)fabs(symmetric()) - 1e-30f); break;
    case 3: k->tmin = POS_INF; k->tmax = POS_INF; break;
    case 4: k->tmin = fp_bits(2.0f); k->tmax = fp_bits(1.0f); break;
    case 5: k->tmin = 0; k->tmax = NEG_ZERO; break;
    case 6: k->tmax = NEG_INF; break;
    default: break;
  }
  if (below(4) == 0) k->flags = rng32() & (below(2) ? 0x1FF : 0xFFFF);
  if (below(6) == 0) k->time = bad_time();
  if (below(6) == 0) k->mask = 0;
  return finish(k);
}

// Vectors for each screening rule and for the order of precedence
#define DIRECTED_RAYS 60

int intake_directed_count(void) { return DIRECTED_RAYS; }

int intake_make_directed(int index) {
  ray_case_t *k = new_case();
  switch (index) {
    case 0: k->origin[0] = POS_INF; break;
    case 1: k->origin[2] = 0xFFC00000u; k->dir[0] = POS_INF; k->mask = 0; break;
    case 2: k->dir[1] = NEG_INF; k->tmin = NEG_INF; break;
    case 3: k->dir[2] = 0x7F800001u; k->dir[0] = 0; k->dir[1] = 0; break;
    case 4: k->dir[0] = 0; k->dir[1] = NEG_ZERO; k->dir[2] = 0; k->tmin = 0xFFC00000u; break;
    case 5: k->tmin = 0x7FC00000u; k->flags = 0xFFFF; break;
    case 6: k->tmax = 0xFFC00001u; break;
    case 7: k->tmin = 0x80000001u; break;
    case 8: k->tmin = fp_bits(3.0f); k->tmax = fp_bits(2.0f); k->mask = 0; break;
    case 9: k->tmin = POS_INF; k->tmax = POS_INF; break;
    case 10: k->tmin = NEG_ZERO; k->tmax = 0; break;         // good
    case 11: k->tmin = 0; k->tmax = NEG_ZERO; break;         // good, -0 equals +0
    case 12: k->tmin = fp_bits(1.0f); k->tmax = fp_bits(1.0f); break;  // good
    case 13: k->flags = 0x0200; break;
    case 14: k->flags = 0x8000; k->mask = 0; break;
    case 15: k->flags = 0x0003; break;
    case 16: k->flags = 0x0021; break;
    case 17: k->flags = 0x0060; break;
    case 18: k->flags = 0x0042; break;
    case 19: k->flags = 0x0018; break;
    case 20: k->flags = 0x0180; break;
    case 21: k->flags = 0x0088; break;
    case 22: k->flags = 0x0090; break;
    case 23: k->flags = 0x01FF; break;
    case 24: k->flags = 0x0124; break;  // good: skip procedural with culls
    case 25: k->mask = 0; break;
    case 26: k->mask = 0x80; break;     // good
    case 27:                            // good: tiny direction, finite shear
      k->dir[0] = 0;
      k->dir[1] = 0;
      k->dir[2] = fp_bits(0x1.0p-130f);
      break;
    case 28:
      k->dir[0] = fp_bits(0x1.0p-140f);
      k->dir[1] = fp_bits(1.0f);
      k->dir[2] = fp_bits(1.0f);
      break;
    case 29:
      k->dir[0] = fp_bits(-2.0f);
      k->dir[1] = fp_bits(2.0f);
      k->dir[2] = fp_bits(-2.0f);
      break;
    case 30:
      k->dir[0] = fp_bits(1.0f);
      k->dir[1] = fp_bits(-3.0f);
      k->dir[2] = fp_bits(3.0f);
      break;
    case 31:
      k->dir[0] = fp_bits(FLT_MAX);
      k->dir[1] = 0x00000001u;
      k->dir[2] = fp_bits(-FLT_MAX);
      break;
    case 32:
      k->dir[0] = 0x00000001u;
      k->dir[1] = NEG_ZERO;
      k->dir[2] = 0x80000003u;
      break;
    case 33: k->origin[1] = fp_bits(-FLT_MAX); k->tmax = fp_bits(FLT_MAX); break;
    case 34: k->origin[0] = NEG_INF; k->dir[1] = 0x7FC00000u; break;
    // time screening
    case 36: k->time = 0x7FC00000u; break;
    case 37: k->time = 0xFFC00000u; break;
    case 38: k->time = 0x7F800001u; break;
    case 39: k->time = POS_INF; break;
    case 40: k->time = NEG_INF; break;
    case 41: k->time = NEG_ZERO; break;     // good, w0 = 1
    case 42: k->time = 0; break;            // good, w0 = 1
    case 43: k->time = ONE; break;          // good, w0 = +0
    case 44: k->time = ONE + 1u; break;     // next float above 1
    case 45: k->time = 0x80000001u; break;  // largest float below 0
    case 46: k->time = 0x00000001u; break;  // good
    case 47: k->time = ONE - 1u; break;     // good, largest float below 1
    case 48: k->time = 0x33000000u; break;  // good, w0 a tie, rounds up to 1
    // time against the other codes
    case 49: k->origin[1] = 0xFFC00000u; k->time = 0x7FC00000u; break;
    case 50: k->dir[2] = NEG_INF; k->time = POS_INF; break;
    case 51: k->dir[0] = 0; k->dir[1] = NEG_ZERO; k->dir[2] = 0; k->time = NEG_INF; break;
    case 52: k->tmin = fp_bits(-1.0f); k->time = ONE + 1u; k->mask = 0; break;
    case 53: k->flags = 0x0003; k->time = 0x80000001u; break;
    case 54: k->flags = 0x8000; k->time = 0x7F800001u; k->mask = 0; break;
    case 55: k->time = fp_bits(2.0f); k->mask = 0; break;  // BAD_TIME before MASK_ZERO
    case 56: k->time = NEG_ZERO; k->mask = 0; break;       // -0 passes, MASK_ZERO
    case 57: k->time = ONE; k->flags = 0x0180; break;      // good time, BAD_FLAGS
    case 58: k->time = 0x33C00000u; break;  // good, w0 a tie, rounds down to even
    case 59: k->time = 0x33800001u; break;  // good, w0 rounded by the sticky bit
    default: k->dir[0] = fp_bits(1.0f); k->dir[1] = fp_bits(0.0f); k->dir[2] = NEG_ZERO; break;
  }
  return finish(k);
}

// ACCESSORS
static const ray_case_t *at(int id) { return &ring[id % RING]; }

uint32_t ray_origin(int id, int a) { return at(id)->origin[a]; }
uint32_t ray_dir(int id, int a) { return at(id)->dir[a]; }
uint32_t ray_tmin(int id) { return at(id)->tmin; }
uint32_t ray_tmax(int id) { return at(id)->tmax; }
uint32_t ray_time(int id) { return at(id)->time; }
uint32_t ray_w0(int id) { return at(id)->w0; }
uint32_t ray_flags(int id) { return at(id)->flags; }
uint32_t ray_mask(int id) { return at(id)->mask; }
uint32_t ray_root(int id) { return at(id)->root; }
uint32_t ray_tag(int id) { return at(id)->tag; }
int ray_status(int id) { return at(id)->status; }
uint64_t ray_rcp(int id, int a) { return at(id)->rcp[a]; }
int ray_kx(int id) { return at(id)->kx; }
int ray_ky(int id) { return at(id)->ky; }
int ray_kz(int id) { return at(id)->kz; }
uint32_t ray_shear_x(int id) { return at(id)->shear_x; }
uint32_t ray_shear_y(int id) { return at(id)->shear_y; }
uint64_t ray_shear_z(int id) { return at(id)->shear_z; }

#ifdef __cplusplus
}
#endif
