// =============================================================================
// gbk_cdr_sweep.c : CDR acquisition sweep over frequency and phase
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

#define TAPS             GBK_STUDY_TAPS

// Target of the specification
#define LOCK_BUDGET      4000

#define TRACK_CYCLES     1024
#define SETTLE           400
#define RESET_CYCLES     2
#define PHASES           8
#define CURVE_POINTS     64

static const double start_offset[PHASES] = {0.5, -0.4921875, -0.375, 0.375,
                                            -0.125, 0.25, 0.0, -0.25};

typedef struct {
  const char        *pulse;
  const char        *case_file;
  int                symbols;
  unsigned           seed;
  double             amplitude;
  double             noise;
  double             jitter;
  double             skew_ps;
  int                ppm_min;
  int                ppm_max;
  int                ppm_step;
  int                phase_only;
  int                verbose;
  int                trace;
  int                curve_only;
  int                measured_zero;
  gbk_study_writes_t writes;
} options_t;

typedef struct {
  double start_error;
  long   phase_lock;
  long   status_lock;
  double rms;
  long   slips;
  long   dropouts;
} result_t;

static options_t      opt;
static gbk_study_eq_t eq;
static int            from_case;
static double         optimum;
static double         measured_zero;

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_cdr_sweep [-S SYMBOLS] [-f PULSE] [-C CASE] [-s SEED] [-k SKEW_PS]\n"
          "                     [-m PPM_MIN] [-M PPM_MAX] [-t PPM_STEP] [-p PHASE] [-w ADDR=DATA]\n"
          "                     [-v] [-T] [-x] [-z]\n"
          "  Sweeps the CDR closed loop of the reference model over frequency\n"
          "  offsets and eight starting phases with the reset registers and the\n"
          "  reset coefficient set (-C takes the taps of a case file instead).\n"
          "  -w writes a register (hexadecimal) after the reset, up to eight times.\n"
          "  -x prints only the detector curve check. -T traces every cycle.\n"
          "  -z judges lock against the falling zero of the loop-open mean D nearest\n"
          "  the fewest ambiguous symbols, in place of the Mueller-Muller formula.\n");
  exit(2);
}

static void parse(int argc, char **argv) {
  const gbk_study_option_t options[] = {
      {'v', GBK_STUDY_FLAG, &opt.verbose},     {'T', GBK_STUDY_FLAG, &opt.trace},
      {'x', GBK_STUDY_FLAG, &opt.curve_only},  {'z', GBK_STUDY_FLAG, &opt.measured_zero},
      {'S', GBK_STUDY_INT, &opt.symbols},      {'f', GBK_STUDY_TEXT, &opt.pulse},
      {'C', GBK_STUDY_TEXT, &opt.case_file},   {'s', GBK_STUDY_UNSIGNED, &opt.seed},
      {'k', GBK_STUDY_DOUBLE, &opt.skew_ps},   {'m', GBK_STUDY_INT, &opt.ppm_min},
      {'M', GBK_STUDY_INT, &opt.ppm_max},      {'t', GBK_STUDY_INT, &opt.ppm_step},
      {'p', GBK_STUDY_INT, &opt.phase_only},   {'w', GBK_STUDY_WRITE, &opt.writes},
  };

  opt.pulse      = "dv/tests/cases/pulse_20db.txt";
  opt.case_file  = NULL;
  opt.symbols    = 128;
  opt.seed       = 1;
  opt.amplitude  = GBK_CHAN_DEFAULT_AMPLITUDE;
  opt.noise      = GBK_CHAN_DEFAULT_NOISE;
  opt.jitter     = GBK_CHAN_DEFAULT_JITTER;
  opt.skew_ps    = 2.0;
  opt.ppm_min    = -300;
  opt.ppm_max    = 300;
  opt.ppm_step   = 10;
  opt.phase_only = -1;

  gbk_study_parse(argc, argv, options, (int)(sizeof options / sizeof options[0]), usage);
  if (opt.symbols < 16 || opt.symbols > 128 || opt.symbols % 16 || opt.ppm_step <= 0) usage();
}

// -----------------------------------------------------------------------------
// Coefficients
// -----------------------------------------------------------------------------
// Reset coefficient set, as the model's registers read after reset
static void reset_taps(void) {
  memset(&eq, 0, sizeof eq);
  gbk_ref_init(opt.symbols, 1, 1);
  for (int k = 0; k < TAPS; k++)
    eq.taps[k] = gbk_study_signed8(gbk_ref_reg_value(GBK_STUDY_FFE_TAP + 4u * (unsigned)k));
  eq.cursor = (int)(gbk_ref_reg_value(GBK_STUDY_FFE_CURSOR) & 15);
  eq.dfe    = gbk_study_signed8(gbk_ref_reg_value(GBK_STUDY_DFE_TAP));
}

