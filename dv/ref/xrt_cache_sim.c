#include "xrt_scene.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SETS 64
#define WAYS 4
#define SLOTS 256
#define LATENCY 400
#define BEAT_BYTES 32
#define MAX_LEVELS 16

/* TRACES */

enum { K_TLAS, K_INST, K_BLAS, K_TRI, K_MOTION, KINDS };
enum { C_FIRST, C_EVICTED, C_RESUME, C_OTHER, CAUSES };

static const char *kind_name[KINDS] = {"TLAS node", "instance record", "BLAS node", "triangle line",
                                       "motion record"};
static const char *cause_name[CAUSES] = {"first reference", "after eviction", "after resume",
                                         "other"};

typedef struct {
  uint32_t line;
  uint8_t kind;
  uint8_t half;  /* the record's half of its line */
  uint8_t reread;
} access_t;

typedef struct {
  access_t *items;
  int count, capacity;
} trace_t;

typedef struct {
  trace_t *trace;
  const xrt_walk_t *walk;
} visit_context_t;

static void on_visit(void *context, int kind, uint32_t line, int reread)
{
  visit_context_t *v = context;
  trace_t *trace = v->trace;
  if (trace->count == trace->capacity) {
    trace->capacity = trace->capacity ? 2 * trace->capacity : 64;
    trace->items = realloc(trace->items, trace->capacity * sizeof *trace->items);
  }
  access_t *a = &trace->items[trace->count++];
  a->line = line;
  a->half = 0;
  a->reread = (uint8_t)reread;
  if (kind == XRT_VISIT_XFORM && (v->walk->next_ref & XRT_INST_MOTION)) {
    a->kind = K_MOTION;
  } else if (kind == XRT_VISIT_XFORM) {
    a->kind = K_INST;
    a->half = v->walk->next_ref & 1;
  } else if (kind == XRT_VISIT_TRI) {
    a->kind = K_TRI;
  } else {
    a->kind = v->walk->mode ? K_BLAS : K_TLAS;
  }
}

/* POLICY */

enum { INSTALL_MRU, INSTALL_LRU, INSTALL_NONE };

typedef struct {
  int inst_install;  /* where a record line goes */
  int inst_half;     /* read only the record's 64-byte half */
  int leaf_install;  /* where a bottom-level TLAS node goes */
  int pin_levels;    /* TLAS levels locked in the cache once installed */
  int mshr;          /* miss registers, 0 for unlimited */
  int loop;          /* cycles from a lookup to the ray's next ready */
  int front_end;     /* deliveries share the S2 slot with hits */
  int record_urgent; /* a record's deliveries go ahead of hits at once */
  int s1_fix;        /* a miss in S1 goes ahead beside an urgent delivery */
  int strict_merge;  /* a read is shared only by lookups of its own kind and bytes */
  int motion_install; /* motion records installed as whole lines */
} policy_t;

static int parse_install(const char *text, int *out)
{
  if (!strcmp(text, "mru"))
    *out = INSTALL_MRU;
  else if (!strcmp(text, "lru"))
    *out = INSTALL_LRU;
  else if (!strcmp(text, "none"))
    *out = INSTALL_NONE;
  else
    return 1;
  return 0;
}

/* CACHE */

typedef struct {
  uint8_t halves[SETS][WAYS];  /* valid halves, bit 0 the lower */
  uint8_t locked[SETS][WAYS];
  uint32_t line[SETS][WAYS];  /* the whole line number, so any set function works */
  int plru[SETS];  /* bit 0 root, bit 1 left pair, bit 2 right pair; a set bit points right */
} cache_t;

static void touch(cache_t *c, int set, int way)
{
  int bits = c->plru[set];
  if (way < 2) {
    bits |= 1;
    bits = (way == 0) ? (bits | 2) : (bits & ~2);
  } else {
    bits &= ~1;
    bits = (way == 2) ? (bits | 4) : (bits & ~4);
  }
  c->plru[set] = bits;
}

/* Points the tree at the way, so it is the next victim. */
static void demote(cache_t *c, int set, int way)
{
  int bits = c->plru[set];
  if (way < 2) {
    bits &= ~1;
    bits = (way == 1) ? (bits | 2) : (bits & ~2);
  } else {
    bits |= 1;
    bits = (way == 3) ? (bits | 4) : (bits & ~4);
  }
  c->plru[set] = bits;
}

static int victim(const cache_t *c, int set)
{
  for (int way = 0; way < WAYS; way++)
    if (!c->halves[set][way])
      return way;
  int bits = c->plru[set];
  int way = !(bits & 1) ? ((bits & 2) ? 1 : 0) : ((bits & 4) ? 3 : 2);
  if (!c->locked[set][way])
    return way;
  /* a locked victim passes to its pair, then to the other pair */
  if (!c->locked[set][way ^ 1])
    return way ^ 1;
  for (int other = (way ^ 2) & 2; other < ((way ^ 2) & 2) + 2; other++)
    if (!c->locked[set][other])
      return other;
  return -1;
}

