// =============================================================================
// gbk_mlse_ber.c : MLSE error rates of the model against floating point
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_float_mlse.h"
#include "gbk_ref.h"
#include "gbk_ref_mlse.h"

#define SYMBOLS      128
#define WARMUP       1024
#define CHANNEL_MAX  4096
#define COEF_ONE     64
#define LEVEL_COUNT  4

typedef struct {
  const char *pulse;
  double      symbols;
  unsigned    seed;
  double      amplitude;
  double      noise;
  double      jitter;
  double      alpha;
  double      ratio_limit;
  long        min_errors;
  double      window_limit;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_mlse_ber [-f PULSE] [-n SYMBOLS] [-s SEED] [-a AMPLITUDE_LSB]\n"
          "                    [-w NOISE_LSB] [-j JITTER_UI] [-A ALPHA]\n"
          "                    [-r RATIO_LIMIT] [-e MIN_ERRORS] [-d WINDOW_LIMIT]\n"
          "  Without -A the FFE and DFE taps are the MMSE solution for the pulse,\n"
          "  and the MLSE takes alpha from the DFE tap. With -A the pulse must be\n"
          "  1 + alpha D itself, and the FFE is a unit main tap at PI code 0.\n"
          "  Exits 1 when a limit is missed, or when the float MLSE makes fewer\n"
          "  than MIN_ERRORS symbol errors, so that the bound is not measured.\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  int i;
  opt->pulse = "dv/tests/cases/pulse_20db.txt";
  opt->symbols = 1e7;
  opt->seed = 1;
  opt->amplitude = GBK_CHAN_DEFAULT_AMPLITUDE;
  opt->noise = GBK_CHAN_DEFAULT_NOISE;
  opt->jitter = GBK_CHAN_DEFAULT_JITTER;
  opt->alpha = -1.0;
  opt->ratio_limit = 2.0;
  opt->min_errors = 100;
  opt->window_limit = 1e-4;

  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    switch (arg[1]) {
      case 'f': opt->pulse = argv[++i]; break;
      case 'n': opt->symbols = atof(argv[++i]); break;
      case 's': opt->seed = (unsigned)strtoul(argv[++i], NULL, 0); break;
      case 'a': opt->amplitude = atof(argv[++i]); break;
      case 'w': opt->noise = atof(argv[++i]); break;
      case 'j': opt->jitter = atof(argv[++i]); break;
      case 'A': opt->alpha = atof(argv[++i]); break;
      case 'r': opt->ratio_limit = atof(argv[++i]); break;
      case 'e': opt->min_errors = atol(argv[++i]); break;
      case 'd': opt->window_limit = atof(argv[++i]); break;
      default: usage();
    }
  }
}

static int sat8(long v) { return v < -128 ? -128 : v > 127 ? 127 : (int)v; }

// -----------------------------------------------------------------------------
// Equalizer choice, least predicted MSE over PI code and cursor
// -----------------------------------------------------------------------------
static double choose(const options_t *opt, int *offset_out, gbk_float_eq_t *eq_out) {
  static double cursor_value[CHANNEL_MAX], slope[CHANNEL_MAX];
  int pre = (int)floor(gbk_chan_pulse_pre());
  int post = (int)floor(gbk_chan_pulse_post());
  double best = -1.0;
  int offset, cursor, l;

  if (pre + post + 1 > CHANNEL_MAX) {
    fprintf(stderr, "gbk_mlse_ber: pulse too long\n");
    exit(1);
  }
  for (offset = -64; offset < 64; offset++) {
    gbk_float_channel_t view;
    for (l = -pre; l <= post; l++) {
      double tau = l + offset / 128.0;
      cursor_value[l + pre] = gbk_chan_pulse(tau);
      slope[l + pre] = (gbk_chan_pulse(tau + 1.0 / 64) - gbk_chan_pulse(tau - 1.0 / 64)) * 32.0;
    }
    view.cursor = cursor_value;
    view.slope = slope;
    view.length = pre + post + 1;
    view.main = pre;
    view.gain = 4.0 * opt->amplitude;
    view.noise_var = 16.0 * (opt->noise * opt->noise + 1.0 / 12.0);
    view.jitter_ui = opt->jitter;
    for (cursor = 0; cursor < GBK_FLOAT_TAPS; cursor++) {
      gbk_float_eq_t eq;
      double mse = gbk_float_mmse(&view, cursor, &eq);
      int k, fits = fabs(eq.dfe) < 63.5;
      for (k = 0; k < GBK_FLOAT_TAPS; k++)
        if (lround(eq.tap[k] * COEF_ONE) < -128 || lround(eq.tap[k] * COEF_ONE) > 127) fits = 0;
      if (mse <= 0.0 || !fits) continue;
      if (best < 0.0 || mse < best) {
        best = mse;
        *offset_out = offset;
        *eq_out = eq;
      }
    }
  }
  return best;
}

