#include "svdpi.h"
#include "xrt_scene.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_CANDS 64
#define MAX_SPECIAL 256

typedef struct {
  int state;  /* 0 not sent, 1 in flight, 2 done, 3 abandoned by a reset */
  int num_cands;
  int next;
  int slot;
  xrt_resp_t cands[MAX_CANDS];
  xrt_resp_t final;
  uint32_t visits[3];
  uint32_t rereads;
  uint64_t cover;  /* cover events of the model walk, COVER_* bits */
  xrt_event_t events[XRT_MAX_EVENTS];
  int num_events;
  uint32_t spilled;  /* spill blocks of the walk in a slot inside the window */
  int slot_known;    /* the walk was redone for the ray's own slot */
  int fault;         /* XRT_FAULT_* of that walk */
  int fault_at_entry;
  uint32_t fault_before;  /* blocks written before the fault */
  uint32_t fault_addr;    /* bits 31:0 of the block address */
  int fault_kind_line;    /* kind of the line delivered at the fault's ending, or -1 */
  long long accepted_at;
} expect_t;

typedef struct {
  int code;
  int tag;  /* -1 when the log entry's tag is not predicted */
  uint32_t info;
  int optional;  /* timing decides whether it is logged */
} event_t;

/* Cover events, one bit each, collected by tb_cover_take */
enum {
  COVER_PLANE_POS_ZERO,
  COVER_PLANE_NEG_ZERO,
  COVER_ANCESTOR_REF,
  COVER_ANCESTOR_VISIT_LIMIT,
  COVER_RESUME_REREAD,
  COVER_RESUME_REREAD_BLAS,
  COVER_INST_FORCE_OPAQUE,
  COVER_INST_FORCE_NON_OPAQUE,
  COVER_INST_DISABLE_CULL,
  COVER_INST_FLIP_FACING,
  COVER_INST_BOTH_FORCE,
  COVER_INST_MASKED_OUT,
  COVER_WRITE_ERROR_END,
  COVER_WRITE_ERROR_LOG,
  COVER_FILL_ERROR_END,
  COVER_FILL_ERROR_LOG,
  COVER_BAD_MATRIX,
  COVER_WRITE_ERROR_AFTER_END,
  COVER_FILL_ERROR_AFTER_END,
  COVER_DROP_VISIT_LIMIT,
  COVER_DROP_STACK_OVERFLOW,
  COVER_WINDOW_SPILL_END,
  COVER_WINDOW_AFTER_SPILL,
  COVER_WINDOW_BLAS_ENTRY,
  COVER_WINDOW_SPILL_LOG,
  COVER_WINDOW_NEAR_ERROR,
  /* 26 is sampled by the testbench itself */
  COVER_WIDE_ENTERED_0 = 27,  /* nine bits, a wide node entered 0 to 8 children */
  COVER_WIDE_EVENT_0 = 36,    /* XRT_WIDE_* events up to XRT_WIDE_PUSH7_REFILL, 15 bits */
  COVER_MOTION_ENTERED = 51,
  COVER_MOTION_BAD_INTERPOLATED,
  COVER_MOTION_BAD_M1,
  COVER_MOTION_TIME_NEG_ZERO,
  COVER_MOTION_TIME_ONE,
  COVER_ORIENTED_0 = 56  /* XRT_WIDE_SLOPES_POSITIVE and the seven after it, up to bit 63 */
};

/* The oriented events fill the 64-bit word of tb_cover_take. Another event
   needs a second word and a second call in the testbench. */
_Static_assert(COVER_WIDE_EVENT_0 + XRT_WIDE_SLOPES_POSITIVE == COVER_MOTION_ENTERED,
               "wide events overlap the motion events");
_Static_assert(COVER_ORIENTED_0 + XRT_WIDE_EVENTS - XRT_WIDE_SLOPES_POSITIVE <= 64,
               "oriented events past bit 63");

/* Stack errors delivered to a slot whose ray has not yet given its final response */
#define MAX_SLOT_ERRORS 8
typedef struct {
  int count;
  int code[MAX_SLOT_ERRORS];
  uint32_t addr[MAX_SLOT_ERRORS];
  long long cycle[MAX_SLOT_ERRORS];
} slot_errors_t;

static xrt_cfg_t cfg;
static xrt_scene_t scene;
static xrt_rayset_t rays;
static xrt_env_t env;
static uint32_t seed;
static expect_t *expect;
static int num_rays;
static int num_special;
static xrt_ray_t special[MAX_SPECIAL];
static uint8_t *visited_lines;
static uint64_t window_bytes;

static event_t *events;
static int num_events, cap_events;
static long expected_count[XRT_NUM_STATUS];
static long expected_visits[3], expected_rereads, accepted_good, accepted_all, finals_since_reset;
static long accepted_case_good;  /* good rays of the case file, for measurements */
static long optional_count[XRT_NUM_STATUS], visit_slack[3], reread_slack;
static long long now;
static long long final_cycle[256];
static slot_errors_t slot_errors[256];
static long stack_outcome[2][2];  /* [write, fill][ended, logged] */
static long after_end[2];          /* logged because the ray had given its final response */
static long long gap_max;          /* error to final response, for errors logged in flight */
static long window_outcome[2];     /* spill faults [ended the ray, logged only] */
static long window_after_spill;    /* endings of rays that had spilled inside the window */
static int last_window_end;        /* the last final response was a spill fault ending */
static long long slot_error_at[256];  /* last AXI error response of a stack transfer */
static long long node_error_at = -1;  /* last error beat of a node or record read */
static uint64_t cover_pending;
static int last_seq[256];
static int only_status;  /* every ray of the case file must end with it, or -1 */
static long errors_reported;

/* Triangle candidates resumed, waiting to see their line read again */
#define MAX_AWAIT 1024
static struct {
  int tag;
  uint32_t line;
  int blas;
} await_list[MAX_AWAIT];
static int num_await;
static long resumed_triangles, reread_after_resume;

/* Codes that retire a ray at intake, without a slot */
static int intake_code(int code)
{
  return (code >= XRT_BAD_ORIGIN && code <= XRT_MASK_ZERO) || code == XRT_BAD_TIME;
}

static void note(const char *format, ...) __attribute__((format(printf, 1, 2)));
static void note(const char *format, ...)
{
  va_list args;
  va_start(args, format);
  fprintf(stdout, "ERROR: ");
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  va_end(args);
  errors_reported++;
}

/* MOTION RECORDS */

/* Outcomes of motion records met by one walk, judged from the record bytes
   and confirmed by the model's events */
#define MAX_MOTION_PENDING 16
static struct {
  uint32_t inst_id;
  int bit;
} motion_pending[MAX_MOTION_PENDING];
static int num_motion_pending;
static uint64_t motion_cover;

