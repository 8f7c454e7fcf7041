#include "xrt_scene.h"

#include <fenv.h>
#include <float.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;

#define CHECK(cond, ...)                 \
  do {                                   \
    if (!(cond)) {                       \
      fprintf(stderr, "FAIL: " __VA_ARGS__); \
      fprintf(stderr, "\n");             \
      failures++;                        \
    }                                    \
  } while (0)

/* ARITHMETIC */

static float random_normal(uint64_t *rng, int lo_exp, int hi_exp)
{
  uint32_t exp = (uint32_t)(lo_exp + (int)(xrt_rand(rng) % (uint32_t)(hi_exp - lo_exp + 1)));
  return xrt_f32(((xrt_rand(rng) & 1u) << 31) | (exp << 23) | (xrt_rand(rng) & 0x7FFFFF));
}

/* XF and FP32 share the 24-bit significand, so inside the FP32 normal range
   every XF result converted back must equal the C float result. */
static void test_against_float(void)
{
  uint64_t rng = 99;
  for (int i = 0; i < 2000000; i++) {
    float a = random_normal(&rng, 70, 180), b = random_normal(&rng, 70, 180);
    if (i % 4 == 0)
      b = xrt_f32(xrt_bits(a) ^ (xrt_rand(&rng) & 0x8000000F));
    float product = a * b, sum = a + b, difference = a - b;
    if (fabsf(product) >= 0x1p-126f && !isinf(product))
      CHECK(xrt_bits(xrt_f(xrt_xmul(xrt_x(a), xrt_x(b)))) == xrt_bits(product),
            "xmul %a %a", a, b);
    if ((fabsf(sum) >= 0x1p-126f && !isinf(sum)) || sum == 0)
      CHECK(xrt_bits(xrt_f(xrt_xadd(xrt_x(a), xrt_x(b)))) == xrt_bits(sum), "xadd %a %a", a, b);
    if ((fabsf(difference) >= 0x1p-126f && !isinf(difference)) || difference == 0)
      CHECK(xrt_bits(xrt_f(xrt_xsub(xrt_x(a), xrt_x(b)))) == xrt_bits(difference),
            "xsub %a %a", a, b);
    float reciprocal = 1.0f / a;
    if (fabsf(reciprocal) >= 0x1p-126f && !isinf(reciprocal))
      CHECK(xrt_bits(xrt_f(xrt_rcpx(a))) == xrt_bits(reciprocal), "rcpx %a", a);
  }
}

