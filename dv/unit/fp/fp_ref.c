#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

#define FP32_QNAN 0x7FC00000u
#define XF_QNAN ((uint64_t)0x3FF << 23 | 0x400000u)
#define XF_EXP_MAX 1023
#define XF_BIAS 511

// RANDOM NUMBERS
static uint64_t rng_state = 1;

void ref_seed(uint64_t seed) { rng_state = seed ? seed : 1; }

static uint64_t rng64(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545F4914F6CDD1Dull;
}

static uint32_t rng32(void) { return (uint32_t)(rng64() >> 32); }

static uint32_t rng_below(uint32_t n) { return (uint32_t)(((uint64_t)rng32() * n) >> 32); }

// BIT CASTS
static float f_of(uint32_t bits) {
  float f;
  memcpy(&f, &bits, 4);
  return f;
}

static uint32_t bits_of(float f) {
  uint32_t bits;
  memcpy(&bits, &f, 4);
  return isnan(f) ? FP32_QNAN : bits;
}

static int clz128(u128 v) {
  uint64_t high = (uint64_t)(v >> 64);
  if (high) return __builtin_clzll(high);
  return 64 + __builtin_clzll((uint64_t)v);
}

// FP32 STIMULUS
static const uint32_t fp32_specials[] = {
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000002, 0x007FFFFF, 0x807FFFFF,
    0x00400000, 0x00000003, 0x00800000, 0x80800000, 0x00800001, 0x3F800000, 0xBF800000,
    0x3F800001, 0x3F7FFFFF, 0x3FC00000, 0x40000000, 0x3F000000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F000000, 0x7EFFFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
    0x7FBFFFFF, 0xFFFFFFFF, 0x7FFFFFFF, 0x34000000, 0x33800000, 0x33FFFFFF, 0x00FFFFFF,
    0x01000000, 0x0C000000, 0x72000000, 0x5F800000, 0x1F800000, 0x20000000, 0x3EAAAAAB,
};

int fp32_special_count(void) { return sizeof fp32_specials / sizeof fp32_specials[0]; }

uint32_t fp32_special(int index) { return fp32_specials[index]; }

static uint32_t make_fp32(uint32_t sign, uint32_t exp, uint32_t frac) {
  return sign << 31 | exp << 23 | (frac & 0x7FFFFF);
}

// Fractions with few bits set or long runs make ties and carries likely.
static uint32_t gen_frac(void) {
  switch (rng_below(6)) {
    case 0: return 0;
    case 1: return 0x7FFFFF;
    case 2: return 1u << rng_below(23);
    case 3: return 0x7FFFFF ^ (1u << rng_below(23));
    case 4: return rng32() & rng32() & 0x7FFFFF;
    default: return rng32() & 0x7FFFFF;
  }
}

uint32_t gen_fp32(void) {
  uint32_t sign = rng32() & 1;
  switch (rng_below(10)) {
    case 0:
    case 1: return rng32();
    case 2: return fp32_specials[rng_below(fp32_special_count())];
    case 3: return make_fp32(sign, 0, gen_frac());
    case 4: return make_fp32(sign, 1 + rng_below(8), gen_frac());
    case 5: return make_fp32(sign, 246 + rng_below(9), gen_frac());
    case 6: return make_fp32(sign, 255, rng_below(4) ? rng32() : 0);
    case 7: return make_fp32(sign, 117 + rng_below(21), gen_frac());
    default: return make_fp32(sign, 1 + rng_below(254), rng32());
  }
}

// An operand near base: same region, exponent within 26, so sums cancel,
// tie and carry often.
uint32_t gen_fp32_near(uint32_t base) {
  int exp = (int)(base >> 23 & 0xFF);
  uint32_t sign = rng32() & 1;
  uint32_t frac = base & 0x7FFFFF;
  int offset = (int)rng_below(53) - 26;
  int near_exp = exp + offset;
  if (exp == 255) return gen_fp32();
  if (near_exp < 0) near_exp = 0;
  if (near_exp > 254) near_exp = 254;
  switch (rng_below(4)) {
    case 0: frac = gen_frac(); break;
    case 1: frac = frac ^ (1u << rng_below(23)); break;
    case 2: frac = (frac + rng_below(5) - 2) & 0x7FFFFF; break;
    default: frac = rng32(); break;
  }
  if (rng_below(4) == 0) near_exp = exp;
  return make_fp32(sign, (uint32_t)near_exp, frac);
}

