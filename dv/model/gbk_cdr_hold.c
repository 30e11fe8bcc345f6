// =============================================================================
// gbk_cdr_hold.c : locked CDR phase error with adaptation running
// =============================================================================

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_cdr_study.h"
#include "gbk_chan.h"
#include "gbk_ref.h"
#include "gbk_ref_cdr.h"
#include "gbk_ref_int.h"

// Register map
#define ADDR_CTRL         0x008
#define ADDR_COMMIT       0x00C
#define ADDR_LEVELS       0x078
#define ADDR_THRESH       0x07C
#define ADDR_MODE         0x084
#define ADDR_ACT_FFE_TAP  0x0C0
#define ADDR_ACT_DFE_TAP  0x0F4
#define ADDR_ACT_LEVELS   0x0F8
#define ADDR_ADAPT_CTRL   0x380
#define ADDR_ADAPT_STATUS 0x38C
#define MODE_MLSE         0x2u
#define GROUP_ALL         0x1Fu
#define GROUP_MODE        0x10u
#define ADAPT_RUN         0x641u
#define TAPS              GBK_STUDY_TAPS

// Test conditions, as the top-level hold test sets them
#define WINDOW            20000
#define SETTLE            400
#define LOCK_LIMIT        20000
#define START_OFFSET      0.25

typedef struct {
  const char        *pulse;
  const char        *case_file;
  int                symbols;
  int                without_mlse;
  double             ppm;
  int                windows;
  int                refresh;
  unsigned           seed;
  int                trace;
  int                stopped;
  int                events;
  gbk_study_writes_t writes;
} options_t;

typedef struct {
  double   sum_square;
  double   sum_error;
  double   stale_square;
  double   optimum_sum;
  double   optimum_square;
  long     cycles;
  long     moves;
  long     slips;
  long     unlocked;
} window_t;

static options_t      opt;
static gbk_study_eq_t eq;
static int            levels[4];

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_cdr_hold [-S SYMBOLS] [-p PPM] [-W WINDOWS] [-C CASE] [-f PULSE]\n"
          "                    [-s SEED] [-R REFRESH] [-n] [-e] [-E] [-T CYCLES] [-w ADDR=DATA]\n"
          "  Locks the CDR of the reference model on the case taps, turns on the\n"
          "  MLSE and every adaptation loop with the reset freeze bits, and reports\n"
          "  the rms phase error of each window of 20,000 cycles against the\n"
          "  Mueller-Muller optimum of the taps in force in every cycle, and against\n"
          "  an optimum found again only every REFRESH cycles (default 250).\n"
          "  -w writes a register (hexadecimal) just before adaptation starts, up to\n"
          "  eight times. -n leaves the MLSE out. -e leaves adaptation off. -E adds a\n"
          "  window from the relock after a soft reset and one from the relock after\n"
          "  a forced loss of lock (PI code moved half a UI with the loop off).\n"
          "  -T prints a trace line every CYCLES cycles.\n");
  exit(2);
}

static void parse(int argc, char **argv) {
  const gbk_study_option_t options[] = {
      {'n', GBK_STUDY_FLAG, &opt.without_mlse},   {'e', GBK_STUDY_FLAG, &opt.stopped},
      {'E', GBK_STUDY_FLAG, &opt.events},         {'S', GBK_STUDY_INT, &opt.symbols},
      {'p', GBK_STUDY_DOUBLE, &opt.ppm},          {'W', GBK_STUDY_INT, &opt.windows},
      {'C', GBK_STUDY_TEXT, &opt.case_file},      {'f', GBK_STUDY_TEXT, &opt.pulse},
      {'s', GBK_STUDY_UNSIGNED, &opt.seed},       {'R', GBK_STUDY_INT, &opt.refresh},
      {'T', GBK_STUDY_INT, &opt.trace},           {'w', GBK_STUDY_WRITE, &opt.writes},
  };

  opt.pulse     = "dv/tests/cases/pulse_20db.txt";
  opt.case_file = "dv/tests/cases/chan_20db_coef.txt";
  opt.symbols   = 128;
  opt.windows   = 4;
  opt.refresh   = 250;
  opt.seed      = 1;

  gbk_study_parse(argc, argv, options, (int)(sizeof options / sizeof options[0]), usage);
  if (opt.symbols < 16 || opt.symbols > 128 || opt.symbols % 16 || opt.windows < 1 ||
      opt.refresh < 1)
    usage();
}

// -----------------------------------------------------------------------------
// Case and the optimum phase
// -----------------------------------------------------------------------------
// The case's own amplitude, and no phase shift if the balance has no zero
static double find_optimum(const gbk_study_eq_t *e) {
  double phase = 0.0;
  gbk_study_optimum(e, e->amplitude, &phase);
  return phase;
}

