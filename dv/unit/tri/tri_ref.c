#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

// FIELD NUMBERS, SHARED WITH THE TESTBENCH

enum {
  IN_SLOT,
  IN_TRI_MASK,
  IN_ORIGIN,
  IN_DIR = IN_ORIGIN + 3,
  IN_RCP = IN_DIR + 3,
  IN_KX = IN_RCP + 3,
  IN_KY,
  IN_KZ,
  IN_SHEAR_X,
  IN_SHEAR_Y,
  IN_SHEAR_Z,
  IN_TMIN,
  IN_FLAGS,
  IN_RAY_MASK,
  IN_INST_FLAGS,
  IN_T_BEST,
  IN_HAS_HIT,
  IN_TRI,  // per triangle: 9 vertex words, prim ID, geometry flags, 3 reserved words
  IN_TRI_WORDS = 14,
  IN_COUNT = IN_TRI + 2 * IN_TRI_WORDS
};

enum {
  REF_COMMIT,
  REF_COMMIT_HIT,  // t, u, v, prim ID, front face
  REF_TERMINATE = REF_COMMIT_HIT + 5,
  REF_CAND,
  REF_CAND_INDEX,
  REF_CAND_HIT,
  REF_GROUP = REF_CAND_HIT + 5,  // watertight group, -1 for none
  REF_GROUP_LAST,
  REF_WANT_COMMIT,  // directed expectations, -1 for any
  REF_WANT_TERMINATE,
  REF_WANT_CAND,
  REF_WANT_CAND_INDEX,
  REF_WANT_PRIM,
  REF_WANT_T,
  REF_COUNT
};

// RAY FLAGS AND INSTANCE FLAGS

#define RF_FORCE_OPAQUE 0x001u
#define RF_FORCE_NON_OPAQUE 0x002u
#define RF_TERMINATE 0x004u
#define RF_CULL_BACK 0x008u
#define RF_CULL_FRONT 0x010u
#define RF_CULL_OPAQUE 0x020u
#define RF_CULL_NON_OPAQUE 0x040u
#define RF_SKIP_PROCEDURAL 0x100u

#define INST_FORCE_OPAQUE 0x1u
#define INST_FORCE_NON_OPAQUE 0x2u
#define INST_DISABLE_CULL 0x4u
#define INST_FLIP 0x8u

#define QNAN_BITS 0x7FC00000u
#define POS_INF_BITS 0x7F800000u

// FP32