// Operand pairs for products: random, or exponents placed so the result
// lands at the subnormal boundary, underflows or overflows.
void gen_mul_pair(uint32_t *a, uint32_t *b) {
  int target, a_exp, b_exp;
  uint32_t mode = rng_below(6);
  if (mode < 2) {
    *a = gen_fp32();
    *b = rng_below(3) ? gen_fp32() : gen_fp32_near(*a);
    return;
  }
  if (mode == 2)
    target = -160 + (int)rng_below(40);
  else if (mode == 3)
    target = 120 + (int)rng_below(12);
  else
    target = -60 + (int)rng_below(120);
  do {
    a_exp = (int)rng_below(255);
    b_exp = target + 254 - a_exp;
  } while (b_exp < 0 || b_exp > 254);
  *a = make_fp32(rng32() & 1, (uint32_t)a_exp, gen_frac());
  *b = make_fp32(rng32() & 1, (uint32_t)b_exp, gen_frac());
}

// FP32 REFERENCE
uint32_t ref_fp_add(uint32_t a, uint32_t b) { return bits_of(f_of(a) + f_of(b)); }

uint32_t ref_fp_mul(uint32_t a, uint32_t b) { return bits_of(f_of(a) * f_of(b)); }

uint32_t ref_fp_rcp(uint32_t a) { return bits_of(1.0f / f_of(a)); }

// Exact product packed as {sign, zero, special, exp[10:0], sig[47:0]}, with
// the leading one of a nonzero sig at bit 47.
uint64_t ref_fp_exact(uint32_t a, uint32_t b) {
  uint64_t sign = (a ^ b) >> 31;
  uint32_t a_exp = a >> 23 & 0xFF, b_exp = b >> 23 & 0xFF;
  uint64_t a_sig = (a & 0x7FFFFF) | (a_exp ? 0x800000u : 0);
  uint64_t b_sig = (b & 0x7FFFFF) | (b_exp ? 0x800000u : 0);
  uint64_t sig;
  int exp;
  if (a_exp == 255 || b_exp == 255) return sign << 61 | 1ull << 59;
  if (a_sig == 0 || b_sig == 0) return sign << 61 | 1ull << 60;
  sig = a_sig * b_sig;
  exp = (int)(a_exp ? a_exp : 1) + (int)(b_exp ? b_exp : 1) - 254;
  while (!(sig >> 47)) {
    sig <<= 1;
    exp--;
  }
  return sign << 61 | ((uint64_t)exp & 0x7FF) << 48 | sig;
}

static double exact_value(uint64_t packed) {
  int sign = (int)(packed >> 61 & 1);
  int exp = (int)(packed >> 48 & 0x7FF);
  uint64_t sig = packed & 0xFFFFFFFFFFFFull;
  double value;
  if (exp & 0x400) exp -= 0x800;
  value = (packed >> 60 & 1) ? 0.0 : ldexp((double)sig, exp - 46);
  return sign ? -value : value;
}

// (float)((double)p - (double)q), canonical NaN when an input is special.
uint32_t ref_fp_wsub(uint64_t p, uint64_t q) {
  double difference;
  if ((p >> 59 & 1) || (q >> 59 & 1)) return FP32_QNAN;
  difference = exact_value(p) - exact_value(q);
  return bits_of((float)difference);
}

// Exact products for the wide subtract: random operands, near cancellations
// (the zero edge-function case), far exponents, tiny and huge results.
static uint64_t rebuild_exact(int sign, int exp, uint64_t sig) {
  return (uint64_t)sign << 61 | ((uint64_t)exp & 0x7FF) << 48 | sig;
}

