#include "xrt_scene.h"

#include <fenv.h>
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
        "push7_cross", "push7_refill"};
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
  for (int i = 1; i < argc; i++)
    run_case(argv[i]);
  printf("%s\n", failures ? "reference model self-test FAILED" : "reference model self-test passed");
  return failures ? 1 : 0;
}
