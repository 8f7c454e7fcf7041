#include "xrt_scene.h"

#include <float.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* CASE FILE */

int xrt_cfg_load(xrt_cfg_t *cfg, const char *path)
{
  memset(cfg, 0, sizeof *cfg);
  FILE *file = fopen(path, "r");
  if (!file)
    return -1;
  char line[256];
  int line_number = 0, errors = 0;
  while (fgets(line, sizeof line, file)) {
    line_number++;
    char *hash = strchr(line, '#');
    if (hash)
      *hash = 0;
    char *start = line;
    while (*start == ' ' || *start == '\t')
      start++;
    size_t length = strlen(start);
    while (length && (start[length - 1] == '\n' || start[length - 1] == '\r' ||
                      start[length - 1] == ' ' || start[length - 1] == '\t'))
      start[--length] = 0;
    if (!length)
      continue;
    char *equals = strchr(start, '=');
    if (!equals || cfg->count == XRT_CFG_MAX) {
      fprintf(stderr, "%s:%d: cannot parse '%s'\n", path, line_number, start);
      errors++;
      continue;
    }
    *equals = 0;
    char *key_end = equals;
    while (key_end > start && (key_end[-1] == ' ' || key_end[-1] == '\t'))
      *--key_end = 0;
    char *value = equals + 1;
    while (*value == ' ' || *value == '\t')
      value++;
    snprintf(cfg->key[cfg->count], sizeof cfg->key[0], "%s", start);
    snprintf(cfg->value[cfg->count], sizeof cfg->value[0], "%s", value);
    cfg->count++;
  }
  fclose(file);
  return errors ? -1 : 0;
}

const char *xrt_cfg_str(const xrt_cfg_t *cfg, const char *key, const char *fallback)
{
  for (int i = cfg->count - 1; i >= 0; i--)
    if (!strcmp(cfg->key[i], key))
      return cfg->value[i];
  return fallback;
}

double xrt_cfg_num(const xrt_cfg_t *cfg, const char *key, double fallback)
{
  const char *text = xrt_cfg_str(cfg, key, NULL);
  if (!text)
    return fallback;
  char *end;
  double value = (text[0] == '0' && (text[1] == 'x' || text[1] == 'X'))
                     ? (double)strtoull(text, &end, 16)
                     : strtod(text, &end);
  if (*end) {
    fprintf(stderr, "case file: bad number '%s' for %s\n", text, key);
    exit(2);
  }
  return value;
}

/* RANDOM */

uint32_t xrt_rand(uint64_t *state)
{
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return (uint32_t)((x * 0x2545F4914F6CDD1Dull) >> 32);
}

double xrt_unit(uint64_t *state) { return xrt_rand(state) / 4294967296.0; }

static double uniform(uint64_t *state, double lo, double hi)
{
  return lo + (hi - lo) * xrt_unit(state);
}

static int chance(uint64_t *state, double p) { return xrt_unit(state) < p; }

/* IMAGE */

typedef struct {
  xrt_scene_t *scene;
  uint64_t *rng;
  const xrt_cfg_t *cfg;
  uint64_t capacity;
  uint64_t used_lines;
  uint32_t *node_lines;  /* internal nodes, for corruptions and error lines */
  int *node_depth;
  int num_nodes, cap_nodes;
  double pad;
  int leaf_max;
  int branch;  /* children a node, 0 for a random 2 to 4 */
  int procedural_next;
  uint8_t *node_wide;      /* per entry of node_lines */
  uint64_t format_rng;     /* own stream, so a format leaves the scene's draws alone */
  double wide_mix;         /* chance of a wide node in a mixed tree */
  uint8_t *absorbed;       /* per line: an FP32 node folded into a wide parent */
  uint64_t absorbed_size;

  /* oriented wide nodes, drawn from their own stream */
  uint64_t orient_rng;
  double orient;            /* chance of an oriented node in the structure being converted */
  double orient_flag_clear; /* chance of a rotation written with the flag clear */
  int orient_kind;
  int orient_area;          /* orient only where the children's area shrinks */
  int world_space;          /* the structure being converted is in world space */
  struct leaf_box *leaf_boxes;  /* boxes of single-item leaves by reference */
  int num_leaf_boxes, cap_leaf_boxes;
  int cap_planes;
  uint64_t oriented_size;
} builder_t;

struct leaf_box {
  uint32_t ref;
  float lo[3], hi[3];
};

static uint32_t alloc_lines(builder_t *b, int count)
{
  uint64_t need = (b->used_lines + count) * 128;
  if (need > b->capacity) {
    uint64_t grown = b->capacity ? b->capacity * 2 : 1 << 20;
    while (grown < need)
      grown *= 2;
    b->scene->image = realloc(b->scene->image, grown);
    memset(b->scene->image + b->capacity, 0, grown - b->capacity);
    b->capacity = grown;
  }
  uint32_t line = (uint32_t)b->used_lines;
  b->used_lines += count;
  return line;
}

static uint8_t *line_ptr(builder_t *b, uint32_t line) { return b->scene->image + (uint64_t)line * 128; }

static void wr32(uint8_t *p, uint32_t value)
{
  p[0] = value;
  p[1] = value >> 8;
  p[2] = value >> 16;
  p[3] = value >> 24;
}

static void wrf(uint8_t *p, float value) { wr32(p, xrt_bits(value)); }

static void fill_random(builder_t *b, uint8_t *p, int count)
{
  for (int i = 0; i < count; i++)
    p[i] = xrt_rand(b->rng);
}

/* PRIMITIVES */

enum { ITEM_TRI, ITEM_PROC, ITEM_INST, ITEM_REF };

typedef struct {
  int kind;
  float v[3][3];
  uint32_t prim_id;
  uint32_t geom;
  float lo[3], hi[3];
  float centroid[3];
  uint32_t ref;  /* procedural, instance and prebuilt references */
} item_t;

static void item_bounds_from_tri(item_t *item)
{
  for (int a = 0; a < 3; a++) {
    item->lo[a] = fminf(fminf(item->v[0][a], item->v[1][a]), item->v[2][a]);
    item->hi[a] = fmaxf(fmaxf(item->v[0][a], item->v[1][a]), item->v[2][a]);
  }
}

static void item_centroid(item_t *item)
{
  for (int a = 0; a < 3; a++)
    item->centroid[a] = 0.5f * (item->lo[a] + item->hi[a]);
}

static void pad_box(const builder_t *b, float lo[3], float hi[3])
{
  if (b->pad <= 0)
    return;
  for (int a = 0; a < 3; a++) {
    double magnitude = fmax(fabs(lo[a]), fabs(hi[a])) + (hi[a] - lo[a]);
    double margin = magnitude * b->pad + 1e-30;
    lo[a] = nextafterf((float)(lo[a] - margin), -INFINITY);
    hi[a] = nextafterf((float)(hi[a] + margin), INFINITY);
  }
}

/* BVH BUILD */

static int axis_of(const item_t *items, int count)
{
  float lo[3] = {INFINITY, INFINITY, INFINITY}, hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  for (int i = 0; i < count; i++)
    for (int a = 0; a < 3; a++) {
      lo[a] = fminf(lo[a], items[i].centroid[a]);
      hi[a] = fmaxf(hi[a], items[i].centroid[a]);
    }
  int axis = 0;
  for (int a = 1; a < 3; a++)
    if (hi[a] - lo[a] > hi[axis] - lo[axis])
      axis = a;
  return axis;
}

static int sort_axis;
static int by_centroid(const void *x, const void *y)
{
  float a = ((const item_t *)x)->centroid[sort_axis], c = ((const item_t *)y)->centroid[sort_axis];
  return (a > c) - (a < c);
}

static void write_tri(builder_t *b, uint8_t *slot, const item_t *item)
{
  for (int k = 0; k < 3; k++)
    for (int a = 0; a < 3; a++)
      wrf(&slot[12 * k + 4 * a], item->v[k][a]);
  wr32(&slot[36], item->prim_id);
  wr32(&slot[40], item->geom | (xrt_rand(b->rng) & 0xFFFFFFFEu));
  fill_random(b, &slot[44], 20);
}

static void note_node(builder_t *b, uint32_t line, int depth)
{
  if (b->num_nodes == b->cap_nodes) {
    b->cap_nodes = b->cap_nodes ? 2 * b->cap_nodes : 256;
    b->node_lines = realloc(b->node_lines, b->cap_nodes * sizeof *b->node_lines);
    b->node_depth = realloc(b->node_depth, b->cap_nodes * sizeof *b->node_depth);
    b->node_wide = realloc(b->node_wide, b->cap_nodes * sizeof *b->node_wide);
  }
  b->node_wide[b->num_nodes] = 0;
  b->node_lines[b->num_nodes] = line;
  b->node_depth[b->num_nodes] = depth;
  b->num_nodes++;
}

/* Instances, procedurals and shared lines are bounded by their leaf box when
   an oriented node is placed over them. */
static void note_leaf_box(builder_t *b, uint32_t ref, const float lo[3], const float hi[3])
{
  if (b->num_leaf_boxes == b->cap_leaf_boxes) {
    b->cap_leaf_boxes = b->cap_leaf_boxes ? 2 * b->cap_leaf_boxes : 256;
    b->leaf_boxes = realloc(b->leaf_boxes, b->cap_leaf_boxes * sizeof *b->leaf_boxes);
  }
  struct leaf_box *box = &b->leaf_boxes[b->num_leaf_boxes++];
  box->ref = ref;
  memcpy(box->lo, lo, sizeof box->lo);
  memcpy(box->hi, hi, sizeof box->hi);
}

static uint32_t build(builder_t *b, item_t *items, int count, int depth, float lo[3], float hi[3])
{
  int all_tris = 1;
  for (int i = 0; i < count; i++)
    if (items[i].kind != ITEM_TRI)
      all_tris = 0;

  int leaf_size = 1 + (int)(xrt_rand(b->rng) % b->leaf_max);
  if (count == 1 && !all_tris) {
    for (int a = 0; a < 3; a++) {
      lo[a] = items[0].lo[a];
      hi[a] = items[0].hi[a];
    }
    pad_box(b, lo, hi);
    note_leaf_box(b, items[0].ref, lo, hi);
    return items[0].ref;
  }
  if (all_tris && count <= leaf_size) {
    int lines = (count + 1) / 2;
    uint32_t first = alloc_lines(b, lines);
    for (int a = 0; a < 3; a++) {
      lo[a] = INFINITY;
      hi[a] = -INFINITY;
    }
    for (int i = 0; i < 2 * lines; i++) {
      uint8_t *slot = line_ptr(b, first + i / 2) + 64 * (i % 2);
      if (i < count) {
        write_tri(b, slot, &items[i]);
        for (int a = 0; a < 3; a++) {
          lo[a] = fminf(lo[a], items[i].lo[a]);
          hi[a] = fmaxf(hi[a], items[i].hi[a]);
        }
      } else {
        fill_random(b, slot, 64);
      }
    }
    pad_box(b, lo, hi);
    b->scene->num_triangles += count;
    return (1u << 30) | ((uint32_t)(count - 1) << 28) | first;
  }

  uint32_t line = alloc_lines(b, 1);
  note_node(b, line, depth);
  int branch = b->branch;
  int groups = count <= 4 ? count : branch ? branch : 2 + (int)(xrt_rand(b->rng) % 3);
  sort_axis = axis_of(items, count);
  qsort(items, count, sizeof *items, by_centroid);

  int slot_of[4] = {0, 1, 2, 3};
  for (int i = 3; i > 0; i--) {
    int j = xrt_rand(b->rng) % (i + 1);
    int t = slot_of[i]; slot_of[i] = slot_of[j]; slot_of[j] = t;
  }
  float child_lo[4][3], child_hi[4][3];
  uint32_t child_ref[4];
  for (int s = 0; s < 4; s++) {
    for (int a = 0; a < 3; a++) {
      child_lo[s][a] = INFINITY;
      child_hi[s][a] = -INFINITY;
    }
    child_ref[s] = xrt_rand(b->rng);
  }
  int start = 0;
  for (int g = 0; g < groups; g++) {
    int end = (int)((long)count * (g + 1) / groups);
    int s = slot_of[g];
    child_ref[s] = build(b, items + start, end - start, depth + 1, child_lo[s], child_hi[s]);
    start = end;
  }

  uint8_t *node = line_ptr(b, line);
  for (int s = 0; s < 4; s++) {
    for (int a = 0; a < 3; a++) {
      wrf(&node[16 * a + 4 * s], child_lo[s][a]);
      wrf(&node[48 + 16 * a + 4 * s], child_hi[s][a]);
    }
    wr32(&node[96 + 4 * s], child_ref[s]);
  }
  fill_random(b, &node[112], 16);

  for (int a = 0; a < 3; a++) {
    lo[a] = INFINITY;
    hi[a] = -INFINITY;
    for (int s = 0; s < 4; s++) {
      lo[a] = fminf(lo[a], child_lo[s][a]);
      hi[a] = fmaxf(hi[a], child_hi[s][a]);
    }
  }
  return line;
}

/* WIDE NODES */

enum { FORMAT_FP32, FORMAT_WIDE, FORMAT_MIXED };

static int parse_format(const char *text)
{
  if (!strcmp(text, "fp32"))
    return FORMAT_FP32;
  if (!strcmp(text, "wide"))
    return FORMAT_WIDE;
  if (!strcmp(text, "mixed"))
    return FORMAT_MIXED;
  fprintf(stderr, "case file: unknown node format '%s'\n", text);
  exit(2);
}

/* Format of BLAS index from a comma-separated list, used round robin */
static int blas_format(const xrt_cfg_t *cfg, int index)
{
  const char *text = xrt_cfg_str(cfg, "blas_format", "fp32");
  int count = 1;
  for (const char *p = text; *p; p++)
    count += *p == ',';
  int pick = index % count;
  const char *start = text;
  while (pick--)
    start = strchr(start, ',') + 1;
  char word[16];
  size_t length = strcspn(start, ",");
  if (length >= sizeof word)
    length = sizeof word - 1;
  memcpy(word, start, length);
  word[length] = 0;
  return parse_format(word);
}

typedef struct {
  uint32_t ref;
  float lo[3], hi[3];
} lane_t;

typedef __float128 binary128_t;

/* origin + q x 2^e compared with x, exactly. The sum is checked to be exact
   in binary128, which holds for every box the generator quantizes. */
static int plane_cmp(float origin, int e, int q, float x)
{
  binary128_t a = origin, term = ldexp(q, e);
  binary128_t sum = a + term;
  int a_bigger = (a < 0 ? -a : a) >= term;
  binary128_t big = a_bigger ? a : term, small = a_bigger ? term : a;
  if (small - (sum - big) != 0) {
    fprintf(stderr, "scene: plane origin %a + %d x 2^%d is not exact in binary128\n", origin, q, e);
    abort();
  }
  return (sum > (binary128_t)x) - (sum < (binary128_t)x);
}

static void quantize_axis(const lane_t *lanes, uint8_t valid, int a, xrt_wide_t *node)
{
  float lo = INFINITY, hi = -INFINITY;
  int open = 0;
  for (int i = 0; i < 8; i++)
    if (valid & (1u << i)) {
      lo = fminf(lo, lanes[i].lo[a]);
      hi = fmaxf(hi, lanes[i].hi[a]);
      open |= isinf(lanes[i].lo[a]) || isinf(lanes[i].hi[a]);
    }
  /* An unbounded child gets the widest finite box of the format, from
     -FLT_MAX in 255 steps of 2^127, which holds every FP32 point. Its
     siblings share that grid. */
  if (open) {
    node->origin[a] = -FLT_MAX;
    node->exp[a] = 127;
    for (int i = 0; i < 8; i++) {
      if (!(valid & (1u << i)))
        continue;
      int qlo = 0, qhi = 255;
      float child_lo = lanes[i].lo[a], child_hi = lanes[i].hi[a];
      while (isfinite(child_lo) && qlo < 255 && plane_cmp(-FLT_MAX, 127, qlo + 1, child_lo) <= 0)
        qlo++;
      while (isfinite(child_hi) && qhi > 0 && plane_cmp(-FLT_MAX, 127, qhi - 1, child_hi) >= 0)
        qhi--;
      node->q[a][i] = (uint8_t)qlo;
      node->q[3 + a][i] = (uint8_t)qhi;
    }
    return;
  }
  if (!isfinite(lo) || !isfinite(hi) || lo > hi) {
    fprintf(stderr, "scene: wide node over a box that is not finite\n");
    abort();
  }

  /* smallest exponent whose 255 steps reach the node box maximum, and -128
     on a flat axis, where every plane is the origin */
  node->origin[a] = lo;
  node->exp[a] = -128;
  if (lo == hi) {
    for (int i = 0; i < 8; i++)
      if (valid & (1u << i))
        node->q[a][i] = node->q[3 + a][i] = 0;
    return;
  }
  int e = (int)ceil(log2(((double)hi - (double)lo) / 255.0));
  if (e < -128)
    e = -128;
  while (e < 127 && plane_cmp(lo, e, 255, hi) < 0)
    e++;
  while (e > -128 && plane_cmp(lo, e - 1, 255, hi) >= 0)
    e--;
  if (plane_cmp(lo, e, 255, hi) < 0) {
    fprintf(stderr, "scene: no exponent spans the node box\n");
    abort();
  }
  node->exp[a] = (int8_t)e;

  for (int i = 0; i < 8; i++) {
    if (!(valid & (1u << i)))
      continue;
    double step = ldexp(1.0, e);
    double guess_lo = floor(((double)lanes[i].lo[a] - lo) / step);
    double guess_hi = ceil(((double)lanes[i].hi[a] - lo) / step);
    int qlo = guess_lo < 0 ? 0 : guess_lo > 255 ? 255 : (int)guess_lo;
    int qhi = guess_hi < 0 ? 0 : guess_hi > 255 ? 255 : (int)guess_hi;
    while (qlo > 0 && plane_cmp(lo, e, qlo, lanes[i].lo[a]) > 0)
      qlo--;
    while (qlo < 255 && plane_cmp(lo, e, qlo + 1, lanes[i].lo[a]) <= 0)
      qlo++;
    while (qhi < 255 && plane_cmp(lo, e, qhi, lanes[i].hi[a]) < 0)
      qhi++;
    while (qhi > 0 && plane_cmp(lo, e, qhi - 1, lanes[i].hi[a]) >= 0)
      qhi--;
    if (plane_cmp(lo, e, qlo, lanes[i].lo[a]) > 0 || plane_cmp(lo, e, qhi, lanes[i].hi[a]) < 0) {
      fprintf(stderr, "scene: quantized child box does not contain its FP32 box\n");
      abort();
    }
    node->q[a][i] = (uint8_t)qlo;
    node->q[3 + a][i] = (uint8_t)qhi;
  }
}

/* Writes a wide node over the valid lanes. Unused lanes get random planes and
   references, which the walk never reads. The lanes of an oriented node are
   boxes in the frame of rot. */
static void write_wide_rot(builder_t *b, uint32_t line, const lane_t lanes[8], uint8_t valid,
                           const int16_t *rot, int oriented)
{
  xrt_wide_t node;
  memset(&node, 0, sizeof node);
  node.valid = valid;
  for (int i = 0; i < 8; i++) {
    node.ref[i] = (valid & (1u << i)) ? lanes[i].ref : xrt_rand(&b->format_rng);
    for (int p = 0; p < 6; p++)
      node.q[p][i] = (uint8_t)xrt_rand(&b->format_rng);
  }
  if (valid) {
    for (int a = 0; a < 3; a++)
      quantize_axis(lanes, valid, a, &node);
  } else {
    for (int a = 0; a < 3; a++) {
      node.origin[a] = 0.0f;
      node.exp[a] = 0;
    }
  }
  uint8_t *data = line_ptr(b, line);
  xrt_wide_write(&node, data);
  for (int i = 96; i < 128; i++)
    data[i] = (uint8_t)xrt_rand(&b->format_rng);

  /* Bit 0 of byte 114 marks an oriented node, so the random reserved bytes
     keep it clear unless the node is oriented. The rest of byte 114 and
     bytes 115-127 stay random. */
  data[114] &= (uint8_t)~XRT_WIDE_ORIENTED;
  if (rot) {
    memcpy(node.rot, rot, sizeof node.rot);
    node.flags = (uint8_t)(data[114] | (oriented ? XRT_WIDE_ORIENTED : 0));
    xrt_wide_write(&node, data);
  }

  /* the model's planes must contain each FP32 box too */
  for (int i = 0; i < 8; i++)
    for (int a = 0; valid & (1u << i) && a < 3; a++) {
      double plane_lo = xrt_xf_to_double(xrt_dequant(node.origin[a], node.exp[a], node.q[a][i], 0));
      double plane_hi = xrt_xf_to_double(xrt_dequant(node.origin[a], node.exp[a], node.q[3 + a][i], 1));
      int open = isinf(lanes[i].lo[a]) || isinf(lanes[i].hi[a]);
      if (!open && !(plane_lo <= lanes[i].lo[a] && plane_hi >= lanes[i].hi[a])) {
        fprintf(stderr, "scene: dequantized child box does not contain its FP32 box\n");
        abort();
      }
    }
}