static uint32_t gen_fp32_finite(void) {
  uint32_t v;
  do {
    v = gen_fp32();
  } while ((v >> 23 & 0xFF) == 255);
  return v;
}

static uint32_t gen_fp32_scaled(int low, int high) {
  return make_fp32(rng32() & 1, (uint32_t)(low + (int)rng_below((uint32_t)(high - low + 1))),
                   rng32());
}

void gen_wsub_pair(uint64_t *p, uint64_t *q) {
  uint32_t a = gen_fp32_finite(), b = gen_fp32_finite();
  uint32_t c, d;
  uint64_t sig;
  int exp;
  switch (rng_below(11)) {
    case 9:
    case 10: {
      // Bits between the FP32 guard bit and the binary64 guard bit all equal,
      // so rounding to binary64 first can make or break an FP32 tie.
      int lead_exp, kept, distance;
      uint64_t run, q_sig;
      if (rng_below(3) == 0)
        lead_exp = -149 + (int)rng_below(24);
      else
        lead_exp = -126 + (int)rng_below(253);
      kept = lead_exp >= -126 ? 24 : lead_exp + 150;
      exp = lead_exp - 1;
      sig = rng64() >> 16 | 1ull << 47;
      run = (1ull << (47 - kept)) - 1;
      sig = rng_below(2) ? (sig | run) : (sig & ~run);
      if (rng_below(2)) sig ^= 1ull << (47 - kept);
      *p = rebuild_exact((int)(rng32() & 1), exp, sig);
      distance = 46 + (int)rng_below(10);
      q_sig = rng_below(2) ? 0xFF00000000000000ull >> 16 : 1ull << 47;
      q_sig |= rng_below(2) ? (rng64() >> 24) : 0;
      if (rng_below(2)) q_sig |= 1;
      *q = rebuild_exact((int)(rng32() & 1), exp - distance, q_sig);
      return;
    }
    case 0:
      c = gen_fp32_finite();
      d = gen_fp32_finite();
      break;
    case 1:
      c = a;
      d = gen_fp32_near(b);
      break;
    case 2:
      // tiny products for subnormal and underflowing results
      a = gen_fp32_scaled(1, 60);
      b = gen_fp32_scaled(40, 80);
      c = gen_fp32_near(a);
      d = gen_fp32_near(b);
      break;
    case 3:
      // huge products for overflow
      a = gen_fp32_scaled(190, 254);
      b = gen_fp32_scaled(180, 254);
      c = gen_fp32_near(a);
      d = gen_fp32_scaled(150, 254);
      break;
    case 4:
      c = gen_fp32_near(a);
      d = gen_fp32_near(b);
      break;
    case 5: {
      // q is p with its low bits disturbed, the fl(ab) == fl(cd) case
      *p = ref_fp_exact(a, b);
      sig = *p & 0xFFFFFFFFFFFFull;
      exp = (int)(*p >> 48 & 0x7FF);
      if (*p >> 59 & 3) {
        *q = ref_fp_exact(gen_fp32_finite(), gen_fp32_finite());
        return;
      }
      sig ^= (uint64_t)rng32() & ((1ull << rng_below(30)) - 1);
      sig |= 1ull << 47;
      *q = rebuild_exact((int)(*p >> 61 & 1) ^ (rng_below(8) == 0), exp, sig);
      return;
    }
    case 7:
      // any normalized significand, not only products, over the whole range
      exp = -299 + (int)rng_below(554);
      *p = rebuild_exact((int)(rng32() & 1), exp, (rng64() >> 16) | 1ull << 47);
      exp += (int)rng_below(121) - 60;
      if (exp < -299) exp = -299;
      if (exp > 254) exp = 254;
      *q = rebuild_exact((int)(rng32() & 1), exp, (rng64() >> 16) | 1ull << 47);
      return;
    case 6:
      c = gen_fp32_finite();
      d = gen_fp32_scaled(1, 254);
      a = gen_fp32_scaled(1, 254);
      break;
    default:
      c = gen_fp32();
      d = gen_fp32();
      a = gen_fp32();
      break;
  }
  *p = ref_fp_exact(a, b);
  *q = ref_fp_exact(c, d);
}