static int all_finite(const float m[12])
{
  for (int i = 0; i < 12; i++)
    if (!isfinite(m[i]))
      return 0;
  return 1;
}

/* Matrix check of Instance transform, step 2 */
static int matrix_good(const float m[12])
{
  if (!all_finite(m))
    return 0;
  float c0 = (m[5] * m[10]) - (m[6] * m[9]);
  float c1 = (m[4] * m[10]) - (m[6] * m[8]);
  float c2 = (m[4] * m[9]) - (m[5] * m[8]);
  float det = ((m[0] * c0) - (m[1] * c1)) + (m[2] * c2);
  float a[12];
  for (int i = 0; i < 12; i++)
    a[i] = fabsf(m[i]);
  float p0 = a[0] * ((a[5] * a[10]) + (a[6] * a[9]));
  float p1 = a[1] * ((a[4] * a[10]) + (a[6] * a[8]));
  float p2 = a[2] * ((a[4] * a[9]) + (a[5] * a[8]));
  float p = (p0 + p1) + p2;
  return isfinite(p) && p >= ldexpf(1.0f, -100) && fabsf(det) > ldexpf(1.0f, -20) * p;
}

static void note_motion(const xrt_walk_t *w, uint32_t line)
{
  uint32_t ref = w->next_ref;
  if (ref >> 30 != XRT_REF_INST || !(ref & (1u << 29)) || (ref & 0x1FFFFFFFu) != line)
    return;
  if ((uint64_t)line * 128 + 128 > window_bytes)
    return;
  const uint8_t *record = scene.image + (uint64_t)line * 128;
  if (!(record[52] & w->ray.mask))
    return;

  float time = w->ray.time;
  if (xrt_bits(time) == 0x80000000u)
    motion_cover |= 1ull << COVER_MOTION_TIME_NEG_ZERO;
  if (xrt_bits(time) == 0x3F800000u)
    motion_cover |= 1ull << COVER_MOTION_TIME_ONE;

  float m0[12], m1[12], m[12];
  memcpy(m0, record, sizeof m0);
  memcpy(m1, record + 64, sizeof m1);
  float w0 = 1.0f - time;
  for (int i = 0; i < 12; i++)
    m[i] = (w0 * m0[i]) + (time * m1[i]);

  int bit = -1;
  if (all_finite(m0) && !all_finite(m1))
    bit = COVER_MOTION_BAD_M1;
  else if (matrix_good(m0) && matrix_good(m1) && !matrix_good(m))
    bit = COVER_MOTION_BAD_INTERPOLATED;
  if (bit >= 0 && num_motion_pending < MAX_MOTION_PENDING) {
    motion_pending[num_motion_pending].inst_id = 2 * line;
    motion_pending[num_motion_pending].bit = bit;
    num_motion_pending++;
  }
}

static void on_visit(void *context, int kind, uint32_t line, int reread)
{
  const xrt_walk_t *w = context;
  if (kind == XRT_VISIT_XFORM && !reread)
    note_motion(w, line);
  if ((uint64_t)line * 128 < window_bytes)
    visited_lines[line] = 1;
}

/* Checked rays by motion outcome: entered, bad by interpolation, bad by M1 */
static long motion_rays[3];

static void count_motion(uint64_t cover)
{
  for (int k = 0; k < 3; k++)
    if (cover & (1ull << (COVER_MOTION_ENTERED + k)))
      motion_rays[k]++;
}

long long tb_motion_rays(int kind) { return kind >= 0 && kind < 3 ? motion_rays[kind] : 0; }

static uint64_t motion_outcomes(const xrt_walk_t *w)
{
  uint64_t cover = motion_cover;
  if (w->motion_entered)
    cover |= 1ull << COVER_MOTION_ENTERED;
  for (int k = 0; k < num_motion_pending; k++)
    for (int i = 0; i < w->num_events; i++)
      if (w->events[i].code == XRT_BAD_MATRIX && w->events[i].info == motion_pending[k].inst_id)
        cover |= 1ull << motion_pending[k].bit;
  return cover;
}

static const xrt_ray_t *ray_of(int index)
{
  return index < num_rays ? &rays.rays[index] : &special[index - num_rays];
}

/* RANDOM STREAMS */

/* The testbench draws from its own streams, one for each of its models, so
   its stimulus does not depend on how the simulator orders or drops calls of
   its own generator. */
#define TB_STREAMS 4
static uint64_t stream_state[TB_STREAMS];

static void seed_streams(uint32_t case_seed)
{
  for (int k = 0; k < TB_STREAMS; k++) {
    stream_state[k] =
        ((uint64_t)case_seed + 1) * 0x9E3779B97F4A7C15ull + (uint64_t)(k + 1) * 0xBF58476D1CE4E5B9ull;
    for (int i = 0; i < 8; i++)
      xrt_rand(&stream_state[k]);
  }
}

unsigned int tb_random(int stream) { return xrt_rand(&stream_state[stream & (TB_STREAMS - 1)]); }

/* SETUP */

int tb_init(const char *path)
{
  if (xrt_cfg_load(&cfg, path)) {
    fprintf(stdout, "ERROR: cannot read case file %s\n", path);
    return -1;
  }
  xrt_scene_build(&scene, &cfg);
  xrt_rays_build(&rays, &scene, &cfg);
  xrt_scene_env(&env, &scene, &cfg);
  seed = (uint32_t)xrt_cfg_num(&cfg, "seed", 1);
  seed_streams(seed);
  only_status = -1;
  const char *only = xrt_cfg_str(&cfg, "expect_status", NULL);
  if (only && (only_status = xrt_status_code(only)) < 0) {
    fprintf(stdout, "ERROR: unknown status %s in expect_status\n", only);
    return -1;
  }
  num_rays = rays.count;
  if (num_rays + MAX_SPECIAL > 65536) {
    fprintf(stdout, "ERROR: too many rays for 16-bit tags\n");
    return -1;
  }
  expect = calloc(num_rays + MAX_SPECIAL, sizeof *expect);
  window_bytes = scene.window_limit - scene.window_base;
  visited_lines = calloc(window_bytes / 128 + 1, 1);
  for (int i = 0; i < 256; i++) {
    last_seq[i] = -1;
    final_cycle[i] = -1;
  }
  printf("case %s: %d rays, window 0x%llx..0x%llx, spill 0x%llx, %d triangles, %d instances\n",
         path, num_rays, (unsigned long long)scene.window_base,
         (unsigned long long)scene.window_limit, (unsigned long long)scene.spill_base,
         scene.num_triangles, scene.num_instances);
  return num_rays;
}

double tb_cfg(const char *key, double fallback) { return xrt_cfg_num(&cfg, key, fallback); }

long long tb_window_base(void) { return (long long)scene.window_base; }
long long tb_window_limit(void) { return (long long)scene.window_limit; }
long long tb_spill_base(void) { return (long long)scene.spill_base; }
int tb_visit_limit(void) { return (int)env.visit_limit; }

