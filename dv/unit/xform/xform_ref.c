// Instance transform reference and stimulus for the transform testbench.
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "xf_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define RING 256
#define AXES 3

enum { XF_ENTER = 0, XF_MASKED = 1, XF_BAD = 2 };

typedef struct {
  const char *name;
  float m[12];  // M0, the static matrix
  int motion;
  float m1[12];
  float time, w0;
  uint32_t root, inst_mask, inst_flags, user_id, inst_id, slot;
  float origin[AXES], dir[AXES];
  uint32_t tmin, ray_flags, ray_mask;
  // expected
  int result;
  uint32_t object_origin[AXES], object_dir[AXES];
  xf_t rcp[AXES];
  int kx, ky, kz;
  uint32_t shear_x, shear_y;
  xf_t shear_z;
} xform_case_t;

static xform_case_t ring[RING];
static int next_id;
static long result_count[3];
static long motion_count[3];
static long tie_count[4];  // y with z, x with y, x with z, all three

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

void xform_seed(uint64_t seed) { rng_state = seed ? seed : 1; }

static int not_finite(float f) { return isnan(f) || isinf(f); }

// REFERENCE
// w0 = 1 - time is formed at intake, once per ray
static float weight0(float time) { return 1.0f - time; }

static void interpolate(const xform_case_t *k, float m[12]) {
  for (int e = 0; e < 12; e++) {
    m[e] = k->motion ? (k->w0 * k->m[e]) + (k->time * k->m1[e]) : k->m[e];
  }
}

static void reference(xform_case_t *k) {
  float m[12];
  float o[AXES], d[AXES];
  int bad = 0;

  k->w0 = weight0(k->time);
  interpolate(k, m);

  if ((k->inst_mask & k->ray_mask & 0xFF) == 0) {
    k->result = XF_MASKED;
    return;
  }
  for (int e = 0; e < 12; e++) bad |= not_finite(m[e]);

  {
    float c0 = (m[5] * m[10]) - (m[6] * m[9]);
    float c1 = (m[4] * m[10]) - (m[6] * m[8]);
    float c2 = (m[4] * m[9]) - (m[5] * m[8]);
    float det = ((m[0] * c0) - (m[1] * c1)) + (m[2] * c2);
    float p = ((fabsf(m[0]) * ((fabsf(m[5]) * fabsf(m[10])) + (fabsf(m[6]) * fabsf(m[9])))) +
               (fabsf(m[1]) * ((fabsf(m[4]) * fabsf(m[10])) + (fabsf(m[6]) * fabsf(m[8]))))) +
              (fabsf(m[2]) * ((fabsf(m[4]) * fabsf(m[9])) + (fabsf(m[5]) * fabsf(m[8]))));
    int pass = !not_finite(p) && p >= 0x1.0p-100f && fabsf(det) > 0x1.0p-20f * p;
    bad |= !pass;
  }

  for (int i = 0; i < AXES; i++) {
    const float *row = &m[4 * i];
    o[i] = (((row[0] * k->origin[0]) + (row[1] * k->origin[1])) + (row[2] * k->origin[2])) + row[3];
    d[i] = ((row[0] * k->dir[0]) + (row[1] * k->dir[1])) + (row[2] * k->dir[2]);
    bad |= not_finite(o[i]) || not_finite(d[i]);
    k->object_origin[i] = fp_bits(o[i]);
    k->object_dir[i] = fp_bits(d[i]);
  }
  bad |= d[0] == 0 && d[1] == 0 && d[2] == 0;
  k->result = bad ? XF_BAD : XF_ENTER;
  if (bad) return;

  // object-ray constants
  for (int a = 0; a < AXES; a++) k->rcp[a] = xf_rcp(k->object_dir[a]);
  k->kz = 0;
  for (int a = 1; a < AXES; a++) {
    if (fabsf(d[a]) > fabsf(d[k->kz])) k->kz = a;
  }
  {
    float ax = fabsf(d[0]), ay = fabsf(d[1]), az = fabsf(d[2]);
    if (ax == ay && ay == az) tie_count[3]++;
    else if (ay == az && ay > ax) tie_count[0]++;
    else if (ax == ay && ax > az) tie_count[1]++;
    else if (ax == az && ax > ay) tie_count[2]++;
  }
  k->kx = (k->kz + 1) % 3;
  k->ky = (k->kx + 1) % 3;
  if (signbit(d[k->kz])) {
    int t = k->kx;
    k->kx = k->ky;
    k->ky = t;
  }
  k->shear_x = xf_to_fp(xf_mul(xf_from_fp(k->object_dir[k->kx]), k->rcp[k->kz]));
  k->shear_y = xf_to_fp(xf_mul(xf_from_fp(k->object_dir[k->ky]), k->rcp[k->kz]));
  k->shear_z = k->rcp[k->kz];
}

