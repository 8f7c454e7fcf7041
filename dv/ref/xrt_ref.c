#include "xrt_ref.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef unsigned __int128 u128;

/* FP32 */

float xrt_f32(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, 4);
  return value;
}

uint32_t xrt_bits(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, 4);
  return bits;
}

static float canon(float value)
{
  return isnan(value) ? xrt_f32(FP32_QNAN) : value;
}

float xrt_fadd(float a, float b) { return canon(a + b); }
float xrt_fsub(float a, float b) { return canon(a - b); }
float xrt_fmul(float a, float b) { return canon(a * b); }

static int fp_le(float a, float b) { return a <= b; }
static int fp_lt(float a, float b) { return a < b; }

/* XF FIELDS */

static int xf_sign(xf_t a) { return (int)((a >> 33) & 1); }
static int xf_exp(xf_t a) { return (int)((a >> 23) & 0x3FF); }
static uint32_t xf_frac(xf_t a) { return (uint32_t)(a & 0x7FFFFF); }

int xrt_xf_is_nan(xf_t a) { return xf_exp(a) == 1023 && xf_frac(a) != 0; }
int xrt_xf_is_inf(xf_t a) { return xf_exp(a) == 1023 && xf_frac(a) == 0; }
int xrt_xf_is_zero(xf_t a) { return xf_exp(a) == 0; }

static xf_t xf_pack(int sign, int exp, uint32_t frac)
{
  return ((xf_t)(sign & 1) << 33) | ((xf_t)(exp & 0x3FF) << 23) | (frac & 0x7FFFFF);
}

static xf_t xf_inf(int sign) { return xf_pack(sign, 1023, 0); }
static xf_t xf_zero(int sign) { return xf_pack(sign, 0, 0); }

/* Significand and scale of a finite nonzero value: value = sig * 2^e2 */
static void xf_split(xf_t a, uint32_t *sig, int *e2)
{
  *sig = xf_frac(a) | 0x800000u;
  *e2 = xf_exp(a) - 511 - 23;
}

static int msb128(u128 value)
{
  int position = -1;
  while (value) {
    value >>= 1;
    position++;
  }
  return position;
}

/* Round sign * (mant * 2^e2 + sticky below) to XF. The sticky flag may be set
   only when mant already has more than 24 bits. */
static xf_t xf_round(int sign, u128 mant, int e2, int sticky)
{
  if (mant == 0)
    return xf_zero(sign);
  int top = msb128(mant);
  if (top > 23) {
    int shift = top - 23;
    u128 rem = mant & (((u128)1 << shift) - 1);
    u128 half = (u128)1 << (shift - 1);
    mant >>= shift;
    e2 += shift;
    if (rem > half || (rem == half && (sticky || (mant & 1))))
      mant++;
    if (mant == ((u128)1 << 24)) {
      mant >>= 1;
      e2++;
    }
  } else {
    if (sticky) {
      fprintf(stderr, "xf_round: sticky on a short significand\n");
      abort();
    }
    mant <<= (23 - top);
    e2 -= (23 - top);
  }
  int biased = e2 + 23 + 511;
  if (biased >= 1023)
    return xf_inf(sign);
  if (biased < 1)
    return xf_zero(sign);
  return xf_pack(sign, biased, (uint32_t)mant & 0x7FFFFF);
}

/* CONVERSIONS */

xf_t xrt_x(float a)
{
  uint32_t bits = xrt_bits(a);
  int sign = bits >> 31;
  int exp = (bits >> 23) & 0xFF;
  uint32_t frac = bits & 0x7FFFFF;
  if (exp == 0xFF)
    return frac ? XF_QNAN : xf_inf(sign);
  if (exp == 0) {
    if (frac == 0)
      return xf_zero(sign);
    return xf_round(sign, frac, -149, 0);
  }
  return xf_pack(sign, exp + 384, frac);
}

double xrt_xf_to_double(xf_t a)
{
  if (xrt_xf_is_nan(a))
    return NAN;
  int sign = xf_sign(a);
  if (xrt_xf_is_inf(a))
    return sign ? -INFINITY : INFINITY;
  if (xrt_xf_is_zero(a))
    return sign ? -0.0 : 0.0;
  uint32_t sig;
  int e2;
  xf_split(a, &sig, &e2);
  double value = ldexp((double)sig, e2);
  return sign ? -value : value;
}

/* The double holds the XF value exactly, so the cast is the only rounding. */
float xrt_f(xf_t a)
{
  if (xrt_xf_is_nan(a))
    return xrt_f32(FP32_QNAN);
  return (float)xrt_xf_to_double(a);
}

/* XF ARITHMETIC */

xf_t xrt_xmul(xf_t a, xf_t b)
{
  if (xrt_xf_is_nan(a) || xrt_xf_is_nan(b))
    return XF_QNAN;
  int sign = xf_sign(a) ^ xf_sign(b);
  if (xrt_xf_is_inf(a) || xrt_xf_is_inf(b)) {
    if (xrt_xf_is_zero(a) || xrt_xf_is_zero(b))
      return XF_QNAN;
    return xf_inf(sign);
  }
  if (xrt_xf_is_zero(a) || xrt_xf_is_zero(b))
    return xf_zero(sign);
  uint32_t sa, sb;
  int ea, eb;
  xf_split(a, &sa, &ea);
  xf_split(b, &sb, &eb);
  return xf_round(sign, (u128)((uint64_t)sa * sb), ea + eb, 0);
}

/* Round sign * mant * 2^e2 toward +inf when up, else toward -inf. The range
   checks never act for the dequantization sums. */
static xf_t xf_round_directed(int sign, u128 mant, int e2, int up)
{
  int top = msb128(mant);
  if (top > 23) {
    int shift = top - 23;
    u128 rem = mant & (((u128)1 << shift) - 1);
    mant >>= shift;
    e2 += shift;
    if (rem && (sign ? !up : up))
      mant++;
    if (mant == ((u128)1 << 24)) {
      mant >>= 1;
      e2++;
    }
  } else {
    mant <<= (23 - top);
    e2 -= (23 - top);
  }
  int biased = e2 + 23 + 511;
  if (biased >= 1023)
    return xf_inf(sign);
  if (biased < 1)
    return xf_zero(sign);
  return xf_pack(sign, biased, (uint32_t)mant & 0x7FFFFF);
}

/* Rounding modes of an XF sum */
enum { XF_NEAREST, XF_DOWN, XF_UP };

static xf_t xf_round_mode(int sign, u128 mant, int e2, int mode)
{
  if (mode == XF_NEAREST)
    return xf_round(sign, mant, e2, 0);
  return xf_round_directed(sign, mant, e2, mode == XF_UP);
}

/* Sum of two finite nonzero operands, formed exactly and rounded once in the
   given mode. An exact cancellation gives +0 in every mode. */
static xf_t xf_add_finite(xf_t a, xf_t b, int mode)
{
  uint32_t sa, sb;
  int ea, eb;
  xf_split(a, &sa, &ea);
  xf_split(b, &sb, &eb);
  int sign_a = xf_sign(a), sign_b = xf_sign(b);
  if (eb > ea) {
    uint32_t ts = sa; sa = sb; sb = ts;
    int te = ea; ea = eb; eb = te;
    int tg = sign_a; sign_a = sign_b; sign_b = tg;
  }

  /* Past 100 bits of alignment the smaller operand only acts as sticky, so
     a one in the lowest position stands for it. It also leaves a directed
     sum strictly between the same two XF neighbours. */
  int diff = ea - eb;
  u128 big, small;
  int e2;
  if (diff <= 100) {
    big = (u128)sa << diff;
    small = sb;
    e2 = eb;
  } else {
    big = (u128)sa << 100;
    small = 1;
    e2 = ea - 100;
  }

  if (sign_a == sign_b)
    return xf_round_mode(sign_a, big + small, e2, mode);
  if (big == small)
    return xf_zero(0);
  if (big > small)
    return xf_round_mode(sign_a, big - small, e2, mode);
  return xf_round_mode(sign_b, small - big, e2, mode);
}

xf_t xrt_xadd(xf_t a, xf_t b)
{
  if (xrt_xf_is_nan(a) || xrt_xf_is_nan(b))
    return XF_QNAN;
  if (xrt_xf_is_inf(a) && xrt_xf_is_inf(b))
    return xf_sign(a) == xf_sign(b) ? a : XF_QNAN;
  if (xrt_xf_is_inf(a))
    return a;
  if (xrt_xf_is_inf(b))
    return b;
  if (xrt_xf_is_zero(a) && xrt_xf_is_zero(b))
    return xf_zero(xf_sign(a) & xf_sign(b));
  if (xrt_xf_is_zero(a))
    return b;
  if (xrt_xf_is_zero(b))
    return a;
  return xf_add_finite(a, b, XF_NEAREST);
}

