// =============================================================================
// gbk_settle_noise.c : settle measures of the calibration loops on noise
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"

#ifndef SYMBOLS
#define SYMBOLS      128
#endif
#define INTERLEAVES  (SYMBOLS / 2)
#define LOOPS        2
#define OFFSET       0
#define GAIN         1
#define WINDOWS      32
#define WARMUP       8
#define GEAR_WINDOWS 4
#define WINDOW_GAP   76
#define ACC_MAX      ((1L << 17) - 1)
#define ACC_MIN      (-(1L << 17))
#define TARGET       65536L

static const char *pulse_file = "dv/tests/cases/pulse_20db.txt";
static int win_log2 = 12;
static const int reset_bound[LOOPS] = {128, 160};

// -----------------------------------------------------------------------------
// Offset and gain loops
// -----------------------------------------------------------------------------
typedef struct {
  long acc[LOOPS][INTERLEAVES];
  int  stage[LOOPS];
  int  stage_windows[LOOPS];
  int  enabled[LOOPS];
} loops_t;

// Corrections of one window before the loop gain, in 1/16 of a trim code
typedef struct {
  int  length;
  int  heavy[INTERLEAVES];
  int  empty;
  long offset[INTERLEAVES];
  long gain[INTERLEAVES];
} window_t;