// -----------------------------------------------------------------------------
// Scoring
// -----------------------------------------------------------------------------
static const int gray_bits[LEVEL_COUNT] = {0, 1, 3, 2};

typedef struct {
  const char *name;
  long        symbols;
  long        symbol_errors;
  long        bit_errors;
} score_t;

static void score(score_t *sc, int dec, int level) {
  int diff = gray_bits[dec & 3] ^ gray_bits[level & 3];
  sc->symbols++;
  sc->symbol_errors += dec != level;
  sc->bit_errors += (diff & 1) + (diff >> 1);
}

static double ber(const score_t *sc) {
  return sc->symbols ? sc->bit_errors / (2.0 * sc->symbols) : 0.0;
}

static void report(const score_t *sc) {
  printf("%-34s SER %.3e (%ld)   BER %.3e (%ld)\n", sc->name,
         sc->symbols ? sc->symbol_errors / (double)sc->symbols : 0.0, sc->symbol_errors,
         ber(sc), sc->bit_errors);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  options_t opt;
  gbk_float_eq_t eq;
  gbk_float_rx_t rx;
  gbk_float_mlse_t fmlse;
  int taps[GBK_FLOAT_TAPS], levels[LEVEL_COUNT], ref[GBK_MLSE_REFS];
  int thresh[3 * LEVEL_COUNT], prog[3] = {0, 0, 0};
  int offset = 0, pi_code, alpha_code, dfe_code, k;
  long words, total, n, w, clipped = 0;
  double alpha_float;
  signed char *yq, *tx, *dfe_float;
  float *yf;
  unsigned char *dec_window;
  score_t s_dfe_float = {"float FFE + DFE", 0, 0, 0};
  score_t s_mlse_float = {"float FFE + MLSE (full length)", 0, 0, 0};
  score_t s_dfe_fixed = {"fixed point FFE + DFE", 0, 0, 0};
  score_t s_full_fixed = {"fixed point full-length Viterbi", 0, 0, 0};
  score_t s_mlse_fixed = {"fixed point windowed MLSE", 0, 0, 0};
  long differ = 0, compared = 0;
  int fail = 0;

  parse(argc, argv, &opt);
  gbk_chan_init(SYMBOLS, opt.pulse, opt.seed);
  gbk_chan_config(opt.amplitude, opt.noise, opt.jitter, 0.0, GBK_CHAN_DATA_PRBS31Q, 0);

  // Equalizer, references and their codes
  if (opt.alpha >= 0.0) {
    gbk_float_eq_default(&eq);
    for (k = 0; k < LEVEL_COUNT; k++) {
      eq.level[k] = 4.0 * opt.amplitude * (2 * k - 3) / 3.0;
      if (k) eq.thresh[k - 1] = 0.5 * (eq.level[k - 1] + eq.level[k]);
    }
    eq.dfe = opt.alpha * eq.level[3] / 3.0;
    offset = 0;
  } else if (choose(&opt, &offset, &eq) <= 0.0) {
    fprintf(stderr, "gbk_mlse_ber: no MMSE solution fits the coefficient format\n");
    return 1;
  }
  pi_code = offset & 127;
  for (k = 0; k < GBK_FLOAT_TAPS; k++) taps[k] = sat8(lround(eq.tap[k] * COEF_ONE));
  for (k = 0; k < LEVEL_COUNT; k++) levels[k] = sat8(lround(eq.level[k]));
  dfe_code = sat8(lround(eq.dfe));

  // The DFE feedback b (2j - 3) equals alpha L(j) for evenly spaced levels
  // with L(j) = (L3 / 3) (2j - 3), so the MLSE takes alpha = b / (L3 / 3)
  alpha_float = eq.dfe / (eq.level[3] / 3.0);
  alpha_code = sat8(lround(alpha_float * COEF_ONE));
  gbk_mlse_refs(levels, alpha_code, ref);
  gbk_ref_dfe_thresholds(levels, prog, dfe_code, 0, thresh);

  words = (long)ceil((opt.symbols + 2.0 * WARMUP) / SYMBOLS) + 2;
  total = words * SYMBOLS;
  yq = malloc((size_t)total);
  tx = malloc((size_t)total);
  dfe_float = malloc((size_t)total);
  yf = malloc((size_t)total * sizeof(float));
  dec_window = malloc((size_t)total);
  if (!yq || !tx || !yf || !dfe_float || !dec_window) return 1;
  memset(dfe_float, 0, (size_t)total);
  memset(yf, 0, (size_t)total * sizeof(float));

  // Channel, float FFE, and the model's FFE on each word once its next is in
  {
    static int z[3][SYMBOLS];
    gbk_float_reset(&rx, &eq, 0);
    gbk_float_mlse_start(&fmlse, eq.level, alpha_float);
    for (w = 0; w <= words; w++) {
      int i;
      memmove(z[0], z[1], 2 * sizeof z[0]);
      if (w < words) {
        gbk_chan_cycle(pi_code);
        for (i = 0; i < SYMBOLS; i++) {
          int code = gbk_chan_code(i);
          long s = w * SYMBOLS + i;
          z[2][i] = gbk_ref_correct(gbk_ref_align(code), 0, 0);
          tx[s] = (signed char)gbk_chan_tx_level(i);
          clipped += code == 0 || code == 63;
          if (gbk_float_push(&rx, 4.0 * code - 126.0)) {
            long d = s - eq.cursor;
            yf[d] = (float)rx.y;
            dfe_float[d] = (signed char)rx.decision;
          }
        }
      } else {
        memset(z[2], 0, sizeof z[2]);
      }
      if (w >= 1) {
        int y[SYMBOLS];
        gbk_ref_ffe(SYMBOLS, w >= 2 ? z[0] : NULL, z[1], w < words ? z[2] : NULL, taps,
                    eq.cursor, y);
        for (i = 0; i < SYMBOLS; i++) yq[(w - 1) * SYMBOLS + i] = (signed char)y[i];
      }
    }
  }

  // Float MLSE and the fixed-point full-length Viterbi over the whole run
  for (n = 0; n < total; n++) gbk_float_mlse_push(&fmlse, yf[n]);
  gbk_float_mlse_finish(&fmlse);
  gbk_mlse_full_start(levels[0], levels[1], levels[2], levels[3], alpha_code);
  for (n = 0; n < total; n++) gbk_mlse_full_push(yq[n]);
  gbk_mlse_full_finish();

  // Windowed MLSE word by word, neighbours always present
  for (w = 0; w < words; w++) {
    int prev[SYMBOLS], cur[SYMBOLS], next[SYMBOLS], dec[SYMBOLS], i;
    for (i = 0; i < SYMBOLS; i++) {
      cur[i] = yq[w * SYMBOLS + i];
      prev[i] = w > 0 ? yq[(w - 1) * SYMBOLS + i] : 0;
      next[i] = w + 1 < words ? yq[(w + 1) * SYMBOLS + i] : 0;
    }
    gbk_mlse_word(SYMBOLS, w > 0 ? prev + SYMBOLS - GBK_MLSE_WARMUP : NULL, cur,
                  w + 1 < words ? next : NULL, ref, dec);
    for (i = 0; i < SYMBOLS; i++) dec_window[w * SYMBOLS + i] = (unsigned char)dec[i];
  }

  // Fixed-point DFE, scored over the same span
  {
    int carry = 0;
    for (w = 0; w < words; w++) {
      int y[SYMBOLS], dec[SYMBOLS], i;
      for (i = 0; i < SYMBOLS; i++) y[i] = yq[w * SYMBOLS + i];
      carry = gbk_ref_dfe(SYMBOLS, y, thresh, carry, dec);
      for (i = 0; i < SYMBOLS; i++) {
        long s = w * SYMBOLS + i;
        if (s >= WARMUP && s < WARMUP + (long)opt.symbols) score(&s_dfe_fixed, dec[i], tx[s]);
      }
    }
  }

  for (n = WARMUP; n < WARMUP + (long)opt.symbols; n++) {
    int full = gbk_mlse_full_dec((int)n);
    score(&s_dfe_float, dfe_float[n], tx[n]);
    score(&s_mlse_float, gbk_float_mlse_dec(&fmlse, n), tx[n]);
    score(&s_full_fixed, full, tx[n]);
    score(&s_mlse_fixed, dec_window[n], tx[n]);
    compared++;
    differ += dec_window[n] != full;
  }

  printf("pulse                              %s\n", opt.pulse);
  printf("amplitude, noise, jitter           %.2f LSB, %.3f LSB rms, %.4f UI rms\n",
         opt.amplitude, opt.noise, opt.jitter);
  printf("PI code, FFE cursor                %d, %d\n", pi_code, eq.cursor);
  printf("FFE taps                          ");
  for (k = 0; k < GBK_FLOAT_TAPS; k++) printf(" %d", taps[k]);
  printf("\nlevels, DFE tap, alpha             %d %d %d %d, %d, %d (float %.4f)\n", levels[0],
         levels[1], levels[2], levels[3], dfe_code, alpha_code, alpha_float);
  printf("ADC codes clipped                  %ld (%.3e)\n", clipped, clipped / (double)total);
  printf("symbols scored                     %ld\n", compared);
  report(&s_dfe_float);
  report(&s_mlse_float);
  report(&s_dfe_fixed);
  report(&s_full_fixed);
  report(&s_mlse_fixed);
  printf("windowed against full length       %ld of %ld differ (%.3e), limit %.1e\n", differ,
         compared, compared ? differ / (double)compared : 0.0, opt.window_limit);
  if (s_mlse_float.bit_errors > 0)
    printf("fixed windowed BER / float MLSE BER %.3f, limit %.2f\n",
           ber(&s_mlse_fixed) / ber(&s_mlse_float), opt.ratio_limit);

  if (compared < (long)opt.symbols) {
    printf("FAIL: fewer symbols scored than asked\n");
    fail = 1;
  }
  if (s_mlse_float.symbol_errors < opt.min_errors) {
    printf("FAIL: float MLSE made %ld symbol errors, fewer than %ld, so no bound is measured\n",
           s_mlse_float.symbol_errors, opt.min_errors);
    fail = 1;
  } else if (ber(&s_mlse_fixed) > opt.ratio_limit * ber(&s_mlse_float)) {
    printf("FAIL: fixed-point MLSE BER above %.2f times the float MLSE\n", opt.ratio_limit);
    fail = 1;
  }
  if (s_full_fixed.symbol_errors == 0) {
    printf("FAIL: the full-length Viterbi made no error, so windowing is not exercised\n");
    fail = 1;
  } else if (differ > opt.window_limit * compared) {
    printf("FAIL: windowed decisions differ from the full-length Viterbi too often\n");
    fail = 1;
  }
  printf("%s\n", fail ? "MLSE BER FAILED" : "MLSE BER PASSED");
  gbk_float_mlse_free(&fmlse);
  return fail;
}