/* A ray with a procedural root needs no memory, so it can run before the
   window is programmed. */
int tb_special_ray(int salt)
{
  if (num_special == MAX_SPECIAL)
    return -1;
  int index = num_rays + num_special;
  xrt_ray_t *ray = &special[num_special++];
  memset(ray, 0, sizeof *ray);
  ray->origin[0] = 1.0f;
  ray->origin[1] = -2.0f;
  ray->origin[2] = 0.5f;
  ray->dir[0] = 0.25f;
  ray->dir[1] = 1.0f;
  ray->dir[2] = -0.0f;
  ray->tmax = (salt & 1) ? 100.0f : xrt_f32(0x7F800000u);
  ray->mask = 0xFF;
  ray->flags = (salt & 2) ? XRT_RF_TERMINATE_ON_FIRST_HIT : 0;
  ray->tlas_root = (2u << 30) | (0x1234u + (uint32_t)salt);
  ray->tag = (uint16_t)index;
  return index;
}

unsigned int tb_ray_word(int index, int field)
{
  const xrt_ray_t *ray = ray_of(index);
  switch (field) {
  case 0: case 1: case 2: return xrt_bits(ray->origin[field]);
  case 3: case 4: case 5: return xrt_bits(ray->dir[field - 3]);
  case 6: return xrt_bits(ray->tmin);
  case 7: return xrt_bits(ray->tmax);
  case 8: return ray->flags;
  case 9: return ray->mask;
  case 10: return ray->tlas_root;
  case 12: return xrt_bits(ray->time);
  default: return ray->tag;
  }
}

/* EXPECTATIONS */

static void add_event_opt(int code, int tag, uint32_t info, int optional)
{
  if (num_events == cap_events) {
    cap_events = cap_events ? 2 * cap_events : 1024;
    events = realloc(events, cap_events * sizeof *events);
  }
  events[num_events].code = code;
  events[num_events].tag = tag;
  events[num_events].info = info;
  events[num_events].optional = optional;
  num_events++;
  if (optional)
    optional_count[code]++;
  else
    expected_count[code]++;
}

static void add_event(int code, int tag, uint32_t info) { add_event_opt(code, tag, info, 0); }

/* Required events of a ray that ended early become optional */
static void relax_events(int tag)
{
  for (int i = 0; i < num_events; i++)
    if (events[i].tag == tag && !events[i].optional) {
      events[i].optional = 1;
      expected_count[events[i].code]--;
      optional_count[events[i].code]++;
    }
}

static uint64_t walk_cover(const xrt_walk_t *walk, const xrt_resp_t *final)
{
  uint64_t cover = 0;
  if (walk->plane_zero[0])
    cover |= 1u << COVER_PLANE_POS_ZERO;
  if (walk->plane_zero[1])
    cover |= 1u << COVER_PLANE_NEG_ZERO;
  if (walk->revisits) {
    cover |= 1u << COVER_ANCESTOR_REF;
    if (final->status == XRT_VISIT_LIMIT)
      cover |= 1u << COVER_ANCESTOR_VISIT_LIMIT;
  }
  for (int f = 0; f < 5; f++)
    if (walk->inst_flag_tests[f])
      cover |= 1u << (COVER_INST_FORCE_OPAQUE + f);
  if (walk->masked_instances)
    cover |= 1u << COVER_INST_MASKED_OUT;
  if (walk->dropped_pushes && final->status == XRT_VISIT_LIMIT)
    cover |= 1u << COVER_DROP_VISIT_LIMIT;
  if (walk->dropped_pushes && final->status == XRT_STACK_OVERFLOW)
    cover |= 1u << COVER_DROP_STACK_OVERFLOW;
  for (int i = 0; i < walk->num_events; i++)
    if (walk->events[i].code == XRT_BAD_MATRIX)
      cover |= 1u << COVER_BAD_MATRIX;
  for (int n = 0; n <= 8; n++)
    if (walk->wide_entered & (1u << n))
      cover |= 1ull << (COVER_WIDE_ENTERED_0 + n);
  for (int k = 0; k < XRT_WIDE_EVENTS; k++)
    if (walk->wide_events & (1u << k))
      cover |= 1ull << (k < XRT_WIDE_SLOPES_POSITIVE ? COVER_WIDE_EVENT_0 + k
                                                      : COVER_ORIENTED_0 + k - XRT_WIDE_SLOPES_POSITIVE);
  return cover;
}

/* The walk of a ray in the slot given, into e */
static void walk_expect(expect_t *e, const xrt_ray_t *ray, uint32_t spill_outside)
{
  static xrt_walk_t walk;
  xrt_env_t slot_env = env;
  slot_env.spill_outside = spill_outside;
  walk.on_visit = on_visit;
  walk.visit_context = &walk;
  num_motion_pending = 0;
  motion_cover = 0;
  e->num_cands = xrt_walk_ray(&walk, &slot_env, ray, seed, e->cands, MAX_CANDS, &e->final);
  if (e->num_cands > MAX_CANDS) {
    note("ray tag %d has more candidates than the testbench keeps", ray->tag);
    e->num_cands = MAX_CANDS;
  }
  if (walk.self_check_errors)
    note("ray tag %d: reference model self-check failed", ray->tag);
  for (int k = 0; k < 3; k++)
    e->visits[k] = walk.visit_count[k];
  e->rereads = walk.rereads;
  e->cover = walk_cover(&walk, &e->final) | motion_outcomes(&walk);
  e->num_events = walk.num_events;
  memcpy(e->events, walk.events, walk.num_events * sizeof walk.events[0]);
  e->fault = walk.fault;
  e->fault_at_entry = walk.fault_at_entry;
  e->fault_before = walk.spilled_before_fault;
  e->fault_addr = 0;
  if (walk.fault != XRT_FAULT_NONE)
    e->fault_addr = (uint32_t)(scene.spill_base + 1024 * (uint64_t)(e->slot & 0xFF) +
                               32 * (uint64_t)walk.fault_block);
  if (walk.fault == XRT_FAULT_ENDED && walk.fault_kind >= 0)
    e->fault_kind_line = walk.fault_kind;
  else
    e->fault_kind_line = -1;
  if (!spill_outside)
    e->spilled = walk.spilled;
}

/* RAY BINNING */

static uint32_t bin_ctrl;  /* BIN_CTRL as last written */
static long bin_rays[XRT_BINS];  /* good case rays by the bin of BIN_CTRL at acceptance */

static int bin_mode_of(const char *text)
{
  static const char *names[] = {"off", "cell", "cell_octant"};
  for (int mode = 0; mode < 3; mode++)
    if (!strcmp(text, names[mode]))
      return mode;
  char *end;
  long mode = strtol(text, &end, 10);
  return *text && !*end && mode >= 0 && mode <= 3 ? (int)mode : -1;
}