static void write_wide(builder_t *b, uint32_t line, const lane_t lanes[8], uint8_t valid)
{
  write_wide_rot(b, line, lanes, valid, NULL, 0);
}

static int fp32_slot_empty(const uint8_t *node, int s)
{
  for (int a = 0; a < 3; a++) {
    uint32_t lo_bits, hi_bits;
    memcpy(&lo_bits, &node[16 * a + 4 * s], 4);
    memcpy(&hi_bits, &node[48 + 16 * a + 4 * s], 4);
    if (!(lo_bits == 0x7F800000u && hi_bits == 0xFF800000u))
      return 0;
  }
  return 1;
}

static int fp32_children(builder_t *b, uint32_t line, lane_t out[4])
{
  const uint8_t *node = line_ptr(b, line);
  int count = 0;
  for (int s = 0; s < 4; s++) {
    if (fp32_slot_empty(node, s))
      continue;
    lane_t *lane = &out[count++];
    for (int a = 0; a < 3; a++) {
      uint32_t lo_bits, hi_bits;
      memcpy(&lo_bits, &node[16 * a + 4 * s], 4);
      memcpy(&hi_bits, &node[48 + 16 * a + 4 * s], 4);
      lane->lo[a] = xrt_f32(lo_bits);
      lane->hi[a] = xrt_f32(hi_bits);
    }
    memcpy(&lane->ref, &node[96 + 4 * s], 4);
  }
  return count;
}

static void mark_absorbed(builder_t *b, uint32_t line)
{
  if (line >= b->absorbed_size) {
    uint64_t size = b->used_lines;
    b->absorbed = realloc(b->absorbed, size);
    memset(b->absorbed + b->absorbed_size, 0, size - b->absorbed_size);
    b->absorbed_size = size;
  }
  b->absorbed[line] = 1;
}

typedef struct {
  lane_t lanes[8];
  int count;
  uint32_t opened[16];  /* FP32 nodes folded into these lanes */
  int num_opened;
} plan_t;

/* Lanes of an FP32 node opened into a wide node. Every child node is opened
   too, and while the lanes exceed eight the child with the most lanes is
   closed again, so that it becomes a wide node of its own. Packing from the
   bottom this way fills the wide nodes next to the leaves, which hold most
   of the tree. */
static void plan_node(builder_t *b, uint32_t line, plan_t *plan)
{
  lane_t children[4];
  plan_t sub[4];
  int open[4], total = 0;
  int count = fp32_children(b, line, children);
  for (int k = 0; k < count; k++) {
    open[k] = (children[k].ref >> 30) == XRT_REF_NODE;
    if (open[k]) {
      plan_node(b, children[k].ref & XRT_NODE_LINE, &sub[k]);
      total += sub[k].count;
    } else {
      total++;
    }
  }
  while (total > 8) {
    int most = -1;
    for (int k = 0; k < count; k++)
      if (open[k] && (most < 0 || sub[k].count > sub[most].count))
        most = k;
    open[most] = 0;
    total -= sub[most].count - 1;
  }

  plan->count = 0;
  plan->num_opened = 0;
  for (int k = 0; k < count; k++) {
    if (!open[k]) {
      plan->lanes[plan->count++] = children[k];
      continue;
    }
    if (plan->num_opened + sub[k].num_opened + 1 > 16) {
      fprintf(stderr, "scene: too many nodes folded into one wide node\n");
      abort();
    }
    for (int i = 0; i < sub[k].count; i++)
      plan->lanes[plan->count++] = sub[k].lanes[i];
    for (int i = 0; i < sub[k].num_opened; i++)
      plan->opened[plan->num_opened++] = sub[k].opened[i];
    plan->opened[plan->num_opened++] = children[k].ref & XRT_NODE_LINE;
  }
}

/* ORIENTED NODES */

enum {
  ORIENT_PCA, ORIENT_RANDOM, ORIENT_SKEW, ORIENT_SINGULAR, ORIENT_ZERO, ORIENT_IDENTITY,
  ORIENT_EXTREME, ORIENT_SWAP, ORIENT_MIXED
};

static int parse_orient_kind(const char *text)
{
  static const char *names[] = {"pca",      "random", "skew", "singular", "zero",
                                "identity", "extreme", "swap", "mixed"};
  for (int k = 0; k <= ORIENT_MIXED; k++)
    if (!strcmp(text, names[k]))
      return k;
  fprintf(stderr, "case file: unknown orientation '%s'\n", text);
  exit(2);
}

static void random_rotation(uint64_t *rng, double r[3][3]);

typedef struct {
  double (*p)[3];
  int count, cap;
  int unbounded;
} points_t;

static void add_point(points_t *points, double x, double y, double z)
{
  if (points->count == points->cap) {
    points->cap = points->cap ? 2 * points->cap : 64;
    points->p = realloc(points->p, points->cap * sizeof *points->p);
  }
  points->p[points->count][0] = x;
  points->p[points->count][1] = y;
  points->p[points->count][2] = z;
  points->count++;
}

static void add_corners(points_t *points, const float lo[3], const float hi[3])
{
  for (int a = 0; a < 3; a++)
    if (!isfinite(lo[a]) || !isfinite(hi[a]) || lo[a] > hi[a]) {
      points->unbounded = 1;
      return;
    }
  for (int corner = 0; corner < 8; corner++)
    add_point(points, (corner & 1) ? hi[0] : lo[0], (corner & 2) ? hi[1] : lo[1],
              (corner & 4) ? hi[2] : lo[2]);
}

static float rdf(const uint8_t *p)
{
  return xrt_f32(p[0] | p[1] << 8 | p[2] << 16 | (uint32_t)p[3] << 24);
}

/* Triangle vertices under a reference, or the leaf boxes of instances and
   procedurals. The walk stops at an instance, so a TLAS node is bounded
   by its instances' world boxes. */
static void gather(builder_t *b, uint32_t ref, points_t *points, int depth)
{
  int type = ref >> 30;
  if (depth > 64) {
    points->unbounded = 1;
    return;
  }
  if (type == XRT_REF_NODE) {
    uint32_t line = ref & XRT_NODE_LINE;
    if (line == 0 || line >= b->used_lines) {
      points->unbounded = 1;
      return;
    }
    const uint8_t *data = line_ptr(b, line);
    if (ref & XRT_NODE_WIDE) {
      xrt_wide_t node;
      xrt_wide_read(&node, data);
      for (int i = 0; i < 8; i++)
        if (node.valid & (1u << i))
          gather(b, node.ref[i], points, depth + 1);
    } else {
      for (int s = 0; s < 4; s++)
        if (!fp32_slot_empty(data, s)) {
          uint32_t child;
          memcpy(&child, &data[96 + 4 * s], 4);
          gather(b, child, points, depth + 1);
        }
    }
    return;
  }
  if (type == XRT_REF_TRI) {
    int count = ((ref >> 28) & 3) + 1;
    uint32_t first = ref & 0x0FFFFFFF;
    for (int i = 0; i < count; i++) {
      const uint8_t *slot = line_ptr(b, first + i / 2) + 64 * (i % 2);
      for (int k = 0; k < 3; k++) {
        float x = rdf(&slot[12 * k]), y = rdf(&slot[12 * k + 4]), z = rdf(&slot[12 * k + 8]);
        if (!isfinite(x) || !isfinite(y) || !isfinite(z))
          points->unbounded = 1;
        else
          add_point(points, x, y, z);
      }
    }
    return;
  }
  int found = 0;
  for (int k = 0; k < b->num_leaf_boxes; k++)
    if (b->leaf_boxes[k].ref == ref) {
      add_corners(points, b->leaf_boxes[k].lo, b->leaf_boxes[k].hi);
      found = 1;
    }
  if (!found)
    points->unbounded = 1;
}

/* Eigenvectors of a symmetric matrix by Jacobi sweeps, as columns of v */
static void jacobi3(double a[3][3], double v[3][3], double w[3])
{
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      v[i][j] = i == j;
  for (int sweep = 0; sweep < 64; sweep++) {
    double off = a[0][1] * a[0][1] + a[0][2] * a[0][2] + a[1][2] * a[1][2];
    double diag = a[0][0] * a[0][0] + a[1][1] * a[1][1] + a[2][2] * a[2][2];
    if (off <= 1e-30 * diag || off == 0)
      break;
    for (int p = 0; p < 2; p++)
      for (int q = p + 1; q < 3; q++) {
        if (a[p][q] == 0)
          continue;
        double theta = (a[q][q] - a[p][p]) / (2 * a[p][q]);
        double t = (theta >= 0 ? 1 : -1) / (fabs(theta) + sqrt(theta * theta + 1));
        double c = 1 / sqrt(t * t + 1), s = t * c;
        for (int k = 0; k < 3; k++) {
          double kp = a[k][p], kq = a[k][q];
          a[k][p] = c * kp - s * kq;
          a[k][q] = s * kp + c * kq;
        }
        for (int k = 0; k < 3; k++) {
          double pk = a[p][k], qk = a[q][k];
          a[p][k] = c * pk - s * qk;
          a[q][k] = s * pk + c * qk;
        }
        for (int k = 0; k < 3; k++) {
          double kp = v[k][p], kq = v[k][q];
          v[k][p] = c * kp - s * kq;
          v[k][q] = s * kp + c * kq;
        }
      }
  }
  for (int i = 0; i < 3; i++)
    w[i] = a[i][i];
}

/* Rows of r along the principal axes, the longest first, right-handed */
static void principal_axes(const points_t *points, double r[3][3])
{
  double mean[3] = {0, 0, 0}, cov[3][3] = {{0}}, v[3][3], w[3];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      r[i][j] = i == j;
  if (points->count < 2)
    return;
  for (int n = 0; n < points->count; n++)
    for (int a = 0; a < 3; a++)
      mean[a] += points->p[n][a] / points->count;
  for (int n = 0; n < points->count; n++)
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++)
        cov[i][j] += (points->p[n][i] - mean[i]) * (points->p[n][j] - mean[j]);
  jacobi3(cov, v, w);
  int order[3] = {0, 1, 2};
  for (int i = 0; i < 3; i++)
    for (int j = i + 1; j < 3; j++)
      if (w[order[j]] > w[order[i]]) {
        int t = order[i]; order[i] = order[j]; order[j] = t;
      }
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      r[i][j] = v[j][order[i]];
  double det = r[0][0] * (r[1][1] * r[2][2] - r[1][2] * r[2][1]) -
               r[0][1] * (r[1][0] * r[2][2] - r[1][2] * r[2][0]) +
               r[0][2] * (r[1][0] * r[2][1] - r[1][1] * r[2][0]);
  if (det < 0)
    for (int j = 0; j < 3; j++)
      r[2][j] = -r[2][j];
}

static int16_t fixed14(double value)
{
  double k = nearbyint(value * 16384);
  return (int16_t)(k < -32768 ? -32768 : k > 32767 ? 32767 : k);
}

/* Stored rotation of a node over the given points */
static void make_rotation(builder_t *b, const points_t *points, int16_t rot[9])
{
  uint64_t *rng = &b->orient_rng;
  int kind = b->orient_kind;
  if (kind == ORIENT_MIXED) {
    /* half principal axes, the rest spread over the corner cases */
    int pick = xrt_rand(rng) % 14;
    kind = pick < 7 ? ORIENT_PCA : pick - 6;
  }
  double r[3][3];
  principal_axes(points, r);
  switch (kind) {
  case ORIENT_RANDOM:
  case ORIENT_EXTREME:
    random_rotation(rng, r);
    break;
  case ORIENT_SKEW:
    /* rows stretched and sheared, no longer orthonormal */
    for (int i = 0; i < 3; i++) {
      double stretch = uniform(rng, 0.3, 1.9), shear = uniform(rng, -0.6, 0.6);
      int other = (i + 1 + xrt_rand(rng) % 2) % 3;
      for (int j = 0; j < 3; j++)
        r[i][j] = stretch * r[i][j] + shear * r[other][j];
    }
    break;
  case ORIENT_ZERO:
  case ORIENT_IDENTITY:
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++)
        r[i][j] = kind == ORIENT_IDENTITY && i == j;
    break;
  case ORIENT_SWAP: {
    int axis[3] = {0, 1, 2};
    for (int i = 2; i > 0; i--) {
      int j = xrt_rand(rng) % (i + 1);
      int t = axis[i]; axis[i] = axis[j]; axis[j] = t;
    }
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++)
        r[i][j] = j == axis[i] ? ((xrt_rand(rng) & 1) ? -1 : 1) : 0;
    break;
  }
  default:
    break;
  }
  for (int k = 0; k < 9; k++)
    rot[k] = fixed14(r[k / 3][k % 3]);

  if (kind == ORIENT_SINGULAR) {
    /* a repeated, negated or zero row */
    int row = xrt_rand(rng) % 3, source = (row + 1 + xrt_rand(rng) % 2) % 3, how = xrt_rand(rng) % 3;
    for (int j = 0; j < 3; j++)
      rot[3 * row + j] = how == 2 ? 0 : how == 1 && rot[3 * source + j] != -32768
                                            ? (int16_t)-rot[3 * source + j]
                                            : rot[3 * source + j];
  }
  if (kind == ORIENT_EXTREME) {
    for (int k = 0; k < 9; k++)
      if (chance(rng, 0.3))
        rot[k] = (xrt_rand(rng) & 1) ? (int16_t)-32768 : (int16_t)32767;
  }
}

/* (R p)[a] in binary128, exact unless the terms span more than its
   significand, which is then flagged so that the caller widens. */
static binary128_t rotate_axis(const int16_t rot[9], int a, const double p[3], int *inexact,
                               binary128_t *size)
{
  binary128_t term[3], sum = 0;
  *size = 0;
  for (int j = 0; j < 3; j++) {
    term[j] = (binary128_t)rot[3 * a + j] * (binary128_t)p[j];
    binary128_t next = sum + term[j];
    binary128_t back = next - sum;
    if ((sum - (next - back)) + (term[j] - back) != 0)
      *inexact = 1;
    sum = next;
    *size += term[j] < 0 ? -term[j] : term[j];
  }
  return sum / 16384;
}

static float f32_down(binary128_t x)
{
  float f = (float)x;
  if ((binary128_t)f > x)
    f = nextafterf(f, -INFINITY);
  return f;
}

static float f32_up(binary128_t x)
{
  float f = (float)x;
  if ((binary128_t)f < x)
    f = nextafterf(f, INFINITY);
  return f;
}

/* Box of R x over the points, rounded outward to FP32, or an open box */
static void rotated_box(const int16_t rot[9], const points_t *points, float lo[3], float hi[3])
{
  for (int a = 0; a < 3; a++) {
    lo[a] = -INFINITY;
    hi[a] = INFINITY;
  }
  if (points->unbounded || !points->count)
    return;
  for (int a = 0; a < 3; a++) {
    binary128_t low = 0, high = 0, slack = 0;
    int inexact = 0;
    for (int n = 0; n < points->count; n++) {
      binary128_t size, y = rotate_axis(rot, a, points->p[n], &inexact, &size);
      if (n == 0 || y < low)
        low = y;
      if (n == 0 || y > high)
        high = y;
      if (size > slack)
        slack = size;
    }
    slack = inexact ? slack / 16384 * 0x1p-100 : 0;
    lo[a] = f32_down(low - slack);
    hi[a] = f32_up(high + slack);
    if (!isfinite(lo[a]) || !isfinite(hi[a])) {
      for (int k = 0; k < 3; k++) {
        lo[k] = -INFINITY;
        hi[k] = INFINITY;
      }
      return;
    }
  }
}

static double box_area(const float lo[3], const float hi[3])
{
  double x = (double)hi[0] - lo[0], y = (double)hi[1] - lo[1], z = (double)hi[2] - lo[2];
  return x * y + y * z + z * x;
}

static void note_planes(builder_t *b, const xrt_wide_t *node, int lane, const points_t *points)
{
  xrt_scene_t *scene = b->scene;
  for (int a = 0; a < 3 && points->count && !points->unbounded; a++)
    for (int up = 0; up < 2; up++) {
      if (scene->num_planes == b->cap_planes) {
        b->cap_planes = b->cap_planes ? 2 * b->cap_planes : 256;
        scene->planes = realloc(scene->planes, b->cap_planes * sizeof *scene->planes);
      }
      xrt_plane_t *plane = &scene->planes[scene->num_planes++];
      for (int j = 0; j < 3; j++) {
        plane->row[j] = node->rot[3 * a + j];
        plane->anchor[j] = (float)points->p[xrt_rand(&b->orient_rng) % points->count][j];
      }
      int q = node->q[3 * up + a][lane];
      plane->value = xrt_xf_to_double(xrt_dequant(node->origin[a], node->exp[a], q, up));
    }
}

/* Every point under a child must lie in its dequantized planes in the
   rotated frame. */
static void check_oriented(builder_t *b, uint32_t line, uint8_t valid, points_t points[8])
{
  xrt_wide_t node;
  xrt_wide_read(&node, line_ptr(b, line));
  for (int i = 0; i < 8; i++) {
    if (!(valid & (1u << i)) || points[i].unbounded)
      continue;
    for (int a = 0; a < 3; a++) {
      double plane_lo =
          xrt_xf_to_double(xrt_dequant(node.origin[a], node.exp[a], node.q[a][i], 0));
      double plane_hi =
          xrt_xf_to_double(xrt_dequant(node.origin[a], node.exp[a], node.q[3 + a][i], 1));
      for (int n = 0; n < points[i].count; n++) {
        int inexact = 0;
        binary128_t size, y = rotate_axis(node.rot, a, points[i].p[n], &inexact, &size);
        if (!inexact && (y < plane_lo || y > plane_hi)) {
          fprintf(stderr, "scene: line %u child %d holds a point outside its rotated planes\n",
                  line, i);
          abort();
        }
      }
    }
  }
}

static void mark_oriented(builder_t *b, uint32_t line)
{
  xrt_scene_t *scene = b->scene;
  if (line >= b->oriented_size) {
    uint64_t size = b->used_lines;
    scene->oriented_lines = realloc(scene->oriented_lines, size);
    memset(scene->oriented_lines + b->oriented_size, 0, size - b->oriented_size);
    b->oriented_size = size;
  }
  scene->oriented_lines[line] = 1;
  scene->num_oriented++;
}

/* Orientation of a wide node about to be written over the placed lanes:
   0 axis-aligned, 1 oriented with rotated lanes, 2 a rotation written with
   the flag clear over the axis-aligned lanes. */
static int orient_node(builder_t *b, lane_t placed[8], uint8_t valid, int16_t rot[9],
                       points_t points[8])
{
  if (b->orient <= 0 && b->orient_flag_clear <= 0)
    return 0;
  double pick = xrt_unit(&b->orient_rng);
  int mode = pick < b->orient ? 1 : pick < b->orient + b->orient_flag_clear ? 2 : 0;
  if (!mode || !valid)
    return 0;

  points_t all = {0};
  for (int i = 0; i < 8; i++) {
    if (!(valid & (1u << i)))
      continue;
    gather(b, placed[i].ref, &points[i], 0);
    for (int n = 0; n < points[i].count && !points[i].unbounded; n++)
      add_point(&all, points[i].p[n][0], points[i].p[n][1], points[i].p[n][2]);
  }
  make_rotation(b, &all, rot);
  free(all.p);
  if (mode == 2)
    return 2;

  lane_t turned[8];
  double area_turned = 0, area_aligned = 0;
  memcpy(turned, placed, sizeof turned);
  for (int i = 0; i < 8; i++)
    if (valid & (1u << i)) {
      rotated_box(rot, &points[i], turned[i].lo, turned[i].hi);
      area_turned += box_area(turned[i].lo, turned[i].hi);
      area_aligned += box_area(placed[i].lo, placed[i].hi);
    }
  if (b->orient_area && !(area_turned < area_aligned))
    return 0;
  memcpy(placed, turned, sizeof turned);
  return 1;
}