// XF ROUNDING
// Rounds (-1)^sign * (mag + tail) * 2^exp2 to xf, where tail is 0 or an
// infinitesimal positive amount (sticky). Flushes below 2^-510.
static uint64_t xf_round(int sign, u128 mag, int exp2, int sticky) {
  uint64_t sign_bit = (uint64_t)sign << 33;
  int msb, shift, exponent, round_bit = 0;
  u128 kept;
  if (mag == 0) return sign_bit;
  msb = 127 - clz128(mag);
  shift = msb - 23;
  if (shift > 0) {
    kept = mag >> shift;
    round_bit = (int)(mag >> (shift - 1) & 1);
    if (shift > 1 && (mag & (((u128)1 << (shift - 1)) - 1))) sticky = 1;
  } else {
    kept = mag << -shift;
  }
  if (round_bit && (sticky || (kept & 1))) kept++;
  exponent = msb + exp2;
  if (kept >> 24) {
    kept >>= 1;
    exponent++;
  }
  exponent += XF_BIAS;
  if (exponent >= XF_EXP_MAX) return sign_bit | (uint64_t)XF_EXP_MAX << 23;
  if (exponent < 1) return sign_bit;
  return sign_bit | (uint64_t)exponent << 23 | ((uint64_t)kept & 0x7FFFFF);
}

static int xf_nan(uint64_t x) { return (x >> 23 & 0x3FF) == 0x3FF && (x & 0x7FFFFF); }
static int xf_inf(uint64_t x) { return (x >> 23 & 0x3FF) == 0x3FF && !(x & 0x7FFFFF); }
static int xf_zero(uint64_t x) { return (x >> 23 & 0x3FF) == 0; }
static int xf_sign(uint64_t x) { return (int)(x >> 33 & 1); }
static uint64_t xf_sig(uint64_t x) { return (x & 0x7FFFFF) | 0x800000; }
static int xf_exp(uint64_t x) { return (int)(x >> 23 & 0x3FF); }

uint64_t ref_xf_mul(uint64_t a, uint64_t b) {
  int sign = xf_sign(a) ^ xf_sign(b);
  if (xf_nan(a) || xf_nan(b)) return XF_QNAN;
  if ((xf_inf(a) && xf_zero(b)) || (xf_zero(a) && xf_inf(b))) return XF_QNAN;
  if (xf_inf(a) || xf_inf(b)) return (uint64_t)sign << 33 | (uint64_t)XF_EXP_MAX << 23;
  if (xf_zero(a) || xf_zero(b)) return (uint64_t)sign << 33;
  return xf_round(sign, (u128)xf_sig(a) * xf_sig(b), xf_exp(a) + xf_exp(b) - 2 * XF_BIAS - 46, 0);
}

uint64_t ref_xf_add(uint64_t a, uint64_t b) {
  int a_sign = xf_sign(a), b_sign = xf_sign(b);
  int a_exp, b_exp, shift, result_sign;
  u128 large, small, sum;
  if (xf_nan(a) || xf_nan(b)) return XF_QNAN;
  if (xf_inf(a) && xf_inf(b) && a_sign != b_sign) return XF_QNAN;
  if (xf_inf(a)) return a;
  if (xf_inf(b)) return b;
  if (xf_zero(a) && xf_zero(b)) return (uint64_t)(a_sign & b_sign) << 33;
  if (xf_zero(a)) return b;
  if (xf_zero(b)) return a;
  a_exp = xf_exp(a);
  b_exp = xf_exp(b);
  if (b_exp > a_exp || (b_exp == a_exp && xf_sig(b) > xf_sig(a))) {
    uint64_t t = a;
    a = b;
    b = t;
    a_sign = xf_sign(a);
    b_sign = xf_sign(b);
    a_exp = xf_exp(a);
    b_exp = xf_exp(b);
  }
  // the larger one scaled by 2^90, the smaller one exact or a stand-in tail
  shift = a_exp - b_exp;
  large = (u128)xf_sig(a) << 90;
  if (shift <= 90) {
    small = (u128)xf_sig(b) << (90 - shift);
  } else {
    small = 1;
  }
  result_sign = a_sign;
  sum = (a_sign == b_sign) ? large + small : large - small;
  if (sum == 0) return 0;
  return xf_round(result_sign, sum, a_exp - XF_BIAS - 23 - 90, 0);
}

