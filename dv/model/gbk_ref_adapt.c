// =============================================================================
// gbk_ref_adapt.c : sign-sign LMS adaptation of the reference model
// =============================================================================

#include "gbk_ref_adapt.h"
#include "gbk_ref.h"
#include "gbk_ref_cdr.h"
#include "gbk_ref_int.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define COEFS          18
#define COEF_DFE       12
#define COEF_ALPHA     13
#define COEF_LEVEL     14
#define FRACTION_RESET 128
#define V_MIN          (-128 * 256)
#define V_MAX          (127 * 256 + 255)
#define UPDATES_MAX    65535
#define HISTORY        4
#define LOOPS          4
#define LOOP_FFE       0
#define LOOP_DFE       1
#define LOOP_ALPHA     2
#define LOOP_LEVEL     3
#define PHASE_OFF      0
#define PHASE_BURST    1
#define PHASE_HOLD     2
#define K_MAX          65535
#define COUNTS         9
#define WINDOW_MAX     524287
#define WINDOW_MIN     (-524288)

#define CTRL_EN        0x001u
#define CTRL_FRZ_FFE   0x100u
#define CTRL_FRZ_MAIN  0x200u
#define CTRL_FRZ_PRE1  0x400u
#define CTRL_FRZ_DFE   0x800u
#define CTRL_FRZ_ALPHA 0x1000u
#define CTRL_FRZ_LEVEL 0x2000u
#define CDR_EN         0x1u

#define GROUP_FFE      0x01
#define GROUP_DFE      0x02
#define GROUP_SLICER   0x04
#define GROUP_MLSE     0x08

#define STATUS_LIMIT   0x10000u
#define IRQ_ADAPT_SAT  0x004u

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  // Capture in flight
  int      in_flight;
  uint64_t t;
  uint64_t update;
  int      stale;
  int      have_sums;
  int      sum[COEFS];
  int      transitions;
  int      cursor;

  // Spacing rule
  int      have_last;
  uint64_t last;

  // Registers read in cycle U-2
  uint32_t ctrl;
  uint32_t step;
  uint32_t floor;
  uint32_t cdr_ctrl;
  uint32_t track;
  uint32_t holds;
  uint32_t burst;
  uint32_t hold;
  int      running_u2[LOOPS];
  int      tracking_u2[LOOPS];

  // COMMIT writes of the last cycles, by cycle modulo HISTORY
  int history[HISTORY];

  int fraction[COEFS];
  int updates;
  int limit;

  // Update formed at the edge of cycle U, and its write at the edge of U+1
  int      pending;
  int      counted;
  int      write[COEFS];
  int      value[COEFS];
  int      new_fraction[COEFS];
  int      limit_hit[COEFS];
  int      limit_event;
  int      applies[LOOPS];
  int      counts[LOOPS];
  int      frozen_now[COEFS];
  int      write_pending;
  uint64_t write_cycle;
  int      write_stale;
  int      write_unlocked;
  int      write_apply[COEFS];
  int      writing;

  // Gear and settle state of each loop (K, w, window sums, SETTLED), and
  // the loop states of the current cycle
  int     gear_count[LOOPS];
  int     window_count[LOOPS];
  int32_t window_sum[COEFS];
  int     settled[LOOPS];
  int     running_now[LOOPS];
  int     tracking_now[LOOPS];
  int     acq_updates;
  int     settle_limit;
  int     settle_log2;

  // Tracking: phase and update count of each loop, burst sums of the codes
  int     phase[LOOPS];
  int     phase_count[LOOPS];
  int     burst_log2[LOOPS];
  int     hold_log2[LOOPS];
  int64_t burst_sum[COEFS];

  // Last delivered word's set, and counts for tests
  int                out_level[LEVELS];
  int                out_dfe;
  unsigned long long count[COUNTS];
} adapt_t;