static void test_directed(void)
{
  /* exact conversion of subnormals */
  float tiny = xrt_f32(1);
  CHECK(xrt_xf_to_double(xrt_x(tiny)) == ldexp(1, -149), "X(2^-149)");
  CHECK(xrt_f(xrt_x(tiny)) == tiny, "F(X(2^-149))");
  CHECK(xrt_xf_to_double(xrt_x(xrt_f32(0x007FFFFF))) == ldexp(0x7FFFFF, -149), "X(max sub)");

  /* reciprocal of a tiny direction stays finite in XF */
  xf_t r = xrt_rcpx(0x1p-130f);
  CHECK(xrt_xf_to_double(r) == 0x1p130, "rcpx(2^-130)");
  CHECK(isinf(1.0f / 0x1p-130f), "FP32 reciprocal overflows");
  CHECK(xrt_xf_to_double(xrt_rcpx(3.0f)) == (double)(1.0f / 3.0f), "rcpx(3)");
  CHECK(xrt_xf_is_inf(xrt_rcpx(-0.0f)) && xrt_xf_to_double(xrt_rcpx(-0.0f)) < 0, "rcpx(-0)");
  CHECK(xrt_xf_is_zero(xrt_rcpx(INFINITY)), "rcpx(inf)");

  /* overflow at 2^512, flush below 2^-510 */
  xf_t big = xrt_xmul(xrt_x(0x1p127f), xrt_x(0x1p127f));
  CHECK(xrt_xf_to_double(big) == 0x1p254, "2^254");
  xf_t huge = xrt_xmul(big, big);
  CHECK(xrt_xf_to_double(huge) == 0x1p508, "2^508");
  CHECK(xrt_xf_is_inf(xrt_xmul(huge, xrt_x(16.0f))), "2^512 is inf");
  CHECK(!xrt_xf_is_inf(xrt_xmul(huge, xrt_x(15.0f))), "15 x 2^508 finite");
  xf_t small = xrt_xmul(xrt_x(0x1p-126f), xrt_x(0x1p-127f));
  xf_t smaller = xrt_xmul(small, small);
  CHECK(xrt_xf_to_double(smaller) == 0x1p-506, "2^-506");
  CHECK(xrt_xf_to_double(xrt_xmul(smaller, xrt_x(0x1p-4f))) == 0x1p-510, "2^-510 kept");
  CHECK(xrt_xf_is_zero(xrt_xmul(smaller, xrt_x(0x1p-5f))), "2^-511 flushed");
  xf_t flushed = xrt_xmul(smaller, xrt_x(-0x1p-5f));
  CHECK(xrt_xf_is_zero(flushed) && (flushed >> 33), "flush keeps the sign");
  CHECK(xrt_f(xrt_xmul(smaller, xrt_x(1.0f))) == 0.0f, "F of a tiny XF is zero");

  /* additions with far apart exponents */
  xf_t one = xrt_x(1.0f);
  xf_t tiny_xf = xrt_xmul(smaller, one);
  CHECK(xrt_xadd(one, tiny_xf) == one, "1 + tiny");
  CHECK(xrt_xf_to_double(xrt_xsub(one, tiny_xf)) == 1.0, "1 - tiny rounds to 1");
  CHECK(xrt_xsub(one, one) == 0, "1 - 1 is +0");
  CHECK(xrt_xadd(xrt_x(-0.0f), xrt_x(-0.0f)) == ((xf_t)1 << 33), "-0 + -0");
  /* ties to even in the extended format */
  xf_t odd = xrt_x(1.0f + 0x1p-23f);
  xf_t half_ulp = xrt_x(0x1p-24f);
  CHECK(xrt_xf_to_double(xrt_xadd(odd, half_ulp)) == 1.0 + 0x1p-22, "tie to even up");
  CHECK(xrt_xf_to_double(xrt_xadd(one, half_ulp)) == 1.0, "tie to even down");

  /* box: zero direction with the origin on the slab plane counts as inside */
  xrt_consts_t c;
  float o[3] = {1.0f, 2.0f, -5.0f}, d[3] = {0.0f, -0.0f, 1.0f};
  xrt_consts(&c, o, d);
  float lo[3] = {1.0f, 0.0f, 0.0f}, hi[3] = {3.0f, 2.0f, 1.0f};
  xf_t t_enter;
  int errors = 0;
  CHECK(xrt_box_test(&c, lo, hi, 0.0f, INFINITY, &t_enter, &errors), "origin on lo plane");
  float lo2[3] = {1.0f + 0x1p-23f, 0.0f, 0.0f};
  CHECK(!xrt_box_test(&c, lo2, hi, 0.0f, INFINITY, &t_enter, &errors), "origin outside");
  float empty_lo[3] = {INFINITY, INFINITY, INFINITY}, empty_hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  CHECK(!xrt_box_test(&c, empty_lo, empty_hi, 0.0f, INFINITY, &t_enter, &errors), "empty child");
  float nan_lo[3] = {0.0f, NAN, 0.0f};
  CHECK(!xrt_box_test(&c, nan_lo, hi, 0.0f, INFINITY, &t_enter, &errors), "NaN box");
  CHECK(errors == 0, "float64 self-check in directed boxes");

  /* box: tiny direction component, huge coordinate differences */
  float o3[3] = {-3e38f, 0.0f, 0.0f}, d3[3] = {1.0f, 0x1p-140f, 0x1p-149f};
  xrt_consts(&c, o3, d3);
  float lo3[3] = {2e38f, -1.0f, -1.0f}, hi3[3] = {3e38f, 1.0f, 1.0f};
  CHECK(xrt_box_test(&c, lo3, hi3, 0.0f, INFINITY, &t_enter, &errors), "huge differences");
  CHECK(errors == 0, "float64 self-check with extreme values");

  /* triangle: hit in the middle, facing, zero edge on a shared edge */
  float v0[3] = {-1, -1, 2}, v1[3] = {1, -1, 2}, v2[3] = {0, 1, 2};
  float o4[3] = {0, 0, 0}, d4[3] = {0, 0, 1};
  xrt_consts(&c, o4, d4);
  xrt_tri_result_t result;
  CHECK(xrt_tri_test(&c, v0, v1, v2, 1, 0, 0, 0.0f, INFINITY, 0, &result) && result.t == 2.0f,
        "centre hit t=2");
  int front = result.front_face;
  CHECK(xrt_tri_test(&c, v0, v2, v1, 1, 0, 0, 0.0f, INFINITY, 0, &result) &&
            result.front_face != front, "winding flips facing");
  float e0[3] = {0, 0, 2}, e1[3] = {1, 0, 2}, e2[3] = {0, 1, 2}, e3[3] = {0, -1, 2};
  int first = xrt_tri_test(&c, e0, e1, e2, 1, 0, 0, 0.0f, INFINITY, 0, &result);
  int second = xrt_tri_test(&c, e0, e3, e1, 1, 0, 0, 0.0f, INFINITY, 0, &result);
  CHECK(first || second, "ray through a shared vertex hits one of the triangles");

  /* instance matrix check */
  float identity[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  xrt_ray_t ray = {{0, 0, 0}, {0, 0, 1}, 0, INFINITY, 0, 0, 0xFF, 0, 0};
  CHECK(xrt_inst_transform(identity, 1, &ray, ray.origin, ray.dir, &c) == 0, "identity");
  float singular[12] = {1, 2, 3, 0, 2, 4, 6, 0, 0, 0, 1, 0};
  CHECK(xrt_inst_transform(singular, 1, &ray, ray.origin, ray.dir, &c) == 2, "singular");
  float tiny_m[12] = {0x1p-40f, 0, 0, 0, 0, 0x1p-40f, 0, 0, 0, 0, 0x1p-40f, 0};
  CHECK(xrt_inst_transform(tiny_m, 1, &ray, ray.origin, ray.dir, &c) == 2, "P below 2^-100");
  float nan_m[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, NAN};
  CHECK(xrt_inst_transform(nan_m, 1, &ray, ray.origin, ray.dir, &c) == 2, "NaN element");
  CHECK(xrt_inst_transform(identity, 0, &ray, ray.origin, ray.dir, &c) == 1, "masked out");

  /* intake screening order */
  xrt_ray_t bad = ray;
  bad.origin[0] = NAN;
  bad.mask = 0;
  CHECK(xrt_intake_status(&bad) == XRT_BAD_ORIGIN, "origin before mask");
  bad = ray;
  bad.dir[0] = bad.dir[1] = bad.dir[2] = -0.0f;
  bad.tmin = -1;
  CHECK(xrt_intake_status(&bad) == XRT_ZERO_DIRECTION, "zero direction before interval");
  bad = ray;
  bad.tmin = -0.0f;
  CHECK(xrt_intake_status(&bad) == 0, "tmin -0 is good");
  bad.flags = XRT_RF_SKIP_TRIANGLES | XRT_RF_CULL_FRONT;
  CHECK(xrt_intake_status(&bad) == XRT_BAD_FLAGS, "skip triangles with cull");
}

/* DEQUANTIZATION */

/* FP32 addition under a directed rounding mode. Both operands are read
   through volatile, so the sum is formed between the mode changes. */
static float directed_sum(float a, float b, int up)
{
  volatile float x = a, y = b, sum;
  fesetround(up ? FE_UPWARD : FE_DOWNWARD);
  sum = x + y;
  fesetround(FE_TONEAREST);
  return sum;
}

/* Inside the FP32 normal range an XF sum rounded toward either infinity
   must equal the FP32 sum under the same rounding mode, because both keep 24
   bits of significand. */
static void test_dequant_against_float(void)
{
  CHECK(directed_sum(1.0f, 0x1p-30f, 0) == 1.0f && directed_sum(1.0f, 0x1p-30f, 1) == 1.0f + 0x1p-23f,
        "FP32 rounding modes take effect");
  uint64_t rng = 4711;
  long compared = 0;
  for (int i = 0; i < 1000000; i++) {
    float origin = random_normal(&rng, 40, 214);
    int e = (int)((xrt_bits(origin) >> 23) & 0xFF) - 127 - 40 + (int)(xrt_rand(&rng) % 48);
    if (e < -128)
      e = -128;
    if (e > 127)
      e = 127;
    int q = xrt_rand(&rng) % 256;
    if (i % 16 == 0)
      q = (i / 16) % 2 ? 255 : 1;
    for (int up = 0; up < 2; up++) {
      xf_t plane = xrt_dequant(origin, e, q, up);
      double exact = (double)origin + ldexp(q, e);
      float term = ldexpf((float)q, e);
      if (q == 0) {
        CHECK(plane == xrt_x(origin), "q = 0 keeps X(origin) %a", origin);
        continue;
      }
      if (fabs(exact) < 0x1p-126 || fabs(exact) >= 0x1p127 || isinf(term) || term == 0.0f)
        continue;
      float expect = directed_sum(origin, term, up);
      CHECK(xrt_xf_to_double(plane) == (double)expect, "dequant %a + %d x 2^%d %s: %a, %a expected",
            origin, q, e, up ? "up" : "down", xrt_xf_to_double(plane), expect);
      compared++;
    }
  }
  CHECK(compared > 1000000, "dequantization: only %ld sums compared", compared);
}

static void test_dequant_directed(void)
{
  /* the specification's examples */
  CHECK(xrt_xf_to_double(xrt_dequant(-1.0f, -30, 1, 0)) == -1.0, "-1 + 2^-30 down");
  CHECK(xrt_xf_to_double(xrt_dequant(-1.0f, -30, 1, 1)) == -1.0 + 0x1p-24, "-1 + 2^-30 up");
  CHECK(xrt_xf_to_double(xrt_dequant(0x1p30f, -10, 5, 0)) == 0x1p30, "2^30 + 5 x 2^-10 down");
  CHECK(xrt_xf_to_double(xrt_dequant(0x1p30f, -10, 4, 1)) == 0x1p30 + 128, "2^30 + 4 x 2^-10 up");

  /* zeros: q = 0 keeps the origin's sign, an exact cancellation is +0 */
  CHECK(xrt_dequant(-0.0f, 5, 0, 0) == xrt_x(-0.0f), "q = 0 on -0");
  CHECK(xrt_dequant(-3.0f, 0, 3, 0) == 0 && xrt_dequant(-3.0f, 0, 3, 1) == 0, "cancellation is +0");
  CHECK(xrt_xf_to_double(xrt_dequant(0.0f, -128, 255, 1)) == ldexp(255, -128), "q x 2^-128 exact");

  /* far beyond FP32 and past the 100-bit alignment of the adder */
  CHECK(xrt_xf_to_double(xrt_dequant(0x1p127f * 1.5f, 127, 255, 0)) == 0x1p127 * 1.5 + 0x1p127 * 255,
        "largest sum");
  CHECK(xrt_xf_to_double(xrt_dequant(0x1p100f, -128, 1, 0)) == 0x1p100, "tiny term down");
  CHECK(xrt_xf_to_double(xrt_dequant(0x1p100f, -128, 1, 1)) == 0x1p100 + 0x1p77, "tiny term up");
  CHECK(xrt_xf_to_double(xrt_dequant(-0x1p100f, -128, 1, 0)) == -0x1p100, "negative origin down");
  CHECK(xrt_xf_to_double(xrt_dequant(-0x1p100f, -128, 1, 1)) == -0x1p100 + 0x1p76, "negative origin up");
  CHECK(xrt_xf_to_double(xrt_dequant(xrt_f32(1), 127, 255, 1)) == ldexp(255, 127) + ldexp(1, 111),
        "subnormal origin up");
  CHECK(xrt_xf_to_double(xrt_dequant(xrt_f32(1), 127, 255, 0)) == ldexp(255, 127), "subnormal origin down");

  /* box test on the planes: the specification's inverted child is entered,
     the same child on an exact grid is not */
  xrt_wide_t node;
  memset(&node, 0, sizeof node);
  node.origin[0] = 0x1p30f;
  node.exp[0] = -10;
  node.valid = 1;
  node.q[0][0] = 5;
  node.q[3][0] = 4;
  node.q[4][0] = 1;
  node.q[5][0] = 1;
  xrt_consts_t c;
  float o[3] = {0x1p30f + 64.0f, 0.5f, 0.5f}, d[3] = {0.0f, 0.0f, 1.0f};
  xrt_consts(&c, o, d);
  xf_t t_enter;
  int errors = 0;
  CHECK(xrt_wide_box_test(&c, &node, 0, 0.0f, INFINITY, &t_enter, &errors), "inverted child entered");
  node.origin[0] = 0.0f;
  node.exp[0] = 0;
  o[0] = 4.5f;
  xrt_consts(&c, o, d);
  CHECK(!xrt_wide_box_test(&c, &node, 0, 0.0f, INFINITY, &t_enter, &errors), "exact inverted child");
  node.q[0][0] = 4;
  node.q[3][0] = 5;
  CHECK(xrt_wide_box_test(&c, &node, 0, 0.0f, INFINITY, &t_enter, &errors), "child on an exact grid");
  CHECK(errors == 0, "float64 self-check on wide children");
}

/* MOTION */

static int same_or_zero(float a, float b)
{
  return xrt_bits(a) == xrt_bits(b) || (a == 0.0f && b == 0.0f);
}

static void test_interpolation(void)
{
  float m0[12] = {1, -0.0f, 0.0f, 3.5f, 0.0f, -2, 0x1p-149f, -0.0f, 7, 0.0f, -0.0f, 1e30f};
  float m1[12] = {-0.0f, 0.0f, -0.0f, -3.5f, 0.0f, 4, -0x1p-149f, 0.0f, -7, 5, 0.0f, -1e30f};
  float m[12];
  float ends[3] = {0.0f, -0.0f, 1.0f};
  for (int e = 0; e < 3; e++) {
    float time = ends[e];
    xrt_interpolate(m0, m1, time, xrt_fsub(1.0f, time), m);
    const float *want = time == 1.0f ? m1 : m0;
    for (int i = 0; i < 12; i++)
      CHECK(same_or_zero(m[i], want[i]), "time %a element %d: %a, expected %a", time, i, m[i],
            want[i]);
  }

  /* zero signs: -0 + +0 is +0, and (-0 x w0) + (-0 x t) stays -0 */
  float z0[12] = {-0.0f}, z1[12] = {0.0f}, zz[12] = {-0.0f};
  xrt_interpolate(z0, z1, 0.0f, 1.0f, m);
  CHECK(xrt_bits(m[0]) == 0, "-0 at time 0 beside +0 gives +0");
  z1[0] = -0.0f;
  xrt_interpolate(z0, z1, 0.25f, 0.75f, m);
  CHECK(xrt_bits(m[0]) == 0x80000000u, "-0 and -0 give -0");
  xrt_interpolate(zz, zz, -0.0f, 1.0f, m);
  CHECK(xrt_bits(m[0]) == 0x00000000u, "-0 x 1 plus -0 x -0 is +0");

  /* 0 x infinity is NaN, so a non-finite element spoils every time */
  float inf0[12] = {INFINITY}, inf1[12] = {1}, nan1[12] = {1};
  nan1[0] = xrt_f32(0x7F800001u);
  float times[4] = {0.0f, 1.0f, 0.5f, -0.0f};
  for (int k = 0; k < 4; k++) {
    float w0 = xrt_fsub(1.0f, times[k]);
    xrt_interpolate(inf0, inf1, times[k], w0, m);
    CHECK(times[k] == 1.0f ? xrt_bits(m[0]) == FP32_QNAN : isinf(m[0]),
          "infinite M0 at time %a gives %a", times[k], m[0]);
    xrt_interpolate(inf1, inf0, times[k], w0, m);
    CHECK(times[k] == 0.0f ? xrt_bits(m[0]) == FP32_QNAN : isinf(m[0]),
          "infinite M1 at time %a gives %a", times[k], m[0]);
    xrt_interpolate(inf1, nan1, times[k], w0, m);
    CHECK(xrt_bits(m[0]) == FP32_QNAN, "NaN M1 at time %a gives the quiet NaN", times[k]);
  }

  /* rounded in FP32 in the order of the formula, never fused */
  uint64_t rng = 99;
  for (int n = 0; n < 100000; n++) {
    float a = random_normal(&rng, 100, 150), b = random_normal(&rng, 100, 150);
    float time = (float)xrt_unit(&rng);
    volatile float w0 = 1.0f - time;
    volatile float p = w0 * a, q = time * b;
    volatile float want = p + q;
    float one[12] = {a}, two[12] = {b};
    xrt_interpolate(one, two, time, w0, m);
    if (xrt_bits(m[0]) != xrt_bits(want)) {
      CHECK(0, "interpolation of %a and %a at %a: %a, expected %a", a, b, time, m[0], want);
      break;
    }
  }

  /* turn of the example at time 0.25 */
  float eye[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  float turn[12] = {0, -1, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0};
  float quarter[12] = {0.75f, -0.25f, 0, 0, 0.25f, 0.75f, 0, 0, 0, 0, 1, 0};
  xrt_interpolate(eye, turn, 0.25f, 0.75f, m);
  for (int i = 0; i < 12; i++)
    CHECK(m[i] == quarter[i], "turn at 0.25 element %d: %a", i, m[i]);

  /* The mirror pair is singular at 0.5 and at no FP32 neighbour. */
  float mirror[12] = {-1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  xrt_ray_t ray = {{0, 0, -5}, {0, 0, 1}, 0, INFINITY, 0, 0, 0xFF, 0, 0};
  xrt_consts_t c;
  for (int step = -3; step <= 3; step++) {
    float time = xrt_f32(0x3F000000u + step);
    xrt_interpolate(eye, mirror, time, xrt_fsub(1.0f, time), m);
    int result = xrt_inst_transform(m, 0xFF, &ray, ray.origin, ray.dir, &c);
    CHECK(result == (step == 0 ? 2 : 0), "mirror pair at %a: transform %d", time, result);
  }
  xrt_interpolate(eye, mirror, 0.0f, 1.0f, m);
  CHECK(xrt_inst_transform(m, 0xFF, &ray, ray.origin, ray.dir, &c) == 0, "mirror pair at 0");
  xrt_interpolate(eye, mirror, 1.0f, 0.0f, m);
  CHECK(xrt_inst_transform(m, 0xFF, &ray, ray.origin, ray.dir, &c) == 0, "mirror pair at 1");
}

static void test_time_intake(void)
{
  xrt_ray_t ray = {{0, 0, 0}, {0, 0, 1}, 0, INFINITY, 0, 0, 0xFF, 0, 0};
  static const uint32_t good[] = {0x00000000u, 0x80000000u, 0x00000001u, 0x3F000000u,
                                  0x3F7FFFFFu, 0x3F800000u};
  static const uint32_t bad[] = {0x7FC00000u, 0xFFC00000u, 0x7F800001u, 0xFF800001u,
                                 0x7F800000u, 0xFF800000u, 0x80000001u, 0xBF800000u,
                                 0x3F800001u, 0x7F7FFFFFu, 0xFF7FFFFFu};
  for (size_t k = 0; k < sizeof good / sizeof good[0]; k++) {
    ray.time = xrt_f32(good[k]);
    CHECK(xrt_intake_status(&ray) == 0, "time %08x accepted", good[k]);
  }
  for (size_t k = 0; k < sizeof bad / sizeof bad[0]; k++) {
    ray.time = xrt_f32(bad[k]);
    CHECK(xrt_intake_status(&ray) == XRT_BAD_TIME, "time %08x retired with BAD_TIME", bad[k]);
  }

  /* after BAD_FLAGS, before MASK_ZERO */
  xrt_ray_t both = ray;
  both.time = NAN;
  both.mask = 0;
  CHECK(xrt_intake_status(&both) == XRT_BAD_TIME, "bad time before a zero mask");
  both.flags = XRT_RF_CULL_BACK | XRT_RF_CULL_FRONT;
  CHECK(xrt_intake_status(&both) == XRT_BAD_FLAGS, "bad flags before a bad time");
  both = ray;
  both.time = -1.0f;
  both.tmin = 2;
  both.tmax = 1;
  CHECK(xrt_intake_status(&both) == XRT_BAD_INTERVAL, "bad interval before a bad time");
  CHECK(!strcmp(xrt_status_name(XRT_BAD_TIME), "BAD_TIME") &&
            xrt_status_code("BAD_TIME") == XRT_BAD_TIME, "BAD_TIME name");

  /* retired at intake with one event of code 16 */
  static xrt_walk_t w;
  xrt_env_t env = {0};
  xrt_resp_t final;
  ray.time = INFINITY;
  xrt_walk_ray(&w, &env, &ray, 1, NULL, 0, &final);
  CHECK(final.status == XRT_BAD_TIME && !final.hit && w.visits == 0, "bad time walk");
  CHECK(w.num_events == 1 && w.events[0].code == XRT_BAD_TIME && w.events[0].info == 0,
        "bad time event");
}

/* Every pose that the transform accepts, at random FP32 times, must put the
   BLAS box inside the instance box. The world corners come from a float64
   inverse of the interpolated FP32 matrix. */
static void test_motion_box(void)
{
  uint64_t rng = 4711;
  long checked = 0, open = 0;
  float blas_lo[3] = {-1, -0.5f, -0.25f}, blas_hi[3] = {1, 0.5f, 0.75f};
  xrt_ray_t ray = {{0, 0, 0}, {0, 0, 1}, 0, INFINITY, 0, 0, 0xFF, 0, 0};
  for (int n = 0; n < 400; n++) {
    float m0[12], m1[12];
    double spread = (n % 4 == 0) ? 2.0 : 0.3;
    for (int i = 0; i < 12; i++) {
      double diagonal = (i == 0 || i == 5 || i == 10) ? 1.0 : 0.0;
      m0[i] = (float)(diagonal + (xrt_unit(&rng) - 0.5) * (i % 4 == 3 ? 20 : 0.8));
      m1[i] = (float)(m0[i] + (xrt_unit(&rng) - 0.5) * spread * (i % 4 == 3 ? 5 : 1));
    }
    float lo[3], hi[3];
    int result = xrt_instance_box(m0, m1, 1, blas_lo, blas_hi, lo, hi);
    if (result) {
      open++;
      continue;
    }
    for (int k = 0; k < 300; k++) {
      float time = k < 2 ? (float)k : (float)xrt_unit(&rng);
      float m[12];
      xrt_consts_t c;
      xrt_interpolate(m0, m1, time, xrt_fsub(1.0f, time), m);
      if (xrt_inst_transform(m, 0xFF, &ray, ray.origin, ray.dir, &c))
        continue;
      double a[3][3], det;
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++)
          a[i][j] = m[4 * i + j];
      det = a[0][0] * (a[1][1] * a[2][2] - a[1][2] * a[2][1]) -
            a[0][1] * (a[1][0] * a[2][2] - a[1][2] * a[2][0]) +
            a[0][2] * (a[1][0] * a[2][1] - a[1][1] * a[2][0]);
      for (int corner = 0; corner < 8; corner++) {
        double q[3] = {(corner & 1) ? blas_hi[0] : blas_lo[0],
                       (corner & 2) ? blas_hi[1] : blas_lo[1],
                       (corner & 4) ? blas_hi[2] : blas_lo[2]};
        double r[3] = {q[0] - m[3], q[1] - m[7], q[2] - m[11]};
        for (int axis = 0; axis < 3; axis++) {
          double b[3][3];
          memcpy(b, a, sizeof b);
          for (int i = 0; i < 3; i++)
            b[i][axis] = r[i];
          double p = (b[0][0] * (b[1][1] * b[2][2] - b[1][2] * b[2][1]) -
                      b[0][1] * (b[1][0] * b[2][2] - b[1][2] * b[2][0]) +
                      b[0][2] * (b[1][0] * b[2][1] - b[1][1] * b[2][0])) / det;
          if (!(lo[axis] <= p && p <= hi[axis])) {
            CHECK(0, "motion box %d at time %a: corner %d axis %d at %g outside [%g, %g]", n, time,
                  corner, axis, p, lo[axis], hi[axis]);
            return;
          }
        }
      }
      checked++;
    }
  }
  CHECK(checked > 50000 && open > 10, "motion box: %ld poses checked, %ld unbounded", checked,
        open);
}

/* Hand-built scene: line 1 an FP32 TLAS node with one instance child,
   line 2 the record, line 3 one triangle of the BLAS. */
typedef struct {
  uint8_t lines[4][128];
} tiny_scene_t;

static int tiny_read(void *context, uint32_t line, uint8_t data[128])
{
  tiny_scene_t *scene = context;
  if (line < 4)
    memcpy(data, scene->lines[line], 128);
  else
    memset(data, 0, 128);
  return 0;
}

static void put32(uint8_t *p, uint32_t value) { memcpy(p, &value, 4); }
static void putf(uint8_t *p, float value) { put32(p, xrt_bits(value)); }

static void tiny_build(tiny_scene_t *scene, const float m0[12], const float m1[12],
                       const float tri[3][3], const float lo[3], const float hi[3])
{
  memset(scene, 0, sizeof *scene);
  uint8_t *node = scene->lines[1];
  for (int s = 0; s < 4; s++)
    for (int a = 0; a < 3; a++) {
      putf(&node[16 * a + 4 * s], s ? INFINITY : lo[a]);
      putf(&node[48 + 16 * a + 4 * s], s ? -INFINITY : hi[a]);
    }
  put32(&node[96], (3u << 30) | XRT_INST_MOTION | 2);
  uint8_t *record = scene->lines[2];
  for (int i = 0; i < 12; i++) {
    putf(&record[4 * i], m0[i]);
    putf(&record[64 + 4 * i], m1[i]);
  }
  put32(&record[48], (1u << 30) | 3);
  record[52] = 0xFF;
  record[56] = 0x5A;
  uint8_t *leaf = scene->lines[3];
  for (int k = 0; k < 3; k++)
    for (int a = 0; a < 3; a++)
      putf(&leaf[12 * k + 4 * a], tri[k][a]);
  put32(&leaf[36], 77);
  put32(&leaf[40], 1);
}

/* Walk and brute force of one ray over a tiny scene */
static void tiny_ray(tiny_scene_t *scene, const float origin[3], float time, int *status,
                     float *t, int *brute_hits, float *brute_t, xrt_walk_t *w)
{
  xrt_env_t env = {0};
  env.read_line = tiny_read;
  env.context = scene;
  env.window_lines = 4;
  env.visit_limit = 100;
  env.stack_limit = XRT_STACK_SPEC;
  env.shader_cmd = -1;
  xrt_ray_t ray = {{origin[0], origin[1], origin[2]}, {0, 0, -1}, 0, INFINITY, time, 0, 0xFF,
                   (uint32_t)1, 7};
  xrt_resp_t final;
  xrt_walk_ray(w, &env, &ray, 1, NULL, 0, &final);
  *status = final.status;
  *t = final.fields.t;
  *brute_t = 0;
  *brute_hits = xrt_brute_force(&env, &ray, brute_t);
}

static void test_turn_scene(void)
{
  static xrt_walk_t w;
  float eye[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  float turn[12] = {0, -1, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0};
  float tri[3][3] = {{0.9f, -0.1f, 0}, {1.1f, -0.1f, 0}, {1.0f, 0.1f, 0}};
  float blas_lo[3] = {0.9f, -0.1f, 0}, blas_hi[3] = {1.1f, 0.1f, 0};
  float lo[3], hi[3];
  CHECK(xrt_instance_box(eye, turn, 1, blas_lo, blas_hi, lo, hi) == 0, "turn box is bounded");
  float point[3] = {1.2f, -0.4f, 0};
  for (int a = 0; a < 3; a++)
    CHECK(lo[a] <= point[a] && point[a] <= hi[a], "turn box holds the pose at 0.25, axis %d", a);

  /* the union of the end poses misses the point */
  float end_lo[3] = {-0.1f, -1.1f, 0}, end_hi[3] = {1.1f, 0.1f, 0};
  CHECK(point[0] > end_hi[0], "the point lies outside the end poses");

  tiny_scene_t scene;
  int status, hits;
  float t, brute_t;
  float origin[3] = {1.2f, -0.4f, 5};
  tiny_build(&scene, eye, turn, tri, lo, hi);
  tiny_ray(&scene, origin, 0.25f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_HIT && hits == 1 && t == brute_t && t == 5.0f,
        "turn at 0.25: walk %s t=%a, brute force %d hits t=%a", xrt_status_name(status), t, hits,
        brute_t);
  CHECK(w.hit.inst_valid && w.hit.inst_id == 4 && w.hit.user_id == 0x5A && w.motion_entered == 1,
        "turn hit under motion record line 2, instance index 4");
  tiny_ray(&scene, origin, 0.0f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_MISS && hits == 0, "turn at time 0 misses the point");
  float start[3] = {1.0f, 0.0f, 5};
  tiny_ray(&scene, start, -0.0f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_HIT && hits == 1, "turn at time -0 hits at the start pose");
  float end[3] = {0.0f, -1.0f, 5};
  tiny_ray(&scene, end, 1.0f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_HIT && hits == 1, "turn at time 1 hits at the end pose");

  /* With the end-pose box the walk misses what brute force finds, which
     is what the bound over every time prevents. */
  tiny_build(&scene, eye, turn, tri, end_lo, end_hi);
  tiny_ray(&scene, origin, 0.25f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_MISS && hits == 1, "end-pose box: walk %s, brute force %d hits",
        xrt_status_name(status), hits);
}

static void test_mirror_scene(void)
{
  static xrt_walk_t w;
  float eye[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  float mirror[12] = {-1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
  float tri[3][3] = {{-0.1f, -0.1f, 0}, {0.1f, -0.1f, 0}, {0, 0.1f, 0}};
  float blas_lo[3] = {-0.1f, -0.1f, 0}, blas_hi[3] = {0.1f, 0.1f, 0};
  float lo[3], hi[3];
  CHECK(xrt_instance_box(eye, mirror, 1, blas_lo, blas_hi, lo, hi) == 1 && isinf(lo[0]) &&
            isinf(hi[0]) && lo[0] < 0, "mirror pair box is unbounded");
  CHECK(xrt_instance_box(eye, eye, 1, blas_lo, blas_hi, lo, hi) == 0 && lo[0] <= -0.1f &&
            hi[0] >= 0.1f, "equal matrices give a bounded box");
  float spoiled[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, NAN};
  CHECK(xrt_instance_box(eye, spoiled, 1, blas_lo, blas_hi, lo, hi) == -1, "NaN in M1");
  float flat[12] = {0};
  CHECK(xrt_instance_box(eye, flat, 1, blas_lo, blas_hi, lo, hi) == 1, "zero M1 is singular at 1");

  float open_lo[3] = {-INFINITY, -INFINITY, -INFINITY}, open_hi[3] = {INFINITY, INFINITY, INFINITY};
  tiny_scene_t scene;
  tiny_build(&scene, eye, mirror, tri, open_lo, open_hi);
  int status, hits;
  float t, brute_t;

  /* Next to 0.5, m00 is +-2^-24 or 2^-23, so world x 2^19 lands inside the
     triangle. */
  float far[3] = {0x1p19f, -0.05f, 5};
  for (int step = -1; step <= 1; step += 2) {
    float time = xrt_f32(0x3F000000u + step);
    tiny_ray(&scene, far, time, &status, &t, &hits, &brute_t, &w);
    CHECK(status == XRT_HIT && hits == 1 && t == brute_t,
          "mirror pair at %a: walk %s, brute force %d hits", time, xrt_status_name(status), hits);
  }
  float centre[3] = {0, 0, 5};
  tiny_ray(&scene, centre, 0.5f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_MISS && hits == 0 && w.num_events == 1 &&
            w.events[0].code == XRT_BAD_MATRIX && w.events[0].info == 4 && w.motion_bad == 1,
        "mirror pair at 0.5 is a BAD_MATRIX miss with instance index 4");
  tiny_ray(&scene, centre, 0.0f, &status, &t, &hits, &brute_t, &w);
  CHECK(status == XRT_HIT && hits == 1, "mirror pair at 0 hits");
}

/* STACK LIMIT */

static void cfg_set(xrt_cfg_t *cfg, const char *key, const char *value)
{
  snprintf(cfg->key[cfg->count], sizeof cfg->key[0], "%s", key);
  snprintf(cfg->value[cfg->count], sizeof cfg->value[0], "%s", value);
  cfg->count++;
}

typedef struct {
  xrt_cfg_t cfg;
  xrt_scene_t scene;
  xrt_rayset_t rays;
  xrt_env_t env;
} setup_t;

static void setup_open(setup_t *t)
{
  xrt_scene_build(&t->scene, &t->cfg);
  xrt_rays_build(&t->rays, &t->scene, &t->cfg);
  xrt_scene_env(&t->env, &t->scene, &t->cfg);
}

static void setup_close(setup_t *t)
{
  free(t->rays.rays);
  xrt_scene_free(&t->scene);
}

/* Expected walks worked out by hand from the deep chain: 100 nodes, the
   pushed children of nodes 83 to 86 procedural. A ray that pushes three a
   node holds 255 entries after node 84, keeps the farthest child of node 85
   and drops the rest. */
static void test_deep_chain(int cmd, int first_hit)
{
  static const uint32_t marked[] = {0xD0000, 0x5503, 0x5401, 0x5402, 0x5403, 0x5301, 0x5302, 0x5303};
  static const uint32_t unmarked[] = {0xD0000, 0x5601, 0x5501, 0x5401, 0x5301};
  setup_t t = {0};
  char text[16];
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "deep");
  cfg_set(&t.cfg, "deep_length", "100");
  cfg_set(&t.cfg, "deep_proc_first", "83");
  cfg_set(&t.cfg, "deep_proc", "4");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "32");
  snprintf(text, sizeof text, "%d", cmd);
  cfg_set(&t.cfg, "shader_cmd", text);
  snprintf(text, sizeof text, "%d", first_hit ? XRT_RF_TERMINATE_ON_FIRST_HIT : 0);
  cfg_set(&t.cfg, "chain_flags", text);
  setup_open(&t);

  static xrt_walk_t w;
  xrt_resp_t cands[64], final;
  int seen[2] = {0, 0};
  for (int i = 0; i < t.rays.count; i++) {
    int count = xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 64, &final);
    int overflow = w.max_depth == 256;
    seen[overflow]++;
    CHECK(overflow ? w.dropped_pushes == 2 + 3 * 14 : w.dropped_pushes == 0 && w.max_depth == 100,
          "deep chain ray %d: %u pushes dropped, depth %d", i, w.dropped_pushes, w.max_depth);
    int expect_cands = !first_hit && cmd != XRT_CMD_END ? (overflow ? 8 : 5) : 1;
    const uint32_t *ids = overflow ? marked : unmarked;
    CHECK(count == expect_cands, "deep chain ray %d: %d candidates, %d expected", i, count,
          expect_cands);
    for (int k = 0; k < count && k < expect_cands; k++)
      CHECK(cands[k].fields.prim_id == ids[k], "deep chain ray %d: candidate %d is %x, %x expected",
            i, k, cands[k].fields.prim_id, ids[k]);
    int want = overflow ? XRT_STACK_OVERFLOW : XRT_HIT;
    CHECK(final.status == want && final.hit == !overflow,
          "deep chain ray %d (command %d, first hit %d): %s hit %d, %s expected", i, cmd, first_hit,
          xrt_status_name(final.status), final.hit, xrt_status_name(want));
    if (overflow)
      CHECK(final.fields.t == 0 && final.fields.prim_id == 0, "deep chain ray %d: hit fields kept", i);
    if (cmd == XRT_CMD_IGNORE && !first_hit)
      CHECK(w.visits == (overflow ? 100 + 1 + 249u : 100 + 1 + 96u), "deep chain ray %d: %u visits", i,
            w.visits);
  }
  CHECK(seen[0] && seen[1], "deep chain: %d rays in range, %d overflowing", seen[0], seen[1]);
  setup_close(&t);
}

/* Two lead nodes, then a loop of two nodes that pushes three entries a trip:
   1,000 visits make 499 trips, which push 1,497 entries and keep 256. */
static void test_loop(void)
{
  setup_t t = {0};
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "loop");
  cfg_set(&t.cfg, "loop_lead", "2");
  cfg_set(&t.cfg, "loop_length", "2");
  cfg_set(&t.cfg, "loop_pushes", "3");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "4");
  cfg_set(&t.cfg, "visit_limit", "1000");
  setup_open(&t);
  static xrt_walk_t w;
  xrt_resp_t cands[4], final;
  for (int i = 0; i < t.rays.count; i++) {
    xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 4, &final);
    CHECK(final.status == XRT_VISIT_LIMIT && w.visits == 1000 && w.dropped_pushes == 1497 - 256,
          "loop ray %d: %s after %u visits, %u pushes dropped", i, xrt_status_name(final.status),
          w.visits, w.dropped_pushes);
  }
  setup_close(&t);
}