static int freq_now(void) {
  uint32_t f = gbk_cdr_read(0x30C) & 0xFFFFFFu;
  return f & 0x800000u ? (int)f - (1 << 24) : (int)f;
}

// -----------------------------------------------------------------------------
// Closed loop
// -----------------------------------------------------------------------------
static uint64_t rng_state;

static double uniform(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

// Block after a hard reset with the coefficients in force and the PI code
// set, then the channel with random skew from its first cycle; returns the
// mean skew in UI
static double start_link(double ppm, unsigned seed, int code) {
  double mean = 0.0;
  int interleaves = opt.symbols / 2;

  gbk_ref_init(opt.symbols, 1, 1);
  for (int c = 0; c < RESET_CYCLES; c++) gbk_ref_clock(0, 0);

  // Case taps take one write each and a commit of every group
  if (from_case) {
    for (int k = 0; k < TAPS; k++)
      gbk_study_idle(1, GBK_STUDY_FFE_TAP + 4u * (unsigned)k, (uint32_t)eq.taps[k] & 0xFF);
    gbk_study_idle(1, GBK_STUDY_FFE_CURSOR, (uint32_t)eq.cursor);
    gbk_study_idle(1, GBK_STUDY_DFE_TAP, (uint32_t)eq.dfe & 0xFF);
    gbk_study_idle(1, 0x00C, 0x1F);
  }
  for (int w = 0; w < opt.writes.count; w++) gbk_study_idle(1, opt.writes.addr[w], opt.writes.data[w]);
  gbk_study_idle(1, GBK_STUDY_PI_CODE, (uint32_t)code);
  gbk_study_idle(0, 0, 0);

  gbk_chan_init(opt.symbols, opt.pulse, seed);
  gbk_chan_config(opt.amplitude, opt.noise, opt.jitter, ppm, GBK_CHAN_DATA_PRBS31Q, 0);
  rng_state = (uint64_t)seed * 0x9E3779B97F4A7C15ULL + 1;
  for (int k = 0; k < interleaves; k++) {
    double skew = opt.skew_ps * (2.0 * uniform() - 1.0);
    gbk_chan_set_error(k, 0.0, 0.0, skew);
    mean += skew;
  }
  return mean / interleaves / GBK_CHAN_UI_PS;
}

static int run_start(double ppm, int phase_index, unsigned seed, result_t *res) {
  double drift = ppm * 1e-6 * opt.symbols;
  double centre = ppm * 1e-6 * (opt.symbols - 1) / 2.0;
  double skew = 0.0, unwrapped = 0.0, last = 0.0, sum_square = 0.0;
  long enable = 1, inside = -1, end, c;
  long measured = 0, slot = 0, from = 0;
  int measuring = 0;
  uint32_t ctrl;
  int code;

  // The skew is drawn again by start_link, from the same seed
  rng_state = (uint64_t)seed * 0x9E3779B97F4A7C15ULL + 1;
  for (int k = 0; k < opt.symbols / 2; k++) skew += opt.skew_ps * (2.0 * uniform() - 1.0);
  skew = skew / (opt.symbols / 2) / GBK_CHAN_UI_PS;

  // The channel's first cycle is the enable write, so the start code has
  // one cycle of drift to the first loop cycle
  code = (int)floor((optimum + start_offset[phase_index] - skew - drift * enable) * 128.0 + 0.5) & 127;
  start_link(ppm, seed, code);
  ctrl = gbk_ref_reg_value(GBK_STUDY_CDR_CTRL) & ~GBK_STUDY_CDR_EN;
  gbk_study_cycle(opt.symbols, 1, GBK_STUDY_CDR_CTRL, ctrl | GBK_STUDY_CDR_EN);

  memset(res, 0, sizeof *res);
  res->phase_lock = res->status_lock = -1;
  end = enable + LOCK_BUDGET + GBK_STUDY_LOCK_HOLD;

  for (c = enable; c < end; c++) {
    double phase, error;
    gbk_study_cycle(opt.symbols, 0, 0, 0);
    phase = gbk_chan_phase();
    unwrapped = c == enable ? phase : unwrapped + gbk_study_fold(phase - last);
    last = phase;
    error = unwrapped + skew - optimum + centre;
    if (c == enable) res->start_error = gbk_study_fold(error);

    if (gbk_cdr_locked()) {
      if (res->status_lock < 0) res->status_lock = c - enable;
    } else if (res->status_lock >= 0 && res->phase_lock >= 0) {
      res->dropouts++;
    }

    if (opt.trace) {
      long long d;
      int a, used;
      gbk_cdr_probe(&d, &a, &used);
      printf("trace %ld code %d error %+.4f D %lld A %d status %03x freq %d\n", c - enable,
             gbk_ref_pi_code(), error, d, a, gbk_cdr_read(0x310), freq_now());
    }

    if (res->phase_lock < 0) {
      if (fabs(gbk_study_fold(error)) > GBK_STUDY_LOCK_WINDOW) inside = -1;
      else if (inside < 0) inside = c;
      if (inside >= 0 && c - inside + 1 >= GBK_STUDY_LOCK_HOLD) {
        res->phase_lock = inside - enable;
        slot = (long)floor(error + 0.5);
      }
    } else {
      double locked_error = error - slot;
      double word = drift / opt.symbols;
      int n = opt.symbols - 1;
      if (fabs(locked_error) > 0.5) {
        res->slips++;
        slot = (long)floor(error + 0.5);
        locked_error = error - slot;
      }

      // Mean square over the word's symbols about the word centre, from
      // SETTLE cycles after both locks
      if (res->status_lock >= 0 && !measuring) {
        measuring = 1;
        end = c + SETTLE + TRACK_CYCLES;
        from = c + SETTLE;
      }
      if (measuring && c >= from) {
        sum_square += locked_error * locked_error + word * word * n * (n + 2) / 12.0;
        measured++;
      }
    }
  }
  res->rms = measured ? sqrt(sum_square / measured) : 1.0;
  return res->phase_lock >= 0 && res->phase_lock <= LOCK_BUDGET && res->status_lock >= 0 &&
         res->status_lock <= LOCK_BUDGET && res->slips == 0;
}

// -----------------------------------------------------------------------------
// Detector curve with the loop open
// -----------------------------------------------------------------------------
// Mean D and A (per 128 symbols) at 64 phases over one UI about the
// optimum, E = A less its mean over the UI, and the winding number of (D, E)
// about the origin
static int curve_check(void) {
  double d_mean[CURVE_POINTS], a_mean[CURVE_POINTS], a_all = 0.0, turns = 0.0;
  double d_scale = 0.0, e_scale = 0.0, nearest = 1e9;
  int words = 1024 * 128 / opt.symbols;
  double skew = start_link(0.0, opt.seed, 0);

  for (int i = 0; i < CURVE_POINTS; i++) {
    double phase = optimum - skew - 0.5 + (double)i / CURVE_POINTS;
    int code = (int)floor(phase * 128.0 + 0.5) & 127;
    long long sum = 0;
    long amb = 0, used_words = 0;
    gbk_study_cycle(opt.symbols, 1, GBK_STUDY_PI_CODE, (uint32_t)code);
    for (int c = 0; c < 24; c++) gbk_study_cycle(opt.symbols, 0, 0, 0);
    for (int c = 0; c < words; c++) {
      long long d;
      int a, used;
      gbk_study_cycle(opt.symbols, 0, 0, 0);
      gbk_cdr_probe(&d, &a, &used);
      if (!used) continue;
      sum += d;
      amb += a * (128 / opt.symbols);
      used_words++;
    }
    d_mean[i] = used_words ? (double)sum / used_words : 0.0;
    a_mean[i] = used_words ? (double)amb / used_words : 0.0;
    a_all += a_mean[i] / CURVE_POINTS;
  }
  for (int i = 0; i < CURVE_POINTS; i++) {
    d_scale += fabs(d_mean[i]) / CURVE_POINTS;
    e_scale += fabs(a_mean[i] - a_all) / CURVE_POINTS;
  }
  printf("detector curve, %d symbols, %s taps, loop open, %d words per point\n", opt.symbols,
         from_case ? "case" : "reset", words);
  printf("  %-10s %10s %8s %8s\n", "UI", "mean D", "mean A", "E");
  for (int i = 0; i < CURVE_POINTS; i++) {
    int next = (i + 1) % CURVE_POINTS;
    double e0 = a_mean[i] - a_all, e1 = a_mean[next] - a_all;
    double a0 = atan2(e0 / e_scale, d_mean[i] / d_scale);
    double a1 = atan2(e1 / e_scale, d_mean[next] / d_scale);
    double r = hypot(e0 / e_scale, d_mean[i] / d_scale);
    double step = a1 - a0;
    if (step > M_PI) step -= 2 * M_PI;
    if (step < -M_PI) step += 2 * M_PI;
    turns += step / (2 * M_PI);
    if (r < nearest) nearest = r;
    if (i % 4 == 0)
      printf("  %+10.4f %10.1f %8.2f %+8.2f\n", -0.5 + (double)i / CURVE_POINTS, d_mean[i],
             a_mean[i], e0);
  }
  printf("  winding number %+.2f, nearest approach %.2f of the mean radius\n", turns, nearest);

  // Falling zero of the mean D nearest the point with the fewest ambiguous
  // symbols, by linear interpolation
  {
    int best_a = 0;
    double best = 2.0;
    for (int i = 1; i < CURVE_POINTS; i++)
      if (a_mean[i] < a_mean[best_a]) best_a = i;
    for (int i = 0; i < CURVE_POINTS; i++) {
      int next = (i + 1) % CURVE_POINTS;
      if (d_mean[i] > 0.0 && d_mean[next] <= 0.0) {
        double at = -0.5 + (i + d_mean[i] / (d_mean[i] - d_mean[next])) / CURVE_POINTS;
        double from = -0.5 + (double)best_a / CURVE_POINTS;
        double gap = fabs(gbk_study_fold(at - from));
        if (gap < fabs(best)) {
          best = gap;
          measured_zero = at;
        }
      }
    }
    printf("  falling zero of the mean D nearest the fewest ambiguous symbols at %+.4f UI "
           "from the formula optimum\n", measured_zero);
  }
  if (!(fabs(fabs(turns) - 1.0) <= 0.05)) {
    printf("  FAIL: the curve does not enclose the origin once\n");
    return 0;
  }
  printf("  the curve encloses the origin once\n");
  return 1;
}

// -----------------------------------------------------------------------------
// Sweep
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  long worst = -1, starts = 0, misses = 0, status_in_time = 0, worst_status = -1;
  double worst_rms = 0.0;
  int curve_ok;

  parse(argc, argv);
  gbk_chan_init(opt.symbols, opt.pulse, opt.seed);
  if (opt.case_file) {
    gbk_study_read_case("gbk_cdr_sweep", opt.case_file, &eq);
    from_case = 1;
  } else {
    reset_taps();
  }
  if (!gbk_study_optimum(&eq, opt.amplitude, &optimum)) {
    fprintf(stderr, "gbk_cdr_sweep: no stable zero of the Mueller-Muller balance\n");
    return 1;
  }
  printf("CDR sweep, %d symbols, optimum phase %+.4f UI, skew +-%.1f ps uniform, uncalibrated\n",
         opt.symbols, optimum, opt.skew_ps);

  curve_ok = curve_check();
  if (opt.curve_only) return curve_ok ? 0 : 1;
  if (opt.measured_zero) {
    optimum += measured_zero;
    printf("lock judged against the measured zero, %+.4f UI from the pulse peak\n", optimum);
  }

  for (int ppm = opt.ppm_min; ppm <= opt.ppm_max; ppm += opt.ppm_step) {
    long point_worst = -1;
    for (int p = 0; p < PHASES; p++) {
      result_t res;
      unsigned seed = opt.seed + 1000u * (unsigned)(ppm + 1000) + (unsigned)p;
      long lock;
      int ok;
      if (opt.phase_only >= 0 && p != opt.phase_only) continue;
      ok = run_start(ppm, p, seed, &res);
      lock = res.phase_lock > res.status_lock ? res.phase_lock : res.status_lock;
      if (res.phase_lock < 0 || res.status_lock < 0) lock = -1;
      starts++;
      if (res.status_lock >= 0 && res.status_lock <= LOCK_BUDGET) {
        status_in_time++;
        if (res.status_lock > worst_status) worst_status = res.status_lock;
      }
      if (!ok) {
        misses++;
        printf("MISS %+4d ppm phase %d: start %+.3f UI, phase lock %ld, status lock %ld, "
               "slips %ld\n", ppm, p, res.start_error, res.phase_lock, res.status_lock,
               res.slips);
      } else {
        if (lock > worst) worst = lock;
        if (lock > point_worst) point_worst = lock;
        if (res.rms > worst_rms) worst_rms = res.rms;
      }
      if (opt.verbose)
        printf("  %+4d ppm phase %d: start %+.3f UI, phase lock %ld, status lock %ld, "
               "rms %.4f UI, slips %ld, dropouts %ld\n", ppm, p, res.start_error,
               res.phase_lock, res.status_lock, res.rms, res.slips, res.dropouts);
    }
    printf("%+4d ppm: worst lock %ld cycles\n", ppm, point_worst);
    fflush(stdout);
  }

  printf("%ld starts at %d symbols, %ld over %d cycles, worst lock of the rest %ld cycles, "
         "worst rms after lock %.4f UI (1/%.0f UI)\n", starts, opt.symbols, misses, LOCK_BUDGET,
         worst, worst_rms, worst_rms > 0 ? 1.0 / worst_rms : 0.0);
  printf("LOCKED read set within %d cycles in %ld of %ld starts, latest after %ld cycles, "
         "wherever the phase stood\n", LOCK_BUDGET, status_in_time, starts, worst_status);
  return misses || !curve_ok ? 1 : 0;
}
