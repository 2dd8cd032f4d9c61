#include <stdlib.h>
#include <string.h>

#include "nen_model.h"
#include "nen_model_fe.h"

#define FE_RING_SAMPLES 8192

static int64_t sat(int64_t a, int w) {
  int64_t hi = (1ll << (w - 1)) - 1, lo = -(1ll << (w - 1));
  return a > hi ? hi : (a < lo ? lo : a);
}

static int64_t shr(int64_t a, int k) { return a >> k; }  /* arithmetic, floor */

static int64_t iabs(int64_t a) { return a < 0 ? -a : a; }

void nen_fe_init(nen_fe_t *fe) {
  memset(fe, 0, sizeof(*fe));
  fe->first = 1;
}

/* core or band reset: arithmetic state, histograms and the published status start over */
void nen_fe_reset(nen_fe_t *fe, int band_reset) {
  nen_fe_cfg_t cfg = fe->cfg, staged = fe->staged;
  int have_staged = fe->have_staged;
  uint32_t gaps = fe->status.gaps, overflows = fe->status.overflows, blanked = fe->status.blanked;
  uint16_t restarts = fe->status.restarts;
  unsigned band_gen = fe->status.band_gen;
  nen_fe_init(fe);
  fe->cfg = cfg;
  fe->staged = staged;
  fe->have_staged = have_staged;
  if (band_reset) {
    fe->status.gaps = gaps;
    fe->status.overflows = overflows;
    fe->status.blanked = blanked;
    fe->status.restarts = restarts;
    fe->status.band_gen = (band_gen + 1) & 0xff;
  }
  /* the first entry after a reset adopts the settings on cfg_i, like a commit */
  fe->have_staged = 1;
}

void nen_fe_commit(nen_fe_t *fe, const nen_fe_cfg_t *cfg) {
  fe->staged = *cfg;
  fe->have_staged = 1;
}

static void notch_clear(nen_fe_notch_t *n) { memset(n, 0, sizeof(*n)); }

static void adopt(nen_fe_t *fe, uint64_t index) {
  nen_fe_cfg_t old = fe->cfg;
  fe->cfg = fe->staged;
  fe->have_staged = 0;
  fe->status.cfg_index = index;
  memset(fe->hist, 0, sizeof(fe->hist));
  fe->hist_count = 0;
  for (int j = 0; j < NEN_FE_NOTCHES; j++)
    if (old.notch[j].enable != fe->cfg.notch[j].enable) notch_clear(&fe->notch[j]);
  if (!fe->cfg.dc_enable) fe->dc[0] = fe->dc[1] = 0;
}

static int floor_log2(uint64_t a) {
  int e = -1;
  while (a) {
    e++;
    a >>= 1;
  }
  return e;
}

/* one processed sample of a notch; x is replaced by the notch output */
void nen_fe_notch_step(nen_fe_notch_t *n, const nen_fe_notch_cfg_t *c, int64_t x[2]) {
  unsigned step = c->step_shift > NEN_FE_STEP_SHIFT_MAX   ? NEN_FE_STEP_SHIFT_MAX
                  : c->step_shift < NEN_FE_STEP_SHIFT_MIN ? NEN_FE_STEP_SHIFT_MIN
                                                          : c->step_shift;
  int64_t z[2] = {shr(n->W[0], 16), shr(n->W[1], 16)};
  int64_t p[2] = {shr(z[0] * n->F1[0] - z[1] * n->F1[1], 14), shr(z[0] * n->F1[1] + z[1] * n->F1[0], 14)};
  int64_t t[2] = {shr(p[0], c->pole_shift), shr(p[1], c->pole_shift)};
  int64_t y[2], f[2];
  for (int r = 0; r < 2; r++) {
    y[r] = sat(x[r] - t[r], 16);
    f[r] = sat(x[r] + p[r] - t[r], 16);
  }
  int64_t g[2] = {n->GY[0] * n->GX[0] + n->GY[1] * n->GX[1], n->GY[1] * n->GX[0] - n->GY[0] * n->GX[1]};
  int e = floor_log2((uint64_t)(iabs(n->GX[0]) + iabs(n->GX[1])));
  if (e < NEN_FE_NORM_MIN) e = NEN_FE_NORM_MIN;
  int outside = z[0] * z[0] + z[1] * z[1] > (1ll << 28) + (1ll << (28 - c->pole_shift));
  for (int r = 0; r < 2; r++) {
    n->W[r] = outside ? n->W[r] - shr(n->W[r], NEN_FE_LEAK_SHIFT) : sat(n->W[r] + n->P[r], 32);
    int64_t inc = shr(g[r] * (1ll << NEN_FE_NORM_SCALE), (int)step + 2 * e);
    if (inc > (1ll << 32)) inc = 1ll << 32;
    if (inc < -(1ll << 32)) inc = -(1ll << 32);
    n->P[r] = inc;
    n->GY[r] = y[r];
    n->GX[r] = n->F1[r];
    n->F1[r] = f[r];
  }

  /* suppression window */
  n->in_sum += (uint64_t)(iabs(x[0]) + iabs(x[1]));
  n->out_sum += (uint64_t)(iabs(y[0]) + iabs(y[1]));
  if (++n->window_count == NEN_FE_NOTCH_WINDOW) {
    n->converged = 2 * n->out_sum <= n->in_sum;
    n->in_sum = 0;
    n->out_sum = 0;
    n->window_count = 0;
  }
  x[0] = y[0];
  x[1] = y[1];
}