// STIMULUS
// Rotation about a random axis times a random scale, optionally mirrored
static void random_affine(float m[12], double scale_range) {
  double axis[3], angle = symmetric() * M_PI, length = 0;
  double rotation[3][3], scale[3];
  for (int i = 0; i < 3; i++) {
    axis[i] = symmetric();
    length += axis[i] * axis[i];
  }
  length = sqrt(length) + 1e-12;
  for (int i = 0; i < 3; i++) axis[i] /= length;
  {
    double c = cos(angle), s = sin(angle), t = 1 - c;
    double x = axis[0], y = axis[1], z = axis[2];
    double r[3][3] = {{t * x * x + c, t * x * y - s * z, t * x * z + s * y},
                      {t * x * y + s * z, t * y * y + c, t * y * z - s * x},
                      {t * x * z - s * y, t * y * z + s * x, t * z * z + c}};
    memcpy(rotation, r, sizeof r);
  }
  for (int i = 0; i < 3; i++) {
    scale[i] = pow(10.0, symmetric() * scale_range);
    if (below(6) == 0) scale[i] = -scale[i];
  }
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 3; j++) m[4 * i + j] = (float)(rotation[i][j] * scale[j]);
    m[4 * i + 3] = (float)(symmetric() * pow(10.0, symmetric() * 3));
  }
}

static xform_case_t *new_case(const char *name) {
  xform_case_t *k = &ring[next_id % RING];
  memset(k, 0, sizeof *k);
  k->name = name;
  random_affine(k->m, 1.0);
  k->root = rng32();
  k->inst_mask = 0xFF;
  k->inst_flags = rng32() & 0xFF;
  k->user_id = rng32() & 0xFFFFFF;
  k->inst_id = rng32() & 0x3FFFFFFF;
  k->slot = below(256);
  for (int a = 0; a < AXES; a++) {
    k->origin[a] = (float)(symmetric() * 100);
    k->dir[a] = (float)symmetric();
  }
  k->tmin = fp_bits((float)unit());
  k->ray_flags = rng32() & 0x1FF;
  k->ray_mask = 1u + below(255);
  // a static record carries whatever the line holds beyond its half
  for (int e = 0; e < 12; e++) k->m1[e] = fp_value(rng32());
  k->time = (float)unit();
  return k;
}

static int finish(xform_case_t *k) {
  reference(k);
  result_count[k->result]++;
  if (k->motion) motion_count[k->result]++;
  return next_id++;
}

// Signed permutation with power-of-two scales, so the object direction is exact
static void permutation(float m[12], const int row_axis[AXES], const int scale_exp[AXES]) {
  for (int i = 0; i < AXES; i++) {
    for (int j = 0; j < AXES; j++) m[4 * i + j] = 0;
    m[4 * i + row_axis[i]] = ldexpf(below(2) ? -1.0f : 1.0f, scale_exp[i]);
  }
}

// Object direction magnitudes for each tie pattern, largest magnitude tied
static const float tie_magnitude[5][AXES] = {
    {0.75f, 1.5f, 1.5f}, {1.5f, 1.5f, 0.75f}, {1.5f, 0.75f, 1.5f}, {1.5f, 1.5f, 1.5f}, {0, 2, 2}};

// Direction whose transform through a signed permutation has the given magnitudes
static void tie_direction(xform_case_t *k, const float magnitude[AXES]) {
  static const int rotations[3][AXES] = {{0, 1, 2}, {1, 2, 0}, {2, 0, 1}};
  const int *row_axis = rotations[below(3)];
  int scale_exp[AXES];
  for (int i = 0; i < AXES; i++) scale_exp[i] = (int)below(7) - 3;
  permutation(k->m, row_axis, scale_exp);
  for (int i = 0; i < AXES; i++) {
    float value = ldexpf(magnitude[i], -scale_exp[i]);
    k->dir[row_axis[i]] = below(2) ? -value : value;
  }
}

#define TIE_CASES 5
#define STATIC_CASES (25 + TIE_CASES + 2)
#define MOTION_CASES 27
#define DIRECTED_CASES (STATIC_CASES + MOTION_CASES)