/* BIN_CTRL after the keys PREFIX_mode and PREFIX_cell_exp are applied to the
   value now in the register, or -1 when the case gives neither */
int tb_bin_ctrl_value(const char *prefix, int current)
{
  char key[64];
  uint32_t value = (uint32_t)current & 0xFF03u;
  int given = 0;
  snprintf(key, sizeof key, "%s_mode", prefix);
  const char *mode = xrt_cfg_str(&cfg, key, NULL);
  if (mode) {
    int parsed = bin_mode_of(mode);
    if (parsed < 0) {
      note("bad value '%s' for %s", mode, key);
      return -1;
    }
    value = (value & ~3u) | (uint32_t)parsed;
    given = 1;
  }
  snprintf(key, sizeof key, "%s_cell_exp", prefix);
  if (xrt_cfg_str(&cfg, key, NULL)) {
    double exponent = xrt_cfg_num(&cfg, key, 0);
    if (exponent < -128 || exponent > 127 || exponent != (int)exponent) {
      note("bad value %g for %s", exponent, key);
      return -1;
    }
    value = (value & ~0xFF00u) | ((uint32_t)(int)exponent & 0xFFu) << 8;
    given = 1;
  }
  return given ? (int)value : -1;
}

/* BIN_SKIP from the key PREFIX_skip, or -1 */
int tb_bin_skip_value(const char *prefix)
{
  char key[64];
  snprintf(key, sizeof key, "%s_skip", prefix);
  if (!xrt_cfg_str(&cfg, key, NULL))
    return -1;
  double skip = xrt_cfg_num(&cfg, key, 0);
  if (skip < 0 || skip > 15 || skip != (int)skip) {
    note("bad value %g for %s", skip, key);
    return -1;
  }
  return (int)skip;
}

/* Write k of the keys bin_write_K_cycle (cycles after the setup) or
   bin_write_K_rays (case rays accepted): returns 0 or 1 for the kind and the
   count in when, or -1 when the case has no write k */
int tb_bin_write_when(int k, long long *when)
{
  char key[64];
  snprintf(key, sizeof key, "bin_write_%d_cycle", k);
  if (xrt_cfg_str(&cfg, key, NULL)) {
    *when = (long long)xrt_cfg_num(&cfg, key, 0);
    return 0;
  }
  snprintf(key, sizeof key, "bin_write_%d_rays", k);
  if (xrt_cfg_str(&cfg, key, NULL)) {
    *when = (long long)xrt_cfg_num(&cfg, key, 0);
    return 1;
  }
  return -1;
}

void tb_bin_ctrl_set(int value) { bin_ctrl = (uint32_t)value; }

int tb_bins_used(void)
{
  int used = 0;
  for (int bin = 0; bin < XRT_BINS; bin++)
    used += bin_rays[bin] > 0;
  return used;
}

void tb_bin_report(void)
{
  long most = 0, least = -1;
  for (int bin = 0; bin < XRT_BINS; bin++)
    if (bin_rays[bin]) {
      most = bin_rays[bin] > most ? bin_rays[bin] : most;
      least = least < 0 || bin_rays[bin] < least ? bin_rays[bin] : least;
    }
  printf("good case rays by bin at acceptance: %d bins used, %ld to %ld rays a bin\n",
         tb_bins_used(), least < 0 ? 0 : least, most);
}

/* BIN ORDER ROUNDS */

/* First ray of part k of a round (0 fill, 1 rays, 2 tail, 3 the round's end),
   or -1 past the last round */
int tb_bin_round(int round, int part)
{
  char key[32];
  int rounds = (int)xrt_cfg_num(&cfg, "bin_rounds", 0);
  if (round < 1 || round > rounds)
    return -1;
  int start = 0;
  for (int r = 1; r <= round; r++) {
    snprintf(key, sizeof key, "bin_round_%d_rays", r);
    int tests = (int)xrt_cfg_num(&cfg, key, 0);
    snprintf(key, sizeof key, "bin_round_%d_tail", r);
    int tail = (int)xrt_cfg_num(&cfg, key, 0);
    if (r == round) {
      int part_start[4] = {start, start + XRT_BIN_FILL, start + XRT_BIN_FILL + tests,
                           start + XRT_BIN_FILL + tests + tail};
      return part_start[part & 3];
    }
    start += XRT_BIN_FILL + tests + tail;
  }
  return -1;
}

int tb_ray_good(int index) { return !xrt_intake_status(ray_of(index)); }

/* Low two bits of the cell index by another route than the model's: the
   scaled value is exact in double for every FP32 value and CELL_EXP, and so
   are floor and fmod. */
static int cell_low_bits(float value, int cell_exp)
{
  double cell = floor(ldexp((double)value, -cell_exp));
  return ((int)fmod(cell, 4.0) + 4) & 3;
}

static int spec_key(int mode, int cell_exp, const float origin[3], const float dir[3])
{
  int c[3], s[3];
  for (int a = 0; a < 3; a++) {
    c[a] = cell_low_bits(origin[a], cell_exp);
    s[a] = (int)(xrt_bits(dir[a]) >> 31);
  }
  if (mode == 1)
    return c[2] << 4 | c[1] << 2 | c[0];
  if (mode == 2)
    return s[2] << 5 | s[1] << 4 | s[0] << 3 | (c[2] & 1) << 2 | (c[1] & 1) << 1 | (c[0] & 1);
  return 0;
}

/* The bin buffer as Release order describes it, fed with the rays that enter
   a bin while no slot is free and asked for each release in turn */
static struct {
  int ray[XRT_BINS][256];
  int head[XRT_BINS];
  int count[XRT_BINS];
  int passed[XRT_BINS];  /* turns passed over, 0 to 15 */
  int last;              /* bin of the last turn started */
  int turn;              /* bin of the turn running, or -1 */
  int skip_limit;
  long released;         /* rays released since reset */
  long turns;
  int entries;
  int bin_of[65536];
  long entered_at[65536];
  int place[65536];       /* place in its bin at entry, from 1 */
  int skip_max;           /* largest BIN_SKIP since the round started */
  long rule[5];           /* turns by kind, see tb_order_rule */
} order;

void tb_order_reset(void)
{
  memset(order.head, 0, sizeof order.head);
  memset(order.count, 0, sizeof order.count);
  memset(order.passed, 0, sizeof order.passed);
  order.last = XRT_BINS - 1;
  order.turn = -1;
  order.released = 0;
  order.turns = 0;
  order.entries = 0;
}

/* Every good ray accepted since reset has been released when a round starts */
void tb_order_start(int skip_limit)
{
  order.skip_limit = skip_limit;
  order.skip_max = skip_limit;
  order.released = accepted_good;
  order.turns = 0;
}

