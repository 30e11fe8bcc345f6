// =============================================================================
// gbk_ref_mon.c : link monitor of the reference model
// =============================================================================

#include "gbk_ref.h"
#include "gbk_ref_int.h"
#include "gbk_ref_cdr.h"
#include "gbk_ref_cal.h"
#include "gbk_ref_adapt.h"
#include "gbk_ref_mon.h"

#include <stdint.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define MON_STAGE        14
#define MON_SHIFT_STAGE  11
#define MON_PRBS_STAGES  3
#define MON_BINS         16
#define MON_BIN_MAX      65535u
#define MON_COUNT_MAX    ((UINT64_C(1) << 48) - 1)
#define MON_ERR_MAX      127
#define PRBS_LENGTH      31
#define PRBS_TAP         28
#define PRBS_LOSS_RUN    3

#define MON_CTRL_EN        0x1u
#define MON_CTRL_PRBS_EN   0x2u
#define MON_CTRL_SNAPSHOT  0x4u
#define MON_CTRL_CLEAR     0x8u

#define IRQ_LOL       0x040u
#define IRQ_PRBS_ERR  0x080u
#define IRQ_MON_SAT   0x100u

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t bits;
  uint64_t berr;
  uint64_t serr;
} counts_t;

typedef struct {
  // Error statistics
  int      carry;
  int      shift_ring[4];
  uint32_t hist[LEVELS][MON_BINS];
  uint32_t window_sum;
  uint32_t window_count;
  uint32_t mse;

  // Loss of lock
  int mse_flag;
  int seen_lock;
  int lol;

  // PRBS checker
  int      synced;
  int      stored[PRBS_LENGTH];
  int      received[PRBS_LENGTH];
  int      prev_valid;
  int      out_valid;
  int      out_sym[MAX_SYMBOLS];
  counts_t pipe[MON_PRBS_STAGES];
  int      pipe_valid[MON_PRBS_STAGES];
  int      pipe_judged[MON_PRBS_STAGES];
  int      run;
  counts_t count;
  counts_t snap;

  // SNAPSHOT and CLEAR, registered one cycle before they act
  int snapshot_pending;
  int clear_pending;

  uint32_t pending;
  uint32_t events;
} mon_t;

static mon_t mon;

// -----------------------------------------------------------------------------
// Sequencer state
// -----------------------------------------------------------------------------
#define SEQ_LAST_PHASE    6
#define SEQ_SKEW_PHASE    2
#define SEQ_CDR_PHASE     3
#define SEQ_FFE_PHASE     4
#define SEQ_DFE_PHASE     5
#define SEQ_MLSE_PHASE    6
#define IRQ_SEQ_TIMEOUT   0x010u
#define IRQ_SEQ_DONE      0x020u
#define CDR_SETTLED_BIT   2
#define ADAPT_LOOP_FFE    0
#define ADAPT_LOOP_DFE    1
#define ADAPT_LOOP_ALPHA  2
#define ADAPT_LOOP_LEVELS 3
#define ADAPT_TRACK_LSB   20
#define ADAPT_SETTLE_LSB  24
#define DRIVE_CAL         0x7u
#define DRIVE_CDR         0x1u
#define DRIVE_ADAPT       0x3901u
#define ADAPT_EN          0x0001u
#define FRZ_FFE           0x0100u
#define FRZ_DFE           0x0800u
#define FRZ_ALPHA         0x1000u
#define FRZ_LEVELS        0x2000u
#define COMMIT_MODE       0x10

typedef struct {
  int      busy;
  int      done;
  int      phase;
  int      first;
  uint32_t completed;
  uint32_t timed_out;
  uint32_t cycles;
  uint32_t track_clear;
  int      drive;
  uint32_t drive_cal;
  uint32_t drive_cdr;
  uint32_t drive_adapt;
  int      switch_on;
  uint32_t pending;
  uint32_t events;
} seq_t;