int xform_directed_count(void) { return DIRECTED_CASES; }

// MOTION STIMULUS
static const float identity[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};

// Times that the interpolation treats specially, then uniform ones
static float random_time(void) {
  switch (below(12)) {
    case 0: return 0.0f;
    case 1: return 1.0f;
    case 2: return -0.0f;
    case 3: return 0.5f;
    case 4: return nextafterf(0.5f, 0.0f);
    case 5: return nextafterf(0.5f, 1.0f);
    case 6: return ldexpf(1.0f, -(int)below(150));
    case 7: return 1.0f - ldexpf(1.0f, -(int)(1 + below(24)));
    case 8: return fp_value(below(0x3F800001u));
    default: return (float)unit();
  }
}

// Mirror pair: M1 turns the x axis over, singular at time 0.5 alone
static void mirror_pair(xform_case_t *k, float time) {
  k->motion = 1;
  memcpy(k->m, identity, sizeof identity);
  memcpy(k->m1, identity, sizeof identity);
  k->m1[0] = -1.0f;
  k->time = time;
  k->dir[0] = 0.5f;
  k->dir[1] = 0.25f;
  k->dir[2] = 1.0f;
}

// Zeros of random signs at the same places of both matrices
static void signed_zeros(xform_case_t *k, float time) {
  k->motion = 1;
  memcpy(k->m, identity, sizeof identity);
  memcpy(k->m1, identity, sizeof identity);
  k->m1[5] = 2.0f;
  for (int e = 0; e < 12; e++) {
    if (k->m[e] == 0) {
      k->m[e] = below(2) ? -0.0f : 0.0f;
      k->m1[e] = below(2) ? -0.0f : 0.0f;
    }
  }
  k->time = time;
  for (int a = 0; a < AXES; a++) {
    if (below(3) == 0) k->dir[a] = below(2) ? -0.0f : 0.0f;
  }
  if (k->dir[0] == 0 && k->dir[1] == 0 && k->dir[2] == 0) k->dir[2] = -1.0f;
}

static int make_motion(int index) {
  xform_case_t *k = new_case("motion");
  k->motion = 1;
  random_affine(k->m1, 1.0);
  k->time = (float)unit();
  switch (index) {
    case 0:
      k->name = "mirror pair at time 0.5";
      mirror_pair(k, 0.5f);
      break;
    case 1:
      k->name = "mirror pair just below time 0.5";
      mirror_pair(k, nextafterf(0.5f, 0.0f));
      break;
    case 2:
      k->name = "mirror pair just above time 0.5";
      mirror_pair(k, nextafterf(0.5f, 1.0f));
      break;
    case 3:
      k->name = "mirror pair at time 0";
      mirror_pair(k, 0.0f);
      break;
    case 4:
      k->name = "mirror pair at time 1";
      mirror_pair(k, 1.0f);
      break;
    case 5:
      k->name = "mirror pair at time -0";
      mirror_pair(k, -0.0f);
      break;
    case 6:
      k->name = "signed zeros at time 0.5";
      signed_zeros(k, 0.5f);
      break;
    case 7:
      k->name = "signed zeros at time -0";
      signed_zeros(k, -0.0f);
      break;
    case 8:
      k->name = "signed zeros at time 0";
      signed_zeros(k, 0.0f);
      break;
    case 9:
      k->name = "signed zeros at time 1";
      signed_zeros(k, 1.0f);
      break;
    case 10:
      k->name = "infinity in M0 at time 1";
      k->m[6] = INFINITY;
      k->time = 1.0f;
      break;
    case 11:
      k->name = "infinity in M0 at time 0";
      k->m[3] = -INFINITY;
      k->time = 0.0f;
      break;
    case 12:
      k->name = "infinity in M1 at time 0";
      k->m1[9] = -INFINITY;
      k->time = 0.0f;
      break;
    case 13:
      k->name = "infinity in M1 at time -0";
      k->m1[11] = INFINITY;
      k->time = -0.0f;
      break;
    case 14:
      k->name = "NaN in M0 at time 1";
      k->m[0] = NAN;
      k->time = 1.0f;
      break;
    case 15:
      k->name = "NaN in M1 at time 0";
      k->m1[10] = NAN;
      k->time = 0.0f;
      break;
    case 16:
      k->name = "NaN in M1 at time 0.5";
      k->m1[7] = -NAN;
      k->time = 0.5f;
      break;
    case 17:
      k->name = "equal matrices";
      memcpy(k->m1, k->m, sizeof k->m);
      break;
    case 18:
      k->name = "random poses at time 0";
      k->time = 0.0f;
      break;
    case 19:
      k->name = "random poses at time 1";
      k->time = 1.0f;
      break;
    case 20:
      k->name = "masked out with a NaN in M1";
      k->m1[4] = NAN;
      k->inst_mask = 0x30;
      k->ray_mask = 0x0C;
      break;
    case 21:
      k->name = "smallest subnormal time";
      k->time = 0x1.0p-149f;
      break;
    case 22:
      k->name = "time one ulp below 1";
      k->time = 1.0f - 0x1.0p-24f;
      break;
    case 23:
      k->name = "largest finite elements at both ends";
      memcpy(k->m, identity, sizeof identity);
      memcpy(k->m1, identity, sizeof identity);
      k->m[3] = FLT_MAX;
      k->m1[3] = FLT_MAX;
      k->time = nextafterf(0.5f, 1.0f);
      break;
    case 24:
      k->name = "subnormal translations";
      memcpy(k->m, identity, sizeof identity);
      memcpy(k->m1, identity, sizeof identity);
      for (int i = 0; i < AXES; i++) {
        k->m[4 * i + 3] = fp_value(1u + below(0x7FFFFF));
        k->m1[4 * i + 3] = -fp_value(1u + below(0x7FFFFF));
        k->origin[i] = 0.0f;
      }
      k->time = 0.375f;
      break;
    case 25:
      k->name = "static record with signed zeros";
      signed_zeros(k, 0.5f);
      k->motion = 0;
      break;
    default:
      k->name = "cancelling poses at time 0.5";
      for (int e = 0; e < 12; e++) k->m1[e] = -k->m[e];
      k->m1[0] = nextafterf(k->m1[0], 0.0f);
      k->time = 0.5f;
      break;
  }
  return finish(k);
}