static adapt_t ad;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static int64_t asr(int64_t v, int n) {
  int64_t d = (int64_t)1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int sgn(int64_t v) {
  return v > 0 ? 1 : (v < 0 ? -1 : 0);
}

static int group_of(int index) {
  if (index < FFE_TAPS) return GROUP_FFE;
  if (index == COEF_DFE) return GROUP_DFE;
  if (index == COEF_ALPHA) return GROUP_MLSE;
  return GROUP_SLICER;
}

static int *active_coef(coef_set_t *s, int index) {
  if (index < FFE_TAPS) return &s->tap[index];
  if (index == COEF_DFE) return &s->dfe_tap;
  if (index == COEF_ALPHA) return &s->alpha;
  return &s->level[index - COEF_LEVEL];
}

static int loop_of(int index) {
  return index < FFE_TAPS ? LOOP_FFE : index == COEF_DFE ? LOOP_DFE
                                     : index == COEF_ALPHA ? LOOP_ALPHA : LOOP_LEVEL;
}

static int loop_group(int loop) {
  static const int group[LOOPS] = {GROUP_FFE, GROUP_DFE, GROUP_MLSE, GROUP_SLICER};
  return group[loop];
}

static int step_of(int index) {
  int loop = loop_of(index);
  return (int)(((ad.tracking_u2[loop] ? ad.track : ad.step) >> (4 * loop)) & 15);
}

static int field_of(uint32_t reg, int loop) {
  return (int)((reg >> (4 * loop)) & 15);
}

static int frozen(int index) {
  uint32_t c = ad.ctrl;
  if (index < FFE_TAPS) {
    if (c & CTRL_FRZ_FFE) return 1;
    if (index == ad.cursor && (c & CTRL_FRZ_MAIN)) return 1;
    if (index == ad.cursor - 1 && (c & CTRL_FRZ_PRE1) && (ad.cdr_ctrl & CDR_EN)) return 1;
    return 0;
  }
  if (index == COEF_DFE) return (c & CTRL_FRZ_DFE) != 0;
  if (index == COEF_ALPHA) return (c & CTRL_FRZ_ALPHA) || !gbk_m.has_mlse;
  return (c & CTRL_FRZ_LEVEL) != 0;
}

// Loop running in this cycle: enabled, out of soft reset, not frozen whole
static int loop_running(int loop, uint32_t ctrl) {
  if (!(ctrl & CTRL_EN)) return 0;
  switch (loop) {
    case LOOP_FFE: return !(ctrl & CTRL_FRZ_FFE);
    case LOOP_DFE: return !(ctrl & CTRL_FRZ_DFE);
    case LOOP_ALPHA: return !(ctrl & CTRL_FRZ_ALPHA) && gbk_m.has_mlse;
    default: return !(ctrl & CTRL_FRZ_LEVEL);
  }
}

static void gear_clear(int loop, int all) {
  if (all) ad.gear_count[loop] = 0;
  ad.window_count[loop] = 0;
  ad.settled[loop]      = 0;
  for (int i = 0; i < COEFS; i++)
    if (loop_of(i) == loop) ad.window_sum[i] = 0;
}

static void track_restart(int loop, int phase) {
  ad.phase[loop]       = phase;
  ad.phase_count[loop] = 0;
  for (int i = 0; i < COEFS; i++)
    if (loop_of(i) == loop) ad.burst_sum[i] = 0;
}

// CDR_CTRL.EN clear or LOCKED set in the cycle now ending
static int lock_qualified(void) {
  return !(gbk_m.r.cdr_ctrl & CDR_EN) || gbk_cdr_locked_cycle();
}

static void engine_reset(void) {
  ad.in_flight     = 0;
  ad.have_last     = 0;
  ad.have_sums     = 0;
  ad.pending       = 0;
  ad.write_pending = 0;
  ad.updates       = 0;
  for (int i = 0; i < COEFS; i++) ad.fraction[i] = FRACTION_RESET;
  for (int l = 0; l < LOOPS; l++) {
    track_restart(l, PHASE_OFF);
    gear_clear(l, 1);
    ad.running_now[l]  = 0;
    ad.tracking_now[l] = 0;
  }
}

// -----------------------------------------------------------------------------
// Hooks
// -----------------------------------------------------------------------------
void gbk_adapt_reset(void) {
  unsigned long long count[COUNTS];
  memcpy(count, ad.count, sizeof(count));
  memset(&ad, 0, sizeof(ad));
  memcpy(ad.count, count, sizeof(count));
  engine_reset();
}

// Sums of datasheet section 12.2 over symbols 1..S-1 of the captured word
void gbk_adapt_deliver(const word_t *w, const word_t *prev, const word_t *next, const int *y,
                       const int *r) {
  const coef_set_t *s = &w->set;
  int symbols = gbk_m.symbols;
  int window[3 * MAX_SYMBOLS];

  memcpy(ad.out_level, s->level, sizeof(ad.out_level));
  ad.out_dfe = s->dfe_tap;
  if (!ad.in_flight || w->cycle != ad.t) return;

  for (int m = 0; m < symbols; m++) {
    window[m]               = prev ? prev->z[m] : 0;
    window[symbols + m]     = w->z[m];
    window[2 * symbols + m] = next ? next->z[m] : 0;
  }

  memset(ad.sum, 0, sizeof(ad.sum));
  ad.transitions = 0;
  ad.cursor      = s->cursor;
  for (int n = 1; n < symbols; n++) {
    int     a_prev = 2 * r[n - 1] - 3;
    int     q      = r[n - 1] >= 2 ? 1 : -1;
    int64_t ed     = (int64_t)y[n] - s->level[r[n]] - (int64_t)s->dfe_tap * a_prev;
    int64_t em     = (int64_t)y[n] - s->level[r[n]] -
                 asr((int64_t)s->alpha * s->level[r[n - 1]] + 32, 6);
    int e = sgn(s->mlse_en ? em : ed);

    for (int k = 0; k < FFE_TAPS; k++)
      ad.sum[k] -= e * sgn(window[symbols + n + s->cursor - k]);
    ad.sum[COEF_DFE] += sgn(ed) * q;
    ad.sum[COEF_ALPHA] += sgn(em) * q;
    ad.sum[COEF_LEVEL + r[n]] += e;
    if (r[n] != r[n - 1]) ad.transitions++;
  }
  ad.have_sums = 1;
}

static void compute_update(void) {
  const coef_set_t *active = &gbk_m.r.active;

  if (!ad.have_sums) {
    // Cannot happen by the capture and abandon rules; a model fault
    fprintf(stderr, "gbk_ref_adapt: cycle %llu: update without the captured word\n",
            (unsigned long long)gbk_m.cycle);
    abort();
  }
  for (int l = 0; l < LOOPS; l++) ad.applies[l] = ad.counts[l] = 0;
  if (ad.transitions < (int)(ad.floor & 0xFF)) return;

  ad.pending       = 1;
  ad.counted       = 1;
  ad.write_pending = 1;
  ad.write_cycle   = ad.update + 1;
  ad.write_stale   = ad.stale;
  for (int l = 0; l < LOOPS; l++) {
    ad.counts[l]  = ad.running_u2[l];
    ad.applies[l] = ad.counts[l] && !(ad.stale & loop_group(l));
  }
  for (int i = 0; i < COEFS; i++) {
    int     c = *active_coef((coef_set_t *)active, i);
    int     l = loop_of(i);
    int64_t v, w;
    ad.write[i]      = 0;
    ad.limit_hit[i]  = 0;
    ad.frozen_now[i] = frozen(i);
    if (frozen(i) || (ad.stale & group_of(i))) continue;
    if (ad.phase[l] == PHASE_HOLD && ad.applies[l] && ((ad.holds >> l) & 1)) continue;
    v = 256 * (int64_t)c + ad.fraction[i];
    w = v + (int64_t)ad.sum[i] * ((int64_t)1 << step_of(i));
    ad.limit_hit[i] = w < V_MIN || w > V_MAX;
    if (w < V_MIN) w = V_MIN;
    if (w > V_MAX) w = V_MAX;
    ad.write[i]        = 1;
    ad.value[i]        = (int)asr(w, 8);
    ad.new_fraction[i] = (int)(w - 256 * asr(w, 8));
  }
}

// Gear, settle windows, bursts and holds at the end of the cycle
static void loops_update(int merging) {
  const coef_set_t *active = &gbk_m.r.active;
  int               restart = gbk_m.r.adapt_restart;

  for (int l = 0; l < LOOPS; l++) {
    int update = ad.pending && ad.counts[l];

    // Gear and settle window
    if (!ad.running_now[l] || ((restart >> l) & 1)) {
      gear_clear(l, 1);
    } else if (!ad.tracking_now[l]) {
      gear_clear(l, 0);
      if (update && ad.gear_count[l] < K_MAX) ad.gear_count[l]++;
    } else if (update) {
      int     close = ad.window_count[l] + 1 >= (1 << ad.settle_log2);
      int     quiet = 1;
      int64_t bound = (int64_t)ad.settle_limit * (gbk_m.symbols >= 16 ? gbk_m.symbols / 16 : 1);
      for (int i = 0; i < COEFS; i++) {
        int64_t sum;
        if (loop_of(i) != l) continue;
        sum = ad.window_sum[i] + (ad.frozen_now[i] ? 0 : ad.sum[i]);
        if (sum > WINDOW_MAX) sum = WINDOW_MAX;
        if (sum < WINDOW_MIN) sum = WINDOW_MIN;
        if (sum > bound || sum < -bound) quiet = 0;
        ad.window_sum[i] = close ? 0 : (int32_t)sum;
      }
      if (close) {
        ad.settled[l]      = quiet;
        ad.window_count[l] = 0;
      } else {
        ad.window_count[l]++;
      }
    }

    // Bursts and holds
    if (!ad.tracking_now[l]) {
      if (ad.phase[l] != PHASE_OFF || ad.phase_count[l]) track_restart(l, PHASE_OFF);
      continue;
    }
    if (merging & loop_group(l)) {
      if (ad.phase[l] != PHASE_OFF) track_restart(l, PHASE_BURST);
      continue;
    }
    if (ad.writing && ad.write_unlocked) {
      if (ad.phase[l] != PHASE_OFF) track_restart(l, PHASE_BURST);
      continue;
    }
    if (!update || !ad.applies[l]) continue;
    if (!((ad.holds >> l) & 1)) {
      track_restart(l, PHASE_OFF);
      continue;
    }
    if (ad.phase[l] == PHASE_OFF) track_restart(l, PHASE_BURST);
    ad.phase_count[l]++;
    if (ad.phase[l] == PHASE_HOLD) {
      ad.count[6]++;
      if (ad.phase_count[l] >= (1 << ad.hold_log2[l])) track_restart(l, PHASE_BURST);
      continue;
    }

    // Lengths taken at the first update of a burst and at its last
    if (ad.phase_count[l] == 1) ad.burst_log2[l] = field_of(ad.burst, l);
    for (int i = 0; i < COEFS; i++) {
      if (loop_of(i) != l) continue;
      ad.burst_sum[i] += ad.write[i] ? ad.value[i] : *active_coef((coef_set_t *)active, i);
    }
    if (ad.phase_count[l] < (1 << ad.burst_log2[l])) continue;
    for (int i = 0; i < COEFS; i++) {
      int shift = ad.burst_log2[l];
      if (loop_of(i) != l || ad.frozen_now[i]) continue;
      ad.write[i]        = 1;
      ad.value[i]        = (int)asr(ad.burst_sum[i] + ((int64_t)1 << shift >> 1), shift);
      ad.new_fraction[i] = FRACTION_RESET;
    }
    ad.hold_log2[l] = field_of(ad.hold, l);
    track_restart(l, PHASE_HOLD);
    ad.count[5]++;
  }
  gbk_m.r.adapt_restart = 0;
}

void gbk_adapt_clock(int hard, int soft) {
  const regs_t *r = &gbk_m.r;
  uint64_t      c = gbk_m.cycle;
  int           enabled = (r->adapt_ctrl & CTRL_EN) != 0;
  int           qualified = lock_qualified();
  int           ended = 0;

  ad.pending     = 0;
  ad.counted     = 0;
  ad.limit_event = 0;
  ad.writing     = 0;

  // Loop states of this cycle, before its APB write
  ad.acq_updates  = (int)(r->adapt_gear & 0xFFFF);
  ad.settle_limit = (int)(r->adapt_settle & 0xFFFF);
  ad.settle_log2  = (int)((r->adapt_settle >> 16) & 15);
  for (int l = 0; l < LOOPS; l++) {
    ad.running_now[l]  = !hard && !soft && loop_running(l, r->adapt_ctrl);
    ad.tracking_now[l] = ad.running_now[l] && ad.gear_count[l] >= ad.acq_updates;
  }

  if (hard) {
    if (ad.in_flight) ad.count[1]++;
    gbk_adapt_reset();
    return;
  }
  if (soft) {
    if (ad.in_flight) ad.count[1]++;
    engine_reset();
    return;
  }

  // Write cycle U+1 of the update formed at the last edge: an unlocked CDR
  // drops all of it, and a stopped loop or a commit merging at this edge
  // drops its part. The limit event is raised here, before the register
  // file collects this edge's interrupt causes.
  if (ad.write_pending && c == ad.write_cycle) {
    int stale = ad.write_stale | r->commit_mask;
    ad.write_pending  = 0;
    ad.writing        = 1;
    ad.write_unlocked = !qualified;
    if (!qualified) ad.count[7]++;
    for (int i = 0; i < COEFS; i++) {
      ad.write_apply[i] = ad.write[i] && qualified && loop_running(loop_of(i), r->adapt_ctrl);
      if (ad.write_apply[i] && (stale & group_of(i))) {
        ad.write_apply[i] = 0;
        ad.count[8]++;
      }
      if (ad.write_apply[i] && ad.limit_hit[i]) ad.limit_event = 1;
    }
  }

  if (ad.in_flight) {
    if (!enabled || !qualified) {
      ad.in_flight = 0;
      ad.count[1]++;
      if (!qualified) ad.count[7]++;
    } else {
      if (c + 2 == ad.update) {
        ad.ctrl     = r->adapt_ctrl;
        ad.step     = r->adapt_step;
        ad.floor    = r->adapt_floor;
        ad.cdr_ctrl = r->cdr_ctrl;
        ad.track    = r->adapt_track;
        ad.holds    = r->adapt_holds;
        ad.burst    = r->adapt_burst;
        ad.hold     = r->adapt_hold;
        for (int l = 0; l < LOOPS; l++) {
          ad.running_u2[l]  = ad.running_now[l];
          ad.tracking_u2[l] = ad.tracking_now[l];
        }
      }
      if (c == ad.update) {
        compute_update();
        ad.in_flight = 0;
        ended        = 1;
      }
    }
  }

  // Capture of the word offered three cycles ago
  if (enabled && !ad.in_flight && !ended && c >= 3) {
    int            spacing = 1 << ((r->adapt_ctrl >> 4) & 15);
    const word_t  *w = &gbk_m.ring[(c - 3) % RING];
    int            word_ok = w->present && w->cycle == c - 3 && w->alive;
    int            due = word_ok && (!ad.have_last || c - ad.last >= (uint64_t)spacing);
    if (due && !qualified) ad.count[7]++;
    if (due && qualified) {
      ad.in_flight = 1;
      ad.have_sums = 0;
      ad.t         = c - 3;
      ad.update    = ad.t + (uint64_t)gbk_m.latency + 3 + (uint64_t)(gbk_m.symbols / 16);
      ad.have_last = 1;
      ad.last      = c;
      ad.stale     = 0;
      for (int i = 0; i < HISTORY; i++) ad.stale |= ad.history[i];
      ad.count[3]++;
    }
  }
}

int gbk_adapt_commit(int commit, int merging) {
  uint64_t    c = gbk_m.cycle;
  coef_set_t *active = &gbk_m.r.active;
  int         named = 0;

  ad.history[c % HISTORY] = commit;
  if (ad.in_flight && c + 1 <= ad.update) ad.stale |= commit;

  loops_update(merging);
  if (ad.writing) {
    for (int i = 0; i < COEFS; i++) {
      int *coef;
      if (!ad.write_apply[i]) continue;
      coef = active_coef(active, i);
      if (*coef != ad.value[i]) named |= group_of(i);
      *coef          = ad.value[i];
      ad.fraction[i] = ad.new_fraction[i];
    }
    if (ad.limit_event) {
      ad.limit = 1;
      ad.count[2]++;
    }
    if (named) ad.count[4]++;
  }
  if (ad.counted) {
    if (ad.updates < UPDATES_MAX) ad.updates++;
    ad.count[0]++;
  }

  for (int i = 0; i < COEFS; i++)
    if (merging & group_of(i)) ad.fraction[i] = FRACTION_RESET;

  ad.pending = 0;
  ad.counted = 0;
  return named;
}

uint32_t gbk_adapt_status(void) {
  uint32_t v = (uint32_t)ad.updates | (ad.limit ? STATUS_LIMIT : 0);
  const regs_t *r = &gbk_m.r;
  for (int l = 0; l < LOOPS; l++) {
    int running = !r->soft_reset && loop_running(l, r->adapt_ctrl);
    if (running && ad.gear_count[l] >= (int)(r->adapt_gear & 0xFFFF)) v |= 1u << (20 + l);
    if (ad.settled[l]) v |= 1u << (24 + l);
  }
  return v;
}

uint32_t gbk_adapt_track_status(void) {
  uint32_t v = 0;
  for (int l = 0; l < LOOPS; l++) {
    if (ad.phase[l] == PHASE_BURST) v |= 1u << l;
    if (ad.phase[l] == PHASE_HOLD) v |= 1u << (4 + l);
  }
  return v;
}

void gbk_adapt_status_clear(uint32_t bits) {
  if (bits & STATUS_LIMIT) ad.limit = 0;
}

uint32_t gbk_adapt_irq_events(void) {
  return ad.writing && ad.limit_event ? IRQ_ADAPT_SAT : 0;
}

// -----------------------------------------------------------------------------
// Views for tests
// -----------------------------------------------------------------------------
int gbk_ref_adapt_out_coef(int which) {
  if (which >= 0 && which < LEVELS) return ad.out_level[which];
  return ad.out_dfe;
}

unsigned long long gbk_ref_adapt_count(int kind) {
  return (kind >= 0 && kind < COUNTS) ? ad.count[kind] : 0;
}

int gbk_ref_adapt_fraction(int index) {
  return (index >= 0 && index < COEFS) ? ad.fraction[index] : 0;
}

int gbk_ref_adapt_in_flight(void) { return ad.in_flight; }

unsigned long long gbk_ref_adapt_update_cycle(void) { return ad.update; }

unsigned long long gbk_ref_adapt_capture_cycle(void) { return ad.t + 3; }