/* Expected walks of the wide deep chain: 40 nodes that push seven lanes or
   only lane 1, the pushed children of nodes 35 to 37 procedural. A ray that
   pushes seven a node holds 252 entries after node 35, keeps lanes 7 to 4 of
   node 36 and drops 3 + 3 x 7 pushes. */
static void test_wide_deep_chain(int cmd, int first_hit)
{
  static const uint32_t marked[] = {0xD0000, 0x2404, 0x2405, 0x2406, 0x2407, 0x2301,
                                    0x2302,  0x2303, 0x2304, 0x2305, 0x2306, 0x2307};
  static const uint32_t unmarked[] = {0xD0000, 0x2501, 0x2401, 0x2301};
  setup_t t = {0};
  char text[16];
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "deep");
  cfg_set(&t.cfg, "tlas_format", "wide");
  cfg_set(&t.cfg, "deep_length", "40");
  cfg_set(&t.cfg, "deep_pushes", "7");
  cfg_set(&t.cfg, "deep_proc_first", "35");
  cfg_set(&t.cfg, "deep_proc", "3");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "32");
  snprintf(text, sizeof text, "%d", cmd);
  cfg_set(&t.cfg, "shader_cmd", text);
  snprintf(text, sizeof text, "%d", first_hit ? XRT_RF_TERMINATE_ON_FIRST_HIT : 0);
  cfg_set(&t.cfg, "chain_flags", text);
  setup_open(&t);

  static xrt_walk_t w;
  xrt_resp_t cands[64], final;
  int seen[2] = {0, 0};
  for (int i = 0; i < t.rays.count; i++) {
    int count = xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 64, &final);
    int overflow = w.max_depth == 256;
    seen[overflow]++;
    CHECK(overflow ? w.dropped_pushes == 3 + 3 * 7 && w.max_pushes == 7
                   : w.dropped_pushes == 0 && w.max_depth == 40 && w.max_pushes == 1,
          "wide deep chain ray %d: %u pushes dropped, depth %d, %d pushes at most", i,
          w.dropped_pushes, w.max_depth, w.max_pushes);
    CHECK(w.wide_nodes >= 40 && w.self_check_errors == 0, "wide deep chain ray %d: %u wide nodes",
          i, w.wide_nodes);
    int expect_cands = !first_hit && cmd != XRT_CMD_END ? (overflow ? 12 : 4) : 1;
    const uint32_t *ids = overflow ? marked : unmarked;
    CHECK(count == expect_cands, "wide deep chain ray %d: %d candidates, %d expected", i, count,
          expect_cands);
    for (int k = 0; k < count && k < expect_cands; k++)
      CHECK(cands[k].fields.prim_id == ids[k],
            "wide deep chain ray %d: candidate %d is %x, %x expected", i, k,
            cands[k].fields.prim_id, ids[k]);
    int want = overflow ? XRT_STACK_OVERFLOW : XRT_HIT;
    CHECK(final.status == want && final.hit == !overflow,
          "wide deep chain ray %d (command %d, first hit %d): %s hit %d, %s expected", i, cmd,
          first_hit, xrt_status_name(final.status), final.hit, xrt_status_name(want));
    if (cmd == XRT_CMD_IGNORE && !first_hit)
      CHECK(w.visits == (overflow ? 40 + 1 + 35 * 7u : 40 + 1 + 37u),
            "wide deep chain ray %d: %u visits", i, w.visits);
  }
  CHECK(seen[0] && seen[1], "wide deep chain: %d rays in range, %d overflowing", seen[0], seen[1]);
  setup_close(&t);
}

/* Two lead nodes, then one wide node whose nearest lane is itself and which
   pushes seven entries a trip: 1,000 visits make 998 trips. */
static void test_wide_loop(void)
{
  setup_t t = {0};
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "loop");
  cfg_set(&t.cfg, "tlas_format", "wide");
  cfg_set(&t.cfg, "loop_lead", "2");
  cfg_set(&t.cfg, "loop_length", "1");
  cfg_set(&t.cfg, "loop_pushes", "7");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "4");
  cfg_set(&t.cfg, "visit_limit", "1000");
  setup_open(&t);
  static xrt_walk_t w;
  xrt_resp_t cands[4], final;
  for (int i = 0; i < t.rays.count; i++) {
    xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 4, &final);
    CHECK(final.status == XRT_VISIT_LIMIT && w.visits == 1000 && w.max_depth == 256 &&
              w.dropped_pushes == 7 * 998 - 256 && w.wide_nodes == 1000,
          "wide loop ray %d: %s after %u visits, %u pushes dropped", i,
          xrt_status_name(final.status), w.visits, w.dropped_pushes);
  }
  setup_close(&t);
}

/* SPILL BLOCKS OUTSIDE THE WINDOW */

/* Deep chain without procedural leaves. A ray that pushes p entries a node
   pushes entry 8 x (k + 2), which writes block k, at node 8 x (k + 2) / p,
   and ends with WINDOW at the next node when block k lies outside. */
static void test_spill_chain(void)
{
  setup_t t = {0};
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "deep");
  cfg_set(&t.cfg, "deep_length", "100");
  cfg_set(&t.cfg, "deep_pushes", "3");
  cfg_set(&t.cfg, "deep_wide", "1");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "16");
  cfg_set(&t.cfg, "shader_cmd", "1");
  setup_open(&t);

  static xrt_walk_t w;
  xrt_resp_t cands[64], final;
  int faults = 0;
  for (int i = 0; i < t.rays.count; i++) {
    xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 64, &final);
    int pushes = w.max_depth == 256 ? 3 : 1;
    CHECK(w.fault == XRT_FAULT_NONE && w.spilled == (pushes == 3 ? 0x3FFFFFFFu : 0x7FFu),
          "spill chain ray %d: fault %d, blocks %08x written", i, w.fault, w.spilled);
    for (int k = 0; k < 32; k++) {
      xrt_env_t env = t.env;
      env.spill_outside = ~0u << k;
      xrt_walk_ray(&w, &env, &t.rays.rays[i], 7, cands, 64, &final);
      int node = 8 * (k + 2) / pushes;
      if (node >= 100 || (pushes == 3 && node >= 85)) {
        CHECK(w.fault == XRT_FAULT_NONE && final.status != XRT_WINDOW,
              "spill chain ray %d, blocks from %d outside: fault %d, %s", i, k, w.fault,
              xrt_status_name(final.status));
        continue;
      }
      faults++;
      CHECK(w.fault == XRT_FAULT_ENDED && w.fault_block == k && !w.fault_at_entry &&
            w.fault_kind == XRT_VISIT_BOX && final.status == XRT_WINDOW && !final.hit &&
            w.visits == (uint32_t)node + 2 && w.visit_count[0] == (uint32_t)node + 2 &&
            w.spilled_before_fault == (1u << k) - 1 && w.num_events == 1 &&
            w.events[0].code == XRT_WINDOW && w.events[0].info == 0,
            "spill chain ray %d, blocks from %d outside: fault %d block %d, %s after %u visits, "
            "%u expected", i, k, w.fault, w.fault_block, xrt_status_name(final.status), w.visits,
            node + 2);
    }
  }
  CHECK(faults > 0, "spill chain: no ray met a block outside the window");
  setup_close(&t);
}