xf_t xrt_xsub(xf_t a, xf_t b)
{
  if (xrt_xf_is_nan(b))
    return XF_QNAN;
  return xrt_xadd(a, b ^ ((xf_t)1 << 33));
}

/* A zero operand gives the other one unchanged, so q = 0 keeps X(origin)
   with its sign, and an exact cancellation gives +0 in both directions. */
xf_t xrt_xadd_directed(xf_t a, xf_t b, int up)
{
  if (xrt_xf_is_nan(a) || xrt_xf_is_nan(b))
    return XF_QNAN;
  if (xrt_xf_is_inf(a) && xrt_xf_is_inf(b))
    return xf_sign(a) == xf_sign(b) ? a : XF_QNAN;
  if (xrt_xf_is_inf(a) || xrt_xf_is_zero(b))
    return a;
  if (xrt_xf_is_inf(b) || xrt_xf_is_zero(a))
    return b;
  return xf_add_finite(a, b, up ? XF_UP : XF_DOWN);
}

xf_t xrt_rcpx(float a)
{
  xf_t x = xrt_x(a);
  if (xrt_xf_is_nan(x))
    return XF_QNAN;
  if (xrt_xf_is_zero(x))
    return xf_inf(xf_sign(x));
  if (xrt_xf_is_inf(x))
    return xf_zero(xf_sign(x));
  uint32_t sig;
  int e2;
  xf_split(x, &sig, &e2);
  u128 numerator = (u128)1 << 60;
  u128 quotient = numerator / sig;
  int sticky = (numerator % sig) != 0;
  return xf_round(xf_sign(x), quotient, -60 - e2, sticky);
}

/* The sums of an oriented node take the zeros of IEEE 754. An exact
   cancellation, or two zeros of opposite signs, gives +0 toward plus
   infinity and -0 toward minus infinity, unlike xrt_xadd_directed. */
xf_t xrt_xadd_toward(xf_t a, xf_t b, int up)
{
  if (xrt_xf_is_nan(a) || xrt_xf_is_nan(b))
    return XF_QNAN;
  if (xrt_xf_is_inf(a) && xrt_xf_is_inf(b))
    return xf_sign(a) == xf_sign(b) ? a : XF_QNAN;
  if (xrt_xf_is_inf(a))
    return a;
  if (xrt_xf_is_inf(b))
    return b;
  if (a == (b ^ ((xf_t)1 << 33)))
    return xf_zero(!up);
  if (xrt_xf_is_zero(a) && xrt_xf_is_zero(b))
    return a;
  if (xrt_xf_is_zero(a))
    return b;
  if (xrt_xf_is_zero(b))
    return a;
  return xf_add_finite(a, b, up ? XF_UP : XF_DOWN);
}

xf_t xrt_rcpx_xf(xf_t a)
{
  if (xrt_xf_is_nan(a))
    return XF_QNAN;
  if (xrt_xf_is_zero(a))
    return xf_inf(xf_sign(a));
  if (xrt_xf_is_inf(a))
    return xf_zero(xf_sign(a));
  uint32_t sig;
  int e2;
  xf_split(a, &sig, &e2);
  u128 numerator = (u128)1 << 80;
  return xf_round(xf_sign(a), numerator / sig, -80 - e2, (numerator % sig) != 0);
}

/* Same NaN and signed-zero rules as the hardware's min and max */
static int xf_lt(xf_t a, xf_t b) { return xrt_xf_to_double(a) < xrt_xf_to_double(b); }
static int xf_le(xf_t a, xf_t b) { return xrt_xf_to_double(a) <= xrt_xf_to_double(b); }

static xf_t xf_max(xf_t a, xf_t b)
{
  if (xrt_xf_is_nan(a))
    return xrt_xf_is_nan(b) ? XF_QNAN : b;
  if (xrt_xf_is_nan(b))
    return a;
  if (xf_lt(a, b))
    return b;
  if (xf_lt(b, a))
    return a;
  return xf_sign(a) ? b : a;
}

static xf_t xf_min(xf_t a, xf_t b)
{
  if (xrt_xf_is_nan(a))
    return xrt_xf_is_nan(b) ? XF_QNAN : b;
  if (xrt_xf_is_nan(b))
    return a;
  if (xf_lt(a, b))
    return a;
  if (xf_lt(b, a))
    return b;
  return xf_sign(a) ? a : b;
}

/* PER-RAY CONSTANTS */

void xrt_consts(xrt_consts_t *c, const float origin[3], const float dir[3])
{
  for (int i = 0; i < 3; i++) {
    c->origin[i] = origin[i];
    c->dir[i] = dir[i];
    c->rcp[i] = xrt_rcpx(dir[i]);
  }
  int kz = 0;
  if (fabsf(dir[1]) > fabsf(dir[kz]))
    kz = 1;
  if (fabsf(dir[2]) > fabsf(dir[kz]))
    kz = 2;
  int kx = (kz + 1) % 3;
  int ky = (kx + 1) % 3;
  if (xrt_bits(dir[kz]) >> 31) {
    int swap = kx; kx = ky; ky = swap;
  }
  c->kx = kx;
  c->ky = ky;
  c->kz = kz;
  c->shear_x = xrt_f(xrt_xmul(xrt_x(dir[kx]), c->rcp[kz]));
  c->shear_y = xrt_f(xrt_xmul(xrt_x(dir[ky]), c->rcp[kz]));
  c->shear_z = c->rcp[kz];
}

static int is_finite_f(float a) { return !isnan(a) && !isinf(a); }

int xrt_flags_bad(uint16_t flags)
{
  if (flags & 0xFE00)
    return 1;
  int opacity = !!(flags & XRT_RF_FORCE_OPAQUE) + !!(flags & XRT_RF_FORCE_NON_OPAQUE) +
                !!(flags & XRT_RF_CULL_OPAQUE) + !!(flags & XRT_RF_CULL_NON_OPAQUE);
  if (opacity > 1)
    return 1;
  if ((flags & XRT_RF_CULL_BACK) && (flags & XRT_RF_CULL_FRONT))
    return 1;
  if ((flags & XRT_RF_SKIP_TRIANGLES) && (flags & XRT_RF_SKIP_PROCEDURAL))
    return 1;
  if ((flags & XRT_RF_SKIP_TRIANGLES) && (flags & (XRT_RF_CULL_BACK | XRT_RF_CULL_FRONT)))
    return 1;
  return 0;
}

int xrt_intake_status(const xrt_ray_t *ray)
{
  for (int i = 0; i < 3; i++)
    if (!is_finite_f(ray->origin[i]))
      return XRT_BAD_ORIGIN;
  for (int i = 0; i < 3; i++)
    if (!is_finite_f(ray->dir[i]))
      return XRT_BAD_DIRECTION;
  if (ray->dir[0] == 0.0f && ray->dir[1] == 0.0f && ray->dir[2] == 0.0f)
    return XRT_ZERO_DIRECTION;
  if (isnan(ray->tmin) || isnan(ray->tmax) || ray->tmin < 0.0f || ray->tmin > ray->tmax ||
      (isinf(ray->tmin) && ray->tmin > 0))
    return XRT_BAD_INTERVAL;
  if (xrt_flags_bad(ray->flags))
    return XRT_BAD_FLAGS;
  if (isnan(ray->time) || ray->time < 0.0f || ray->time > 1.0f)
    return XRT_BAD_TIME;
  if (ray->mask == 0)
    return XRT_MASK_ZERO;
  return 0;
}

/* BOX TEST */

static const xf_t XF_WIDEN_DOWN = ((xf_t)510 << 23) | 0x7FFFF0;  /* 1 - 2^-20 */
static const xf_t XF_WIDEN_UP = ((xf_t)511 << 23) | 0x000008;    /* 1 + 2^-20 */

static int slab64_ray(const double origin[3], const double dir[3], const double lo[3],
                      const double hi[3], float tmin, float t_best)
{
  double enter = tmin, leave = t_best;
  for (int a = 0; a < 3; a++) {
    double o = origin[a], d = dir[a];
    if (d == 0.0) {
      if (o < lo[a] || o > hi[a])
        return 0;
      continue;
    }
    double near = d > 0 ? lo[a] : hi[a];
    double far = d > 0 ? hi[a] : lo[a];
    double tn = (near - o) / d, tf = (far - o) / d;
    if (tn > enter)
      enter = tn;
    if (tf < leave)
      leave = tf;
  }
  return enter <= leave;
}

static int slab64(const xrt_consts_t *c, const double lo[3], const double hi[3], float tmin,
                  float t_best)
{
  double origin[3], dir[3];
  for (int a = 0; a < 3; a++) {
    origin[a] = c->origin[a];
    dir[a] = c->dir[a];
  }
  return slab64_ray(origin, dir, lo, hi, tmin, t_best);
}