int xform_make_directed(int index) {
  xform_case_t *k;
  if (index >= STATIC_CASES) return make_motion(index - STATIC_CASES);
  k = new_case("directed");
  switch (index) {
    case 0:
      k->name = "identity";
      memcpy(k->m, identity, sizeof identity);
      break;
    case 1: {
      // exactly singular, and the rounded determinant is not zero
      static const float singular[12] = {1, 3, 0, 0, 5, 15, 0, 0, 0, 0, 1.0f - 0x1.0p-24f, 0};
      k->name = "singular rows (1,3,0) (5,15,0)";
      memcpy(k->m, singular, sizeof singular);
      break;
    }
    case 2:
      k->name = "third row a multiple of the first";
      for (int j = 0; j < 3; j++) k->m[8 + j] = 3.0f * k->m[j];
      break;
    case 3:
      k->name = "zero matrix";
      memset(k->m, 0, sizeof k->m);
      break;
    case 4:
    case 5:
    case 6:
    case 7:
      k->name = "NaN or infinite element";
      k->m[(index - 4) * 3 + 1] = index & 1 ? NAN : -INFINITY;
      break;
    case 8:
      k->name = "infinite translation";
      k->m[11] = INFINITY;
      break;
    case 9:
      k->name = "masked out with a NaN matrix";
      k->m[0] = NAN;
      k->inst_mask = 0x0F;
      k->ray_mask = 0xF0;
      break;
    case 10:
      k->name = "masked out";
      k->inst_mask = 0x01;
      k->ray_mask = 0xFE;
      break;
    case 11:
      k->name = "tiny scale below the bound";
      random_affine(k->m, 0);
      for (int e = 0; e < 12; e++) k->m[e] *= 1e-11f;
      break;
    case 12:
      k->name = "small scale above the bound";
      random_affine(k->m, 0);
      for (int e = 0; e < 12; e++) k->m[e] *= 1e-9f;
      break;
    case 13:
      k->name = "object direction underflows to zero";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 0.25f;
      k->dir[0] = 0x1.0p-149f;
      k->dir[1] = 0;
      k->dir[2] = -0.0f;
      break;
    case 14:
      k->name = "object origin overflows";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 1e30f;
      k->origin[0] = 1e20f;
      break;
    case 15:
      k->name = "mirror";
      memcpy(k->m, identity, sizeof identity);
      k->m[5] = -1;
      k->m[3] = 5;
      break;
    case 16:
      k->name = "axis-aligned object direction";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 2;
      k->m[5] = 0.5f;
      k->dir[0] = 0;
      k->dir[1] = -0.0f;
      k->dir[2] = -3;
      break;
    case 17:
      k->name = "permutation with tiny direction";
      memset(k->m, 0, sizeof k->m);
      k->m[1] = 1;
      k->m[6] = 1;
      k->m[8] = -1;
      k->dir[0] = 0;
      k->dir[1] = 0x1.0p-140f;
      k->dir[2] = 0;
      break;
    case 18:
      k->name = "determinant at the bound";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 1;
      k->m[1] = 1;
      k->m[4] = 1;
      k->m[5] = 1.0f + 0x1.0p-19f;
      break;
    case 19:
      k->name = "determinant just clear of the bound";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 1;
      k->m[1] = 1;
      k->m[4] = 1;
      k->m[5] = 1.0f + 0x1.0p-18f;
      break;
    case 20:
      k->name = "huge elements, finite bound";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 1e12f;
      k->m[5] = 1e12f;
      k->m[10] = 1e12f;
      break;
    case 21:
      k->name = "bound overflows";
      memcpy(k->m, identity, sizeof identity);
      k->m[0] = 1e13f;
      k->m[5] = 1e13f;
      k->m[10] = 1e13f;
      break;
    case 22:
      k->name = "equal direction magnitudes";
      memcpy(k->m, identity, sizeof identity);
      k->dir[0] = -1;
      k->dir[1] = 1;
      k->dir[2] = -1;
      break;
    case 23: {
      // det = 2 and P = 2^21 exactly, so |det| equals 2^-20 x P
      static const float equal[12] = {1, 1, 0, 0, 1048575, 1048577, 0, 0, 0, 0, 1, 0};
      k->name = "determinant equal to the bound";
      memcpy(k->m, equal, sizeof equal);
      break;
    }
    case 24:
      k->name = "NaN in a row of zeros";
      memcpy(k->m, identity, sizeof identity);
      k->m[9] = NAN;
      break;
    case 25 + TIE_CASES: {
      // rows mix the direction, giving (0.5, 3, -3)
      static const float mixing[12] = {0.5f, 0, 0, 1, 1, 0, 2, -2, 0, -1, -1, 3};
      k->name = "mixed rows, tie of y and z";
      memcpy(k->m, mixing, sizeof mixing);
      k->dir[0] = 1;
      k->dir[1] = 2;
      k->dir[2] = 1;
      break;
    }
    case 26 + TIE_CASES: {
      // rotation by 90 degrees about x, giving (-0.25, -1, 1)
      static const float rotation[12] = {1, 0, 0, 0, 0, 0, -1, 0, 0, 1, 0, 0};
      k->name = "rotation, tie of y and z";
      memcpy(k->m, rotation, sizeof rotation);
      k->dir[0] = -0.25f;
      k->dir[1] = 1;
      k->dir[2] = 1;
      break;
    }
    default:
      k->name = "tied object direction magnitudes";
      tie_direction(k, tie_magnitude[index - 25]);
      break;
  }
  return finish(k);
}