void tb_order_skip(int skip_limit)
{
  order.skip_limit = skip_limit;
  order.skip_max = skip_limit > order.skip_max ? skip_limit : order.skip_max;
}
int tb_order_entries(void) { return order.entries; }
long long tb_order_turns(void) { return order.turns; }
/* Turns of the rounds: 0 chosen by BIN_SKIP over the fullest bin, 1 the
   fullest bin, 2 ended at a multiple of 32 with rays left, 3 ended with the
   bin empty, 4 the fullest bin on a tie */
long long tb_order_rule(int kind) { return order.rule[kind % 5]; }
int tb_order_bin(int index) { return index >= 0 && index < 65536 ? order.bin_of[index] : -1; }

/* A ray of the round accepted: its bin, or -1 for a bad ray */
int tb_order_enter(int index)
{
  const xrt_ray_t *ray = ray_of(index);
  if (xrt_intake_status(ray))
    return -1;
  int mode = (int)(bin_ctrl & 3);
  int cell_exp = (int8_t)(bin_ctrl >> 8);
  int bin = xrt_bin_key(mode, cell_exp, ray->origin, ray->dir);
  int check = spec_key(mode, cell_exp, ray->origin, ray->dir);
  if (bin != check)
    note("ray tag %d: model key %d, the rule of Bin key gives %d (MODE %d, CELL_EXP %d, origin %08x %08x %08x)",
         index, bin, check, mode, cell_exp, xrt_bits(ray->origin[0]), xrt_bits(ray->origin[1]),
         xrt_bits(ray->origin[2]));
  if (order.entries == 256) {
    note("ray tag %d accepted with 256 rays in the bin buffer", index);
    return bin;
  }
  order.ray[bin][(order.head[bin] + order.count[bin]) & 255] = index;
  order.count[bin]++;
  order.entries++;
  order.bin_of[index] = bin;
  order.entered_at[index] = order.turns;
  order.place[index] = order.count[bin];
  return bin;
}

/* The ray released next, or -1 with every bin empty */
int tb_order_next(void)
{
  if (order.turn < 0) {
    int bin = xrt_bin_choice(order.count, order.passed, order.last, order.skip_limit);
    if (bin < 0)
      return -1;

    /* which rule chose the bin, and whether a tie decided it */
    int fullest = xrt_bin_choice(order.count, order.passed, order.last, 16);
    int ties = 0;
    for (int b = 0; b < XRT_BINS; b++)
      ties += order.count[b] == order.count[fullest];
    if (bin != fullest)
      order.rule[0]++;
    else
      order.rule[1]++;
    if (bin == fullest && ties > 1)
      order.rule[4]++;
    for (int b = 0; b < XRT_BINS; b++)
      if (b == bin)
        order.passed[b] = 0;
      else if (order.count[b] && order.passed[b] < 15)
        order.passed[b]++;
    order.last = bin;
    order.turn = bin;
    order.turns++;
  }
  int bin = order.turn;
  int index = order.ray[bin][order.head[bin]];
  order.head[bin] = (order.head[bin] + 1) & 255;
  order.count[bin]--;
  order.entries--;
  order.released++;
  if (!order.count[bin] || order.released % XRT_BIN_EPOCH == 0) {
    order.rule[order.count[bin] ? 2 : 3]++;
    order.turn = -1;
  }

  /* wait bound of Release order */
  long waited = order.turns - order.entered_at[index];
  if (waited > (long)order.place[index] * (order.skip_max + 64))
    note("ray tag %d, place %d in bin %d, released after %ld turns, above the bound of %d",
         index, order.place[index], bin, waited, order.place[index] * (order.skip_max + 64));
  return index;
}

int tb_ray_accepted(int index)
{
  expect_t *e = &expect[index];
  const xrt_ray_t *ray = ray_of(index);
  if (e->state == 1) {
    note("ray tag %d accepted twice", index);
    return 0;
  }
  memset(e, 0, sizeof *e);
  e->state = 1;
  e->slot = -1;
  e->accepted_at = now;
  walk_expect(e, ray, 0);
  for (int k = 0; k < 3; k++)
    expected_visits[k] += e->visits[k];
  expected_rereads += e->rereads;
  accepted_all++;
  if (!xrt_intake_status(ray)) {
    accepted_good++;
    if (index < num_rays) {
      accepted_case_good++;
      bin_rays[xrt_bin_key(bin_ctrl & 3, (int8_t)(bin_ctrl >> 8), ray->origin, ray->dir)]++;
    }
  }
  for (int i = 0; i < e->num_events; i++)
    add_event(e->events[i].code, ray->tag, e->events[i].info);
  return e->num_cands;
}

void tb_expect_bad_resume(int handle, int cmd)
{
  add_event(XRT_BAD_RESUME, -1, ((uint32_t)(handle & 0xFFF) << 2) | (uint32_t)(cmd & 3));
}

void tb_reset(void)
{
  for (int i = 0; i < num_rays + num_special; i++)
    if (expect[i].state == 1)
      expect[i].state = 3;
  num_events = 0;
  memset(expected_count, 0, sizeof expected_count);
  memset(expected_visits, 0, sizeof expected_visits);
  expected_rereads = accepted_good = accepted_all = finals_since_reset = accepted_case_good = 0;
  memset(optional_count, 0, sizeof optional_count);
  memset(visit_slack, 0, sizeof visit_slack);
  reread_slack = 0;
  memset(slot_errors, 0, sizeof slot_errors);
  for (int i = 0; i < 256; i++) {
    last_seq[i] = -1;
    final_cycle[i] = -1;
  }
}

void tb_set_cycle(long long cycle) { now = cycle; }

unsigned long long tb_cover_take(void)
{
  uint64_t bits = cover_pending;
  cover_pending = 0;
  return bits;
}

/* STACK ERRORS */

static int stack_kind(int code) { return code == XRT_AXI_WRITE ? 0 : 1; }

/* An error response on a spill write (AXI_WRITE) or a fill read (AXI_READ)
   reached the unit. The transfer was presented at cycle issued. When the
   slot's ray gave its final response after that, the ray has ended and the
   error is only logged. Otherwise the slot's next final response decides. */
void tb_stack_error(int code, long long address, long long issued)
{
  uint64_t offset = (uint64_t)address - scene.spill_base;
  int slot = (int)(offset / 1024) & 0xFF;
  slot_error_at[slot] = now;
  if (final_cycle[slot] >= issued) {
    add_event(code, -1, (uint32_t)address);
    stack_outcome[stack_kind(code)][1]++;
    if (code == XRT_AXI_WRITE)
      cover_pending |= 1u << COVER_WRITE_ERROR_LOG | 1u << COVER_WRITE_ERROR_AFTER_END;
    else
      cover_pending |= 1u << COVER_FILL_ERROR_LOG | 1u << COVER_FILL_ERROR_AFTER_END;
    after_end[stack_kind(code)]++;
    return;
  }
  slot_errors_t *p = &slot_errors[slot];
  if (p->count == MAX_SLOT_ERRORS) {
    note("more than %d stack errors on slot %d", MAX_SLOT_ERRORS, slot);
    return;
  }
  p->code[p->count] = code;
  p->addr[p->count] = (uint32_t)address;
  p->cycle[p->count] = now;
  p->count++;
}