static long long floor_shift(long long value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static long clamp_acc(long value) { return value > ACC_MAX ? ACC_MAX : value < ACC_MIN ? ACC_MIN : value; }

static int sat8(long long value) { return value > 127 ? 127 : value < -128 ? -128 : (int)value; }

static int lowest_stage(const loops_t *loops) {
  int stage = 3;
  for (int loop = 0; loop < LOOPS; loop++)
    if (loops->enabled[loop] && loops->stage[loop] < stage) stage = loops->stage[loop];
  return stage;
}

// One window with both shifts at 3 and GEAR_EN set, and WIN_LOG2 12 unless
// changed. A fixed stage of 0 to 3 holds both loops there instead.
static void run_window(loops_t *loops, int fixed, window_t *win) {
  long long sum[INTERLEAVES] = {0}, magnitude[INTERLEAVES] = {0}, total = 0;
  long clips[INTERLEAVES] = {0};
  int offset_res[INTERLEAVES], gain_res[INTERLEAVES];
  int stage = fixed >= 0 ? fixed : lowest_stage(loops);
  int length = win_log2 - 3 + stage, count = 0, lead = 0;

  win->length = length;
  for (int k = 0; k < INTERLEAVES; k++) {
    long offset_acc = loops->acc[OFFSET][k], gain_acc = loops->acc[GAIN][k];
    gbk_chan_set_trim(k, (int)floor_shift(offset_acc, 12), (int)floor_shift(gain_acc, 12), 0);
    offset_res[k] = (int)((offset_acc & 0xFFF) >> 8);
    gain_res[k] = (int)(((gain_acc & 0xFFF) * 41) >> 13);
  }

  for (int gap = 0; gap < WINDOW_GAP; gap++) gbk_chan_cycle(0);
  for (long word = 0; word < (1L << length); word++) {
    int clipped[INTERLEAVES] = {0};
    gbk_chan_cycle(0);
    for (int n = 0; n < SYMBOLS; n++) {
      int k = n % INTERLEAVES, code = gbk_chan_code(n);
      long long a = 16 * (4 * code - 126) + offset_res[k];
      int z = sat8(floor_shift(a * (4096 + gain_res[k]) + 32768, 16));
      sum[k] += z;
      magnitude[k] += z < 0 ? -z : z;
      clipped[k] |= code == 0 || code == 63;
    }
    for (int k = 0; k < INTERLEAVES; k++) clips[k] += clipped[k];
  }

  for (int k = 0; k < INTERLEAVES; k++) {
    win->heavy[k] = clips[k] >= (1L << (length - 1));
    if (!win->heavy[k]) {
      count++;
      total += magnitude[k];
    }
  }
  for (int b = 0; b < 62; b++)
    if ((total >> b) & 1) lead = b;
  win->empty = total == 0;

  // Update pass
  for (int loop = 0; loop < LOOPS; loop++) {
    int shift = fixed >= 0 ? fixed : loops->stage[loop];
    for (int k = 0; k < INTERLEAVES; k++) {
      long long whole, step;
      if (loop == OFFSET) {
        whole = floor_shift(sum[k] * 2048, length);
        step = floor_shift(sum[k] * 2048, length + shift);
        win->offset[k] = (long)floor_shift(whole, 8);
      } else {
        long long diff = count * magnitude[k] - total;
        whole = floor_shift(diff * (1LL << 20), lead + 1);
        step = floor_shift(diff * (1LL << 20), lead + 1 + shift);
        win->gain[k] = (long)floor_shift(whole, 8);
        if (win->empty) continue;
      }
      if (loops->enabled[loop] && !win->heavy[k])
        loops->acc[loop][k] = clamp_acc(loops->acc[loop][k] - (long)step);
    }
  }

  // Gear count of every live loop
  for (int loop = 0; loop < LOOPS; loop++) {
    if (!loops->enabled[loop] || fixed >= 0 || loops->stage[loop] == 3) continue;
    if (++loops->stage_windows[loop] == GEAR_WINDOWS) {
      loops->stage[loop]++;
      loops->stage_windows[loop] = 0;
    }
  }
}

// -----------------------------------------------------------------------------
// Settle measures
// -----------------------------------------------------------------------------
// single: the largest correction of one window, judged in two windows in a
//         row, the rule of release 1.0.
// pair:   the correction summed over a window and the one judged before it,
//         halved, from the third judged window on.
// block:  the correction summed over blocks of four judged windows, after
//         the first judged window, divided by four.
#define MEASURES 3
#define SINGLE   0
#define PAIR     1
#define BLOCK    2

static const char *measure_name[MEASURES] = {"single", "pair", "block"};

typedef struct {
  int  judged;
  long last[INTERLEAVES];
  int  last_heavy[INTERLEAVES];
  long block[INTERLEAVES];
} history_t;

static long clamp_q(long value) { return value > 8191 ? 8191 : value < -8191 ? -8191 : value; }

static double measure(const window_t *win, int loop, history_t *history, int kind) {
  const long *value = loop == OFFSET ? win->offset : win->gain;
  double largest = 0.0;
  for (int k = 0; k < INTERLEAVES; k++) {
    double m;
    if (win->heavy[k]) continue;
    if (kind == SINGLE) {
      m = fabs((double)value[k]);
    } else if (kind == BLOCK) {
      if (history->judged == 0 || history->judged % 4 != 0) m = 1e9;
      else m = fabs((double)(history->block[k] + (win->heavy[k] ? 0 : clamp_q(value[k])))) / 4.0;
    } else {
      if (history->judged < 2 || history->last_heavy[k]) m = 1e9;
      else m = fabs((double)(value[k] + history->last[k])) / 2.0;
    }
    if (m > largest) largest = m;
  }
  if (loop == GAIN && win->empty) largest = 1e9;
  return largest;
}

static void remember(const window_t *win, int loop, history_t *history) {
  const long *value = loop == OFFSET ? win->offset : win->gain;
  for (int k = 0; k < INTERLEAVES; k++) {
    history->last[k] = value[k];
    history->last_heavy[k] = win->heavy[k];
    if (history->judged % 4 == 1) history->block[k] = 0;
    if (history->judged > 0 && !win->heavy[k]) history->block[k] += clamp_q(value[k]);
  }
  history->judged++;
}

// -----------------------------------------------------------------------------
// Noise of the running loops at each stage
// -----------------------------------------------------------------------------
static void noise_table(int seeds) {
  printf("Running loops at a fixed stage, no sub-ADC errors, %d windows after %d on %d seeds.\n",
         WINDOWS, WARMUP, seeds);
  printf("Largest measure over the interleaves of a window, in 1/16 of a trim code.\n\n");
  printf("window  shift  loop    measure    mean     max  above bound\n");
  for (int stage = 0; stage <= 3; stage++) {
    double mean[LOOPS][MEASURES] = {{0}}, largest[LOOPS][MEASURES] = {{0}};
    int above[LOOPS][MEASURES] = {{0}}, judged[LOOPS][MEASURES] = {{0}};
    for (int seed = 1; seed <= seeds; seed++) {
      loops_t loops;
      history_t history[LOOPS];
      memset(&loops, 0, sizeof loops);
      memset(history, 0, sizeof history);
      loops.enabled[OFFSET] = loops.enabled[GAIN] = 1;
      gbk_chan_init(SYMBOLS, pulse_file, (unsigned)seed);
      gbk_chan_config(GBK_CHAN_DEFAULT_AMPLITUDE, GBK_CHAN_DEFAULT_NOISE, GBK_CHAN_DEFAULT_JITTER,
                      0.0, GBK_CHAN_DATA_PRBS31Q, 0);
      for (int w = 0; w < WARMUP + WINDOWS; w++) {
        window_t win;
        run_window(&loops, stage, &win);
        for (int loop = 0; loop < LOOPS; loop++) {
          for (int kind = 0; kind < MEASURES; kind++) {
            double m = measure(&win, loop, &history[loop], kind);
            if (w < WARMUP || m >= 1e9) continue;
            mean[loop][kind] += m;
            judged[loop][kind]++;
            if (m > largest[loop][kind]) largest[loop][kind] = m;
            above[loop][kind] += m > reset_bound[loop];
          }
          remember(&win, loop, &history[loop]);
        }
      }
    }
    for (int loop = 0; loop < LOOPS; loop++)
      for (int kind = 0; kind < MEASURES; kind++)
        printf("%6d  %5d  %-6s  %-7s  %6.1f  %6.1f  %4d of %d\n", 1 << (9 + stage), stage,
               loop == OFFSET ? "offset" : "gain", measure_name[kind],
               mean[loop][kind] / judged[loop][kind], largest[loop][kind], above[loop][kind],
               judged[loop][kind]);
    fflush(stdout);
  }
}

// -----------------------------------------------------------------------------
// Bring-up of the offset and gain phases
// -----------------------------------------------------------------------------
#define PATTERNS 5
#define RANDOM   0
#define CORNERS  1

static const char *pattern_name[PATTERNS] = {"random", "corners", "gain_extreme", "offset_extreme",
                                             "skew_extreme"};

typedef struct {
  double offset[INTERLEAVES];
  double gain[INTERLEAVES];
  double skew[INTERLEAVES];
} errors_t;

static double uniform(double limit) { return limit * (2.0 * rand() / RAND_MAX - 1.0); }

static double corner(double limit) { return rand() & 1 ? limit : -limit; }

// Within +-6 LSB, +-6 % and +-2 ps. Every pattern but random puts each error
// at an end of its range, and the named ones as the testbench's patterns do.
static void draw_errors(int pattern, unsigned seed, errors_t *errors) {
  int low, other;
  srand(seed * 7919u + 17u);
  low = rand() % INTERLEAVES;
  other = 1 + rand() % (INTERLEAVES - 1);
  for (int k = 0; k < INTERLEAVES; k++) {
    errors->offset[k] = pattern == RANDOM ? uniform(6.0) : corner(6.0);
    errors->gain[k] = pattern == RANDOM ? uniform(0.06) : corner(0.06);
    errors->skew[k] = pattern == RANDOM ? uniform(2.0) : corner(2.0);
    if (pattern == 2) errors->gain[k] = k == low ? -0.06 : 0.06;
    if (pattern == 3) errors->offset[k] = k == low ? -6.0 : 6.0;
  }
  if (pattern == 4) {
    errors->skew[0] = 2.0;
    errors->skew[other] = -2.0;
  }
}

static double rms_error(const loops_t *loops, int loop, const double *truth) {
  double mean = 0.0, sum = 0.0;
  double value[INTERLEAVES];
  for (int k = 0; k < INTERLEAVES; k++) {
    double acc = (double)loops->acc[loop][k] / 4096.0;
    value[k] = loop == OFFSET ? truth[k] + 0.25 * acc : (1.0 + truth[k]) * (1.0 + 0.005 * acc) - 1.0;
    mean += value[k] / INTERLEAVES;
  }
  for (int k = 0; k < INTERLEAVES; k++) {
    double d = loop == OFFSET ? value[k] : value[k] - mean;
    sum += d * d;
  }
  return sqrt(sum / INTERLEAVES);
}

typedef struct {
  long   cycles[LOOPS];
  int    windows[LOOPS];
  int    timed_out[LOOPS];
  double rms[LOOPS];
} og_result_t;

// Offset phase, then the gain phase, each ending on its measure or after
// its timeout, then both loops to 65,536 cycles from the offset enable.
// The common phase is a delay of every sub-ADC, as in the testbench.
static void og_bringup(const errors_t *errors, double ppm, double phase_ui, unsigned seed,
                       int kind, const long *timeout, int residual, og_result_t *result) {
  loops_t loops;
  history_t history[LOOPS];
  long cycles = 0;

  memset(&loops, 0, sizeof loops);
  memset(history, 0, sizeof history);
  memset(result, 0, sizeof *result);
  gbk_chan_init(SYMBOLS, pulse_file, seed);
  gbk_chan_config(GBK_CHAN_DEFAULT_AMPLITUDE, GBK_CHAN_DEFAULT_NOISE, GBK_CHAN_DEFAULT_JITTER, ppm,
                  GBK_CHAN_DATA_PRBS31Q, 0);
  for (int k = 0; k < INTERLEAVES; k++)
    gbk_chan_set_error(k, errors->offset[k], errors->gain[k],
                       errors->skew[k] + phase_ui * GBK_CHAN_UI_PS);

  for (int phase = 0; phase < LOOPS; phase++) {
    long start = cycles;
    int settled = 0, below_before = 0;
    loops.enabled[phase] = 1;
    while (!settled && cycles - start < timeout[phase]) {
      window_t win;
      double m;
      run_window(&loops, -1, &win);
      cycles += (1L << win.length) + WINDOW_GAP;
      result->windows[phase]++;
      m = measure(&win, phase, &history[phase], kind);
      settled = m <= reset_bound[phase] && (kind != SINGLE || below_before);
      below_before = m <= reset_bound[phase];
      remember(&win, phase, &history[phase]);
    }
    result->timed_out[phase] = !settled;
    result->cycles[phase] = cycles - start;
  }
  if (!residual) return;
  while (cycles < TARGET) {
    window_t win;
    run_window(&loops, -1, &win);
    cycles += (1L << win.length) + WINDOW_GAP;
  }
  result->rms[OFFSET] = rms_error(&loops, OFFSET, errors->offset);
  result->rms[GAIN] = rms_error(&loops, GAIN, errors->gain);
}

static const long release_timeout[LOOPS] = {4552, 8876};

static void bringup_table(int seeds) {
  printf("\nOffset and gain phases from reset with the release 1.0 timeouts, %d seeds per\n",
         seeds);
  printf("pattern, 0 ppm, no skew. Longest phases in cycles, worst residuals at 65,536\n");
  printf("cycles from the offset enable.\n\n");
  printf("pattern         measure  offset  timed out  gain  timed out  offset rms LSB  gain rms %%\n");
  for (int pattern = 0; pattern < 4; pattern += pattern == 0 ? 2 : 1) {
    for (int kind = SINGLE; kind < MEASURES; kind += BLOCK) {
      long longest[LOOPS] = {0};
      int timed_out[LOOPS] = {0};
      double worst[LOOPS] = {0};
      for (int seed = 1; seed <= seeds; seed++) {
        errors_t errors;
        og_result_t result;
        draw_errors(pattern, (unsigned)seed, &errors);
        memset(errors.skew, 0, sizeof errors.skew);
        og_bringup(&errors, 0.0, 0.0, (unsigned)(100 + seed), kind, release_timeout, 1, &result);
        for (int loop = 0; loop < LOOPS; loop++) {
          timed_out[loop] += result.timed_out[loop];
          if (result.cycles[loop] > longest[loop]) longest[loop] = result.cycles[loop];
          if (result.rms[loop] > worst[loop]) worst[loop] = result.rms[loop];
        }
      }
      printf("%-14s  %-7s  %6ld  %6d/%-2d  %4ld  %6d/%-2d  %14.3f  %10.3f\n", pattern_name[pattern],
             measure_name[kind], longest[OFFSET], timed_out[OFFSET], seeds, longest[GAIN],
             timed_out[GAIN], seeds, worst[OFFSET], 100.0 * worst[GAIN]);
      fflush(stdout);
    }
  }
}

// The error patterns at the ends of the ranges, eight common phases and five
// frequency offsets, with the block measure and no timeout
static void og_sweep_table(void) {
  static const double ppm[5] = {0.0, 150.0, -150.0, 300.0, -300.0};
  static const long none[LOOPS] = {1L << 20, 1L << 20};
  printf("\nSweep of the offset and gain phases with the block measure and no timeout:\n");
  printf("patterns at the ends of the ranges, 8 common phases from -0.35 to +0.35 UI,\n");
  printf("one channel seed per phase. Longest phase in cycles and in windows.\n\n");
  printf("pattern         ppm   offset  windows  gain  windows\n");
  for (int pattern = 1; pattern < PATTERNS; pattern++) {
    for (int p = 0; p < 5; p++) {
      long longest[LOOPS] = {0};
      int most[LOOPS] = {0};
      for (int phase = 0; phase < 8; phase++) {
        errors_t errors;
        og_result_t result;
        draw_errors(pattern, (unsigned)(1000 + 10 * pattern + phase), &errors);
        og_bringup(&errors, ppm[p], -0.35 + 0.1 * phase, (unsigned)(300 + phase), BLOCK, none, 0,
                   &result);
        for (int loop = 0; loop < LOOPS; loop++) {
          if (result.cycles[loop] > longest[loop]) longest[loop] = result.cycles[loop];
          if (result.windows[loop] > most[loop]) most[loop] = result.windows[loop];
        }
      }
      printf("%-14s  %+4.0f  %6ld  %7d  %4ld  %7d\n", pattern_name[pattern], ppm[p],
             longest[OFFSET], most[OFFSET], longest[GAIN], most[GAIN]);
      fflush(stdout);
    }
  }
}

// -----------------------------------------------------------------------------
// Skew loop
// -----------------------------------------------------------------------------
// The decision-directed estimator of the datasheet, section 10, on
// floating-point sums, with an ideal CDR that cancels the frequency ramp at
// the middle of each word, as in make skew-floor. The equalizer is the reset
// set, which a bring-up has in force in its skew phase, sampled at the phase
// that the MMSE search chooses.
#define LOG2_S       7
#define FREQ_FRAC    17
#define DRIFT_GAIN   13
#define EST_LIMIT    8191
#define CODE_MIN     (-32)
#define CODE_MAX     31
#define SKEW_BOUND   48
#define FAST_UPDATES 4

typedef struct {
  gbk_float_eq_t eq;
  int            pi_offset;
  double         ppm;
  double         word_step;
  long           cycle;
  double         x[3][SYMBOLS];
  int            last_decision;
  long           acc[INTERLEAVES];
  int            updates;
} skew_t;

static double amplitude_of(int decision) { return 2.0 * decision - 3.0; }

static int slice(const gbk_float_eq_t *eq, double v) {
  return (v >= eq->thresh[0]) + (v >= eq->thresh[1]) + (v >= eq->thresh[2]);
}

static void skew_start(skew_t *skew, unsigned seed, double ppm, const double *error) {
  memset(skew->x, 0, sizeof skew->x);
  memset(skew->acc, 0, sizeof skew->acc);
  skew->ppm = ppm;
  skew->word_step = 128.0 * ppm * 1e-6 * SYMBOLS;
  skew->cycle = 0;
  skew->last_decision = 0;
  skew->updates = 0;
  gbk_chan_init(SYMBOLS, pulse_file, seed);
  gbk_chan_config(GBK_CHAN_DEFAULT_AMPLITUDE, GBK_CHAN_DEFAULT_NOISE, GBK_CHAN_DEFAULT_JITTER, ppm,
                  GBK_CHAN_DATA_RANDOM, 0);
  for (int k = 0; k < INTERLEAVES; k++) gbk_chan_set_error(k, 0.0, 0.0, error[k]);
}

// One word through the channel, FFE and DFE, with the terms of the window
static void skew_word(skew_t *skew, double *own, int count) {
  const gbk_float_eq_t *eq = &skew->eq;
  double centre = (skew->cycle + GBK_CHAN_PI_LATENCY) * skew->word_step + skew->word_step / 2.0;
  int pi_code = (int)(skew->pi_offset - lround(centre)) & (GBK_CHAN_PI_STEPS - 1);
  double y[SYMBOLS];
  int decision[SYMBOLS + 1];

  for (int k = 0; k < INTERLEAVES; k++)
    gbk_chan_set_trim(k, 0, 0, (int)(skew->acc[k] >> 8));
  gbk_chan_cycle(pi_code);
  skew->cycle++;
  memmove(skew->x[0], skew->x[1], 2 * sizeof skew->x[0]);
  for (int i = 0; i < SYMBOLS; i++) skew->x[2][i] = 4.0 * gbk_chan_code(i) - 126.0;

  for (int i = 0; i < SYMBOLS; i++) {
    double acc = 0.0;
    for (int tap = 0; tap < GBK_FLOAT_TAPS; tap++) {
      int m = i + eq->cursor - tap;
      acc += eq->tap[tap] * (m < 0 ? skew->x[0][m + SYMBOLS]
                             : m >= SYMBOLS ? skew->x[2][m - SYMBOLS] : skew->x[1][m]);
    }
    y[i] = acc;
  }
  decision[0] = skew->last_decision;
  for (int i = 0; i < SYMBOLS; i++)
    decision[i + 1] = slice(eq, y[i] - eq->dfe * amplitude_of(decision[i]));
  skew->last_decision = decision[SYMBOLS];
  if (!count) return;

  for (int i = 0; i + 1 < SYMBOLS; i++) {
    double error = y[i] - eq->level[decision[i + 1]] - eq->dfe * amplitude_of(decision[i]);
    double term = error * (decision[i + 2] - decision[i]);
    own[i % INTERLEAVES] += i == INTERLEAVES - 1 ? 2.0 * term : term;
  }
}

// One window of 2^length words and its update. The estimates go to est.
static void skew_window(skew_t *skew, int length, int fixed_shift, long *est) {
  double own[INTERLEAVES] = {0};
  double freq = -skew->word_step * (1 << FREQ_FRAC);
  int shift = fixed_shift >= 0 ? fixed_shift : skew->updates < FAST_UPDATES ? 1 : 2;

  for (int gap = 0; gap < WINDOW_GAP; gap++) skew_word(skew, own, 0);
  for (long word = 0; word < (1L << length); word++) skew_word(skew, own, 1);

  for (int k = 0; k < INTERLEAVES; k++) {
    double drift = DRIFT_GAIN * k * freq / ldexp(1.0, LOG2_S + FREQ_FRAC + 4);
    double v = (own[k] - own[0]) / ldexp(1.0, length + 1) + drift;
    long step, low = (long)CODE_MIN * 256, high = (long)CODE_MAX * 256 + 255;
    est[k] = (long)floor(v * 16.0);
    if (est[k] > EST_LIMIT) est[k] = EST_LIMIT;
    if (est[k] < -EST_LIMIT) est[k] = -EST_LIMIT;
    step = (est[k] * 16) >> shift;
    skew->acc[k] -= step;
    if (skew->acc[k] < low) skew->acc[k] = low;
    if (skew->acc[k] > high) skew->acc[k] = high;
  }
  skew->updates++;
}

static double skew_measure(const long *est, history_t *history, int kind) {
  double largest = 0.0;
  for (int k = 0; k < INTERLEAVES; k++) {
    double m;
    if (kind == SINGLE) m = fabs((double)est[k]);
    else if (kind == PAIR) m = history->judged < 2 ? 1e9 : fabs((double)(est[k] + history->last[k])) / 2.0;
    else if (history->judged == 0 || history->judged % 4 != 0) m = 1e9;
    else m = fabs((double)(history->block[k] + est[k])) / 4.0;
    if (m > largest) largest = m;
  }
  return largest;
}

static void skew_remember(const long *est, history_t *history) {
  for (int k = 0; k < INTERLEAVES; k++) {
    history->last[k] = est[k];
    if (history->judged % 4 == 1) history->block[k] = 0;
    if (history->judged > 0) history->block[k] += est[k];
  }
  history->judged++;
}

static int skew_setup(skew_t *skew) {
  gbk_meas_link_t link;
  gbk_meas_search_t search = {GBK_MEAS_ANY, -1, 0.0};
  gbk_meas_defaults(&link, 0.0);
  link.pulse = pulse_file;
  gbk_float_eq_default(&skew->eq);
  gbk_chan_init(SYMBOLS, pulse_file, 1);
  if (gbk_meas_choose(&link, &search, &skew->pi_offset, &skew->eq) <= 0.0) {
    fprintf(stderr, "gbk_settle_noise: no MMSE equalizer\n");
    return 0;
  }
  gbk_float_eq_default(&skew->eq);
  return 1;
}

static void skew_noise_table(skew_t *skew, int seeds) {
  double none[INTERLEAVES] = {0};
  printf("\nSkew loop at a fixed window and SKEW_SHIFT 2, no skew, 0 ppm, %d updates after %d\n",
         WINDOWS, WARMUP);
  printf("on %d seeds. Largest measure over the interleaves, in 1/16 of a delay code.\n\n", seeds);
  printf("window  measure    mean     max  above bound\n");
  for (int length = 10; length <= 12; length++) {
    double mean[MEASURES] = {0}, largest[MEASURES] = {0};
    int above[MEASURES] = {0}, judged[MEASURES] = {0};
    for (int seed = 1; seed <= seeds; seed++) {
      history_t history;
      memset(&history, 0, sizeof history);
      skew_start(skew, (unsigned)seed, 0.0, none);
      for (int w = 0; w < WARMUP + WINDOWS; w++) {
        long est[INTERLEAVES];
        skew_window(skew, length, 2, est);
        for (int kind = 0; kind < MEASURES; kind++) {
          double m = skew_measure(est, &history, kind);
          if (w < WARMUP || m >= 1e9) continue;
          mean[kind] += m;
          judged[kind]++;
          if (m > largest[kind]) largest[kind] = m;
          above[kind] += m > SKEW_BOUND;
        }
        skew_remember(est, &history);
      }
    }
    for (int kind = 0; kind < MEASURES; kind++)
      printf("%6d  %-7s  %6.1f  %6.1f  %4d of %d\n", 1 << length, measure_name[kind],
             mean[kind] / judged[kind], largest[kind], above[kind], judged[kind]);
    fflush(stdout);
  }
}

// -----------------------------------------------------------------------------
// Long tracking runs
// -----------------------------------------------------------------------------
// Both loops in their tracking stage for 2,000 windows from the random
// pattern without skew, with the rms gain and offset residuals after every
// window. Built with -DSYMBOLS=16 this is the 16-symbol case.
#define LONG_WINDOWS 2000
#define LONG_SETTLE  100

static void long_table(int seeds) {
  printf("\nTracking at %d symbols, %d windows after %d on %d seeds, random pattern, no skew\n\n",
         SYMBOLS, LONG_WINDOWS, LONG_SETTLE, seeds);
  printf("WIN_LOG2  gain rms %%: mean  first quarter  last quarter  max  above 0.5 %%"
         "  offset rms LSB: mean  max\n");
  for (win_log2 = 10; win_log2 <= 12; win_log2 += 2) {
    double mean = 0.0, first = 0.0, last = 0.0, largest = 0.0, offset_mean = 0.0, offset_max = 0.0;
    long above = 0, count = 0;
    for (int seed = 1; seed <= seeds; seed++) {
      errors_t errors;
      loops_t loops;
      memset(&loops, 0, sizeof loops);
      draw_errors(RANDOM, (unsigned)(3000 + seed), &errors);
      gbk_chan_init(SYMBOLS, pulse_file, (unsigned)(400 + seed));
      gbk_chan_config(GBK_CHAN_DEFAULT_AMPLITUDE, GBK_CHAN_DEFAULT_NOISE, GBK_CHAN_DEFAULT_JITTER,
                      0.0, GBK_CHAN_DATA_PRBS31Q, 0);
      for (int k = 0; k < INTERLEAVES; k++)
        gbk_chan_set_error(k, errors.offset[k], errors.gain[k], 0.0);
      loops.enabled[OFFSET] = loops.enabled[GAIN] = 1;
      for (int w = 0; w < LONG_SETTLE + LONG_WINDOWS; w++) {
        window_t win;
        double gain, offset;
        run_window(&loops, -1, &win);
        if (w < LONG_SETTLE) continue;
        gain = 100.0 * rms_error(&loops, GAIN, errors.gain);
        offset = rms_error(&loops, OFFSET, errors.offset);
        mean += gain;
        count++;
        if (w - LONG_SETTLE < LONG_WINDOWS / 4) first += gain;
        if (w - LONG_SETTLE >= LONG_WINDOWS - LONG_WINDOWS / 4) last += gain;
        if (gain > largest) largest = gain;
        above += gain > 0.5;
        offset_mean += offset;
        if (offset > offset_max) offset_max = offset;
      }
    }
    printf("%8d  %20.3f  %13.3f  %12.3f  %4.3f  %6ld of %ld  %20.3f  %4.3f\n", win_log2,
           mean / count, first / (count / 4), last / (count / 4), largest, above, count,
           offset_mean / count, offset_max);
    fflush(stdout);
  }
  win_log2 = 12;
}

int main(int argc, char **argv) {
  if (argc > 1) pulse_file = argv[1];
  skew_t skew;
  int seeds = argc > 2 ? atoi(argv[2]) : 8;
  int skew_only = argc > 3 && !strcmp(argv[3], "skew");
  if (seeds < 1) seeds = 1;
  if (argc > 3 && !strcmp(argv[3], "long")) {
    long_table(seeds);
    return 0;
  }
  if (!skew_only) {
    noise_table(seeds);
    bringup_table((seeds + 1) / 2);
    og_sweep_table();
  }
  if (!skew_setup(&skew)) return 1;
  skew_noise_table(&skew, (seeds + 1) / 2);
  return 0;
}