int xform_make_random(void) {
  xform_case_t *k = new_case("random");
  random_affine(k->m, below(4) == 0 ? 6.0 : 1.0);
  switch (below(16)) {
    case 0: {
      // rank two: one row mixes the other two
      int row = (int)below(3);
      float a = (float)symmetric(), b = (float)symmetric();
      for (int j = 0; j < 3; j++) {
        k->m[4 * row + j] = a * k->m[4 * ((row + 1) % 3) + j] + b * k->m[4 * ((row + 2) % 3) + j];
      }
      break;
    }
    case 1: k->m[below(12)] = below(2) ? NAN : INFINITY; break;
    case 2: k->inst_mask = rng32() & ~k->ray_mask & 0xFF; break;
    case 3:
      for (int e = 0; e < 12; e++) k->m[e] *= (float)pow(10.0, symmetric() * 30);
      break;
    case 4: k->dir[below(AXES)] = 0; break;
    case 5:
      for (int a = 0; a < AXES; a++) k->dir[a] = (float)(symmetric() * 1e-40);
      break;
    case 6:
      for (int a = 0; a < AXES; a++) k->origin[a] = (float)(symmetric() * 3e38);
      break;
    case 7: {
      const float *pattern = tie_magnitude[below(5)];
      int shift = (int)below(9) - 4;
      float magnitude[AXES];
      for (int a = 0; a < AXES; a++) magnitude[a] = ldexpf(pattern[a], shift);
      tie_direction(k, magnitude);
      break;
    }
    case 8:
      for (int i = 0; i < 3; i++) k->m[below(12)] = below(2) ? -0.0f : 0.0f;
      break;
    default: break;
  }
  if (below(2)) {
    k->motion = 1;
    k->name = "random motion";
    k->time = random_time();
    switch (below(12)) {
      case 0: memcpy(k->m1, k->m, sizeof k->m); break;
      case 1:
        memcpy(k->m1, k->m, sizeof k->m);
        k->m1[4 * below(3) + below(3)] *= -1.0f;
        break;
      case 2: k->m1[below(12)] = below(2) ? NAN : -INFINITY; break;
      case 3:
        for (int e = 0; e < 12; e++) k->m1[e] = fp_value(rng32() & 0xFF7FFFFFu);
        break;
      case 4:
        for (int e = 0; e < 12; e++) k->m1[e] = -k->m[e];
        break;
      case 5:
        random_affine(k->m1, 1.0);
        for (int e = 0; e < 12; e++) {
          if (k->m[e] == 0) k->m1[e] = below(2) ? -0.0f : 0.0f;
        }
        break;
      default: random_affine(k->m1, below(4) == 0 ? 6.0 : 1.0); break;
    }
  }
  if (k->dir[0] == 0 && k->dir[1] == 0 && k->dir[2] == 0) k->dir[0] = 1;
  return finish(k);
}