/* The slot of a stack address gave a final response at or after cycle issued */
int tb_slot_ended(long long address, long long issued)
{
  int slot = (int)(((uint64_t)address - scene.spill_base) / 1024) & 0xFF;
  return final_cycle[slot] >= issued;
}

long tb_stack_outcome(int kind, int logged) { return stack_outcome[kind & 1][logged & 1]; }
long tb_window_outcome(int logged) { return window_outcome[logged & 1]; }
long tb_window_after_spill(void) { return window_after_spill; }
void tb_node_error(void) { node_error_at = now; }

/* An AXI error reached another ray while this one was in flight */
static int error_beside(const expect_t *e, int slot)
{
  if (node_error_at >= e->accepted_at)
    return 1;
  for (int s = 0; s < 256; s++)
    if (s != slot && slot_error_at[s] >= e->accepted_at && slot_error_at[s] > 0)
      return 1;
  return 0;
}
int tb_window_ended(void) { return last_window_end; }
long tb_stack_after_end(int kind) { return after_end[kind & 1]; }
long long tb_stack_gap_max(void) { return gap_max; }

/* Returns 1 when the final response is a stack ending that the errors allow */
static int ambiguous_final;  /* the last final may be a stack ending with the model's own code */

static int resolve_stack_errors(expect_t *e, int tag, int slot, int status)
{
  slot_errors_t *p = &slot_errors[slot];
  ambiguous_final = 0;
  int count = p->count;
  p->count = 0;
  if (count == 0)
    return 0;
  int matches = 0;
  for (int i = 0; i < count; i++)
    if (p->code[i] == status)
      matches = 1;
  if (matches && status != e->final.status) {
    /* The ray ended at the step after one of the errors. Its walk stopped
       early, so what the model expects after that point may not happen. */
    relax_events(tag);
    add_event(status, tag, 0);
    for (int i = 0; i < count; i++)
      add_event_opt(p->code[i], -1, p->addr[i], 1);
    for (int k = 0; k < 3; k++)
      visit_slack[k] += e->visits[k];
    reread_slack += e->rereads;
    stack_outcome[stack_kind(status)][0]++;
    cover_pending |= 1u << (status == XRT_AXI_WRITE ? COVER_WRITE_ERROR_END : COVER_FILL_ERROR_END);
    return 1;
  }
  /* The ray ended for another reason first: every error is only logged. A
     stack code that equals the model's own ending cannot be told apart. */
  int ambiguous = matches;
  ambiguous_final = ambiguous;
  if (ambiguous) {
    relax_events(tag);
    add_event_opt(status, tag, 0, 1);
  }
  for (int i = 0; i < count; i++) {
    if (now - p->cycle[i] > gap_max)
      gap_max = now - p->cycle[i];
    add_event_opt(p->code[i], -1, p->addr[i], ambiguous);
    stack_outcome[stack_kind(p->code[i])][1]++;
    cover_pending |= 1u << (p->code[i] == XRT_AXI_WRITE ? COVER_WRITE_ERROR_LOG
                                                          : COVER_FILL_ERROR_LOG);
  }
  return 0;
}


/* SPILL BLOCKS OUTSIDE THE WINDOW */

/* Takes one event of a ray off the expected list, or returns 1 when the log
   already gave it. */
static int drop_event(int tag, int code, uint32_t info)
{
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < num_events; i++) {
      event_t *ev = &events[i];
      if (ev->optional == pass && ev->tag == tag && ev->code == code && ev->info == info) {
        if (ev->optional)
          optional_count[code]--;
        else
          expected_count[code]--;
        *ev = events[--num_events];
        return 0;
      }
    }
  return 1;
}

/* The first response of a ray names its slot. When the walk writes a spill
   block that lies outside the window in that slot, the walk is redone for
   the slot and its expectations are replaced. */
static void resolve_slot(expect_t *e, int tag, int slot)
{
  e->slot_known = 1;
  uint32_t outside = xrt_scene_spill_outside(&scene, slot);
  if (!(e->spilled & outside))
    return;
  expect_t old = *e;
  e->slot = slot;
  walk_expect(e, ray_of(tag), outside);
  e->slot = old.slot;
  if (e->fault == XRT_FAULT_NONE || e->fault == XRT_FAULT_PENDING) {
    note("tag %d: walk in slot %d meets no spill fault", tag, slot);
    return;
  }

  for (int k = 0; k < 3; k++)
    expected_visits[k] += (long)e->visits[k] - (long)old.visits[k];
  expected_rereads += (long)e->rereads - (long)old.rereads;
  if (e->fault_kind_line >= 0)
    visit_slack[e->fault_kind_line]++;

  /* events past the fault never happen, the ending may change */
  int kept[XRT_MAX_EVENTS] = {0};
  for (int i = 0; i < old.num_events; i++) {
    int j;
    for (j = 0; j < e->num_events; j++)
      if (!kept[j] && e->events[j].code == old.events[i].code &&
          e->events[j].info == old.events[i].info)
        break;
    if (j < e->num_events) {
      kept[j] = 1;
      continue;
    }
    if (drop_event(tag, old.events[i].code, old.events[i].info))
      note("tag %d: event %s info %08x logged, but the walk ends at a spill fault before it", tag,
           xrt_status_name(old.events[i].code), old.events[i].info);
  }
  for (int j = 0; j < e->num_events; j++)
    if (!kept[j])
      add_event(e->events[j].code, tag, e->events[j].info);

  if (e->fault == XRT_FAULT_SAME_STEP)
    add_event_opt(XRT_WINDOW, -1, e->fault_addr, 1);
  else if (e->fault == XRT_FAULT_NEXT_LINE)
    add_event(XRT_WINDOW, -1, e->fault_addr);
}