static int hashed_sets;

/* Folding the upper line bits into the set spreads structures that repeat with the set count. */
static int set_of(uint32_t line)
{
  return hashed_sets ? (int)((line ^ (line >> 6) ^ (line >> 12)) % SETS) : (int)(line % SETS);
}

static int find(const cache_t *c, uint32_t line)
{
  int set = set_of(line);
  for (int way = 0; way < WAYS; way++)
    if (c->halves[set][way] && c->line[set][way] == line)
      return way;
  return -1;
}

/* LINE STATE */

enum { L_NEW, L_CACHED, L_EVICTED, L_UNCACHED };

typedef struct {
  uint8_t state;
  uint8_t level;  /* TLAS level, 0 the root */
  uint8_t is_leaf_node;
} line_info_t;

static line_info_t *info;

static void install(cache_t *c, const policy_t *p, uint32_t line, int kind, int halves)
{
  int set = set_of(line);
  int way = find(c, line);
  if (way >= 0) {
    c->halves[set][way] |= (uint8_t)halves;
    return;
  }
  int mode = INSTALL_MRU;
  if (kind == K_INST)
    mode = p->inst_install;
  else if (kind == K_MOTION)
    mode = p->motion_install ? INSTALL_MRU : INSTALL_NONE;
  else if (kind == K_TLAS && info[line].is_leaf_node)
    mode = p->leaf_install;
  if (mode == INSTALL_NONE) {
    info[line].state = L_UNCACHED;
    return;
  }
  way = victim(c, set);
  if (way < 0) {
    info[line].state = L_UNCACHED;
    return;
  }
  if (c->halves[set][way])
    info[c->line[set][way]].state = L_EVICTED;
  c->halves[set][way] = (uint8_t)halves;
  c->line[set][way] = line;
  c->locked[set][way] = kind == K_TLAS && info[line].level < p->pin_levels;
  info[line].state = L_CACHED;
  if (mode == INSTALL_LRU)
    demote(c, set, way);
  else
    touch(c, set, way);
}

/* TLAS LEVELS */