// Active taps and DFE tap; returns 1 when any changed
static int read_active(gbk_study_eq_t *e) {
  int changed = 0, v;
  for (int k = 0; k < TAPS; k++) {
    v = gbk_study_signed8(gbk_ref_reg_value(ADDR_ACT_FFE_TAP + 4u * (unsigned)k));
    changed |= v != e->taps[k];
    e->taps[k] = v;
  }
  v = gbk_study_signed8(gbk_ref_reg_value(ADDR_ACT_DFE_TAP));
  changed |= v != e->dfe;
  e->dfe = v;
  for (int i = 0; i < 4; i++) levels[i] = gbk_study_signed8(gbk_ref_reg_value(ADDR_ACT_LEVELS) >> (8 * i));
  return changed;
}

// Lock point moved by one code of each coefficient, in UI
static void sensitivities(void) {
  gbk_study_eq_t trial = eq;
  double         base  = find_optimum(&eq);
  printf("lock point per code:");
  for (int k = 0; k < TAPS; k++) {
    trial = eq;
    trial.taps[k]++;
    printf(" tap%d %+.4f", k, find_optimum(&trial) - base);
  }
  trial = eq;
  trial.dfe++;
  printf(" dfe %+.4f UI\n", find_optimum(&trial) - base);
}

// -----------------------------------------------------------------------------
// Window report
// -----------------------------------------------------------------------------
static void report(const char *name, const window_t *w) {
  double rms   = sqrt(w->sum_square / w->cycles);
  double stale = sqrt(w->stale_square / w->cycles);
  double mean  = w->sum_error / w->cycles;
  double om    = w->optimum_sum / w->cycles;
  double os    = sqrt(fmax(0.0, w->optimum_square / w->cycles - om * om));
  printf("%-34s rms %.5f UI (1/%.1f)  mean %+.5f  optimum moves %ld, sd %.4f UI  "
         "refreshed every %d: 1/%.1f  slips %ld  unlocked %ld  %s\n",
         name, rms, 1.0 / rms, mean, w->moves, os, opt.refresh, 1.0 / stale, w->slips,
         w->unlocked, rms < GBK_STUDY_RMS_LIMIT ? "below" : "OVER");
}

// -----------------------------------------------------------------------------
// Phase seen by the channel
// -----------------------------------------------------------------------------
static double optimum;
static double stale;
static double unwrapped;
static double last_phase;
static double ramp;
static long   slot;
static int    last_index;

static void step(int write, unsigned addr, uint32_t data) {
  gbk_study_cycle(opt.symbols, write, addr, data);
  unwrapped += gbk_study_fold(gbk_chan_phase() - last_phase);
  last_phase = gbk_chan_phase();
  if (read_active(&eq)) optimum = find_optimum(&eq);
}

static double centre_error(void) { return unwrapped - optimum + ramp * last_index / 2.0; }

// Lock by phase and by LOCKED: the phase within the lock window for the lock
// hold, counted from the first of those cycles, and LOCKED read set
static long relock(void) {
  long inside = -1;
  for (long c = 0; c < LOCK_LIMIT; c++) {
    step(0, 0, 0);
    if (fabs(gbk_study_fold(centre_error())) > GBK_STUDY_LOCK_WINDOW) inside = -1;
    else if (inside < 0) inside = c;
    if (inside >= 0 && c - inside + 1 >= GBK_STUDY_LOCK_HOLD && gbk_cdr_locked()) {
      slot = (long)floor(centre_error() + 0.5);
      return c;
    }
  }
  return -1;
}

static int measure(const char *name) {
  window_t win;
  memset(&win, 0, sizeof win);
  for (long c = 0; c < WINDOW; c++) {
    double before = optimum, locked_error;
    step(0, 0, 0);
    win.moves += optimum != before;
    if (c % opt.refresh == 0) stale = optimum;

    locked_error = unwrapped - optimum - slot;
    if (fabs(locked_error + ramp * last_index / 2.0) > 0.5) {
      win.slips++;
      slot = (long)floor(centre_error() + 0.5);
      locked_error = unwrapped - optimum - slot;
    }

    // Mean square over the word's symbols, which drift by the ramp
    {
      double stale_error = unwrapped - stale - slot;
      double spread = ramp * ramp * last_index * (2.0 * last_index + 1) / 6.0;
      win.sum_square += locked_error * locked_error + locked_error * ramp * last_index + spread;
      win.stale_square += stale_error * stale_error + stale_error * ramp * last_index + spread;
    }
    win.sum_error += locked_error + ramp * last_index / 2.0;
    win.optimum_sum += optimum;
    win.optimum_square += optimum * optimum;
    win.unlocked += !gbk_cdr_locked();
    win.cycles++;

    if (opt.trace && c % opt.trace == 0)
      printf("trace %-20s %6ld optimum %+.4f error %+.4f code %3d taps %d %d %d %d dfe %d "
             "levels %d %d %d %d status %08x\n",
             name, c, optimum, locked_error + ramp * last_index / 2.0, gbk_ref_pi_code(),
             eq.taps[2], eq.taps[3], eq.taps[4], eq.taps[5], eq.dfe, levels[0], levels[1],
             levels[2], levels[3], gbk_ref_reg_value(ADDR_ADAPT_STATUS));
  }
  report(name, &win);
  return win.slips || win.unlocked || sqrt(win.sum_square / win.cycles) >= GBK_STUDY_RMS_LIMIT;
}

