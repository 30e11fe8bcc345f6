// =============================================================================
// gbk_ref_cal.c : calibration estimators of the reference model
// =============================================================================

#include "gbk_ref_cal.h"
#include "gbk_ref.h"
#include "gbk_ref_int.h"

#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define LOOPS          2
#define LOOP_OFFSET    0
#define LOOP_GAIN      1
#define STAGES         4
#define STAGE_WINDOWS  4
#define WORD_STAGE     3
#define COUNT_WAIT     7
#define CLOSE_DELAY    2
#define PASS_DELAY     4
#define RESIDUE_DELAY  5
#define RESTART_DELAY  1
#define LIVE_HOLD      5
#define ADDR_TRIM      0x1000u
#define ADDR_RES       0x1100u
#define ACC_MIN        (-(1 << 17))
#define ACC_MAX        ((1 << 17) - 1)
#define GEAR_EN_BIT    4
#define STATUS_DISCARD 0x008u
#define STATUS_SAT     0x700u
#define IRQ_CAL_SAT    0x002u
#define EVENT_RING     8
#define CLIP_RING      8
#define SKEW_EN_BIT    2
#define SKEW_SAT       0x400u
#define SKEW_SETTLED   0x004u
#define ESTIMATE_MAX   8191
#define SKEW_ACC_MIN   (-8192)
#define SKEW_ACC_MAX   8191
#define UPDATE_DELAY   7
#define DECISION_STAGE 10
#define DD_ADD_DELAY   3
#define DD_RING        4
#define LOCK_SPAN      4
#define DRIFT_FACTOR   13
#define ADDR_CDR_FREQ  0x30Cu
#define ADDR_CDR_STAT  0x310u
#define UPDATE_COUNT_MAX 255
#define BLOCK_WINDOWS  4
#define SETTLE_MAX     8191

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  // Activity and enables of the previous cycle
  int      active_prev;
  int      enable_prev[3];
  int      enable_prev2[3];

  // Live in this cycle, and in the cycles before it from bit 0 on
  int      live[LOOPS];
  unsigned live_history[LOOPS];

  // Open window, from its restart to the end of its pass
  int      open;
  uint64_t restart;
  int      log2;
  int      sub_log2;
  uint32_t floor_window;
  uint32_t floor_sub;
  int      words;
  int      sub_words;
  int      transitions;
  int      sub_transitions;
  int      sub_short;
  int64_t  sum[MAX_INTERLEAVES];
  int64_t  abs_sum[MAX_INTERLEAVES];
  int      clips[MAX_INTERLEAVES];
  int      full;
  uint64_t close;
  int      keep;

  // Update pass, fixed in the close cycle
  int      shift[LOOPS];
  int      stage_at_close[LOOPS];
  int      heavy[MAX_INTERLEAVES];
  int      any_heavy;
  int      reference_count;
  int64_t  reference;
  int      judged[LOOPS];
  int      bound[LOOPS];
  int      unjudgeable[LOOPS];
  int      correction[LOOPS][MAX_INTERLEAVES];

  // Loops
  int32_t  acc[LOOPS][MAX_INTERLEAVES];
  int      stage[LOOPS];
  int      stage_windows[LOOPS];
  int      pending[LOOPS][MAX_INTERLEAVES];
  uint64_t pending_cycle[LOOPS][MAX_INTERLEAVES];
  int      pending_value[LOOPS][MAX_INTERLEAVES];

  // Status and events
  int      settled[LOOPS];
  int      started[LOOPS];
  int      block_windows[LOOPS];
  int      block_bad[LOOPS];
  int      block_sum[LOOPS][MAX_INTERLEAVES];
  int      settle_due[LOOPS];
  int      settle_value[LOOPS];
  int      discarded;
  uint32_t sticky;
  uint32_t raised;
  uint32_t sat_ring[EVENT_RING];
  uint32_t irq_events;
  uint64_t clip_ring[CLIP_RING];
} cal_t;

static cal_t cal;