static int compare_fields(int tag, const char *what, const xrt_hit_t *want, uint32_t t,
                          uint32_t u, uint32_t v, uint32_t prim_id, int prim_kind, int front,
                          int inst_valid, uint32_t inst_id, uint32_t user_id)
{
  int bad = 0;
  if (xrt_bits(want->t) != t || xrt_bits(want->u) != u || xrt_bits(want->v) != v ||
      want->prim_id != prim_id || want->prim_kind != prim_kind || want->front_face != front ||
      want->inst_valid != inst_valid || want->inst_id != inst_id || want->user_id != user_id)
    bad = 1;
  if (bad)
    note("tag %d %s fields: expected t=%08x u=%08x v=%08x prim=%08x kind=%d front=%d inst=%d/%08x "
         "user=%06x, got t=%08x u=%08x v=%08x prim=%08x kind=%d front=%d inst=%d/%08x user=%06x",
         tag, what, xrt_bits(want->t), xrt_bits(want->u), xrt_bits(want->v), want->prim_id,
         want->prim_kind, want->front_face, want->inst_valid, want->inst_id, want->user_id, t, u,
         v, prim_id, prim_kind, front, inst_valid, inst_id, user_id);
  return bad;
}

/* Returns 1 for a final response of a known ray, 0 otherwise. */
int tb_check_resp(int kind, int tag, int slot, int seq, int status, int hit, unsigned int t,
                  unsigned int u, unsigned int v, unsigned int prim_id, int prim_kind, int front,
                  int inst_valid, unsigned int inst_id, unsigned int user_id, int *cmd,
                  unsigned int *t_cmd, int *handle_out)
{
  *cmd = XRT_CMD_IGNORE;
  *t_cmd = 0;
  *handle_out = ((slot & 0xFF) << 4) | (seq & 0xF);
  if (tag >= num_rays + num_special || expect[tag].state != 1) {
    note("response kind %d for tag %d, which has no ray in flight (state %d)", kind, tag,
         tag < num_rays + num_special ? expect[tag].state : -1);
    return 0;
  }
  expect_t *e = &expect[tag];
  for (int i = 0; i < num_await; i++)
    if (await_list[i].tag == tag)
      await_list[i--] = await_list[--num_await];
  last_window_end = 0;
  int intake_retired = intake_code(e->final.status);
  if (!e->slot_known && !intake_retired)
    resolve_slot(e, tag, slot & 0xFF);
  if (kind) {
    if (e->slot >= 0 && e->slot != slot)
      note("tag %d candidate from slot %d, earlier from slot %d", tag, slot, e->slot);
    e->slot = slot;
    if (last_seq[slot & 0xFF] >= 0 && seq != ((last_seq[slot & 0xFF] + 1) & 15))
      note("tag %d slot %d candidate sequence %d after %d", tag, slot, seq, last_seq[slot & 0xFF]);
    last_seq[slot & 0xFF] = seq;
    if (e->next >= e->num_cands) {
      note("tag %d: unexpected candidate %d (model has %d), prim %08x kind %d t=%08x", tag,
           e->next, e->num_cands, prim_id, prim_kind, t);
      return 0;
    }
    const xrt_resp_t *want = &e->cands[e->next];
    char what[32];
    snprintf(what, sizeof what, "candidate %d", e->next);
    if (!hit)
      note("tag %d candidate with hit = 0", tag);
    compare_fields(tag, what, &want->fields, t, u, v, prim_id, prim_kind, front, inst_valid,
                   inst_id, user_id);
    float procedural_t;
    xrt_policy(seed, env.shader_cmd, (uint16_t)tag, e->next, want->fields.prim_kind,
               want->fields.prim_id, want->fields.t, cmd, &procedural_t);
    *t_cmd = xrt_bits(procedural_t);
    e->next++;
    return 0;
  }

  const xrt_resp_t *want = &e->final;
  int intake = intake_code(want->status);
  if (!intake) {
    final_cycle[slot & 0xFF] = now;
    if (resolve_stack_errors(e, tag, slot & 0xFF, status)) {
      /* ended by an AXI error of its stack, at or before the spill fault */
      if (e->fault != XRT_FAULT_NONE) {
        add_event_opt(XRT_WINDOW, -1, e->fault_addr, 1);
        if (e->fault_kind_line >= 0)
          visit_slack[e->fault_kind_line]--;
      }
      static const xrt_hit_t none;
      if (hit)
        note("tag %d: stack ending %s with hit = 1", tag, xrt_status_name(status));
      compare_fields(tag, "final", &none, t, u, v, prim_id, prim_kind, front, inst_valid,
                     inst_id, user_id);
      if (e->slot >= 0 && slot != e->slot)
        note("tag %d final from slot %d, candidates from slot %d", tag, slot, e->slot);
      e->state = 2;
      finals_since_reset++;
      cover_pending |= e->cover;
      count_motion(e->cover);
      return 1;
    }
  }
  cover_pending |= e->cover;
  count_motion(e->cover);
  if (e->fault == XRT_FAULT_ENDED && status == XRT_WINDOW) {
    last_window_end = 1;
    window_outcome[0]++;
    cover_pending |= 1u << COVER_WINDOW_SPILL_END;
    if (e->fault_before) {
      window_after_spill++;
      cover_pending |= 1u << COVER_WINDOW_AFTER_SPILL;
    }
    if (e->fault_at_entry)
      cover_pending |= 1u << COVER_WINDOW_BLAS_ENTRY;
    if (error_beside(e, slot & 0xFF))
      cover_pending |= 1u << COVER_WINDOW_NEAR_ERROR;
  } else if ((e->fault == XRT_FAULT_SAME_STEP || e->fault == XRT_FAULT_NEXT_LINE) &&
             status == e->final.status) {
    window_outcome[1]++;
    cover_pending |= 1u << COVER_WINDOW_SPILL_LOG;
  }
  if (only_status >= 0 && tag < num_rays && status != only_status)
    note("tag %d: status %s, every ray of the case must end with %s", tag, xrt_status_name(status),
         xrt_status_name(only_status));
  /* a stack ending with the model's own code may come before the candidates */
  if (e->next != e->num_cands && !(ambiguous_final && !intake && e->next < e->num_cands))
    note("tag %d: final response after %d of %d candidates", tag, e->next, e->num_cands);
  if (status != want->status)
    note("tag %d: status %s, expected %s", tag, xrt_status_name(status),
         xrt_status_name(want->status));
  if (hit != want->hit)
    note("tag %d: hit %d, expected %d", tag, hit, want->hit);
  compare_fields(tag, "final", &want->fields, t, u, v, prim_id, prim_kind, front, inst_valid,
                 inst_id, user_id);
  if (intake && (slot || seq))
    note("tag %d retired at intake with handle %d/%d", tag, slot, seq);
  if (e->slot >= 0 && slot != e->slot)
    note("tag %d final from slot %d, candidates from slot %d", tag, slot, e->slot);
  e->state = 2;
  finals_since_reset++;
  return 1;
}

int tb_ray_state(int index) { return expect[index].state; }
int tb_ray_status(int index) { return expect[index].final.status; }

int tb_in_flight(void)
{
  int count = 0;
  for (int i = 0; i < num_rays + num_special; i++)
    if (expect[i].state == 1)
      count++;
  return count;
}

