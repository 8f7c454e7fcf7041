#ifndef XF_REF_H
#define XF_REF_H

#include <stdint.h>

typedef uint64_t xf_t;  // sign 33, exponent 32:23 (bias 511), fraction 22:0

#define XF_SIGN ((xf_t)1 << 33)
#define XF_QNAN (((xf_t)0x3FF << 23) | 0x400000u)
#define XF_POS_INF ((xf_t)0x3FF << 23)
#define XF_NEG_INF (XF_SIGN | XF_POS_INF)
#define FP32_QNAN 0x7FC00000u

int xf_is_nan(xf_t a);
int xf_is_inf(xf_t a);
int xf_is_zero(xf_t a);
xf_t xf_neg(xf_t a);

xf_t xf_from_fp(uint32_t a);       /* X(a), exact */
uint32_t xf_to_fp(xf_t a);         /* F(a) */
xf_t xf_add(xf_t a, xf_t b);       /* a x+ b */
xf_t xf_sub(xf_t a, xf_t b);       /* a x- b */
xf_t xf_mul(xf_t a, xf_t b);       /* a xx b */
xf_t xf_rcp(uint32_t a);           /* rcpx(a) */

/* X(origin) x+ (q x 2^exponent), rounded toward minus infinity, or toward
   plus infinity with up set */
xf_t xf_dequant(uint32_t origin, int exponent, unsigned q, int up);

/* Oriented nodes: rotation entry k / 16384, 2^e, a x+ b rounded toward plus
   infinity (up set) or minus infinity, and 1/a of an XF value */
xf_t xf_from_rot(int16_t k);
xf_t xf_pow2(int e);
xf_t xf_add_directed(xf_t a, xf_t b, int up);
xf_t xf_rcpx(xf_t a);

/* e with 2^e <= |a| < 2^(e+1) for a finite nonzero FP32 value, subnormals
   included */
int fp_exponent(uint32_t a);

/* IEEE comparisons: false with a NaN, -0 equals +0 */
int xf_lt(xf_t a, xf_t b);
int xf_le(xf_t a, xf_t b);

/* FP32 helpers on bit patterns */
int fp_is_nan(uint32_t a);
int fp_is_inf(uint32_t a);
int fp_is_zero(uint32_t a);
uint32_t fp_bits(float f);
float fp_value(uint32_t bits);

#endif