// 1/a rounded to xf, from an exact integer quotient and remainder.
uint64_t ref_fp_rcp_xf(uint32_t a) {
  int sign = (int)(a >> 31);
  uint32_t exp = a >> 23 & 0xFF;
  uint64_t sig = a & 0x7FFFFF;
  int unbiased;
  u128 quotient, remainder, dividend = (u128)1 << 62;
  if (exp == 255) return (sig ? XF_QNAN : (uint64_t)sign << 33);
  if (exp == 0 && sig == 0) return (uint64_t)sign << 33 | (uint64_t)XF_EXP_MAX << 23;
  if (exp == 0) {
    unbiased = -126;
    while (!(sig & 0x800000)) {
      sig <<= 1;
      unbiased--;
    }
  } else {
    sig |= 0x800000;
    unbiased = (int)exp - 127;
  }
  quotient = dividend / sig;
  remainder = dividend % sig;
  return xf_round(sign, quotient, 23 - unbiased - 62, remainder != 0);
}

// 1/a of an xf value rounded to xf, from an exact integer quotient and remainder.
uint64_t ref_xf_rcp(uint64_t a) {
  int sign = xf_sign(a);
  u128 quotient, remainder, dividend = (u128)1 << 62;
  if (xf_nan(a)) return XF_QNAN;
  if (xf_inf(a)) return (uint64_t)sign << 33;
  if (xf_zero(a)) return (uint64_t)sign << 33 | (uint64_t)XF_EXP_MAX << 23;
  quotient = dividend / xf_sig(a);
  remainder = dividend % xf_sig(a);
  return xf_round(sign, quotient, 23 - (xf_exp(a) - XF_BIAS) - 62, remainder != 0);
}

// Rounds (-1)^sign * mag * 2^exp2, mag nonzero, toward plus infinity (up) or
// minus infinity. Overflow and underflow go to infinity or 2^-510 when the
// rounding raises the magnitude, else to the largest finite value or zero.
static uint64_t xf_round_directed(int sign, u128 mag, int exp2, int up) {
  uint64_t sign_bit = (uint64_t)sign << 33;
  int away = up != sign;
  int msb = 127 - clz128(mag);
  int shift = msb - 23;
  int exponent = msb + exp2 + XF_BIAS;
  u128 kept;
  int inexact = 0;
  if (shift > 0) {
    kept = mag >> shift;
    inexact = (mag & (((u128)1 << shift) - 1)) != 0;
  } else {
    kept = mag << -shift;
  }
  if (inexact && away) kept++;
  if (kept >> 24) {
    kept >>= 1;
    exponent++;
  }
  if (exponent >= XF_EXP_MAX)
    return away ? sign_bit | (uint64_t)XF_EXP_MAX << 23 : sign_bit | 0x1FF7FFFFFull;
  if (exponent < 1) return away ? sign_bit | 1ull << 23 : sign_bit;
  return sign_bit | (uint64_t)exponent << 23 | ((uint64_t)kept & 0x7FFFFF);
}