/* Rewrites the FP32 tree under ref node by node, each node wide or FP32 as
   the format asks. */
static uint32_t convert_tree(builder_t *b, uint32_t ref, int format)
{
  if ((ref >> 30) != XRT_REF_NODE || format == FORMAT_FP32)
    return ref;
  uint32_t line = ref & XRT_NODE_LINE;
  int wide = format == FORMAT_WIDE || xrt_unit(&b->format_rng) < b->wide_mix;

  if (!wide) {
    for (int s = 0; s < 4; s++) {
      uint32_t child;
      memcpy(&child, &line_ptr(b, line)[96 + 4 * s], 4);
      if (!fp32_slot_empty(line_ptr(b, line), s))
        wr32(&line_ptr(b, line)[96 + 4 * s], convert_tree(b, child, format));
    }
    return ref;
  }

  /* the folded lines are never read again, so they get random bytes */
  plan_t plan;
  plan_node(b, line, &plan);
  for (int k = 0; k < plan.num_opened; k++) {
    mark_absorbed(b, plan.opened[k]);
    uint8_t *stale = line_ptr(b, plan.opened[k]);
    for (int i = 0; i < 128; i++)
      stale[i] = (uint8_t)xrt_rand(&b->format_rng);
  }

  /* children to random lanes, the rest left unused */
  int position[8] = {0, 1, 2, 3, 4, 5, 6, 7};
  for (int i = 7; i > 0; i--) {
    int j = xrt_rand(&b->format_rng) % (i + 1);
    int t = position[i]; position[i] = position[j]; position[j] = t;
  }
  lane_t placed[8];
  uint8_t valid = 0;
  memset(placed, 0, sizeof placed);
  for (int k = 0; k < plan.count; k++) {
    plan.lanes[k].ref = convert_tree(b, plan.lanes[k].ref, format);
    placed[position[k]] = plan.lanes[k];
    valid |= (uint8_t)(1u << position[k]);
  }
  int16_t rot[9];
  points_t points[8];
  memset(points, 0, sizeof points);
  int oriented = orient_node(b, placed, valid, rot, points);
  write_wide_rot(b, line, placed, valid, oriented ? rot : NULL, oriented == 1);
  if (oriented == 1) {
    check_oriented(b, line, valid, points);
    mark_oriented(b, line);
    xrt_wide_t node;
    xrt_wide_read(&node, line_ptr(b, line));
    for (int i = 0; i < 8 && b->world_space; i++)
      if (valid & (1u << i))
        note_planes(b, &node, i, &points[i]);
  }
  for (int i = 0; i < 8; i++)
    free(points[i].p);
  for (int k = 0; k < b->num_nodes; k++)
    if (b->node_lines[k] == line)
      b->node_wide[k] = oriented == 1 ? 2 : 1;
  return line | XRT_NODE_WIDE;
}

/* Drops the folded nodes from the node list and marks the wide ones */
static void list_formats(builder_t *b)
{
  int kept = 0;
  for (int k = 0; k < b->num_nodes; k++) {
    uint32_t line = b->node_lines[k];
    if (line < b->absorbed_size && b->absorbed[line])
      continue;
    b->node_lines[kept] = line;
    b->node_depth[kept] = b->node_depth[k];
    b->node_wide[kept] = b->node_wide[k];
    kept++;
  }
  b->num_nodes = kept;
}

static uint32_t node_ref(const builder_t *b, int k)
{
  return b->node_lines[k] | (b->node_wide[k] ? XRT_NODE_WIDE : 0);
}

static int wide_free_lane(builder_t *b, uint32_t line, uint64_t *rng)
{
  uint8_t valid = line_ptr(b, line)[15];
  for (int i = 0; i < 8; i++)
    if (!(valid & (1u << i)))
      return i;
  return xrt_rand(rng) % 8;
}

/* A lane over the node's whole grid, entered by any ray that meets the grid */
static void set_wide_lane(builder_t *b, uint32_t line, int lane, uint32_t ref)
{
  uint8_t *data = line_ptr(b, line);
  for (int p = 0; p < 6; p++)
    data[16 + 8 * p + lane] = p < 3 ? 0 : 255;
  wr32(&data[64 + 4 * lane], ref);
  data[15] |= (uint8_t)(1u << lane);
}

static void set_child(builder_t *b, uint32_t node_line, int slot, uint32_t ref, const float lo[3],
                      const float hi[3]);
static int empty_slot(builder_t *b, uint32_t node_line);

/* A child added to node k of the list in its own format */
static void corrupt_child(builder_t *b, int k, uint32_t ref, const float lo[3], const float hi[3])
{
  uint32_t line = b->node_lines[k];
  if (b->node_wide[k])
    set_wide_lane(b, line, wide_free_lane(b, line, b->rng), ref);
  else
    set_child(b, line, empty_slot(b, line), ref, lo, hi);
}

/* WIDE CORRUPTIONS */

enum {
  BREAK_ORIGIN, BREAK_EXP, BREAK_MASK, BREAK_INVERTED, BREAK_WINDOW, BREAK_LOOP, BREAK_SMALL_STEP,
  BREAKS
};

static const char *break_key[BREAKS] = {"wide_bad_origin", "wide_exp", "wide_mask",
                                        "wide_inverted", "wide_window_refs", "wide_loops",
                                        "wide_small_step"};

/* One axis of the node gets its origin in the middle of its grid and a step
   2^40 below that origin, so every plane rounds to the origin or the next XF
   number above it, and one child there is inverted (qlo 5, qhi 4). The outward
   rounding makes every child a thin slab across the middle of the node, and
   rays that cross it there enter the inverted child too. */
static void small_step(uint8_t *data, uint64_t *rng)
{
  int axis = xrt_rand(rng) % 3;
  for (int tries = 0; tries < 3; tries++, axis = (axis + 1) % 3) {
    float origin = xrt_f32(data[4 * axis] | data[4 * axis + 1] << 8 | data[4 * axis + 2] << 16 |
                           (uint32_t)data[4 * axis + 3] << 24);
    float middle = (float)((double)origin + ldexp(128, (int8_t)data[12 + axis]));
    if (middle != 0.0f && isfinite(middle))
      origin = middle;
    if (origin == 0.0f || !isfinite(origin))
      continue;
    int e = ilogbf(origin) - 40;
    wr32(&data[4 * axis], xrt_bits(origin));
    data[12 + axis] = (uint8_t)(int8_t)(e < -128 ? -128 : e);
    int lane = xrt_rand(rng) % 8;
    for (int i = 0; i < 8; i++, lane = (lane + 1) % 8)
      if (data[15] & (1u << lane))
        break;
    data[15] |= (uint8_t)(1u << lane);
    data[16 + 8 * axis + lane] = 5;
    data[16 + 8 * (3 + axis) + lane] = 4;
    return;
  }
}

static uint32_t outside_ref(uint64_t *rng, uint64_t window_lines, int n)
{
  switch (n % 5) {
  case 0: return (uint32_t)(window_lines + xrt_rand(rng) % 64) | XRT_NODE_WIDE;
  case 1: return 0x3FFFFFFFu;
  case 2: return (uint32_t)(window_lines + xrt_rand(rng) % 64);
  case 3: return (1u << 30) | (3u << 28) | (uint32_t)(window_lines - 1);
  default: return (3u << 30) | (uint32_t)(2 * window_lines + xrt_rand(rng) % 8);
  }
}

/* Each option breaks that many wide nodes of the list, picked at random */
static void corrupt_wide(builder_t *b, xrt_scene_t *scene, uint64_t window_lines)
{
  uint64_t *rng = b->rng;
  int *wide = malloc((b->num_nodes + 1) * sizeof *wide);
  int num_wide = 0;
  for (int k = 0; k < b->num_nodes; k++)
    if (b->node_wide[k])
      wide[num_wide++] = k;

  for (int kind = 0; kind < BREAKS && num_wide; kind++) {
    int count = (int)xrt_cfg_num(b->cfg, break_key[kind], 0);
    for (int n = 0; n < count; n++) {
      int k = wide[xrt_rand(rng) % num_wide];
      /* small steps go to distinct nodes, shallowest first, which most rays visit */
      if (kind == BREAK_SMALL_STEP) {
        int rank = 0;
        for (int depth = 0; rank <= n && depth < 64; depth++)
          for (int j = 0; rank <= n && j < num_wide; j++)
            if (b->node_depth[wide[j]] == depth && rank++ == n)
              k = wide[j];
      }
      uint32_t line = b->node_lines[k];
      uint8_t *data = line_ptr(b, line);
      int axis = xrt_rand(rng) % 3;
      switch (kind) {
      case BREAK_ORIGIN: {
        static const uint32_t specials[3] = {0x7FC00000u, 0x7F800000u, 0xFF800000u};
        uint32_t bits = specials[n % 3];
        if (n % 3 == 0)
          bits |= xrt_rand(rng) & 0x803FFFFFu;
        wr32(&data[4 * axis], bits);
        break;
      }
      case BREAK_EXP:
        data[12 + axis] = (n % 2) ? 0x7F : 0x80;
        break;
      case BREAK_MASK:
        data[15] = (n % 2) ? 0xFF : 0x00;
        break;
      case BREAK_INVERTED: {
        int lanes[8], num_lanes = 0;
        for (int i = 0; i < 8; i++)
          if (data[15] & (1u << i))
            lanes[num_lanes++] = i;
        if (!num_lanes)
          break;
        int lane = lanes[xrt_rand(rng) % num_lanes];
        uint8_t *qlo = &data[16 + 8 * axis + lane], *qhi = &data[16 + 8 * (3 + axis) + lane];
        if (*qlo < *qhi) {
          uint8_t t = *qlo; *qlo = *qhi; *qhi = t;
        } else if (*qlo == *qhi) {
          if (*qhi < 255)
            *qlo = *qhi + 1;
          else
            *qhi = *qlo - 1;
        }
        break;
      }
      case BREAK_WINDOW:
        set_wide_lane(b, line, wide_free_lane(b, line, rng), outside_ref(rng, window_lines, n));
        break;
      case BREAK_SMALL_STEP:
        small_step(data, rng);
        break;
      default: {
        uint32_t ancestor = (scene->tlas_root >> 30) == XRT_REF_NODE ? scene->tlas_root : node_ref(b, 0);
        set_wide_lane(b, line, wide_free_lane(b, line, rng), ancestor);
        break;
      }
      }
      scene->corrupt = 1;
    }
  }
  free(wide);
}

/* MESHES */

typedef struct {
  float (*pos)[3];
  int num_pos, cap_pos;
  int (*face)[3];
  int num_face, cap_face;
} mesh_t;

static int mesh_vertex(mesh_t *m, double x, double y, double z)
{
  if (m->num_pos == m->cap_pos) {
    m->cap_pos = m->cap_pos ? 2 * m->cap_pos : 64;
    m->pos = realloc(m->pos, m->cap_pos * sizeof *m->pos);
  }
  m->pos[m->num_pos][0] = (float)x;
  m->pos[m->num_pos][1] = (float)y;
  m->pos[m->num_pos][2] = (float)z;
  return m->num_pos++;
}

static void mesh_face(mesh_t *m, int a, int b, int c)
{
  if (m->num_face == m->cap_face) {
    m->cap_face = m->cap_face ? 2 * m->cap_face : 64;
    m->face = realloc(m->face, m->cap_face * sizeof *m->face);
  }
  m->face[m->num_face][0] = a;
  m->face[m->num_face][1] = b;
  m->face[m->num_face][2] = c;
  m->num_face++;
}

/* Midpoints are shared through an edge table, so neighbouring faces use the
   same rounded vertex and the mesh stays closed. */
static int midpoint(mesh_t *m, int *edge_key, int *edge_value, int *num_edges, int a, int b)
{
  int lo = a < b ? a : b, hi = a < b ? b : a;
  int key = lo * 65536 + hi;
  for (int i = 0; i < *num_edges; i++)
    if (edge_key[i] == key)
      return edge_value[i];
  double x = (double)m->pos[a][0] + m->pos[b][0];
  double y = (double)m->pos[a][1] + m->pos[b][1];
  double z = (double)m->pos[a][2] + m->pos[b][2];
  double length = sqrt(x * x + y * y + z * z);
  int index = mesh_vertex(m, x / length, y / length, z / length);
  edge_key[*num_edges] = key;
  edge_value[*num_edges] = index;
  (*num_edges)++;
  return index;
}

static void icosphere(mesh_t *m, int levels)
{
  double t = (1.0 + sqrt(5.0)) / 2.0, s = sqrt(1 + t * t);
  double p[12][3] = {{-1, t, 0}, {1, t, 0}, {-1, -t, 0}, {1, -t, 0}, {0, -1, t}, {0, 1, t},
                     {0, -1, -t}, {0, 1, -t}, {t, 0, -1}, {t, 0, 1}, {-t, 0, -1}, {-t, 0, 1}};
  int f[20][3] = {{0, 11, 5}, {0, 5, 1}, {0, 1, 7}, {0, 7, 10}, {0, 10, 11}, {1, 5, 9}, {5, 11, 4},
                  {11, 10, 2}, {10, 7, 6}, {7, 1, 8}, {3, 9, 4}, {3, 4, 2}, {3, 2, 6}, {3, 6, 8},
                  {3, 8, 9}, {4, 9, 5}, {2, 4, 11}, {6, 2, 10}, {8, 6, 7}, {9, 8, 1}};
  for (int i = 0; i < 12; i++)
    mesh_vertex(m, p[i][0] / s, p[i][1] / s, p[i][2] / s);
  for (int i = 0; i < 20; i++)
    mesh_face(m, f[i][0], f[i][1], f[i][2]);
  for (int level = 0; level < levels; level++) {
    int faces = m->num_face;
    int (*old)[3] = malloc(faces * sizeof *old);
    memcpy(old, m->face, faces * sizeof *old);
    int *edge_key = malloc(faces * 3 * sizeof(int)), *edge_value = malloc(faces * 3 * sizeof(int));
    int num_edges = 0;
    m->num_face = 0;
    for (int i = 0; i < faces; i++) {
      int a = old[i][0], b = old[i][1], c = old[i][2];
      int ab = midpoint(m, edge_key, edge_value, &num_edges, a, b);
      int bc = midpoint(m, edge_key, edge_value, &num_edges, b, c);
      int ca = midpoint(m, edge_key, edge_value, &num_edges, c, a);
      mesh_face(m, a, ab, ca);
      mesh_face(m, b, bc, ab);
      mesh_face(m, c, ca, bc);
      mesh_face(m, ab, bc, ca);
    }
    free(old);
    free(edge_key);
    free(edge_value);
  }
}

/* BLAS SOURCES */

typedef struct {
  uint32_t root;
  float lo[3], hi[3];
} blas_t;

static void tri_item(item_t *item, const float v[3][3], uint32_t prim_id, uint32_t geom)
{
  memset(item, 0, sizeof *item);
  item->kind = ITEM_TRI;
  memcpy(item->v, v, sizeof item->v);
  item->prim_id = prim_id;
  item->geom = geom;
  item_bounds_from_tri(item);
  item_centroid(item);
}

static uint32_t next_prim_id(builder_t *b) { return xrt_rand(b->rng); }

static void add_procedurals(builder_t *b, item_t *items, int *count, int extra, const float lo[3],
                            const float hi[3])
{
  for (int i = 0; i < extra; i++) {
    item_t *item = &items[(*count)++];
    memset(item, 0, sizeof *item);
    item->kind = ITEM_PROC;
    for (int a = 0; a < 3; a++) {
      float c = (float)uniform(b->rng, lo[a], hi[a]);
      float r = (float)uniform(b->rng, 0.02, 0.3) * (hi[a] - lo[a]);
      item->lo[a] = c - r;
      item->hi[a] = c + r;
    }
    item_centroid(item);
    item->ref = (2u << 30) | (b->procedural_next++ & 0x3FFFFFFF);
  }
}

static void unit_vector(uint64_t *rng, double v[3])
{
  double length;
  do {
    length = 0;
    for (int a = 0; a < 3; a++) {
      v[a] = uniform(rng, -1, 1);
      length += v[a] * v[a];
    }
  } while (length > 1 || length < 0.01);
  length = sqrt(length);
  for (int a = 0; a < 3; a++)
    v[a] /= length;
}

/* Two unit vectors at right angles to v and to each other */
static void normal_pair(const double v[3], double p[3], double q[3])
{
  int least = 0;
  for (int a = 1; a < 3; a++)
    if (fabs(v[a]) < fabs(v[least]))
      least = a;
  double e[3] = {0, 0, 0};
  e[least] = 1;
  p[0] = v[1] * e[2] - v[2] * e[1];
  p[1] = v[2] * e[0] - v[0] * e[2];
  p[2] = v[0] * e[1] - v[1] * e[0];
  double length = sqrt(p[0] * p[0] + p[1] * p[1] + p[2] * p[2]);
  for (int a = 0; a < 3; a++)
    p[a] /= length;
  q[0] = v[1] * p[2] - v[2] * p[1];
  q[1] = v[2] * p[0] - v[0] * p[2];
  q[2] = v[0] * p[1] - v[1] * p[0];
}

/* Long thin strips of two triangles, in bundles of nearly parallel strips
   (wires, rails, strands). Each bundle has a random direction, and each
   strip leans up to strip_spread degrees off it. */