/* A chain of 22 nodes into an instance. A ray that pushes two entries a node
   writes blocks 0 to 3 and enters the BLAS at TLAS depth 43 with its base at
   48. The BLAS root's first push writes block 4, and the ray ends at the
   leaf line. One that pushes one entry writes block 0 and enters at depth
   21, so the BLAS root writes block 1. */
static void test_spill_blas_entry(void)
{
  setup_t t = {0};
  cfg_set(&t.cfg, "seed", "7");
  cfg_set(&t.cfg, "scene", "deep");
  cfg_set(&t.cfg, "deep_length", "22");
  cfg_set(&t.cfg, "deep_pushes", "2");
  cfg_set(&t.cfg, "deep_wide", "1");
  cfg_set(&t.cfg, "deep_instance", "1");
  cfg_set(&t.cfg, "ray_kind", "chain");
  cfg_set(&t.cfg, "rays", "16");
  cfg_set(&t.cfg, "shader_cmd", "1");
  setup_open(&t);

  static xrt_walk_t w;
  xrt_resp_t cands[64], final;
  int seen[2] = {0, 0};
  for (int i = 0; i < t.rays.count; i++) {
    xrt_walk_ray(&w, &t.env, &t.rays.rays[i], 7, cands, 64, &final);
    int two = w.spilled == 0x1F;
    seen[two]++;
    CHECK(w.spilled == (two ? 0x1Fu : 0x3u), "BLAS entry ray %d: blocks %08x written", i, w.spilled);
    int entry_block = two ? 4 : 1;
    for (int k = 0; k <= entry_block + 1; k++) {
      xrt_env_t env = t.env;
      env.spill_outside = ~0u << k;
      xrt_walk_ray(&w, &env, &t.rays.rays[i], 7, cands, 64, &final);
      if (k > entry_block) {
        CHECK(w.fault == XRT_FAULT_NONE, "BLAS entry ray %d, blocks from %d outside: fault %d", i,
              k, w.fault);
        continue;
      }
      int at_entry = k == entry_block;
      uint32_t visits = at_entry ? 22 + 1 + 1 + 1 : (uint32_t)(8 * (k + 2) / (two ? 2 : 1)) + 2;
      CHECK(w.fault == XRT_FAULT_ENDED && w.fault_block == k && w.fault_at_entry == at_entry &&
            final.status == XRT_WINDOW && w.visits == visits &&
            w.visit_count[2] == (at_entry ? 1u : 0u) && w.visit_count[1] == (at_entry ? 1u : 0u) &&
            w.fault_kind == (at_entry ? XRT_VISIT_TRI : XRT_VISIT_BOX),
            "BLAS entry ray %d, blocks from %d outside: fault %d block %d at entry %d, %s after "
            "%u visits, %u expected", i, k, w.fault, w.fault_block, w.fault_at_entry,
            xrt_status_name(final.status), w.visits, visits);
    }
  }
  CHECK(seen[0] && seen[1], "BLAS entry: %d rays pushing one entry, %d pushing two", seen[0], seen[1]);
  setup_close(&t);
}

static void test_stack_limit(void)
{
  for (int cmd = XRT_CMD_ACCEPT; cmd <= XRT_CMD_END; cmd++)
    for (int first_hit = 0; first_hit < 2; first_hit++) {
      test_deep_chain(cmd, first_hit);
      test_wide_deep_chain(cmd, first_hit);
    }
  test_loop();
  test_wide_loop();
  test_spill_chain();
}

/* ORIENTED NODES */

static const int16_t ROT_45[9] = {11585, 11585, 0, -11585, 11585, 0, 0, 0, 16384};
static const int16_t ROT_IDENTITY[9] = {16384, 0, 0, 0, 16384, 0, 0, 0, 16384};
static const xf_t XF_SIGN_BIT = (xf_t)1 << 33;

static double xd(xf_t a) { return xrt_xf_to_double(a); }

/* Exact bits of an FP32 value in XF, for comparing with FP32 arithmetic */
static int same_xf(xf_t a, float b) { return a == xrt_x(b); }

/* Child 0 of a node with the planes [lo, lo + q x 2^e] on each rotated axis */
static void oriented_node(xrt_wide_t *node, const int16_t rot[9], const float lo[3],
                          const int e[3], const int q[3])
{
  memset(node, 0, sizeof *node);
  for (int a = 0; a < 3; a++) {
    node->origin[a] = lo[a];
    node->exp[a] = (int8_t)e[a];
    node->q[3 + a][0] = (uint8_t)q[a];
  }
  node->valid = 1;
  memcpy(node->rot, rot, sizeof node->rot);
  node->flags = XRT_WIDE_ORIENTED;
}

static int oriented_test(const xrt_wide_t *node, int child, const float o[3], const float d[3],
                         float tmin, float t_best, xf_t *t_enter, int *errors)
{
  xrt_consts_t c;
  xrt_rotated_t rotated;
  xrt_consts(&c, o, d);
  xrt_rotate(&rotated, node->rot, o, d);
  return xrt_oriented_box_test(&c, &rotated, node, child, tmin, t_best, t_enter, errors);
}

/* Float64 slab test of the ray rotated by the exact entries, written apart
   from the model's own check */
static int slab_rotated64(const int16_t rot[9], const float o[3], const float d[3],
                          const double lo[3], const double hi[3], float tmin, float t_best)
{
  double enter = tmin, leave = t_best;
  for (int a = 0; a < 3; a++) {
    double r0 = rot[3 * a] / 16384.0, r1 = rot[3 * a + 1] / 16384.0, r2 = rot[3 * a + 2] / 16384.0;
    double origin = r0 * o[0] + r1 * o[1] + r2 * o[2];
    double dir = r0 * d[0] + r1 * d[1] + r2 * d[2];
    if (dir == 0) {
      if (origin < lo[a] || origin > hi[a])
        return 0;
      continue;
    }
    double near = dir > 0 ? lo[a] : hi[a], far = dir > 0 ? hi[a] : lo[a];
    enter = fmax(enter, (near - origin) / dir);
    leave = fmin(leave, (far - origin) / dir);
  }
  return enter <= leave;
}

static float rot_row_float(const int16_t row[3], const float v[3])
{
  float p0 = (float)(ldexp(row[0], -14) * v[0]);
  float p1 = (float)(ldexp(row[1], -14) * v[1]);
  float p2 = (float)(ldexp(row[2], -14) * v[2]);
  return (p0 + p1) + p2;
}

static void random_rotation(uint64_t *rng, int16_t rot[9])
{
  double q[4], norm = 0;
  for (int k = 0; k < 4; k++) {
    q[k] = xrt_unit(rng) - 0.5;
    norm += q[k] * q[k];
  }
  norm = sqrt(norm);
  double w = q[0] / norm, x = q[1] / norm, y = q[2] / norm, z = q[3] / norm;
  double m[9] = {1 - 2 * (y * y + z * z), 2 * (x * y - w * z),     2 * (x * z + w * y),
                 2 * (x * y + w * z),     1 - 2 * (x * x + z * z), 2 * (y * z - w * x),
                 2 * (x * z - w * y),     2 * (y * z + w * x),     1 - 2 * (x * x + y * y)};
  for (int k = 0; k < 9; k++) {
    long value = lround(m[k] * 16384);
    rot[k] = (int16_t)(value > 32767 ? 32767 : value < -32768 ? -32768 : value);
  }
}

/* R of one of six kinds: rotation, random entries, signed permutation, the
   45 degree turn, singular, zero */
static int random_matrix(uint64_t *rng, int16_t rot[9])
{
  int kind = (int)(xrt_rand(rng) % 6);
  memset(rot, 0, 9 * sizeof rot[0]);
  switch (kind) {
  case 0:
    random_rotation(rng, rot);
    break;
  case 1:
    for (int k = 0; k < 9; k++)
      rot[k] = (int16_t)xrt_rand(rng);
    break;
  case 2: {
    int first = (int)(xrt_rand(rng) % 3), shift = 1 + (int)(xrt_rand(rng) % 2);
    for (int a = 0; a < 3; a++)
      rot[3 * a + (first + a * shift) % 3] = (xrt_rand(rng) & 1) ? 16384 : -16384;
    break;
  }
  case 3:
    memcpy(rot, ROT_45, sizeof ROT_45);
    break;
  case 4:
    random_rotation(rng, rot);
    memcpy(&rot[3 * (xrt_rand(rng) % 3)], &rot[3 * (xrt_rand(rng) % 3)], 3 * sizeof rot[0]);
    if (xrt_rand(rng) & 1)
      memset(&rot[3 * (xrt_rand(rng) % 3)], 0, 3 * sizeof rot[0]);
    break;
  default:
    break;
  }
  return kind;
}

/* A component of magnitude 2^lo_exp to 2^hi_exp, or a zero of either sign */
static float random_component(uint64_t *rng, int lo_exp, int hi_exp, int zero_chance)
{
  if ((int)(xrt_rand(rng) % 100) < zero_chance)
    return (xrt_rand(rng) & 1) ? -0.0f : 0.0f;
  float value = ldexpf((float)(1.0 + xrt_unit(rng)),
                       lo_exp + (int)(xrt_rand(rng) % (uint32_t)(hi_exp - lo_exp + 1)));
  return (xrt_rand(rng) & 1) ? -value : value;
}

/* XF reciprocal against its two neighbours by exact products: q must be the
   nearest XF number to 1/x, ties to the even significand. */
static int rcp_nearest(xf_t x, xf_t q)
{
  double xv = fabs(xd(x)), qv = fabs(xd(q));
  int e;
  double f = frexp(qv, &e);
  double ulp = ldexp(1, e - 24);
  double below = f == 0.5 ? qv - ulp / 2 : qv - ulp, above = qv + ulp;
  double error = fabs(1 - xv * qv);
  double error_below = fabs(1 - xv * below), error_above = fabs(1 - xv * above);
  int even = ((uint32_t)ldexp(f, 24) & 1) == 0;
  if ((x ^ q) & XF_SIGN_BIT)
    return 0;
  if (error > error_below || error > error_above)
    return 0;
  if ((error == error_below || error == error_above) && !even)
    return 0;
  return 1;
}