typedef struct {
  int      terms_ready;
  int      new_ready;
  int      missed;
  int      offset_ok;
  int      pending;
  uint64_t update;
  int64_t  step[MAX_INTERLEAVES];
  int64_t  acc[MAX_INTERLEAVES];
  int      settled;
  int      updates;

  // Settle blocks of updates, the first update after an enable left out
  int      left_out;
  int      bound;
  int64_t  estimate[MAX_INTERLEAVES];
  int      block_updates;
  int      block_sum[MAX_INTERLEAVES];
  int      settle_due;
  uint64_t settle_cycle;
  int      settle_value;

  // Decision-directed sums, fed seven cycles after the word is counted
  int64_t  dd_sum[MAX_INTERLEAVES];
  int64_t  dd_terms[DD_RING][MAX_INTERLEAVES];
  int      dd_ready[DD_RING];
  int      counted[RING];
  uint64_t counted_word[RING];
  int      carry;
  int      dd_run;
  unsigned lock_history;
} skew_t;

static skew_t skew;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static int64_t floor_shift(int64_t v, int n) {
  int64_t d = (int64_t)1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int32_t clamp_acc(int64_t v, int *clamped) {
  *clamped = v < ACC_MIN || v > ACC_MAX;
  if (v < ACC_MIN) return ACC_MIN;
  if (v > ACC_MAX) return ACC_MAX;
  return (int32_t)v;
}

static int lead(int64_t v) {
  int position = -1;
  while (v > 0) {
    position++;
    v >>= 1;
  }
  return position;
}

static int acc_trim(int32_t acc) { return (int)floor_shift(acc, 12); }

static int acc_residue(int loop, int32_t acc) {
  int low = acc & 0xFFF;
  return loop == LOOP_OFFSET ? low >> 8 : (low * 41) >> 13;
}

static int *stored_residue(int loop, int k) {
  return loop == LOOP_OFFSET ? &gbk_m.r.res_offset[k] : &gbk_m.r.res_gain[k];
}

static int enable_bit(int loop) { return (int)((gbk_m.r.cal_ctrl >> loop) & 1); }

static int stage_of(int loop, int gear) { return gear ? cal.stage[loop] : STAGES - 1; }

static int slice(int z) { return (z & 0xFF) >> 6; }

static int clamp_settle(int64_t v) {
  return v > SETTLE_MAX ? SETTLE_MAX : v < -SETTLE_MAX ? -SETTLE_MAX : (int)v;
}

static int live_now(int loop) { return cal.live[loop]; }

// Enable set in this cycle and the two before, and either live in the cycle
// before or live in none of the five cycles before that
static int live_next(int loop) {
  unsigned earlier = (1u << (LIVE_HOLD + 1)) - 2;
  if (!(enable_bit(loop) && cal.enable_prev[loop] && cal.enable_prev2[loop])) return 0;
  return (cal.live_history[loop] & 1) || !(cal.live_history[loop] & earlier);
}

// -----------------------------------------------------------------------------
// Window
// -----------------------------------------------------------------------------
static void start_window(uint64_t cycle) {
  const regs_t *r = &gbk_m.r;
  int win_log2 = (int)(r->cal_window & 15);
  int sub_log2 = (int)((r->cal_window >> 4) & 15);
  int gear = (int)((r->cal_ctrl >> GEAR_EN_BIT) & 1);
  int lowest = STAGES - 1;
  int length;

  for (int loop = 0; loop < LOOPS; loop++)
    if (enable_bit(loop) && stage_of(loop, gear) < lowest) lowest = stage_of(loop, gear);
  length = win_log2 - 3 + lowest;
  if (length < 8) length = 8;

  memset(cal.sum, 0, sizeof(cal.sum));
  memset(cal.abs_sum, 0, sizeof(cal.abs_sum));
  memset(cal.clips, 0, sizeof(cal.clips));
  cal.open            = 1;
  cal.restart         = cycle;
  cal.log2            = length;
  cal.sub_log2        = sub_log2 < length ? sub_log2 : length;
  cal.floor_window    = (uint32_t)(((uint64_t)(r->cal_floor & 0xFFFFu) *
                                    (uint64_t)(gbk_m.symbols - 1) << length) >> 16);
  cal.floor_sub       = (uint32_t)(((uint64_t)(r->cal_floor >> 16) *
                                    (uint64_t)(gbk_m.symbols - 1) << cal.sub_log2) >> 16);
  cal.words           = 0;
  cal.sub_words       = 0;
  cal.transitions     = 0;
  cal.sub_transitions = 0;
  cal.sub_short       = 0;
  cal.full            = 0;
  cal.keep            = 0;
}

static void count_word(const word_t *w, uint64_t clip_mask) {
  int symbols = gbk_m.symbols;
  int interleaves = gbk_m.interleaves;
  int count = 0;

  for (int n = 1; n < symbols; n++)
    if (slice(w->z[n]) != slice(w->z[n - 1])) count++;
  for (int k = 0; k < interleaves; k++) {
    int first = w->z[k];
    int second = w->z[k + interleaves];
    cal.sum[k] += first + second;
    cal.abs_sum[k] += (first < 0 ? -first : first) + (second < 0 ? -second : second);
    if ((clip_mask >> k) & 1) cal.clips[k]++;
  }
  skew.new_ready = 1;

  cal.transitions += count;
  cal.sub_transitions += count;
  cal.words++;
  cal.sub_words++;
  if (cal.sub_words == 1 << cal.sub_log2) {
    if ((uint32_t)cal.sub_transitions < cal.floor_sub) cal.sub_short = 1;
    cal.sub_words = 0;
    cal.sub_transitions = 0;
  }
}

// -----------------------------------------------------------------------------
// Update pass
// -----------------------------------------------------------------------------
// Corrections of the window before the gain shift, in 1/16 of a trim code,
// and the bounds of CAL_BOUND in force at the close. A heavily clipped
// interleave adds nothing to the block.
static void judge_window(void) {
  cal.bound[LOOP_OFFSET] = (int)(gbk_m.r.cal_bound & 0xFF);
  cal.bound[LOOP_GAIN] = (int)((gbk_m.r.cal_bound >> 8) & 0xFF);
  cal.unjudgeable[LOOP_OFFSET] = cal.reference_count == 0;
  cal.unjudgeable[LOOP_GAIN] = cal.reference_count == 0 || cal.reference == 0;

  for (int k = 0; k < gbk_m.interleaves; k++) {
    int64_t po, pg;
    cal.correction[LOOP_OFFSET][k] = 0;
    cal.correction[LOOP_GAIN][k] = 0;
    if (cal.heavy[k]) continue;
    po = floor_shift(cal.sum[k] * ((int64_t)1 << 11), cal.log2);
    cal.correction[LOOP_OFFSET][k] = clamp_settle(floor_shift(po, 8));
    if (cal.reference == 0) continue;
    pg = floor_shift(((int64_t)cal.reference_count * cal.abs_sum[k] - cal.reference) *
                         ((int64_t)1 << 20),
                     lead(cal.reference) + 1);
    cal.correction[LOOP_GAIN][k] = clamp_settle(floor_shift(pg, 8));
  }
}

static void close_window(void) {
  const regs_t *r = &gbk_m.r;
  int interleaves = gbk_m.interleaves;
  int gear = (int)((r->cal_ctrl >> GEAR_EN_BIT) & 1);

  for (int loop = 0; loop < LOOPS; loop++) {
    int field = (int)((r->cal_gain >> (4 * loop)) & 15);
    int stage = stage_of(loop, gear);
    cal.stage_at_close[loop] = stage;
    cal.shift[loop] = field - 3 + stage < 0 ? 0 : field - 3 + stage;
    cal.judged[loop] = 1;
  }

  cal.reference = 0;
  cal.reference_count = 0;
  cal.any_heavy = 0;
  for (int k = 0; k < interleaves; k++) {
    cal.heavy[k] = cal.clips[k] >= 1 << (cal.log2 - 1);
    if (cal.heavy[k]) cal.any_heavy = 1;
    if (cal.heavy[k]) continue;
    cal.reference += cal.abs_sum[k];
    cal.reference_count++;
  }
  judge_window();

  // Gear stages count kept windows of live loops, from cycle e+1
  for (int loop = 0; loop < LOOPS; loop++) {
    if (!cal.keep || !live_now(loop)) continue;
    if (++cal.stage_windows[loop] == STAGE_WINDOWS) {
      cal.stage_windows[loop] = 0;
      if (cal.stage[loop] < STAGES - 1) cal.stage[loop]++;
    }
  }
}

static void update_interleave(int k, uint64_t cycle) {
  for (int loop = 0; loop < LOOPS; loop++) {
    int64_t step;
    int32_t before = cal.acc[loop][k];
    int clamped;

    if (!live_now(loop)) continue;
    if (loop == LOOP_OFFSET) {
      step = -floor_shift(cal.sum[k] * ((int64_t)1 << 11), cal.log2 + cal.shift[loop]);
    } else {
      if (cal.reference == 0) continue;
      step = -floor_shift(((int64_t)cal.reference_count * cal.abs_sum[k] - cal.reference) *
                              ((int64_t)1 << 20),
                          lead(cal.reference) + 1 + cal.shift[loop]);
    }
    cal.acc[loop][k] = clamp_acc(before + step, &clamped);
    if (clamped) cal.sat_ring[(cycle + 1) % EVENT_RING] |= 1u << (8 + loop);

    // Trim from the next cycle, residue TRIM_LATENCY cycles later
    gbk_m.r.trim[loop][k] = acc_trim(cal.acc[loop][k]);
    cal.pending[loop][k] = 1;
    cal.pending_cycle[loop][k] = cycle + RESIDUE_DELAY;
    cal.pending_value[loop][k] = acc_residue(loop, cal.acc[loop][k]);
  }
}

// A loop whose enable held from e+5 judges the window. The first window it
// judges after an enable or a reset is left out, and the others are summed
// in blocks of four, whose settled bit is written at the end of e+I+5.
static void finish_pass(void) {
  for (int loop = 0; loop < LOOPS; loop++) {
    int below;
    if (!enable_bit(loop) || !cal.judged[loop]) continue;
    if (!cal.started[loop]) {
      cal.started[loop] = 1;
      continue;
    }

    for (int k = 0; k < gbk_m.interleaves; k++) cal.block_sum[loop][k] += cal.correction[loop][k];
    if (cal.unjudgeable[loop]) cal.block_bad[loop] = 1;
    if (++cal.block_windows[loop] < BLOCK_WINDOWS) continue;

    below = !cal.block_bad[loop];
    for (int k = 0; k < gbk_m.interleaves; k++) {
      int sum = cal.block_sum[loop][k];
      if (sum > BLOCK_WINDOWS * cal.bound[loop] || -sum > BLOCK_WINDOWS * cal.bound[loop]) below = 0;
    }
    cal.settle_due[loop] = 1;
    cal.settle_value[loop] = below;
    cal.block_windows[loop] = 0;
    cal.block_bad[loop] = 0;
    memset(cal.block_sum[loop], 0, sizeof(cal.block_sum[loop]));
  }
}

static void forget_judged(int loop) {
  cal.settled[loop] = 0;
  cal.started[loop] = 0;
  cal.block_windows[loop] = 0;
  cal.block_bad[loop] = 0;
  cal.settle_due[loop] = 0;
  memset(cal.block_sum[loop], 0, sizeof(cal.block_sum[loop]));
}

// -----------------------------------------------------------------------------
// Hand writes
// -----------------------------------------------------------------------------
// A TRIM or RES write of interleave k that lands in this cycle cancels the
// waiting residue changes of k in the loops whose fields it strobes. A TRIM
// write is also ignored in the first cycle after its loop's enable clears,
// because the trim register still takes the loop's code in that cycle.
static void cancel_changes(uint64_t cycle) {
  unsigned address = gbk_m.apb_addr;
  int interleaves = gbk_m.interleaves;
  int trim = address >= ADDR_TRIM && address < ADDR_TRIM + 4u * (unsigned)interleaves;
  int res = address >= ADDR_RES && address < ADDR_RES + 4u * (unsigned)interleaves;
  int k;

  if (!gbk_m.apb_valid || !gbk_m.apb_write || gbk_m.pslverr || !(trim || res)) return;
  k = (int)((address - (trim ? ADDR_TRIM : ADDR_RES)) / 4);
  for (int loop = 0; loop < LOOPS; loop++) {
    int strobe = (gbk_m.apb_strb >> (trim ? loop : 2 * loop)) & 1;
    int owned = enable_bit(loop) || (trim && cal.enable_prev[loop]);
    if (!strobe || owned) continue;
    if (cal.pending[loop][k] && cal.pending_cycle[loop][k] >= cycle) cal.pending[loop][k] = 0;
  }
}

// -----------------------------------------------------------------------------
// Skew estimator
// -----------------------------------------------------------------------------
static int log2_exact(int v) {
  int n = 0;
  while ((1 << n) < v) n++;
  return n;
}

// Steps of the window's estimates, applied to the accumulators at e+6
static void solve(uint64_t cycle, const int64_t *estimates) {
  const regs_t *r = &gbk_m.r;
  int gear = (int)((r->cal_ctrl >> GEAR_EN_BIT) & 1);
  int fast = gear && skew.updates < (int)((r->cal_skew_gear >> 8) & 0xFF);
  int shift = fast ? (int)(r->cal_skew_gear & 15) : (int)((r->cal_gain >> 8) & 15);
  int64_t bound = (int64_t)((r->cal_bound >> 16) & 0xFF);

  skew.left_out = skew.updates == 0;
  skew.bound = (int)bound;
  for (int k = 0; k < gbk_m.interleaves; k++) {
    int64_t estimate = estimates[k];
    if (estimate > ESTIMATE_MAX) estimate = ESTIMATE_MAX;
    if (estimate < -ESTIMATE_MAX) estimate = -ESTIMATE_MAX;
    skew.estimate[k] = estimate;
    skew.step[k] = floor_shift(16 * estimate, shift);
  }
  skew.pending = 1;
  skew.update = cycle + UPDATE_DELAY;
}

static void apply_steps(uint64_t cycle) {
  int clamped = 0;

  for (int k = 0; k < gbk_m.interleaves; k++) {
    int64_t next = skew.acc[k] - skew.step[k];
    if (next < SKEW_ACC_MIN || next > SKEW_ACC_MAX) clamped = 1;
    skew.acc[k] = next < SKEW_ACC_MIN ? SKEW_ACC_MIN : next > SKEW_ACC_MAX ? SKEW_ACC_MAX : next;
    gbk_m.r.trim[2][k] = (int)floor_shift(skew.acc[k], 8);
  }
  if (skew.updates < UPDATE_COUNT_MAX) skew.updates++;
  if (clamped) cal.sat_ring[(cycle + 1) % EVENT_RING] |= SKEW_SAT;
  if (skew.left_out) return;

  // Estimates summed over blocks of four updates, SKEW_SETTLED written at
  // the end of e+8 of the fourth
  for (int k = 0; k < gbk_m.interleaves; k++) skew.block_sum[k] += (int)skew.estimate[k];
  if (++skew.block_updates < BLOCK_WINDOWS) return;
  skew.settle_value = 1;
  for (int k = 0; k < gbk_m.interleaves; k++)
    if (skew.block_sum[k] > BLOCK_WINDOWS * skew.bound ||
        -skew.block_sum[k] > BLOCK_WINDOWS * skew.bound)
      skew.settle_value = 0;
  skew.settle_due = 1;
  skew.settle_cycle = cycle + 1;
  skew.block_updates = 0;
  memset(skew.block_sum, 0, sizeof(skew.block_sum));
}

static void forget_updates(void) {
  skew.block_updates = 0;
  skew.settle_due = 0;
  memset(skew.block_sum, 0, sizeof(skew.block_sum));
}

// Own timing of each interleave, less k/S of the CDR's phase step per word
static void estimate_decision(int64_t *estimates) {
  int interleaves = gbk_m.interleaves;
  int scale = log2_exact(gbk_m.symbols) + 17;
  uint32_t raw = gbk_ref_reg_value(ADDR_CDR_FREQ) & 0xFFFFFFu;
  int64_t frequency = (int64_t)(raw ^ 0x800000u) - 0x800000;

  for (int k = 0; k < interleaves; k++) {
    int64_t drift = floor_shift((int64_t)DRIFT_FACTOR * k * frequency + ((int64_t)1 << (scale - 1)),
                                scale);
    estimates[k] = floor_shift(skew.dd_sum[k] - skew.dd_sum[0], cal.log2 - 3) + drift;
  }
}

// FFE and DFE of the word offered DECISION_STAGE cycles ago, and its
// decision-directed terms if the window counted it
static void decide_word(uint64_t cycle) {
  int symbols = gbk_m.symbols;
  int interleaves = gbk_m.interleaves;
  uint64_t offered;
  const word_t *w, *prev, *next;
  int y[MAX_SYMBOLS], dec[MAX_SYMBOLS], thresh[12];
  int carry = skew.carry;
  int slot;

  if (cycle < DECISION_STAGE) return;
  offered = cycle - DECISION_STAGE;
  w = &gbk_m.ring[offered % RING];
  if (!(w->present && w->cycle == offered && w->alive)) return;
  prev = &gbk_m.ring[(offered - 1) % RING];
  next = &gbk_m.ring[(offered + 1) % RING];
  gbk_ref_ffe(symbols, (prev->present && prev->cycle + 1 == offered && prev->alive) ? prev->z : NULL,
              w->z, (next->present && next->cycle == offered + 1 && next->alive) ? next->z : NULL,
              w->set.tap, w->set.cursor, y);
  gbk_ref_dfe_thresholds(w->set.level, w->set.thresh, w->set.dfe_tap, w->set.thresh_prog, thresh);
  skew.carry = gbk_ref_dfe(symbols, y, thresh, carry, dec);

  if (!skew.counted[offered % RING] || skew.counted_word[offered % RING] != offered) return;
  skew.counted[offered % RING] = 0;
  slot = (int)((cycle + DD_ADD_DELAY) % DD_RING);
  {
    int64_t q[MAX_SYMBOLS];
    for (int n = 0; n < symbols - 1; n++) {
      int before = n == 0 ? carry : dec[n - 1];
      int64_t error = (int64_t)y[n] - w->set.level[dec[n]] - (int64_t)w->set.dfe_tap * (2 * before - 3);
      q[n] = error * (dec[n + 1] - before);
    }
    for (int k = 0; k < interleaves; k++)
      skew.dd_terms[slot][k] = k < interleaves - 1 ? q[k] + q[k + interleaves] : 2 * q[k];
  }
  skew.dd_ready[slot] = 1;
}

static void add_decision_terms(uint64_t cycle, int restart) {
  int slot = (int)(cycle % DD_RING);
  if (restart) memset(skew.dd_sum, 0, sizeof(skew.dd_sum));
  if (!skew.dd_ready[slot]) return;
  skew.dd_ready[slot] = 0;
  for (int k = 0; k < gbk_m.interleaves; k++) skew.dd_sum[k] += skew.dd_terms[slot][k];
}

// After the window logic of the cycle; offset_settled is OFS_SETTLED as read
// in this cycle
static void skew_clock(uint64_t cycle, int soft, int offset_settled) {
  const regs_t *r = &gbk_m.r;
  int interleaves = gbk_m.interleaves;
  int enabled = (int)((r->cal_ctrl >> SKEW_EN_BIT) & 1);
  int closing = cal.full && cycle == cal.close;
  int locked = (int)(gbk_ref_reg_value(ADDR_CDR_STAT) & 1);
  unsigned span = (1u << LOCK_SPAN) - 1;
  int span_locked;
  int64_t estimates[MAX_INTERLEAVES];

  // Lock from three cycles before a window's start, because its sums begin
  // with the decisions formed then
  skew.lock_history = ((skew.lock_history << 1) | (unsigned)locked) & span;
  span_locked = skew.lock_history == span;

  // Decisions of the word at cycle 10 of the pipeline
  if (soft) skew.carry = 0;
  else decide_word(cycle);

  if (!enabled || soft) {
    // A close clears the record of left-out words even with the estimator
    // off, and a word added in the close cycle belongs to the next window
    if (soft || closing) skew.missed = 0;
    if (!soft && skew.terms_ready) skew.missed = 1;
    memset(skew.dd_sum, 0, sizeof(skew.dd_sum));
    skew.dd_ready[cycle % DD_RING] = 0;
    skew.pending = 0;
    skew.settled = 0;
    skew.updates = 0;
    forget_updates();
    skew.offset_ok = 0;
    skew.dd_run = span_locked;

    // Accumulators follow the codes on the trim outputs while the estimator
    // is off
    if (!enabled)
      for (int k = 0; k < interleaves; k++) {
        gbk_m.r.trim[2][k] = r->trim_out[2][k];
        skew.acc[k] = 256 * (int64_t)r->trim_out[2][k];
      }
  } else {
    int accepted = closing && cal.keep && skew.offset_ok && !skew.missed && !cal.any_heavy &&
                   skew.dd_run && locked;
    if (accepted) {
      estimate_decision(estimates);
      solve(cycle, estimates);
    } else if (closing) {
      // A discarded window restarts the block, keeping the update count
      forget_updates();
    }
    add_decision_terms(cycle, closing);
    skew.dd_run = closing ? span_locked : skew.dd_run && locked;
    if (closing) skew.missed = 0;
    if (offset_settled || !(r->cal_ctrl & 1)) skew.offset_ok = 1;

    if (skew.settle_due && cycle == skew.settle_cycle) {
      skew.settle_due = 0;
      skew.settled = skew.settle_value;
    }
    if (skew.pending && cycle == skew.update) {
      skew.pending = 0;
      apply_steps(cycle);
    }
  }

  skew.terms_ready = skew.new_ready;
  skew.new_ready = 0;
}

// -----------------------------------------------------------------------------
// Hooks
// -----------------------------------------------------------------------------
void gbk_cal_reset(void) {
  memset(&cal, 0, sizeof(cal));
  memset(&skew, 0, sizeof(skew));
}

void gbk_cal_clock(int soft) {
  const regs_t *r = &gbk_m.r;
  uint64_t cycle = gbk_m.cycle;
  int interleaves = gbk_m.interleaves;
  int enables[3];
  int active;
  int offset_settled;
  uint64_t clip_now = 0;

  for (int loop = 0; loop < 3; loop++) enables[loop] = (int)((r->cal_ctrl >> loop) & 1);
  for (int loop = 0; loop < LOOPS; loop++) cal.live[loop] = live_next(loop);
  active = (enables[0] || enables[1] || enables[2]) && !soft;
  offset_settled = cal.settled[LOOP_OFFSET] && enables[LOOP_OFFSET] && !soft;

  cal.irq_events = 0;
  cal.raised = 0;

  // Saturation events due this cycle
  if (cal.sat_ring[cycle % EVENT_RING]) {
    cal.raised |= cal.sat_ring[cycle % EVENT_RING];
    cal.sticky |= cal.sat_ring[cycle % EVENT_RING];
    cal.irq_events |= IRQ_CAL_SAT;
    cal.sat_ring[cycle % EVENT_RING] = 0;
  }

  // Clip flags of the word offered this cycle, for the window's clip counts
  for (int f = 0; f < gbk_m.symbols; f++)
    if (gbk_m.adc[f] == 0 || gbk_m.adc[f] == 63) clip_now |= 1ull << (f / 2);

  if (!active) {
    cal.open = 0;
    cal.discarded = 0;
  } else {
    if (!cal.active_prev) start_window(cycle);

    if (cal.open) {
      // Word at the estimators this cycle
      if (!cal.full && cycle >= cal.restart + COUNT_WAIT && cycle >= WORD_STAGE) {
        uint64_t offered = cycle - WORD_STAGE;
        const word_t *w = &gbk_m.ring[offered % RING];
        if (w->present && w->cycle == offered && w->alive) {
          count_word(w, cal.clip_ring[offered % CLIP_RING]);
          skew.counted[offered % RING] = 1;
          skew.counted_word[offered % RING] = offered;
          if (cal.words == 1 << cal.log2) {
            cal.full = 1;
            cal.close = cycle + CLOSE_DELAY;
            cal.keep = (uint32_t)cal.transitions >= cal.floor_window && !cal.sub_short;
          }
        }
      }

      // DISCARDED reads its new value in the close cycle
      if (cal.full && cycle + 1 == cal.close) cal.discarded = !cal.keep;
      if (cal.full && cycle == cal.close) close_window();

      // A loop is judged only if its enable holds from e+5 to e+I+4
      if (cal.full && cycle >= cal.close + PASS_DELAY + 1 &&
          cycle <= cal.close + PASS_DELAY + (uint64_t)interleaves)
        for (int loop = 0; loop < LOOPS; loop++)
          if (!enables[loop]) cal.judged[loop] = 0;

      // Interleave k is written at the end of cycle e+5+k
      if (cal.full && cal.keep && cycle >= cal.close + PASS_DELAY + 1 &&
          cycle <= cal.close + PASS_DELAY + (uint64_t)interleaves) {
        int k = (int)(cycle - cal.close - PASS_DELAY - 1);
        if (!cal.heavy[k]) update_interleave(k, cycle);
      }
      if (cal.full && cal.keep && cycle == cal.close + PASS_DELAY + (uint64_t)interleaves)
        finish_pass();

      // Settled bits of a block that ended with this window, and the next
      // window's restart in cycle e+I+6, once the last interleave's trim is
      // on its output
      if (cal.full && cycle == cal.close + PASS_DELAY + (uint64_t)interleaves + RESTART_DELAY) {
        for (int loop = 0; loop < LOOPS; loop++)
          if (cal.settle_due[loop]) cal.settled[loop] = cal.settle_value[loop];
        memset(cal.settle_due, 0, sizeof(cal.settle_due));
        cal.open = 0;
      }
    } else if (cal.full) {
      start_window(cycle);
    }
  }

  skew_clock(cycle, soft, offset_settled);
  cancel_changes(cycle);

  for (int loop = 0; loop < LOOPS; loop++) {
    int live = cal.live[loop];

    // Residue changes due this cycle land whether or not the loop is still
    // enabled, and through a soft reset
    for (int k = 0; k < interleaves; k++) {
      if (!cal.pending[loop][k] || cal.pending_cycle[loop][k] != cycle) continue;
      cal.pending[loop][k] = 0;
      *stored_residue(loop, k) = cal.pending_value[loop][k];
    }

    // A loop that is not live reloads its accumulators from the codes on its
    // trim outputs and its stored residues
    if (!live) {
      int scale = loop == LOOP_OFFSET ? 256 : 200;
      for (int k = 0; k < interleaves; k++) {
        int clamped;
        gbk_m.r.trim[loop][k] = r->trim_out[loop][k];
        cal.acc[loop][k] = clamp_acc(
            (int64_t)r->trim_out[loop][k] * 4096 + (int64_t)*stored_residue(loop, k) * scale,
            &clamped);
      }
    }

    // Stage, settled bit and judged windows clear while the enable is clear
    // or in soft reset, ahead of a settled bit written in the same cycle
    if (!enables[loop] || soft) {
      cal.stage[loop] = 0;
      cal.stage_windows[loop] = 0;
      forget_judged(loop);
    }
  }

  cal.clip_ring[cycle % CLIP_RING] = clip_now;
  cal.active_prev = active;
  for (int loop = 0; loop < LOOPS; loop++)
    cal.live_history[loop] = ((cal.live_history[loop] << 1) | (unsigned)cal.live[loop]) & 63u;
  for (int loop = 0; loop < 3; loop++) {
    cal.enable_prev2[loop] = cal.enable_prev[loop];
    cal.enable_prev[loop] = enables[loop];
  }
}

// A settled bit clears at the end of a cycle with its enable clear or soft
// reset in force, so it still reads set in the first such cycle
uint32_t gbk_cal_status(void) {
  const regs_t *r = &gbk_m.r;
  int active = (r->cal_ctrl & 7) && !r->soft_reset;
  uint32_t v = cal.sticky & STATUS_SAT;
  for (int loop = 0; loop < LOOPS; loop++)
    if (cal.settled[loop]) v |= 1u << loop;
  if (cal.discarded && active) v |= STATUS_DISCARD;
  if (skew.settled) v |= SKEW_SETTLED;
  return v;
}

void gbk_cal_status_clear(uint32_t bits) { cal.sticky &= ~(bits & STATUS_SAT & ~cal.raised); }

uint32_t gbk_cal_irq_events(void) { return cal.irq_events; }

// -----------------------------------------------------------------------------
// Window position
// -----------------------------------------------------------------------------
int gbk_ref_cal_window_age(void) {
  if (!cal.open || cal.full) return -1;
  return (int)(gbk_m.cycle - cal.restart);
}

int gbk_ref_cal_window_left(void) {
  if (!cal.open || cal.full) return -1;
  return (1 << cal.log2) - cal.words + COUNT_WAIT;
}

int64_t gbk_ref_cal_close_cycle(void) { return cal.full ? (int64_t)cal.close : -1; }

int gbk_ref_cal_window_kept(void) { return cal.full ? cal.keep : -1; }

// -----------------------------------------------------------------------------
// Settle blocks
// -----------------------------------------------------------------------------
int gbk_ref_cal_block_position(int loop) {
  if (loop == SKEW_EN_BIT) return skew.updates == 0 ? -1 : skew.block_updates;
  if (loop < 0 || loop >= LOOPS) return -1;
  return cal.started[loop] ? cal.block_windows[loop] : -1;
}

int gbk_ref_cal_settle_due(int loop) {
  if (loop == SKEW_EN_BIT)
    return skew.settle_due && skew.settle_cycle == gbk_m.cycle ? skew.settle_value : -1;
  if (loop < 0 || loop >= LOOPS) return -1;
  return cal.settle_due[loop] ? cal.settle_value[loop] : -1;
}

int64_t gbk_ref_cal_skew_update_cycle(void) { return skew.pending ? (int64_t)skew.update : -1; }