static void make_strips(builder_t *b, item_t *items, int *count, int strips, double nonopaque)
{
  const xrt_cfg_t *cfg = b->cfg;
  int bundles = (int)xrt_cfg_num(cfg, "strip_bundles", 4);
  double spread = xrt_cfg_num(cfg, "strip_spread", 5) * M_PI / 180;
  double length = xrt_cfg_num(cfg, "strip_length", 1.5);
  double width = xrt_cfg_num(cfg, "strip_width", 0.01);
  double radius = xrt_cfg_num(cfg, "strip_radius", 0.25);
  if (bundles < 1)
    bundles = 1;
  double (*center)[3] = malloc(bundles * sizeof *center), (*axis)[3] = malloc(bundles * sizeof *axis);
  for (int k = 0; k < bundles; k++) {
    for (int a = 0; a < 3; a++)
      center[k][a] = uniform(b->rng, -0.6, 0.6);
    unit_vector(b->rng, axis[k]);
  }
  for (int n = 0; n < strips; n++) {
    int k = n % bundles;
    double p[3], q[3], along[3], across[3], middle[3];
    normal_pair(axis[k], p, q);
    double lean = uniform(b->rng, 0, spread), turn = uniform(b->rng, 0, 2 * M_PI);
    double off_p = uniform(b->rng, -radius, radius), off_q = uniform(b->rng, -radius, radius);
    double off_axis = uniform(b->rng, -0.2, 0.2);
    for (int a = 0; a < 3; a++) {
      along[a] = cos(lean) * axis[k][a] + sin(lean) * (cos(turn) * p[a] + sin(turn) * q[a]);
      middle[a] = center[k][a] + off_p * p[a] + off_q * q[a] + off_axis * axis[k][a];
    }
    normal_pair(along, p, q);
    double face = uniform(b->rng, 0, 2 * M_PI);
    double size = length * uniform(b->rng, 0.7, 1.3), thin = width * size;
    for (int a = 0; a < 3; a++)
      across[a] = cos(face) * p[a] + sin(face) * q[a];
    float corner[4][3];
    for (int c = 0; c < 4; c++)
      for (int a = 0; a < 3; a++)
        corner[c][a] = (float)(middle[a] + ((c == 1 || c == 2) ? 0.5 : -0.5) * size * along[a] +
                               (c >= 2 ? 0.5 : -0.5) * thin * across[a]);
    float t0[3][3], t1[3][3];
    memcpy(t0[0], corner[0], 12); memcpy(t0[1], corner[1], 12); memcpy(t0[2], corner[2], 12);
    memcpy(t1[0], corner[0], 12); memcpy(t1[1], corner[2], 12); memcpy(t1[2], corner[3], 12);
    tri_item(&items[(*count)++], t0, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
    tri_item(&items[(*count)++], t1, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
  }
  free(center);
  free(axis);
}

static blas_t build_blas(builder_t *b, const char *kind, int index)
{
  const xrt_cfg_t *cfg = b->cfg;
  double nonopaque = xrt_cfg_num(cfg, "nonopaque", 0);
  double procedural = xrt_cfg_num(cfg, "procedural", 0);
  item_t *items = NULL;
  int count = 0;
  blas_t blas;

  if (!strcmp(kind, "mixed"))
    kind = (index % 3 == 0) ? "sphere" : "soup";

  if (!strcmp(kind, "sphere")) {
    mesh_t mesh = {0};
    icosphere(&mesh, (int)xrt_cfg_num(cfg, "subdiv", 2));
    items = malloc((mesh.num_face * 2 + 16) * sizeof *items);
    for (int f = 0; f < mesh.num_face; f++) {
      float v[3][3];
      for (int k = 0; k < 3; k++)
        memcpy(v[k], mesh.pos[mesh.face[f][k]], sizeof v[k]);
      tri_item(&items[count++], v, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
    }
    if (index == 0 && !b->scene->targets) {
      /* vertices and points on shared edges */
      int max_targets = mesh.num_pos + mesh.num_face * 3;
      b->scene->targets = malloc(max_targets * sizeof *b->scene->targets);
      for (int i = 0; i < mesh.num_pos; i++)
        memcpy(b->scene->targets[b->scene->num_targets++], mesh.pos[i], sizeof(float[3]));
      for (int f = 0; f < mesh.num_face; f++)
        for (int k = 0; k < 3; k++) {
          const float *p = mesh.pos[mesh.face[f][k]], *q = mesh.pos[mesh.face[f][(k + 1) % 3]];
          float w = (float)xrt_unit(b->rng);
          float *target = b->scene->targets[b->scene->num_targets++];
          for (int a = 0; a < 3; a++)
            target[a] = p[a] + w * (q[a] - p[a]);
        }
      for (int a = 0; a < 3; a++)
        b->scene->mesh_center[a] = 0;
      b->scene->mesh_radius = 1;
    }
    free(mesh.pos);
    free(mesh.face);
  } else if (!strcmp(kind, "planes")) {
    /* Axis-aligned triangles on an integer grid, so box bounds are integers */
    int size = (int)xrt_cfg_num(cfg, "grid", 6);
    items = malloc((size * size * 6 + 16) * sizeof *items);
    for (int layer = 0; layer < 3; layer++)
      for (int x = 0; x < size; x++)
        for (int y = 0; y < size; y++) {
          if (!chance(b->rng, 0.6))
            continue;
          float z = (float)(2 * layer + 2);
          float quad[4][3] = {{x, y, z}, {x + 1, y, z}, {x + 1, y + 1, z}, {x, y + 1, z}};
          float t0[3][3], t1[3][3];
          memcpy(t0[0], quad[0], 12); memcpy(t0[1], quad[1], 12); memcpy(t0[2], quad[2], 12);
          memcpy(t1[0], quad[0], 12); memcpy(t1[1], quad[2], 12); memcpy(t1[2], quad[3], 12);
          tri_item(&items[count++], t0, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
          tri_item(&items[count++], t1, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
        }
  } else if (!strcmp(kind, "strips")) {
    int strips = (int)xrt_cfg_num(cfg, "strips", 64);
    items = malloc((4 * strips + 16) * sizeof *items);
    make_strips(b, items, &count, strips, nonopaque);
  } else {
    int tris = (int)xrt_cfg_num(cfg, "tris", 64);
    items = malloc((tris + tris / 2 + 16) * sizeof *items);
    for (int i = 0; i < tris; i++) {
      float v[3][3], c[3];
      double size = uniform(b->rng, 0.05, xrt_cfg_num(cfg, "tri_size", 0.4));
      for (int a = 0; a < 3; a++)
        c[a] = (float)uniform(b->rng, -1, 1);
      for (int k = 0; k < 3; k++)
        for (int a = 0; a < 3; a++)
          v[k][a] = c[a] + (float)uniform(b->rng, -size, size);
      tri_item(&items[count++], v, next_prim_id(b), chance(b->rng, nonopaque) ? 0 : 1);
    }
  }

  float lo[3] = {INFINITY, INFINITY, INFINITY}, hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  for (int i = 0; i < count; i++)
    for (int a = 0; a < 3; a++) {
      lo[a] = fminf(lo[a], items[i].lo[a]);
      hi[a] = fmaxf(hi[a], items[i].hi[a]);
    }
  int extra = 0;
  for (int i = 0; i < count; i++)
    if (chance(b->rng, procedural))
      extra++;
  add_procedurals(b, items, &count, extra, lo, hi);

  blas.root = build(b, items, count, 0, blas.lo, blas.hi);
  free(items);
  return blas;
}

/* INSTANCES */

typedef struct {
  double m[3][4];  /* world from object */
} xform_t;

static void random_rotation(uint64_t *rng, double r[3][3])
{
  double q[4], n = 0;
  for (int i = 0; i < 4; i++) {
    q[i] = uniform(rng, -1, 1);
    n += q[i] * q[i];
  }
  n = sqrt(n);
  for (int i = 0; i < 4; i++)
    q[i] /= n;
  double w = q[0], x = q[1], y = q[2], z = q[3];
  r[0][0] = 1 - 2 * (y * y + z * z); r[0][1] = 2 * (x * y - z * w); r[0][2] = 2 * (x * z + y * w);
  r[1][0] = 2 * (x * y + z * w); r[1][1] = 1 - 2 * (x * x + z * z); r[1][2] = 2 * (y * z - x * w);
  r[2][0] = 2 * (x * z - y * w); r[2][1] = 2 * (y * z + x * w); r[2][2] = 1 - 2 * (x * x + y * y);
}

/* Object-from-world of a world-from-object R S plus T: S^-1 R^T (p - T) */
static void object_from_world(const double r[3][3], const double s[3], const double t[3],
                              float out[12])
{
  for (int i = 0; i < 3; i++) {
    double row[3], offset = 0;
    for (int j = 0; j < 3; j++) {
      row[j] = r[j][i] / s[i];
      offset -= row[j] * t[j];
    }
    for (int j = 0; j < 3; j++)
      out[4 * i + j] = (float)row[j];
    out[4 * i + 3] = (float)offset;
  }
}

static void world_box(const double r[3][3], const double s[3], const double t[3],
                      const float lo[3], const float hi[3], float wlo[3], float whi[3])
{
  for (int a = 0; a < 3; a++) {
    wlo[a] = INFINITY;
    whi[a] = -INFINITY;
  }
  for (int corner = 0; corner < 8; corner++) {
    double p[3] = {(corner & 1) ? hi[0] : lo[0], (corner & 2) ? hi[1] : lo[1],
                   (corner & 4) ? hi[2] : lo[2]};
    for (int i = 0; i < 3; i++) {
      double w = t[i];
      for (int j = 0; j < 3; j++)
        w += r[i][j] * s[j] * p[j];
      wlo[i] = fminf(wlo[i], (float)w);
      whi[i] = fmaxf(whi[i], (float)w);
    }
  }
  for (int a = 0; a < 3; a++) {
    double margin = 1e-3 * (whi[a] - wlo[a]) + 1e-4 * (fabs(wlo[a]) + fabs(whi[a])) + 1e-6;
    wlo[a] = (float)(wlo[a] - margin);
    whi[a] = (float)(whi[a] + margin);
  }
}

/* MOTION BOUNDS */

#define MOTION_SAMPLES 1024

static void matrix_at(const float m0[12], const float m1[12], double t, double m[12])
{
  for (int i = 0; i < 12; i++)
    m[i] = (1 - t) * (double)m0[i] + t * (double)m1[i];
}

static double det3(const double m[12])
{
  return m[0] * (m[5] * m[10] - m[6] * m[9]) - m[1] * (m[4] * m[10] - m[6] * m[8]) +
         m[2] * (m[4] * m[9] - m[5] * m[8]);
}

static double scale3(const double m[12])
{
  double a[12];
  for (int i = 0; i < 12; i++)
    a[i] = fabs(m[i]);
  return a[0] * (a[5] * a[10] + a[6] * a[9]) + a[1] * (a[4] * a[10] + a[6] * a[8]) +
         a[2] * (a[4] * a[9] + a[5] * a[8]);
}

/* World point whose object point is q, by Cramer's rule */
static void world_point(const double m[12], const double q[3], double det, double p[3])
{
  double r[3] = {q[0] - m[3], q[1] - m[7], q[2] - m[11]};
  for (int k = 0; k < 3; k++) {
    double c[12];
    memcpy(c, m, sizeof c);
    for (int i = 0; i < 3; i++)
      c[4 * i + k] = r[i];
    p[k] = det3(c) / det;
  }
}

static int by_value(const void *x, const void *y)
{
  double a = *(const double *)x, b = *(const double *)y;
  return (a > b) - (a < b);
}

/* Times where the determinant, a cubic in t, has a turning point. Together
   with the ends they hold the smallest |det| over [0, 1]. */
static int det_turns(const float m0[12], const float m1[12], double out[2])
{
  double v[4], m[12];
  for (int k = 0; k < 4; k++) {
    matrix_at(m0, m1, k / 3.0, m);
    v[k] = det3(m);
  }
  /* cubic through the four values, c0 + c1 t + c2 t^2 + c3 t^3 */
  double c1 = (-11 * v[0] + 18 * v[1] - 9 * v[2] + 2 * v[3]) / 2;
  double c2 = (18 * v[0] - 45 * v[1] + 36 * v[2] - 9 * v[3]) / 2;
  double c3 = (-9 * v[0] + 27 * v[1] - 27 * v[2] + 9 * v[3]) / 2;
  double a = 3 * c3, b = 2 * c2, c = c1;
  int count = 0;
  if (a == 0) {
    if (b != 0)
      out[count++] = -c / b;
  } else {
    double disc = b * b - 4 * a * c;
    if (disc >= 0) {
      out[count++] = (-b - sqrt(disc)) / (2 * a);
      out[count++] = (-b + sqrt(disc)) / (2 * a);
    }
  }
  int kept = 0;
  for (int k = 0; k < count; k++)
    if (out[k] > 0 && out[k] < 1)
      out[kept++] = out[k];
  return kept;
}

int xrt_instance_box(const float m0[12], const float m1[12], int motion, const float blas_lo[3],
                     const float blas_hi[3], float lo[3], float hi[3])
{
  for (int i = 0; i < 12; i++)
    if (!isfinite(m0[i]) || (motion && !isfinite(m1[i])))
      return -1;
  if (!motion)
    m1 = m0;

  static double times[MOTION_SAMPLES + 3];
  int count = 0;
  if (motion) {
    for (int k = 0; k <= MOTION_SAMPLES; k++)
      times[count++] = (double)k / MOTION_SAMPLES;
    count += det_turns(m0, m1, &times[count]);
    qsort(times, count, sizeof times[0], by_value);
  } else {
    times[count++] = 0;
  }

  double wlo[3] = {INFINITY, INFINITY, INFINITY}, whi[3] = {-INFINITY, -INFINITY, -INFINITY};
  double step[3] = {0, 0, 0}, last[8][3];
  int first_sign = 0;
  for (int k = 0; k < count; k++) {
    double m[12];
    matrix_at(m0, m1, times[k], m);
    double det = det3(m), scale = scale3(m);
    int sign = (det > 0) - (det < 0);
    if (k == 0)
      first_sign = sign;
    /* A near-singular pose is taken as singular, because the interpolation
       is rounded in FP32 and its inverse is not well conditioned. */
    if (sign == 0 || sign != first_sign || (motion && !(fabs(det) > 1e-2 * scale))) {
      for (int a = 0; a < 3; a++) {
        lo[a] = -INFINITY;
        hi[a] = INFINITY;
      }
      return 1;
    }
    for (int corner = 0; corner < 8; corner++) {
      double q[3] = {(corner & 1) ? blas_hi[0] : blas_lo[0], (corner & 2) ? blas_hi[1] : blas_lo[1],
                     (corner & 4) ? blas_hi[2] : blas_lo[2]};
      double p[3];
      world_point(m, q, det, p);
      for (int a = 0; a < 3; a++) {
        wlo[a] = fmin(wlo[a], p[a]);
        whi[a] = fmax(whi[a], p[a]);
        if (k > 0)
          step[a] = fmax(step[a], fabs(p[a] - last[corner][a]));
        last[corner][a] = p[a];
      }
    }
  }

  /* Between two samples a corner moves by about one step, so the largest
     step is added on each side on top of the margin of a static box. */
  for (int a = 0; a < 3; a++) {
    double margin =
        step[a] + 1e-3 * (whi[a] - wlo[a]) + 1e-4 * (fabs(wlo[a]) + fabs(whi[a])) + 1e-6;
    lo[a] = nextafterf((float)(wlo[a] - margin), -INFINITY);
    hi[a] = nextafterf((float)(whi[a] + margin), INFINITY);
  }
  return 0;
}

/* MOTION RECORDS */

enum { SHAPE_MIXED, SHAPE_TURN, SHAPE_MIRROR, SHAPE_EQUAL, SHAPE_BAD_M1, SHAPE_MOVING };

static int parse_shape(const char *text)
{
  static const char *names[] = {"mixed", "turn", "mirror", "equal", "bad_m1", "moving"};
  for (int k = 0; k < 6; k++)
    if (!strcmp(text, names[k]))
      return k;
  fprintf(stderr, "case file: unknown motion shape '%s'\n", text);
  exit(2);
}

/* r times a turn of up to 60 degrees about a random axis */
static void nearby_rotation(uint64_t *rng, const double r[3][3], double out[3][3])
{
  double axis[3], n = 0;
  for (int a = 0; a < 3; a++) {
    axis[a] = uniform(rng, -1, 1);
    n += axis[a] * axis[a];
  }
  n = sqrt(n) + 1e-12;
  double angle = uniform(rng, 0, M_PI / 3), c = cos(angle), sn = sin(angle), turn[3][3];
  for (int i = 0; i < 3; i++)
    axis[i] /= n;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      turn[i][j] = (i == j ? c : 0) + (1 - c) * axis[i] * axis[j];
  turn[0][1] -= sn * axis[2]; turn[1][0] += sn * axis[2];
  turn[0][2] += sn * axis[1]; turn[2][0] -= sn * axis[1];
  turn[1][2] -= sn * axis[0]; turn[2][1] += sn * axis[0];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      out[i][j] = 0;
      for (int k = 0; k < 3; k++)
        out[i][j] += r[i][k] * turn[k][j];
    }
}

static void spoil_matrix(uint64_t *rng, float m[12])
{
  static const uint32_t specials[] = {0x7FC00000u, 0xFFC00000u, 0x7F800001u, 0x7F800000u,
                                      0xFF800000u};
  m[xrt_rand(rng) % 12] = xrt_f32(specials[xrt_rand(rng) % 5]);
}

/* Pose at time 0 replaced or kept, and M1 from the shape. A mixed shape
   keeps the sign of each scale at both ends except for a few mirror flips,
   so most instances stay bounded. A moving shape is the mixed shape's
   general motion alone, with no flip, so every instance stays bounded. */
static void motion_matrices(uint64_t *rng, int shape, const double r[3][3], const double s[3],
                            const double t[3], float m0[12], float m1[12])
{
  static const double identity[3][3] = {{1, 0, 0}, {0, 1, 0}, {0, 0, 1}};
  static const double quarter[3][3] = {{0, 1, 0}, {-1, 0, 0}, {0, 0, 1}};
  static const double ones[3] = {1, 1, 1}, mirrored[3] = {-1, 1, 1};
  if (shape == SHAPE_MIXED) {
    double pick = xrt_unit(rng);
    shape = pick < 0.15 ? SHAPE_EQUAL : pick < 0.2 ? SHAPE_MIRROR : pick < 0.3 ? SHAPE_BAD_M1 : -1;
  }
  switch (shape) {
  case SHAPE_TURN:
    object_from_world(identity, ones, t, m0);
    object_from_world(quarter, ones, t, m1);
    return;
  case SHAPE_MIRROR:
    object_from_world(identity, ones, t, m0);
    object_from_world(identity, mirrored, t, m1);
    return;
  case SHAPE_EQUAL:
    memcpy(m1, m0, 12 * sizeof *m1);
    return;
  default:
    break;
  }
  double r1[3][3], s1[3], t1[3];
  nearby_rotation(rng, r, r1);
  for (int a = 0; a < 3; a++) {
    s1[a] = s[a] * uniform(rng, 0.7, 1.4);
    if (shape != SHAPE_MOVING && chance(rng, 0.01))
      s1[a] = -s1[a];
    t1[a] = t[a] + uniform(rng, -0.6, 0.6);
  }
  object_from_world(r1, s1, t1, m1);
  if (shape == SHAPE_BAD_M1)
    spoil_matrix(rng, m1);
}

static const blas_t *blas_of(const blas_t *blas, int count, uint32_t root)
{
  for (int k = 0; k < count; k++)
    if (blas[k].root == root)
      return &blas[k];
  return NULL;
}

/* Box of an instance item from the record bytes its reference names.
   Records that are bad at every time keep the box of their drawn pose. */
static void record_item_box(builder_t *b, item_t *item, const blas_t *blas, int num_blas,
                            const float pose_lo[3], const float pose_hi[3])
{
  uint32_t ref = item->ref;
  int motion = (ref & XRT_INST_MOTION) != 0;
  uint32_t offset = ref & XRT_INST_OFFSET;
  const uint8_t *record =
      motion ? line_ptr(b, offset) : line_ptr(b, offset >> 1) + 64 * (offset & 1);
  float m0[12], m1[12];
  for (int i = 0; i < 12; i++) {
    m0[i] = xrt_f32(record[4 * i] | record[4 * i + 1] << 8 | record[4 * i + 2] << 16 |
                    (uint32_t)record[4 * i + 3] << 24);
    m1[i] = motion ? xrt_f32(record[64 + 4 * i] | record[65 + 4 * i] << 8 |
                             record[66 + 4 * i] << 16 | (uint32_t)record[67 + 4 * i] << 24)
                   : m0[i];
  }
  uint32_t root = record[48] | record[49] << 8 | record[50] << 16 | (uint32_t)record[51] << 24;
  const blas_t *target = blas_of(blas, num_blas, root);
  if (!target) {
    fprintf(stderr, "scene: instance record without a known BLAS root\n");
    abort();
  }
  int result = xrt_instance_box(m0, m1, motion, target->lo, target->hi, item->lo, item->hi);
  if (result < 0) {
    memcpy(item->lo, pose_lo, sizeof item->lo);
    memcpy(item->hi, pose_hi, sizeof item->hi);
  }
  /* an unbounded box is sorted by its drawn pose */
  for (int a = 0; a < 3; a++)
    item->centroid[a] = result > 0 ? 0.5f * (pose_lo[a] + pose_hi[a])
                                   : 0.5f * (item->lo[a] + item->hi[a]);
}

/* CORRUPTIONS */

static void set_child(builder_t *b, uint32_t node_line, int slot, uint32_t ref, const float lo[3],
                      const float hi[3])
{
  uint8_t *node = line_ptr(b, node_line);
  for (int a = 0; a < 3; a++) {
    wrf(&node[16 * a + 4 * slot], lo[a]);
    wrf(&node[48 + 16 * a + 4 * slot], hi[a]);
  }
  wr32(&node[96 + 4 * slot], ref);
}

static int empty_slot(builder_t *b, uint32_t node_line)
{
  uint8_t *node = line_ptr(b, node_line);
  for (int s = 0; s < 4; s++)
    if (xrt_bits(xrt_f32(node[4 * s] | node[4 * s + 1] << 8 | node[4 * s + 2] << 16 |
                         (uint32_t)node[4 * s + 3] << 24)) == 0x7F800000u)
      return s;
  return xrt_rand(b->rng) % 4;
}

/* CHAIN */

/* Chains run along +z, with child s spanning z from s to 50, so slot 0 is
   the nearest child and slot 3 the farthest. */
static void write_slot(builder_t *b, uint32_t node, int slot, uint32_t ref, float x_hi)
{
  const float lo[3] = {-4.0f, -4.0f, (float)slot}, hi[3] = {x_hi, 4.0f, 50.0f};
  set_child(b, node, slot, ref, lo, hi);
}

static void write_empty_slot(builder_t *b, uint32_t node, int slot)
{
  const float lo[3] = {INFINITY, INFINITY, INFINITY}, hi[3] = {-INFINITY, -INFINITY, -INFINITY};
  set_child(b, node, slot, 0, lo, hi);
}

static uint32_t empty_node(builder_t *b)
{
  uint32_t line = alloc_lines(b, 1);
  for (int s = 0; s < 4; s++)
    write_empty_slot(b, line, s);
  return line;
}

static void chain_bounds(xrt_scene_t *scene)
{
  for (int a = 0; a < 3; a++) {
    scene->bounds_lo[a] = a < 2 ? -4.0f : 0.0f;
    scene->bounds_hi[a] = a < 2 ? 4.0f : 50.0f;
  }
}

/* A chain of nodes along +z. Each node enters all four children, nearest
   first: the next node of the chain, then three references that the walk
   pushes. Past the last node the walk takes its children and then pops the
   pushed references from the top. Every one of them is an empty node, which
   the walk leaves again at once, except one procedural leaf, which is the
   chain_candidate-th reference taken after the last node's line. With
   chain_push_at set, that reference is instead a node that pushes three
   more empty nodes and then takes the procedural leaf. */
static void build_chain(builder_t *b, xrt_scene_t *scene)
{
  int length = (int)xrt_cfg_num(b->cfg, "chain_length", 6);
  int candidate = (int)xrt_cfg_num(b->cfg, "chain_candidate", 0);
  int push_at = (int)xrt_cfg_num(b->cfg, "chain_push_at", -1);
  if (length < 1)
    length = 1;

  uint32_t empty = empty_node(b);

  /* the extra node, if any, is the last line */
  int count = length + (push_at >= 0);
  uint32_t *nodes = malloc(count * sizeof *nodes);
  uint32_t (*refs)[4] = malloc(count * sizeof *refs);
  for (int i = 0; i < count; i++) {
    nodes[i] = alloc_lines(b, 1);
    note_node(b, nodes[i], i);
  }
  for (int i = 0; i < count; i++)
    for (int s = 0; s < 4; s++)
      refs[i][s] = (s == 0 && i + 1 < length) ? nodes[i + 1] : empty;

  /* references in the order the walk takes them after the last node */
  uint32_t leaf = (2u << 30) | (b->procedural_next++ & 0x3FFFFFFF);
  uint32_t special = leaf;
  if (push_at >= 0) {
    refs[length][0] = leaf;
    special = nodes[length];
    candidate = push_at;
  }
  if (candidate >= 0 && candidate < 1 + 3 * length) {
    if (candidate < 4)
      refs[length - 1][candidate] = special;
    else
      refs[length - 2 - (candidate - 4) / 3][1 + (candidate - 4) % 3] = special;
  }

  for (int i = 0; i < count; i++) {
    for (int s = 0; s < 4; s++)
      write_slot(b, nodes[i], s, refs[i][s], 4.0f);
    fill_random(b, line_ptr(b, nodes[i]) + 112, 16);
  }

  scene->tlas_root = nodes[0];
  chain_bounds(scene);
  free(nodes);
  free(refs);
}

/* LOOP AND DEEP CHAINS */

/* A loop of loop_length nodes after loop_lead nodes that only lead into it.
   Each loop node's nearest child is the next loop node, and the last one
   points back at the first, an ancestor. A trip around the loop pushes
   loop_pushes entries (at most three a node), spread over the loop nodes. */
static void build_loop(builder_t *b, xrt_scene_t *scene)
{
  int lead = (int)xrt_cfg_num(b->cfg, "loop_lead", 0);
  int length = (int)xrt_cfg_num(b->cfg, "loop_length", 2);
  int pushes = (int)xrt_cfg_num(b->cfg, "loop_pushes", 1);
  if (length < 1)
    length = 1;
  if (pushes > 3 * length)
    pushes = 3 * length;

  uint32_t empty = empty_node(b);
  int count = lead + length;
  uint32_t *nodes = malloc(count * sizeof *nodes);
  for (int i = 0; i < count; i++) {
    nodes[i] = alloc_lines(b, 1);
    note_node(b, nodes[i], i);
  }
  for (int i = 0; i < count; i++) {
    uint32_t next = i + 1 < count ? nodes[i + 1] : nodes[lead];
    int own = 0;
    if (i >= lead) {
      int k = i - lead;
      own = pushes * (k + 1) / length - pushes * k / length;
    }
    write_slot(b, nodes[i], 0, next, 4.0f);
    for (int s = 1; s < 4; s++) {
      if (s <= own)
        write_slot(b, nodes[i], s, empty, 4.0f);
      else
        write_empty_slot(b, nodes[i], s);
    }
    fill_random(b, line_ptr(b, nodes[i]) + 112, 16);
  }
  scene->tlas_root = nodes[0];
  chain_bounds(scene);
  free(nodes);
}

/* Two triangles across the chain: a non-opaque one at z = 30 and an opaque
   one at z = 40. */
static uint32_t deep_leaf(builder_t *b)
{
  uint32_t line = alloc_lines(b, 1);
  for (int i = 0; i < 2; i++) {
    float z = i ? 40.0f : 30.0f;
    float v[3][3] = {{-20.0f, -20.0f, z}, {20.0f, -20.0f, z}, {0.0f, 20.0f, z}};
    item_t item;
    tri_item(&item, v, 0xD0000 + i, i ? 1 : 0);
    write_tri(b, line_ptr(b, line) + 64 * i, &item);
  }
  b->scene->num_triangles += 2;
  return (1u << 30) | (1u << 28) | line;
}

/* A chain of deep_length nodes without any loop. Each node's nearest child
   is the next node, and slots 1 to deep_pushes are pushed. The first
   deep_wide of them span the chain's whole width and the rest only x <= 0,
   so rays that meet x <= 0 push deep_pushes entries a node and the others
   deep_wide. The pushed children are empty nodes, except on the deep_proc
   nodes from deep_proc_first on, where they are procedural leaves numbered
   0x100 x node + slot, so the candidates show which pushes were kept. The
   last node's nearest child is the end: a triangle leaf, or with
   deep_instance set an instance whose BLAS root enters the same leaf and
   pushes three procedural leaves. */
static void build_deep(builder_t *b, xrt_scene_t *scene)
{
  int length = (int)xrt_cfg_num(b->cfg, "deep_length", 100);
  int proc_first = (int)xrt_cfg_num(b->cfg, "deep_proc_first", 0);
  int proc_count = (int)xrt_cfg_num(b->cfg, "deep_proc", 0);
  int instance = (int)xrt_cfg_num(b->cfg, "deep_instance", 0);
  int pushes = (int)xrt_cfg_num(b->cfg, "deep_pushes", 3);
  int wide = (int)xrt_cfg_num(b->cfg, "deep_wide", 1);
  if (length < 1)
    length = 1;

  uint32_t empty = empty_node(b);
  uint32_t leaf = deep_leaf(b);
  uint32_t end = leaf;
  if (instance) {
    uint32_t blas_root = alloc_lines(b, 1);
    note_node(b, blas_root, length);
    write_slot(b, blas_root, 0, leaf, 4.0f);
    for (int s = 1; s < 4; s++)
      write_slot(b, blas_root, s, (2u << 30) | (0xB00u + s), 4.0f);
    fill_random(b, line_ptr(b, blas_root) + 112, 16);

    uint32_t record_line = alloc_lines(b, 1);
    uint8_t *record = line_ptr(b, record_line);
    float identity[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
    for (int k = 0; k < 12; k++)
      wrf(&record[4 * k], identity[k]);
    wr32(&record[48], blas_root);
    record[52] = 0xFF;
    record[53] = 0;
    fill_random(b, &record[54], 2);
    record[56] = 0x5A;
    record[57] = 0x11;
    record[58] = 0x03;
    fill_random(b, &record[59], 5);
    fill_random(b, &record[64], 64);
    end = (3u << 30) | (record_line * 2);
    scene->num_instances = 1;
  }

  uint32_t *nodes = malloc(length * sizeof *nodes);
  for (int i = 0; i < length; i++) {
    nodes[i] = alloc_lines(b, 1);
    note_node(b, nodes[i], i);
  }
  for (int i = 0; i < length; i++) {
    int proc = i >= proc_first && i < proc_first + proc_count;
    write_slot(b, nodes[i], 0, i + 1 < length ? nodes[i + 1] : end, 4.0f);
    for (int s = 1; s < 4; s++) {
      if (s > pushes)
        write_empty_slot(b, nodes[i], s);
      else
        write_slot(b, nodes[i], s, proc ? (2u << 30) | (0x100u * i + s) : empty, s <= wide ? 4.0f : 0.0f);
    }
    fill_random(b, line_ptr(b, nodes[i]) + 112, 16);
  }
  scene->tlas_root = nodes[0];
  chain_bounds(scene);
  free(nodes);
}

/* WIDE CHAINS */

/* Lane s of a wide chain node spans z from s to 50, so lane 0 is the
   nearest child and lane 7 the farthest, as slot s of an FP32 chain node. */
static void wide_lane(lane_t *lane, int s, uint32_t ref, float x_hi)
{
  lane->ref = ref;
  lane->lo[0] = -4.0f;
  lane->lo[1] = -4.0f;
  lane->lo[2] = (float)s;
  lane->hi[0] = x_hi;
  lane->hi[1] = 4.0f;
  lane->hi[2] = 50.0f;
}

static uint32_t empty_wide_node(builder_t *b)
{
  lane_t lanes[8];
  memset(lanes, 0, sizeof lanes);
  uint32_t line = alloc_lines(b, 1);
  write_wide(b, line, lanes, 0);
  return line | XRT_NODE_WIDE;
}

/* The loop of build_loop in wide nodes, up to seven pushes a node */
static void build_wide_loop(builder_t *b, xrt_scene_t *scene)
{
  int lead = (int)xrt_cfg_num(b->cfg, "loop_lead", 0);
  int length = (int)xrt_cfg_num(b->cfg, "loop_length", 2);
  int pushes = (int)xrt_cfg_num(b->cfg, "loop_pushes", 1);
  if (length < 1)
    length = 1;
  if (pushes > 7 * length)
    pushes = 7 * length;

  uint32_t empty = empty_wide_node(b);
  int count = lead + length;
  uint32_t *nodes = malloc(count * sizeof *nodes);
  for (int i = 0; i < count; i++) {
    nodes[i] = alloc_lines(b, 1);
    note_node(b, nodes[i], i);
    b->node_wide[b->num_nodes - 1] = 1;
  }
  for (int i = 0; i < count; i++) {
    uint32_t next = (i + 1 < count ? nodes[i + 1] : nodes[lead]) | XRT_NODE_WIDE;
    int own = 0;
    if (i >= lead) {
      int k = i - lead;
      own = pushes * (k + 1) / length - pushes * k / length;
    }
    lane_t lanes[8];
    memset(lanes, 0, sizeof lanes);
    wide_lane(&lanes[0], 0, next, 4.0f);
    for (int s = 1; s <= own; s++)
      wide_lane(&lanes[s], s, empty, 4.0f);
    write_wide(b, nodes[i], lanes, (uint8_t)((2u << own) - 1));
  }
  scene->tlas_root = nodes[0] | XRT_NODE_WIDE;
  chain_bounds(scene);
  free(nodes);
}

/* The chain of build_deep in wide nodes: lanes 1 to deep_pushes (up to
   seven) are pushed, procedural ones numbered 0x100 x node + lane. With
   deep_instance set the BLAS root is wide too and pushes seven procedural
   leaves. */
static void build_wide_deep(builder_t *b, xrt_scene_t *scene)
{
  int length = (int)xrt_cfg_num(b->cfg, "deep_length", 100);
  int proc_first = (int)xrt_cfg_num(b->cfg, "deep_proc_first", 0);
  int proc_count = (int)xrt_cfg_num(b->cfg, "deep_proc", 0);
  int instance = (int)xrt_cfg_num(b->cfg, "deep_instance", 0);
  int pushes = (int)xrt_cfg_num(b->cfg, "deep_pushes", 7);
  int wide = (int)xrt_cfg_num(b->cfg, "deep_wide", 1);
  if (length < 1)
    length = 1;
  if (pushes > 7)
    pushes = 7;

  uint32_t empty = empty_wide_node(b);
  uint32_t leaf = deep_leaf(b);
  uint32_t end = leaf;
  if (instance) {
    uint32_t blas_root = alloc_lines(b, 1);
    note_node(b, blas_root, length);
    b->node_wide[b->num_nodes - 1] = 1;
    lane_t lanes[8];
    wide_lane(&lanes[0], 0, leaf, 4.0f);
    for (int s = 1; s < 8; s++)
      wide_lane(&lanes[s], s, (2u << 30) | (0xB00u + s), 4.0f);
    write_wide(b, blas_root, lanes, 0xFF);

    uint32_t record_line = alloc_lines(b, 1);
    uint8_t *record = line_ptr(b, record_line);
    float identity[12] = {1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0};
    for (int k = 0; k < 12; k++)
      wrf(&record[4 * k], identity[k]);
    wr32(&record[48], blas_root | XRT_NODE_WIDE);
    record[52] = 0xFF;
    record[53] = 0;
    record[56] = 0x5A;
    record[57] = 0x11;
    record[58] = 0x03;
    end = (3u << 30) | (record_line * 2);
    scene->num_instances = 1;
  }

  uint32_t *nodes = malloc(length * sizeof *nodes);
  for (int i = 0; i < length; i++) {
    nodes[i] = alloc_lines(b, 1);
    note_node(b, nodes[i], i);
    b->node_wide[b->num_nodes - 1] = 1;
  }
  for (int i = 0; i < length; i++) {
    int proc = i >= proc_first && i < proc_first + proc_count;
    lane_t lanes[8];
    memset(lanes, 0, sizeof lanes);
    wide_lane(&lanes[0], 0, i + 1 < length ? nodes[i + 1] | XRT_NODE_WIDE : end, 4.0f);
    for (int s = 1; s <= pushes; s++)
      wide_lane(&lanes[s], s, proc ? (2u << 30) | (0x100u * i + s) : empty, s <= wide ? 4.0f : 0.0f);
    write_wide(b, nodes[i], lanes, (uint8_t)((2u << pushes) - 1));
  }
  scene->tlas_root = nodes[0] | XRT_NODE_WIDE;
  chain_bounds(scene);
  free(nodes);
}

/* RESUME IN A LINE */

/* An FP32 root over two leaves along +z: leaf A, one line with non-opaque
   triangles at z = 5 (prim 1) and z = 6 (prim 2), and behind it leaf B with
   one opaque triangle at z = 20 (prim 3). A ray that ignores both candidates
   reads A's line a second time for prim 2. */
static void build_reread(builder_t *b, xrt_scene_t *scene)
{
  static const float z[3] = {5.0f, 6.0f, 20.0f};
  uint32_t leaf_a = alloc_lines(b, 1);
  uint32_t leaf_b = alloc_lines(b, 1);
  for (int i = 0; i < 3; i++) {
    float v[3][3] = {{-20.0f, -20.0f, z[i]}, {20.0f, -20.0f, z[i]}, {0.0f, 20.0f, z[i]}};
    item_t item;
    tri_item(&item, v, (uint32_t)i + 1, i == 2);
    write_tri(b, line_ptr(b, i < 2 ? leaf_a : leaf_b) + 64 * (i % 2), &item);
  }
  scene->num_triangles = 3;

  uint32_t root = alloc_lines(b, 1);
  note_node(b, root, 0);
  const float lo_a[3] = {-20.0f, -20.0f, 4.5f}, hi_a[3] = {20.0f, 20.0f, 6.5f};
  const float lo_b[3] = {-20.0f, -20.0f, 19.5f}, hi_b[3] = {20.0f, 20.0f, 20.5f};
  set_child(b, root, 0, (1u << 30) | (1u << 28) | leaf_a, lo_a, hi_a);
  set_child(b, root, 1, (1u << 30) | leaf_b, lo_b, hi_b);
  write_empty_slot(b, root, 2);
  write_empty_slot(b, root, 3);

  scene->tlas_root = root;
  memcpy(scene->bounds_lo, lo_a, sizeof lo_a);
  memcpy(scene->bounds_hi, hi_b, sizeof hi_b);
}

/* SCENE */

int xrt_scene_build(xrt_scene_t *scene, const xrt_cfg_t *cfg)
{
  memset(scene, 0, sizeof *scene);
  uint64_t rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0x9E3779B97F4A7C15ull + 12345;
  for (int i = 0; i < 4; i++)
    xrt_rand(&rng);
  builder_t b = {0};
  b.scene = scene;
  b.rng = &rng;
  b.cfg = cfg;
  b.pad = xrt_cfg_num(cfg, "pad", 1.0 / 65536);
  b.leaf_max = (int)xrt_cfg_num(cfg, "leaf_max", 4);
  b.procedural_next = 1000;
  b.branch = (int)xrt_cfg_num(cfg, "branch", 0);
  if (b.leaf_max < 1 || b.leaf_max > 4)
    b.leaf_max = 4;
  b.format_rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0xA0761D6478BD642Full + 4242;
  b.wide_mix = xrt_cfg_num(cfg, "wide_mix", 0.5);
  int tlas_format = parse_format(xrt_cfg_str(cfg, "tlas_format", "fp32"));
  b.orient_rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0xC2B2AE3D27D4EB4Full + 2718;
  double orient = xrt_cfg_num(cfg, "orient", 0);
  double tlas_orient = xrt_cfg_num(cfg, "tlas_orient", orient);
  double blas_orient = xrt_cfg_num(cfg, "blas_orient", orient);
  b.orient_flag_clear = xrt_cfg_num(cfg, "orient_flag_clear", 0);
  b.orient_kind = parse_orient_kind(xrt_cfg_str(cfg, "orient_kind", "pca"));
  b.orient_area = (int)xrt_cfg_num(cfg, "orient_area", 0);
  scene->expect_oriented_visits = (long)xrt_cfg_num(cfg, "expect_min_oriented", 0);

  const char *kind = xrt_cfg_str(cfg, "scene", "blas");
  const char *blas_kind = xrt_cfg_str(cfg, "blas_kind", "soup");
  scene->window_base = (uint64_t)xrt_cfg_num(cfg, "window_base", (double)0x812340000ull);

  /* line 0 stays unused, so a zero reference is never a real node */
  alloc_lines(&b, 1);

  if (!strcmp(kind, "chain")) {
    build_chain(&b, scene);
  } else if (!strcmp(kind, "loop")) {
    if (tlas_format == FORMAT_WIDE)
      build_wide_loop(&b, scene);
    else
      build_loop(&b, scene);
    scene->corrupt = 1;
  } else if (!strcmp(kind, "deep")) {
    if (tlas_format == FORMAT_WIDE)
      build_wide_deep(&b, scene);
    else
      build_deep(&b, scene);
  } else if (!strcmp(kind, "reread")) {
    build_reread(&b, scene);
  } else if (!strcmp(kind, "blas")) {
    blas_t blas = build_blas(&b, blas_kind, 0);
    b.orient = blas_orient;
    b.world_space = 1;
    blas.root = convert_tree(&b, blas.root, blas_format(cfg, 0));
    list_formats(&b);
    scene->tlas_root = blas.root;
    memcpy(scene->bounds_lo, blas.lo, sizeof blas.lo);
    memcpy(scene->bounds_hi, blas.hi, sizeof blas.hi);
    scene->num_blas = 1;
    scene->blas_lines = b.used_lines;
  } else {
    int num_blas = (int)xrt_cfg_num(cfg, "blas_count", 4);
    int num_inst = (int)xrt_cfg_num(cfg, "instances", 64);
    double bad_matrix = xrt_cfg_num(cfg, "bad_matrix", 0);
    double inst_flags = xrt_cfg_num(cfg, "inst_flags", 0);
    double mask_random = xrt_cfg_num(cfg, "mask_random", 0);
    double spacing = xrt_cfg_num(cfg, "spacing", 3.0);
    int world_tris = (int)xrt_cfg_num(cfg, "world_tris", 0);
    double motion = xrt_cfg_num(cfg, "motion", 0);
    int shape = parse_shape(xrt_cfg_str(cfg, "motion_shape", "mixed"));
    double mismatch = xrt_cfg_num(cfg, "motion_mismatch", 0);
    double line_share = xrt_cfg_num(cfg, "line_share", 0);
    blas_t *blas = malloc(num_blas * sizeof *blas);
    for (int i = 0; i < num_blas; i++)
      blas[i] = build_blas(&b, blas_kind, i);
    b.orient = blas_orient;
    for (int i = 0; i < num_blas; i++)
      blas[i].root = convert_tree(&b, blas[i].root, blas_format(cfg, i));
    scene->num_blas = num_blas;
    scene->blas_lines = b.used_lines;

    /* Motion draws have their own stream, so the instances keep their
       poses and every other draw whatever the motion keys say. */
    uint64_t motion_rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0xE7037ED1A0B428DBull + 999;
    int *motion_line = malloc((num_inst + 1) * sizeof *motion_line);
    int num_motion = 0;
    for (int i = 0; i < num_inst; i++)
      motion_line[i] = (motion > 0 && chance(&motion_rng, motion)) ? num_motion++ : -1;

    /* instance records, two a line, then the motion records, one a line */
    uint32_t record_line = alloc_lines(&b, (num_inst + 1) / 2);
    uint32_t motion_first = alloc_lines(&b, num_motion);
    item_t *items = malloc((3 * num_inst + world_tris + 8) * sizeof *items);
    float (*pose)[2][3] = malloc((num_inst + 1) * sizeof *pose);
    int side = (int)ceil(cbrt((double)num_inst));
    if (!strcmp(xrt_cfg_str(cfg, "layout", "cube"), "grid"))
      side = (int)ceil(sqrt((double)num_inst));
    for (int i = 0; i < num_inst; i++) {
      int which = xrt_rand(&rng) % num_blas;
      double r[3][3], s[3], t[3];
      random_rotation(&rng, r);
      for (int a = 0; a < 3; a++) {
        s[a] = uniform(&rng, 0.4, 1.2);
        if (chance(&rng, 0.2))
          s[a] = -s[a];
      }
      if (!strcmp(xrt_cfg_str(cfg, "layout", "cube"), "grid")) {
        t[0] = (i % side) * spacing + uniform(&rng, -0.3, 0.3);
        t[1] = (i / side) * spacing + uniform(&rng, -0.3, 0.3);
        t[2] = uniform(&rng, -0.5, 0.5);
      } else {
        t[0] = (i % side) * spacing + uniform(&rng, -0.5, 0.5);
        t[1] = ((i / side) % side) * spacing + uniform(&rng, -0.5, 0.5);
        t[2] = (i / (side * side)) * spacing + uniform(&rng, -0.5, 0.5);
      }
      float m[12];
      object_from_world(r, s, t, m);
      if (chance(&rng, bad_matrix)) {
        int how = xrt_rand(&rng) % 4;
        if (how == 0)
          m[xrt_rand(&rng) % 12] = xrt_f32(0x7FC00001u + (xrt_rand(&rng) & 0xFF));
        else if (how == 1)
          m[xrt_rand(&rng) % 12] = (xrt_rand(&rng) & 1) ? INFINITY : -INFINITY;
        else if (how == 2) {
          int row = xrt_rand(&rng) % 3;
          for (int j = 0; j < 3; j++)
            m[4 * row + j] = 0.0f;
        } else {
          /* two equal rows, an exactly singular matrix */
          for (int j = 0; j < 3; j++)
            m[4 + j] = m[j];
        }
      }

      uint32_t half = (uint32_t)i;
      uint8_t *record = line_ptr(&b, record_line + half / 2) + 64 * (half % 2);
      float m1[12];
      if (motion_line[i] >= 0) {
        motion_matrices(&motion_rng, shape, r, s, t, m, m1);
        record = line_ptr(&b, motion_first + motion_line[i]);
      }
      for (int k = 0; k < 12; k++)
        wrf(&record[4 * k], m[k]);
      wr32(&record[48], blas[which].root);
      record[52] = chance(&rng, mask_random) ? (uint8_t)(1u << (xrt_rand(&rng) % 8)) : 0xFF;
      record[53] = chance(&rng, inst_flags) ? (uint8_t)(xrt_rand(&rng) & 0x0F) : 0;
      if (chance(&rng, 0.5))
        record[53] |= (uint8_t)(xrt_rand(&rng) & 0xF0);
      fill_random(&b, &record[54], 2);
      uint32_t user_id = xrt_rand(&rng) & 0xFFFFFF;
      record[56] = user_id;
      record[57] = user_id >> 8;
      record[58] = user_id >> 16;
      fill_random(&b, &record[59], 5);

      item_t *item = &items[i];
      memset(item, 0, sizeof *item);
      item->kind = ITEM_INST;
      item->ref = (3u << 30) | (record_line * 2 + half);
      world_box(r, s, t, blas[which].lo, blas[which].hi, item->lo, item->hi);
      item_centroid(item);
      memcpy(pose[i][0], item->lo, sizeof item->lo);
      memcpy(pose[i][1], item->hi, sizeof item->hi);
      if (motion_line[i] < 0)
        continue;

      /* The static half keeps a copy of the record for references of the
         other kind. The bytes after M1 form the tail of a static record
         with M1, so the upper half also reads as an instance. */
      uint32_t line = motion_first + motion_line[i];
      memcpy(line_ptr(&b, record_line + half / 2) + 64 * (half % 2), record, 64);
      for (int k = 0; k < 12; k++)
        wrf(&record[64 + 4 * k], m1[k]);
      wr32(&record[112], blas[which].root);
      record[116] = chance(&motion_rng, mask_random) ? (uint8_t)(1u << (xrt_rand(&motion_rng) % 8))
                                                     : 0xFF;
      record[117] = chance(&motion_rng, inst_flags) ? (uint8_t)(xrt_rand(&motion_rng) & 0x0F) : 0;
      for (int k = 118; k < 128; k++)
        record[k] = (uint8_t)xrt_rand(&motion_rng);
      item->ref = (3u << 30) | XRT_INST_MOTION | line;
    }
    int count = num_inst;

    /* references of the other kind, and motion lines also reached as a
       record half and as a triangle line */
    for (int i = 0; i < num_inst && motion > 0; i++) {
      int other_kind = chance(&motion_rng, mismatch);
      if (other_kind && motion_line[i] < 0)
        items[i].ref = (3u << 30) | XRT_INST_MOTION | (record_line + i / 2);
      else if (other_kind)
        items[i].ref =
            (3u << 30) | (2 * (motion_first + motion_line[i]) + (xrt_rand(&motion_rng) & 1));
      if (other_kind || motion_line[i] >= 0)
        record_item_box(&b, &items[i], blas, num_blas, pose[i][0], pose[i][1]);
    }

    for (int i = 0; i < world_tris; i++) {
      float v[3][3], c[3];
      for (int a = 0; a < 3; a++)
        c[a] = (float)uniform(&rng, 0, side * spacing);
      for (int k = 0; k < 3; k++)
        for (int a = 0; a < 3; a++)
          v[k][a] = c[a] + (float)uniform(&rng, -0.6, 0.6);
      tri_item(&items[count++], v, next_prim_id(&b), 1);
    }
    for (int i = 0; i < num_inst && line_share > 0; i++) {
      if (motion_line[i] < 0 || !chance(&motion_rng, line_share))
        continue;
      uint32_t line = motion_first + motion_line[i];
      const uint8_t *data = line_ptr(&b, line);
      int finite = 1;
      for (int k = 0; k < 28; k++)
        finite &= isfinite(xrt_f32(data[4 * k] | data[4 * k + 1] << 8 | data[4 * k + 2] << 16 |
                                   (uint32_t)data[4 * k + 3] << 24)) || (k >= 12 && k < 16);
      if (!finite)
        continue;
      item_t *half_item = &items[count++];
      memset(half_item, 0, sizeof *half_item);
      half_item->kind = ITEM_INST;
      half_item->ref = (3u << 30) | (2 * line + (xrt_rand(&motion_rng) & 1));
      record_item_box(&b, half_item, blas, num_blas, pose[i][0], pose[i][1]);

      item_t *tri_line = &items[count++];
      memset(tri_line, 0, sizeof *tri_line);
      tri_line->kind = ITEM_REF;
      tri_line->ref = (1u << 30) | (1u << 28) | line;
      for (int a = 0; a < 3; a++) {
        tri_line->lo[a] = INFINITY;
        tri_line->hi[a] = -INFINITY;
      }
      for (int slot = 0; slot < 2; slot++)
        for (int k = 0; k < 3; k++)
          for (int a = 0; a < 3; a++) {
            const uint8_t *p = data + 64 * slot + 12 * k + 4 * a;
            float v = xrt_f32(p[0] | p[1] << 8 | p[2] << 16 | (uint32_t)p[3] << 24);
            tri_line->lo[a] = fminf(tri_line->lo[a], v);
            tri_line->hi[a] = fmaxf(tri_line->hi[a], v);
          }
      item_centroid(tri_line);
      scene->num_triangles += 2;
    }
    /* one item a TLAS leaf, so world triangles stay single too */
    int tlas_first_node = b.num_nodes;
    uint64_t lines_before = b.used_lines;
    float lo[3], hi[3];
    int saved_leaf = b.leaf_max, saved_branch = b.branch;
    b.leaf_max = 1;
    b.branch = (int)xrt_cfg_num(cfg, "tlas_branch", 4);
    /* Rays of a motion case aim at the box that the static scene of the
       same poses would have, so they are the rays of that scene. The
       static TLAS is built and dropped, and the real one starts from the
       same random state. */
    float pose_lo[3], pose_hi[3];
    if (motion > 0) {
      item_t *shadow = malloc((num_inst + world_tris + 1) * sizeof *shadow);
      memcpy(shadow, items, (num_inst + world_tris) * sizeof *shadow);
      for (int i = 0; i < num_inst; i++) {
        memcpy(shadow[i].lo, pose[i][0], sizeof shadow[i].lo);
        memcpy(shadow[i].hi, pose[i][1], sizeof shadow[i].hi);
        item_centroid(&shadow[i]);
      }
      uint64_t saved_rng = rng, saved_lines = b.used_lines;
      int saved_nodes = b.num_nodes, saved_tris = scene->num_triangles;
      int saved_boxes = b.num_leaf_boxes;
      build(&b, shadow, num_inst + world_tris, 0, pose_lo, pose_hi);
      memset(line_ptr(&b, (uint32_t)saved_lines), 0, (b.used_lines - saved_lines) * 128);
      rng = saved_rng;
      b.used_lines = saved_lines;
      b.num_nodes = saved_nodes;
      b.num_leaf_boxes = saved_boxes;
      scene->num_triangles = saved_tris;
      free(shadow);
    }
    scene->tlas_root = build(&b, items, count, 0, lo, hi);
    b.orient = tlas_orient;
    b.world_space = 1;
    scene->tlas_root = convert_tree(&b, scene->tlas_root, tlas_format);
    list_formats(&b);
    b.leaf_max = saved_leaf;
    b.branch = saved_branch;
    scene->tlas_lines = b.used_lines - lines_before + (num_inst + 1) / 2;
    if (motion > 0) {
      memcpy(lo, pose_lo, sizeof lo);
      memcpy(hi, pose_hi, sizeof hi);
    }
    memcpy(scene->bounds_lo, lo, sizeof lo);
    memcpy(scene->bounds_hi, hi, sizeof hi);
    scene->num_instances = num_inst;
    scene->record_line = record_line;
    (void)tlas_first_node;

    /* nested instances: a BLAS child or a BLAS root that is an instance */
    int nested = (int)xrt_cfg_num(cfg, "nested", 0);
    for (int n = 0; n < nested && num_inst > 0; n++) {
      uint32_t target = (3u << 30) | (record_line * 2 + xrt_rand(&rng) % num_inst);
      if (n % 2 == 0) {
        int pick = xrt_rand(&rng) % num_inst;
        uint8_t *record = line_ptr(&b, record_line + pick / 2) + 64 * (pick % 2);
        wr32(&record[48], target);
      } else {
        /* a BLAS node child, covering the BLAS */
        int candidates = 0;
        for (int k = 0; k < b.num_nodes; k++)
          if (b.node_lines[k] < record_line)
            candidates++;
        if (!candidates)
          continue;
        int pick = xrt_rand(&rng) % candidates;
        for (int k = 0; k < b.num_nodes; k++)
          if (b.node_lines[k] < record_line && pick-- == 0) {
            float clo[3] = {-2, -2, -2}, chi[3] = {2, 2, 2};
            corrupt_child(&b, k, target, clo, chi);
            break;
          }
      }
      scene->corrupt = 1;
    }
    free(items);
    free(blas);
    free(motion_line);
    free(pose);
  }

  /* layout: scene, spill area, a few spare lines */
  uint64_t scene_lines = b.used_lines;
  uint64_t scene_bytes = (scene_lines * 128 + 1023) & ~1023ull;
  scene->scene_bytes = scene_lines * 128;
  scene->spill_base = scene->window_base + scene_bytes;
  uint64_t window_bytes = scene_bytes + 256 * 1024 + 128 * (uint64_t)xrt_cfg_num(cfg, "spare_lines", 8);
  /* With spill_in_window set, the window ends that many bytes into the spill
     area, so the blocks past it lie outside. */
  double spill_in_window = xrt_cfg_num(cfg, "spill_in_window", -1);
  if (spill_in_window >= 0)
    window_bytes = scene_bytes + ((uint64_t)spill_in_window & ~127ull);
  scene->window_limit = scene->window_base + window_bytes;
  uint64_t window_lines = window_bytes / 128;
  if (window_bytes > b.capacity) {
    scene->image = realloc(scene->image, window_bytes);
    memset(scene->image + b.capacity, 0, window_bytes - b.capacity);
    b.capacity = window_bytes;
  }
  scene->oriented_lines = realloc(scene->oriented_lines, window_lines);
  memset(scene->oriented_lines + b.oriented_size, 0, window_lines - b.oriented_size);

  /* corruptions that need the window size */
  int loops = (int)xrt_cfg_num(cfg, "loops", 0);
  int window_refs = (int)xrt_cfg_num(cfg, "window_refs", 0);
  int nan_boxes = (int)xrt_cfg_num(cfg, "nan_boxes", 0);
  float big_lo[3], big_hi[3];
  for (int a = 0; a < 3; a++) {
    big_lo[a] = scene->bounds_lo[a] - 1;
    big_hi[a] = scene->bounds_hi[a] + 1;
  }
  for (int n = 0; n < loops && b.num_nodes > 1; n++) {
    /* a child of a deep node pointing back at the walk's root */
    int pick = 1 + xrt_rand(&rng) % (b.num_nodes - 1);
    uint32_t ancestor = (scene->tlas_root >> 30) == XRT_REF_NODE ? scene->tlas_root : node_ref(&b, 0);
    corrupt_child(&b, pick, ancestor, big_lo, big_hi);
    scene->corrupt = 1;
  }
  for (int n = 0; n < window_refs && b.num_nodes > 0; n++) {
    int pick = xrt_rand(&rng) % b.num_nodes;
    uint32_t ref;
    switch (n % 4) {
    case 0: ref = (uint32_t)(window_lines + xrt_rand(&rng) % 64); break;
    case 1: ref = 0x3FFFFFFFu; break;
    case 2: ref = (1u << 30) | (3u << 28) | (uint32_t)(window_lines - 1); break;
    default: ref = (3u << 30) | (uint32_t)(2 * window_lines + xrt_rand(&rng) % 8); break;
    }
    corrupt_child(&b, pick, ref, big_lo, big_hi);
    scene->corrupt = 1;
  }
  for (int n = 0; n < nan_boxes && b.num_nodes > 0; n++) {
    int pick = xrt_rand(&rng) % b.num_nodes;
    uint8_t *p = line_ptr(&b, b.node_lines[pick]);
    int slot = xrt_rand(&rng) % 4, field = xrt_rand(&rng) % 6;
    if (b.node_wide[pick])
      wr32(&p[4 * (field % 3)], 0x7FC00000u | (xrt_rand(&rng) & 0x3FFFFF));
    else
      wr32(&p[16 * field + 4 * slot], 0x7FC00000u | (xrt_rand(&rng) & 0x3FFFFF));
    scene->corrupt = 1;
  }
  corrupt_wide(&b, scene, window_lines);

  /* AXI read errors on node lines, never the root */
  int error_lines = (int)xrt_cfg_num(cfg, "error_lines", 0);
  int error_depth = (int)xrt_cfg_num(cfg, "error_depth", 0);
  int error_any = (int)xrt_cfg_num(cfg, "error_any", 0);
  scene->error_lines = malloc((error_lines + error_any + 2) * sizeof *scene->error_lines);
  for (int n = 0; n < error_lines && b.num_nodes > 1; n++) {
    int pick = 1 + xrt_rand(&rng) % (b.num_nodes - 1);
    if (error_depth > 0) {
      for (int tries = 0; tries < 1000 && b.node_depth[pick] < error_depth; tries++)
        pick = 1 + xrt_rand(&rng) % (b.num_nodes - 1);
    } else if (b.node_depth[pick] > 2 && chance(&rng, 0.7)) {
      /* shallow nodes have the most waiters */
      for (int k = 1; k < b.num_nodes; k++)
        if (b.node_depth[k] == 1 || b.node_depth[k] == 2) {
          pick = k;
          if (chance(&rng, 0.5))
            break;
        }
    }
    scene->error_lines[scene->num_error_lines++] = b.node_lines[pick];
  }
  /* one chosen node, by its place in the build order */
  int error_node = (int)xrt_cfg_num(cfg, "error_node", -1);
  if (error_node >= 0 && error_node < b.num_nodes)
    scene->error_lines[scene->num_error_lines++] = b.node_lines[error_node];
  /* any scene line: triangle lines and instance records too */
  for (int n = 0; n < error_any && scene_lines > 2; n++)
    scene->error_lines[scene->num_error_lines++] = 1 + xrt_rand(&rng) % (uint32_t)(scene_lines - 1);

  free(b.node_lines);
  free(b.node_depth);
  free(b.node_wide);
  free(b.absorbed);
  free(b.leaf_boxes);
  return 0;
}

void xrt_scene_free(xrt_scene_t *scene)
{
  free(scene->image);
  free(scene->error_lines);
  free(scene->targets);
  free(scene->oriented_lines);
  free(scene->planes);
  memset(scene, 0, sizeof *scene);
}

int xrt_scene_line_error(const xrt_scene_t *scene, uint32_t line)
{
  for (int i = 0; i < scene->num_error_lines; i++)
    if (scene->error_lines[i] == line)
      return 1;
  return 0;
}

int xrt_scene_read_line(void *context, uint32_t line, uint8_t data[128])
{
  const xrt_scene_t *scene = context;
  if (xrt_scene_line_error(scene, line))
    return 1;
  uint64_t offset = (uint64_t)line * 128;
  if (offset + 128 <= scene->window_limit - scene->window_base)
    memcpy(data, scene->image + offset, 128);
  else
    memset(data, 0, 128);
  return 0;
}

void xrt_scene_env(xrt_env_t *env, xrt_scene_t *scene, const xrt_cfg_t *cfg)
{
  memset(env, 0, sizeof *env);
  env->read_line = xrt_scene_read_line;
  env->context = scene;
  env->window_lines = (scene->window_limit - scene->window_base) / 128;
  env->visit_limit = (uint32_t)xrt_cfg_num(cfg, "visit_limit", 4096);
#ifdef XRT_RING_ONLY
  env->stack_limit = XRT_STACK_RING;
#else
  env->stack_limit = (int)xrt_cfg_num(cfg, "stack_limit", XRT_STACK_SPEC);
  if (env->stack_limit > XRT_MAX_STACK)
    env->stack_limit = XRT_MAX_STACK;
#endif
  env->shader_cmd = (int)xrt_cfg_num(cfg, "shader_cmd", -1);
}

uint32_t xrt_scene_spill_outside(const xrt_scene_t *scene, int slot)
{
  uint32_t outside = 0;
  for (int block = 0; block < 32; block++) {
    uint64_t addr = scene->spill_base + 1024 * (uint64_t)(slot & 0xFF) + 32 * (uint64_t)block;
    if (addr < scene->window_base || addr + 32 > scene->window_limit)
      outside |= 1u << block;
  }
  return outside;
}

/* RAYS */

static const uint16_t good_flags[] = {
    0,
    XRT_RF_FORCE_OPAQUE,
    XRT_RF_FORCE_NON_OPAQUE,
    XRT_RF_TERMINATE_ON_FIRST_HIT,
    XRT_RF_CULL_BACK,
    XRT_RF_CULL_FRONT,
    XRT_RF_CULL_OPAQUE,
    XRT_RF_CULL_NON_OPAQUE,
    XRT_RF_SKIP_TRIANGLES,
    XRT_RF_SKIP_PROCEDURAL,
    XRT_RF_FORCE_OPAQUE | XRT_RF_CULL_BACK | XRT_RF_TERMINATE_ON_FIRST_HIT,
    XRT_RF_CULL_FRONT | XRT_RF_SKIP_PROCEDURAL,
    XRT_RF_FORCE_NON_OPAQUE | XRT_RF_TERMINATE_ON_FIRST_HIT,
    XRT_RF_CULL_OPAQUE | XRT_RF_SKIP_TRIANGLES,
};

static float signed_zero(uint64_t *rng) { return (xrt_rand(rng) & 1) ? -0.0f : 0.0f; }

static void malform(xrt_ray_t *ray, uint64_t *rng)
{
  static const uint16_t bad_flags[] = {
      1u << 9, 1u << 15,
      XRT_RF_FORCE_OPAQUE | XRT_RF_FORCE_NON_OPAQUE,
      XRT_RF_FORCE_OPAQUE | XRT_RF_CULL_OPAQUE,
      XRT_RF_CULL_OPAQUE | XRT_RF_CULL_NON_OPAQUE,
      XRT_RF_FORCE_NON_OPAQUE | XRT_RF_CULL_NON_OPAQUE,
      XRT_RF_CULL_BACK | XRT_RF_CULL_FRONT,
      XRT_RF_SKIP_TRIANGLES | XRT_RF_SKIP_PROCEDURAL,
      XRT_RF_SKIP_TRIANGLES | XRT_RF_CULL_BACK,
      XRT_RF_SKIP_TRIANGLES | XRT_RF_CULL_FRONT,
  };
  float specials[] = {NAN, INFINITY, -INFINITY, xrt_f32(0xFFC00000u), xrt_f32(0x7F800001u)};
  int faults = chance(rng, 0.25) ? 2 : 1;
  for (int f = 0; f < faults; f++) {
    switch (xrt_rand(rng) % 6) {
    case 0:
      ray->origin[xrt_rand(rng) % 3] = specials[xrt_rand(rng) % 5];
      break;
    case 1:
      ray->dir[xrt_rand(rng) % 3] = specials[xrt_rand(rng) % 5];
      break;
    case 2:
      for (int a = 0; a < 3; a++)
        ray->dir[a] = signed_zero(rng);
      break;
    case 3:
      switch (xrt_rand(rng) % 6) {
      case 0: ray->tmin = NAN; break;
      case 1: ray->tmax = NAN; break;
      case 2: ray->tmin = -xrt_f32(1 + xrt_rand(rng) % 0x7F000000u); break;
      case 3: ray->tmin = 5.0f; ray->tmax = 4.0f; break;
      case 4: ray->tmin = INFINITY; ray->tmax = INFINITY; break;
      default: ray->tmin = 0.0f; ray->tmax = -0.5f; break;
      }
      break;
    case 4:
      ray->flags = bad_flags[xrt_rand(rng) % (sizeof bad_flags / sizeof bad_flags[0])];
      break;
    default:
      ray->mask = 0;
      break;
    }
  }
}

/* RAY TIMES */

enum { TIME_MIXED, TIME_ZERO, TIME_ONE, TIME_NEGZERO, TIME_HALF, TIME_RANDOM, TIME_MIRROR };

static int parse_time(const char *text)
{
  static const char *names[] = {"mixed", "zero", "one", "negzero", "half", "random", "mirror"};
  for (int k = 0; k < 7; k++)
    if (!strcmp(text, names[k]))
      return k;
  fprintf(stderr, "case file: unknown ray time '%s'\n", text);
  exit(2);
}

static float draw_time(uint64_t *rng, int kind)
{
  if (kind == TIME_MIXED) {
    int pick = (int)(xrt_rand(rng) % 8);
    kind = pick < 4 ? TIME_ZERO + pick : TIME_RANDOM;
  }
  switch (kind) {
  case TIME_ZERO: return 0.0f;
  case TIME_ONE: return 1.0f;
  case TIME_NEGZERO: return -0.0f;
  case TIME_HALF: return 0.5f;
  case TIME_MIRROR: return xrt_f32(0x3F000000u + (xrt_rand(rng) % 5) - 2);
  default: return (float)xrt_unit(rng);
  }
}

static float bad_time(uint64_t *rng)
{
  static const uint32_t values[] = {
      0x7FC00000u, 0xFFC00000u, 0x7F800001u, 0x7FBFFFFFu,  /* NaNs */
      0x7F800000u, 0xFF800000u,                            /* infinities */
      0x80000001u, 0xBF000000u, 0xBF800000u, 0xFF7FFFFFu,  /* below zero */
      0x3F800001u, 0x3FC00000u, 0x40000000u, 0x7F7FFFFFu,  /* above one */
  };
  return xrt_f32(values[xrt_rand(rng) % (sizeof values / sizeof values[0])]);
}

/* row . x - value, exactly unless the terms span more than binary128 */
static binary128_t plane_offset(const xrt_plane_t *plane, const float x[3])
{
  binary128_t sum = 0;
  for (int j = 0; j < 3; j++)
    sum += (binary128_t)plane->row[j] * (binary128_t)x[j];
  return sum / 16384 - (binary128_t)plane->value;
}

static binary128_t magnitude(binary128_t x) { return x < 0 ? -x : x; }

/* A ray from a point of an oriented child's plane. Most directions lie in
   the plane, row x w with small integers w, so the rotated component is
   exactly zero before rounding. World components that are zero get either
   sign. Where the row has a single entry of +-1, one direction in five
   makes the rotated component +-Ed, so that sL or sU is an exact zero. */
static void plane_ray(xrt_ray_t *ray, const xrt_scene_t *scene, uint64_t *rng, const float lo[3],
                      const float hi[3])
{
  const xrt_plane_t *plane = &scene->planes[xrt_rand(rng) % scene->num_planes];
  double point[3];
  for (int a = 0; a < 3; a++)
    point[a] = plane->anchor[a] + uniform(rng, -0.1, 0.1) * (hi[a] - lo[a]);

  /* onto the plane along the row's largest entry, then the nearest FP32 step */
  int big = 0;
  for (int j = 1; j < 3; j++)
    if (abs(plane->row[j]) > abs(plane->row[big]))
      big = j;
  for (int a = 0; a < 3; a++)
    ray->origin[a] = (float)point[a];
  if (plane->row[big]) {
    double miss = (double)plane_offset(plane, ray->origin);
    ray->origin[big] = (float)(point[big] - miss * 16384 / plane->row[big]);
    float best = ray->origin[big];
    binary128_t best_miss = magnitude(plane_offset(plane, ray->origin));
    float step = best;
    for (int k = 0; k < 8; k++) {
      step = nextafterf(step, k < 4 ? INFINITY : -INFINITY);
      if (k == 4)
        step = nextafterf(best, -INFINITY);
      ray->origin[big] = step;
      binary128_t off = magnitude(plane_offset(plane, ray->origin));
      if (off < best_miss) {
        best_miss = off;
        best = step;
      }
    }
    ray->origin[big] = best;
  }

  int style = xrt_rand(rng) % 5, unit = -1;
  for (int j = 0; j < 3; j++)
    if (abs(plane->row[j]) == 16384 && !plane->row[(j + 1) % 3] && !plane->row[(j + 2) % 3])
      unit = j;
  if (style == 4 && unit < 0)
    style = xrt_rand(rng) % 4;
  int w[3] = {0, 0, 0};
  while (style < 2 && !w[0] && !w[1] && !w[2])
    for (int a = 0; a < 3; a++)
      w[a] = (int)(xrt_rand(rng) % 7) - 3;
  for (int a = 0; a < 3; a++) {
    int b = (a + 1) % 3, c = (a + 2) % 3;
    if (style < 2)
      ray->dir[a] = (float)(plane->row[b] * w[c] - plane->row[c] * w[b]) / 16384.0f;
    else if (style == 2)
      ray->dir[a] = (float)plane->row[a] / 16384.0f;
    else if (style == 4)
      ray->dir[a] = a == unit                ? ((xrt_rand(rng) & 1) ? 0x1p-18f : -0x1p-18f)
                    : a == (unit + 1) % 3 ? (float)uniform(rng, 1, 1.99) * ((xrt_rand(rng) & 1) ? 1 : -1)
                                          : (float)uniform(rng, -1.99, 1.99);
    else
      ray->dir[a] = (float)(uniform(rng, lo[a], hi[a]) - ray->origin[a]);
  }
  if (style == 2 && (xrt_rand(rng) & 1))
    for (int a = 0; a < 3; a++)
      ray->dir[a] = -ray->dir[a];
  for (int a = 0; a < 3; a++)
    if (ray->dir[a] == 0.0f)
      ray->dir[a] = style == 1 ? signed_zero(rng) : 0.0f;
  if (ray->dir[0] == 0.0f && ray->dir[1] == 0.0f && ray->dir[2] == 0.0f)
    for (int a = 0; a < 3; a++)
      ray->dir[a] = (float)(uniform(rng, lo[a], hi[a]) - ray->origin[a]);
  ray->tmin = 0.0f;
  ray->flags = 0;
}

/* BOUNCE RAYS */

typedef struct {
  float (*tris)[3][3];
  int count, capacity;
  double sum[3];
} tri_list_t;

static void collect_tris(const xrt_scene_t *scene, uint32_t ref, tri_list_t *list, int depth)
{
  uint64_t lines = scene->scene_bytes / 128;
  int type = ref >> 30;
  if (depth > 64)
    return;
  if (type == XRT_REF_NODE) {
    uint32_t line = ref & XRT_NODE_LINE;
    if (!line || line >= lines)
      return;
    const uint8_t *data = scene->image + (uint64_t)line * 128;
    if (ref & XRT_NODE_WIDE) {
      xrt_wide_t node;
      xrt_wide_read(&node, data);
      for (int i = 0; i < 8; i++)
        if (node.valid & (1u << i))
          collect_tris(scene, node.ref[i], list, depth + 1);
    } else {
      for (int s = 0; s < 4; s++)
        if (!fp32_slot_empty(data, s)) {
          uint32_t child;
          memcpy(&child, &data[96 + 4 * s], 4);
          collect_tris(scene, child, list, depth + 1);
        }
    }
    return;
  }
  if (type != XRT_REF_TRI)
    return;
  int count = ((ref >> 28) & 3) + 1;
  uint32_t first = ref & 0x0FFFFFFF;
  for (int i = 0; i < count && first + i / 2 < lines; i++) {
    const uint8_t *slot = scene->image + (uint64_t)(first + i / 2) * 128 + 64 * (i % 2);
    float v[3][3];
    int finite = 1;
    for (int k = 0; k < 3; k++)
      for (int a = 0; a < 3; a++) {
        v[k][a] = rdf(&slot[12 * k + 4 * a]);
        finite &= isfinite(v[k][a]) != 0;
      }
    if (!finite)
      continue;
    if (list->count == list->capacity) {
      list->capacity = list->capacity ? 2 * list->capacity : 64;
      list->tris = realloc(list->tris, list->capacity * sizeof *list->tris);
    }
    memcpy(list->tris[list->count++], v, sizeof v);
    for (int k = 0; k < 3; k++)
      for (int a = 0; a < 3; a++)
        list->sum[a] += v[k][a];
  }
}

typedef struct {
  double corner[3][3];  /* world-space triangle */
  double normal[3];     /* unit, away from the instance's centre */
} patch_t;

/* A triangle of a random instance in world space. Returns 0 when none is found. */
static int draw_patch(const xrt_scene_t *scene, uint64_t *rng, tri_list_t *list, patch_t *patch)
{
  for (int tries = 0; tries < 1000; tries++) {
    int inst = (int)(xrt_rand(rng) % (uint32_t)scene->num_instances);
    const uint8_t *record =
        scene->image + (uint64_t)(scene->record_line + inst / 2) * 128 + 64 * (inst % 2);
    double m[12];
    for (int k = 0; k < 12; k++)
      m[k] = rdf(&record[4 * k]);
    double det = det3(m);
    if (!isfinite(det) || det == 0)
      continue;
    uint32_t root;
    memcpy(&root, &record[48], 4);
    list->count = 0;
    memset(list->sum, 0, sizeof list->sum);
    collect_tris(scene, root, list, 0);
    if (!list->count)
      continue;

    const float(*tri)[3] = list->tris[xrt_rand(rng) % (uint32_t)list->count];
    double object[3], centre[3], centroid[3] = {0, 0, 0};
    for (int k = 0; k < 3; k++) {
      for (int a = 0; a < 3; a++)
        object[a] = tri[k][a];
      world_point(m, object, det, patch->corner[k]);
    }
    for (int a = 0; a < 3; a++)
      object[a] = list->sum[a] / (3.0 * list->count);
    world_point(m, object, det, centre);

    double e1[3], e2[3], length = 0, facing = 0;
    for (int a = 0; a < 3; a++) {
      e1[a] = patch->corner[1][a] - patch->corner[0][a];
      e2[a] = patch->corner[2][a] - patch->corner[0][a];
      for (int k = 0; k < 3; k++)
        centroid[a] += patch->corner[k][a] / 3;
    }
    for (int a = 0; a < 3; a++) {
      patch->normal[a] = e1[(a + 1) % 3] * e2[(a + 2) % 3] - e1[(a + 2) % 3] * e2[(a + 1) % 3];
      length += patch->normal[a] * patch->normal[a];
    }
    length = sqrt(length);
    if (!(length > 0) || !isfinite(length))
      continue;
    for (int a = 0; a < 3; a++) {
      patch->normal[a] /= length;
      facing += patch->normal[a] * (centroid[a] - centre[a]);
    }
    if (facing < 0)
      for (int a = 0; a < 3; a++)
        patch->normal[a] = -patch->normal[a];
    return 1;
  }
  return 0;
}

static void triangle_point(uint64_t *rng, const double corner[3][3], double point[3])
{
  double u = xrt_unit(rng), v = xrt_unit(rng);
  if (u + v > 1) {
    u = 1 - u;
    v = 1 - v;
  }
  for (int a = 0; a < 3; a++)
    point[a] = corner[0][a] + u * (corner[1][a] - corner[0][a]) + v * (corner[2][a] - corner[0][a]);
}

/* Secondary rays in warps. The warps of a patch share a piece of one
   triangle no wider than the patch size, and every warp goes to a random
   place in the set, so the warps of a patch arrive apart. */
static void bounce_rays(xrt_rayset_t *set, const xrt_scene_t *scene, const xrt_cfg_t *cfg)
{
  uint64_t rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0x94D049BB133111EBull + 4099;
  int warp = (int)xrt_cfg_num(cfg, "bounce_warp", 32);
  int per_patch = (int)xrt_cfg_num(cfg, "bounce_warps_per_patch", 4);
  double patch_size = xrt_cfg_num(cfg, "bounce_patch_size", 0.25);
  double offset = xrt_cfg_num(cfg, "bounce_offset", 1e-3);
  if (warp < 1 || per_patch < 1 || !scene->num_instances) {
    fprintf(stderr, "case file: bounce rays need instances, bounce_warp and bounce_warps_per_patch\n");
    exit(2);
  }
  int warps = (set->count + warp - 1) / warp;
  int *place = malloc(warps * sizeof *place);
  for (int w = 0; w < warps; w++)
    place[w] = w;
  for (int w = warps - 1; w > 0; w--) {
    int k = (int)(xrt_rand(&rng) % (uint32_t)(w + 1));
    int t = place[w];
    place[w] = place[k];
    place[k] = t;
  }

  tri_list_t list = {0};
  for (int first = 0; first < warps; first += per_patch) {
    patch_t patch;
    if (!draw_patch(scene, &rng, &list, &patch)) {
      fprintf(stderr, "case file: no instance triangle for bounce rays\n");
      exit(2);
    }

    /* the triangle shrunk about a random point to the patch size */
    double centre[3], longest = 0;
    triangle_point(&rng, patch.corner, centre);
    for (int k = 0; k < 3; k++) {
      double edge = 0;
      for (int a = 0; a < 3; a++) {
        double d = patch.corner[(k + 1) % 3][a] - patch.corner[k][a];
        edge += d * d;
      }
      longest = fmax(longest, sqrt(edge));
    }
    double shrink = longest > patch_size ? patch_size / longest : 1;
    double across[3], along[3];
    normal_pair(patch.normal, across, along);

    for (int w = first; w < first + per_patch && w < warps; w++)
      for (int lane = 0; lane < warp; lane++) {
        int i = place[w] * warp + lane;
        if (i >= set->count)
          break;
        xrt_ray_t *ray = &set->rays[i];
        double point[3];
        triangle_point(&rng, patch.corner, point);
        double r = sqrt(xrt_unit(&rng)), phi = 2 * M_PI * xrt_unit(&rng);
        double up = sqrt(1 - r * r);
        for (int a = 0; a < 3; a++) {
          double p = centre[a] + shrink * (point[a] - centre[a]) + offset * patch.normal[a];
          ray->origin[a] = (float)p;
          ray->dir[a] = (float)(r * cos(phi) * across[a] + r * sin(phi) * along[a] +
                                up * patch.normal[a]);
        }
      }
  }
  free(list.tris);
  free(place);
}

/* ORIGIN CELLS */

/* The key origin_cells = n moves every ray's origin into one of n cells of
   2^origin_cell_exp on each axis, counted from the cell of the scene's lower
   corner, and the ray keeps aiming at the point it aimed at. The cells are
   drawn from their own stream. */
static void cell_origins(xrt_rayset_t *set, const xrt_scene_t *scene, const xrt_cfg_t *cfg)
{
  int cells = (int)xrt_cfg_num(cfg, "origin_cells", 0);
  if (cells <= 0)
    return;
  double size = ldexp(1.0, (int)xrt_cfg_num(cfg, "origin_cell_exp", 0));
  uint64_t rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0x9E3779B97F4A7C15ull + 4242;
  for (int i = 0; i < set->count; i++) {
    xrt_ray_t *ray = &set->rays[i];
    int finite = 1;
    for (int a = 0; a < 3; a++)
      finite &= isfinite(ray->origin[a]) && isfinite(ray->dir[a]);
    if (!finite)
      continue;
    for (int a = 0; a < 3; a++) {
      double target = (double)ray->origin[a] + ray->dir[a];
      double cell = floor(scene->bounds_lo[a] / size) + xrt_rand(&rng) % (uint32_t)cells;
      ray->origin[a] = (float)((cell + uniform(&rng, 0.05, 0.95)) * size);
      ray->dir[a] = (float)(target - ray->origin[a]);
    }
  }
}

/* BIN ORDER ROUNDS */

/* An origin component for the bin key tests: a value at or next to a cell
   edge of 2^cell_exp, a signed zero, a subnormal, a huge value, or one drawn
   inside cells -6 to 5. Every value is finite. */
static float bin_origin(uint64_t *rng, int cell_exp, double edge_chance)
{
  static const uint32_t fixed[] = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x007FFFFFu, 0x807FFFFFu,
      0x00800000u, 0x80800000u, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x7F000000u, 0xFF000000u,
      0x3F800000u, 0xBF800000u, 0x4B800001u, 0xCB800001u};
  double cell_size = ldexp(1.0, cell_exp);
  if (chance(rng, edge_chance)) {
    int pick = (int)(xrt_rand(rng) % 24);
    if (pick < 16)
      return xrt_f32(fixed[pick]);

    /* k cells from zero, exactly on the edge or one ulp below it */
    double k = (double)((int)(xrt_rand(rng) % 9) - 4);
    float edge = (float)(k * cell_size);
    if (!isfinite(edge))
      edge = k > 0 ? FLT_MAX : -FLT_MAX;
    if (pick >= 20)
      edge = nextafterf(edge, -INFINITY);
    return isfinite(edge) ? edge : -FLT_MAX;
  }
  double cell = (double)((int)(xrt_rand(rng) % 12) - 6);
  float value = (float)((cell + uniform(rng, 0.0, 1.0)) * cell_size);
  return isfinite(value) ? value : (cell < 0 ? -FLT_MAX : FLT_MAX);
}

/* ray_kind = bin_order: bin_rounds rounds, each of 256 rays that take every
   slot and hold it on a candidate, then bin_round_K_rays rays that wait in the
   bin buffer (no more than 256 of them good), then bin_round_K_tail
   malformed rays that wait for a free entry. Every good ray has a procedural root, so it answers with a candidate
   as soon as it takes a slot and reads no memory. */
static void bin_order_rays(xrt_rayset_t *set, const xrt_cfg_t *cfg)
{
  uint64_t rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0x9FB21C651E98DF25ull + 5151;
  int rounds = (int)xrt_cfg_num(cfg, "bin_rounds", 1);
  int count = 0;
  char key[32];
  for (int round = 1; round <= rounds; round++) {
    snprintf(key, sizeof key, "bin_round_%d_rays", round);
    count += XRT_BIN_FILL + (int)xrt_cfg_num(cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_tail", round);
    count += (int)xrt_cfg_num(cfg, key, 0);
  }
  set->rays = calloc(count, sizeof *set->rays);
  set->count = count;

  int i = 0;
  for (int round = 1; round <= rounds; round++) {
    snprintf(key, sizeof key, "bin_round_%d_rays", round);
    int tests = (int)xrt_cfg_num(cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_tail", round);
    int tail = (int)xrt_cfg_num(cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_origin_exp", round);
    int cell_exp = (int)xrt_cfg_num(cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_edges", round);
    double edges = xrt_cfg_num(cfg, key, 0.3);
    snprintf(key, sizeof key, "bin_round_%d_repeat", round);
    double repeat = xrt_cfg_num(cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_malformed", round);
    double malformed = xrt_cfg_num(cfg, key, 0);
    int good = 0;
    for (int k = 0; k < XRT_BIN_FILL + tests + tail; k++, i++) {
      xrt_ray_t *ray = &set->rays[i];
      ray->tag = (uint16_t)i;
      ray->tlas_root = (2u << 30) | (uint32_t)i;
      ray->tmax = INFINITY;
      ray->mask = 0xFF;
      ray->time = 0.5f;

      /* the fill rays key to bin 63 in both cell modes, for every CELL_EXP */
      if (k < XRT_BIN_FILL) {
        for (int a = 0; a < 3; a++) {
          ray->origin[a] = -xrt_f32(1);
          ray->dir[a] = -1.0f;
        }
        continue;
      }
      if (k >= XRT_BIN_FILL + tests) {
        ray->origin[xrt_rand(&rng) % 3] = NAN;
        ray->dir[0] = 1.0f;
        continue;
      }

      if (k > XRT_BIN_FILL && chance(&rng, repeat)) {
        memcpy(ray->origin, ray[-1].origin, sizeof ray->origin);
      } else {
        for (int a = 0; a < 3; a++)
          ray->origin[a] = bin_origin(&rng, cell_exp, edges);
      }
      for (int a = 0; a < 3; a++) {
        float size = (float)uniform(&rng, 0.1, 1.0);
        ray->dir[a] = chance(&rng, 0.15) ? 0.0f : size;
        if (xrt_rand(&rng) & 1)
          ray->dir[a] = -ray->dir[a];
      }
      if (ray->dir[0] == 0 && ray->dir[1] == 0 && ray->dir[2] == 0)
        ray->dir[2] = xrt_bits(ray->dir[2]) >> 31 ? -1.0f : 1.0f;
      if (chance(&rng, malformed))
        malform(ray, &rng);

      /* the buffer holds 256, so a round has no more good rays than that */
      if (!xrt_intake_status(ray) && ++good > XRT_BIN_FILL)
        ray->origin[0] = NAN;
    }
  }
}

void xrt_rays_build(xrt_rayset_t *set, const xrt_scene_t *scene, const xrt_cfg_t *cfg)
{
  if (!strcmp(xrt_cfg_str(cfg, "ray_kind", "random"), "bin_order")) {
    bin_order_rays(set, cfg);
    return;
  }

  /* times come from their own stream, so the other draws of every ray
     stay as they were before rays had a time */
  uint64_t time_rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0x8EBC6AF09C88C6E3ull + 31337;
  int time_kind = parse_time(xrt_cfg_str(cfg, "ray_time", "mixed"));
  double bad_times = xrt_cfg_num(cfg, "bad_time", 0);
  uint64_t rng = (uint64_t)xrt_cfg_num(cfg, "seed", 1) * 0xD1B54A32D192ED03ull + 777;
  for (int i = 0; i < 4; i++)
    xrt_rand(&rng);
  int count = (int)xrt_cfg_num(cfg, "rays", 256);
  const char *kind = xrt_cfg_str(cfg, "ray_kind", "random");
  double malformed = xrt_cfg_num(cfg, "malformed", 0);
  double flag_chance = xrt_cfg_num(cfg, "ray_flags", 0.3);
  double mask_random = xrt_cfg_num(cfg, "ray_mask_random", 0.2);
  double tmax_finite = xrt_cfg_num(cfg, "tmax_finite", 0.3);
  double procedural_root = xrt_cfg_num(cfg, "procedural_root", 0);
  double first_hit = xrt_cfg_num(cfg, "chain_first_hit", 0);
  double mask_zero = xrt_cfg_num(cfg, "ray_mask_zero", 0);
  set->rays = calloc(count, sizeof *set->rays);
  set->count = count;

  float lo[3], hi[3], extent = 0;
  for (int a = 0; a < 3; a++) {
    lo[a] = scene->bounds_lo[a];
    hi[a] = scene->bounds_hi[a];
    extent = fmaxf(extent, hi[a] - lo[a]);
  }
  if (!strcmp(kind, "bounce"))
    bounce_rays(set, scene, cfg);

  for (int i = 0; i < count; i++) {
    xrt_ray_t *ray = &set->rays[i];
    ray->tag = (uint16_t)i;
    ray->tlas_root = scene->tlas_root;
    ray->mask = chance(&rng, mask_random) ? (uint8_t)(1 + xrt_rand(&rng) % 255) : 0xFF;
    ray->flags = chance(&rng, flag_chance)
                     ? good_flags[xrt_rand(&rng) % (sizeof good_flags / sizeof good_flags[0])]
                     : 0;
    ray->tmin = chance(&rng, 0.7) ? 0.0f : (float)uniform(&rng, 0, 0.2 * extent);
    ray->tmax = INFINITY;
    ray->time = draw_time(&time_rng, time_kind);
    if (bad_times > 0 && chance(&time_rng, bad_times))
      ray->time = bad_time(&time_rng);

    if (!strcmp(kind, "watertight") && scene->num_targets) {
      /* from outside, through a vertex or an edge point, within 60 degrees
         of the surface normal so the ray enters the closed mesh there */
      const float *target = scene->targets[xrt_rand(&rng) % scene->num_targets];
      double n[3], l = 0;
      for (int a = 0; a < 3; a++) {
        n[a] = target[a] - scene->mesh_center[a];
        l += n[a] * n[a];
      }
      l = sqrt(l);
      double o[3], jl = 0, j[3];
      for (int a = 0; a < 3; a++) {
        j[a] = uniform(&rng, -1, 1);
        jl += j[a] * j[a];
      }
      jl = sqrt(jl);
      double distance = uniform(&rng, 0.5, 4);
      for (int a = 0; a < 3; a++)
        o[a] = target[a] + distance * (n[a] / l + 0.5 * j[a] / jl);
      for (int a = 0; a < 3; a++) {
        ray->origin[a] = (float)o[a];
        ray->dir[a] = (float)(target[a] - ray->origin[a]);
      }
      ray->tmin = 0.0f;
      ray->flags = chance(&rng, 0.3) ? XRT_RF_CULL_BACK : 0;
    } else if (!strcmp(kind, "chain")) {
      /* along +z through the chain, every ray on the same walk */
      ray->origin[0] = (float)uniform(&rng, -1, 1);
      ray->origin[1] = (float)uniform(&rng, -1, 1);
      ray->origin[2] = -10.0f;
      ray->dir[0] = (float)uniform(&rng, -0.02, 0.02);
      ray->dir[1] = (float)uniform(&rng, -0.02, 0.02);
      ray->dir[2] = 1.0f;
      ray->tmin = 0.0f;
      ray->mask = 0xFF;
      ray->flags = (uint16_t)xrt_cfg_num(cfg, "chain_flags", 0);
      if (first_hit > 0 && chance(&rng, first_hit))
        ray->flags |= XRT_RF_TERMINATE_ON_FIRST_HIT;
    } else if (!strcmp(kind, "reread")) {
      /* along +z through both leaves of the reread scene */
      ray->origin[0] = 0.1f;
      ray->origin[1] = -0.2f;
      ray->origin[2] = -1.0f;
      ray->dir[0] = 0.0f;
      ray->dir[1] = 0.0f;
      ray->dir[2] = 1.0f;
      ray->tmin = 0.0f;
      ray->mask = 0xFF;
      ray->flags = 0;
    } else if (!strcmp(kind, "planes")) {
      /* origins on integer slab planes, zero direction components of both signs */
      int size = (int)xrt_cfg_num(cfg, "grid", 6);
      for (int a = 0; a < 2; a++)
        ray->origin[a] = chance(&rng, 0.7) ? (float)(xrt_rand(&rng) % (size + 1))
                                           : (float)uniform(&rng, 0, size);
      ray->origin[2] = chance(&rng, 0.3) ? (float)(2 * (xrt_rand(&rng) % 3) + 2) : -1.0f;
      int style = xrt_rand(&rng) % 4;
      ray->dir[0] = signed_zero(&rng);
      ray->dir[1] = signed_zero(&rng);
      ray->dir[2] = (xrt_rand(&rng) & 1) ? 1.0f : 3.0f;
      if (style == 1)
        ray->dir[1] = (float)uniform(&rng, -0.5, 0.5);
      if (style == 2) {
        ray->dir[0] = (float)uniform(&rng, -0.5, 0.5);
        ray->dir[2] = signed_zero(&rng);
        ray->dir[1] = 1.0f;
      }
      if (style == 3 && chance(&rng, 0.5))
        ray->dir[2] = -ray->dir[2];
      ray->flags = 0;
    } else if (!strcmp(kind, "rotated_planes") && scene->num_planes) {
      plane_ray(ray, scene, &rng, lo, hi);
    } else if (!strcmp(kind, "bounce")) {
      ray->tmin = 0.0f;
    } else {
      /* origin around the scene, aimed at a point inside it */
      double grow = !strcmp(kind, "bench") ? 0.0 : 0.3;
      for (int a = 0; a < 3; a++) {
        double span = hi[a] - lo[a];
        ray->origin[a] = (float)uniform(&rng, lo[a] - grow * span, hi[a] + grow * span);
        double target = uniform(&rng, lo[a], hi[a]);
        ray->dir[a] = (float)(target - ray->origin[a]);
      }
      if (chance(&rng, 0.1)) {
        float scale = ldexpf(1.0f, (int)(xrt_rand(&rng) % 41) - 20);
        for (int a = 0; a < 3; a++)
          ray->dir[a] *= scale;
      }
      if (chance(&rng, 0.05))
        ray->dir[xrt_rand(&rng) % 3] = signed_zero(&rng);
      if (chance(&rng, tmax_finite))
        ray->tmax = ray->tmin + (float)uniform(&rng, 0.2, 1.5);
      if (!strcmp(kind, "bench"))
        ray->tmin = 0.0f;
    }

    if (chance(&rng, procedural_root)) {
      ray->tlas_root = (2u << 30) | (xrt_rand(&rng) & 0x3FFFFFFF);
      if (ray->flags & XRT_RF_SKIP_PROCEDURAL)
        ray->flags = 0;
    }
    if (mask_zero > 0 && chance(&rng, mask_zero))
      ray->mask = 0;
    /* A bad time is a seventh malformed kind. It replaces the drawn faults
       of one malformed ray in seven and joins them in one of eight others,
       where the order of Status codes decides. */
    if (chance(&rng, malformed)) {
      xrt_ray_t drawn = *ray;
      malform(ray, &rng);
      int pick = (int)(xrt_rand(&time_rng) % 56);
      if (pick < 8) {
        *ray = drawn;
        ray->time = bad_time(&time_rng);
      } else if (pick < 14) {
        ray->time = bad_time(&time_rng);
      }
    }
  }
  cell_origins(set, scene, cfg);
}

/* BRUTE FORCE */

static uint32_t rd32(const uint8_t *p)
{
  uint32_t value;
  memcpy(&value, p, 4);
  return value;
}

typedef struct {
  const xrt_env_t *env;
  const xrt_ray_t *ray;
  int hits;
  float t_min;
  int uncheckable;
} brute_t;

static int empty_child(const float lo[3], const float hi[3])
{
  for (int a = 0; a < 3; a++)
    if (!(xrt_bits(lo[a]) == 0x7F800000u && xrt_bits(hi[a]) == 0xFF800000u))
      return 0;
  return 1;
}

static void brute_ref(brute_t *bf, uint32_t ref, int blas, const xrt_consts_t *c, uint8_t inst_flags,
                      int depth)
{
  if (bf->uncheckable || depth > 64) {
    bf->uncheckable = 1;
    return;
  }
  uint8_t data[128];
  int type = ref >> 30;
  if (type == XRT_REF_PROC) {
    if (!(bf->ray->flags & XRT_RF_SKIP_PROCEDURAL))
      bf->uncheckable = 1;
    return;
  }
  if (type == XRT_REF_TRI && (bf->ray->flags & XRT_RF_SKIP_TRIANGLES))
    return;
  if (type == XRT_REF_NODE) {
    if (bf->env->read_line(bf->env->context, ref & XRT_NODE_LINE, data)) {
      bf->uncheckable = 1;
      return;
    }
    if (ref & XRT_NODE_WIDE) {
      xrt_wide_t node;
      xrt_wide_read(&node, data);
      for (int i = 0; i < 8 && xrt_wide_origin_ok(&node); i++)
        if (node.valid & (1u << i))
          brute_ref(bf, node.ref[i], blas, c, inst_flags, depth + 1);
      return;
    }
    for (int s = 0; s < 4; s++) {
      float lo[3], hi[3];
      for (int a = 0; a < 3; a++) {
        lo[a] = xrt_f32(rd32(&data[16 * a + 4 * s]));
        hi[a] = xrt_f32(rd32(&data[48 + 16 * a + 4 * s]));
      }
      if (empty_child(lo, hi))
        continue;
      brute_ref(bf, rd32(&data[96 + 4 * s]), blas, c, inst_flags, depth + 1);
    }
    return;
  }
  if (type == XRT_REF_TRI) {
    int count = ((ref >> 28) & 3) + 1;
    for (int i = 0; i < count; i++) {
      if (i % 2 == 0 &&
          bf->env->read_line(bf->env->context, (ref & 0x0FFFFFFF) + i / 2, data)) {
        bf->uncheckable = 1;
        return;
      }
      const uint8_t *tri = &data[64 * (i % 2)];
      float v[3][3];
      for (int k = 0; k < 3; k++)
        for (int a = 0; a < 3; a++)
          v[k][a] = xrt_f32(rd32(&tri[12 * k + 4 * a]));
      xrt_tri_result_t r;
      if (xrt_tri_test(c, v[0], v[1], v[2], rd32(&tri[40]), bf->ray->flags,
                       inst_flags, bf->ray->tmin, bf->ray->tmax, 0, &r)) {
        if (!r.opaque)
          bf->uncheckable = 1;
        if (bf->hits == 0 || r.t < bf->t_min)
          bf->t_min = r.t;
        bf->hits++;
      }
    }
    return;
  }
  if (blas) {
    bf->uncheckable = 1;
    return;
  }
  int motion = (ref & XRT_INST_MOTION) != 0;
  uint32_t offset = ref & XRT_INST_OFFSET;
  if (bf->env->read_line(bf->env->context, motion ? offset : offset >> 1, data)) {
    bf->uncheckable = 1;
    return;
  }
  const uint8_t *record = &data[(!motion && (offset & 1)) * 64];
  float m[12];
  for (int i = 0; i < 12; i++)
    m[i] = xrt_f32(rd32(&record[4 * i]));
  if (motion) {
    float m1[12];
    for (int i = 0; i < 12; i++)
      m1[i] = xrt_f32(rd32(&record[64 + 4 * i]));
    xrt_interpolate(m, m1, bf->ray->time, xrt_fsub(1.0f, bf->ray->time), m);
  }
  xrt_consts_t object;
  if (xrt_inst_transform(m, record[52], bf->ray, bf->ray->origin, bf->ray->dir, &object))
    return;
  brute_ref(bf, rd32(&record[48]), 1, &object, record[53], depth + 1);
}

int xrt_brute_force(const xrt_env_t *env, const xrt_ray_t *ray, float *t_min)
{
  brute_t bf = {env, ray, 0, 0, 0};
  xrt_consts_t world;
  xrt_consts(&world, ray->origin, ray->dir);
  uint32_t root = ray->tlas_root;
  int type = root >> 30;
  if (type == XRT_REF_TRI && (ray->flags & XRT_RF_SKIP_TRIANGLES))
    return 0;
  brute_ref(&bf, root, 0, &world, 0, 0);
  if (bf.uncheckable)
    return -1;
  *t_min = bf.t_min;
  return bf.hits;
}

/* SELF-CHECKS OVER A RAY SET */

typedef struct {
  const xrt_scene_t *scene;
  long oriented;
} oriented_count_t;

static void count_oriented(void *context, int kind, uint32_t line, int reread)
{
  oriented_count_t *count = context;
  const xrt_scene_t *scene = count->scene;
  (void)reread;
  if (kind == XRT_VISIT_BOX && scene->oriented_lines &&
      line < (scene->window_limit - scene->window_base) / 128 && scene->oriented_lines[line])
    count->oriented++;
}

int xrt_check_rays(const xrt_env_t *env, const xrt_scene_t *scene, const xrt_rayset_t *rays,
                   uint32_t seed, int require_hit, int verbose, xrt_stats_t *stats)
{
  int errors = 0;
  xrt_walk_t *w = calloc(1, sizeof *w);
  xrt_resp_t cands[64], final;
  xrt_env_t slot_env = *env;
  oriented_count_t oriented = {scene, 0};
  w->on_visit = count_oriented;
  w->visit_context = &oriented;
  for (int i = 0; i < rays->count; i++) {
    const xrt_ray_t *ray = &rays->rays[i];
    /* the unit picks the slots, so the self-check takes ray i to slot i mod 256 */
    slot_env.spill_outside = xrt_scene_spill_outside(scene, i % 256);
    int num = xrt_walk_ray(w, &slot_env, ray, seed, cands, 64, &final);
    if (w->fault != XRT_FAULT_NONE)
      stats->spill_faults++;
    stats->status[final.status]++;
    stats->candidates += num;
    stats->visits += w->visit_count[0] + w->visit_count[1] + w->visit_count[2];
    stats->wide_nodes += w->wide_nodes;
    stats->wide_inverted += w->wide_inverted;
    stats->wide_inverted_entered += w->wide_inverted_entered;
    stats->wide_entered |= w->wide_entered;
    stats->wide_events |= w->wide_events;
    stats->motion_records += w->motion_records;
    stats->motion_entered += w->motion_entered;
    stats->motion_bad += w->motion_bad;
    if (w->max_pushes > stats->max_pushes)
      stats->max_pushes = w->max_pushes;
    if (w->max_depth > stats->max_depth)
      stats->max_depth = w->max_depth;
    if (w->max_depth > XRT_STACK_RING)
      stats->spilling++;
    if (w->self_check_errors) {
      fprintf(stderr, "ray %d: %d box self-check errors\n", i, w->self_check_errors);
      errors++;
    }
    if (require_hit && !xrt_intake_status(ray) && final.status != XRT_HIT) {
      fprintf(stderr, "ray %d: passes through the closed mesh (%s)\n", i,
              xrt_status_name(final.status));
      errors++;
    }
    if (scene->corrupt || num > 0 || scene->num_error_lines)
      continue;
    if (final.status != XRT_HIT && final.status != XRT_MISS)
      continue;
    float t_min = 0;
    int hits = xrt_brute_force(env, ray, &t_min);
    if (hits < 0)
      continue;
    stats->brute_checked++;
    if (ray->flags & XRT_RF_TERMINATE_ON_FIRST_HIT) {
      if ((hits > 0) != (final.status == XRT_HIT)) {
        fprintf(stderr, "ray %d: first-hit walk %s but brute force finds %d hits\n", i,
                xrt_status_name(final.status), hits);
        errors++;
      }
      continue;
    }
    if (final.status == XRT_MISS && hits > 0) {
      fprintf(stderr, "ray %d: walk misses, brute force hits at t=%a (%d hits)\n", i, t_min, hits);
      errors++;
    } else if (final.status == XRT_HIT && (hits == 0 || final.fields.t != t_min)) {
      fprintf(stderr, "ray %d: walk hits at t=%a, brute force %d hits, closest t=%a\n", i,
              final.fields.t, hits, t_min);
      errors++;
    }
    if (verbose > 1)
      printf("ray %d %s t=%g visits=%u\n", i, xrt_status_name(final.status), final.fields.t,
             w->visits);
  }
  free(w);
  stats->oriented_visits += oriented.oriented;
  if (scene->num_oriented)
    printf("oriented nodes %d, %ld box visits of them, %d planes in world space\n",
           scene->num_oriented, oriented.oriented, scene->num_planes);
  if (oriented.oriented < scene->expect_oriented_visits) {
    fprintf(stderr, "%ld box visits of oriented nodes, at least %ld expected\n", oriented.oriented,
            scene->expect_oriented_visits);
    errors++;
  }
  return errors;
}
