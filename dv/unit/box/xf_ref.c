#include "xf_ref.h"

#include <string.h>

typedef unsigned __int128 u128;

#define XF_BIAS 511
#define XF_EXP_MAX 511   /* largest unbiased exponent of a finite value */
#define XF_EXP_MIN -510  /* smallest unbiased exponent of a nonzero value */

// CLASSIFICATION
static unsigned exp_field(xf_t a) { return (unsigned)(a >> 23) & 0x3FF; }
static uint32_t frac_field(xf_t a) { return (uint32_t)a & 0x7FFFFF; }
static int sign_of(xf_t a) { return (int)(a >> 33) & 1; }

int xf_is_nan(xf_t a) { return exp_field(a) == 0x3FF && frac_field(a) != 0; }
int xf_is_inf(xf_t a) { return exp_field(a) == 0x3FF && frac_field(a) == 0; }
int xf_is_zero(xf_t a) { return exp_field(a) == 0; }

xf_t xf_neg(xf_t a) { return xf_is_nan(a) ? XF_QNAN : a ^ XF_SIGN; }

static xf_t signed_zero(int sign) { return sign ? XF_SIGN : 0; }
static xf_t signed_inf(int sign) { return sign ? XF_NEG_INF : XF_POS_INF; }

int fp_is_nan(uint32_t a) { return (a & 0x7F800000u) == 0x7F800000u && (a & 0x7FFFFFu) != 0; }
int fp_is_inf(uint32_t a) { return (a & 0x7FFFFFFFu) == 0x7F800000u; }
int fp_is_zero(uint32_t a) { return (a & 0x7FFFFFFFu) == 0; }

uint32_t fp_bits(float f) {
  uint32_t bits;
  memcpy(&bits, &f, sizeof bits);
  return bits;
}

float fp_value(uint32_t bits) {
  float f;
  memcpy(&f, &bits, sizeof f);
  return f;
}

static int msb128(u128 v) {
  uint64_t high = (uint64_t)(v >> 64);
  if (high) return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll((uint64_t)v);
}

// ROUNDING
// Rounds (-1)^sign * m * 2^e (m > 0) to 24 bits, nearest even, then applies
// the XF range: overflow to infinity, below 2^-510 to a signed zero.
static xf_t round_xf(int sign, u128 m, int e) {
  int msb = msb128(m);
  u128 kept;
  int exponent;
  if (msb > 23) {
    int shift = msb - 23;
    u128 rest = m & (((u128)1 << shift) - 1);
    u128 half = (u128)1 << (shift - 1);
    kept = m >> shift;
    if (rest > half || (rest == half && (kept & 1))) kept++;
    if (kept >> 24) {
      kept >>= 1;
      shift++;
    }
    exponent = e + shift + 23;
  } else {
    kept = m << (23 - msb);
    exponent = e + msb;
  }
  if (exponent > XF_EXP_MAX) return signed_inf(sign);
  if (exponent < XF_EXP_MIN) return signed_zero(sign);
  return ((xf_t)sign << 33) | ((xf_t)(exponent + XF_BIAS) << 23) | ((xf_t)kept & 0x7FFFFF);
}

// Finite nonzero value as significand * 2^exponent, 24-bit significand
static void unpack(xf_t a, u128 *sig, int *exponent) {
  *sig = (u128)(frac_field(a) | 0x800000u);
  *exponent = (int)exp_field(a) - XF_BIAS - 23;
}

// CONVERSIONS
xf_t xf_from_fp(uint32_t a) {
  int sign = a >> 31;
  uint32_t exp = (a >> 23) & 0xFF;
  uint32_t frac = a & 0x7FFFFF;
  if (exp == 0xFF) return frac ? XF_QNAN : signed_inf(sign);
  if (exp == 0) {
    if (frac == 0) return signed_zero(sign);
    return round_xf(sign, frac, -149);
  }
  return round_xf(sign, frac | 0x800000u, (int)exp - 150);
}

uint32_t xf_to_fp(xf_t a) {
  uint32_t sign = (uint32_t)sign_of(a) << 31;
  int exponent;
  u128 sig;
  if (xf_is_nan(a)) return FP32_QNAN;
  if (xf_is_inf(a)) return sign | 0x7F800000u;
  if (xf_is_zero(a)) return sign;
  exponent = (int)exp_field(a) - XF_BIAS;
  if (exponent > 127) return sign | 0x7F800000u;
  if (exponent >= -126) return sign | (uint32_t)(exponent + 127) << 23 | frac_field(a);

  // FP32 subnormal: count in units of 2^-149
  {
    int shift = -126 - exponent;
    u128 kept, rest, half;
    sig = frac_field(a) | 0x800000u;
    if (shift > 60) shift = 60;
    kept = sig >> shift;
    rest = sig & (((u128)1 << shift) - 1);
    half = (u128)1 << (shift - 1);
    if (rest > half || (rest == half && (kept & 1))) kept++;
    return sign | (uint32_t)kept;
  }
}