// a + b rounded once toward plus infinity (up) or minus infinity. The larger
// operand is scaled by 2^100. A smaller operand more than 100 binades below
// lies strictly between 0 and 2^23 in those units, far under half an ulp of
// the sum, so a stand-in of 1 rounds the same in both directions.
uint64_t ref_xf_add_dir(uint64_t a, uint64_t b, int up) {
  int shift;
  __int128 large, small, sum;
  if (xf_nan(a) || xf_nan(b)) return XF_QNAN;
  if (xf_inf(a) && xf_inf(b) && xf_sign(a) != xf_sign(b)) return XF_QNAN;
  if (xf_inf(a)) return a;
  if (xf_inf(b)) return b;
  if (xf_zero(a) && xf_zero(b)) {
    if (xf_sign(a) == xf_sign(b)) return (uint64_t)xf_sign(a) << 33;
    return up ? 0 : 1ull << 33;
  }
  if (xf_zero(a)) return b;
  if (xf_zero(b)) return a;
  if (xf_exp(b) > xf_exp(a)) {
    uint64_t t = a;
    a = b;
    b = t;
  }
  shift = xf_exp(a) - xf_exp(b);
  large = (__int128)xf_sig(a) << 100;
  small = shift <= 100 ? (__int128)xf_sig(b) << (100 - shift) : 1;
  sum = (xf_sign(a) ? -large : large) + (xf_sign(b) ? -small : small);
  if (sum == 0) return up ? 0 : 1ull << 33;
  return xf_round_directed(sum < 0, (u128)(sum < 0 ? -sum : sum), xf_exp(a) - XF_BIAS - 123,
                           up);
}

// X(a) xx (r / 16384) from the exact integer product of the significand
// and |r|, at most 40 bits.
uint64_t ref_xf_rot_mul(uint32_t a, int r) {
  int sign = (int)(a >> 31) ^ (r < 0);
  uint32_t exp = a >> 23 & 0xFF;
  uint64_t sig = (a & 0x7FFFFF) | (exp ? 0x800000u : 0);
  uint64_t magnitude = (uint64_t)(r < 0 ? -(int64_t)r : r);
  if (exp == 255) {
    if ((a & 0x7FFFFF) || r == 0) return XF_QNAN;
    return (uint64_t)sign << 33 | (uint64_t)XF_EXP_MAX << 23;
  }
  if (sig == 0 || magnitude == 0) return (uint64_t)sign << 33;
  return xf_round(sign, (u128)sig * magnitude, (int)(exp ? exp : 1) - 150 - 14, 0);
}

// XF CONVERSIONS AND COMPARES
// xf values fit long double exactly, so conversions and compares go through it.
static long double xf_value(uint64_t x) {
  long double v;
  if (xf_nan(x)) return NAN;
  if (xf_inf(x)) return xf_sign(x) ? -INFINITY : INFINITY;
  v = xf_zero(x) ? 0.0L : ldexpl((long double)xf_sig(x), xf_exp(x) - XF_BIAS - 23);
  return xf_sign(x) ? -v : v;
}

uint32_t ref_xf_to_fp(uint64_t x) { return bits_of((float)xf_value(x)); }

uint64_t ref_fp_to_xf(uint32_t a) {
  float f = f_of(a);
  int exponent;
  long double fraction;
  uint64_t sign = a >> 31;
  if (isnan(f)) return XF_QNAN;
  if (isinf(f)) return sign << 33 | (uint64_t)XF_EXP_MAX << 23;
  if (f == 0.0f) return sign << 33;
  fraction = frexpl(fabsl((long double)f), &exponent);
  return sign << 33 | (uint64_t)(exponent - 1 + XF_BIAS) << 23 |
         ((uint64_t)ldexpl(fraction, 24) & 0x7FFFFF);
}

int ref_fp_lt(uint32_t a, uint32_t b) { return f_of(a) < f_of(b); }
int ref_fp_le(uint32_t a, uint32_t b) { return f_of(a) <= f_of(b); }
int ref_xf_lt(uint64_t a, uint64_t b) { return xf_value(a) < xf_value(b); }
int ref_xf_le(uint64_t a, uint64_t b) { return xf_value(a) <= xf_value(b); }

// NaN is dropped, min(-0, +0) = -0, max(-0, +0) = +0.
uint32_t ref_fp_min(uint32_t a, uint32_t b) {
  float x = f_of(a), y = f_of(b);
  if (isnan(x)) return isnan(y) ? FP32_QNAN : b;
  if (isnan(y)) return a;
  if (x < y) return a;
  if (y < x) return b;
  return signbit(x) ? a : b;
}