static uint32_t bits_of(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static float float_of(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static float canon(float value) { return isnan(value) ? float_of(QNAN_BITS) : value; }
static float f_add(float a, float b) { return canon(a + b); }
static float f_sub(float a, float b) { return canon(a - b); }
static float f_mul(float a, float b) { return canon(a * b); }

// EXTENDED FORMAT
// Value of a normal number is sig * 2^(exp - 23), with sig in [2^23, 2^24).

enum { XF_ZERO, XF_NORMAL, XF_INF, XF_NAN };

typedef struct {
  int kind;
  int sign;
  int exp;
  uint32_t sig;
} xf;

typedef unsigned __int128 u128;

static xf xf_make(int kind, int sign) {
  xf result = {kind, kind == XF_NAN ? 0 : sign, 0, 0};
  return result;
}

static uint64_t xf_encode(xf a) {
  uint64_t sign = (uint64_t)a.sign << 33;
  switch (a.kind) {
    case XF_ZERO:
      return sign;
    case XF_INF:
      return sign | (0x3FFull << 23);
    case XF_NAN:
      return (0x3FFull << 23) | 0x400000ull;
    default:
      return sign | ((uint64_t)(a.exp + 511) << 23) | (a.sig & 0x7FFFFFu);
  }
}

static xf xf_decode(uint64_t bits) {
  int sign = (int)(bits >> 33 & 1);
  int field = (int)(bits >> 23 & 0x3FF);
  uint32_t frac = (uint32_t)(bits & 0x7FFFFF);
  xf result;
  if (field == 0) return xf_make(XF_ZERO, sign);
  if (field == 0x3FF) return xf_make(frac ? XF_NAN : XF_INF, sign);
  result.kind = XF_NORMAL;
  result.sign = sign;
  result.exp = field - 511;
  result.sig = frac | 0x800000u;
  return result;
}

static int msb_index(u128 value) {
  int index = -1;
  while (value) {
    value >>= 1;
    index++;
  }
  return index;
}

// Rounds (mag + a fraction when sticky) * 2^lsb_exp to nearest even at 24
// bits, then applies the exponent range. Callers that pass sticky give more
// than 26 significant bits in mag.
static xf xf_round(int sign, u128 mag, int lsb_exp, int sticky) {
  int top = msb_index(mag);
  int shift = top - 23;
  u128 kept;
  int round_bit = 0;
  int rest = sticky;
  int exp;
  xf result;
  if (shift > 0) {
    kept = mag >> shift;
    round_bit = (int)(mag >> (shift - 1) & 1);
    if (shift > 1 && (mag & (((u128)1 << (shift - 1)) - 1)) != 0) rest = 1;
  } else {
    kept = mag << -shift;
  }
  if (round_bit && (rest || (kept & 1))) kept++;
  if (kept >> 24) {
    kept >>= 1;
    shift++;
  }
  exp = lsb_exp + shift + 23;
  if (exp + 511 >= 1023) return xf_make(XF_INF, sign);
  if (exp + 511 < 1) return xf_make(XF_ZERO, sign);
  result.kind = XF_NORMAL;
  result.sign = sign;
  result.exp = exp;
  result.sig = (uint32_t)kept;
  return result;
}

static xf xf_mul(xf a, xf b) {
  int sign = a.sign ^ b.sign;
  if (a.kind == XF_NAN || b.kind == XF_NAN) return xf_make(XF_NAN, 0);
  if ((a.kind == XF_INF && b.kind == XF_ZERO) || (a.kind == XF_ZERO && b.kind == XF_INF))
    return xf_make(XF_NAN, 0);
  if (a.kind == XF_INF || b.kind == XF_INF) return xf_make(XF_INF, sign);
  if (a.kind == XF_ZERO || b.kind == XF_ZERO) return xf_make(XF_ZERO, sign);
  return xf_round(sign, (u128)((uint64_t)a.sig * b.sig), a.exp + b.exp - 46, 0);
}

static xf xf_add(xf a, xf b) {
  const int guard = 62;
  u128 large;
  u128 small;
  u128 sum;
  int sticky = 0;
  int distance;
  int sign;
  if (a.kind == XF_NAN || b.kind == XF_NAN) return xf_make(XF_NAN, 0);
  if (a.kind == XF_INF && b.kind == XF_INF && a.sign != b.sign) return xf_make(XF_NAN, 0);
  if (a.kind == XF_INF) return a;
  if (b.kind == XF_INF) return b;
  if (a.kind == XF_ZERO && b.kind == XF_ZERO) return xf_make(XF_ZERO, a.sign & b.sign);
  if (a.kind == XF_ZERO) return b;
  if (b.kind == XF_ZERO) return a;
  if (b.exp > a.exp) {
    xf swap = a;
    a = b;
    b = swap;
  }
  distance = a.exp - b.exp;
  large = (u128)a.sig << guard;
  if (distance <= guard + 24) {
    u128 full = (u128)b.sig << guard;
    small = full >> distance;
    if (distance > 0 && (full & (((u128)1 << distance) - 1)) != 0) sticky = 1;
  } else {
    small = 0;
    sticky = 1;
  }
  // the sticky bit sits below every real bit of both operands
  large <<= 1;
  small = (small << 1) | (u128)sticky;
  if (a.sign == b.sign) {
    sum = large + small;
    sign = a.sign;
  } else if (large >= small) {
    sum = large - small;
    sign = a.sign;
  } else {
    sum = small - large;
    sign = b.sign;
  }
  if (sum == 0) return xf_make(XF_ZERO, 0);
  return xf_round(sign, sum, a.exp - 23 - guard - 1, 0);
}

// FP32 value as sign, 24-bit normalized significand and the exponent of its lsb
static void fp_split(uint32_t bits, int *sign, uint32_t *sig, int *lsb_exp) {
  int field = (int)(bits >> 23 & 0xFF);
  uint32_t frac = bits & 0x7FFFFF;
  *sign = (int)(bits >> 31);
  if (field == 0) {
    *sig = frac;
    *lsb_exp = -149;
    while (!(*sig & 0x800000u)) {
      *sig <<= 1;
      (*lsb_exp)--;
    }
  } else {
    *sig = frac | 0x800000u;
    *lsb_exp = field - 150;
  }
}

static xf xf_from_fp(float value) {
  uint32_t bits = bits_of(value);
  int sign = (int)(bits >> 31);
  uint32_t sig;
  int lsb_exp;
  xf result;
  if (isnan(value)) return xf_make(XF_NAN, 0);
  if (isinf(value)) return xf_make(XF_INF, sign);
  if (value == 0.0f) return xf_make(XF_ZERO, sign);
  fp_split(bits, &sign, &sig, &lsb_exp);
  result.kind = XF_NORMAL;
  result.sign = sign;
  result.exp = lsb_exp + 23;
  result.sig = sig;
  return result;
}

static float xf_to_fp(xf a) {
  uint32_t sign = (uint32_t)a.sign << 31;
  int shift;
  uint32_t kept;
  int round_bit;
  int rest;
  if (a.kind == XF_NAN) return float_of(QNAN_BITS);
  if (a.kind == XF_INF) return float_of(sign | POS_INF_BITS);
  if (a.kind == XF_ZERO) return float_of(sign);
  if (a.exp > 127) return float_of(sign | POS_INF_BITS);
  if (a.exp >= -126) return float_of(sign | (uint32_t)(a.exp + 127) << 23 | (a.sig & 0x7FFFFF));
  shift = -149 - (a.exp - 23);
  if (shift > 25) return float_of(sign);
  kept = a.sig >> shift;
  round_bit = (int)(a.sig >> (shift - 1) & 1);
  rest = shift > 1 && (a.sig & ((1u << (shift - 1)) - 1)) != 0;
  if (round_bit && (rest || (kept & 1))) kept++;
  return float_of(sign | kept);
}

// 1/a of an FP32 value, correctly rounded to the extended format
static xf xf_rcp(float value) {
  uint32_t bits = bits_of(value);
  int sign = (int)(bits >> 31);
  uint32_t sig;
  int lsb_exp;
  uint64_t numerator = 1ull << 62;
  if (isnan(value)) return xf_make(XF_NAN, 0);
  if (isinf(value)) return xf_make(XF_ZERO, sign);
  if (value == 0.0f) return xf_make(XF_INF, sign);
  fp_split(bits, &sign, &sig, &lsb_exp);
  return xf_round(sign, numerator / sig, -62 - lsb_exp, numerator % sig != 0);
}

// LINE RECORD

typedef struct {
  float vertex[3][3];
  uint32_t prim_id;
  uint32_t geom_flags;
  uint32_t reserved[3];
} triangle;

typedef struct {
  uint32_t slot;
  uint32_t tri_mask;
  float origin[3];
  float dir[3];
  uint64_t rcp[3];
  int kx, ky, kz;
  float shear_x, shear_y;
  uint64_t shear_z;
  float tmin;
  uint32_t flags;
  uint32_t ray_mask;
  uint32_t inst_flags;
  float t_best;
  int has_hit;
  triangle tri[2];
} line_in;

typedef struct {
  float t, u, v;
  uint32_t prim_id;
  int front;
} hit_fields;

typedef struct {
  int commit;
  hit_fields commit_hit;
  int terminate;
  int cand;
  int cand_index;
  hit_fields cand_hit;
} line_out;

typedef struct {
  int group;
  int group_last;
  int want_commit, want_terminate, want_cand, want_cand_index;
  int64_t want_prim, want_t;
} line_want;

// Ray constants from the direction, as intake or the transform forms them
static void set_direction(line_in *line, float dx, float dy, float dz) {
  float d[3] = {dx, dy, dz};
  xf r[3];
  int kz = 0;
  int kx, ky;
  for (int i = 0; i < 3; i++) {
    line->dir[i] = d[i];
    r[i] = xf_rcp(d[i]);
    line->rcp[i] = xf_encode(r[i]);
  }
  if (fabsf(d[1]) > fabsf(d[kz])) kz = 1;
  if (fabsf(d[2]) > fabsf(d[kz])) kz = 2;
  kx = (kz + 1) % 3;
  ky = (kx + 1) % 3;
  if (bits_of(d[kz]) >> 31) {
    int swap = kx;
    kx = ky;
    ky = swap;
  }
  line->kx = kx;
  line->ky = ky;
  line->kz = kz;
  line->shear_x = xf_to_fp(xf_mul(xf_from_fp(d[kx]), r[kz]));
  line->shear_y = xf_to_fp(xf_mul(xf_from_fp(d[ky]), r[kz]));
  line->shear_z = xf_encode(r[kz]);
}

// TRIANGLE TEST

typedef struct {
  int pass;  // signs agree and det is nonzero
  int det_positive;
  float t, u, v;
  int recomputed;  // an FP32 zero edge was replaced by a nonzero value
} tri_result;

static long long count_zero_edges;
static long long count_recomputed;

static float edge_function(float a, float b, float c, float d, int *recomputed) {
  float narrow = f_sub(f_mul(a, b), f_mul(c, d));
  float wide;
  if (narrow != 0.0f) return narrow;
  count_zero_edges++;
  wide = (float)((double)a * b - (double)c * d);
  if (wide != 0.0f) {
    *recomputed = 1;
    count_recomputed++;
  }
  return wide;
}

static tri_result test_triangle(const line_in *line, const triangle *tri) {
  const int axis[3] = {line->kx, line->ky, line->kz};
  float rel[3][3];  // [vertex][permuted axis]
  float px[3], py[3];
  float edge[3];
  float det;
  xf scale[3];
  xf depth;
  xf q;
  int negative = 0, positive = 0, nan = 0;
  tri_result result = {0, 0, 0.0f, 0.0f, 0.0f, 0};

  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      rel[i][j] = f_sub(tri->vertex[i][axis[j]], line->origin[axis[j]]);

  for (int i = 0; i < 3; i++) {
    px[i] = f_sub(rel[i][0], f_mul(line->shear_x, rel[i][2]));
    py[i] = f_sub(rel[i][1], f_mul(line->shear_y, rel[i][2]));
  }

  // U from C and B, V from A and C, W from B and A
  edge[0] = edge_function(px[2], py[1], py[2], px[1], &result.recomputed);
  edge[1] = edge_function(px[0], py[2], py[0], px[2], &result.recomputed);
  edge[2] = edge_function(px[1], py[0], py[1], px[0], &result.recomputed);

  for (int e = 0; e < 3; e++) {
    nan |= isnan(edge[e]);
    negative |= edge[e] < 0.0f;
    positive |= edge[e] > 0.0f;
  }
  det = f_add(f_add(edge[0], edge[1]), edge[2]);
  result.pass = !nan && !(negative && positive) && det != 0.0f;
  result.det_positive = det > 0.0f;

  for (int i = 0; i < 3; i++) scale[i] = xf_mul(xf_decode(line->shear_z), xf_from_fp(rel[i][2]));
  depth = xf_add(xf_add(xf_mul(xf_from_fp(edge[0]), scale[0]), xf_mul(xf_from_fp(edge[1]), scale[1])),
                 xf_mul(xf_from_fp(edge[2]), scale[2]));
  q = xf_rcp(det);
  result.t = xf_to_fp(xf_mul(depth, q));
  result.u = xf_to_fp(xf_mul(xf_from_fp(edge[0]), q));
  result.v = xf_to_fp(xf_mul(xf_from_fp(edge[1]), q));
  return result;
}

// LINE RESOLUTION

static long long count_hits, count_commits, count_cands, count_terminates, count_culled;

static void resolve_line(const line_in *line, line_out *out) {
  float t_best = line->t_best;
  int has_hit = line->has_hit;
  memset(out, 0, sizeof *out);
  for (int i = 0; i < 2; i++) {
    const triangle *tri = &line->tri[i];
    tri_result result = test_triangle(line, tri);
    int front = result.det_positive ^ ((line->inst_flags & INST_FLIP) != 0);
    int opaque = tri->geom_flags & 1;
    int cull_facing = 0;
    int cull_opacity;
    hit_fields hit;

    if (line->inst_flags & INST_FORCE_OPAQUE)
      opaque = 1;
    else if (line->inst_flags & INST_FORCE_NON_OPAQUE)
      opaque = 0;
    if (line->flags & RF_FORCE_OPAQUE)
      opaque = 1;
    else if (line->flags & RF_FORCE_NON_OPAQUE)
      opaque = 0;

    if (!(line->inst_flags & INST_DISABLE_CULL)) {
      cull_facing |= (line->flags & RF_CULL_BACK) && !front;
      cull_facing |= (line->flags & RF_CULL_FRONT) && front;
    }
    cull_opacity = opaque ? (line->flags & RF_CULL_OPAQUE) != 0 : (line->flags & RF_CULL_NON_OPAQUE) != 0;

    if (!(line->tri_mask >> i & 1) || !result.pass) continue;
    if (cull_facing || cull_opacity) {
      count_culled++;
      continue;
    }
    if (!(line->tmin <= result.t && (result.t < t_best || (!has_hit && result.t <= t_best)))) continue;

    count_hits++;
    hit.t = result.t;
    hit.u = result.u;
    hit.v = result.v;
    hit.prim_id = tri->prim_id;
    hit.front = front;
    if (opaque) {
      count_commits++;
      out->commit = 1;
      out->commit_hit = hit;
      t_best = result.t;
      has_hit = 1;
      if (line->flags & RF_TERMINATE) {
        count_terminates++;
        out->terminate = 1;
        return;
      }
    } else {
      count_cands++;
      out->cand = 1;
      out->cand_index = i;
      out->cand_hit = hit;
      return;
    }
  }
}

// RANDOM NUMBERS

static uint64_t rng_state;

static uint64_t rnd64(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int rnd_below(int n) { return (int)(rnd64() % (uint64_t)n); }
static int rnd_between(int low, int high) { return low + rnd_below(high - low + 1); }
static double rnd_unit(void) { return (double)(rnd64() >> 11) * 0x1.0p-53; }
static double rnd_signed(void) { return 2.0 * rnd_unit() - 1.0; }
static int chance(int percent) { return rnd_below(100) < percent; }

// CURRENT LINE

static line_in current;
static line_out current_out;
static line_want current_want;

static void want_none(void) {
  current_want.group = -1;
  current_want.group_last = 0;
  current_want.want_commit = -1;
  current_want.want_terminate = -1;
  current_want.want_cand = -1;
  current_want.want_cand_index = -1;
  current_want.want_prim = -1;
  current_want.want_t = -1;
}

static void clear_line(void) {
  memset(&current, 0, sizeof current);
  current.slot = (uint32_t)rnd_below(256);
  current.tri_mask = 3;
  current.t_best = float_of(POS_INF_BITS);
  current.ray_mask = 0xFF;
  current.tri[0].prim_id = 0x1000 + (uint32_t)rnd_below(0x1000);
  current.tri[1].prim_id = 0x2000 + (uint32_t)rnd_below(0x1000);
  current.tri[0].geom_flags = 1;
  current.tri[1].geom_flags = 1;
  set_direction(&current, 0.0f, 0.0f, 1.0f);
  want_none();
}

static void set_vertex(triangle *tri, int index, float x, float y, float z) {
  tri->vertex[index][0] = x;
  tri->vertex[index][1] = y;
  tri->vertex[index][2] = z;
}

// Triangle in the plane z = depth, given by its x and y corners
static void flat_triangle(triangle *tri, const float corner[6], float depth) {
  for (int i = 0; i < 3; i++) set_vertex(tri, i, corner[2 * i], corner[2 * i + 1], depth);
}

// DIRECTED LINES
// Directed lines are stored at start-up so the testbench can count them.

typedef struct {
  line_in in;
  line_want want;
} directed_line;

static directed_line *directed;
static int directed_count;
static int directed_capacity;
static int next_group;

static void push_directed(void) {
  if (directed_count == directed_capacity) {
    directed_capacity = directed_capacity ? 2 * directed_capacity : 1024;
    directed = (directed_line *)realloc(directed, (size_t)directed_capacity * sizeof *directed);
    if (!directed) {
      fprintf(stderr, "tri_ref: out of memory\n");
      exit(1);
    }
  }
  directed[directed_count].in = current;
  directed[directed_count].want = current_want;
  directed_count++;
}

// Counter-clockwise seen from +z looking down -z, so det > 0 for a ray along -z
static const float FRONT_CORNERS[6] = {-1.0f, -1.0f, 1.0f, -1.0f, 0.0f, 1.0f};
static const float BACK_CORNERS[6] = {-1.0f, -1.0f, 0.0f, 1.0f, 1.0f, -1.0f};

static void directed_tiny_direction(void) {
  static const float corners[6] = {-1.0f, -1.0f, 1.0f, -1.0f, 0.0f, 1.0f};
  for (int variant = 0; variant < 3; variant++) {
    float sign = variant == 1 ? -1.0f : 1.0f;
    clear_line();
    set_direction(&current, 0.0f, 0.0f, sign * 0x1.0p-130f);
    flat_triangle(&current.tri[0], corners, sign * 0x1.0p-10f);
    current.tri_mask = 1;
    if (variant == 2) {
      current.t_best = 0x1.0p119f;
      current_want.want_commit = 0;
    } else {
      current_want.want_commit = 1;
      current_want.want_t = bits_of(0x1.0p120f);
    }
    push_directed();
  }
}

static void directed_degenerate(void) {
  static const float shapes[][9] = {
      {-1, 0, 1, 1, 0, 1, 2, 0, 1},     // collinear through the ray
      {-1, -1, 1, 1, 1, 1, 2, 2, 1},    // collinear on a diagonal
      {1, 1, 1, 1, 1, 1, 1, 1, 1},      // one point
      {-1, -1, 1, -1, -1, 1, 1, 1, 1},  // two equal vertices
      {0, -1, 0, 0, 1, 0, 0, 0, 2},     // plane contains the ray
      {-1, -1, 0, 1, 1, 0, 0, 0, 3},    // plane contains the ray, diagonal
  };
  for (size_t s = 0; s < sizeof shapes / sizeof shapes[0]; s++) {
    clear_line();
    for (int i = 0; i < 3; i++) set_vertex(&current.tri[0], i, shapes[s][3 * i], shapes[s][3 * i + 1], shapes[s][3 * i + 2]);
    current.tri[1] = current.tri[0];
    current.tri[1].prim_id = 0x2000;
    current_want.want_commit = 0;
    current_want.want_cand = 0;
    push_directed();
  }
}

static void directed_zero_edges(void) {
  const float one_up = 1.0f + 0x1.0p-23f;
  const float two_up = 1.0f + 0x1.0p-22f;

  // U is +0 in FP32 and -2^-46 in double: a hit with A on one side only
  for (int variant = 0; variant < 2; variant++) {
    clear_line();
    set_vertex(&current.tri[0], 0, variant ? 1.0f : -1.0f, variant ? -1.0f : 1.0f, 1.0f);
    set_vertex(&current.tri[0], 1, -1.0f, -one_up, 1.0f);
    set_vertex(&current.tri[0], 2, one_up, two_up, 1.0f);
    current.tri_mask = 1;
    current_want.want_commit = variant ? 0 : 1;
    push_directed();
  }

  // the same edge as V and as W, by rotating the vertex order
  for (int rotation = 1; rotation < 3; rotation++) {
    float corner[3][3] = {{-1.0f, 1.0f, 1.0f}, {-1.0f, -one_up, 1.0f}, {one_up, two_up, 1.0f}};
    clear_line();
    for (int i = 0; i < 3; i++) {
      int from = (i + 3 - rotation) % 3;
      set_vertex(&current.tri[0], i, corner[from][0], corner[from][1], corner[from][2]);
    }
    current.tri_mask = 1;
    current_want.want_commit = 1;
    push_directed();
  }

  // ray exactly on the edge two triangles share: both hit, the first commits
  clear_line();
  set_vertex(&current.tri[0], 0, 0.0f, 1.0f, 2.0f);
  set_vertex(&current.tri[0], 1, -1.0f, 0.0f, 2.0f);
  set_vertex(&current.tri[0], 2, 1.0f, 0.0f, 2.0f);
  set_vertex(&current.tri[1], 0, 0.0f, -1.0f, 2.0f);
  set_vertex(&current.tri[1], 1, 1.0f, 0.0f, 2.0f);
  set_vertex(&current.tri[1], 2, -1.0f, 0.0f, 2.0f);
  current_want.want_commit = 1;
  current_want.want_prim = current.tri[0].prim_id;
  current_want.want_t = bits_of(2.0f);
  push_directed();

  // ray exactly through a vertex
  clear_line();
  set_vertex(&current.tri[0], 0, 0.0f, 0.0f, 3.0f);
  set_vertex(&current.tri[0], 1, 1.0f, 0.0f, 3.0f);
  set_vertex(&current.tri[0], 2, 0.0f, 1.0f, 3.0f);
  current.tri_mask = 1;
  current_want.want_commit = 1;
  current_want.want_t = bits_of(3.0f);
  push_directed();
}

static void directed_specials(void) {
  const float nan_value = float_of(QNAN_BITS);
  const float inf_value = float_of(POS_INF_BITS);
  for (int vertex = 0; vertex < 3; vertex++) {
    for (int axis = 0; axis < 3; axis++) {
      for (int kind = 0; kind < 4; kind++) {
        clear_line();
        flat_triangle(&current.tri[0], FRONT_CORNERS, 2.0f);
        current.tri[1] = current.tri[0];
        current.tri[1].prim_id = 0x2000;
        switch (kind) {
          case 0:
            current.tri[0].vertex[vertex][axis] = nan_value;
            current.tri_mask = 1;
            current_want.want_commit = 0;
            break;
          case 1:
            current.tri[0].vertex[vertex][axis] = float_of(0xFFC00001u);  // negative NaN with a payload
            current.tri_mask = 1;
            current_want.want_commit = 0;
            break;
          case 2:
            current.tri[0].vertex[vertex][axis] = inf_value;
            break;
          default:
            current.tri[0].vertex[vertex][axis] = -inf_value;
            current.tri[1].vertex[(vertex + 1) % 3][axis] = 0x1.0p127f;
            break;
        }
        push_directed();
      }
    }
  }
  // huge coordinates that overflow the FP32 products
  clear_line();
  set_direction(&current, 0.25f, -0.5f, 1.0f);
  set_vertex(&current.tri[0], 0, -3e38f, -3e38f, 1e38f);
  set_vertex(&current.tri[0], 1, 3e38f, -3e38f, 1e38f);
  set_vertex(&current.tri[0], 2, 0.0f, 3e38f, 1e38f);
  current.tri[1] = current.tri[0];
  current.tri[1].vertex[2][2] = 2e38f;
  push_directed();
}

// Every ray flag combination that intake passes, against every instance flag
// setting, for opaque and non-opaque, front and back triangles.
static void directed_flags(void) {
  for (uint32_t flags = 0; flags < 0x80; flags++) {
    int exclusive = ((flags & RF_FORCE_OPAQUE) != 0) + ((flags & RF_FORCE_NON_OPAQUE) != 0) +
                    ((flags & RF_CULL_OPAQUE) != 0) + ((flags & RF_CULL_NON_OPAQUE) != 0);
    if (exclusive > 1 || ((flags & RF_CULL_BACK) && (flags & RF_CULL_FRONT))) continue;
    for (uint32_t inst = 0; inst < 16; inst++) {
      for (int shape = 0; shape < 4; shape++) {
        int geometry_opaque = shape & 1;
        int back = shape >> 1;
        int opaque = geometry_opaque;
        int front;
        int culled = 0;
        clear_line();
        set_direction(&current, 0.0f, 0.0f, -1.0f);
        current.origin[2] = 4.0f;
        current.flags = flags;
        current.inst_flags = inst;
        flat_triangle(&current.tri[0], back ? BACK_CORNERS : FRONT_CORNERS, 1.0f);
        current.tri[0].geom_flags = (uint32_t)geometry_opaque;
        current.tri_mask = 1;

        // expectation written from the flag rules, beside the model
        front = !back;
        if (inst & INST_FLIP) front = !front;
        if (inst & INST_FORCE_OPAQUE)
          opaque = 1;
        else if (inst & INST_FORCE_NON_OPAQUE)
          opaque = 0;
        if (flags & RF_FORCE_OPAQUE)
          opaque = 1;
        else if (flags & RF_FORCE_NON_OPAQUE)
          opaque = 0;
        if (!(inst & INST_DISABLE_CULL) && (flags & (front ? RF_CULL_FRONT : RF_CULL_BACK))) culled = 1;
        if (flags & (opaque ? RF_CULL_OPAQUE : RF_CULL_NON_OPAQUE)) culled = 1;
        current_want.want_commit = !culled && opaque;
        current_want.want_cand = !culled && !opaque;
        current_want.want_terminate = !culled && opaque && (flags & RF_TERMINATE) != 0;
        if (!culled && !opaque) current_want.want_cand_index = 0;
        push_directed();
      }
    }
  }
}

// tmin and t_best exactly at, just above and just below the hit distance
static void directed_bounds(void) {
  for (int variant = 0; variant < 10; variant++) {
    float t_hit;
    int hit;
    clear_line();
    set_direction(&current, 0.375f, -0.25f, 1.0f);
    current.origin[0] = 0.125f;
    current.origin[1] = 0.5f;
    flat_triangle(&current.tri[0], FRONT_CORNERS, 3.0f);
    current.tri[0].vertex[0][0] = -2.0f;
    current.tri[0].vertex[1][0] = 3.0f;
    current.tri[0].vertex[2][1] = 4.0f;
    current.tri_mask = 1;
    t_hit = test_triangle(&current, &current.tri[0]).t;
    switch (variant) {
      case 0:
        current.tmin = t_hit;
        hit = 1;
        break;
      case 1:
        current.tmin = nextafterf(t_hit, INFINITY);
        hit = 0;
        break;
      case 2:
        current.t_best = t_hit;
        hit = 1;
        break;
      case 3:
        current.t_best = t_hit;
        current.has_hit = 1;
        hit = 0;
        break;
      case 4:
        current.t_best = nextafterf(t_hit, INFINITY);
        current.has_hit = 1;
        hit = 1;
        break;
      case 5:
        current.t_best = nextafterf(t_hit, 0.0f);
        hit = 0;
        break;
      case 6:
        current.tmin = t_hit;
        current.t_best = t_hit;
        hit = 1;
        break;
      case 7:
        current.tmin = t_hit;
        current.t_best = t_hit;
        current.has_hit = 1;
        hit = 0;
        break;
      case 8:
        // triangle behind the origin
        current.origin[2] = 5.0f;
        hit = 0;
        break;
      default:
        // origin in the triangle plane, t = 0 against tmin = -0
        current.origin[2] = 3.0f;
        current.tmin = -0.0f;
        hit = 1;
        break;
    }
    current_want.want_commit = hit;
    if (hit && variant < 8) current_want.want_t = bits_of(t_hit);
    push_directed();
  }
}

static void directed_order(void) {
  for (int variant = 0; variant < 9; variant++) {
    float near_depth = 1.0f, far_depth = 2.0f;
    clear_line();
    switch (variant) {
      case 0:  // nearer one second: both commit, the second is kept
        flat_triangle(&current.tri[0], FRONT_CORNERS, far_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, near_depth);
        current_want.want_commit = 1;
        current_want.want_prim = current.tri[1].prim_id;
        current_want.want_t = bits_of(near_depth);
        break;
      case 1:  // nearer one first: the second is not closer
        flat_triangle(&current.tri[0], FRONT_CORNERS, near_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, far_depth);
        current_want.want_commit = 1;
        current_want.want_prim = current.tri[0].prim_id;
        break;
      case 2:  // equal distance: the first stays
        flat_triangle(&current.tri[0], FRONT_CORNERS, near_depth);
        flat_triangle(&current.tri[1], BACK_CORNERS, near_depth);
        current_want.want_commit = 1;
        current_want.want_prim = current.tri[0].prim_id;
        break;
      case 3:  // terminate on the first commit
        flat_triangle(&current.tri[0], FRONT_CORNERS, far_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, near_depth);
        current.flags = RF_TERMINATE;
        current_want.want_commit = 1;
        current_want.want_terminate = 1;
        current_want.want_prim = current.tri[0].prim_id;
        break;
      case 4:  // non-opaque first stops the line
        flat_triangle(&current.tri[0], FRONT_CORNERS, far_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, near_depth);
        current.tri[0].geom_flags = 0;
        current_want.want_commit = 0;
        current_want.want_cand = 1;
        current_want.want_cand_index = 0;
        break;
      case 5:  // commit, then a closer non-opaque candidate
        flat_triangle(&current.tri[0], FRONT_CORNERS, far_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, near_depth);
        current.tri[1].geom_flags = 0;
        current_want.want_commit = 1;
        current_want.want_cand = 1;
        current_want.want_cand_index = 1;
        current_want.want_prim = current.tri[0].prim_id;
        break;
      case 6:  // non-opaque beyond t_best misses, the opaque one commits
        flat_triangle(&current.tri[0], FRONT_CORNERS, 8.0f);
        flat_triangle(&current.tri[1], FRONT_CORNERS, near_depth);
        current.tri[0].geom_flags = 0;
        current.t_best = 4.0f;
        current.has_hit = 1;
        current_want.want_commit = 1;
        current_want.want_cand = 0;
        current_want.want_prim = current.tri[1].prim_id;
        break;
      case 7:  // masked first triangle
        flat_triangle(&current.tri[0], FRONT_CORNERS, near_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, far_depth);
        current.tri[1].geom_flags = 0;
        current.tri_mask = 2;
        current_want.want_commit = 0;
        current_want.want_cand = 1;
        current_want.want_cand_index = 1;
        break;
      default:  // nothing live
        flat_triangle(&current.tri[0], FRONT_CORNERS, near_depth);
        flat_triangle(&current.tri[1], FRONT_CORNERS, far_depth);
        current.tri_mask = 0;
        current_want.want_commit = 0;
        current_want.want_cand = 0;
        break;
    }
    push_directed();
  }
}

// CLOSED MESHES
// Rays through an edge or a vertex must hit one of the triangles around it.

typedef struct {
  int vertex_count;
  float vertex[8][3];
  int tri_count;
  int tri[12][3];
} mesh;

static void add_face(mesh *m, int a, int b, int c) {
  m->tri[m->tri_count][0] = a;
  m->tri[m->tri_count][1] = b;
  m->tri[m->tri_count][2] = c;
  m->tri_count++;
}

// A cube with few significant bits can be aimed at exactly.
static void make_cube(mesh *m, int rotate, int exact) {
  static const int quads[6][4] = {{0, 1, 3, 2}, {4, 6, 7, 5}, {0, 4, 5, 1}, {2, 3, 7, 6}, {0, 2, 6, 4}, {1, 5, 7, 3}};
  double low[3], size[3], angle_a = rnd_unit() * 6.28, angle_b = rnd_unit() * 6.28;
  memset(m, 0, sizeof *m);
  for (int axis = 0; axis < 3; axis++) {
    low[axis] = rnd_signed() * ldexp(1.0, rnd_between(-3, 6));
    size[axis] = (0.25 + rnd_unit()) * ldexp(1.0, rnd_between(-2, 4));
    if (exact) {
      low[axis] = rnd_between(-16, 16) / 4.0;
      size[axis] = rnd_between(1, 16) / 4.0;
    }
  }
  m->vertex_count = 8;
  for (int corner = 0; corner < 8; corner++) {
    double p[3];
    for (int axis = 0; axis < 3; axis++) p[axis] = low[axis] + ((corner >> axis) & 1) * size[axis];
    if (rotate) {
      double x = p[0] * cos(angle_a) - p[1] * sin(angle_a);
      double y = p[0] * sin(angle_a) + p[1] * cos(angle_a);
      double z = y * sin(angle_b) + p[2] * cos(angle_b);
      y = y * cos(angle_b) - p[2] * sin(angle_b);
      p[0] = x;
      p[1] = y;
      p[2] = z;
    }
    for (int axis = 0; axis < 3; axis++) m->vertex[corner][axis] = (float)p[axis];
  }
  // the diagonal of each face alternates, so vertices see 3 to 6 triangles
  for (int face = 0; face < 6; face++) {
    const int *q = quads[face];
    if (rnd_below(2)) {
      add_face(m, q[0], q[1], q[2]);
      add_face(m, q[0], q[2], q[3]);
    } else {
      add_face(m, q[0], q[1], q[3]);
      add_face(m, q[1], q[2], q[3]);
    }
  }
}

static void make_tetrahedron(mesh *m) {
  static const double base[4][3] = {{1, 1, 1}, {1, -1, -1}, {-1, 1, -1}, {-1, -1, 1}};
  double scale = ldexp(1.0, rnd_between(-4, 8));
  memset(m, 0, sizeof *m);
  m->vertex_count = 4;
  for (int v = 0; v < 4; v++)
    for (int axis = 0; axis < 3; axis++)
      m->vertex[v][axis] = (float)(scale * (base[v][axis] + 0.3 * rnd_signed()) + 3.0 * rnd_signed());
  add_face(m, 0, 1, 2);
  add_face(m, 0, 3, 1);
  add_face(m, 0, 2, 3);
  add_face(m, 1, 3, 2);
}

// One group of lines holding the listed triangles, two per line.
static void push_group(const mesh *m, const int *tris, int count, const float origin[3], const float dir[3]) {
  for (int first = 0; first < count; first += 2) {
    clear_line();
    for (int axis = 0; axis < 3; axis++) current.origin[axis] = origin[axis];
    set_direction(&current, dir[0], dir[1], dir[2]);
    current.flags = chance(50) ? RF_FORCE_OPAQUE : 0;
    current.tri_mask = first + 1 < count ? 3 : 1;
    for (int slot = 0; slot < 2 && first + slot < count; slot++) {
      const int *corner = m->tri[tris[first + slot]];
      for (int i = 0; i < 3; i++)
        set_vertex(&current.tri[slot], i, m->vertex[corner[i]][0], m->vertex[corner[i]][1],
                   m->vertex[corner[i]][2]);
      current.tri[slot].prim_id = (uint32_t)tris[first + slot];
    }
    current_want.group = next_group;
    current_want.group_last = first + 2 >= count;
    push_directed();
  }
  next_group++;
}

// Ray from outside through the aim point towards an inner point, or from
// the inner point out through the aim point.
static void aim_ray(const mesh *m, const double aim[3], int exact, float origin[3], float dir[3]) {
  double inner[3] = {0, 0, 0};
  double reach = exact ? rnd_between(1, 4) : ldexp(1.0, rnd_between(-2, 5)) * (0.5 + rnd_unit());
  double dir_scale = ldexp(1.0, rnd_between(-20, 20));
  int outside = chance(60);
  double w[8], total = 0;
  for (int v = 0; v < m->vertex_count; v++) {
    w[v] = exact ? 1.0 : 0.2 + rnd_unit();
    total += w[v];
  }
  for (int v = 0; v < m->vertex_count; v++)
    for (int axis = 0; axis < 3; axis++) inner[axis] += w[v] / total * m->vertex[v][axis];
  for (int axis = 0; axis < 3; axis++) {
    double toward = aim[axis] - inner[axis];
    if (outside) {
      origin[axis] = (float)(aim[axis] + reach * toward);
      dir[axis] = (float)(-toward * dir_scale);
    } else {
      origin[axis] = (float)inner[axis];
      dir[axis] = (float)(toward * dir_scale);
    }
  }
}

static void directed_mesh(mesh *m, int rays, int exact) {
  int incident[12];
  float origin[3], dir[3];

  // edges
  for (int a = 0; a < m->vertex_count; a++) {
    for (int b = a + 1; b < m->vertex_count; b++) {
      int count = 0;
      for (int t = 0; t < m->tri_count; t++) {
        int has_a = 0, has_b = 0;
        for (int i = 0; i < 3; i++) {
          has_a |= m->tri[t][i] == a;
          has_b |= m->tri[t][i] == b;
        }
        if (has_a && has_b) incident[count++] = t;
      }
      if (count == 0) continue;
      for (int r = 0; r < rays; r++) {
        double s = r == 0 || exact ? rnd_between(1, 3) / 4.0 : 0.05 + 0.9 * rnd_unit();
        double aim[3];
        for (int axis = 0; axis < 3; axis++)
          aim[axis] = m->vertex[a][axis] + s * ((double)m->vertex[b][axis] - m->vertex[a][axis]);
        aim_ray(m, aim, exact, origin, dir);
        push_group(m, incident, count, origin, dir);
      }
    }
  }

  // vertices
  for (int v = 0; v < m->vertex_count; v++) {
    int count = 0;
    for (int t = 0; t < m->tri_count; t++)
      for (int i = 0; i < 3; i++)
        if (m->tri[t][i] == v) incident[count++] = t;
    for (int r = 0; r < rays; r++) {
      double aim[3] = {m->vertex[v][0], m->vertex[v][1], m->vertex[v][2]};
      aim_ray(m, aim, exact, origin, dir);
      push_group(m, incident, count, origin, dir);
    }
  }
}

static void directed_meshes(void) {
  mesh m;
  for (int copy = 0; copy < 3; copy++) {
    make_cube(&m, 0, 0);
    directed_mesh(&m, 24, 0);
    make_cube(&m, 0, 1);
    directed_mesh(&m, 24, 1);
    make_cube(&m, 1, 0);
    directed_mesh(&m, 24, 0);
    make_tetrahedron(&m);
    directed_mesh(&m, 24, 0);
  }
}

// RANDOM LINES

static float random_float_wide(void) {
  uint32_t bits = (uint32_t)rnd64();
  if ((bits & 0x7F800000u) == 0x7F800000u) bits &= 0xBFFFFFFFu;
  return float_of(bits);
}

static void random_ray(void) {
  float d[3];
  int mode = rnd_below(10);
  for (int axis = 0; axis < 3; axis++) {
    current.origin[axis] = (float)(rnd_signed() * ldexp(1.0, rnd_between(-4, 4)));
    d[axis] = (float)(rnd_signed() * ldexp(1.0, rnd_between(-2, 2)));
  }
  switch (mode) {
    case 6:  // wide exponents, subnormal directions included
      for (int axis = 0; axis < 3; axis++) {
        current.origin[axis] = (float)(rnd_signed() * ldexp(1.0, rnd_between(-60, 60)));
        d[axis] = (float)(rnd_signed() * ldexp(1.0, rnd_between(-148, 100)));
        if (chance(20)) d[axis] = 0.0f;
      }
      break;
    case 7:  // axis aligned
      for (int axis = 0; axis < 3; axis++)
        if (chance(60)) d[axis] = chance(50) ? 0.0f : -0.0f;
      break;
    case 8:  // equal magnitudes
      d[1] = chance(50) ? d[0] : -d[0];
      if (chance(50)) d[2] = chance(50) ? d[0] : -d[0];
      break;
    case 9:
      for (int axis = 0; axis < 3; axis++) {
        current.origin[axis] = 0.0f;
        d[axis] = (float)rnd_between(-3, 3);
      }
      break;
    default:
      break;
  }
  if (d[0] == 0.0f && d[1] == 0.0f && d[2] == 0.0f) d[rnd_below(3)] = 1.0f;
  set_direction(&current, d[0], d[1], d[2]);
}

// A triangle around the point at distance t on the ray, with chosen
// barycentric coordinates of the ray's point, often on an edge or a vertex.
static void random_triangle(triangle *tri) {
  double distance = ldexp(1.0 + rnd_unit(), rnd_between(-4, 8));
  double t = (chance(10) ? -distance : distance) / fabs(current.dir[current.kz]);
  double point[3], basis[2][3];
  double corner[3][2], bary[3], center[2];
  double size = distance * ldexp(1.0, rnd_between(-14, 3));
  int shape = rnd_below(12);

  for (int axis = 0; axis < 3; axis++) point[axis] = current.origin[axis] + t * current.dir[axis];
  for (int b = 0; b < 2; b++)
    for (int axis = 0; axis < 3; axis++) basis[b][axis] = rnd_signed();
  if (shape == 0) {
    // edge-on to the ray
    for (int axis = 0; axis < 3; axis++) basis[1][axis] = current.dir[axis] * (1.0 + 1e-7 * rnd_signed());
  }
  for (int i = 0; i < 3; i++)
    for (int c = 0; c < 2; c++) corner[i][c] = rnd_signed();
  if (shape == 1) {
    // nearly collinear corners
    double s = rnd_signed();
    for (int c = 0; c < 2; c++) corner[2][c] = corner[0][c] + s * (corner[1][c] - corner[0][c]) + 1e-7 * rnd_signed();
  }

  bary[0] = rnd_unit();
  bary[1] = rnd_unit();
  bary[2] = rnd_unit();
  switch (rnd_below(6)) {
    case 0:  // on an edge
      bary[rnd_below(3)] = 0.0;
      break;
    case 1:  // on a vertex
      bary[0] = bary[1] = bary[2] = 0.0;
      bary[rnd_below(3)] = 1.0;
      break;
    case 2:  // just inside or outside an edge
      bary[rnd_below(3)] = 1e-7 * rnd_signed();
      break;
    case 3:  // outside
      bary[rnd_below(3)] = -rnd_unit();
      break;
    default:
      break;
  }
  {
    double total = bary[0] + bary[1] + bary[2];
    if (total == 0.0) total = 1.0;
    center[0] = center[1] = 0.0;
    for (int i = 0; i < 3; i++)
      for (int c = 0; c < 2; c++) center[c] += bary[i] / total * corner[i][c];
  }
  for (int i = 0; i < 3; i++) {
    double p[3];
    for (int axis = 0; axis < 3; axis++)
      p[axis] = point[axis] +
                size * ((corner[i][0] - center[0]) * basis[0][axis] + (corner[i][1] - center[1]) * basis[1][axis]);
    set_vertex(tri, i, (float)p[0], (float)p[1], (float)p[2]);
  }
  if (shape == 2) tri->vertex[2][rnd_below(3)] = tri->vertex[0][rnd_below(3)];
  if (shape == 3) {
    // two vertices one ulp apart
    for (int axis = 0; axis < 3; axis++) tri->vertex[1][axis] = nextafterf(tri->vertex[0][axis], INFINITY);
  }
  if (shape == 4 && chance(30)) {
    float special[4] = {float_of(QNAN_BITS), float_of(POS_INF_BITS), float_of(POS_INF_BITS | 0x80000000u),
                        float_of(0xFF812345u)};
    tri->vertex[rnd_below(3)][rnd_below(3)] = special[rnd_below(4)];
  }
  if (shape == 5) {
    for (int i = 0; i < 3; i++)
      for (int axis = 0; axis < 3; axis++) tri->vertex[i][axis] = random_float_wide();
  }
  if (shape == 6) {
    // tiny or huge scale around the origin
    int exponent = chance(50) ? rnd_between(-149, -120) : rnd_between(100, 127);
    for (int i = 0; i < 3; i++)
      for (int axis = 0; axis < 3; axis++) tri->vertex[i][axis] = (float)(rnd_signed() * ldexp(1.0, exponent));
  }
  tri->geom_flags = (uint32_t)rnd64();
  for (int w = 0; w < 3; w++) tri->reserved[w] = (uint32_t)rnd64();
}

static uint32_t random_flags(void) {
  uint32_t flags;
  do {
    flags = (uint32_t)rnd_below(0x80) | (chance(20) ? RF_SKIP_PROCEDURAL : 0);
  } while (((flags & RF_FORCE_OPAQUE) != 0) + ((flags & RF_FORCE_NON_OPAQUE) != 0) +
                   ((flags & RF_CULL_OPAQUE) != 0) + ((flags & RF_CULL_NON_OPAQUE) != 0) >
               1 ||
           ((flags & RF_CULL_BACK) && (flags & RF_CULL_FRONT)));
  return flags;
}

static void random_line(void) {
  clear_line();
  random_ray();
  random_triangle(&current.tri[0]);
  if (chance(30)) {
    // second triangle shares the first one's edge v1 v2
    triangle *first = &current.tri[0], *second = &current.tri[1];
    random_triangle(second);
    for (int axis = 0; axis < 3; axis++) {
      float mirror = (float)(first->vertex[1][axis] + first->vertex[2][axis] - (double)first->vertex[0][axis]);
      second->vertex[0][axis] = chance(80) ? mirror : second->vertex[0][axis];
      second->vertex[1][axis] = first->vertex[2][axis];
      second->vertex[2][axis] = first->vertex[1][axis];
    }
  } else {
    random_triangle(&current.tri[1]);
  }
  current.tri[1].prim_id = (uint32_t)rnd64();
  current.tri[0].prim_id = (uint32_t)rnd64();
  current.tri_mask = chance(80) ? 3 : (uint32_t)rnd_below(4);
  current.flags = chance(40) ? 0 : random_flags();
  current.inst_flags = chance(50) ? 0 : (uint32_t)rnd_below(256);
  current.ray_mask = (uint32_t)rnd_below(256);

  if (chance(20)) current.tmin = (float)(rnd_unit() * ldexp(1.0, rnd_between(-6, 6)));
  if (chance(5)) current.tmin = -0.0f;
  if (chance(40)) {
    current.t_best = (float)(rnd_unit() * ldexp(1.0, rnd_between(-4, 10)));
    current.has_hit = chance(50);
  }
  if (chance(25)) {
    // bounds at a triangle's own distance
    float t_hit = test_triangle(&current, &current.tri[rnd_below(2)]).t;
    if (isfinite(t_hit) && t_hit >= 0.0f) {
      switch (rnd_below(5)) {
        case 0:
          current.tmin = t_hit;
          break;
        case 1:
          current.tmin = nextafterf(t_hit, INFINITY);
          break;
        case 2:
          current.t_best = t_hit;
          break;
        case 3:
          current.t_best = nextafterf(t_hit, 0.0f);
          break;
        default:
          current.t_best = nextafterf(t_hit, INFINITY);
          break;
      }
      current.has_hit = chance(50);
      if (!(current.tmin <= current.t_best)) current.tmin = 0.0f;
    }
  }
}

// DPI

// Guards the field numbers against a testbench built for another layout
int tri_layout(void) { return IN_COUNT * 1000 + REF_COUNT; }

void tri_init(uint64_t seed) {
  rng_state = seed;
  directed_count = 0;
  next_group = 0;
  directed_tiny_direction();
  directed_degenerate();
  directed_zero_edges();
  directed_specials();
  directed_flags();
  directed_bounds();
  directed_order();
  directed_meshes();
}

int tri_directed_total(void) { return directed_count; }

void tri_load_directed(int index) {
  current = directed[index].in;
  current_want = directed[index].want;
  resolve_line(&current, &current_out);
}

void tri_load_random(void) {
  random_line();
  want_none();
  resolve_line(&current, &current_out);
}

uint64_t tri_in_field(int id) {
  const line_in *line = &current;
  if (id >= IN_TRI && id < IN_COUNT) {
    const triangle *tri = &line->tri[(id - IN_TRI) / IN_TRI_WORDS];
    int word = (id - IN_TRI) % IN_TRI_WORDS;
    if (word < 9) return bits_of(tri->vertex[word / 3][word % 3]);
    if (word == 9) return tri->prim_id;
    if (word == 10) return tri->geom_flags;
    return tri->reserved[word - 11];
  }
  if (id >= IN_ORIGIN && id < IN_ORIGIN + 3) return bits_of(line->origin[id - IN_ORIGIN]);
  if (id >= IN_DIR && id < IN_DIR + 3) return bits_of(line->dir[id - IN_DIR]);
  if (id >= IN_RCP && id < IN_RCP + 3) return line->rcp[id - IN_RCP];
  switch (id) {
    case IN_SLOT:
      return line->slot;
    case IN_TRI_MASK:
      return line->tri_mask;
    case IN_KX:
      return (uint64_t)line->kx;
    case IN_KY:
      return (uint64_t)line->ky;
    case IN_KZ:
      return (uint64_t)line->kz;
    case IN_SHEAR_X:
      return bits_of(line->shear_x);
    case IN_SHEAR_Y:
      return bits_of(line->shear_y);
    case IN_SHEAR_Z:
      return line->shear_z;
    case IN_TMIN:
      return bits_of(line->tmin);
    case IN_FLAGS:
      return line->flags;
    case IN_RAY_MASK:
      return line->ray_mask;
    case IN_INST_FLAGS:
      return line->inst_flags;
    case IN_T_BEST:
      return bits_of(line->t_best);
    case IN_HAS_HIT:
      return (uint64_t)line->has_hit;
    default:
      fprintf(stderr, "tri_ref: no input field %d\n", id);
      exit(1);
  }
}

static int64_t hit_field(const hit_fields *hit, int word) {
  switch (word) {
    case 0:
      return bits_of(hit->t);
    case 1:
      return bits_of(hit->u);
    case 2:
      return bits_of(hit->v);
    case 3:
      return hit->prim_id;
    default:
      return hit->front;
  }
}

int64_t tri_ref_field(int id) {
  if (id >= REF_COMMIT_HIT && id < REF_COMMIT_HIT + 5) return hit_field(&current_out.commit_hit, id - REF_COMMIT_HIT);
  if (id >= REF_CAND_HIT && id < REF_CAND_HIT + 5) return hit_field(&current_out.cand_hit, id - REF_CAND_HIT);
  switch (id) {
    case REF_COMMIT:
      return current_out.commit;
    case REF_TERMINATE:
      return current_out.terminate;
    case REF_CAND:
      return current_out.cand;
    case REF_CAND_INDEX:
      return current_out.cand_index;
    case REF_GROUP:
      return current_want.group;
    case REF_GROUP_LAST:
      return current_want.group_last;
    case REF_WANT_COMMIT:
      return current_want.want_commit;
    case REF_WANT_TERMINATE:
      return current_want.want_terminate;
    case REF_WANT_CAND:
      return current_want.want_cand;
    case REF_WANT_CAND_INDEX:
      return current_want.want_cand_index;
    case REF_WANT_PRIM:
      return current_want.want_prim;
    case REF_WANT_T:
      return current_want.want_t;
    default:
      fprintf(stderr, "tri_ref: no reference field %d\n", id);
      exit(1);
  }
}

void tri_report(void) {
  printf("tri_ref: %lld hits, %lld commits, %lld candidates, %lld terminations, %lld culled\n", count_hits,
         count_commits, count_cands, count_terminates, count_culled);
  printf("tri_ref: %lld FP32 zero edges, %lld of them nonzero in double\n", count_zero_edges, count_recomputed);
}

#ifdef __cplusplus
}
#endif