static int widened_compare(xf_t t_enter, xf_t t_exit, float tmin, float t_best, xf_t *enter_w,
                           xf_t *exit_w)
{
  xf_t zero = xf_zero(0);
  *enter_w = xrt_xmul(t_enter, xf_lt(zero, t_enter) ? XF_WIDEN_DOWN : XF_WIDEN_UP);
  *exit_w = xrt_xmul(t_exit, xf_lt(zero, t_exit) ? XF_WIDEN_UP : XF_WIDEN_DOWN);
  return xf_le(xf_max(*enter_w, xrt_x(tmin)), xf_min(*exit_w, xrt_x(t_best)));
}

/* Slab test on XF planes. lo64 and hi64 are the box of the float64 check. */
static int box_planes(const xrt_consts_t *c, const xf_t lo[3], const xf_t hi[3],
                      const double lo64[3], const double hi64[3], float tmin, float t_best,
                      xf_t *t_enter_out, int *self_check_error)
{
  xf_t tn[3], tf[3];
  for (int a = 0; a < 3; a++) {
    xf_t r = c->rcp[a];
    int negative = xf_sign(r);
    xf_t near = negative ? hi[a] : lo[a];
    xf_t far = negative ? lo[a] : hi[a];
    xf_t o = xrt_x(c->origin[a]);
    xf_t dn = xrt_xsub(near, o);
    xf_t df = xrt_xsub(far, o);
    int special_n = (xrt_xf_is_zero(dn) && xrt_xf_is_inf(r)) ||
                    (xrt_xf_is_inf(dn) && xrt_xf_is_zero(r));
    int special_f = (xrt_xf_is_zero(df) && xrt_xf_is_inf(r)) ||
                    (xrt_xf_is_inf(df) && xrt_xf_is_zero(r));
    tn[a] = special_n ? XF_NEG_INF : xrt_xmul(dn, r);
    tf[a] = special_f ? XF_POS_INF : xrt_xmul(df, r);
  }
  xf_t t_enter = xf_max(xf_max(tn[0], tn[1]), tn[2]);
  xf_t t_exit = xf_min(xf_min(tf[0], tf[1]), tf[2]);

  xf_t enter_w, exit_w;
  int entered = widened_compare(t_enter, t_exit, tmin, t_best, &enter_w, &exit_w);

  if (self_check_error) {
    if (xrt_xf_is_nan(enter_w) || xrt_xf_is_nan(exit_w)) {
      fprintf(stderr, "model: NaN on the box path\n");
      (*self_check_error)++;
    }
    if (!entered && slab64(c, lo64, hi64, tmin, t_best)) {
      fprintf(stderr,
              "model: float64 slab enters a box the model rejects: o=(%a %a %a) d=(%a %a %a) "
              "lo=(%a %a %a) hi=(%a %a %a) tmin=%a tbest=%a\n",
              c->origin[0], c->origin[1], c->origin[2], c->dir[0], c->dir[1], c->dir[2],
              lo64[0], lo64[1], lo64[2], hi64[0], hi64[1], hi64[2], tmin, t_best);
      (*self_check_error)++;
    }
  }
  *t_enter_out = enter_w;
  return entered;
}

int xrt_box_test(const xrt_consts_t *c, const float lo[3], const float hi[3], float tmin,
                 float t_best, xf_t *t_enter_out, int *self_check_error)
{
  for (int a = 0; a < 3; a++)
    if (isnan(lo[a]) || isnan(hi[a]))
      return 0;

  xf_t lo_x[3], hi_x[3];
  double lo64[3], hi64[3];
  for (int a = 0; a < 3; a++) {
    lo_x[a] = xrt_x(lo[a]);
    hi_x[a] = xrt_x(hi[a]);
    lo64[a] = lo[a];
    hi64[a] = hi[a];
  }
  return box_planes(c, lo_x, hi_x, lo64, hi64, tmin, t_best, t_enter_out, self_check_error);
}

/* WIDE NODES */

void xrt_wide_read(xrt_wide_t *node, const uint8_t line[128])
{
  for (int a = 0; a < 3; a++) {
    uint32_t bits = (uint32_t)line[4 * a] | ((uint32_t)line[4 * a + 1] << 8) |
                    ((uint32_t)line[4 * a + 2] << 16) | ((uint32_t)line[4 * a + 3] << 24);
    node->origin[a] = xrt_f32(bits);
    node->exp[a] = (int8_t)line[12 + a];
  }
  node->valid = line[15];
  for (int p = 0; p < 6; p++)
    for (int i = 0; i < 8; i++)
      node->q[p][i] = line[16 + 8 * p + i];
  for (int i = 0; i < 8; i++) {
    const uint8_t *r = &line[64 + 4 * i];
    node->ref[i] = (uint32_t)r[0] | ((uint32_t)r[1] << 8) | ((uint32_t)r[2] << 16) |
                   ((uint32_t)r[3] << 24);
  }
  for (int k = 0; k < 9; k++)
    node->rot[k] = (int16_t)(uint16_t)(line[96 + 2 * k] | (line[97 + 2 * k] << 8));
  node->flags = line[114];
}

void xrt_wide_write(const xrt_wide_t *node, uint8_t line[128])
{
  for (int a = 0; a < 3; a++) {
    uint32_t bits = xrt_bits(node->origin[a]);
    for (int k = 0; k < 4; k++)
      line[4 * a + k] = (uint8_t)(bits >> (8 * k));
    line[12 + a] = (uint8_t)node->exp[a];
  }
  line[15] = node->valid;
  for (int p = 0; p < 6; p++)
    for (int i = 0; i < 8; i++)
      line[16 + 8 * p + i] = node->q[p][i];
  for (int i = 0; i < 8; i++)
    for (int k = 0; k < 4; k++)
      line[64 + 4 * i + k] = (uint8_t)(node->ref[i] >> (8 * k));
  for (int k = 0; k < 9; k++) {
    line[96 + 2 * k] = (uint8_t)((uint16_t)node->rot[k] & 0xFF);
    line[97 + 2 * k] = (uint8_t)((uint16_t)node->rot[k] >> 8);
  }
  line[114] = node->flags;
}

int xrt_wide_origin_ok(const xrt_wide_t *node)
{
  for (int a = 0; a < 3; a++)
    if (!is_finite_f(node->origin[a]))
      return 0;
  return 1;
}

xf_t xrt_dequant(float origin, int e, int q, int up)
{
  xf_t o = xrt_x(origin);
  if (q == 0)
    return o;
  return xrt_xadd_directed(o, xf_round(0, (u128)q, e, 0), up);
}

/* Both terms are doubles, so the sum is the exact plane rounded once. */
double xrt_plane64(float origin, int e, int q) { return (double)origin + ldexp(q, e); }

/* Planes of child i, and the exact planes rounded to float64 for the check */
static void wide_planes(const xrt_wide_t *node, int i, xf_t lo[3], xf_t hi[3], double lo64[3],
                        double hi64[3], int *self_check_error)
{
  for (int a = 0; a < 3; a++) {
    int e = node->exp[a], qlo = node->q[a][i], qhi = node->q[3 + a][i];
    lo[a] = xrt_dequant(node->origin[a], e, qlo, 0);
    hi[a] = xrt_dequant(node->origin[a], e, qhi, 1);
    lo64[a] = xrt_plane64(node->origin[a], e, qlo);
    hi64[a] = xrt_plane64(node->origin[a], e, qhi);
    if (self_check_error &&
        (xrt_xf_to_double(lo[a]) > lo64[a] || xrt_xf_to_double(hi[a]) < hi64[a])) {
      fprintf(stderr, "model: dequantized plane inside the exact box: origin %a e %d q %d/%d\n",
              node->origin[a], e, qlo, qhi);
      (*self_check_error)++;
    }
  }
}

int xrt_wide_box_test(const xrt_consts_t *c, const xrt_wide_t *node, int i, float tmin,
                      float t_best, xf_t *t_enter, int *self_check_error)
{
  if (node->flags & XRT_WIDE_ORIENTED) {
    xrt_rotated_t rotated;
    xrt_rotate(&rotated, node->rot, c->origin, c->dir);
    return xrt_oriented_box_test(c, &rotated, node, i, tmin, t_best, t_enter, self_check_error);
  }
  xf_t lo[3], hi[3];
  double lo64[3], hi64[3];
  wide_planes(node, i, lo, hi, lo64, hi64, self_check_error);
  return box_planes(c, lo, hi, lo64, hi64, tmin, t_best, t_enter, self_check_error);
}

/* ORIENTED NODES */