// Both operands on one scale, the larger exponent first in *a. Far below
// the rounding point the smaller operand only decides the direction, so a
// single sticky unit stands in for it.
static void align(xf_t *a, xf_t *b, u128 *big, u128 *small, int *e) {
  u128 sig_a, sig_b;
  int exp_a, exp_b, distance;
  if (exp_field(*b) > exp_field(*a)) {
    xf_t swap = *a;
    *a = *b;
    *b = swap;
  }
  unpack(*a, &sig_a, &exp_a);
  unpack(*b, &sig_b, &exp_b);
  distance = exp_a - exp_b;
  if (distance <= 64) {
    *big = sig_a << distance;
    *small = sig_b;
    *e = exp_b;
  } else {
    *big = sig_a << 66;
    *small = 1;
    *e = exp_a - 66;
  }
}

// ARITHMETIC
xf_t xf_add(xf_t a, xf_t b) {
  u128 big, small, m;
  int sign, e;
  if (xf_is_nan(a) || xf_is_nan(b)) return XF_QNAN;
  if (xf_is_inf(a) && xf_is_inf(b)) return sign_of(a) == sign_of(b) ? a : XF_QNAN;
  if (xf_is_inf(a)) return a;
  if (xf_is_inf(b)) return b;
  if (xf_is_zero(a) && xf_is_zero(b)) return signed_zero(sign_of(a) && sign_of(b));
  if (xf_is_zero(a)) return b;
  if (xf_is_zero(b)) return a;

  align(&a, &b, &big, &small, &e);

  if (sign_of(a) == sign_of(b)) {
    m = big + small;
    sign = sign_of(a);
  } else if (big > small) {
    m = big - small;
    sign = sign_of(a);
  } else if (small > big) {
    m = small - big;
    sign = sign_of(b);
  } else {
    return 0;
  }
  return round_xf(sign, m, e);
}

xf_t xf_sub(xf_t a, xf_t b) { return xf_add(a, xf_is_nan(b) ? b : b ^ XF_SIGN); }

xf_t xf_mul(xf_t a, xf_t b) {
  u128 sig_a, sig_b;
  int exp_a, exp_b;
  int sign = sign_of(a) ^ sign_of(b);
  if (xf_is_nan(a) || xf_is_nan(b)) return XF_QNAN;
  if ((xf_is_inf(a) && xf_is_zero(b)) || (xf_is_zero(a) && xf_is_inf(b))) return XF_QNAN;
  if (xf_is_inf(a) || xf_is_inf(b)) return signed_inf(sign);
  if (xf_is_zero(a) || xf_is_zero(b)) return signed_zero(sign);
  unpack(a, &sig_a, &exp_a);
  unpack(b, &sig_b, &exp_b);
  return round_xf(sign, sig_a * sig_b, exp_a + exp_b);
}

xf_t xf_rcp(uint32_t a) {
  int sign = a >> 31;
  uint32_t exp = (a >> 23) & 0xFF;
  uint32_t frac = a & 0x7FFFFF;
  u128 sig, numerator, quotient;
  int e;
  if (fp_is_nan(a)) return XF_QNAN;
  if (fp_is_inf(a)) return signed_zero(sign);
  if (fp_is_zero(a)) return signed_inf(sign);
  if (exp == 0) {
    sig = frac;
    e = -149;
  } else {
    sig = frac | 0x800000u;
    e = (int)exp - 150;
  }

  // 1 / (sig * 2^e) = (2^100 / sig) * 2^(-100 - e), remainder as sticky bit
  numerator = (u128)1 << 100;
  quotient = numerator / sig;
  return round_xf(sign, (quotient << 1) | (numerator % sig != 0), -101 - e);
}

// DEQUANTIZATION
// Rounds (-1)^sign * m * 2^e (m > 0) to 24 bits toward minus infinity, or
// toward plus infinity with up set. Every sum of a wide node lies inside the
// XF range, so no range check is made.
static xf_t round_directed(int sign, u128 m, int e, int up) {
  int msb = msb128(m);
  int exponent = e + msb;
  u128 kept;
  if (msb <= 23) {
    kept = m << (23 - msb);
  } else {
    int shift = msb - 23;
    kept = m >> shift;
    if ((m & (((u128)1 << shift) - 1)) != 0 && up != sign) {
      kept++;
      if (kept >> 24) {
        kept >>= 1;
        exponent++;
      }
    }
  }
  return ((xf_t)sign << 33) | ((xf_t)(exponent + XF_BIAS) << 23) | ((xf_t)kept & 0x7FFFFF);
}