// ACCESSORS
static const xform_case_t *at(int id) { return &ring[id % RING]; }

uint32_t xf_case_matrix(int id, int e) { return fp_bits(at(id)->m[e]); }
int xf_case_motion(int id) { return at(id)->motion; }
uint32_t xf_case_matrix1(int id, int e) { return fp_bits(at(id)->m1[e]); }
uint32_t xf_case_time(int id) { return fp_bits(at(id)->time); }
uint32_t xf_case_w0(int id) { return fp_bits(at(id)->w0); }
uint32_t xf_case_root(int id) { return at(id)->root; }
uint32_t xf_case_inst_mask(int id) { return at(id)->inst_mask; }
uint32_t xf_case_inst_flags(int id) { return at(id)->inst_flags; }
uint32_t xf_case_user_id(int id) { return at(id)->user_id; }
uint32_t xf_case_inst_id(int id) { return at(id)->inst_id; }
uint32_t xf_case_slot(int id) { return at(id)->slot; }
uint32_t xf_case_origin(int id, int a) { return fp_bits(at(id)->origin[a]); }
uint32_t xf_case_dir(int id, int a) { return fp_bits(at(id)->dir[a]); }
uint32_t xf_case_tmin(int id) { return at(id)->tmin; }
uint32_t xf_case_ray_flags(int id) { return at(id)->ray_flags; }
uint32_t xf_case_ray_mask(int id) { return at(id)->ray_mask; }
int xf_case_result(int id) { return at(id)->result; }
const char *xf_case_name(int id) { return at(id)->name; }
uint32_t xf_case_object_origin(int id, int a) { return at(id)->object_origin[a]; }
uint32_t xf_case_object_dir(int id, int a) { return at(id)->object_dir[a]; }
uint64_t xf_case_rcp(int id, int a) { return at(id)->rcp[a]; }
int xf_case_axes(int id) { return at(id)->kx | at(id)->ky << 2 | at(id)->kz << 4; }
uint32_t xf_case_shear_x(int id) { return at(id)->shear_x; }
uint32_t xf_case_shear_y(int id) { return at(id)->shear_y; }
uint64_t xf_case_shear_z(int id) { return at(id)->shear_z; }

int xform_tie_count(int pattern) { return (int)tie_count[pattern]; }
int xform_motion_count(int result) { return (int)motion_count[result]; }

void xform_report(void) {
  printf("transform cases: %ld enter, %ld masked, %ld bad\n", result_count[XF_ENTER],
         result_count[XF_MASKED], result_count[XF_BAD]);
  printf("motion cases: %ld enter, %ld masked, %ld bad\n", motion_count[XF_ENTER],
         motion_count[XF_MASKED], motion_count[XF_BAD]);
  printf("major axis ties: %ld y with z, %ld x with y, %ld x with z, %ld all three\n",
         tie_count[0], tie_count[1], tie_count[2], tie_count[3]);
}

#ifdef __cplusplus
}
#endif