static void emit(nen_fe_t *fe, nen_fe_emit_fn fn, void *user, uint64_t index, uint8_t sample, int gap, int overflow,
                 int blanked, int flush) {
  nen_fe_out_t o;
  o.index = index;
  o.sample = sample;
  o.gap = gap;
  o.overflow = overflow;
  o.blanked = blanked;
  o.flush = flush;
  if (gap) fe->status.gaps++;
  if (overflow) fe->status.overflows++;
  if (blanked) fe->status.blanked++;
  if (fn) fn(user, &o);
}

/* arithmetic of one valid entry; returns the ring sample and sets *blanked */
static uint8_t process(nen_fe_t *fe, int xi, int xq, int *blanked_out) {
  const nen_fe_cfg_t *c = &fe->cfg;
  int x[2] = {xi, xq};
  int64_t y[2];

  for (int r = 0; r < 2; r++) {
    if (c->dc_enable) {
      y[r] = 16 * x[r] - shr(fe->dc[r], 20);
      fe->dc[r] = fe->dc[r] + shr((int64_t)x[r] * (1 << 24) - fe->dc[r], c->dc_shift);
    } else {
      y[r] = 16 * x[r];
      fe->dc[r] = 0;
    }
  }

  /* histograms see the raw input */
  if (c->agc_window) {
    for (int r = 0; r < 2; r++) fe->hist[r][x[r] >= 0 ? x[r] : -x[r] - 1]++;
    if (++fe->hist_count == c->agc_window) {
      memcpy(fe->status.agc_bins, fe->hist, sizeof(fe->hist));
      fe->status.agc_windows++;
      memset(fe->hist, 0, sizeof(fe->hist));
      fe->hist_count = 0;
    }
  }

  int over = c->blank_enable && (iabs(y[0]) + iabs(y[1]) > (int64_t)c->blank_threshold);
  int blanked = over || fe->hold != 0;
  if (over) fe->hold = c->blank_hold;
  else if (fe->hold != 0) fe->hold--;
  *blanked_out = blanked;
  if (blanked) return 0;

  for (int j = 0; j < NEN_FE_NOTCHES; j++)
    if (c->notch[j].enable) nen_fe_notch_step(&fe->notch[j], &c->notch[j], y);

  int out[2];
  for (int r = 0; r < 2; r++) out[r] = (int)sat(shr(y[r] * c->gain + 256, 9), 4);
  return (uint8_t)(((out[1] & 0xf) << 4) | (out[0] & 0xf));
}

void nen_fe_entry(nen_fe_t *fe, uint64_t index, int valid, int i, int q, nen_fe_emit_fn fn, void *user) {
  int flush = 0;
  uint64_t fill_from;

  if (fe->first || index - fe->previous - 1 > FE_RING_SAMPLES) {
    if (!fe->first) fe->status.restarts++;
    flush = 1;
    fill_from = index - index % NEN_BLOCK_SAMPLES;
  } else {
    fill_from = fe->previous + 1;
  }
  fe->first = 0;
  fe->previous = index;

  for (uint64_t k = fill_from; k < index; k++) {
    emit(fe, fn, user, k, 0, 0, 1, 0, flush);
    flush = 0;
  }

  if (fe->have_staged) adopt(fe, index);

  if (!valid) {
    emit(fe, fn, user, index, 0, 1, 0, 0, flush);
    return;
  }
  int blanked;
  uint8_t s = process(fe, i, q, &blanked);
  emit(fe, fn, user, index, s, 0, 0, blanked, flush);
}

void nen_fe_notch_z(const nen_fe_t *fe, int j, int *zi, int *zq) {
  *zi = (int)shr(fe->notch[j].W[0], 16);
  *zq = (int)shr(fe->notch[j].W[1], 16);
}