/* A resume of a triangle candidate was accepted: the walk reads its line again */
void tb_resume_sent(int tag)
{
  if (tag < 0 || tag >= num_rays + num_special || expect[tag].state != 1 || expect[tag].next == 0)
    return;
  const xrt_resp_t *cand = &expect[tag].cands[expect[tag].next - 1];
  if (cand->fields.prim_kind || num_await == MAX_AWAIT)
    return;
  resumed_triangles++;
  await_list[num_await].tag = tag;
  await_list[num_await].line = cand->line;
  await_list[num_await].blas = cand->fields.inst_valid;
  num_await++;
}

void tb_node_read(long long address)
{
  uint32_t line = (uint32_t)(((uint64_t)address - scene.window_base) / 128);
  for (int i = 0; i < num_await; i++)
    if (await_list[i].line == line) {
      reread_after_resume++;
      cover_pending |= 1u << COVER_RESUME_REREAD;
      if (await_list[i].blas)
        cover_pending |= 1u << COVER_RESUME_REREAD_BLAS;
      await_list[i--] = await_list[--num_await];
    }
}

long long tb_resumed_triangles(void) { return resumed_triangles; }
long long tb_reread_after_resume(void) { return reread_after_resume; }

/* MEMORY */

/* Spill blocks past the window have no memory behind them */
static int in_spill(uint64_t addr, int bytes)
{
  return addr >= scene.spill_base && addr + bytes <= scene.spill_base + 256 * 1024 &&
         addr >= scene.window_base && addr + bytes <= scene.window_limit;
}

int tb_mem_read(long long address, svBitVecVal *data)
{
  uint64_t addr = (uint64_t)address;
  memset(data, 0, 32);
  if (addr < scene.window_base || addr + 32 > scene.window_limit)
    return 2;
  uint64_t offset = addr - scene.window_base;
  memcpy(data, scene.image + offset, 32);
  if (!in_spill(addr, 32) && xrt_scene_line_error(&scene, (uint32_t)(offset / 128)))
    return 1;
  return 0;
}

int tb_mem_write(long long address, const svBitVecVal *data, unsigned int strobe)
{
  uint64_t addr = (uint64_t)address;
  if (!in_spill(addr, 32))
    return 1;
  uint8_t bytes[32];
  memcpy(bytes, data, 32);
  for (int i = 0; i < 32; i++)
    if (strobe & (1u << i))
      scene.image[addr - scene.window_base + i] = bytes[i];
  return 0;
}

/* A failed spill write leaves references that end any walk that uses them */
void tb_mem_poison(long long address)
{
  uint64_t addr = (uint64_t)address;
  if (!in_spill(addr, 32))
    return;
  for (int i = 0; i < 32; i += 4) {
    uint32_t word = 0xDEADBEEFu;
    memcpy(&scene.image[addr - scene.window_base + i], &word, 4);
  }
}

/* A node read of a line that no accepted ray visits in the model */
int tb_line_expected(long long address)
{
  uint64_t offset = (uint64_t)address - scene.window_base;
  if ((uint64_t)address < scene.window_base || offset >= window_bytes)
    return 0;
  return visited_lines[offset / 128];
}

int tb_line_error(long long address)
{
  uint64_t offset = (uint64_t)address - scene.window_base;
  return xrt_scene_line_error(&scene, (uint32_t)(offset / 128));
}

/* ERROR LOG AND COUNTERS */

int tb_log_entry(int code, int slot, int tag, unsigned int info)
{
  for (int pass = 0; pass < 2; pass++)
  for (int i = 0; i < num_events; i++) {
    event_t *e = &events[i];
    if (e->optional == pass && e->code == code && e->info == info &&
        (e->tag < 0 || e->tag == tag)) {
      if (intake_code(code) && slot != 0)
        note("log entry %s tag %d with slot %d", xrt_status_name(code), tag, slot);
      *e = events[--num_events];
      return 0;
    }
  }
  /* A stack error of a ray still walking, logged before the ray's final response */
  if (code == XRT_AXI_WRITE || code == XRT_AXI_READ)
    for (int s = 0; s < 256; s++) {
      slot_errors_t *p = &slot_errors[s];
      for (int i = 0; i < p->count; i++)
        if (p->code[i] == code && p->addr[i] == info) {
          p->count--;
          p->code[i] = p->code[p->count];
          p->addr[i] = p->addr[p->count];
          p->cycle[i] = p->cycle[p->count];
          expected_count[code]++;
          stack_outcome[stack_kind(code)][1]++;
          cover_pending |= 1u << (code == XRT_AXI_WRITE ? COVER_WRITE_ERROR_LOG
                                                         : COVER_FILL_ERROR_LOG);
          return 0;
        }
    }
  note("log entry code %s slot %d tag %d info %08x matches no expected event",
       xrt_status_name(code), slot, tag, info);
  return 1;
}

int tb_events_left(void)
{
  int left = 0;
  for (int i = 0; i < num_events; i++)
    left += !events[i].optional;
  return left;
}
int tb_optional_left(void) { return num_events - tb_events_left(); }
static int known_code(int code) { return code >= 0 && code < XRT_NUM_STATUS; }
long long tb_expected_count(int code) { return known_code(code) ? expected_count[code] : 0; }
long long tb_optional_count(int code) { return known_code(code) ? optional_count[code] : 0; }
long long tb_expected_visits(int kind) { return expected_visits[kind]; }
long long tb_visit_slack(int kind) { return visit_slack[kind]; }
long long tb_expected_rereads(void) { return expected_rereads; }
long long tb_reread_slack(void) { return reread_slack; }
long long tb_accepted_good(void) { return accepted_good; }
long long tb_accepted_all(void) { return accepted_all; }
long long tb_accepted_case_good(void) { return accepted_case_good; }
long long tb_finals(void) { return finals_since_reset; }
long long tb_errors(void) { return errors_reported; }

void tb_list_events(int limit)
{
  for (int i = 0; i < num_events && i < limit; i++)
    if (!events[i].optional)
      printf("  unlogged event %s tag %d info %08x\n", xrt_status_name(events[i].code),
             events[i].tag, events[i].info);
}

void tb_summary(void)
{
  long status[XRT_NUM_STATUS] = {0}, done = 0, abandoned = 0, unsent = 0;
  for (int i = 0; i < num_rays + num_special; i++) {
    if (expect[i].state == 2) {
      done++;
      status[expect[i].final.status]++;
    } else if (expect[i].state == 3) {
      abandoned++;
    } else if (expect[i].state == 0 && i < num_rays) {
      unsent++;
    }
  }
  printf("rays done %ld, abandoned by reset %ld, never sent %ld:", done, abandoned, unsent);
  for (int code = 0; code < XRT_NUM_STATUS; code++)
    if (status[code])
      printf(" %s=%ld", xrt_status_name(code), status[code]);
  printf("\n");
}
