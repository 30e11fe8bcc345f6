// =============================================================================
// gbk_ref_cdr.c : clock recovery of the reference model
// =============================================================================

#include "gbk_ref_cdr.h"
#include "gbk_ref.h"
#include "gbk_ref_int.h"

#include <stdint.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define PHASE_BITS    24
#define PHASE_MASK    ((1u << PHASE_BITS) - 1u)
#define CODE_SHIFT    17
#define SUM_BITS      32
#define STEPS_BITS    32
#define DETECT_STAGE  6
#define CARRY         3
#define MIN_WINDOW    16
#define SLEW_SPAN     64
#define AMBIG_SPAN    16
#define STATUS_SAT    0x100u
#define STATUS_SLIP   0x200u
#define STATUS_SUM    0x400u
#define STATUS_STEPS  0x800u
#define STATUS_STICKY (STATUS_SAT | STATUS_SLIP | STATUS_SUM | STATUS_STEPS)
#define IRQ_CDR_SAT   0x008u

#define CTRL_EN       0x1u
#define CTRL_FD       0x2u
#define CTRL_GEAR     0x4u
#define CTRL_DFE_SUB  0x8u


// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  int     valid;
  int64_t sum;
  int     ambiguous;
} stage_t;

// Gain terms of a word, registered for the next cycle's update
typedef struct {
  int     valid;
  int64_t d;
  int64_t p;
  int64_t i;
  int64_t sum;
  int     ambiguous;
} term_t;

typedef struct {
  uint32_t phase;
  int32_t  freq;
  int      carry[CARRY];
  stage_t  terms;
  stage_t  total;
  term_t   term;

  int      locked;
  int      locked_cycle;
  int      settled;
  int      slew_left;
  int      slew_down;
  int      window_age;
  int      judged;
  int      bad;
  int64_t  window_sum;
  int64_t  window_steps;
  int64_t  mean_limit_sum;
  int64_t  limit_sum;
  int64_t  mean_a;
  int64_t  mean_d;
  int64_t  mean_e;
  int      shift_d;
  int      shift_e;
  int      last_valid;
  int64_t  last_d;
  int64_t  last_e;
  int64_t  cross;
  int      block_count;
  int      block_ok;
  int64_t  block_d;
  int64_t  block_a;
  int      slip_pending;
  int      sum_sat_pending;
  int      steps_sat_pending;

  int      was_enabled;
  int      pi_code_open;

  int      sat_pending;
  uint32_t raised;
  uint32_t sticky;
  uint32_t irq_events;

  int64_t  probe_sum;
  int      probe_ambiguous;
  int      probe_used;
} cdr_t;