xf_t xf_dequant(uint32_t origin, int exponent, unsigned q, int up) {
  int sign = origin >> 31;
  uint32_t field = (origin >> 23) & 0xFF;
  uint32_t frac = origin & 0x7FFFFF;
  u128 m = field ? frac | 0x800000u : frac;
  int scale = field ? (int)field - 150 : -149;
  int low, top;
  __int128 sum;

  if (q == 0) return xf_from_fp(origin);
  if (field == 0xFF) return XF_QNAN;
  if (m == 0) return round_directed(0, q, exponent, up);

  low = scale < exponent ? scale : exponent;
  top = scale + 23 > exponent + 7 ? scale + 23 : exponent + 7;
  if (top - low <= 120) {
    __int128 a = (__int128)(m << (scale - low));
    __int128 b = (__int128)((u128)q << (exponent - low));
    sum = sign ? b - a : a + b;
  } else if (scale > exponent) {
    // The term lies wholly below the last place of the origin, and a unit
    // far below the rounding point gives the same directed result.
    sum = (__int128)(m << 40);
    sum = sign ? 1 - sum : sum + 1;
    low = scale - 40;
  } else {
    sum = (__int128)((u128)q << 40);
    sum += sign ? -1 : 1;
    low = exponent - 40;
  }

  if (sum == 0) return 0;
  if (sum < 0) return round_directed(1, (u128)(-sum), low, up);
  return round_directed(0, (u128)sum, low, up);
}

// COMPARISON
// Sign-magnitude order of two non-NaN values, zeros equal
static int compare(xf_t a, xf_t b) {
  xf_t mag_a = a & ~XF_SIGN;
  xf_t mag_b = b & ~XF_SIGN;
  int neg_a, neg_b;
  if (xf_is_zero(a) && xf_is_zero(b)) return 0;
  neg_a = sign_of(a);
  neg_b = sign_of(b);
  if (neg_a != neg_b) return neg_a ? -1 : 1;
  if (mag_a == mag_b) return 0;
  if (neg_a) return mag_a > mag_b ? -1 : 1;
  return mag_a < mag_b ? -1 : 1;
}

int xf_lt(xf_t a, xf_t b) {
  if (xf_is_nan(a) || xf_is_nan(b)) return 0;
  return compare(a, b) < 0;
}

int xf_le(xf_t a, xf_t b) {
  if (xf_is_nan(a) || xf_is_nan(b)) return 0;
  return compare(a, b) <= 0;
}

// ORIENTED NODES
xf_t xf_from_rot(int16_t k) {
  if (k == 0) return 0;
  return round_xf(k < 0, (u128)(k < 0 ? -(int)k : (int)k), -14);
}

xf_t xf_pow2(int e) { return round_xf(0, 1, e); }

int fp_exponent(uint32_t a) {
  uint32_t field = (a >> 23) & 0xFF;
  if (field != 0) return (int)field - 127;
  return 31 - __builtin_clz(a & 0x7FFFFF) - 149;
}

// Like round_directed, with the XF range applied
static xf_t round_xf_directed(int sign, u128 m, int e, int up) {
  int msb = msb128(m);
  int exponent = e + msb;
  u128 kept;
  if (msb <= 23) {
    kept = m << (23 - msb);
  } else {
    int shift = msb - 23;
    kept = m >> shift;
    if ((m & (((u128)1 << shift) - 1)) != 0 && up != sign) {
      kept++;
      if (kept >> 24) {
        kept >>= 1;
        exponent++;
      }
    }
  }
  if (exponent > XF_EXP_MAX) return signed_inf(sign);
  if (exponent < XF_EXP_MIN) return signed_zero(sign);
  return ((xf_t)sign << 33) | ((xf_t)(exponent + XF_BIAS) << 23) | ((xf_t)kept & 0x7FFFFF);
}

// An exact zero sum takes the sign of the rounding direction unless both
// operands are zeros of the same sign, as IEEE 754 rounds toward an infinity.
xf_t xf_add_directed(xf_t a, xf_t b, int up) {
  u128 big, small;
  int e;
  if (xf_is_nan(a) || xf_is_nan(b)) return XF_QNAN;
  if (xf_is_inf(a) && xf_is_inf(b)) return sign_of(a) == sign_of(b) ? a : XF_QNAN;
  if (xf_is_inf(a)) return a;
  if (xf_is_inf(b)) return b;
  if (xf_is_zero(a) && xf_is_zero(b)) {
    if (sign_of(a) == sign_of(b)) return signed_zero(sign_of(a));
    return signed_zero(!up);
  }
  if (xf_is_zero(a)) return b;
  if (xf_is_zero(b)) return a;

  align(&a, &b, &big, &small, &e);

  if (sign_of(a) == sign_of(b)) return round_xf_directed(sign_of(a), big + small, e, up);
  if (big > small) return round_xf_directed(sign_of(a), big - small, e, up);
  if (small > big) return round_xf_directed(sign_of(b), small - big, e, up);
  return signed_zero(!up);
}

xf_t xf_rcpx(xf_t a) {
  u128 sig, numerator, quotient;
  int e;
  if (xf_is_nan(a)) return XF_QNAN;
  if (xf_is_inf(a)) return signed_zero(sign_of(a));
  if (xf_is_zero(a)) return signed_inf(sign_of(a));
  unpack(a, &sig, &e);
  numerator = (u128)1 << 100;
  quotient = numerator / sig;
  return round_xf(sign_of(a), (quotient << 1) | (numerator % sig != 0), -101 - e);
}
