// =============================================================================
// gbk_skew_floor.c : noise floor of the decision-directed skew estimator
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"

#define SYMBOLS      128
#define INTERLEAVES  (SYMBOLS / 2)
#define SKEW_START   2.0

typedef struct {
  gbk_meas_link_t link;
  long            cycles;
  int             seeds;
  int             shift;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_skew_floor [-f PULSE] [-n CYCLES] [-r SEEDS] [-k SKEW_SHIFT] [-a AMPLITUDE_LSB]\n"
          "                      [-w NOISE_LSB] [-j JITTER_UI]\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  int i;
  gbk_meas_defaults(&opt->link, 0.0);
  opt->cycles = 131072;
  opt->seeds = 4;
  opt->shift = 3;
  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    switch (arg[1]) {
      case 'n': opt->cycles = atol(argv[++i]); break;
      case 'r': opt->seeds = atoi(argv[++i]); break;
      case 'k': opt->shift = atoi(argv[++i]); break;
      case 's': usage(); break;
      default:
        if (!gbk_meas_option(&opt->link, arg[1], argv[i + 1])) usage();
        i++;
    }
  }
  if (opt->cycles < 65537 || opt->seeds < 1 || opt->shift < 0 || opt->shift > 15) usage();
}

// -----------------------------------------------------------------------------
// Closed loop
// -----------------------------------------------------------------------------
#define LOG2_S         7
#define FREQ_FRAC      17
#define DRIFT_GAIN     13
#define CODE_MIN       (-32)
#define CODE_MAX       31
#define EST_FRAC       4
#define EST_ONE        (1 << EST_FRAC)
#define EST_LIMIT      8191
#define ACC_FRAC       8
#define ACC_ONE        (1 << ACC_FRAC)
#define GAP_WORDS      (INTERLEAVES + 10)

typedef struct {
  double at_target;
  double steady;
  int    steady_count;
} result_t;

static double amplitude_of(int decision) { return 2.0 * decision - 3.0; }

static int slice(const gbk_float_eq_t *eq, double v) {
  return (v >= eq->thresh[0]) + (v >= eq->thresh[1]) + (v >= eq->thresh[2]);
}

static long clamp(long v, long lo, long hi) { return v < lo ? lo : v > hi ? hi : v; }

static double residual(const double *skew, const int *code) {
  double sum = 0.0;
  int k;
  for (k = 1; k < INTERLEAVES; k++) {
    double r = skew[k] + 0.15 * code[k] - skew[0] - 0.15 * code[0];
    sum += r * r;
  }
  return sum / (INTERLEAVES - 1);
}

// Window lengths of the gear schedule with the reset WIN_LOG2 of 12
static int window_log2(int windows) { return windows < 12 ? 9 + windows / 4 : 12; }

// An ideal CDR cancels the frequency ramp at the middle of each word, so the
// phase left inside a word is the drift that the estimator must remove. The
// update arithmetic follows the datasheet, section 10, on floating-point sums.
static void run_loop(const options_t *opt, const gbk_float_eq_t *eq, int offset, unsigned seed,
                     double ppm, int drift_fix, int shift, long cycles,
                     const double *skew, result_t *res) {
  static double x[3][SYMBOLS];
  double own[INTERLEAVES];
  double word_step = 128.0 * ppm * 1e-6 * SYMBOLS;
  double freq = -word_step * (1 << FREQ_FRAC);
  int code[INTERLEAVES];
  long acc[INTERLEAVES];
  int last_decision = 0, windows = 0, words = 0, gap = 0, k;
  long cycle;

  memset(own, 0, sizeof own);
  memset(x, 0, sizeof x);
  memset(code, 0, sizeof code);
  memset(acc, 0, sizeof acc);
  memset(res, 0, sizeof *res);
  gbk_chan_init(SYMBOLS, opt->link.pulse, seed);
  gbk_chan_config(opt->link.amplitude, opt->link.noise, opt->link.jitter, ppm, GBK_CHAN_DATA_RANDOM, 0);
  for (k = 0; k < INTERLEAVES; k++) gbk_chan_set_error(k, 0.0, 0.0, skew[k]);

  for (cycle = 0; cycle < cycles; cycle++) {
    double centre = (cycle + GBK_CHAN_PI_LATENCY) * word_step + word_step / 2.0;
    int pi_code = (int)(offset - lround(centre)) & (GBK_CHAN_PI_STEPS - 1);
    double y[SYMBOLS];
    int decision[SYMBOLS + 1];
    int i, tap, log2_len = window_log2(windows);

    if (cycle == 65536) res->at_target = residual(skew, code);
    for (k = 0; k < INTERLEAVES; k++) gbk_chan_set_trim(k, 0, 0, code[k]);
    gbk_chan_cycle(pi_code);
    memmove(x[0], x[1], 2 * sizeof x[0]);
    for (i = 0; i < SYMBOLS; i++) x[2][i] = 4.0 * gbk_chan_code(i) - 126.0;

    // FFE and DFE on the middle word
    for (i = 0; i < SYMBOLS; i++) {
      double acc = 0.0;
      for (tap = 0; tap < GBK_FLOAT_TAPS; tap++) {
        int m = i + eq->cursor - tap;
        acc += eq->tap[tap] * (m < 0 ? x[0][m + SYMBOLS] : m >= SYMBOLS ? x[2][m - SYMBOLS] : x[1][m]);
      }
      y[i] = acc;
    }
    decision[0] = last_decision;
    for (i = 0; i < SYMBOLS; i++)
      decision[i + 1] = slice(eq, y[i] - eq->dfe * amplitude_of(decision[i]));
    last_decision = decision[SYMBOLS];
    if (cycle < 8) continue;
    if (gap > 0) {
      gap--;
      continue;
    }

    // Equalized error against the neighbours' decisions
    for (i = 0; i + 1 < SYMBOLS; i++) {
      double error = y[i] - eq->level[decision[i + 1]] - eq->dfe * amplitude_of(decision[i]);
      double term = error * (decision[i + 2] - decision[i]);
      own[i % INTERLEAVES] += i == INTERLEAVES - 1 ? 2.0 * term : term;
    }

    if (++words < (1 << log2_len)) continue;

    // Estimate and code update
    for (k = 0; k < INTERLEAVES; k++) {
      double v, drift = 0.0;
      long est, step;
      if (drift_fix) drift = DRIFT_GAIN * k * freq / ldexp(1.0, LOG2_S + FREQ_FRAC + 4);
      v = (own[k] - own[0]) / ldexp(1.0, log2_len + 1) + drift;
      est = clamp((long)floor(v * EST_ONE), -EST_LIMIT, EST_LIMIT);
      step = (est * (ACC_ONE / EST_ONE)) >> shift;
      acc[k] = clamp(acc[k] - step, (long)CODE_MIN * ACC_ONE, (long)CODE_MAX * ACC_ONE + ACC_ONE - 1);
      code[k] = (int)(acc[k] >> ACC_FRAC);
    }
    memset(own, 0, sizeof own);
    words = 0;
    gap = GAP_WORDS;
    windows++;
    if (cycle > 65536) {
      res->steady += residual(skew, code);
      res->steady_count++;
    }
  }
}