static uint32_t rd32(const uint8_t *p)
{
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static long tlas_nodes, tlas_wide_nodes;

static void mark_levels(const xrt_scene_t *scene, uint32_t ref, int level, long lines)
{
  if ((ref >> 30) != XRT_REF_NODE)
    return;
  uint32_t line = ref & XRT_NODE_LINE;
  if (line >= lines || level >= MAX_LEVELS || info[line].level <= level)
    return;
  if (info[line].level == MAX_LEVELS) {
    tlas_nodes++;
    tlas_wide_nodes += (ref & XRT_NODE_WIDE) != 0;
  }
  info[line].level = (uint8_t)level;
  const uint8_t *node = scene->image + (uint64_t)line * 128;
  uint32_t children[8];
  int count = 0;
  if (ref & XRT_NODE_WIDE) {
    xrt_wide_t wide;
    xrt_wide_read(&wide, node);
    for (int i = 0; i < 8; i++)
      if (wide.valid & (1u << i))
        children[count++] = wide.ref[i];
  } else {
    for (int i = 0; i < 4; i++)
      children[count++] = rd32(&node[96 + 4 * i]);
  }
  for (int i = 0; i < count; i++) {
    if ((children[i] >> 30) == XRT_REF_INST)
      info[line].is_leaf_node = 1;
    mark_levels(scene, children[i], level + 1, lines);
  }
}

/* PENDING READS */

typedef struct {
  uint32_t line;
  int halves;
  int kind;
  long issue;
  long arrival;
} pending_t;

/* EVENT QUEUE */

typedef struct {
  long time;
  long order;
  int slot;
} event_t;

typedef struct {
  event_t *items;
  int count, capacity;
} heap_t;

static int earlier(const event_t *a, const event_t *b)
{
  return a->time < b->time || (a->time == b->time && a->order < b->order);
}

static void heap_push(heap_t *h, event_t e)
{
  if (h->count == h->capacity) {
    h->capacity = h->capacity ? 2 * h->capacity : 512;
    h->items = realloc(h->items, h->capacity * sizeof *h->items);
  }
  int i = h->count++;
  h->items[i] = e;
  while (i > 0 && earlier(&h->items[i], &h->items[(i - 1) / 2])) {
    event_t t = h->items[i];
    h->items[i] = h->items[(i - 1) / 2];
    h->items[(i - 1) / 2] = t;
    i = (i - 1) / 2;
  }
}

static event_t heap_pop(heap_t *h)
{
  event_t top = h->items[0];
  h->items[0] = h->items[--h->count];
  int i = 0;
  for (;;) {
    int l = 2 * i + 1, r = l + 1, m = i;
    if (l < h->count && earlier(&h->items[l], &h->items[m]))
      m = l;
    if (r < h->count && earlier(&h->items[r], &h->items[m]))
      m = r;
    if (m == i)
      break;
    event_t t = h->items[i];
    h->items[i] = h->items[m];
    h->items[m] = t;
    i = m;
  }
  return top;
}

/* BUS TIMELINE */

typedef struct {
  int *busy;     /* beats on R a cycle */
  int *waiting;  /* change of the count of reads not yet arrived */
  long size;
} timeline_t;

static void timeline_grow(timeline_t *t, long need)
{
  if (need <= t->size)
    return;
  long size = t->size ? t->size : 1 << 18;
  while (size < need)
    size *= 2;
  t->busy = realloc(t->busy, size * sizeof *t->busy);
  t->waiting = realloc(t->waiting, size * sizeof *t->waiting);
  memset(t->busy + t->size, 0, (size - t->size) * sizeof *t->busy);
  memset(t->waiting + t->size, 0, (size - t->size) * sizeof *t->waiting);
  t->size = size;
}

/* Kind of a read for sharing: 0 a line, 1 and 2 a record half, 3 a motion record */
static int read_class(const policy_t *p, int kind, int halves)
{
  if (kind == K_MOTION)
    return 3;
  if (kind == K_INST && p->inst_half)
    return halves;
  return 0;
}

/* BIN BUFFER */

typedef struct {
  int mode, cell_exp, skip_limit, depth;
  const xrt_rayset_t *rays;
  int *key, *next;  /* per ray: its bin and the next ray of that bin */
  int head[XRT_BINS], tail[XRT_BINS], count[XRT_BINS], skip[XRT_BINS];
  int buffered, arrived;
  int input_valid, input_ray;
  int turn_active, turn_bin, current, choice, claimed_before;
  long released, bypassed, turns, written;
  long time;  /* the next cycle to run */
  long wait_sum, wait_max;
  long *accept_time;

  /* free slots in the order they were freed, each usable from the cycle after */
  int *free_slot;
  long *free_time;
  int free_head, free_tail;
} bins_t;

static int bin_choice(const bins_t *b)
{
  return xrt_bin_choice(b->count, b->skip, b->current, b->skip_limit);
}

static int bins_pending(const bins_t *b)
{
  return b->arrived < b->rays->count || b->input_valid || b->buffered;
}

static void bins_init(bins_t *b, const xrt_rayset_t *rays, int slots)
{
  b->rays = rays;
  b->key = calloc(rays->count, sizeof *b->key);
  b->next = calloc(rays->count, sizeof *b->next);
  b->accept_time = calloc(rays->count, sizeof *b->accept_time);
  for (int i = 0; i < rays->count; i++)
    b->key[i] = xrt_bin_key(b->mode, b->cell_exp, rays->rays[i].origin, rays->rays[i].dir);
  b->current = XRT_BINS - 1;
  b->choice = -1;
  b->free_slot = calloc(slots + 1, sizeof *b->free_slot);
  b->free_time = calloc(slots + 1, sizeof *b->free_time);
  for (int s = 0; s < slots; s++) {
    b->free_slot[s] = s;
    b->free_time[s] = -1;
  }
  b->free_tail = slots;
}

/* The ring has one entry more than there are slots, so it is never full. */
static void bins_slot_freed(bins_t *b, int slot, long time, int slots)
{
  b->free_slot[b->free_tail] = slot;
  b->free_time[b->free_tail] = time;
  b->free_tail = (b->free_tail + 1) % (slots + 1);
}

static int bins_slot_usable(const bins_t *b, long cycle)
{
  return b->free_head != b->free_tail && b->free_time[b->free_head] < cycle;
}

#define BYPASS XRT_BINS  /* release of the input stage, past the bins */

/* One cycle of the buffer. A release in cycle c takes a free slot, and the
   ray's first lookup is ready in c + 1. Returns 1 after a release. */
static int bins_cycle(bins_t *b, heap_t *ready, long *order, int *ray_of, int *position,
                      long *hit_time, int slots)
{
  long cycle = b->time++;
  int next_choice = bin_choice(b);
  int claimed = b->buffered + b->input_valid;
  int usable = bins_slot_usable(b, cycle);
  int released = -1;

  /* release: a turn in progress, a bypass or a new turn */
  if (b->turn_active) {
    if (usable)
      released = b->turn_bin;
  } else if (b->input_valid && !b->buffered && !b->claimed_before && usable) {
    released = BYPASS;
  } else if (!b->claimed_before && usable && b->choice >= 0) {
    int bin = b->choice;
    for (int other = 0; other < XRT_BINS; other++)
      if (other == bin)
        b->skip[other] = 0;
      else if (b->count[other] && b->skip[other] < 15)
        b->skip[other]++;
    b->turn_active = 1;
    b->turn_bin = bin;
    b->current = bin;
    b->turns++;
    released = bin;
  }

  /* the input stage enters its bin unless it was released at once */
  int ray = -1;
  if (released == BYPASS) {
    ray = b->input_ray;
    b->bypassed++;
    b->input_valid = 0;
  }
  if (b->input_valid) {
    int r = b->input_ray, bin = b->key[r];
    b->next[r] = -1;
    if (b->count[bin])
      b->next[b->tail[bin]] = r;
    else
      b->head[bin] = r;
    b->tail[bin] = r;
    b->count[bin]++;
    b->buffered++;
    b->written++;
    b->input_valid = 0;
  }
  if (released >= 0 && released != BYPASS) {
    ray = b->head[released];
    b->head[released] = b->next[ray];
    b->count[released]--;
    b->buffered--;
  }

  /* a ray appended to the turn's bin in this cycle keeps the turn going */
  if (ray >= 0) {
    b->released++;
    if (b->turn_active && (b->released % XRT_BIN_EPOCH == 0 || !b->count[b->turn_bin]))
      b->turn_active = 0;
    int slot = b->free_slot[b->free_head];
    b->free_head = (b->free_head + 1) % (slots + 1);
    ray_of[slot] = ray;
    position[slot] = 0;
    hit_time[slot] = -1;
    heap_push(ready, (event_t){cycle + 1, (*order)++, slot});
    long wait = cycle - b->accept_time[ray];
    b->wait_sum += wait;
    if (wait > b->wait_max)
      b->wait_max = wait;
  }
  b->claimed_before = ray >= 0;
  b->choice = next_choice;

  /* acceptance, one ray a cycle while an entry is unclaimed */
  if (b->arrived < b->rays->count && claimed < b->depth) {
    b->input_ray = b->arrived++;
    b->input_valid = 1;
    b->accept_time[b->input_ray] = cycle;
  }
  return ray >= 0;
}

/* Runs the buffer through the cycles before limit, or with limit < 0 until a
   ray is released, and returns 1 after a release. Cycles in which nothing
   can change are skipped. */
static int bins_advance(bins_t *b, long limit, heap_t *ready, long *order, int *ray_of,
                        int *position, long *hit_time, int slots)
{
  while (bins_pending(b) && (limit < 0 || b->time < limit)) {
    int can_accept = b->arrived < b->rays->count && b->buffered + b->input_valid < b->depth;
    if (!b->input_valid && !b->claimed_before && !can_accept && !bins_slot_usable(b, b->time) &&
        b->choice == bin_choice(b)) {
      if (b->free_head == b->free_tail) {
        if (limit < 0) {
          fprintf(stderr, "bin buffer: rays wait and no slot will be freed\n");
          exit(1);
        }
        b->time = limit;
        break;
      }
      long wake = b->free_time[b->free_head] + 1;
      b->time = (limit >= 0 && limit < wake) ? limit : wake;
      continue;
    }
    if (bins_cycle(b, ready, order, ray_of, position, hit_time, slots))
      return 1;
  }
  return 0;
}

/* MAIN */

static void usage(void)
{
  fprintf(stderr,
          "usage: xrt_cache_sim [options] CASE.cfg\n"
          "  --inst=mru|lru|none   record lines installed as most recent, as the next victim, or not\n"
          "  --inst-half           records read as their own 64-byte half (two beats)\n"
          "  --leaf=mru|lru        bottom-level TLAS nodes installed as most recent or next victim\n"
          "  --pin=N               the top N TLAS levels stay locked once installed\n"
          "  --hash                set index from line bits 5:0, 11:6 and 17:12 folded together\n"
          "  --mshr=N              miss registers (0 for unlimited, the default)\n"
          "  --loop=N              cycles from a lookup or an arrival to the next ready (50)\n"
          "  --front-end           each waiter's delivery takes the S2 slot that hits use, and the\n"
          "                        loop runs from S2 to the ray's next ready\n"
          "  --record-urgent       with --front-end, a record's deliveries go ahead of hits at once\n"
          "                        and hold S1; other deliveries do so after four cycles\n"
          "  --s1-fix              with --front-end, a miss in S1 goes ahead beside an urgent delivery\n"
          "  --strict-merge        a read is shared only by lookups of the same kind and bytes: a\n"
          "                        record half, a motion record or a node or triangle line\n"
          "  --motion-install      motion records (always read as whole lines) are installed\n"
          "  --bin=off|cell|cell-octant\n"
          "                        rays wait in a bin buffer and take free slots in the order of\n"
          "                        the bin rule, under BIN_CTRL.MODE OFF, CELL or CELL_OCTANT\n"
          "  --bin-cell-exp=N      BIN_CTRL.CELL_EXP, -128 to 127 (0)\n"
          "  --bin-skip=N          BIN_SKIP, 0 to 15 (8)\n"
          "  --bin-depth=N         bin buffer entries (256)\n");
}

static int parse_bin_mode(const char *text, int *out)
{
  if (!strcmp(text, "off"))
    *out = XRT_BIN_OFF;
  else if (!strcmp(text, "cell"))
    *out = XRT_BIN_CELL;
  else if (!strcmp(text, "cell-octant"))
    *out = XRT_BIN_CELL_OCTANT;
  else
    return 1;
  return 0;
}

int main(int argc, char **argv)
{
  policy_t policy = {INSTALL_MRU, 0, INSTALL_MRU, 0, 0, 50, 0, 0, 0, 0, 0};
  const char *path = NULL;
  bins_t bins = {0};
  int binning = 0;
  bins.skip_limit = 8;
  bins.depth = 256;
  for (int i = 1; i < argc; i++) {
    const char *arg = argv[i];
    int bad = 0;
    if (!strncmp(arg, "--inst=", 7))
      bad = parse_install(arg + 7, &policy.inst_install);
    else if (!strcmp(arg, "--hash"))
      hashed_sets = 1;
    else if (!strcmp(arg, "--inst-half"))
      policy.inst_half = 1;
    else if (!strncmp(arg, "--leaf=", 7))
      bad = parse_install(arg + 7, &policy.leaf_install) || policy.leaf_install == INSTALL_NONE;
    else if (!strncmp(arg, "--pin=", 6))
      policy.pin_levels = atoi(arg + 6);
    else if (!strncmp(arg, "--mshr=", 7))
      policy.mshr = atoi(arg + 7);
    else if (!strcmp(arg, "--front-end"))
      policy.front_end = 1;
    else if (!strcmp(arg, "--record-urgent"))
      policy.record_urgent = 1;
    else if (!strcmp(arg, "--s1-fix"))
      policy.s1_fix = 1;
    else if (!strcmp(arg, "--strict-merge"))
      policy.strict_merge = 1;
    else if (!strcmp(arg, "--motion-install"))
      policy.motion_install = 1;
    else if (!strncmp(arg, "--loop=", 7))
      bad = (policy.loop = atoi(arg + 7)) < 1;
    else if (!strncmp(arg, "--bin=", 6)) {
      bad = parse_bin_mode(arg + 6, &bins.mode);
      binning = 1;
    } else if (!strncmp(arg, "--bin-cell-exp=", 15))
      bad = (bins.cell_exp = atoi(arg + 15)) < -128 || bins.cell_exp > 127;
    else if (!strncmp(arg, "--bin-skip=", 11))
      bad = (bins.skip_limit = atoi(arg + 11)) < 0 || bins.skip_limit > 15;
    else if (!strncmp(arg, "--bin-depth=", 12))
      bad = (bins.depth = atoi(arg + 12)) < 1;
    else if (arg[0] != '-' && !path)
      path = arg;
    else
      bad = 1;
    if (bad) {
      fprintf(stderr, "bad option %s\n", arg);
      usage();
      return 2;
    }
  }
  if (!path) {
    usage();
    return 2;
  }
  if (binning && policy.front_end) {
    fprintf(stderr, "--bin is modelled without --front-end only\n");
    return 2;
  }

  xrt_cfg_t cfg;
  if (xrt_cfg_load(&cfg, path)) {
    fprintf(stderr, "cannot read %s\n", path);
    return 2;
  }
  xrt_scene_t scene;
  xrt_rayset_t rays;
  xrt_env_t env;
  xrt_scene_build(&scene, &cfg);
  xrt_rays_build(&rays, &scene, &cfg);
  xrt_scene_env(&env, &scene, &cfg);
  uint32_t seed = (uint32_t)xrt_cfg_num(&cfg, "seed", 1);

  long num_lines = (long)env.window_lines;
  info = calloc(num_lines, sizeof *info);
  for (long l = 0; l < num_lines; l++)
    info[l].level = MAX_LEVELS;
  if (strcmp(xrt_cfg_str(&cfg, "scene", "blas"), "blas"))
    mark_levels(&scene, scene.tlas_root, 0, num_lines);

  /* model traces */
  trace_t *traces = calloc(rays.count, sizeof *traces);
  xrt_walk_t *walk = calloc(1, sizeof *walk);
  xrt_resp_t cands[64], final;
  long status[XRT_NUM_STATUS] = {0}, total_visits = 0, wide_visits = 0;
  for (int i = 0; i < rays.count; i++) {
    visit_context_t context = {&traces[i], walk};
    walk->on_visit = on_visit;
    walk->visit_context = &context;
    xrt_walk_ray(walk, &env, &rays.rays[i], seed, cands, 64, &final);
    status[final.status]++;
    total_visits += traces[i].count;
    wide_visits += walk->wide_nodes;
  }

  /* 256 interleaved rays, one lookup a cycle, misses merged per line */
  cache_t cache;
  memset(&cache, 0, sizeof cache);
  int num_pending = 0, max_pending = 0;
  pending_t *pending = calloc(8192, sizeof *pending);
  heap_t ready = {0};
  heap_t deliveries = {0};  /* front end only, slot field of a waiter */
  uint8_t *delivery_record = calloc(SLOTS, 1);
  int s1_valid = 0, s1_slot = 0, delivery_wait = 0;
  long s2_deliveries = 0, s2_hits = 0, s1_held = 0;
  timeline_t timeline = {0};
  int position[SLOTS], ray_of[SLOTS];
  long hit_time[SLOTS], hit_loop_sum = 0, hit_loop_count = 0, latency_sum = 0;
  int next_ray = 0;
  long order = 0, now = 0, lookups = 0, hits = 0, reads = 0, merged = 0, port_free = 0;
  long register_waits = 0, last_done = 0, beats = 0;
  long kind_lookups[KINDS] = {0}, kind_hits[KINDS] = {0}, kind_merged[KINDS] = {0};
  long kind_reads[KINDS][CAUSES] = {{0}}, kind_beats[KINDS] = {0};
  if (binning)
    bins_init(&bins, &rays, SLOTS);
  for (int s = 0; s < SLOTS && next_ray < rays.count && !binning; s++) {
    ray_of[s] = next_ray++;
    position[s] = 0;
    hit_time[s] = -1;
    heap_push(&ready, (event_t){s, order++, s});
  }

  while (ready.count || deliveries.count || s1_valid || (binning && bins_pending(&bins))) {
    int s = -1;

    /* The buffer runs up to the next event, and the loop starts again after
       each release, so a slot is never freed in a cycle it has passed. */
    if (binning) {
      long limit = -1;
      if (ready.count)
        limit = ready.items[0].time > now ? ready.items[0].time : now;
      if (bins_advance(&bins, limit, &ready, &order, ray_of, position, hit_time, SLOTS) ||
          !ready.count)
        continue;
    }

    if (policy.front_end) {
      /* nothing to do before the next event */
      if (!s1_valid && !(deliveries.count && deliveries.items[0].time <= now)) {
        long next_event = -1;
        if (ready.count)
          next_event = ready.items[0].time;
        if (deliveries.count && (next_event < 0 || deliveries.items[0].time < next_event))
          next_event = deliveries.items[0].time;
        if (next_event > now)
          now = next_event;
      }
    } else {
      event_t e = heap_pop(&ready);
      if (e.time > now)
        now = e.time;
      s = e.slot;
    }

    /* installs of reads that arrived by now */
    for (int p = 0; p < num_pending;) {
      if (pending[p].arrival <= now) {
        install(&cache, &policy, pending[p].line, pending[p].kind, pending[p].halves);
        pending[p] = pending[--num_pending];
      } else {
        p++;
      }
    }

    if (policy.front_end) {
      /* S1 load, ending finished rays on the way */
      while (!s1_valid && ready.count && ready.items[0].time <= now) {
        int r = heap_pop(&ready).slot;
        if (position[r] == traces[ray_of[r]].count) {
          last_done = now;
          if (next_ray < rays.count) {
            ray_of[r] = next_ray++;
            position[r] = 0;
            heap_push(&ready, (event_t){now + 1, order++, r});
          }
          continue;
        }
        s1_valid = 1;
        s1_slot = r;
      }

      /* S2 goes to an urgent delivery, else to a hit in S1, else to any delivery */
      int s1_hit = 0;
      if (s1_valid) {
        const access_t *h = &traces[ray_of[s1_slot]].items[position[s1_slot]];
        int want = (h->kind == K_INST) ? 1 << h->half : 3;
        int at = find(&cache, h->line);
        s1_hit = at >= 0 && (cache.halves[set_of(h->line)][at] & want) == want;
      }
      int d_valid = deliveries.count && deliveries.items[0].time <= now;
      int urgent = d_valid && ((policy.record_urgent && delivery_record[deliveries.items[0].slot]) ||
                               delivery_wait >= 4);
      int take = d_valid && (urgent || !(s1_valid && s1_hit));
      int fire = s1_valid && !(urgent && (s1_hit || !policy.s1_fix));
      if (take) {
        int r = heap_pop(&deliveries).slot;
        heap_push(&ready, (event_t){now + policy.loop, order++, r});
        s2_deliveries++;
        delivery_wait = 0;
      } else if (d_valid) {
        delivery_wait++;
      }
      if (!fire) {
        if (s1_valid)
          s1_held++;
        now++;
        continue;
      }
      s = s1_slot;
      s1_valid = 0;
    } else {
      trace_t *trace = &traces[ray_of[s]];
      if (position[s] == trace->count) {
        last_done = now;
        if (binning) {
          bins_slot_freed(&bins, s, now, SLOTS);
        } else if (next_ray < rays.count) {
          ray_of[s] = next_ray++;
          position[s] = 0;
          heap_push(&ready, (event_t){now + 1, order++, s});
        }
        continue;
      }
    }

    trace_t *trace = &traces[ray_of[s]];
    const access_t *a = &trace->items[position[s]];
    if (hit_time[s] >= 0) {
      hit_loop_sum += now - hit_time[s];
      hit_loop_count++;
    }
    hit_time[s] = -1;
    int need = (a->kind == K_INST) ? 1 << a->half : 3;
    int set = set_of(a->line);
    int way = find(&cache, a->line);
    long next;
    int missed = 0;
    if (way >= 0 && (cache.halves[set][way] & need) == need) {
      touch(&cache, set, way);
      hits++;
      kind_hits[a->kind]++;
      hit_time[s] = now;
      next = now + policy.loop;
      s2_hits++;
    } else {
      long arrival = -1;
      for (int p = 0; p < num_pending; p++)
        if (pending[p].line == a->line && (pending[p].halves & need) == need &&
            (!policy.strict_merge || read_class(&policy, pending[p].kind, pending[p].halves) ==
                                         read_class(&policy, a->kind, need)))
          arrival = pending[p].arrival;
      if (arrival < 0 && policy.mshr && num_pending >= policy.mshr) {
        /* no free register: the lookup is made again once the oldest read lands */
        long first = pending[0].arrival;
        for (int p = 1; p < num_pending; p++)
          if (pending[p].arrival < first)
            first = pending[p].arrival;
        register_waits++;
        heap_push(&ready, (event_t){first, order++, s});
        now++;
        continue;
      }
      if (arrival < 0) {
        int halves = (a->kind == K_INST && policy.inst_half) ? need : 3;
        int count = (halves == 3) ? 4 : 2;
        long start = now + LATENCY > port_free ? now + LATENCY : port_free;
        arrival = start + count;
        port_free = arrival;
        timeline_grow(&timeline, arrival + 1);
        for (long c = start; c < arrival; c++)
          timeline.busy[c]++;
        timeline.waiting[now]++;
        timeline.waiting[arrival]--;
        latency_sum += arrival - now;
        pending[num_pending] = (pending_t){a->line, halves, a->kind, now, arrival};
        num_pending++;
        if (num_pending > max_pending)
          max_pending = num_pending;
        int cause;
        if (a->reread)
          cause = C_RESUME;
        else if (info[a->line].state == L_NEW)
          cause = C_FIRST;
        else if (info[a->line].state == L_EVICTED)
          cause = C_EVICTED;
        else
          cause = C_OTHER;
        if (info[a->line].state == L_NEW)
          info[a->line].state = L_UNCACHED;
        kind_reads[a->kind][cause]++;
        kind_beats[a->kind] += count;
        beats += count;
        reads++;
      } else {
        merged++;
        kind_merged[a->kind]++;
      }
      next = arrival + policy.loop;
      missed = 1;
    }
    lookups++;
    kind_lookups[a->kind]++;
    position[s]++;
    if (policy.front_end && missed) {
      delivery_record[s] = a->kind == K_INST || a->kind == K_MOTION;
      heap_push(&deliveries, (event_t){next - policy.loop, order++, s});
    } else {
      heap_push(&ready, (event_t){next, order++, s});
    }
    now++;
  }

  /* bus use while a read waits */
  long busy_waiting = 0, idle_waiting = 0, outstanding = 0;
  for (long c = 0; c < timeline.size && c <= port_free; c++) {
    outstanding += timeline.waiting[c];
    if (outstanding > 0) {
      if (timeline.busy[c])
        busy_waiting++;
      else
        idle_waiting++;
    }
  }

  double hit_rate = (double)(lookups - reads) / lookups;
  double tag_hit_rate = (double)hits / lookups;
  double bytes_per_visit = (double)beats * BEAT_BYTES / lookups;
  double ceiling = BEAT_BYTES / bytes_per_visit;
  printf("case %s\n", path);
  printf("policy: records %s%s, bottom TLAS nodes %s, %d TLAS levels locked, %s sets, "
         "%d miss registers%s, loop %d cycles\n",
         policy.inst_install == INSTALL_MRU ? "installed" :
         policy.inst_install == INSTALL_LRU ? "installed as next victim" : "not installed",
         policy.inst_half ? " and read as 64-byte halves" : "",
         policy.leaf_install == INSTALL_MRU ? "installed" : "installed as next victim",
         policy.pin_levels, hashed_sets ? "hashed" : "plain", policy.mshr, policy.mshr ? "" : " (unlimited)", policy.loop);
  printf("scene: %d instances over %d BLASes, %d triangles, TLAS %llu lines, BLAS %llu lines\n",
         scene.num_instances, scene.num_blas, scene.num_triangles,
         (unsigned long long)scene.tlas_lines, (unsigned long long)scene.blas_lines);
  if (tlas_nodes)
    printf("TLAS nodes reached from the root: %ld, %ld of them wide\n", tlas_nodes, tlas_wide_nodes);
  printf("rays: %d, HIT %ld, MISS %ld, other %ld\n", rays.count, status[0], status[1],
         rays.count - status[0] - status[1]);
  printf("visits: %ld (%.1f a ray)\n", total_visits, (double)total_visits / rays.count);
  printf("lookups %ld, tag hits %ld, merged misses %ld, line reads %ld, bytes read %ld\n", lookups,
         hits, merged, reads, beats * BEAT_BYTES);
  printf("%-16s %8s %8s %8s %8s", "MODEL reads", "lookups", "hits", "merged", "reads");
  for (int c = 0; c < CAUSES; c++)
    printf(" %16s", cause_name[c]);
  printf(" %10s\n", "bytes");
  for (int k = 0; k < KINDS; k++) {
    long total = 0;
    for (int c = 0; c < CAUSES; c++)
      total += kind_reads[k][c];
    printf("%-16s %8ld %8ld %8ld %8ld", kind_name[k], kind_lookups[k], kind_hits[k],
           kind_merged[k], total);
    for (int c = 0; c < CAUSES; c++)
      printf(" %16ld", kind_reads[k][c]);
    printf(" %10ld\n", kind_beats[k] * BEAT_BYTES);
  }
  printf("stack fill         not modelled\n");
  printf("read bus while a read waits: %ld cycles busy, %ld idle (%.1f%% busy)\n", busy_waiting,
         idle_waiting, 100.0 * busy_waiting / (busy_waiting + idle_waiting));
  printf("reads outstanding at most %d, lookups that found no free register %ld\n", max_pending,
         register_waits);
  if (policy.front_end)
    printf("front end: %ld hits and %ld deliveries into S2, S1 held %ld cycles\n", s2_hits,
           s2_deliveries, s1_held);
  printf("mean read %.1f cycles from issue to arrival, hit loop %.1f cycles\n",
         (double)latency_sum / reads, (double)hit_loop_sum / hit_loop_count);
  printf("tag hit rate %.2f%%\n", 100.0 * tag_hit_rate);
  printf("hit rate %.2f%% (lookups without a read of their own)\n", 100.0 * hit_rate);
  printf("bytes read a visit %.2f, bandwidth ceiling %.3f visits per cycle at 32 B/cycle\n",
         bytes_per_visit, ceiling);
  double simulated = (double)lookups / last_done;
  printf("simulated %.3f visits per cycle (%ld cycles)\n", simulated, last_done);
  long node_lookups = kind_lookups[K_TLAS] + kind_lookups[K_BLAS];
  printf("a ray: %.2f visits, %.2f node visits (%.2f wide), %.2f line reads, %.1f bytes read\n",
         (double)lookups / rays.count, (double)node_lookups / rays.count,
         (double)wide_visits / rays.count, (double)reads / rays.count,
         (double)beats * BEAT_BYTES / rays.count);
  printf("simulated %.2f rays per 1,000 cycles\n", 1000.0 * rays.count / last_done);
  static const char *mode_name[] = {"OFF", "CELL", "CELL_OCTANT", "OFF"};
  if (binning)
    printf("bin buffer of %d entries, MODE %s, CELL_EXP %d, BIN_SKIP %d: %ld turns (%.1f rays a "
           "turn), %ld rays released at once, wait from acceptance to release %.1f cycles on "
           "average, %ld at most\n",
           bins.depth, mode_name[bins.mode], bins.cell_exp, bins.skip_limit, bins.turns,
           bins.turns ? (double)bins.written / bins.turns : 0.0, bins.bypassed,
           (double)bins.wait_sum / rays.count, bins.wait_max);

  /* one line for the binning study */
  const char *name = strrchr(path, '/') ? strrchr(path, '/') + 1 : path;
  int name_length = strstr(name, ".cfg") ? (int)(strstr(name, ".cfg") - name) : (int)strlen(name);
  char setting[48] = "no buffer", turn[32] = "";
  if (binning) {
    snprintf(setting, sizeof setting, "%-11s %4d %2d %3d", mode_name[bins.mode], bins.cell_exp,
             bins.skip_limit, bins.depth);
    snprintf(turn, sizeof turn, " | %4.1f rays a turn",
             bins.turns ? (double)bins.written / bins.turns : 0.0);
  }
  printf("BIN %-14.*s %-23s | hit rate %5.2f%% | %5.2f lines %6.1f bytes a ray | "
         "%5.2f rays per 1,000 cycles%s\n",
         name_length, name, setting, 100.0 * hit_rate, (double)reads / rays.count,
         (double)beats * BEAT_BYTES / rays.count, 1000.0 * rays.count / last_done, turn);
  if (wide_visits)
    printf("the 0.8 visits per cycle target is set on the FP32 benchmark, not checked here\n");
  else
    printf("simulated figure %s the 0.8 visits per cycle target\n",
           simulated >= 0.8 ? "meets" : "is BELOW");
  return 0;
}
