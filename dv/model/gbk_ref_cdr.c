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
#define FREQ_MAX      ((1 << 23) - 1)
#define FREQ_MIN      (-(1 << 23))
#define PRESETS       11
#define DETECT_STAGE  6
#define CARRY         3
#define MIN_WINDOW    16
#define AMBIG_SPAN    16
#define SLEW_SPAN     64
#define STATUS_SAT    0x100u
#define IRQ_CDR_SAT   0x008u

#define CTRL_EN       0x1u
#define CTRL_FSEARCH  0x2u
#define CTRL_GEAR     0x4u
#define CTRL_DFE_SUB  0x8u

static const int preset_order[PRESETS] = {0, 1, -1, 2, -2, 3, -3, 4, -4, 5, -5};

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  int     valid;
  int64_t sum;
  int     ambiguous;
} stage_t;

typedef struct {
  uint32_t phase;
  int32_t  freq;
  int      carry[CARRY];
  stage_t  terms;
  stage_t  total;

  int      locked;
  int      settled;
  int      preset;
  int      second;
  int      slew_left;
  int      window_age;
  int      judged;
  int      bad;

  int      sat_pending;
  int      sat_raised;
  uint32_t sticky;
  uint32_t irq_events;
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
// Loop filter and lock detector
// -----------------------------------------------------------------------------
static void acquisition_start(void) {
  cdr.locked     = 0;
  cdr.settled    = 0;
  cdr.preset     = 0;
  cdr.second     = 0;
  cdr.slew_left  = 0;
  cdr.freq       = 0;
  cdr.window_age = 0;
  cdr.judged     = 0;
  cdr.bad        = 0;
}

static int32_t preset_value(int index) {
  return preset_order[index] * gbk_m.symbols * (1 << 10);
}

static void loop_clock(const stage_t *word) {
  const regs_t *r = &gbk_m.r;
  int kp_reg = (int)((r->cdr_ctrl >> 8) & 15);
  int ki_reg = (int)((r->cdr_ctrl >> 12) & 15);
  int fsearch = (r->cdr_ctrl & CTRL_FSEARCH) != 0;
  int gear = (r->cdr_ctrl & CTRL_GEAR) != 0;
  int dwell = (int)(r->cdr_lock & 0xFFFF);
  int limit = (int)((r->cdr_lock >> 16) & 0xFF);
  int ambig = (int)((r->cdr_lock >> 24) & 0xFF);
  int window = dwell > MIN_WINDOW ? dwell : MIN_WINDOW;
  int64_t code_step = (int64_t)step_clamp() << CODE_SHIFT;
  int64_t d = word->valid ? word->sum * ((int64_t)1 << word_scale()) : 0;
  int kp = kp_reg, ki = ki_reg;
  int settling = cdr.window_age < (window >> 1);
  int integrate = !(fsearch && !cdr.locked && !cdr.settled && settling);
  int slewing = cdr.slew_left > 0;
  int64_t p, i, s, f_next;
  int window_end, passed = 0;

  if (gear && !cdr.settled) {
    kp = kp_reg - 1 < 0 ? 0 : kp_reg - 1;
    ki = ki_reg - 2 < 0 ? 0 : ki_reg - 2;
  }
  p = asr(d * 256, kp);
  i = asr(d * 256, ki);

  // Slew cycles of a second try push the phase against the preset
  if (slewing) {
    p = cdr.freq >= 0 ? -code_step : code_step;
    cdr.slew_left--;
  }

  // Phase
  s = clamp64(p + cdr.freq, -code_step, code_step);
  cdr.phase = (uint32_t)(((int64_t)cdr.phase + s) & PHASE_MASK);

  // Lock detector
  if (word->valid && (cdr.locked || cdr.window_age >= (window >> 1))) {
    cdr.judged++;
    if (d >= 8 * (int64_t)limit || -d >= 8 * (int64_t)limit ||
        ((int64_t)word->ambiguous << word_scale()) > ambig)
      cdr.bad++;
  }
  window_end = cdr.window_age >= window - 1;
  if (window_end) passed = cdr.judged >= 1 && 8 * cdr.bad <= cdr.judged;

  // Frequency
  f_next = cdr.freq;
  if (window_end && !passed && fsearch) {
    if (!cdr.second) {
      cdr.second = 1;
      cdr.slew_left = SLEW_SPAN / step_clamp();
    } else {
      cdr.second = 0;
      cdr.preset = (cdr.preset + 1) % PRESETS;
    }
    f_next = preset_value(cdr.preset);
  } else if (integrate) {
    f_next = cdr.freq + i;
    if (f_next > FREQ_MAX || f_next < FREQ_MIN) cdr.sat_pending = 1;
    f_next = clamp64(f_next, FREQ_MIN, FREQ_MAX);
  }
  cdr.freq = (int32_t)f_next;

  // State at the end of a window
  if (window_end) {
    if (passed && cdr.locked) cdr.settled = 1;
    else if (passed) cdr.locked = 1;
    else cdr.locked = cdr.settled = 0;
    cdr.window_age = 0;
    cdr.judged = 0;
    cdr.bad = 0;
  } else if (!slewing) {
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

  // Saturation seen one cycle later
  cdr.irq_events = 0;
  cdr.sat_raised = 0;
  if (cdr.sat_pending) {
    cdr.sticky |= STATUS_SAT;
    cdr.irq_events |= IRQ_CDR_SAT;
    cdr.sat_raised = 1;
    cdr.sat_pending = 0;
  }

  detector_clock(hard || soft);

  if (!enabled()) {
    cdr.phase = (uint32_t)r->pi_code << CODE_SHIFT;
    acquisition_start();
  } else {
    // The register takes the live code of every enabled cycle, so clearing
    // the enable holds the code of the last enabled cycle
    gbk_m.r.pi_code = (int)(cdr.phase >> CODE_SHIFT);
    if (soft) acquisition_start();
    else loop_clock(&word);
  }
}

int gbk_cdr_pi_code(void) {
  return enabled() ? (int)(cdr.phase >> CODE_SHIFT) : gbk_m.r.pi_code;
}

int gbk_cdr_locked(void) {
  return cdr.locked;
}

uint32_t gbk_cdr_read(unsigned addr) {
  const regs_t *r = &gbk_m.r;
  switch (addr) {
    case 0x304: return (uint32_t)gbk_cdr_pi_code();
    case 0x308: return (cdr.phase >> 8) & 0xFFFFu;
    case 0x30C: return (uint32_t)cdr.freq & 0xFFFFFFu;
    case 0x310:
      return (uint32_t)cdr.locked |
             (uint32_t)(enabled() && (r->cdr_ctrl & CTRL_FSEARCH) && !cdr.locked) << 1 |
             cdr.sticky;
    default: return 0;
  }
}

void gbk_cdr_status_clear(uint32_t bits) {
  if (!cdr.sat_raised) cdr.sticky &= ~(bits & STATUS_SAT);
}

uint32_t gbk_cdr_irq_events(void) {
  return cdr.irq_events;
}