xf_t xrt_rot_entry(int16_t k)
{
  if (k == 0)
    return xf_zero(0);
  return xf_round(k < 0, (u128)(k < 0 ? -(int32_t)k : k), -14, 0);
}

/* 2^(e - 18) for the largest component in [2^e, 2^(e+1)), from the FP32
   bits alone, or +0 for a zero vector */
xf_t xrt_rot_bound(const float v[3])
{
  int found = 0, top = 0;
  for (int j = 0; j < 3; j++) {
    uint32_t bits = xrt_bits(v[j]) & 0x7FFFFFFFu;
    if (bits == 0)
      continue;
    int exp = (int)(bits >> 23);
    int e = exp ? exp - 127 : msb128(bits) - 149;
    if (!found || e > top)
      top = e;
    found = 1;
  }
  if (!found)
    return xf_zero(0);
  return xf_pack(0, top - 18 + 511, 0);
}

static xf_t rotate_row(const int16_t row[3], const float v[3])
{
  xf_t p0 = xrt_xmul(xrt_rot_entry(row[0]), xrt_x(v[0]));
  xf_t p1 = xrt_xmul(xrt_rot_entry(row[1]), xrt_x(v[1]));
  xf_t p2 = xrt_xmul(xrt_rot_entry(row[2]), xrt_x(v[2]));
  return xrt_xadd(xrt_xadd(p0, p1), p2);
}

void xrt_rotate(xrt_rotated_t *r, const int16_t rot[9], const float origin[3],
                const float dir[3])
{
  xf_t sign = (xf_t)1 << 33;
  r->origin_bound = xrt_rot_bound(origin);
  r->dir_bound = xrt_rot_bound(dir);
  for (int a = 0; a < 3; a++) {
    r->origin[a] = rotate_row(&rot[3 * a], origin);
    r->dir[a] = rotate_row(&rot[3 * a], dir);
    r->lower_origin[a] = xrt_xadd_toward(r->origin[a], r->origin_bound, 1);
    r->upper_origin[a] = xrt_xadd_toward(r->origin[a], r->origin_bound ^ sign, 0);
    r->lower_slope[a] = xrt_xadd_toward(r->dir[a], r->dir_bound, 1);
    r->upper_slope[a] = xrt_xadd_toward(r->dir[a], r->dir_bound ^ sign, 0);
    r->lower_rcp[a] = xrt_rcpx_xf(r->lower_slope[a]);
    r->upper_rcp[a] = xrt_rcpx_xf(r->upper_slope[a]);
  }
}

/* Distance to one plane. A zero times an infinity counts as -inf for an
   entry and +inf for an exit. */
static xf_t plane_distance(xf_t plane, xf_t origin, xf_t rcp, int entry)
{
  xf_t offset = xrt_xsub(plane, origin);
  if ((xrt_xf_is_zero(offset) && xrt_xf_is_inf(rcp)) ||
      (xrt_xf_is_inf(offset) && xrt_xf_is_zero(rcp)))
    return entry ? XF_NEG_INF : XF_POS_INF;
  return xrt_xmul(offset, rcp);
}

int xrt_slab_roles(const xf_t lo[3], const xf_t hi[3], const xf_t lower_origin[3],
                   const xf_t upper_origin[3], const xf_t lower_rcp[3], const xf_t upper_rcp[3],
                   float tmin, float t_best, xf_t *t_enter_out, xf_t *t_exit_out)
{
  xf_t t_enter = XF_NEG_INF, t_exit = XF_POS_INF;
  int entries = 0, exits = 0;
  for (int a = 0; a < 3; a++) {
    for (int upper = 0; upper < 2; upper++) {
      xf_t rcp = upper ? upper_rcp[a] : lower_rcp[a];
      int entry = upper ? xf_sign(rcp) : !xf_sign(rcp);
      xf_t t = plane_distance(upper ? hi[a] : lo[a], upper ? upper_origin[a] : lower_origin[a],
                              rcp, entry);
      if (entry)
        t_enter = entries++ ? xf_max(t_enter, t) : t;
      else
        t_exit = exits++ ? xf_min(t_exit, t) : t;
    }
  }
  xf_t exit_w;
  int entered = widened_compare(t_enter, t_exit, tmin, t_best, t_enter_out, &exit_w);
  if (t_exit_out)
    *t_exit_out = exit_w;
  return entered;
}

/* The float64 test rotates the FP32 ray by the exact entries and takes no
   margin. Its own roundings of R o and R d stay below 2^-50 of the largest
   component, far inside the slack that Eo and Ed leave beyond the model's
   rotation error (more than 15 x 2^-24 of that component), and the widening
   covers its division, so any float64 entry that the model rejects is a
   fault. */
int xrt_oriented_box_test(const xrt_consts_t *c, const xrt_rotated_t *rotated,
                          const xrt_wide_t *node, int i, float tmin, float t_best,
                          xf_t *t_enter, int *self_check_error)
{
  xf_t lo[3], hi[3], t_exit;
  double lo64[3], hi64[3];
  wide_planes(node, i, lo, hi, lo64, hi64, self_check_error);
  int entered = xrt_slab_roles(lo, hi, rotated->lower_origin, rotated->upper_origin,
                               rotated->lower_rcp, rotated->upper_rcp, tmin, t_best, t_enter,
                               &t_exit);
  if (!self_check_error)
    return entered;

  if (xrt_xf_is_nan(*t_enter) || xrt_xf_is_nan(t_exit)) {
    fprintf(stderr, "model: NaN on the oriented box path\n");
    (*self_check_error)++;
  }
  double origin64[3], dir64[3];
  for (int a = 0; a < 3; a++) {
    const int16_t *row = &node->rot[3 * a];
    origin64[a] = ldexp(row[0], -14) * c->origin[0] + ldexp(row[1], -14) * c->origin[1] +
                  ldexp(row[2], -14) * c->origin[2];
    dir64[a] = ldexp(row[0], -14) * c->dir[0] + ldexp(row[1], -14) * c->dir[1] +
               ldexp(row[2], -14) * c->dir[2];
  }
  if (!entered && slab64_ray(origin64, dir64, lo64, hi64, tmin, t_best)) {
    fprintf(stderr,
            "model: float64 slab enters an oriented box the model rejects: o=(%a %a %a) "
            "d=(%a %a %a) R=(%d %d %d %d %d %d %d %d %d) lo=(%a %a %a) hi=(%a %a %a) tmin=%a "
            "tbest=%a\n",
            c->origin[0], c->origin[1], c->origin[2], c->dir[0], c->dir[1], c->dir[2],
            node->rot[0], node->rot[1], node->rot[2], node->rot[3], node->rot[4], node->rot[5],
            node->rot[6], node->rot[7], node->rot[8], lo64[0], lo64[1], lo64[2], hi64[0], hi64[1],
            hi64[2], tmin, t_best);
    (*self_check_error)++;
  }
  return entered;
}

/* TRIANGLE TEST */

static float edge(float a, float b, float c, float d)
{
  float value = xrt_fsub(xrt_fmul(a, b), xrt_fmul(c, d));
  if (value == 0.0f)
    value = (float)((double)a * b - (double)c * d);
  return value;
}