// -----------------------------------------------------------------------------
// Figures
// -----------------------------------------------------------------------------
static void random_skews(unsigned seed, double range, double *skew) {
  int k;
  srand(seed);
  for (k = 0; k < INTERLEAVES; k++) skew[k] = range * (2.0 * rand() / RAND_MAX - 1.0);
}

int main(int argc, char **argv) {
  static const struct {
    const char *name;
    int         drift_fix;
    double      ppm;
  } cases[] = {
      {"decision-directed", 1, 0.0},
      {"decision-directed", 1, 300.0},
      {"decision-directed", 1, -300.0},
      {"no drift removal", 0, 300.0},
  };
  options_t opt;
  gbk_meas_search_t search = {GBK_MEAS_ANY, -1, 0.0};
  gbk_float_eq_t eq;
  double skew[INTERLEAVES];
  int offset = 0;
  size_t c;

  parse(argc, argv, &opt);
  gbk_float_eq_default(&eq);
  gbk_chan_init(SYMBOLS, opt.link.pulse, 1);
  if (gbk_meas_choose(&opt.link, &search, &offset, &eq) <= 0.0) {
    fprintf(stderr, "gbk_skew_floor: no MMSE equalizer\n");
    return 1;
  }

  printf("pulse                        %s\n", opt.link.pulse);
  printf("amplitude, noise, jitter     %.2f LSB, %.3f LSB rms, %.4f UI rms\n", opt.link.amplitude,
         opt.link.noise, opt.link.jitter);
  printf("PI code offset, FFE cursor   %d, %d\n", offset, eq.cursor);
  printf("cycles, seeds, SKEW_SHIFT    %ld, %d, %d\n", opt.cycles, opt.seeds, opt.shift);
  printf("start skew                   uniform +-%.1f ps on every interleave\n", SKEW_START);
  printf("\n%-28s %6s %14s %14s\n", "form", "ppm", "at 65,536", "after 65,536");
  printf("%-28s %6s %14s %14s\n", "", "", "ps rms", "ps rms");

  for (c = 0; c < sizeof cases / sizeof cases[0]; c++) {
    double at_target = 0.0, steady = 0.0;
    int seed, steady_count = 0;
    for (seed = 1; seed <= opt.seeds; seed++) {
      result_t res;
      random_skews((unsigned)seed, SKEW_START, skew);
      run_loop(&opt, &eq, offset, (unsigned)seed, cases[c].ppm, cases[c].drift_fix, opt.shift, opt.cycles, skew, &res);
      at_target += res.at_target;
      steady += res.steady;
      steady_count += res.steady_count;
    }
    printf("%-28s %+6.0f %14.3f %14.3f\n", cases[c].name, cases[c].ppm,
           sqrt(at_target / opt.seeds), steady_count ? sqrt(steady / steady_count) : 0.0);
    fflush(stdout);
  }
  printf("\ndelay code quantization      %.3f ps rms\n", 0.15 / sqrt(12.0));
  return 0;
}