int main(int argc, char **argv) {
  int      interleaves, code, fail = 0;
  double   drift;
  long     lock;
  uint32_t ctrl;
  char     name[80];

  parse(argc, argv);
  interleaves = opt.symbols / 2;
  last_index  = opt.symbols - 1;
  ramp        = opt.ppm * 1e-6;
  drift       = ramp * opt.symbols;
  gbk_study_read_case("gbk_cdr_hold", opt.case_file, &eq);
  gbk_chan_init(opt.symbols, opt.pulse, opt.seed);
  optimum = stale = find_optimum(&eq);
  printf("CDR hold with adaptation, %d symbols, %+.0f ppm, %s, case optimum %+.4f UI\n",
         opt.symbols, opt.ppm, opt.without_mlse ? "MLSE off" : "MLSE on", optimum);
  sensitivities();

  // Reset, case set, start code a quarter UI from the optimum
  gbk_ref_init(opt.symbols, !opt.without_mlse, 1);
  for (int c = 0; c < 2; c++) gbk_ref_clock(0, 0);
  for (int k = 0; k < TAPS; k++)
    gbk_study_idle(1, GBK_STUDY_FFE_TAP + 4u * (unsigned)k, (uint32_t)eq.taps[k] & 0xFF);
  gbk_study_idle(1, GBK_STUDY_FFE_CURSOR, (uint32_t)eq.cursor);
  gbk_study_idle(1, GBK_STUDY_DFE_TAP, (uint32_t)eq.dfe & 0xFF);
  gbk_study_idle(1, ADDR_LEVELS, 0x6020E0A0u);
  gbk_study_idle(1, ADDR_THRESH, 0x4000C0u);
  gbk_study_idle(1, ADDR_COMMIT, GROUP_ALL);
  code = (int)floor((optimum + START_OFFSET - drift) * 128.0 + 0.5) & 127;
  gbk_study_idle(1, GBK_STUDY_PI_CODE, (uint32_t)code);
  gbk_study_idle(0, 0, 0);
  gbk_chan_config(eq.amplitude, eq.noise, eq.jitter, opt.ppm, GBK_CHAN_DATA_PRBS31Q, 0);
  for (int k = 0; k < interleaves; k++) gbk_chan_set_error(k, 0.0, 0.0, 0.0);
  ctrl = gbk_ref_reg_value(GBK_STUDY_CDR_CTRL);
  gbk_study_cycle(opt.symbols, 1, GBK_STUDY_CDR_CTRL, ctrl | GBK_STUDY_CDR_EN);
  unwrapped = last_phase = gbk_chan_phase();

  lock = relock();
  if (lock < 0) {
    printf("FAIL: no lock within %d cycles\n", LOCK_LIMIT);
    return 1;
  }
  printf("locked after %ld cycles\n", lock);

  // MLSE on, study writes, then adaptation with the reset freeze bits after
  // the settle time
  {
    int steps = SETTLE;
    if (!opt.without_mlse) {
      step(1, ADDR_MODE, MODE_MLSE);
      step(1, ADDR_COMMIT, GROUP_MODE);
      steps -= 2;
    }
    for (int w = 0; w < opt.writes.count; w++, steps--) step(1, opt.writes.addr[w], opt.writes.data[w]);
    while (steps-- > 1) step(0, 0, 0);
    step(opt.stopped ? 0 : 1, ADDR_ADAPT_CTRL, ADAPT_RUN);
  }

  for (int w = 0; w < opt.windows; w++) {
    snprintf(name, sizeof name, "window %d at %+.0f ppm", w, opt.ppm);
    fail |= measure(name);
  }

  if (opt.events) {
    // Soft reset with adaptation enabled, which restarts both loops
    step(1, ADDR_CTRL, 1);
    for (int c = 0; c < 24; c++) step(0, 0, 0);
    step(1, ADDR_CTRL, 0);
    lock = relock();
    printf("relocked %ld cycles after the soft reset\n", lock);
    snprintf(name, sizeof name, "after soft reset at %+.0f ppm", opt.ppm);
    if (lock < 0) fail = 1;
    else fail |= measure(name);

    // Half a UI written with the loop off for a few cycles
    step(1, GBK_STUDY_CDR_CTRL, ctrl);
    step(1, GBK_STUDY_PI_CODE, (uint32_t)((gbk_ref_pi_code() + 64) & 127));
    step(1, GBK_STUDY_CDR_CTRL, ctrl | GBK_STUDY_CDR_EN);
    lock = relock();
    printf("relocked %ld cycles after the loss of lock\n", lock);
    snprintf(name, sizeof name, "after loss of lock at %+.0f ppm", opt.ppm);
    if (lock < 0) fail = 1;
    else fail |= measure(name);
  }

  printf("taps");
  for (int k = 0; k < TAPS; k++) printf(" %d", eq.taps[k]);
  printf(", dfe %d, levels %d %d %d %d, ADAPT_STATUS %08x\n", eq.dfe, levels[0], levels[1],
         levels[2], levels[3], gbk_ref_reg_value(ADDR_ADAPT_STATUS));
  printf("RESULT %s\n", fail ? "FAIL" : "PASS");
  return fail;
}
