#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* Time base and PPS of the time chapter, one core cycle per step. Cycle 0 is the first cycle
   with the core reset released. Values are 96 bits: 64-bit whole samples and a 32-bit fraction. */

typedef unsigned __int128 u128;

#define MASK96 ((((u128)1) << 96) - 1)
#define SIGN96 (((u128)1) << 95)
#define MAX_PENDING 16
#define MAX_EDGES 256

typedef struct {
  int64_t cycle;  /* rate and step land in this cycle's increment */
  int set_rate;
  uint32_t rate;
  int set_step;
  u128 step;
} time_commit_t;

typedef struct {
  int64_t cycle;  /* new settings decide edges from this cycle on */
  int64_t written;  /* commit cycle w */
  int enable;
  u128 instant;
  u128 offset;  /* sign-extended to 96 bits */
  uint64_t period;
} pps_commit_t;

typedef struct {
  int64_t cycle;
  uint32_t error;
  int late;
  u128 tb;
} edge_t;

typedef struct {
  int64_t shift;  /* cycle 0 of the time chapter is this cycle */
  int64_t cycle;  /* TB(cycle) is in tb */
  u128 tb;
  uint32_t rate;
  time_commit_t pending[MAX_PENDING];
  int pending_count;
  pps_commit_t pps_pending[MAX_PENDING];
  int pps_pending_count;
  int64_t last_pps_commit;
  int pps_enable;
  u128 instant, target;
  uint64_t period;
  int64_t last_edge;
  uint32_t pps_count;
  uint32_t last_error;
  int last_late;
  u128 last_time;
  edge_t edge[MAX_EDGES];
  int edge_count;
} tm_t;

static u128 make96(long long whole, unsigned frac) {
  return ((((u128)(uint64_t)whole) << 32) | (u128)frac) & MASK96;
}

static u128 extend64(long long v) { return (u128)(__int128)v & MASK96; }