static void test_oriented_arithmetic(void)
{
  /* entries convert exactly, over the whole range */
  CHECK(xd(xrt_rot_entry((int16_t)0x8000)) == -2.0, "entry 0x8000 is -2");
  CHECK(xd(xrt_rot_entry(0x7FFF)) == 2.0 - 0x1p-14, "entry 0x7FFF is 2 - 2^-14");
  CHECK(xrt_rot_entry(0) == 0, "entry 0 is +0");
  CHECK(xd(xrt_rot_entry(-1)) == -0x1p-14, "entry -1 is -2^-14");
  CHECK(xd(xrt_rot_entry(11585)) == 11585 / 16384.0, "entry 11585");
  for (int k = -32768; k < 32768; k++)
    if (xd(xrt_rot_entry((int16_t)k)) != k / 16384.0) {
      CHECK(0, "entry %d converts to %a", k, xd(xrt_rot_entry((int16_t)k)));
      break;
    }

  /* bounds from the exponent of the largest component */
  float unit_x[3] = {1, 0, 0}, zeros[3] = {-0.0f, 0.0f, -0.0f}, mixed[3] = {3, -5, 1};
  float tiny[3] = {xrt_f32(1), 0, -0.0f}, sub[3] = {0, xrt_f32(0x00400000), xrt_f32(3)};
  float big[3] = {-FLT_MAX, 1, 0};
  CHECK(xd(xrt_rot_bound(unit_x)) == 0x1p-18, "bound of (1, 0, 0) is 2^-18");
  CHECK(xrt_rot_bound(zeros) == 0, "bound of a zero vector is +0, whatever the signs");
  CHECK(xd(xrt_rot_bound(mixed)) == 0x1p-16, "bound of (3, -5, 1): 5 is in [2^2, 2^3), so 2^-16");
  CHECK(xd(xrt_rot_bound(tiny)) == 0x1p-167, "bound of 2^-149 is 2^-167");
  CHECK(xd(xrt_rot_bound(sub)) == 0x1p-145, "subnormal 2^-127 counts by its leading one, 2^-145");
  CHECK(xd(xrt_rot_bound(big)) == 0x1p109, "bound of FLT_MAX is 2^(127 - 18)");
  uint64_t rng = 2718;
  for (int n = 0; n < 200000; n++) {
    float v[3];
    for (int j = 0; j < 3; j++)
      v[j] = random_component(&rng, -149, 127, 20);
    double largest = fmax(fabs(v[0]), fmax(fabs(v[1]), fabs(v[2])));
    int e;
    frexp(largest, &e);
    double expect = largest == 0 ? 0 : ldexp(1, e - 1 - 18);
    if (xd(xrt_rot_bound(v)) != expect || signbit(xd(xrt_rot_bound(v)))) {
      CHECK(0, "bound of (%a %a %a) is %a, %a expected", v[0], v[1], v[2], xd(xrt_rot_bound(v)),
            expect);
      break;
    }
  }

  /* IEEE zeros of the directed sums, and the dequantization sums unchanged */
  xf_t pos_zero = 0, neg_zero = XF_SIGN_BIT, one = xrt_x(1.0f);
  CHECK(xrt_xadd_toward(pos_zero, neg_zero, 1) == pos_zero, "+0 + -0 toward plus infinity is +0");
  CHECK(xrt_xadd_toward(pos_zero, neg_zero, 0) == neg_zero, "+0 + -0 toward minus infinity is -0");
  CHECK(xrt_xadd_toward(neg_zero, neg_zero, 1) == neg_zero, "-0 + -0 keeps -0 in both directions");
  CHECK(xrt_xadd_toward(pos_zero, pos_zero, 0) == pos_zero, "+0 + +0 keeps +0 in both directions");
  CHECK(xrt_xadd_toward(one, one ^ XF_SIGN_BIT, 1) == pos_zero, "1 - 1 toward plus infinity is +0");
  CHECK(xrt_xadd_toward(one, one ^ XF_SIGN_BIT, 0) == neg_zero, "1 - 1 toward minus infinity is -0");
  CHECK(xrt_xadd_directed(one, one ^ XF_SIGN_BIT, 0) == pos_zero,
        "the dequantization adder still gives +0 toward minus infinity");
  CHECK(xd(xrt_xadd_toward(one, xrt_x(0x1p-30f), 1)) == 1 + 0x1p-23, "1 + 2^-30 up");
  CHECK(xd(xrt_xadd_toward(one, xrt_x(0x1p-30f), 0)) == 1, "1 + 2^-30 down");
  CHECK(xd(xrt_xadd_toward(one ^ XF_SIGN_BIT, xrt_x(-0x1p-30f), 0)) == -1 - 0x1p-23,
        "-1 - 2^-30 down");
  CHECK(xd(xrt_xadd_toward(xrt_x(0x1p100f), xrt_x(-0x1p-100f), 0)) == 0x1p100 - 0x1p76,
        "2^100 - 2^-100 down, past the 100-bit alignment");
  long compared = 0;
  for (int n = 0; n < 1000000; n++) {
    float a = random_normal(&rng, 60, 190), b = random_normal(&rng, 60, 190);
    if (n % 4 == 0)
      b = -a;
    if (n % 8 == 1)
      b = xrt_f32(xrt_bits(a) ^ 0x80000001u);
    if (n % 64 == 2)
      a = (n & 64) ? -0.0f : 0.0f;
    if (n % 64 == 3)
      b = (n & 128) ? -0.0f : 0.0f;
    for (int up = 0; up < 2; up++) {
      float expect = directed_sum(a, b, up);
      if (expect != 0 && (fabsf(expect) < 0x1p-126f || isinf(expect)))
        continue;
      xf_t sum = xrt_xadd_toward(xrt_x(a), xrt_x(b), up);
      if (!same_xf(sum, expect)) {
        CHECK(0, "directed sum %a + %a %s: %a, %a expected", a, b, up ? "up" : "down", xd(sum),
              expect);
        n = 1000000;
        break;
      }
      compared++;
    }
  }
  CHECK(compared > 1900000, "directed sums: only %ld compared", compared);

  /* reciprocal of an XF value */
  CHECK(xrt_rcpx_xf(pos_zero) == XF_POS_INF && xrt_rcpx_xf(neg_zero) == XF_NEG_INF, "1/+-0");
  CHECK(xrt_rcpx_xf(XF_POS_INF) == pos_zero && xrt_rcpx_xf(XF_NEG_INF) == neg_zero, "1/+-inf");
  CHECK(xrt_rcpx_xf(XF_QNAN) == XF_QNAN, "1/NaN");
  CHECK(xd(xrt_rcpx_xf(xrt_x(0x1p-18f))) == 0x1p18, "1/2^-18");
  xf_t top = ((xf_t)1022 << 23), low = ((xf_t)1 << 23);
  CHECK(xd(xrt_rcpx_xf(low)) == 0x1p510, "1/2^-510 is 2^510");
  CHECK(xrt_rcpx_xf(top) == pos_zero && xrt_rcpx_xf(top | XF_SIGN_BIT) == neg_zero,
        "1/2^511 is below 2^-510, a zero of its sign");
  CHECK(xd(xrt_rcpx_xf(((xf_t)1021 << 23))) == 0x1p-510, "1/2^510 is 2^-510");
  for (int n = 0; n < 1000000; n++) {
    xf_t x = ((xf_t)(xrt_rand(&rng) & 1) << 33) | ((xf_t)(11 + xrt_rand(&rng) % 1000) << 23) |
             (xrt_rand(&rng) & 0x7FFFFF);
    if (n % 16 == 0)
      x &= ~(xf_t)0x7FFFFF;
    if (n % 16 == 1)
      x |= 0x7FFFFF;
    xf_t q = xrt_rcpx_xf(x);
    if (!rcp_nearest(x, q)) {
      CHECK(0, "rcpx of %a gives %a", xd(x), xd(q));
      break;
    }
    float f = random_normal(&rng, 1, 254);
    if (xrt_rcpx_xf(xrt_x(f)) != xrt_rcpx(f)) {
      CHECK(0, "rcpx of X(%a) differs from the per-ray reciprocal", f);
      break;
    }
  }

  /* rotation and directed sums against FP32 arithmetic, where every value
     stays in the FP32 normal range and both keep 24 bits */
  long rotations = 0;
  for (int n = 0; n < 300000; n++) {
    int16_t rot[9];
    random_matrix(&rng, rot);
    float o[3], d[3];
    for (int j = 0; j < 3; j++) {
      o[j] = random_component(&rng, -40, 40, 15);
      d[j] = random_component(&rng, -40, 40, 15);
    }
    if (n % 4 == 0) {
      memcpy(rot, ROT_45, sizeof ROT_45);
      d[1] = d[0];
      o[1] = (n & 4) ? o[0] : -o[0];
    }
    xrt_rotated_t r;
    xrt_rotate(&r, rot, o, d);
    float origin_bound = xrt_f(r.origin_bound), dir_bound = xrt_f(r.dir_bound);
    int ok = 1;
    for (int a = 0; a < 3 && ok; a++) {
      float ro = rot_row_float(&rot[3 * a], o), rd = rot_row_float(&rot[3 * a], d);
      float lower_origin = directed_sum(ro, origin_bound, 1);
      float upper_origin = directed_sum(ro, -origin_bound, 0);
      float lower_slope = directed_sum(rd, dir_bound, 1);
      float upper_slope = directed_sum(rd, -dir_bound, 0);
      float values[6] = {ro, rd, lower_origin, upper_origin, lower_slope, upper_slope};
      int in_range = 1;
      for (int k = 0; k < 6; k++)
        in_range &= values[k] == 0 || (fabsf(values[k]) >= 0x1p-126f && !isinf(values[k]));
      if (!in_range || fabsf(lower_slope) < 0x1p-120f || fabsf(upper_slope) < 0x1p-120f)
        continue;
      ok = same_xf(r.origin[a], ro) && same_xf(r.dir[a], rd) &&
           same_xf(r.lower_origin[a], lower_origin) && same_xf(r.upper_origin[a], upper_origin) &&
           same_xf(r.lower_slope[a], lower_slope) && same_xf(r.upper_slope[a], upper_slope) &&
           same_xf(r.lower_rcp[a], 1.0f / lower_slope) &&
           same_xf(r.upper_rcp[a], 1.0f / upper_slope);
      if (!ok)
        CHECK(0, "rotation axis %d of o=(%a %a %a) d=(%a %a %a) R row (%d %d %d): o' %a/%a "
              "d' %a/%a sL %a/%a sU %a/%a", a, o[0], o[1], o[2], d[0], d[1], d[2],
              rot[3 * a], rot[3 * a + 1], rot[3 * a + 2], xd(r.origin[a]), ro, xd(r.dir[a]), rd,
              xd(r.lower_slope[a]), lower_slope, xd(r.upper_slope[a]), upper_slope);
      rotations++;
    }
    if (!ok)
      break;
  }
  CHECK(rotations > 500000, "rotation: only %ld axes compared", rotations);

  /* the oriented slab with oL = oU = X(o) and rL = rU = r is today's test */
  long same = 0;
  for (int n = 0; n < 300000; n++) {
    float o[3], d[3], lo[3], hi[3];
    for (int j = 0; j < 3; j++) {
      o[j] = random_component(&rng, -4, 4, 10);
      d[j] = random_component(&rng, -20, 4, 15);
      lo[j] = random_component(&rng, -4, 4, 10);
      hi[j] = (n % 8 == 0) ? lo[j] : random_component(&rng, -4, 4, 10);
      if (n % 3 && lo[j] > hi[j]) {
        float swap = lo[j];
        lo[j] = hi[j];
        hi[j] = swap;
      }
      if (n % 16 == 5)
        o[j] = lo[j];
    }
    float tmin = (n % 4) ? 0.0f : (float)xrt_unit(&rng);
    float t_best = (n % 2) ? INFINITY : (float)(10 * xrt_unit(&rng));
    xrt_consts_t c;
    xrt_consts(&c, o, d);
    xf_t t_axis, t_roles, lo_x[3], hi_x[3], origin_x[3];
    for (int a = 0; a < 3; a++) {
      lo_x[a] = xrt_x(lo[a]);
      hi_x[a] = xrt_x(hi[a]);
      origin_x[a] = xrt_x(o[a]);
    }
    int axis = xrt_box_test(&c, lo, hi, tmin, t_best, &t_axis, NULL);
    int roles = xrt_slab_roles(lo_x, hi_x, origin_x, origin_x, c.rcp, c.rcp, tmin, t_best,
                               &t_roles, NULL);
    if (axis != roles || t_axis != t_roles) {
      CHECK(0, "roles with one origin and one reciprocal differ from the box test: o=(%a %a %a) "
            "d=(%a %a %a)", o[0], o[1], o[2], d[0], d[1], d[2]);
      break;
    }
    same++;
  }
  CHECK(same == 300000, "axis-aligned special case: %ld of 300000 equal", same);
}

/* Thin slab far along a ray whose rotated component is exactly zero */
static void test_oriented_thin(void)
{
  int errors = 0;
  xf_t t_enter;
  xrt_wide_t node;
  xrt_rotated_t r;

  /* the 45 degree turn: (R d)[1] = 0 and d'[1] is +0 by the exact
     cancellation, so both slopes come from Ed alone */
  float o45[3] = {3, 3, 0}, d45[3] = {1, 1, 0};
  xrt_rotate(&r, ROT_45, o45, d45);
  CHECK(r.dir[1] == 0 && r.origin[1] == 0, "45 degrees: d'[1] and o'[1] are +0, exact cancellations");
  CHECK(xd(r.dir_bound) == 0x1p-18 && xd(r.lower_slope[1]) == 0x1p-18 &&
            xd(r.upper_slope[1]) == -0x1p-18,
        "45 degrees: Ed = 2^-18, sL = 2^-18 and sU = -2^-18 on axis 1");
  CHECK(!(r.lower_rcp[1] & XF_SIGN_BIT) && (r.upper_rcp[1] & XF_SIGN_BIT),
        "45 degrees: rL > 0 makes the lower plane an entry, rU < 0 the upper plane too");
  CHECK(r.dir[2] == 0 && xd(r.lower_slope[2]) == 0x1p-18 && xd(r.upper_slope[2]) == -0x1p-18,
        "45 degrees: d_z = 0 gives axis 2 the same two entries");
  float lo45[3] = {1e6f, -0x1p-20f, -1};
  int e45[3] = {0, -20, 0}, q45[3] = {1, 2, 2};
  oriented_node(&node, ROT_45, lo45, e45, q45);
  CHECK(oriented_test(&node, 0, o45, d45, 0, INFINITY, &t_enter, &errors) &&
            xd(t_enter) > 7.07e5 && xd(t_enter) < 7.08e5,
        "45 degrees: the slab |y'| <= 2^-20 holds the ray for every t, so the box at "
        "x' = 1e6 is entered at t = (1e6 - 4.24) / 1.414, t_enter %a", xd(t_enter));
  CHECK(!oriented_test(&node, 0, o45, d45, 0, 7e5f, &t_enter, &errors),
        "45 degrees: t_best = 7e5 lies before the entry at 7.07e5 less 2^-19 of it, rejected");

  /* three terms: exact zero, nonzero after the nearest-even roundings */
  int16_t rot[9] = {16384, 0, 0, 11585, 11585, -11585, 0, 0, 0};
  float d[3] = {1, 0, 0}, o[3] = {0, 0, 0};
  int found = 0;
  for (int k = 1; k < (1 << 22) && !found; k += 7919) {
    d[1] = ldexpf((float)k, -23);
    d[2] = d[0] + d[1];
    double exact = ldexp(11585, -14) * d[0] + ldexp(11585, -14) * d[1] -
                   ldexp(11585, -14) * d[2];
    xrt_rotate(&r, rot, o, d);
    found = exact == 0 && !xrt_xf_is_zero(r.dir[1]);
  }
  CHECK(found, "a direction with (R d)[1] = 0 and d'[1] nonzero exists");
  if (found) {
    xrt_consts_t c;
    xrt_consts(&c, o, d);
    xf_t one_rcp = xrt_rcpx_xf(r.dir[1]);
    xf_t naive_exit = xrt_xmul(xrt_x(0x1p-20f), one_rcp);
    if (one_rcp & XF_SIGN_BIT)
      naive_exit = xrt_xmul(xrt_x(-0x1p-20f), one_rcp);
    CHECK(fabs(xd(r.dir[1])) <= 0x1p-22 && xd(naive_exit) < 1e6,
          "d'[1] = %a: one reciprocal of d' would leave the slab at t = %a, before the box",
          xd(r.dir[1]), xd(naive_exit));
    CHECK(xd(r.lower_slope[1]) > 0 && xd(r.upper_slope[1]) < 0,
          "|d'[1]| < Ed = 2^-18 gives sL > 0 > sU, two entries and no exit on axis 1");
    float lo[3] = {1e6f, -0x1p-20f, -4};
    int e[3] = {0, -20, 0}, q[3] = {1, 2, 8};
    oriented_node(&node, rot, lo, e, q);
    CHECK(oriented_test(&node, 0, o, d, 0, INFINITY, &t_enter, &errors),
          "three-term zero: the exact ray stays at y' = 0, so the box at x' = 1e6 is entered");

    /* the slab [2^-20, 2^-19] beside y' = 0, with x' open from t = 0 */
    lo[0] = -1;
    q[0] = 255;
    lo[1] = 0x1p-20f;
    q[1] = 1;
    oriented_node(&node, rot, lo, e, q);
    CHECK(oriented_test(&node, 0, o, d, 0, INFINITY, &t_enter, &errors) && xd(t_enter) > 0.24 &&
              xd(t_enter) < 0.26,
          "three-term zero: the slab beside y' = 0 has two entries and no exit on axis 1, the "
          "later one 2^-20 / sL with sL near Ed = 2^-18, so t_enter %a is near 0.25",
          xd(t_enter));
    CHECK(!oriented_test(&node, 0, o, d, 0, 0.2f, &t_enter, &errors),
          "three-term zero: t_best = 0.2 ends the ray before that entry, rejected");
  }
  CHECK(errors == 0, "thin slabs: %d float64 self-check errors", errors);
}