static cdr_t cdr;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static int64_t asr(int64_t v, int n) {
  int64_t d = (int64_t)1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int64_t clamp64(int64_t v, int64_t lo, int64_t hi) {
  return v < lo ? lo : (v > hi ? hi : v);
}

static const word_t *word_at(uint64_t cycle) {
  const word_t *w = &gbk_m.ring[cycle % RING];
  return (w->present && w->cycle == cycle) ? w : NULL;
}

static int step_clamp(void) {
  return gbk_m.symbols / 16 > 1 ? gbk_m.symbols / 16 : 1;
}

// Largest W with S * 2^W <= 128
static int word_scale(void) {
  int w = 0;
  while (gbk_m.symbols << (w + 1) <= MAX_SYMBOLS) w++;
  return w;
}

static int enabled(void) {
  return (gbk_m.r.cdr_ctrl & CTRL_EN) != 0;
}

// -----------------------------------------------------------------------------
// Phase detector
// -----------------------------------------------------------------------------
static int slice(int y, const int *thresh) {
  return (y >= thresh[0]) + (y >= thresh[1]) + (y >= thresh[2]);
}

// Sum of the Mueller-Muller terms of a word and its count of ambiguous
// symbols, with the carried outputs in front of its own
static int64_t detect(const word_t *w, const int *y, int dfe_sub, int *ambiguous) {
  const coef_set_t *s = &w->set;
  int count = gbk_m.symbols + CARRY;
  int thresh[LEVELS * THRESHOLDS];
  int middle[THRESHOLDS];
  int value[MAX_SYMBOLS + CARRY];
  int plain[MAX_SYMBOLS + CARRY];
  int amp[MAX_SYMBOLS + CARRY];
  int dec[MAX_SYMBOLS + CARRY];
  int64_t u[MAX_SYMBOLS + CARRY];
  int64_t total = 0;

  gbk_ref_dfe_thresholds(s->level, s->thresh, s->dfe_tap, s->thresh_prog, thresh);
  for (int i = 0; i < THRESHOLDS; i++)
    middle[i] = (int)asr((int64_t)thresh[3 + i] + thresh[6 + i], 1);

  // Index k stands for symbol n = k - 3
  for (int k = 0; k < CARRY; k++) value[k] = cdr.carry[k];
  for (int n = 0; n < gbk_m.symbols; n++) value[n + CARRY] = y[n];

  for (int k = 0; k < count; k++) plain[k] = slice(value[k], middle);
  for (int k = 1; k < count; k++) {
    dec[k] = slice(value[k], &thresh[3 * plain[k - 1]]);
    amp[k] = 2 * dec[k] - 3;
  }
  for (int k = 2; k < count; k++)
    u[k] = dfe_sub ? (int64_t)value[k] - (int64_t)s->dfe_tap * amp[k - 1] : value[k];
  for (int k = CARRY; k < count; k++)
    total += u[k] * amp[k - 1] - u[k - 1] * amp[k];

  // Symbols near a threshold of the slicer that the previous decision picks
  *ambiguous = 0;
  for (int k = CARRY; k < count; k++) {
    const int *t = &thresh[3 * dec[k - 1]];
    int near = 0;
    for (int i = 0; i < THRESHOLDS; i++)
      if (value[k] > t[i] - AMBIG_SPAN && value[k] < t[i] + AMBIG_SPAN) near = 1;
    *ambiguous += near;
  }
  return total;
}

// Detector stage of the word offered DETECT_STAGE cycles ago, then the
// carried outputs
static void detector_clock(int in_reset) {
  const word_t *w = NULL;
  int y[MAX_SYMBOLS];
  int fresh = 0;
  int ambiguous = 0;
  int64_t sum = 0;

  if (gbk_m.cycle >= DETECT_STAGE) {
    uint64_t t = gbk_m.cycle - DETECT_STAGE;
    const word_t *prev = t > 0 ? word_at(t - 1) : NULL;
    const word_t *next = word_at(t + 1);
    w = word_at(t);
    if (w && w->alive) {
      gbk_ref_ffe(gbk_m.symbols, (prev && prev->alive) ? prev->z : NULL, w->z,
                  (next && next->alive) ? next->z : NULL, w->set.tap, w->set.cursor, y);
      sum = detect(w, y, (gbk_m.r.cdr_ctrl & CTRL_DFE_SUB) != 0, &ambiguous);
      fresh = 1;
    }
  }

  cdr.total = cdr.terms;
  cdr.total.valid &= !in_reset;
  cdr.terms.valid = fresh && !in_reset;
  cdr.terms.sum = sum;
  cdr.terms.ambiguous = ambiguous;

  if (in_reset) {
    memset(cdr.carry, 0, sizeof cdr.carry);
  } else if (fresh) {
    for (int k = 0; k < CARRY; k++) cdr.carry[k] = y[gbk_m.symbols - CARRY + k];
  }
}

// -----------------------------------------------------------------------------
// Loop filter, frequency detector and lock detector
// -----------------------------------------------------------------------------
// Lock detector window from its start
static void window_restart(void) {
  cdr.window_age     = 0;
  cdr.judged         = 0;
  cdr.bad            = 0;
  cdr.window_sum     = 0;
  cdr.window_steps   = 0;
  cdr.mean_limit_sum = 0;
  cdr.limit_sum      = 0;
}

static void acquisition_start(void) {
  cdr.locked         = 0;
  cdr.settled        = 0;
  cdr.slew_left      = 0;
  cdr.slew_down      = 1;
  cdr.freq           = 0;
  window_restart();
  cdr.mean_a         = 0;
  cdr.mean_d         = 0;
  cdr.mean_e         = 0;
  cdr.shift_d        = 0;
  cdr.shift_e        = 0;
  cdr.last_valid     = 0;
  cdr.last_d         = 0;
  cdr.last_e         = 0;
  cdr.cross          = 0;
  cdr.block_count    = 0;
  cdr.block_ok       = 1;
  cdr.block_d        = 0;
  cdr.block_a        = 0;
}

static int64_t saturate(int64_t v, int bits, int *event) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  if (v > hi || v < lo) *event = 1;
  return clamp64(v, lo, hi);
}