static seq_t seq;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static int floor_shift(int v, int n) {
  int d = 1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int clamp_int(int v, int lo, int hi) {
  return v < lo ? lo : (v > hi ? hi : v);
}

static uint64_t add_count(uint64_t base, uint64_t inc, int *sat) {
  uint64_t sum = base + inc;
  if (sum > MON_COUNT_MAX) {
    *sat = 1;
    return MON_COUNT_MAX;
  }
  return sum;
}

static void clear_state(void) {
  uint32_t events = mon.events;
  memset(&mon, 0, sizeof(mon));
  mon.events = events;
}

void gbk_mon_reset(void) {
  memset(&mon, 0, sizeof(mon));
  memset(&seq, 0, sizeof(seq));
}

// -----------------------------------------------------------------------------
// Sequencer
// -----------------------------------------------------------------------------
static int phase_skipped(int phase, uint32_t skip) {
  return ((skip >> phase) & 1) || (phase == SEQ_LAST_PHASE && !gbk_m.has_mlse);
}

static void end_phase(void) {
  if (seq.phase == SEQ_LAST_PHASE) {
    seq.busy = 0;
    seq.done = 1;
    seq.pending |= IRQ_SEQ_DONE;
  } else {
    seq.phase++;
  }
  seq.cycles = 0;
  seq.first = 1;
  seq.track_clear = 0;
}

// Adaptation loops of a phase, as bits of ADAPT_STATUS.SETTLED
static uint32_t phase_loops(int phase) {
  switch (phase) {
    case SEQ_FFE_PHASE: return 1u << ADAPT_LOOP_FFE | 1u << ADAPT_LOOP_LEVELS;
    case SEQ_DFE_PHASE: return 1u << ADAPT_LOOP_DFE;
    default: return 1u << ADAPT_LOOP_ALPHA;
  }
}

static int phase_settled(int phase, uint32_t adapt) {
  uint32_t loops, settled;
  if (phase < SEQ_CDR_PHASE) return (int)((gbk_cal_status() >> phase) & 1);
  if (phase == SEQ_CDR_PHASE) return (int)((gbk_cdr_read(0x310) >> CDR_SETTLED_BIT) & 1);
  loops = phase_loops(phase);
  settled = (adapt >> ADAPT_SETTLE_LSB) & 15;
  return (settled & loops) == loops && (seq.track_clear & loops) == loops;
}

static void set_drives(uint32_t skip) {
  int run[SEQ_PHASES];
  for (int q = 0; q < SEQ_PHASES; q++) run[q] = q <= seq.phase && !phase_skipped(q, skip);
  seq.drive = 1;
  seq.drive_cal = (uint32_t)run[0] | (uint32_t)run[1] << 1 | (uint32_t)run[2] << 2;
  seq.drive_cdr = (uint32_t)(run[SEQ_SKEW_PHASE] || run[SEQ_CDR_PHASE]);
  seq.drive_adapt = (run[SEQ_FFE_PHASE] || run[SEQ_DFE_PHASE] || run[SEQ_MLSE_PHASE] ? ADAPT_EN : 0) |
                    (run[SEQ_FFE_PHASE] ? 0 : FRZ_FFE | FRZ_LEVELS) |
                    (run[SEQ_DFE_PHASE] ? 0 : FRZ_DFE) | (run[SEQ_MLSE_PHASE] ? 0 : FRZ_ALPHA);
  seq.switch_on = seq.first && seq.phase == SEQ_MLSE_PHASE && run[SEQ_MLSE_PHASE];
}

static void seq_clock(int hard, int soft) {
  uint32_t ctrl = gbk_m.r.seq_ctrl;
  uint32_t skip = (ctrl >> 8) & 0x7F;
  int stop = (ctrl >> 1) & 1;
  uint32_t adapt = gbk_adapt_status();
  int start = gbk_m.apb_valid && !hard && gbk_m.apb_write && !gbk_m.pslverr &&
              gbk_m.apb_addr == 0x600 && (gbk_m.apb_strb & 1) && (gbk_m.apb_wdata & 1);

  seq.events = seq.pending;
  seq.pending = 0;
  seq.drive = 0;
  seq.switch_on = 0;

  if (hard) {
    memset(&seq, 0, sizeof(seq));
    return;
  }

  // The drives of the first soft reset cycle still stand, but no phase ends
  // in a soft reset cycle
  if (seq.busy) {
    set_drives(skip);
    seq.first = 0;
  }

  if (seq.busy && !soft) {
    int p = seq.phase;

    if (phase_skipped(p, skip)) {
      end_phase();
    } else if (phase_settled(p, adapt)) {
      seq.completed |= 1u << p;
      end_phase();
    } else if (seq.cycles >= gbk_m.r.seq_timeout[p]) {
      seq.timed_out |= 1u << p;
      seq.pending |= IRQ_SEQ_TIMEOUT;
      if (stop) {
        seq.busy = 0;
        seq.cycles = 0;
      } else {
        end_phase();
      }
    } else {
      if (seq.cycles < 0xFFFFFFu) seq.cycles++;
      seq.track_clear |= ~(adapt >> ADAPT_TRACK_LSB) & 15;
    }
  } else if (start && !soft) {
    seq.busy = 1;
    seq.done = 0;
    seq.phase = 0;
    seq.first = 1;
    seq.completed = 0;
    seq.timed_out = 0;
    seq.cycles = 0;
    seq.track_clear = 0;
  }

  if (soft) {
    seq.busy = 0;
    seq.done = 0;
    seq.phase = 0;
    seq.first = 0;
    seq.completed = 0;
    seq.timed_out = 0;
    seq.cycles = 0;
    seq.track_clear = 0;
  }
}

int gbk_seq_drive(void) {
  regs_t *r = &gbk_m.r;
  if (!seq.drive) return 0;
  r->cal_ctrl = (r->cal_ctrl & ~DRIVE_CAL) | seq.drive_cal;
  r->cdr_ctrl = (r->cdr_ctrl & ~DRIVE_CDR) | seq.drive_cdr;
  r->adapt_ctrl = (r->adapt_ctrl & ~DRIVE_ADAPT) | seq.drive_adapt;
  if (!seq.switch_on) return 0;
  r->shadow.mlse_en = 1;
  return COMMIT_MODE;
}

uint32_t gbk_seq_status(void) {
  return (uint32_t)seq.phase | (uint32_t)seq.busy << 3 | (uint32_t)seq.done << 4 |
         seq.completed << 8 | seq.timed_out << 16;
}

int gbk_seq_busy(void) { return seq.busy; }

int gbk_seq_done(void) { return seq.done; }

// -----------------------------------------------------------------------------
// Error statistics of one word
// -----------------------------------------------------------------------------
static const word_t *ring_word(uint64_t cycle) {
  const word_t *w = &gbk_m.ring[cycle % RING];
  return (w->present && w->cycle == cycle && w->alive) ? w : NULL;
}

// FFE outputs and DFE decisions of a live word, advancing the carry
static void word_decisions(const word_t *w, int *y, int *dec, int *prev_dec) {
  const word_t *prev = w->cycle > 0 ? ring_word(w->cycle - 1) : NULL;
  const word_t *next = ring_word(w->cycle + 1);
  const coef_set_t *s = &w->set;
  int thresh[LEVELS * THRESHOLDS];
  int n;

  gbk_ref_ffe(gbk_m.symbols, prev ? prev->z : NULL, w->z, next ? next->z : NULL, s->tap,
              s->cursor, y);
  gbk_ref_dfe_thresholds(s->level, s->thresh, s->dfe_tap, s->thresh_prog, thresh);
  prev_dec[0] = mon.carry;
  mon.carry = gbk_ref_dfe(gbk_m.symbols, y, thresh, mon.carry, dec);
  for (n = 1; n < gbk_m.symbols; n++) prev_dec[n] = dec[n - 1];
}

// Bins and window sum of a word reaching the statistics; returns a clamp
static int statistics(const word_t *w, int shift, uint32_t ctrl, int *closed,
                      uint32_t *closed_sum) {
  int y[MAX_SYMBOLS], dec[MAX_SYMBOLS], prev_dec[MAX_SYMBOLS];
  uint32_t add[LEVELS][MON_BINS];
  uint64_t q_sum = 0;
  int sat = 0;
  int mse_log2 = (int)((ctrl >> 8) & 15);

  word_decisions(w, y, dec, prev_dec);
  memset(add, 0, sizeof(add));
  for (int n = 0; n < gbk_m.symbols; n++) {
    const coef_set_t *s = &w->set;
    int e = y[n] - s->level[dec[n]] - s->dfe_tap * (2 * prev_dec[n] - 3);
    int mag = e < 0 ? -e : e;
    if (mag > MON_ERR_MAX) mag = MON_ERR_MAX;
    q_sum += (uint64_t)(mag * mag);
    add[dec[n]][clamp_int(floor_shift(e, shift) + 8, 0, MON_BINS - 1)]++;
  }

  for (int l = 0; l < LEVELS; l++)
    for (int b = 0; b < MON_BINS; b++) {
      uint32_t sum = mon.hist[l][b] + add[l][b];
      if (sum > MON_BIN_MAX) {
        sum = MON_BIN_MAX;
        sat = 1;
      }
      mon.hist[l][b] = sum;
    }

  {
    uint64_t sum = (uint64_t)mon.window_sum + q_sum;
    if (sum > 0xFFFFFFFFull) {
      sum = 0xFFFFFFFFull;
      sat = 1;
    }
    mon.window_sum = (uint32_t)sum;
    mon.window_count++;
    if (mon.window_count >= (1u << mse_log2)) {
      *closed = 1;
      *closed_sum = mon.window_sum;
      mon.mse = mon.window_sum;
      mon.window_sum = 0;
      mon.window_count = 0;
    }
  }
  return sat;
}

// -----------------------------------------------------------------------------
// PRBS checker of the word on the output this cycle
// -----------------------------------------------------------------------------
static int prbs_next(const int *bits, int k) {
  return bits[k - PRBS_LENGTH] ^ bits[k - PRBS_TAP];
}

// Returns 1 when the word is checked, with its counts
static int prbs_cycle(int enabled, counts_t *inc) {
  int width = 2 * gbk_m.symbols;
  int buf[PRBS_LENGTH + 2 * MAX_SYMBOLS];
  int x[2 * MAX_SYMBOLS];
  int checked = 0;

  for (int n = 0; n < gbk_m.symbols; n++) {
    x[2 * n]     = (mon.out_sym[n] >> 1) & 1;
    x[2 * n + 1] = mon.out_sym[n] & 1;
  }
  memcpy(buf, mon.stored, sizeof(mon.stored));
  memset(inc, 0, sizeof(*inc));

  if (mon.synced) {
    // Free run, one word of expected bits per cycle
    for (int k = PRBS_LENGTH; k < PRBS_LENGTH + width; k++) buf[k] = prbs_next(buf, k);
    if (enabled && mon.out_valid) {
      checked = 1;
      inc->bits = (uint64_t)width;
      for (int n = 0; n < gbk_m.symbols; n++) {
        int wrong = (x[2 * n] != buf[PRBS_LENGTH + 2 * n]) +
                    (x[2 * n + 1] != buf[PRBS_LENGTH + 2 * n + 1]);
        inc->berr += (uint64_t)wrong;
        inc->serr += wrong ? 1u : 0u;
      }
    }
    memcpy(mon.stored, &buf[width], sizeof(mon.stored));
  } else if (mon.out_valid) {
    // The recurrence runs over the previous cycle's received word, which the
    // stored bits do not hold in the first cycle after a loss
    int obeys = 1;
    int nonzero = 0;
    memcpy(buf, mon.received, sizeof(mon.received));
    for (int k = 0; k < width; k++) buf[PRBS_LENGTH + k] = x[k];
    for (int k = PRBS_LENGTH; k < PRBS_LENGTH + width; k++)
      if (buf[k] != prbs_next(buf, k)) obeys = 0;
    for (int k = width - PRBS_LENGTH; k < width; k++) nonzero |= x[k];
    if (enabled && mon.prev_valid && obeys && nonzero) mon.synced = 1;
    memcpy(mon.stored, &buf[width], sizeof(mon.stored));
  }

  if (mon.out_valid) {
    for (int k = 0; k < width; k++) buf[PRBS_LENGTH + k] = x[k];
    memcpy(buf, mon.received, sizeof(mon.received));
    memcpy(mon.received, &buf[width], sizeof(mon.received));
  }
  if (!enabled) mon.synced = 0;
  mon.prev_valid = mon.out_valid;
  return checked;
}

// -----------------------------------------------------------------------------
// Cycle
// -----------------------------------------------------------------------------
void gbk_mon_clock(int hard, int soft) {
  uint32_t ctrl = gbk_m.r.mon_ctrl;
  int en = (ctrl & MON_CTRL_EN) != 0;
  int write = gbk_m.apb_valid && !hard && gbk_m.apb_write && !gbk_m.pslverr &&
              gbk_m.apb_addr == 0x400 && (gbk_m.apb_strb & 1);
  int snapshot = mon.snapshot_pending;
  int clear = mon.clear_pending;
  int judged = 0;
  int bad = 0;
  int loss = 0;
  int sat = 0;
  int closed = 0;
  uint32_t closed_sum = 0;
  int prbs_err = 0;
  int lol_before = mon.lol;
  int locked = gbk_cdr_locked();
  counts_t inc;
  int checked;
  uint64_t c = gbk_m.cycle;
  int shift;

  seq_clock(hard, soft);
  mon.events = mon.pending;
  mon.pending = 0;

  if (!gbk_m.has_monitor || hard || soft) {
    clear_state();
    mon.shift_ring[c % 4] = (int)((ctrl >> 12) & 15);
    memcpy(mon.out_sym, gbk_m.out.sym, sizeof(mon.out_sym));
    mon.out_valid = 0;
    return;
  }
  mon.snapshot_pending = write && (gbk_m.apb_wdata & MON_CTRL_SNAPSHOT);
  mon.clear_pending = write && (gbk_m.apb_wdata & MON_CTRL_CLEAR);

  // Error statistics of the word of cycle c - 14
  shift = mon.shift_ring[(c + 4 - (MON_STAGE - MON_SHIFT_STAGE)) % 4];
  mon.shift_ring[c % 4] = (int)((ctrl >> 12) & 15);
  if (clear) memset(mon.hist, 0, sizeof(mon.hist));
  if (c >= MON_STAGE) {
    const word_t *w = ring_word(c - MON_STAGE);
    if (w) {
      if (en) {
        sat |= statistics(w, shift, ctrl, &closed, &closed_sum);
      } else {
        int y[MAX_SYMBOLS], dec[MAX_SYMBOLS], prev_dec[MAX_SYMBOLS];
        word_decisions(w, y, dec, prev_dec);
      }
    }
  }

  // Loss of lock
  if (en) {
    int lost = mon.seen_lock && !locked;
    if (closed) mon.mse_flag = closed_sum > gbk_m.r.mon_lol;
    if (locked) mon.seen_lock = 1;
    mon.lol = mon.mse_flag || lost;
  } else {
    mon.window_sum = 0;
    mon.window_count = 0;
    mon.mse_flag = 0;
    mon.seen_lock = 0;
    mon.lol = 0;
  }

  // Snapshot from the start of the cycle
  if (snapshot) mon.snap = mon.count;

  // A word in the counter pipeline is judged only if the flag stays set in
  // every cycle from its check to its arrival at the counters
  for (int i = 0; i < MON_PRBS_STAGES; i++) mon.pipe_judged[i] &= mon.synced;

  // Counters take the word checked three cycles ago
  if (mon.pipe_valid[MON_PRBS_STAGES - 1]) {
    counts_t *d = &mon.pipe[MON_PRBS_STAGES - 1];
    if (clear) memset(&mon.count, 0, sizeof(mon.count));
    mon.count.bits = add_count(mon.count.bits, d->bits, &sat);
    mon.count.berr = add_count(mon.count.berr, d->berr, &sat);
    mon.count.serr = add_count(mon.count.serr, d->serr, &sat);
    prbs_err = d->berr != 0;
    judged = mon.pipe_judged[MON_PRBS_STAGES - 1];
    bad = d->serr >= (uint64_t)(gbk_m.symbols / 4);
  } else if (clear) {
    memset(&mon.count, 0, sizeof(mon.count));
  }
  loss = judged && bad && mon.run >= PRBS_LOSS_RUN;
  for (int i = MON_PRBS_STAGES - 1; i > 0; i--) {
    mon.pipe[i] = mon.pipe[i - 1];
    mon.pipe_valid[i] = mon.pipe_valid[i - 1];
    mon.pipe_judged[i] = mon.pipe_judged[i - 1];
  }
  checked = prbs_cycle((ctrl & MON_CTRL_PRBS_EN) != 0, &inc);
  mon.pipe[0] = inc;
  mon.pipe_valid[0] = checked;
  mon.pipe_judged[0] = checked;

  // Loss of synchronization and the run of bad words
  if (loss) mon.synced = 0;
  if (!mon.synced) mon.run = 0;
  else if (judged && bad) mon.run++;
  else if (judged) mon.run = 0;

  // Output word of the next cycle
  mon.out_valid = gbk_m.out.valid;
  memcpy(mon.out_sym, gbk_m.out.sym, sizeof(mon.out_sym));

  mon.pending = (mon.lol && !lol_before ? IRQ_LOL : 0) | (prbs_err ? IRQ_PRBS_ERR : 0) |
                (sat ? IRQ_MON_SAT : 0);
}

// -----------------------------------------------------------------------------
// Registers and outputs
// -----------------------------------------------------------------------------
uint32_t gbk_mon_read(unsigned addr) {
  if (!gbk_m.has_monitor) return 0;
  if (addr >= 0x500 && addr < 0x600) {
    unsigned index = (addr - 0x500) / 4;
    return mon.hist[index / MON_BINS][index % MON_BINS];
  }
  switch (addr) {
    case 0x404: return mon.mse;
    case 0x408: return (uint32_t)mon.synced | (uint32_t)mon.lol << 1;
    case 0x410: return (uint32_t)mon.snap.bits;
    case 0x414: return (uint32_t)(mon.snap.bits >> 32);
    case 0x418: return (uint32_t)mon.snap.berr;
    case 0x41C: return (uint32_t)(mon.snap.berr >> 32);
    case 0x420: return (uint32_t)mon.snap.serr;
    case 0x424: return (uint32_t)(mon.snap.serr >> 32);
    default: return 0;
  }
}

int gbk_mon_lol(void) { return gbk_m.has_monitor ? mon.lol : 0; }

uint32_t gbk_mon_irq_events(void) { return (gbk_m.has_monitor ? mon.events : 0) | seq.events; }