static void test_oriented_directed(void)
{
  int errors = 0;
  xf_t t_enter;
  xrt_wide_t node;

  /* origin on a rotated plane: o = (1, 1, 0) turns to x' = 23170 / 16384
     exactly, the box [x', x' + 1] holds the origin */
  float on_plane[3] = {1, 1, 0}, away[3] = {-1, -1, 0}, along[3] = {1, -1, 0}, into[3] = {1, 1, 0};
  float lo_plane[3] = {23170 / 16384.0f, -4, -1};
  int e1[3] = {0, 0, 0}, q1[3] = {1, 8, 2};
  oriented_node(&node, ROT_45, lo_plane, e1, q1);
  CHECK(oriented_test(&node, 0, on_plane, away, 0, INFINITY, &t_enter, &errors) &&
            xd(t_enter) <= 0,
        "origin on the lower plane moving away: inside at t = 0, entered at t_enter %a <= 0",
        xd(t_enter));
  CHECK(oriented_test(&node, 0, on_plane, into, 0, INFINITY, &t_enter, &errors),
        "origin on the lower plane moving in: entered");
  CHECK(oriented_test(&node, 0, on_plane, along, 0, INFINITY, &t_enter, &errors),
        "origin on the lower plane, d'[0] = 0 exactly: the plane counts as inside, entered");
  float lo_upper[3] = {23170 / 16384.0f - 1, -4, -1};
  oriented_node(&node, ROT_45, lo_upper, e1, q1);
  CHECK(oriented_test(&node, 0, on_plane, into, 0, INFINITY, &t_enter, &errors),
        "origin on the upper plane moving out: inside at t = 0, entered");
  float off[3] = {0.5f, 0.5f, 0};
  oriented_node(&node, ROT_45, lo_plane, e1, q1);
  CHECK(!oriented_test(&node, 0, off, away, 0, INFINITY, &t_enter, &errors),
        "origin 0.7 below the lower plane (Eo = 2^-19) moving away: rejected");
  CHECK(!oriented_test(&node, 0, off, along, 0, INFINITY, &t_enter, &errors),
        "origin 0.7 below the lower plane, parallel to it: rejected, the lower plane is an entry "
        "at (0.7 - Eo) / Ed, about 1.9e5, but axis 1 leaves the box at t = 4 / 1.414");

  /* t_best = +inf: a box behind the ray */
  float behind[3] = {-10, -4, -1};
  int q_behind[3] = {2, 8, 2};
  oriented_node(&node, ROT_45, behind, e1, q_behind);
  CHECK(!oriented_test(&node, 0, on_plane, into, 0, INFINITY, &t_enter, &errors),
        "t_best = +inf: a box behind the origin is rejected, its exits on axis 0 are negative");

  /* zero R: every point turns to 0, Eo and Ed alone give the slopes */
  int16_t zero_rot[9] = {0};
  float o0[3] = {0, 0, 0}, dx[3] = {1, 0, 0};
  float lo_zero[3] = {-1, -1, -1}, lo_one[3] = {1, 1, 1};
  int q_two[3] = {2, 2, 2}, q_one[3] = {1, 1, 1};
  oriented_node(&node, zero_rot, lo_zero, e1, q_two);
  CHECK(oriented_test(&node, 0, o0, dx, 0, 1000, &t_enter, &errors),
        "zero R: the box [-1, 1] holds R x = 0 for every t, entered");
  oriented_node(&node, zero_rot, lo_one, e1, q_one);
  int entered = oriented_test(&node, 0, o0, dx, 0, INFINITY, &t_enter, &errors);
  CHECK(entered && xd(t_enter) == 0x1p18 - 0x1p-2,
        "zero R, box [1, 2]: six entries, the largest (1 - 0) x 2^18, no exit, so with "
        "t_best = +inf it is entered at 2^18 (1 - 2^-20), t_enter %a", xd(t_enter));
  CHECK(!oriented_test(&node, 0, o0, dx, 0, 1000, &t_enter, &errors),
        "zero R, box [1, 2], t_best = 1000: entry at 2^18 lies beyond, rejected");

  /* singular R: every row (1, 0, 0), the ray turns to (t, t, t) */
  int16_t rank_one[9] = {16384, 0, 0, 16384, 0, 0, 16384, 0, 0};
  float o_line[3] = {0, 5, 7};
  float lo_diag[3] = {10, 10, 10}, lo_apart[3] = {10, 20, 10};
  oriented_node(&node, rank_one, lo_diag, e1, q_one);
  entered = oriented_test(&node, 0, o_line, dx, 0, INFINITY, &t_enter, &errors);
  CHECK(entered && xd(t_enter) <= 10 && xd(t_enter) > 10 * (1 - 0x1p-15),
        "rank-one R: (t, t, t) enters [10, 11]^3 at 10, less the margins, t_enter %a",
        xd(t_enter));
  oriented_node(&node, rank_one, lo_apart, e1, q_one);
  CHECK(!oriented_test(&node, 0, o_line, dx, 0, INFINITY, &t_enter, &errors),
        "rank-one R: (t, t, t) needs t >= 20 on axis 1 and t <= 11 on axis 0, rejected");

  /* entries -2 and 2 - 2^-14: x' = -2 x, y' = (2 - 2^-14) y,
     z' = (2 - 2^-14) x - 2 y */
  int16_t extreme[9] = {(int16_t)0x8000, 0, 0, 0, 0x7FFF, 0, 0x7FFF, (int16_t)0x8000, 0};
  float o_ext[3] = {1, 1, 1}, d_ext[3] = {1, 0, 0};
  xrt_rotated_t r;
  xrt_rotate(&r, extreme, o_ext, d_ext);
  CHECK(xd(r.origin[0]) == -2 && xd(r.origin[1]) == 2 - 0x1p-14 && xd(r.origin[2]) == -0x1p-14,
        "R with -2 and 2 - 2^-14: o' = (-2, 2 - 2^-14, -2^-14), every step exact");
  CHECK(xd(r.dir[0]) == -2 && r.dir[1] == 0 && xd(r.dir[2]) == 2 - 0x1p-14,
        "R with -2 and 2 - 2^-14: d' = (-2, +0, 2 - 2^-14)");
  /* at t = 1 the exact point is (-4, 2 - 2^-14, 2 - 2^-13) */
  float lo_ext[3] = {-4.25f, 1.75f, 1.75f}, far_ext[3] = {-4.25f, 1.75f, 40};
  int e_ext[3] = {-2, -2, -2}, q_ext[3] = {2, 2, 2};
  oriented_node(&node, extreme, lo_ext, e_ext, q_ext);
  CHECK(oriented_test(&node, 0, o_ext, d_ext, 0, INFINITY, &t_enter, &errors),
        "R with -2 and 2 - 2^-14: the box around the point at t = 1 is entered");
  oriented_node(&node, extreme, far_ext, e_ext, q_ext);
  CHECK(!oriented_test(&node, 0, o_ext, d_ext, 0, INFINITY, &t_enter, &errors),
        "R with -2 and 2 - 2^-14: z' reaches 40 at t = 20, x' is then -42, rejected");

  /* subnormal direction: the ray point is 2^-149 t (0.707, -0.707, 0) */
  float o_sub[3] = {0, 0, 0}, d_sub[3] = {xrt_f32(1), 0, 0};
  float lo_sub[3] = {0.5f, -1, -1};
  int e_half[3] = {-1, -1, 0}, q_sub[3] = {1, 1, 2};
  oriented_node(&node, ROT_45, lo_sub, e_half, q_sub);
  entered = oriented_test(&node, 0, o_sub, d_sub, 0, INFINITY, &t_enter, &errors);
  CHECK(entered && xd(t_enter) > 0x1p148 && xd(t_enter) < 0x1p150,
        "d = (2^-149, 0, 0): the box [0.5, 1] x [-1, -0.5] is reached near t = 2^149, t_enter %a",
        xd(t_enter));
  /* subnormal origin components: Eo = 2^-158 */
  float o_tiny[3] = {xrt_f32(3), 0, -xrt_f32(0x200)}, lo_tiny[3] = {0.5f, -1, -1};
  int q_tiny[3] = {1, 1, 1};
  xrt_rotate(&r, ROT_45, o_tiny, dx);
  CHECK(xd(r.origin_bound) == 0x1p-158 && xd(r.origin[2]) == -0x1p-140,
        "subnormal origin, largest component 2^-140: Eo = 2^-158, z' = -2^-140");
  oriented_node(&node, ROT_45, lo_tiny, e_half, q_tiny);
  entered = oriented_test(&node, 0, o_tiny, dx, 0, INFINITY, &t_enter, &errors);
  CHECK(entered && xd(t_enter) > 0.7 && xd(t_enter) < 0.71,
        "subnormal origin: x' = 0.707 t reaches 0.5 at t = 0.707 with z' = -2^-140 inside "
        "[-1, 0], t_enter %a", xd(t_enter));
  /* huge direction: d'[0] = 1.414 FLT_MAX, past FP32 and inside XF */
  float o_big[3] = {0, 0, 0}, d_big[3] = {FLT_MAX, FLT_MAX, 0};
  float lo_big[3] = {0x1p127f, -1, -1};
  int e_big[3] = {125, 0, 0}, q_big[3] = {16, 2, 2};
  xrt_rotate(&r, ROT_45, o_big, d_big);
  CHECK(xd(r.dir[0]) > 0x1p128 && r.dir[1] == 0, "huge direction: d'[0] > 2^128, d'[1] = +0");
  oriented_node(&node, ROT_45, lo_big, e_big, q_big);
  entered = oriented_test(&node, 0, o_big, d_big, 0, INFINITY, &t_enter, &errors);
  CHECK(entered && xd(t_enter) > 0.3 && xd(t_enter) < 0.4,
        "huge direction: x' = 1.414 FLT_MAX t reaches 2^127 at t = 0.353, t_enter %a",
        xd(t_enter));

  CHECK(errors == 0, "directed oriented checks: %d float64 self-check errors", errors);
}

/* Rays from about 1e6 away through boxes 1e-3 wide, and the same boxes moved
   100 off the ray. Near t = 1 the oriented test loosens each slab by about
   2 (Eo + t Ed) = 8 at most (Eo = Ed = 2), so the moved boxes are rejected. */
static void test_oriented_far(void)
{
  uint64_t rng = 1414;
  int errors = 0, hit = 0, missed = 0;
  for (int n = 0; n < 2000; n++) {
    int16_t rot[9];
    random_rotation(&rng, rot);
    float o[3], d[3];
    for (int j = 0; j < 3; j++) {
      float target = (float)(20 * xrt_unit(&rng) - 10);
      o[j] = (float)((xrt_rand(&rng) & 1 ? 1 : -1) * (6e5 + 4e5 * xrt_unit(&rng)));
      d[j] = target - o[j];
    }
    double point[3], turned_dir[3], center[3];
    for (int a = 0; a < 3; a++) {
      point[a] = 0;
      turned_dir[a] = 0;
      for (int j = 0; j < 3; j++) {
        point[a] += rot[3 * a + j] / 16384.0 * ((double)o[j] + d[j]);
        turned_dir[a] += rot[3 * a + j] / 16384.0 * d[j];
      }
    }
    /* a unit vector across the rotated direction */
    int k = 0;
    for (int a = 1; a < 3; a++)
      if (fabs(turned_dir[a]) < fabs(turned_dir[k]))
        k = a;
    double axis[3] = {0, 0, 0}, across[3];
    axis[k] = 1;
    across[0] = turned_dir[1] * axis[2] - turned_dir[2] * axis[1];
    across[1] = turned_dir[2] * axis[0] - turned_dir[0] * axis[2];
    across[2] = turned_dir[0] * axis[1] - turned_dir[1] * axis[0];
    double length = sqrt(across[0] * across[0] + across[1] * across[1] + across[2] * across[2]);

    for (int moved = 0; moved < 2; moved++) {
      float lo[3];
      int e[3] = {-17, -17, -17}, q[3];
      for (int a = 0; a < 3; a++) {
        center[a] = point[a] + (moved ? 100 * across[a] / length : 0);
        lo[a] = nextafterf((float)(center[a] - 5e-4), -INFINITY);
        q[a] = (int)ceil((center[a] + 5e-4 - lo[a]) * 0x1p17);
      }
      xrt_wide_t node;
      oriented_node(&node, rot, lo, e, q);
      xf_t t_enter;
      int entered = oriented_test(&node, 0, o, d, 0, INFINITY, &t_enter, &errors);
      if (!moved && !entered) {
        CHECK(0, "far origin %d: the ray passes the middle of the 1e-3 box at t = 1, rejected",
              n);
        n = 2000;
        break;
      }
      if (moved && entered) {
        CHECK(0, "far origin %d: the box 100 off the ray is entered at %a", n, xd(t_enter));
        n = 2000;
        break;
      }
      hit += !moved;
      missed += moved;
    }
  }
  CHECK(hit == 2000 && missed == 2000 && errors == 0,
        "far origins: %d of 2000 boxes entered, %d of 2000 moved boxes rejected, %d self-check "
        "errors", hit, missed, errors);
}

/* Random oriented nodes, with children placed around the exact rotated ray
   (thin ones among them) and random ones: every child that the float64 slab
   test of the rotated ray enters must be entered. */
static void test_oriented_random(void)
{
  static const int origin_scales[6] = {-140, -30, 0, 8, 20, 60};
  static const int dir_scales[5] = {-140, -20, 0, 20, 100};
  uint64_t rng = 1618;
  long tested = 0, entered64 = 0, thin64 = 0, entered_model = 0;
  int errors = 0, failed = 0;
  for (int n = 0; n < 8000 && !failed; n++) {
    int16_t rot[9];
    random_matrix(&rng, rot);
    int scale_o = origin_scales[xrt_rand(&rng) % 6], scale_d = dir_scales[xrt_rand(&rng) % 5];
    float o[3], d[3];
    for (int j = 0; j < 3; j++) {
      o[j] = random_component(&rng, scale_o - 4, scale_o, 15);
      d[j] = random_component(&rng, scale_d - 6, scale_d, 20);
    }
    if (d[0] == 0 && d[1] == 0 && d[2] == 0)
      d[2] = ldexpf(1, scale_d);
    if (n % 4 == 0) {
      memcpy(rot, ROT_45, sizeof ROT_45);
      d[1] = d[0];
    }
    /* a rotated component near zero, with its rounding error as large as
       itself, and children far along the ray */
    int far_out = 0;
    for (int a = 0; a < 3 && n % 4 == 1; a++)
      if (rot[3 * a + 2] != 0 && d[0] != 0) {
        d[2] = (float)(-(rot[3 * a] * (double)d[0] + rot[3 * a + 1] * (double)d[1]) /
                       rot[3 * a + 2]);
        far_out = 8 + (int)(xrt_rand(&rng) % 8);
        break;
      }
    double time_scale = ldexp(1, scale_o - scale_d);
    float tmin = (n % 5 == 0) ? (float)fmin(xrt_unit(&rng) * time_scale, 1e30) : 0.0f;
    float t_best = (n % 3) ? INFINITY : (float)fmin(4 * xrt_unit(&rng) * time_scale, 1e38);
    if (t_best < tmin)
      t_best = tmin;

    double turned_origin[3], turned_dir[3];
    for (int a = 0; a < 3; a++) {
      double r0 = rot[3 * a] / 16384.0, r1 = rot[3 * a + 1] / 16384.0, r2 = rot[3 * a + 2] / 16384.0;
      turned_origin[a] = r0 * o[0] + r1 * o[1] + r2 * o[2];
      turned_dir[a] = r0 * d[0] + r1 * d[1] + r2 * d[2];
    }
    double t0 = (n % 7 == 0) ? 0 : xrt_unit(&rng) * ldexp(time_scale, (int)(xrt_rand(&rng) % 9) - 4 + far_out);
    int thin = xrt_rand(&rng) % 3;

    /* grid of each axis around the ray near t0 */
    xrt_wide_t node;
    memset(&node, 0, sizeof node);
    memcpy(node.rot, rot, sizeof node.rot);
    node.flags = XRT_WIDE_ORIENTED;
    node.valid = (uint8_t)(xrt_rand(&rng) | 1);
    double step[3];
    for (int a = 0; a < 3; a++) {
      double at = turned_origin[a] + t0 * turned_dir[a];
      double size = fmax(fmax(fabs(at), fabs(turned_origin[a])), fabs(2 * t0 * turned_dir[a]));
      if (size == 0)
        size = 0x1p-100;
      double span = ldexp(size, thin == 2 ? -20 : thin == 1 ? -8 : 1);
      int e = (int)ceil(log2(span / 255));
      e = e < -128 ? -128 : e > 127 ? 127 : e;
      node.exp[a] = (int8_t)e;
      node.origin[a] = (float)(at - 128 * ldexp(1, e));
      step[a] = ldexp(1, e);
    }
    if (!xrt_wide_origin_ok(&node))
      continue;
    for (int i = 0; i < 8; i++) {
      int around = xrt_rand(&rng) % 4 != 0;
      double t_child = t0 * (i % 2 ? 1 : 0.5 + xrt_unit(&rng));
      for (int a = 0; a < 3; a++) {
        int qlo, qhi;
        if (around) {
          double at = turned_origin[a] + t_child * turned_dir[a];
          double place = (at - node.origin[a]) / step[a];
          int pad = (int)(xrt_rand(&rng) % 3);
          double low = floor(place) - pad, high = ceil(place) + pad;
          qlo = low < 0 ? 0 : low > 255 ? 255 : (int)low;
          qhi = high < 0 ? 0 : high > 255 ? 255 : (int)high;
        } else {
          qlo = (int)(xrt_rand(&rng) % 256);
          qhi = (int)(xrt_rand(&rng) % 256);
        }
        node.q[a][i] = (uint8_t)qlo;
        node.q[3 + a][i] = (uint8_t)qhi;
      }
    }

    xrt_consts_t c;
    xrt_rotated_t rotated;
    xrt_consts(&c, o, d);
    xrt_rotate(&rotated, node.rot, o, d);
    for (int i = 0; i < 8; i++) {
      if (!(node.valid & (1u << i)))
        continue;
      double lo64[3], hi64[3];
      int width = 0;
      for (int a = 0; a < 3; a++) {
        lo64[a] = (double)node.origin[a] + ldexp(node.q[a][i], node.exp[a]);
        hi64[a] = (double)node.origin[a] + ldexp(node.q[3 + a][i], node.exp[a]);
        width = width > node.q[3 + a][i] - node.q[a][i] ? width : node.q[3 + a][i] - node.q[a][i];
      }
      int expect = slab_rotated64(rot, o, d, lo64, hi64, tmin, t_best);
      xf_t t_enter;
      int entered = xrt_oriented_box_test(&c, &rotated, &node, i, tmin, t_best, &t_enter, &errors);
      tested++;
      entered64 += expect;
      entered_model += entered;
      thin64 += expect && thin == 2;
      if (expect && !entered) {
        CHECK(0, "random oriented node %d child %d: the float64 test enters, the model rejects: "
              "o=(%a %a %a) d=(%a %a %a) R=(%d %d %d %d %d %d %d %d %d) tmin=%a t_best=%a",
              n, i, o[0], o[1], o[2], d[0], d[1], d[2], rot[0], rot[1], rot[2], rot[3], rot[4],
              rot[5], rot[6], rot[7], rot[8], tmin, t_best);
        failed = 1;
        break;
      }
    }
  }
  printf("oriented random: %ld children, %ld entered by float64 (%ld thin), %ld by the model\n",
         tested, entered64, thin64, entered_model);
  CHECK(errors == 0, "random oriented nodes: %d model self-check errors", errors);
  CHECK(tested > 30000 && entered64 > tested / 4 && thin64 > 2000,
        "random oriented nodes: %ld children, %ld entered by float64, %ld of them thin", tested,
        entered64, thin64);
}