// Floor of log2 of a positive value, 0 for 0
static int leading_one(int64_t v) {
  int n = 0;
  while (v > 1) {
    v >>= 1;
    n++;
  }
  return n;
}

// Value scaled to about 16 to 32 times its ratio to a mean, in 8 bits
static int normalize(int64_t v, int shift) {
  return (int)clamp64(asr(v * 16, shift), -127, 127);
}

// Blocks of 2^W loop cycles, 128 symbols at every width. A closing block
// registers its cross product with the previous block for the next cycle's
// frequency update, then updates the running means. The shifts take the
// leading one of the means from before the update, so a new mean first
// scales the block after next.
static void frequency_detector(const term_t *word, int mean_shift) {
  int64_t d, a, e, dn, en;

  cdr.cross = 0;
  if (word->valid) {
    cdr.block_d += word->sum;
    cdr.block_a += word->ambiguous;
  } else {
    cdr.block_ok = 0;
  }
  if (++cdr.block_count < (1 << word_scale())) return;

  d = cdr.block_d;
  a = cdr.block_a;
  if (cdr.block_ok) {
    e  = a * 16 - cdr.mean_a;
    dn = normalize(d, cdr.shift_d);
    en = normalize(e, cdr.shift_e);
    cdr.cross = cdr.last_valid ? cdr.last_d * en - dn * cdr.last_e : 0;
    cdr.last_d = dn;
    cdr.last_e = en;
    cdr.shift_d = leading_one(cdr.mean_d);
    cdr.shift_e = leading_one(cdr.mean_e);
    cdr.mean_a += asr(a * 16 - cdr.mean_a, mean_shift);
    cdr.mean_d += asr((d < 0 ? -d : d) - cdr.mean_d, mean_shift);
    cdr.mean_e += asr((e < 0 ? -e : e) - cdr.mean_e, mean_shift);
  }
  cdr.last_valid = cdr.block_ok;
  cdr.block_count = 0;
  cdr.block_d = 0;
  cdr.block_a = 0;
  cdr.block_ok = 1;
}

// Gain terms of the word whose sum is registered this cycle, with the gear
// and settings of this cycle; zero with the loop off or a reset in force
static term_t gain_terms(const stage_t *word, int in_reset) {
  const regs_t *r = &gbk_m.r;
  int kp_reg = (int)((r->cdr_ctrl >> 8) & 15);
  int ki_reg = (int)((r->cdr_ctrl >> 12) & 15);
  int ka = (int)((r->cdr_fd >> 8) & 15);
  int fd_en = (r->cdr_ctrl & CTRL_FD) != 0;
  int gear = (r->cdr_ctrl & CTRL_GEAR) != 0;
  int kp = kp_reg, ki = ki_reg;
  term_t t;

  memset(&t, 0, sizeof t);
  if (!word->valid || in_reset || !enabled()) return t;
  if (gear && !cdr.settled) {
    kp = kp_reg - 1 < 0 ? 0 : kp_reg - 1;
    ki = ki_reg - 2 < 0 ? 0 : ki_reg - 2;
  }

  // The armed detector brings a weaker integral path
  if (fd_en && !cdr.locked) ki = ka;
  t.valid = 1;
  t.sum = word->sum;
  t.ambiguous = word->ambiguous;
  t.d = word->sum * ((int64_t)1 << word_scale());
  t.p = asr(t.d * 256, kp);
  t.i = asr(t.d * 256, ki);
  return t;
}