int xrt_tri_test(const xrt_consts_t *c, const float v0[3], const float v1[3],
                 const float v2[3], uint32_t geom_flags, uint16_t ray_flags,
                 uint8_t inst_flags, float tmin, float t_best, int has_hit,
                 xrt_tri_result_t *result)
{
  float A[3], B[3], C[3];
  for (int j = 0; j < 3; j++) {
    A[j] = xrt_fsub(v0[j], c->origin[j]);
    B[j] = xrt_fsub(v1[j], c->origin[j]);
    C[j] = xrt_fsub(v2[j], c->origin[j]);
  }
  int kx = c->kx, ky = c->ky, kz = c->kz;
  float Ax = xrt_fsub(A[kx], xrt_fmul(c->shear_x, A[kz]));
  float Ay = xrt_fsub(A[ky], xrt_fmul(c->shear_y, A[kz]));
  float Bx = xrt_fsub(B[kx], xrt_fmul(c->shear_x, B[kz]));
  float By = xrt_fsub(B[ky], xrt_fmul(c->shear_y, B[kz]));
  float Cx = xrt_fsub(C[kx], xrt_fmul(c->shear_x, C[kz]));
  float Cy = xrt_fsub(C[ky], xrt_fmul(c->shear_y, C[kz]));

  float U = edge(Cx, By, Cy, Bx);
  float V = edge(Ax, Cy, Ay, Cx);
  float W = edge(Bx, Ay, By, Ax);
  if (isnan(U) || isnan(V) || isnan(W))
    return 0;
  if ((U < 0 || V < 0 || W < 0) && (U > 0 || V > 0 || W > 0))
    return 0;
  float det = xrt_fadd(xrt_fadd(U, V), W);
  if (det == 0.0f || isnan(det))
    return 0;

  int front = det > 0;
  if (inst_flags & XRT_IF_FLIP_FACING)
    front = !front;
  if (!(inst_flags & XRT_IF_DISABLE_CULL)) {
    if ((ray_flags & XRT_RF_CULL_BACK) && !front)
      return 0;
    if ((ray_flags & XRT_RF_CULL_FRONT) && front)
      return 0;
  }
  int opaque = geom_flags & 1;
  if (inst_flags & XRT_IF_FORCE_OPAQUE)
    opaque = 1;
  else if (inst_flags & XRT_IF_FORCE_NON_OPAQUE)
    opaque = 0;
  if (ray_flags & XRT_RF_FORCE_OPAQUE)
    opaque = 1;
  else if (ray_flags & XRT_RF_FORCE_NON_OPAQUE)
    opaque = 0;
  if ((ray_flags & XRT_RF_CULL_OPAQUE) && opaque)
    return 0;
  if ((ray_flags & XRT_RF_CULL_NON_OPAQUE) && !opaque)
    return 0;

  xf_t Az = xrt_xmul(c->shear_z, xrt_x(A[kz]));
  xf_t Bz = xrt_xmul(c->shear_z, xrt_x(B[kz]));
  xf_t Cz = xrt_xmul(c->shear_z, xrt_x(C[kz]));
  xf_t T = xrt_xadd(xrt_xadd(xrt_xmul(xrt_x(U), Az), xrt_xmul(xrt_x(V), Bz)),
                    xrt_xmul(xrt_x(W), Cz));
  xf_t q = xrt_rcpx(det);
  float t = xrt_f(xrt_xmul(T, q));
  float u = xrt_f(xrt_xmul(xrt_x(U), q));
  float v = xrt_f(xrt_xmul(xrt_x(V), q));

  if (isnan(t))
    return 0;
  if (!(fp_le(tmin, t) && (fp_lt(t, t_best) || (!has_hit && fp_le(t, t_best)))))
    return 0;
  result->t = t;
  result->u = u;
  result->v = v;
  result->front_face = front;
  result->opaque = opaque;
  return 1;
}

/* INSTANCE TRANSFORM */

void xrt_interpolate(const float m0[12], const float m1[12], float time, float w0, float m[12])
{
  for (int i = 0; i < 12; i++)
    m[i] = xrt_fadd(xrt_fmul(w0, m0[i]), xrt_fmul(time, m1[i]));
}

int xrt_inst_transform(const float m[12], uint8_t inst_mask, const xrt_ray_t *ray,
                       const float origin[3], const float dir[3], xrt_consts_t *object)
{
  if ((inst_mask & ray->mask) == 0)
    return 1;
  for (int i = 0; i < 12; i++)
    if (!is_finite_f(m[i]))
      return 2;

  float m00 = m[0], m01 = m[1], m02 = m[2];
  float m10 = m[4], m11 = m[5], m12 = m[6];
  float m20 = m[8], m21 = m[9], m22 = m[10];
  float c0 = xrt_fsub(xrt_fmul(m11, m22), xrt_fmul(m12, m21));
  float c1 = xrt_fsub(xrt_fmul(m10, m22), xrt_fmul(m12, m20));
  float c2 = xrt_fsub(xrt_fmul(m10, m21), xrt_fmul(m11, m20));
  float det = xrt_fadd(xrt_fsub(xrt_fmul(m00, c0), xrt_fmul(m01, c1)), xrt_fmul(m02, c2));
  float a00 = fabsf(m00), a01 = fabsf(m01), a02 = fabsf(m02);
  float a10 = fabsf(m10), a11 = fabsf(m11), a12 = fabsf(m12);
  float a20 = fabsf(m20), a21 = fabsf(m21), a22 = fabsf(m22);
  float p0 = xrt_fmul(a00, xrt_fadd(xrt_fmul(a11, a22), xrt_fmul(a12, a21)));
  float p1 = xrt_fmul(a01, xrt_fadd(xrt_fmul(a10, a22), xrt_fmul(a12, a20)));
  float p2 = xrt_fmul(a02, xrt_fadd(xrt_fmul(a10, a21), xrt_fmul(a11, a20)));
  float P = xrt_fadd(xrt_fadd(p0, p1), p2);
  if (!is_finite_f(P) || !(P >= ldexpf(1.0f, -100)) ||
      !(fabsf(det) > xrt_fmul(ldexpf(1.0f, -20), P)))
    return 2;

  float o[3], d[3];
  for (int i = 0; i < 3; i++) {
    const float *row = &m[4 * i];
    o[i] = xrt_fadd(xrt_fadd(xrt_fadd(xrt_fmul(row[0], origin[0]), xrt_fmul(row[1], origin[1])),
                             xrt_fmul(row[2], origin[2])),
                    row[3]);
    d[i] = xrt_fadd(xrt_fadd(xrt_fmul(row[0], dir[0]), xrt_fmul(row[1], dir[1])),
                    xrt_fmul(row[2], dir[2]));
  }
  for (int i = 0; i < 3; i++)
    if (!is_finite_f(o[i]) || !is_finite_f(d[i]))
      return 2;
  if (d[0] == 0.0f && d[1] == 0.0f && d[2] == 0.0f)
    return 2;
  xrt_consts(object, o, d);
  return 0;
}

/* WALK */

enum { PH_TAKE, PH_LEAF, PH_WAIT, PH_DONE };
enum { ROLE_TLAS_ROOT, ROLE_BLAS_ROOT, ROLE_OTHER };