/* Axis-aligned node whose grid holds the ray's first stretch. Half of the
   children are placed around a point of the ray, the others at random. */
static void random_wide(uint64_t *rng, xrt_wide_t *node, const float o[3], const float d[3])
{
  memset(node, 0, sizeof *node);
  double largest = fmax(fabs(d[0]), fmax(fabs(d[1]), fabs(d[2])));
  for (int a = 0; a < 3; a++) {
    node->exp[a] = (int8_t)(-12 + (int)(xrt_rand(rng) % 10));
    node->origin[a] = (float)(o[a] - xrt_unit(rng) * ldexp(255, node->exp[a]));
  }
  node->valid = (uint8_t)xrt_rand(rng);
  for (int i = 0; i < 8; i++) {
    double t = xrt_unit(rng) * ldexp(128, node->exp[xrt_rand(rng) % 3]) / largest;
    int around = xrt_rand(rng) & 1;
    for (int a = 0; a < 3; a++) {
      double step = ldexp(1, node->exp[a]);
      double place = (o[a] + t * d[a] - node->origin[a]) / step;
      int pad = (int)(xrt_rand(rng) % 3);
      double low = floor(place) - pad, high = ceil(place) + pad;
      int qlo = low < 0 ? 0 : low > 255 ? 255 : (int)low;
      int qhi = high < 0 ? 0 : high > 255 ? 255 : (int)high;
      if (!around) {
        qlo = (int)(xrt_rand(rng) % 256);
        qhi = (int)(xrt_rand(rng) % 256);
        if (qlo > qhi && xrt_rand(rng) % 4) {
          int swap = qlo;
          qlo = qhi;
          qhi = swap;
        }
      }
      node->q[a][i] = (uint8_t)qlo;
      node->q[3 + a][i] = (uint8_t)qhi;
    }
  }
}

/* Identity R with the flag set, and rotations in the bytes of a node whose
   flag is clear */
static void test_oriented_flag(void)
{
  uint64_t rng = 577;
  long same = 0, contained = 0, axis_entered = 0, differ = 0;
  int errors = 0;
  for (int n = 0; n < 40000; n++) {
    xrt_wide_t plain, rotated_bytes, identity;
    float o[3], d[3];
    for (int j = 0; j < 3; j++) {
      o[j] = (float)(xrt_unit(&rng) * 0.8 - 0.4);
      d[j] = random_component(&rng, -8, 0, 10);
    }
    if (d[0] == 0 && d[1] == 0 && d[2] == 0)
      d[0] = 1;
    random_wide(&rng, &plain, o, d);
    float t_best = (n % 2) ? INFINITY : (float)xrt_unit(&rng);
    xrt_consts_t c;
    xrt_consts(&c, o, d);

    /* bytes 96-127 of a flag-clear node, written and read as a line */
    uint8_t line[128];
    rotated_bytes = plain;
    for (int k = 0; k < 9; k++)
      rotated_bytes.rot[k] = (int16_t)xrt_rand(&rng);
    rotated_bytes.flags = (uint8_t)(xrt_rand(&rng) & 0xFE);
    xrt_wide_write(&rotated_bytes, line);
    for (int k = 115; k < 128; k++)
      line[k] = (uint8_t)xrt_rand(&rng);
    xrt_wide_read(&rotated_bytes, line);

    identity = plain;
    memcpy(identity.rot, ROT_IDENTITY, sizeof identity.rot);
    identity.flags = (uint8_t)(XRT_WIDE_ORIENTED | (xrt_rand(&rng) & 0xFE));

    for (int i = 0; i < 8; i++) {
      if (!(plain.valid & (1u << i)))
        continue;
      xf_t t_plain, t_bytes, t_identity;
      int entered_plain = xrt_wide_box_test(&c, &plain, i, 0, t_best, &t_plain, &errors);
      int entered_bytes = xrt_wide_box_test(&c, &rotated_bytes, i, 0, t_best, &t_bytes, &errors);
      int entered_identity = xrt_wide_box_test(&c, &identity, i, 0, t_best, &t_identity, &errors);
      if (entered_plain != entered_bytes || t_plain != t_bytes) {
        CHECK(0, "flag clear with R %d %d %d ... and byte 114 = 0x%02x: result differs from the "
              "axis-aligned node", rotated_bytes.rot[0], rotated_bytes.rot[1],
              rotated_bytes.rot[2], rotated_bytes.flags);
        n = 40000;
        break;
      }
      same++;
      axis_entered += entered_plain;
      if (entered_plain && !entered_identity) {
        CHECK(0, "identity R rejects a child that the axis-aligned test enters: o=(%a %a %a) "
              "d=(%a %a %a) child %d", o[0], o[1], o[2], d[0], d[1], d[2], i);
        n = 40000;
        break;
      }
      contained += entered_plain;
      differ += entered_plain != entered_identity;
    }
  }
  printf("oriented flag: %ld children equal with the flag clear, %ld of %ld axis-aligned entries "
         "also entered with identity R, %ld more entered with it\n",
         same, contained, axis_entered, differ);
  CHECK(same > 100000 && axis_entered > 10000 && errors == 0,
        "flag checks: %ld children, %ld entered, %d self-check errors", same, axis_entered, errors);

  /* identity R away from the box boundaries: the same outcome */
  float o[3] = {0.25f, 0.5f, -0.5f}, toward[3] = {1, 0.125f, 0.25f}, aside[3] = {0, 1, 0};
  float lo[3] = {2, 0, -1};
  int e[3] = {0, 0, 0}, q[3] = {2, 2, 2};
  xrt_wide_t node;
  oriented_node(&node, ROT_IDENTITY, lo, e, q);
  xrt_wide_t plain = node;
  plain.flags = 0;
  xrt_consts_t c;
  xrt_consts(&c, o, toward);
  xf_t t_identity, t_plain;
  CHECK(xrt_wide_box_test(&c, &node, 0, 0, INFINITY, &t_identity, &errors) &&
            xrt_wide_box_test(&c, &plain, 0, 0, INFINITY, &t_plain, &errors) &&
            xd(t_identity) <= xd(t_plain) && xd(t_plain) - xd(t_identity) < 0x1p-14,
        "identity R: the ray toward [2, 4] enters at 1.75 both ways, the oriented entry %a at "
        "most 2^-14 earlier than %a", xd(t_identity), xd(t_plain));
  xrt_consts(&c, o, aside);
  CHECK(!xrt_wide_box_test(&c, &node, 0, 0, INFINITY, &t_identity, &errors) &&
            !xrt_wide_box_test(&c, &plain, 0, 0, INFINITY, &t_plain, &errors),
        "identity R: a ray parallel to x at x = 0.25, outside [2, 4], is rejected both ways");
  CHECK(errors == 0, "identity R: %d self-check errors", errors);
}

/* Walk over one oriented node whose children are procedural leaves */
static int node_line_read(void *context, uint32_t line, uint8_t data[128])
{
  if (line == 1)
    memcpy(data, context, 128);
  else
    memset(data, 0, 128);
  return 0;
}

static uint32_t oriented_walk(const xrt_wide_t *node, const float o[3], const float d[3],
                              int *errors)
{
  static xrt_walk_t w;
  uint8_t line[128];
  memset(line, 0, sizeof line);
  xrt_wide_write(node, line);
  xrt_env_t env = {0};
  env.read_line = node_line_read;
  env.context = line;
  env.window_lines = 4;
  env.visit_limit = 100;
  env.stack_limit = XRT_STACK_SPEC;
  env.shader_cmd = XRT_CMD_IGNORE;
  xrt_ray_t ray = {{o[0], o[1], o[2]}, {d[0], d[1], d[2]}, 0, INFINITY, 0, 0, 0xFF,
                   XRT_NODE_WIDE | 1, 9};
  xrt_resp_t final;
  xrt_walk_ray(&w, &env, &ray, 1, NULL, 0, &final);
  *errors += w.self_check_errors;
  return w.wide_events;
}

static void test_oriented_events(void)
{
  const uint32_t oriented_bits =
      1u << XRT_WIDE_SLOPES_POSITIVE | 1u << XRT_WIDE_SLOPES_NEGATIVE |
      1u << XRT_WIDE_SLOPES_OPPOSITE | 1u << XRT_WIDE_SLOPE_POS_ZERO |
      1u << XRT_WIDE_SLOPE_NEG_ZERO | 1u << XRT_WIDE_ORIENTED_ENTERED |
      1u << XRT_WIDE_ORIENTED_REJECTED | 1u << XRT_WIDE_ORIENTED_NONE;
  int errors = 0;
  xrt_wide_t node;
  float lo[3] = {1e6f, -0x1p-20f, -1};
  int e[3] = {0, -20, 0}, q[3] = {1, 2, 2};
  oriented_node(&node, ROT_45, lo, e, q);
  node.valid = 0x03;
  node.origin[0] = -1e6f;  /* child 1 behind the ray */
  node.exp[0] = 13;
  node.q[0][0] = 244;
  node.q[3][0] = 245;
  node.q[0][1] = 0;
  node.q[3][1] = 1;
  node.q[4][1] = 2;
  node.q[5][1] = 2;
  for (int i = 0; i < 8; i++)
    node.ref[i] = (2u << 30) | (uint32_t)i;
  float o[3] = {3, 3, 0}, d[3] = {1, 1, 0}, back[3] = {-1, -1, 0};
  uint32_t events = oriented_walk(&node, o, d, &errors) & oriented_bits;
  uint32_t expect = 1u << XRT_WIDE_SLOPES_POSITIVE | 1u << XRT_WIDE_SLOPES_OPPOSITE |
                    1u << XRT_WIDE_ORIENTED_ENTERED | 1u << XRT_WIDE_ORIENTED_REJECTED;
  CHECK(events == expect,
        "walk events, 45 degrees, d = (1, 1, 0): d'[0] = 1.414 gives two positive slopes, "
        "axes 1 and 2 opposite ones, child 0 entered and child 1 behind rejected: 0x%x, 0x%x "
        "expected", events, expect);
  events = oriented_walk(&node, o, back, &errors) & oriented_bits;
  CHECK(events & (1u << XRT_WIDE_SLOPES_NEGATIVE), "walk events, d = (-1, -1, 0): two negative slopes");

  int16_t flip_z[9] = {16384, 0, 0, 0, 16384, 0, 0, 0, -16384};
  float tilt[3] = {1, 0, 0x1p-18f};
  memcpy(node.rot, flip_z, sizeof flip_z);
  events = oriented_walk(&node, o, tilt, &errors) & oriented_bits;
  CHECK(events & (1u << XRT_WIDE_SLOPE_POS_ZERO),
        "walk events, d'[2] = -2^-18 = -Ed: sL = +0 from the cancellation toward plus infinity");
  memcpy(node.rot, ROT_IDENTITY, sizeof ROT_IDENTITY);
  events = oriented_walk(&node, o, tilt, &errors) & oriented_bits;
  CHECK(events & (1u << XRT_WIDE_SLOPE_NEG_ZERO),
        "walk events, d'[2] = 2^-18 = Ed: sU = -0 from the cancellation toward minus infinity");
  node.valid = 0;
  events = oriented_walk(&node, o, d, &errors) & oriented_bits;
  CHECK(events & (1u << XRT_WIDE_ORIENTED_NONE), "walk events: oriented node with valid mask 0x00");
  CHECK(!(events & (1u << XRT_WIDE_ORIENTED_ENTERED | 1u << XRT_WIDE_ORIENTED_REJECTED)),
        "walk events: no child tested under valid mask 0x00");
  node.valid = 0x03;
  node.flags = 0;
  events = oriented_walk(&node, o, d, &errors) & oriented_bits;
  CHECK(events == 0, "walk events: a node with the flag clear reports no oriented event, 0x%x",
        events);
  CHECK(errors == 0, "walk events: %d self-check errors", errors);
}

/* BIN KEY */

/* Cell bits by float64, exact because every FP32 value times 2^-cell_exp is a
   normal double and floor and fmod are exact */
static int cell_by_double(float value, int cell_exp)
{
  double cell = fmod(floor(ldexp((double)value, -cell_exp)), 4.0);
  return (int)(cell < 0 ? cell + 4 : cell);
}

static int key_by_double(int mode, int cell_exp, const float o[3], const float d[3])
{
  int c[3], s[3];
  for (int a = 0; a < 3; a++) {
    c[a] = cell_by_double(o[a], cell_exp);
    s[a] = signbit(d[a]) != 0;
  }
  if (mode == 1)
    return c[2] * 16 + c[1] * 4 + c[0];
  if (mode == 2)
    return s[2] * 32 + s[1] * 16 + s[0] * 8 + (c[2] & 1) * 4 + (c[1] & 1) * 2 + (c[0] & 1);
  return 0;
}

static int cell_of(float value, int cell_exp)
{
  float o[3] = {value, 0, 0}, d[3] = {1, 1, 1};
  return xrt_bin_key(XRT_BIN_CELL, cell_exp, o, d) & 3;
}