static void loop_clock(const term_t *word) {
  const regs_t *r = &gbk_m.r;
  int fd_en = (r->cdr_ctrl & CTRL_FD) != 0;
  int dwell = (int)(r->cdr_lock & 0xFFFF);
  int limit = (int)((r->cdr_lock >> 16) & 0xFF);
  int ambig = (int)((r->cdr_lock >> 24) & 0xFF);
  int fd_shift = (int)(r->cdr_fd & 15);
  int mean_shift = (int)((r->cdr_fd >> 4) & 7);
  int64_t mean_limit = (int64_t)(r->cdr_settle & 0xFFFF);
  int64_t slip_limit = (int64_t)((r->cdr_settle >> 16) & 0xFF) << 16;
  int window = dwell > MIN_WINDOW ? dwell : MIN_WINDOW;
  int64_t code_step = (int64_t)step_clamp() << CODE_SHIFT;
  int64_t d = word->d;
  int64_t p = word->p;
  int64_t i = word->i;
  int armed = fd_en && !cdr.locked;
  int64_t fd, s, f_next;
  int window_end, passed = 0;

  fd = armed ? asr(asr(cdr.cross * 256, fd_shift), word_scale()) : 0;

  // Slew cycles move the phase off a false lock point, in turn each way
  if (cdr.slew_left > 0) {
    p = cdr.slew_down ? -code_step : code_step;
    cdr.slew_left--;
  }

  // Phase
  s = clamp64(p + cdr.freq, -code_step, code_step);
  cdr.phase = (uint32_t)(((int64_t)cdr.phase + s) & PHASE_MASK);

  // Proportional steps of the window, for the slip check
  cdr.window_steps = saturate(cdr.window_steps + clamp64(p, -code_step, code_step), STEPS_BITS,
                              &cdr.steps_sat_pending);

  // Lock detector, with the ambiguous count judged per 16 symbols
  if (word->valid && (cdr.locked || cdr.window_age >= (window >> 1))) {
    cdr.judged++;
    cdr.mean_limit_sum += mean_limit;
    cdr.limit_sum += limit;
    cdr.window_sum = saturate(cdr.window_sum + d, SUM_BITS, &cdr.sum_sat_pending);
    if (d >= 8 * (int64_t)limit || -d >= 8 * (int64_t)limit ||
        (int64_t)word->ambiguous * 16 > (int64_t)ambig * gbk_m.symbols)
      cdr.bad++;
  }
  window_end = cdr.window_age >= window - 1;
  if (window_end) passed = cdr.judged >= 1 && 8 * cdr.bad <= cdr.judged;

  // Frequency
  f_next = cdr.freq + i + fd;
  // The accumulator is held to the step clamp, because a larger value only
  // slips at the clamp and would leave the detector far to come back from
  if (f_next > code_step || f_next < -code_step) cdr.sat_pending = 1;
  cdr.freq = (int32_t)clamp64(f_next, -code_step, code_step);

  frequency_detector(word, mean_shift);

  // State at the end of a window
  if (window_end) {
    int64_t sum = cdr.window_sum < 0 ? -cdr.window_sum : cdr.window_sum;
    int64_t steps = cdr.window_steps < 0 ? -cdr.window_steps : cdr.window_steps;
    int slip = cdr.locked && steps >= slip_limit;
    if (slip) cdr.slip_pending = 1;
    if (!passed && armed && sum <= cdr.limit_sum) {
      cdr.slew_down = !cdr.slew_down;
      cdr.slew_left = SLEW_SPAN / step_clamp();
    }
    if (!passed || slip) {
      cdr.locked = cdr.settled = 0;
    } else if (!cdr.locked) {
      cdr.locked = 1;
    } else if (sum <= cdr.mean_limit_sum) {
      cdr.settled = 1;
    }
    window_restart();
  } else {
    cdr.window_age++;
  }
}