uint32_t ref_fp_max(uint32_t a, uint32_t b) {
  float x = f_of(a), y = f_of(b);
  if (isnan(x)) return isnan(y) ? FP32_QNAN : b;
  if (isnan(y)) return a;
  if (x > y) return a;
  if (y > x) return b;
  return signbit(x) ? b : a;
}

uint64_t ref_xf_min(uint64_t a, uint64_t b) {
  long double x = xf_value(a), y = xf_value(b);
  if (isnan(x)) return isnan(y) ? XF_QNAN : b;
  if (isnan(y)) return a;
  if (x < y) return a;
  if (y < x) return b;
  return xf_sign(a) ? a : b;
}

uint64_t ref_xf_max(uint64_t a, uint64_t b) {
  long double x = xf_value(a), y = xf_value(b);
  if (isnan(x)) return isnan(y) ? XF_QNAN : b;
  if (isnan(y)) return a;
  if (x > y) return a;
  if (y > x) return b;
  return xf_sign(a) ? b : a;
}

uint64_t ref_xf_abs(uint64_t x) { return xf_nan(x) ? XF_QNAN : x & ~(1ull << 33); }
uint64_t ref_xf_neg(uint64_t x) { return xf_nan(x) ? XF_QNAN : x ^ (1ull << 33); }

// Class bits {nan, inf, zero}. isinf may return -1 for -inf in C.
int ref_fp_class(uint32_t a) {
  float f = f_of(a);
  return (isnan(f) != 0) << 2 | (isinf(f) != 0) << 1 | (f == 0.0f);
}

int ref_xf_class(uint64_t x) {
  long double v = xf_value(x);
  return (isnan(v) != 0) << 2 | (isinf(v) != 0) << 1 | (v == 0.0L);
}

// XF STIMULUS
static const uint64_t xf_specials[] = {
    0x000000000ull, 0x200000000ull, 0x000800000ull, 0x200800000ull, 0x000FFFFFFull,
    0x0FF800000ull, 0x2FF800000ull, 0x0FF800001ull, 0x0FFFFFFFFull, 0x1FF000000ull,
    0x1FF7FFFFFull, 0x1FF400000ull, 0x1FE800000ull, 0x1FF800000ull, 0x1FF000000ull,
    0x1FF800000ull, 0x3FF800000ull, 0x1FFC00000ull, 0x1FFFFFFFFull, 0x3FFFFFFFFull,
    0x17F000000ull, 0x0C0000000ull, 0x240000000ull, 0x0FFC00000ull, 0x100000001ull,
};

int xf_special_count(void) { return sizeof xf_specials / sizeof xf_specials[0]; }

uint64_t xf_special(int index) { return xf_specials[index]; }

static uint64_t make_xf(uint32_t sign, uint32_t exp, uint32_t frac) {
  return (uint64_t)sign << 33 | (uint64_t)exp << 23 | (frac & 0x7FFFFF);
}

uint64_t gen_xf(void) {
  uint32_t sign = rng32() & 1;
  switch (rng_below(10)) {
    case 0: return make_xf(sign, 0, 0);
    case 1: return xf_specials[rng_below(xf_special_count())];
    case 2: return make_xf(sign, 1 + rng_below(40), gen_frac());
    case 3: return make_xf(sign, 982 + rng_below(41), gen_frac());
    case 4: return make_xf(sign, 1023, rng_below(3) ? rng32() : 0);
    case 5: return make_xf(sign, 480 + rng_below(64), gen_frac());
    case 6: return make_xf(sign, 240 + rng_below(20), gen_frac());
    default: return make_xf(sign, 1 + rng_below(1022), rng32());
  }
}

// An operand near base, exponent within 26 or across the whole range.
uint64_t gen_xf_near(uint64_t base) {
  int exp = xf_exp(base);
  int near_exp = exp + (int)rng_below(53) - 26;
  uint32_t frac = (uint32_t)base & 0x7FFFFF;
  if (exp == 0 || exp == XF_EXP_MAX) return gen_xf();
  if (near_exp < 1) near_exp = 1;
  if (near_exp > 1022) near_exp = 1022;
  switch (rng_below(4)) {
    case 0: frac = gen_frac(); break;
    case 1: frac ^= 1u << rng_below(23); break;
    case 2: frac = (frac + rng_below(5) - 2) & 0x7FFFFF; break;
    default: frac = rng32(); break;
  }
  if (rng_below(4) == 0) near_exp = exp;
  return make_xf(rng32() & 1, (uint32_t)near_exp, frac);
}

