#include "xrt_scene.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SETS 64
#define WAYS 4
#define SLOTS 256
#define LATENCY 400
#define LINE_CYCLES 4  /* 128 B at 32 B a cycle */
#define HIT_LOOP 50    /* cycles from a pick to the next ready on a hit */

/* TRACES */

typedef struct {
  uint32_t *lines;
  int count, capacity;
} trace_t;

static void on_visit(void *context, int kind, uint32_t line, int reread)
{
  (void)kind;
  (void)reread;
  trace_t *trace = context;
  if (trace->count == trace->capacity) {
    trace->capacity = trace->capacity ? 2 * trace->capacity : 64;
    trace->lines = realloc(trace->lines, trace->capacity * sizeof *trace->lines);
  }
  trace->lines[trace->count++] = line;
}

/* CACHE */

typedef struct {
  int valid[SETS][WAYS];
  uint32_t tag[SETS][WAYS];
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

static int victim(const cache_t *c, int set)
{
  for (int way = 0; way < WAYS; way++)
    if (!c->valid[set][way])
      return way;
  int bits = c->plru[set];
  if (!(bits & 1))
    return (bits & 2) ? 1 : 0;
  return (bits & 4) ? 3 : 2;
}

static int lookup(cache_t *c, uint32_t line)
{
  int set = line % SETS;
  for (int way = 0; way < WAYS; way++)
    if (c->valid[set][way] && c->tag[set][way] == line / SETS) {
      touch(c, set, way);
      return 1;
    }
  return 0;
}

static void install(cache_t *c, uint32_t line)
{
  int set = line % SETS;
  for (int way = 0; way < WAYS; way++)
    if (c->valid[set][way] && c->tag[set][way] == line / SETS)
      return;
  int way = victim(c, set);
  c->valid[set][way] = 1;
  c->tag[set][way] = line / SETS;
  touch(c, set, way);
}

/* PENDING READS */

typedef struct {
  uint32_t line;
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

int main(int argc, char **argv)
{
  if (argc < 2) {
    fprintf(stderr, "usage: xrt_cache_sim CASE.cfg\n");
    return 2;
  }
  xrt_cfg_t cfg;
  if (xrt_cfg_load(&cfg, argv[1])) {
    fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  xrt_scene_t scene;
  xrt_rayset_t rays;
  xrt_env_t env;
  xrt_scene_build(&scene, &cfg);
  xrt_rays_build(&rays, &scene, &cfg);
  xrt_scene_env(&env, &scene, &cfg);
  uint32_t seed = (uint32_t)xrt_cfg_num(&cfg, "seed", 1);

  /* model traces */
  trace_t *traces = calloc(rays.count, sizeof *traces);
  xrt_walk_t *walk = calloc(1, sizeof *walk);
  xrt_resp_t cands[64], final;
  long status[16] = {0}, total_visits = 0;
  for (int i = 0; i < rays.count; i++) {
    walk->on_visit = on_visit;
    walk->visit_context = &traces[i];
    xrt_walk_ray(walk, &env, &rays.rays[i], seed, cands, 64, &final);
    status[final.status]++;
    total_visits += traces[i].count;
  }

  /* 256 interleaved rays, one lookup a cycle, misses merged per line */
  cache_t cache;
  memset(&cache, 0, sizeof cache);
  int num_pending = 0;
  pending_t *pending = calloc(8192, sizeof *pending);
  heap_t ready = {0};
  int position[SLOTS], ray_of[SLOTS];
  int next_ray = 0;
  long order = 0, now = 0, lookups = 0, hits = 0, reads = 0, merged = 0, port_free = 0;
  long last_done = 0;
  for (int s = 0; s < SLOTS && next_ray < rays.count; s++) {
    ray_of[s] = next_ray++;
    position[s] = 0;
    heap_push(&ready, (event_t){s, order++, s});
  }

  while (ready.count) {
    event_t e = heap_pop(&ready);
    if (e.time > now)
      now = e.time;

    /* installs of reads that arrived by now */
    for (int p = 0; p < num_pending;) {
      if (pending[p].arrival <= now) {
        install(&cache, pending[p].line);
        pending[p] = pending[--num_pending];
      } else {
        p++;
      }
    }

    int s = e.slot;
    trace_t *trace = &traces[ray_of[s]];
    if (position[s] == trace->count) {
      last_done = now;
      if (next_ray < rays.count) {
        ray_of[s] = next_ray++;
        position[s] = 0;
        heap_push(&ready, (event_t){now + 1, order++, s});
      }
      continue;
    }

    uint32_t line = trace->lines[position[s]++];
    lookups++;
    long next;
    if (lookup(&cache, line)) {
      hits++;
      next = now + HIT_LOOP;
    } else {
      long arrival = -1;
      for (int p = 0; p < num_pending; p++)
        if (pending[p].line == line)
          arrival = pending[p].arrival;
      if (arrival < 0) {
        long start = now + LATENCY > port_free ? now + LATENCY : port_free;
        arrival = start + LINE_CYCLES;
        port_free = arrival;
        pending[num_pending].line = line;
        pending[num_pending].arrival = arrival;
        num_pending++;
        reads++;
      } else {
        merged++;
      }
      next = arrival + HIT_LOOP;
    }
    heap_push(&ready, (event_t){next, order++, s});
    now++;
  }

  double hit_rate = (double)(lookups - reads) / lookups;
  double tag_hit_rate = (double)hits / lookups;
  double ceiling = 32.0 / (128.0 * (1.0 - hit_rate));
  printf("case %s\n", argv[1]);
  printf("scene: %d instances over %d BLASes, %d triangles, TLAS %llu lines, BLAS %llu lines\n",
         scene.num_instances, scene.num_blas, scene.num_triangles,
         (unsigned long long)scene.tlas_lines, (unsigned long long)scene.blas_lines);
  printf("rays: %d, HIT %ld, MISS %ld, other %ld\n", rays.count, status[0], status[1],
         rays.count - status[0] - status[1]);
  printf("visits: %ld (%.1f a ray)\n", total_visits, (double)total_visits / rays.count);
  printf("lookups %ld, tag hits %ld, merged misses %ld, line reads %ld\n", lookups, hits, merged,
         reads);
  printf("tag hit rate %.2f%%\n", 100.0 * tag_hit_rate);
  printf("hit rate %.2f%% (lookups without a read of their own)\n", 100.0 * hit_rate);
  printf("bandwidth ceiling %.3f visits per cycle at 32 B/cycle\n", ceiling);
  printf("simulated %.3f visits per cycle (%ld cycles)\n", (double)lookups / last_done, last_done);
  printf("hit rate %s the 68.75%% that 0.8 visits per cycle needs\n",
         hit_rate >= 0.6875 ? "meets" : "is BELOW");
  return 0;
}