static void test_bin_key(void)
{
  /* cell bits worked by hand */
  static const struct {
    uint32_t bits;
    int cell_exp, cell;
  } cells[] = {
      {0x00000000u, 0, 0},    {0x80000000u, 0, 0},    /* +0, -0 */
      {0x80000000u, -128, 0}, {0x80000000u, 127, 0},
      {0x3F000000u, 0, 0},    {0xBF000000u, 0, 3},    /* 0.5, -0.5 */
      {0x3F800000u, 0, 1},    {0xBF800000u, 0, 3},    /* 1, -1 */
      {0x40400000u, 0, 3},    {0x40800000u, 0, 0},    /* 3, 4 */
      {0x40B00000u, 0, 1},    {0xC0B00000u, 0, 2},    /* 5.5 to 1, -5.5 to -6 */
      {0x40400000u, 1, 1},    {0xC0400000u, 1, 2},    /* 3 / 2 to 1, -3 / 2 to -2 */
      {0x3E99999Au, -2, 1},   {0x3F400000u, -2, 3},   /* 0.3 x 4, 0.75 x 4 */
      {0xBF400000u, -2, 1},                           /* -3 */
      {0x3F400000u, 30, 0},   {0xBF400000u, 30, 3},   /* shift under -24 */
      {0x00400000u, -128, 2}, {0x00600000u, -128, 3}, /* subnormals x 2^128 */
      {0x80200000u, -128, 3}, {0x80000001u, -128, 3}, /* -1, -2^-21 */
      {0x007FFFFFu, -128, 3}, {0x807FFFFFu, -128, 0}, /* just under 4, over -4 */
      {0x00000001u, -128, 0}, {0x80000001u, 127, 3},
      {0x4B7FFFFFu, 0, 3},    {0xCB7FFFFFu, 0, 1},    /* 2^24 - 1, shift 0 */
      {0x4B800001u, 0, 2},    {0xCB800001u, 0, 2},    /* 2^24 + 2, shift 1 */
      {0x4B800001u, -1, 0},                           /* shift 2 */
      {0x7F400000u, 127, 1},  {0x7F400000u, 126, 3},  /* 1.5 x 2^127 */
      {0xFF400000u, 126, 1},  {0x7F7FFFFFu, -128, 0}, /* largest finite */
      {0xFF7FFFFFu, -128, 0}, {0x3F800000u, 127, 0},
      {0xBF800000u, 127, 3},
  };
  for (size_t k = 0; k < sizeof cells / sizeof cells[0]; k++)
    CHECK(cell_of(xrt_f32(cells[k].bits), cells[k].cell_exp) == cells[k].cell,
          "bin cell of %08x at CELL_EXP %d: %d, %d expected", cells[k].bits, cells[k].cell_exp,
          cell_of(xrt_f32(cells[k].bits), cells[k].cell_exp), cells[k].cell);

  /* key layout */
  float o[3] = {1, 2, 3}, d[3] = {-1, 0.0f, -0.0f};
  CHECK(xrt_bin_key(XRT_BIN_CELL, 0, o, d) == 0x39, "CELL key of (1, 2, 3)");
  CHECK(xrt_bin_key(XRT_BIN_CELL_OCTANT, 0, o, d) == 0x2D, "CELL_OCTANT key of (1, 2, 3)");
  CHECK(xrt_bin_key(XRT_BIN_OFF, 0, o, d) == 0 && xrt_bin_key(3, 0, o, d) == 0, "OFF key");
  float far[3] = {-0.5f, 0x1p-127f, -0x1p100f}, up[3] = {0, 0, 0};
  CHECK(xrt_bin_key(XRT_BIN_CELL, 0, far, up) == 0x03, "CELL key of (-0.5, 2^-127, -2^100)");
  CHECK(xrt_bin_key(XRT_BIN_CELL, -128, far, up) == 0x08, "CELL key at CELL_EXP -128");

  /* turn choice */
  int count[XRT_BINS] = {0}, skip[XRT_BINS] = {0};
  CHECK(xrt_bin_choice(count, skip, 63, 8) == -1, "bin choice with every bin empty");
  count[5] = 3;
  count[9] = 7;
  count[40] = 7;
  CHECK(xrt_bin_choice(count, skip, 63, 8) == 9, "fullest bin, lower index on a tie");
  CHECK(xrt_bin_choice(count, skip, 63, 0) == 5, "BIN_SKIP 0 from bin 63 starts at bin 0");
  CHECK(xrt_bin_choice(count, skip, 5, 0) == 9, "BIN_SKIP 0 takes the next bin after the current");
  CHECK(xrt_bin_choice(count, skip, 40, 0) == 5, "BIN_SKIP 0 wraps past bin 63");
  skip[5] = 8;
  skip[40] = 8;
  CHECK(xrt_bin_choice(count, skip, 20, 8) == 40, "override after the current bin");
  CHECK(xrt_bin_choice(count, skip, 50, 8) == 5, "override wraps");
  CHECK(xrt_bin_choice(count, skip, 40, 8) == 5, "current bin comes last");
  skip[5] = 7;
  CHECK(xrt_bin_choice(count, skip, 40, 8) == 40, "current bin when it alone qualifies");
  skip[40] = 15;
  CHECK(xrt_bin_choice(count, skip, 63, 15) == 40, "saturated counter meets BIN_SKIP 15");
  count[40] = 0;
  CHECK(xrt_bin_choice(count, skip, 63, 15) == 9, "an empty bin never qualifies");

  /* random finite origins against float64 */
  uint64_t rng = 4711;
  for (int i = 0; i < 1000000; i++) {
    float origin[3], dir[3];
    for (int a = 0; a < 3; a++) {
      uint32_t bits;
      do {
        bits = xrt_rand(&rng);
        int style = (int)(xrt_rand(&rng) % 4);
        if (style == 0)
          bits &= 0x807FFFFFu;  /* subnormal or zero */
        else if (style == 1)
          bits = (bits & 0x807FFFFFu) | ((100 + xrt_rand(&rng) % 60) << 23);
      } while (((bits >> 23) & 0xFF) == 0xFF);
      origin[a] = xrt_f32(bits);
      dir[a] = xrt_f32(xrt_rand(&rng));
    }
    int cell_exp = (int)(xrt_rand(&rng) % 256) - 128;
    if (i % 2)
      cell_exp = (int)(xrt_rand(&rng) % 40) - 20;
    int mode = (int)(xrt_rand(&rng) % 4);
    int key = xrt_bin_key(mode, cell_exp, origin, dir);
    CHECK(key == key_by_double(mode, cell_exp, origin, dir),
          "bin key of (%a, %a, %a) mode %d CELL_EXP %d: %d, %d expected", origin[0], origin[1],
          origin[2], mode, cell_exp, key, key_by_double(mode, cell_exp, origin, dir));
    if (failures > 20)
      break;
  }
}

/* CASES */

static uint64_t hash_bytes(uint64_t hash, const void *data, size_t size)
{
  const uint8_t *p = data;
  for (size_t i = 0; i < size; i++)
    hash = (hash ^ p[i]) * 0x100000001B3ull;
  return hash;
}

static uint64_t hash_word(uint64_t hash, uint32_t value) { return hash_bytes(hash, &value, 4); }

static uint64_t hash_resp(uint64_t hash, const xrt_resp_t *r)
{
  const xrt_hit_t *f = &r->fields;
  uint32_t words[15] = {(uint32_t)r->kind, r->tag, (uint32_t)r->status, (uint32_t)r->hit,
                        xrt_bits(f->t), xrt_bits(f->u), xrt_bits(f->v), f->prim_id,
                        (uint32_t)f->prim_kind, (uint32_t)f->front_face, (uint32_t)f->inst_valid,
                        f->inst_id, f->user_id, r->line, 0};
  return hash_bytes(hash, words, sizeof words);
}

/* Scene image, rays and every model output of a case, to compare builds */
static void case_hashes(const xrt_cfg_t *cfg, const xrt_scene_t *scene, const xrt_rayset_t *rays,
                        const xrt_env_t *env, uint64_t *image_hash, uint64_t *result_hash)
{
  uint64_t image = 0xCBF29CE484222325ull, result = 0xCBF29CE484222325ull;
  /* Ray times enter the image hash only where a case asks for motion or
     times, so the hashes of earlier cases keep their values. */
  static const char *time_keys[] = {"motion", "motion_shape", "motion_mismatch", "line_share",
                                    "ray_time", "bad_time"};
  int uses_time = 0;
  for (int k = 0; k < 6; k++)
    uses_time |= xrt_cfg_str(cfg, time_keys[k], NULL) != NULL;
  uint64_t layout[4] = {scene->window_base, scene->window_limit, scene->spill_base,
                        scene->tlas_root};
  image = hash_bytes(image, layout, sizeof layout);
  image = hash_bytes(image, scene->image, scene->window_limit - scene->window_base);
  for (int i = 0; i < scene->num_error_lines; i++)
    image = hash_word(image, scene->error_lines[i]);
  for (int i = 0; i < rays->count; i++) {
    const xrt_ray_t *ray = &rays->rays[i];
    uint32_t words[12] = {xrt_bits(ray->origin[0]), xrt_bits(ray->origin[1]),
                          xrt_bits(ray->origin[2]), xrt_bits(ray->dir[0]), xrt_bits(ray->dir[1]),
                          xrt_bits(ray->dir[2]), xrt_bits(ray->tmin), xrt_bits(ray->tmax),
                          ray->flags, ray->mask, ray->tlas_root, ray->tag};
    image = hash_bytes(image, words, sizeof words);
    if (uses_time)
      image = hash_word(image, xrt_bits(ray->time));
  }

  static xrt_walk_t w;
  static xrt_resp_t cands[64];
  xrt_resp_t final;
  uint32_t seed = (uint32_t)xrt_cfg_num(cfg, "seed", 1);
  for (int i = 0; i < rays->count; i++) {
    int count = xrt_walk_ray(&w, env, &rays->rays[i], seed, cands, 64, &final);
    result = hash_word(result, (uint32_t)count);
    for (int k = 0; k < count && k < 64; k++)
      result = hash_resp(result, &cands[k]);
    result = hash_resp(result, &final);
    uint32_t counts[7] = {w.visit_count[0], w.visit_count[1], w.visit_count[2], w.rereads,
                          w.visits, (uint32_t)w.max_depth, w.dropped_pushes};
    result = hash_bytes(result, counts, sizeof counts);
    for (int k = 0; k < w.num_events; k++) {
      result = hash_word(result, (uint32_t)w.events[k].code);
      result = hash_word(result, w.events[k].info);
    }
  }
  *image_hash = image;
  *result_hash = result;
}

static void expect_wide(const xrt_cfg_t *cfg, const char *name, const xrt_stats_t *stats)
{
  double wide = xrt_cfg_num(cfg, "expect_min_wide", -1);
  double inverted = xrt_cfg_num(cfg, "expect_min_inverted", -1);
  double entered = xrt_cfg_num(cfg, "expect_min_inverted_entered", -1);
  double pushes = xrt_cfg_num(cfg, "expect_min_pushes", -1);
  if (wide >= 0)
    CHECK(stats->wide_nodes >= wide, "%s: %ld wide node visits, at least %.0f expected", name,
          stats->wide_nodes, wide);
  if (inverted >= 0)
    CHECK(stats->wide_inverted >= inverted, "%s: %ld inverted children tested, at least %.0f expected",
          name, stats->wide_inverted, inverted);
  if (entered >= 0)
    CHECK(stats->wide_inverted_entered >= entered,
          "%s: %ld inverted children entered, at least %.0f expected", name,
          stats->wide_inverted_entered, entered);
  if (pushes >= 0)
    CHECK(stats->max_pushes >= pushes, "%s: %d pushes at most in one step, %.0f expected", name,
          stats->max_pushes, pushes);
}

static void expect_counts(const xrt_cfg_t *cfg, const char *name, const long *counts)
{
  for (int code = 0; code < XRT_NUM_STATUS; code++) {
    char key[64];
    snprintf(key, sizeof key, "expect_min_%s", xrt_status_name(code));
    double minimum = xrt_cfg_num(cfg, key, -1);
    if (minimum >= 0)
      CHECK(counts[code] >= minimum, "%s: %ld rays with %s, at least %.0f expected", name,
            counts[code], xrt_status_name(code), minimum);
  }
  const char *only = xrt_cfg_str(cfg, "expect_status", NULL);
  if (!only)
    return;
  int wanted = xrt_status_code(only);
  CHECK(wanted >= 0, "%s: unknown status %s", name, only);
  for (int code = 0; code < XRT_NUM_STATUS; code++)
    if (code != wanted && counts[code])
      CHECK(0, "%s: %ld rays with %s, every ray expected to end with %s", name, counts[code],
            xrt_status_name(code), only);
}

/* A motion case must reach motion records and be checked by brute force. */
static void expect_motion(const xrt_cfg_t *cfg, const char *name, const xrt_scene_t *scene,
                          const xrt_stats_t *stats)
{
  double entered = xrt_cfg_num(cfg, "expect_min_motion_entered", -1);
  double bad = xrt_cfg_num(cfg, "expect_min_motion_bad", -1);
  double brute = xrt_cfg_num(cfg, "expect_min_brute", -1);
  if (xrt_cfg_num(cfg, "motion", 0) > 0) {
    CHECK(stats->motion_records > 0, "%s: no motion record was read", name);
    if (!scene->corrupt && !scene->num_error_lines)
      CHECK(stats->brute_checked > 0, "%s: no ray was checked by brute force", name);
  }
  if (entered >= 0)
    CHECK(stats->motion_entered >= entered,
          "%s: %ld motion instances entered, at least %.0f expected", name, stats->motion_entered,
          entered);
  if (bad >= 0)
    CHECK(stats->motion_bad >= bad, "%s: %ld motion instances bad, at least %.0f expected", name,
          stats->motion_bad, bad);
  if (brute >= 0)
    CHECK(stats->brute_checked >= brute,
          "%s: %ld rays checked by brute force, at least %.0f expected", name, stats->brute_checked,
          brute);
}

static void run_case(const char *path)
{
  xrt_cfg_t cfg;
  if (xrt_cfg_load(&cfg, path)) {
    fprintf(stderr, "FAIL: cannot read %s\n", path);
    failures++;
    return;
  }
  xrt_scene_t scene;
  xrt_rayset_t rays;
  xrt_env_t env;
  xrt_scene_build(&scene, &cfg);
  xrt_rays_build(&rays, &scene, &cfg);
  xrt_scene_env(&env, &scene, &cfg);
  xrt_stats_t stats = {0};
  int require_hit = !strcmp(xrt_cfg_str(&cfg, "ray_kind", ""), "watertight");
  int errors = xrt_check_rays(&env, &scene, &rays, (uint32_t)xrt_cfg_num(&cfg, "seed", 1),
                              require_hit, 0, &stats);
  printf("%-24s lines %6llu  tris %6d  rays %5d :", path,
         (unsigned long long)(scene.scene_bytes / 128), scene.num_triangles, rays.count);
  for (int code = 0; code < XRT_NUM_STATUS; code++)
    if (stats.status[code])
      printf(" %s=%ld", xrt_status_name(code), stats.status[code]);
  printf(" | cands %ld visits %ld brute %ld depth %d spilling %ld", stats.candidates,
         stats.visits, stats.brute_checked, stats.max_depth, stats.spilling);
  if (stats.spill_faults)
    printf(" spill faults %ld", stats.spill_faults);
  if (stats.wide_nodes)
    printf(" | wide %ld inverted %ld entered %ld pushes %d", stats.wide_nodes, stats.wide_inverted,
           stats.wide_inverted_entered, stats.max_pushes);
  printf("%s\n", errors ? "  SELF-CHECK ERRORS" : "");
  if (stats.motion_records)
    printf("%-24s motion records read %ld, entered %ld, bad %ld\n", path, stats.motion_records,
           stats.motion_entered, stats.motion_bad);
  if (stats.wide_nodes) {
    static const char *names[XRT_WIDE_EVENTS] = {
        "exp_min", "exp_max", "valid_none", "valid_all", "origin_nan", "origin_inf", "lo_moved",
        "hi_moved", "inverted_entered", "fp32_parent", "wide_parent", "tlas_root", "blas_root",
        "push7_cross", "push7_refill", "slopes_positive", "slopes_negative", "slopes_opposite",
        "slope_pos_zero", "slope_neg_zero", "oriented_entered", "oriented_rejected",
        "oriented_none"};
    printf("%-24s wide children entered:", path);
    for (int n = 0; n <= 8; n++)
      if (stats.wide_entered & (1u << n))
        printf(" %d", n);
    printf(" | events:");
    for (int k = 0; k < XRT_WIDE_EVENTS; k++)
      if (stats.wide_events & (1u << k))
        printf(" %s", names[k]);
    printf("\n");
  }
  uint64_t image_hash, result_hash;
  case_hashes(&cfg, &scene, &rays, &env, &image_hash, &result_hash);
  printf("%-24s image %016llx  results %016llx\n", path, (unsigned long long)image_hash,
         (unsigned long long)result_hash);
  if (errors) {
    fprintf(stderr, "FAIL: %s: %d self-check errors\n", path, errors);
    failures++;
  }
  expect_counts(&cfg, path, stats.status);
  expect_wide(&cfg, path, &stats);
  expect_motion(&cfg, path, &scene, &stats);
  free(rays.rays);
  xrt_scene_free(&scene);
}

int main(int argc, char **argv)
{
  test_directed();
  test_against_float();
  test_dequant_directed();
  test_dequant_against_float();
  printf("arithmetic: %s\n", failures ? "FAILED" : "ok");
  test_stack_limit();
  printf("stack limit: %s\n", failures ? "FAILED" : "ok");
  test_spill_blas_entry();
  printf("spill blocks outside the window: %s\n", failures ? "FAILED" : "ok");
  test_interpolation();
  test_time_intake();
  test_motion_box();
  test_turn_scene();
  test_mirror_scene();
  printf("motion records and ray time: %s\n", failures ? "FAILED" : "ok");
  test_oriented_arithmetic();
  test_oriented_thin();
  test_oriented_directed();
  test_oriented_far();
  test_oriented_random();
  test_oriented_flag();
  test_oriented_events();
  printf("oriented nodes: %s\n", failures ? "FAILED" : "ok");
  test_bin_key();
  printf("bin key: %s\n", failures ? "FAILED" : "ok");
  for (int i = 1; i < argc; i++)
    run_case(argv[i]);
  printf("%s\n", failures ? "reference model self-test FAILED" : "reference model self-test passed");
  return failures ? 1 : 0;
}