// Pairs for xf products, exponents placed at the flush and overflow edges.
void gen_xf_mul_pair(uint64_t *a, uint64_t *b) {
  int target, a_exp, b_exp;
  uint32_t mode = rng_below(5);
  if (mode < 2) {
    *a = gen_xf();
    *b = gen_xf();
    return;
  }
  if (mode == 2)
    target = -3 + (int)rng_below(7);
  else if (mode == 3)
    target = 1019 + (int)rng_below(6);
  else
    target = 1 + (int)rng_below(1022);
  do {
    a_exp = 1 + (int)rng_below(1022);
    b_exp = target + XF_BIAS - a_exp;
  } while (b_exp < 1 || b_exp > 1022);
  *a = make_xf(rng32() & 1, (uint32_t)a_exp, gen_frac());
  *b = make_xf(rng32() & 1, (uint32_t)b_exp, gen_frac());
}

// Pairs for directed sums: overflow and flush edges, exact and near
// cancellations, and operands far enough apart that only a sticky bit is left.
void gen_xf_add_edge_pair(uint64_t *a, uint64_t *b) {
  uint32_t sign = rng32() & 1;
  int exp, near_exp;
  switch (rng_below(6)) {
    case 0:
      *a = make_xf(sign, 1010 + rng_below(13), gen_frac());
      *b = make_xf(rng_below(4) ? sign : !sign, 990 + rng_below(33), gen_frac());
      return;
    case 1:
      exp = 1 + (int)rng_below(28);
      near_exp = exp + (int)rng_below(3) - 1;
      *a = make_xf(sign, (uint32_t)exp, gen_frac());
      *b = make_xf(!sign, (uint32_t)(near_exp < 1 ? 1 : near_exp), rng32());
      return;
    case 2:
      *a = gen_xf();
      *b = xf_nan(*a) ? *a : *a ^ 1ull << 33;
      return;
    case 3:
      exp = 1 + (int)rng_below(1022);
      *a = make_xf(sign, (uint32_t)exp, gen_frac());
      *b = make_xf(!sign, (uint32_t)exp, ((uint32_t)*a + rng_below(9) - 4) & 0x7FFFFF);
      return;
    case 4:
      exp = 64 + (int)rng_below(900);
      *a = make_xf(sign, (uint32_t)exp, gen_frac());
      *b = make_xf(rng32() & 1, (uint32_t)(exp - 24 - (int)rng_below(40)), gen_frac());
      return;
    default:
      exp = 1 + (int)rng_below(1022);
      *a = make_xf(sign, (uint32_t)exp, 0x7FFFFF ^ (rng_below(2) ? 0 : 1u << rng_below(4)));
      *b = make_xf(sign, (uint32_t)(exp > 30 ? exp - 22 - (int)rng_below(8) : 1), gen_frac());
      return;
  }
}

// Rotation elements: the ends of the range, zero, units, powers of two and
// random values.
static const int rot_specials[] = {
    -32768, 32767, 0, 1, -1, 16384, -16384, 8192, -8192, 16383, -16383, 16385, -16385,
    2, -2, 3, -32767, 255, -256, 0x5555, -0x5555, 0x2AAA, 11585, -11585,
};

int rot_special_count(void) { return sizeof rot_specials / sizeof rot_specials[0]; }

int rot_special(int index) { return rot_specials[index]; }

int gen_rot(void) {
  switch (rng_below(6)) {
    case 0: return rot_specials[rng_below(rot_special_count())];
    case 1: return (rng32() & 1 ? -1 : 1) * (1 << rng_below(15));
    case 2: return (int)rng_below(64) - 32;
    default: return (int)(int16_t)rng32();
  }
}

#ifdef __cplusplus
}
#endif