// -----------------------------------------------------------------------------
// Hooks
// -----------------------------------------------------------------------------
void gbk_cdr_reset(void) {
  memset(&cdr, 0, sizeof cdr);
  acquisition_start();
}

void gbk_cdr_clock(int hard, int soft) {
  const regs_t *r = &gbk_m.r;
  stage_t word = cdr.total;
  term_t term;

  cdr.locked_cycle = cdr.locked;

  // Sticky events seen one cycle later
  cdr.irq_events = 0;
  cdr.raised = (cdr.sat_pending ? STATUS_SAT : 0) | (cdr.slip_pending ? STATUS_SLIP : 0) |
               (cdr.sum_sat_pending ? STATUS_SUM : 0) | (cdr.steps_sat_pending ? STATUS_STEPS : 0);
  cdr.sticky |= cdr.raised;
  if (cdr.sat_pending) cdr.irq_events |= IRQ_CDR_SAT;
  cdr.sat_pending = cdr.slip_pending = cdr.sum_sat_pending = cdr.steps_sat_pending = 0;

  // Terms of this cycle from the state at its start, update from the terms
  // of the cycle before
  term = gain_terms(&word, hard || soft);
  cdr.probe_used = word.valid;
  cdr.probe_sum = word.valid ? word.sum * ((int64_t)1 << word_scale()) : 0;
  cdr.probe_ambiguous = word.ambiguous;

  detector_clock(hard || soft);

  // PI_CODE takes the live code at the end of every enabled cycle and of
  // the first cycle after the loop is turned off, and ignores a write then
  cdr.pi_code_open = !enabled() && !cdr.was_enabled;
  if (!enabled()) {
    if (cdr.was_enabled) {
      gbk_m.r.pi_code = (int)(cdr.phase >> CODE_SHIFT);
    } else {
      cdr.phase = (uint32_t)r->pi_code << CODE_SHIFT;
    }
    acquisition_start();
  } else {
    gbk_m.r.pi_code = (int)(cdr.phase >> CODE_SHIFT);
    if (soft) acquisition_start();
    else loop_clock(&cdr.term);
  }
  cdr.was_enabled = enabled();
  cdr.term = term;
}

int gbk_cdr_pi_code_open(void) {
  return cdr.pi_code_open;
}

int gbk_cdr_pi_code(void) {
  return (int)(cdr.phase >> CODE_SHIFT);
}

int gbk_cdr_locked(void) {
  return cdr.locked;
}

int gbk_cdr_locked_cycle(void) {
  return cdr.locked_cycle;
}

uint32_t gbk_cdr_read(unsigned addr) {
  const regs_t *r = &gbk_m.r;
  switch (addr) {
    case 0x304: return (uint32_t)gbk_cdr_pi_code();
    case 0x308: return (cdr.phase >> 8) & 0xFFFFu;
    case 0x30C: return (uint32_t)cdr.freq & 0xFFFFFFu;
    case 0x310:
      return (uint32_t)cdr.locked | (uint32_t)cdr.settled << 2 |
             (uint32_t)(enabled() && (r->cdr_ctrl & CTRL_FD) && !cdr.locked) << 1 |
             cdr.sticky;
    default: return 0;
  }
}

void gbk_cdr_status_clear(uint32_t bits) {
  cdr.sticky &= ~(bits & STATUS_STICKY & ~cdr.raised);
}

uint32_t gbk_cdr_irq_events(void) {
  return cdr.irq_events;
}

void gbk_cdr_probe(long long *sum, int *ambiguous, int *used) {
  *sum = cdr.probe_sum;
  *ambiguous = cdr.probe_ambiguous;
  *used = cdr.probe_used;
}