static uint32_t rd32(const uint8_t *p)
{
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static float rdf(const uint8_t *p) { return xrt_f32(rd32(p)); }

static void add_event(xrt_walk_t *w, int code, uint32_t info)
{
  if (w->num_events < XRT_MAX_EVENTS) {
    w->events[w->num_events].code = code;
    w->events[w->num_events].info = info;
    w->num_events++;
  }
}

static void finish(xrt_walk_t *w, int status, uint32_t info)
{
  if (w->fault == XRT_FAULT_PENDING)
    w->fault = XRT_FAULT_SAME_STEP;
  if (w->overflowed && (status == XRT_HIT || status == XRT_MISS))
    status = XRT_STACK_OVERFLOW;
  memset(&w->final, 0, sizeof w->final);
  w->final.kind = 0;
  w->final.tag = w->ray.tag;
  w->final.status = status;
  if (status == XRT_HIT) {
    w->final.hit = 1;
    w->final.fields = w->hit;
  }
  if (status >= XRT_VISIT_LIMIT && status <= XRT_STACK_OVERFLOW)
    add_event(w, status, info);
  w->phase = PH_DONE;
}

static void finish_walk(xrt_walk_t *w) { finish(w, w->has_hit ? XRT_HIT : XRT_MISS, 0); }

static const xrt_consts_t *current(const xrt_walk_t *w)
{
  return w->mode ? &w->object : &w->world;
}

static void set_instance_fields(const xrt_walk_t *w, xrt_hit_t *hit)
{
  hit->inst_valid = w->mode;
  hit->inst_id = w->mode ? w->inst_id : 0;
  hit->user_id = w->mode ? w->user_id : 0;
}

static void commit(xrt_walk_t *w, const xrt_hit_t *hit)
{
  w->has_hit = 1;
  w->hit = *hit;
  w->t_best = hit->t;
}

/* Returns 0 when the ray ended instead of getting the line. */
static int visit(xrt_walk_t *w, int kind, uint32_t line, int reread)
{
  if (!reread) {
    if (w->visits >= w->env->visit_limit) {
      finish(w, XRT_VISIT_LIMIT, 0);
      return 0;
    }
    w->visits++;
  }
  /* the fetch ends the ray on its line before its next step */
  if ((uint64_t)line >= w->env->window_lines) {
    if (w->fault == XRT_FAULT_PENDING)
      w->fault = XRT_FAULT_NEXT_LINE;
    finish(w, XRT_WINDOW, line);
    return 0;
  }
  if (w->on_visit)
    w->on_visit(w->visit_context, kind, line, reread);
  if (w->env->read_line(w->env->context, line, w->line_data)) {
    if (w->fault == XRT_FAULT_PENDING)
      w->fault = XRT_FAULT_NEXT_LINE;
    finish(w, XRT_AXI_READ, line);
    return 0;
  }
  if (reread)
    w->rereads++;
  else
    w->visit_count[kind]++;

  /* the line's result is the next step, where a spill fault ends the ray */
  if (w->fault == XRT_FAULT_PENDING) {
    w->fault = XRT_FAULT_ENDED;
    w->fault_kind = kind;
    finish(w, XRT_WINDOW, 0);
    return 0;
  }
  return 1;
}

static int effective_depth(const xrt_walk_t *w)
{
  return w->mode ? w->blas_base + (w->depth - w->boundary) : w->depth;
}

/* SPILL BLOCKS */

/* First write of each block only, because a later write goes to an address
   already checked. */
static void spill_block(xrt_walk_t *w, int block, int at_entry)
{
  if (block < 0 || block > 31 || w->fault != XRT_FAULT_NONE)
    return;
  if (w->env->spill_outside & (1u << block)) {
    w->fault = XRT_FAULT_PENDING;
    w->fault_block = block;
    w->fault_at_entry = at_entry;
    w->spilled_before_fault = w->spilled;
    return;
  }
  w->spilled |= 1u << block;
}

/* A TLAS push of entry 8 x (b + 2) writes block b out of the ring. A BLAS
   keeps one half, so its push of entry 8 x (b + 1) writes block b, and its
   first push writes the older TLAS entries of that half. */
static void note_push(xrt_walk_t *w, int entry)
{
  if (entry % 8)
    return;
  if (!w->mode)
    spill_block(w, entry / 8 - 2, 0);
  else if (entry == w->blas_base)
    spill_block(w, entry / 8 - 2, 1);
  else
    spill_block(w, entry / 8 - 1, 0);
}

/* Taking a reference only records it, so a long walk never nests calls. */
static void take(xrt_walk_t *w, uint32_t ref, int role)
{
  w->next_ref = ref;
  w->next_role = role;
  w->phase = PH_TAKE;
}

static void pop(xrt_walk_t *w)
{
  if (w->mode && w->depth == w->boundary) {
    w->mode = 0;
    w->seg_count = 0;
    if (w->cont_valid) {
      w->cont_valid = 0;
      take(w, w->cont, ROLE_OTHER);
    } else {
      finish_walk(w);
    }
    return;
  }
  if (!w->mode && w->depth == 0) {
    finish_walk(w);
    return;
  }
  w->depth--;
  /* a TLAS pop that empties a half with blocks in memory refills that half */
  if (!w->mode && w->depth % 8 == 0)
    w->refill_entry = w->depth >= 16 ? w->depth : -1;
  take(w, w->stack[w->depth], ROLE_OTHER);
}

static int skipped(const xrt_walk_t *w, uint32_t ref)
{
  int type = ref >> 30;
  return (type == XRT_REF_TRI && (w->ray.flags & XRT_RF_SKIP_TRIANGLES)) ||
         (type == XRT_REF_PROC && (w->ray.flags & XRT_RF_SKIP_PROCEDURAL));
}

static void candidate_procedural(xrt_walk_t *w, uint32_t ref)
{
  memset(&w->cand, 0, sizeof w->cand);
  w->cand.t = w->t_best;
  w->cand.prim_id = ref & 0x3FFFFFFF;
  w->cand.prim_kind = 1;
  set_instance_fields(w, &w->cand);
  w->cand_kind = 1;
  w->phase = PH_WAIT;
}

/* A tree never takes a node line twice between two mode changes, so a
   second take means a reference back to an ancestor. */
static void note_segment_line(xrt_walk_t *w, uint32_t line)
{
  for (int i = 0; i < w->seg_count; i++)
    if (w->seg_lines[i] == line) {
      w->revisits++;
      return;
    }
  if (w->seg_count < 256)
    w->seg_lines[w->seg_count++] = line;
}

static void note_planes(xrt_walk_t *w, const float lo[3], const float hi[3])
{
  const xrt_consts_t *c = current(w);
  for (int a = 0; a < 3; a++)
    if (c->dir[a] == 0.0f && (c->origin[a] == lo[a] || c->origin[a] == hi[a]))
      w->plane_zero[signbit(c->dir[a]) ? 1 : 0]++;
}

/* The planes of an oriented node lie across the ray's axes, so they count
   for no zero direction component. */
static void note_wide_planes(xrt_walk_t *w, const xrt_wide_t *node, int i)
{
  const xrt_consts_t *c = current(w);
  int oriented = (node->flags & XRT_WIDE_ORIENTED) != 0;
  for (int a = 0; a < 3; a++) {
    int e = node->exp[a];
    xf_t lo = xrt_dequant(node->origin[a], e, node->q[a][i], 0);
    xf_t hi = xrt_dequant(node->origin[a], e, node->q[3 + a][i], 1);
    double lo64 = xrt_xf_to_double(lo), hi64 = xrt_xf_to_double(hi);
    if (!oriented && c->dir[a] == 0.0f && (c->origin[a] == lo64 || c->origin[a] == hi64))
      w->plane_zero[signbit(c->dir[a]) ? 1 : 0]++;
    if (e == -128)
      w->wide_events |= 1u << XRT_WIDE_EXP_MIN;
    if (e == 127)
      w->wide_events |= 1u << XRT_WIDE_EXP_MAX;
    /* the sum is exact when both roundings agree */
    if (lo != xrt_dequant(node->origin[a], e, node->q[a][i], 1))
      w->wide_events |= 1u << XRT_WIDE_LO_MOVED;
    if (hi != xrt_dequant(node->origin[a], e, node->q[3 + a][i], 0))
      w->wide_events |= 1u << XRT_WIDE_HI_MOVED;
  }
}

static void note_slopes(xrt_walk_t *w, const xrt_rotated_t *rotated)
{
  xf_t zero = xf_zero(0);
  for (int a = 0; a < 3; a++) {
    xf_t lower = rotated->lower_slope[a], upper = rotated->upper_slope[a];
    if (xf_lt(zero, lower) && xf_lt(zero, upper))
      w->wide_events |= 1u << XRT_WIDE_SLOPES_POSITIVE;
    if (xf_lt(lower, zero) && xf_lt(upper, zero))
      w->wide_events |= 1u << XRT_WIDE_SLOPES_NEGATIVE;
    if (xf_lt(zero, lower) && xf_lt(upper, zero))
      w->wide_events |= 1u << XRT_WIDE_SLOPES_OPPOSITE;
    if (lower == zero)
      w->wide_events |= 1u << XRT_WIDE_SLOPE_POS_ZERO;
    if (upper == (zero | (xf_t)1 << 33))
      w->wide_events |= 1u << XRT_WIDE_SLOPE_NEG_ZERO;
  }
}

/* Lanes of a wide node: a clear valid bit or a NaN or infinite origin
   enters nothing. */
static void wide_box_tests(xrt_walk_t *w, uint32_t child[8], int entered[8], xf_t t_enter[8])
{
  xrt_wide_t node;
  xrt_wide_read(&node, w->line_data);
  int origin_ok = xrt_wide_origin_ok(&node);
  int oriented = (node.flags & XRT_WIDE_ORIENTED) != 0;
  xrt_rotated_t rotated;
  if (oriented) {
    xrt_rotate(&rotated, node.rot, current(w)->origin, current(w)->dir);
    note_slopes(w, &rotated);
    if (node.valid == 0x00)
      w->wide_events |= 1u << XRT_WIDE_ORIENTED_NONE;
  }
  w->wide_nodes++;
  if (node.valid == 0x00)
    w->wide_events |= 1u << XRT_WIDE_VALID_NONE;
  if (node.valid == 0xFF)
    w->wide_events |= 1u << XRT_WIDE_VALID_ALL;
  for (int a = 0; a < 3; a++) {
    if (isnan(node.origin[a]))
      w->wide_events |= 1u << XRT_WIDE_ORIGIN_NAN;
    if (isinf(node.origin[a]))
      w->wide_events |= 1u << XRT_WIDE_ORIGIN_INF;
  }
  int count = 0;
  for (int i = 0; i < 8; i++) {
    child[i] = node.ref[i];
    entered[i] = 0;
    if (!origin_ok || !(node.valid & (1u << i)))
      continue;
    w->box_tests++;
    note_wide_planes(w, &node, i);
    if (oriented) {
      entered[i] = xrt_oriented_box_test(current(w), &rotated, &node, i, w->ray.tmin, w->t_best,
                                         &t_enter[i], &w->self_check_errors);
      w->wide_events |= 1u << (entered[i] ? XRT_WIDE_ORIENTED_ENTERED : XRT_WIDE_ORIENTED_REJECTED);
    } else {
      entered[i] = xrt_wide_box_test(current(w), &node, i, w->ray.tmin, w->t_best, &t_enter[i],
                                     &w->self_check_errors);
    }
    count += entered[i];
    for (int a = 0; a < 3; a++)
      if (node.q[a][i] > node.q[3 + a][i]) {
        w->wide_inverted++;
        w->wide_inverted_entered += entered[i];
        if (entered[i])
          w->wide_events |= 1u << XRT_WIDE_INVERTED_ENTERED;
        break;
      }
  }
  w->wide_entered |= 1u << count;
}

static void do_node(xrt_walk_t *w, int wide)
{
  float lo[4][3], hi[4][3];
  uint32_t child[8];
  int entered[8];
  xf_t t_enter[8];
  int lanes = wide ? 8 : 4;
  if (wide) {
    wide_box_tests(w, child, entered, t_enter);
  } else {
    for (int i = 0; i < 4; i++) {
      for (int a = 0; a < 3; a++) {
        lo[i][a] = rdf(&w->line_data[16 * a + 4 * i]);
        hi[i][a] = rdf(&w->line_data[48 + 16 * a + 4 * i]);
      }
      child[i] = rd32(&w->line_data[96 + 4 * i]);
    }
    for (int i = 0; i < 4; i++) {
      w->box_tests++;
      note_planes(w, lo[i], hi[i]);
      entered[i] = xrt_box_test(current(w), lo[i], hi[i], w->ray.tmin, w->t_best, &t_enter[i],
                                &w->self_check_errors);
    }
  }

  int order[8], count = 0;
  double key[8];
  for (int i = 0; i < lanes; i++) {
    if (!entered[i])
      continue;
    double value = xrt_xf_to_double(t_enter[i]);
    int at = count;
    while (at > 0 && key[at - 1] > value) {
      key[at] = key[at - 1];
      order[at] = order[at - 1];
      at--;
    }
    key[at] = value;
    order[at] = i;
    count++;
  }

  uint32_t kept[8];
  int num_kept = 0;
  for (int j = 0; j < count; j++)
    if (!skipped(w, child[order[j]]))
      kept[num_kept++] = child[order[j]];
  if (num_kept == 0) {
    pop(w);
    return;
  }
  if (num_kept - 1 > w->max_pushes)
    w->max_pushes = num_kept - 1;
  for (int j = 0; j < num_kept; j++)
    if ((kept[j] >> 30) == XRT_REF_NODE && ((kept[j] & XRT_NODE_WIDE) != 0) != wide)
      w->wide_events |= 1u << (wide ? XRT_WIDE_WIDE_PARENT : XRT_WIDE_FP32_PARENT);

  /* farthest first, so a full stack keeps the farthest children */
  int first = effective_depth(w), pushed = 0;
  for (int j = num_kept - 1; j >= 1; j--) {
    if (effective_depth(w) < w->env->stack_limit) {
      note_push(w, effective_depth(w));
      w->stack[w->depth++] = kept[j];
      pushed++;
    } else {
      w->overflowed = 1;
      w->dropped_pushes++;
    }
  }
  if (pushed == 7 && first / 8 != (first + 6) / 8)
    w->wide_events |= 1u << XRT_WIDE_PUSH7_CROSS;
  if (pushed == 7 && !w->mode && w->refill_entry >= 0 && first + 7 > w->refill_entry)
    w->wide_events |= 1u << XRT_WIDE_PUSH7_REFILL;
  if (pushed && !w->mode && w->refill_entry >= 0 && first + pushed > w->refill_entry)
    w->refill_entry = -1;
  if (effective_depth(w) > w->max_depth)
    w->max_depth = effective_depth(w);
  take(w, kept[0], ROLE_OTHER);
}

static void do_instance(xrt_walk_t *w, uint32_t ref)
{
  int motion = (ref & XRT_INST_MOTION) != 0;
  const uint8_t *record = &w->line_data[(!motion && (ref & 1)) ? 64 : 0];
  float m[12];
  for (int i = 0; i < 12; i++)
    m[i] = rdf(&record[4 * i]);
  if (motion) {
    float m1[12];
    for (int i = 0; i < 12; i++)
      m1[i] = rdf(&record[64 + 4 * i]);
    xrt_interpolate(m, m1, w->ray.time, w->w0, m);
  }
  uint32_t blas_root = rd32(&record[48]);
  uint8_t mask = record[52];
  uint8_t flags = record[53];
  uint32_t user_id = record[56] | (record[57] << 8) | (record[58] << 16);
  uint32_t inst_id = (ref & XRT_INST_OFFSET) << motion;

  int result = xrt_inst_transform(m, mask, &w->ray, w->ray.origin, w->ray.dir, &w->object);
  if (result == 2)
    add_event(w, XRT_BAD_MATRIX, inst_id);
  if (result == 1)
    w->masked_instances++;
  if (motion) {
    w->motion_records++;
    w->motion_entered += result == 0;
    w->motion_bad += result == 2;
  }
  if (result != 0) {
    pop(w);
    return;
  }

  w->mode = 1;
  w->seg_count = 0;
  w->cont_valid = 0;
  w->refill_entry = -1;
  if (w->depth > 0) {
    w->depth--;
    w->cont = w->stack[w->depth];
    w->cont_valid = 1;
  }
  w->boundary = w->depth;
  w->blas_base = (w->depth + 7) & ~7;
  w->inst_id = inst_id;
  w->user_id = user_id;
  w->inst_flags = flags;
  take(w, blas_root, ROLE_BLAS_ROOT);
}

static void do_take(xrt_walk_t *w)
{
  uint32_t ref = w->next_ref;
  int role = w->next_role;
  int type = ref >> 30;
  if (skipped(w, ref)) {
    if (role == ROLE_TLAS_ROOT) {
      finish(w, XRT_MISS, 0);
      return;
    }
    if (role == ROLE_BLAS_ROOT) {
      pop(w);
      return;
    }
    fprintf(stderr, "model: a filtered reference reached take\n");
    w->self_check_errors++;
    pop(w);
    return;
  }
  if (type == XRT_REF_INST && w->mode) {
    finish(w, XRT_NESTED_INSTANCE, 0);
    return;
  }
  switch (type) {
  case XRT_REF_PROC:
    candidate_procedural(w, ref);
    return;
  case XRT_REF_NODE:
    note_segment_line(w, ref & XRT_NODE_LINE);
    if (!visit(w, XRT_VISIT_BOX, ref & XRT_NODE_LINE, 0))
      return;
    if ((ref & XRT_NODE_WIDE) && role == ROLE_TLAS_ROOT)
      w->wide_events |= 1u << XRT_WIDE_TLAS_ROOT;
    if ((ref & XRT_NODE_WIDE) && role == ROLE_BLAS_ROOT)
      w->wide_events |= 1u << XRT_WIDE_BLAS_ROOT;
    do_node(w, (ref & XRT_NODE_WIDE) != 0);
    return;
  case XRT_REF_TRI:
    w->leaf_ref = ref;
    w->leaf_line = 0;
    w->leaf_next_tri = 0;
    w->phase = PH_LEAF;
    return;
  default:
    if (visit(w, XRT_VISIT_XFORM, (ref & XRT_INST_MOTION) ? ref & XRT_INST_OFFSET
                                                         : (ref & XRT_INST_OFFSET) >> 1, 0))
      do_instance(w, ref);
    return;
  }
}

/* One line of the current triangle leaf, from leaf_next_tri on. */
static void do_leaf_line(xrt_walk_t *w)
{
  int count = ((w->leaf_ref >> 28) & 3) + 1;
  int lines = (count + 1) / 2;
  uint32_t line = (w->leaf_ref & 0x0FFFFFFF) + w->leaf_line;
  int first = w->leaf_next_tri;

  if (first < 2 && 2 * w->leaf_line + first < count) {
    if (!visit(w, XRT_VISIT_TRI, line, first != 0))
      return;
    const xrt_consts_t *c = current(w);
    uint8_t inst_flags = w->mode ? w->inst_flags : 0;
    for (int i = first; i < 2; i++) {
      if (2 * w->leaf_line + i >= count)
        break;
      const uint8_t *tri = &w->line_data[64 * i];
      float v0[3], v1[3], v2[3];
      for (int a = 0; a < 3; a++) {
        v0[a] = rdf(&tri[4 * a]);
        v1[a] = rdf(&tri[12 + 4 * a]);
        v2[a] = rdf(&tri[24 + 4 * a]);
      }
      uint32_t prim_id = rd32(&tri[36]);
      uint32_t geom = rd32(&tri[40]);
      for (int f = 0; f < 4; f++)
        if (inst_flags & (1u << f))
          w->inst_flag_tests[f]++;
      if ((inst_flags & 3) == 3)
        w->inst_flag_tests[4]++;
      xrt_tri_result_t r;
      if (!xrt_tri_test(c, v0, v1, v2, geom, w->ray.flags, inst_flags, w->ray.tmin,
                        w->t_best, w->has_hit, &r))
        continue;
      xrt_hit_t hit;
      memset(&hit, 0, sizeof hit);
      hit.t = r.t;
      hit.u = r.u;
      hit.v = r.v;
      hit.prim_id = prim_id;
      hit.front_face = r.front_face;
      set_instance_fields(w, &hit);
      if (r.opaque) {
        commit(w, &hit);
        if (w->ray.flags & XRT_RF_TERMINATE_ON_FIRST_HIT) {
          finish(w, XRT_HIT, 0);
          return;
        }
        continue;
      }
      w->cand = hit;
      w->cand_kind = 0;
      w->leaf_next_tri = i + 1;
      w->phase = PH_WAIT;
      return;
    }
  }

  w->leaf_line++;
  w->leaf_next_tri = 0;
  if (w->leaf_line == lines)
    pop(w);
}

void xrt_walk_start(xrt_walk_t *w, const xrt_env_t *env, const xrt_ray_t *ray)
{
  xrt_visit_fn on_visit = w->on_visit;
  void *visit_context = w->visit_context;
  memset(w, 0, sizeof *w);
  w->on_visit = on_visit;
  w->visit_context = visit_context;
  w->env = env;
  w->ray = *ray;
  w->t_best = ray->tmax;
  w->refill_entry = -1;

  int status = xrt_intake_status(ray);
  if (status) {
    finish(w, status, 0);
    add_event(w, status, 0);
    return;
  }
  xrt_consts(&w->world, ray->origin, ray->dir);
  w->w0 = xrt_fsub(1.0f, ray->time);
  take(w, ray->tlas_root, ROLE_TLAS_ROOT);
}

int xrt_walk_run(xrt_walk_t *w, xrt_resp_t *out)
{
  for (;;) {
    switch (w->phase) {
    case PH_TAKE:
      do_take(w);
      break;
    case PH_LEAF:
      do_leaf_line(w);
      break;
    case PH_WAIT:
      memset(out, 0, sizeof *out);
      out->kind = 1;
      out->tag = w->ray.tag;
      out->status = XRT_HIT;
      out->hit = 1;
      out->fields = w->cand;
      if (w->cand_kind == 0)
        out->line = (w->leaf_ref & 0x0FFFFFFF) + w->leaf_line;
      w->cand_count++;
      return 1;
    case PH_DONE:
      *out = w->final;
      return 0;
    default:
      fprintf(stderr, "model: walk in an unknown phase\n");
      abort();
    }
  }
}

void xrt_walk_resume(xrt_walk_t *w, int cmd, float t)
{
  if (w->fault == XRT_FAULT_PENDING) {
    w->fault = XRT_FAULT_ENDED;
    w->fault_kind = -1;
    finish(w, XRT_WINDOW, 0);
    return;
  }
  if (cmd == 3)
    cmd = XRT_CMD_IGNORE;
  xrt_hit_t hit = w->cand;
  int valid = 1;
  if (w->cand_kind == 1) {
    hit.t = t;
    valid = fp_le(w->ray.tmin, t) && (fp_lt(t, w->t_best) || (!w->has_hit && fp_le(t, w->t_best)));
  }
  if (cmd != XRT_CMD_IGNORE && valid) {
    commit(w, &hit);
    if (cmd == XRT_CMD_ACCEPT && (w->ray.flags & XRT_RF_TERMINATE_ON_FIRST_HIT)) {
      finish(w, XRT_HIT, 0);
      return;
    }
  }
  if (cmd == XRT_CMD_END) {
    finish_walk(w);
    return;
  }
  if (w->cand_kind == 1) {
    pop(w);
  } else {
    w->phase = PH_LEAF;
  }
}

/* SHADER POLICY */

static uint64_t mix64(uint64_t x)
{
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

void xrt_policy(uint32_t seed, int fixed_cmd, uint16_t tag, int cand_index, int kind,
                uint32_t prim_id, float cand_t, int *cmd, float *t)
{
  uint64_t h = mix64(((uint64_t)seed << 32) ^ ((uint64_t)tag << 12) ^ (uint64_t)cand_index ^
                     ((uint64_t)prim_id << 40));
  int pick = (int)(h % 100);
  if (pick < 55)
    *cmd = XRT_CMD_ACCEPT;
  else if (pick < 82)
    *cmd = XRT_CMD_IGNORE;
  else if (pick < 94)
    *cmd = XRT_CMD_END;
  else
    *cmd = 3;
  if (fixed_cmd >= 0)
    *cmd = fixed_cmd & 3;

  *t = 0.0f;
  if (kind == 1) {
    /* Procedural distances land on both sides of the current closest hit, so
       some accepts are refused. */
    float scale = (float)((h >> 20) % 1200) / 1000.0f;
    if (isinf(cand_t) || isnan(cand_t))
      *t = 0.5f + (float)((h >> 40) % 4000) / 100.0f;
    else
      *t = xrt_fmul(cand_t, scale);
  }
}

int xrt_walk_ray(xrt_walk_t *w, const xrt_env_t *env, const xrt_ray_t *ray, uint32_t seed,
                 xrt_resp_t *cands, int max_cands, xrt_resp_t *final)
{
  int count = 0;
  xrt_resp_t resp;
  xrt_walk_start(w, env, ray);
  while (xrt_walk_run(w, &resp)) {
    if (count < max_cands)
      cands[count] = resp;
    int cmd;
    float t;
    xrt_policy(seed, env->shader_cmd, ray->tag, count, resp.fields.prim_kind,
               resp.fields.prim_id, resp.fields.t, &cmd, &t);
    count++;
    xrt_walk_resume(w, cmd, t);
  }
  *final = resp;
  return count;
}

const char *xrt_status_name(int code)
{
  static const char *names[XRT_NUM_STATUS] = {
      "HIT", "MISS", "BAD_ORIGIN", "BAD_DIRECTION", "ZERO_DIRECTION", "BAD_INTERVAL",
      "BAD_FLAGS", "MASK_ZERO", "VISIT_LIMIT", "WINDOW", "NESTED_INSTANCE", "AXI_READ",
      "AXI_WRITE", "STACK_OVERFLOW", "BAD_MATRIX", "BAD_RESUME", "BAD_TIME"};
  return (code >= 0 && code < XRT_NUM_STATUS) ? names[code] : "?";
}

int xrt_status_code(const char *name)
{
  for (int code = 0; code < XRT_NUM_STATUS; code++)
    if (!strcmp(name, xrt_status_name(code)))
      return code;
  return -1;
}

/* RAY BINNING */

/* Low two bits of floor(value x 2^-cell_exp) in two's complement, exact for
   every finite value. The shift runs from -276 to 232, so only the bits that
   are kept are formed. */
static int cell_bits(float value, int cell_exp)
{
  uint32_t bits = xrt_bits(value);
  int exponent = (int)((bits >> 23) & 0xFF);
  uint32_t sig = (bits & 0x7FFFFFu) | (exponent ? 0x800000u : 0);
  int shift = (exponent ? exponent : 1) - 150 - cell_exp;
  uint32_t whole = 0, rest = 0;  /* a shift of 2 or more leaves both bits zero */
  if (shift == 0 || shift == 1) {
    whole = sig << shift;
  } else if (shift < 0 && shift > -24) {
    whole = sig >> -shift;
    rest = sig & ((1u << -shift) - 1);
  } else if (shift < 0) {
    rest = sig;
  }

  /* floor of a negative value is -(whole + 1) when bits were cut off */
  if (bits >> 31)
    whole = 0u - (whole + (rest != 0));
  return (int)(whole & 3);
}

int xrt_bin_key(int mode, int cell_exp, const float origin[3], const float dir[3])
{
  int cell[3], sign[3];
  for (int a = 0; a < 3; a++) {
    cell[a] = cell_bits(origin[a], cell_exp);
    sign[a] = (int)(xrt_bits(dir[a]) >> 31);
  }
  if (mode == XRT_BIN_CELL)
    return cell[2] << 4 | cell[1] << 2 | cell[0];
  if (mode == XRT_BIN_CELL_OCTANT)
    return sign[2] << 5 | sign[1] << 4 | sign[0] << 3 | (cell[2] & 1) << 2 | (cell[1] & 1) << 1 |
           (cell[0] & 1);
  return 0;
}

int xrt_bin_choice(const int count[XRT_BINS], const int skip[XRT_BINS], int current,
                   int skip_limit)
{
  /* passed over often enough, first after the current bin, the current last */
  for (int k = 1; k <= XRT_BINS; k++) {
    int bin = (current + k) % XRT_BINS;
    if (count[bin] && skip[bin] >= skip_limit)
      return bin;
  }

  /* fullest, lower index on a tie */
  int best = -1;
  for (int bin = 0; bin < XRT_BINS; bin++)
    if (count[bin] && (best < 0 || count[bin] > count[best]))
      best = bin;
  return best;
}