#ifdef __cplusplus
extern "C" {
#endif

void *nen_model_time_new(void) {
  tm_t *t = (tm_t *)calloc(1, sizeof(tm_t));
  t->rate = 1u << 29;
  t->last_edge = -100;
  t->last_pps_commit = -100;
  return t;
}

/* the same with cycle 0 of the time chapter placed at cycle shift */
void *nen_model_time_new_shift(long long shift) {
  tm_t *t = (tm_t *)nen_model_time_new();
  t->shift = shift;
  return t;
}

void nen_model_time_free(void *h) { free(h); }

void *nen_model_time_copy(void *h) {
  tm_t *t = (tm_t *)malloc(sizeof(tm_t));
  memcpy(t, h, sizeof(tm_t));
  return t;
}

/* a commit strobe in cycle w: rate in force from w + 5, step added as S(w + 5) */
void nen_model_time_commit(void *h, long long w, int set_rate, int rate, int set_step, long long step_whole,
                           int step_frac) {
  tm_t *t = (tm_t *)h;
  if (t->pending_count == MAX_PENDING) return;
  time_commit_t *c = &t->pending[t->pending_count++];
  c->cycle = w + 5;
  c->set_rate = set_rate;
  c->rate = (uint32_t)rate;
  c->set_step = set_step;
  c->step = make96(step_whole, (unsigned)step_frac);
}

/* a PPS commit in cycle w decides edges from w + 5 and blanks w + 2 to w + 4 */
void nen_model_time_pps_commit(void *h, long long w, int enable, long long instant_whole, int instant_frac,
                               long long offset, long long period) {
  tm_t *t = (tm_t *)h;
  if (t->pps_pending_count == MAX_PENDING) return;
  pps_commit_t *c = &t->pps_pending[t->pps_pending_count++];
  c->cycle = w + 5;
  c->written = w;
  c->enable = enable;
  c->instant = make96(instant_whole, (unsigned)instant_frac);
  c->offset = extend64(offset);
  c->period = (uint64_t)period;
}

/* evaluate cycle t->cycle, then advance to the next */
static void step(tm_t *t) {
  int64_t m = t->cycle;
  for (int i = 0; i < t->pps_pending_count; i++) {
    if (t->pps_pending[i].written == m) t->last_pps_commit = m;
    if (t->pps_pending[i].cycle == m) {
      pps_commit_t *c = &t->pps_pending[i];
      t->pps_enable = c->enable;
      t->instant = c->instant;
      t->target = (c->instant + c->offset) & MASK96;
      t->period = c->period;
      memmove(c, c + 1, sizeof(*c) * (size_t)(t->pps_pending_count - i - 1));
      t->pps_pending_count--;
      i--;
    }
  }

  u128 diff = (t->tb - t->target) & MASK96;
  if (t->pps_enable && !(diff & SIGN96) && m - t->last_edge > 3 &&
      !(t->last_pps_commit >= m - 4 && t->last_pps_commit <= m - 2)) {
    t->last_edge = m;
    t->last_late = diff >> 32 ? 1 : 0;
    t->last_error = t->last_late ? 0xffffffffu : (uint32_t)diff;
    t->last_time = t->tb;
    t->pps_count++;
    t->instant = (t->instant + (u128)t->period) & MASK96;
    t->target = (t->target + (u128)t->period) & MASK96;
    if (t->edge_count < MAX_EDGES) {
      edge_t *e = &t->edge[t->edge_count++];
      e->cycle = m;
      e->error = t->last_error;
      e->late = t->last_late;
      e->tb = t->tb;
    }
  }

  if (m >= 4 + t->shift) {
    u128 s = 0;
    for (int i = 0; i < t->pending_count; i++) {
      if (t->pending[i].cycle == m) {
        if (t->pending[i].set_rate) t->rate = t->pending[i].rate;
        if (t->pending[i].set_step) s = (s + t->pending[i].step) & MASK96;
        memmove(&t->pending[i], &t->pending[i + 1], sizeof(t->pending[0]) * (size_t)(t->pending_count - i - 1));
        t->pending_count--;
        i--;
      }
    }
    t->tb = (t->tb + t->rate + s) & MASK96;
  }
  t->cycle++;
}

/* advance until TB(cycle) is the current value */
void nen_model_time_run(void *h, long long cycle) {
  tm_t *t = (tm_t *)h;
  while (t->cycle < cycle) step(t);
}

long long nen_model_time_cycle(void *h) { return ((tm_t *)h)->cycle; }
long long nen_model_time_whole(void *h) { return (long long)(uint64_t)(((tm_t *)h)->tb >> 32); }
int nen_model_time_frac(void *h) { return (int)(uint32_t)((tm_t *)h)->tb; }

int nen_model_time_edge_pop(void *h, long long *cycle, int *error, int *late, long long *whole, int *frac) {
  tm_t *t = (tm_t *)h;
  if (!t->edge_count) return 0;
  edge_t e = t->edge[0];
  memmove(&t->edge[0], &t->edge[1], sizeof(t->edge[0]) * (size_t)(t->edge_count - 1));
  t->edge_count--;
  *cycle = e.cycle;
  *error = (int)e.error;
  *late = e.late;
  *whole = (long long)(uint64_t)(e.tb >> 32);
  *frac = (int)(uint32_t)e.tb;
  return 1;
}

/* 0 count, 1 last error, 2 late, 3 last edge time whole, 4 its fraction, 5 next instant whole, 6 its fraction */
long long nen_model_time_pps(void *h, int field) {
  tm_t *t = (tm_t *)h;
  switch (field) {
    case 0: return t->pps_count;
    case 1: return t->last_error;
    case 2: return t->last_late;
    case 3: return (long long)(uint64_t)(t->last_time >> 32);
    case 4: return (uint32_t)t->last_time;
    case 5: return (long long)(uint64_t)(t->instant >> 32);
    case 6: return (uint32_t)t->instant;
    default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
