// =============================================================================
// gbk_mlse_ber.c : MLSE error rates of the model against floating point
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"
#include "gbk_float_mlse.h"
#include "gbk_ref.h"
#include "gbk_ref_mlse.h"

#define SYMBOLS      128
#define WARMUP       1024
#define LEVEL_COUNT  4

typedef struct {
  gbk_meas_link_t link;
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
  gbk_meas_defaults(&opt->link, 1e7);
  opt->alpha = -1.0;
  opt->ratio_limit = 2.0;
  opt->min_errors = 100;
  opt->window_limit = 1e-4;

  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    if (gbk_meas_option(&opt->link, arg[1], argv[i + 1])) {
      i++;
      continue;
    }
    switch (arg[1]) {
      case 'A': opt->alpha = atof(argv[++i]); break;
      case 'r': opt->ratio_limit = atof(argv[++i]); break;
      case 'e': opt->min_errors = atol(argv[++i]); break;
      case 'd': opt->window_limit = atof(argv[++i]); break;
      default: usage();
    }
  }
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
  gbk_meas_search_t search = {GBK_MEAS_ANY, -1, 63.5};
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
  long differ = 0, compared = 0, differ_path = 0, ties = 0;
  long differ_at[GBK_MLSE_BLOCK] = {0};
  int fail = 0;

  parse(argc, argv, &opt);
  gbk_chan_init(SYMBOLS, opt.link.pulse, opt.link.seed);
  gbk_chan_config(opt.link.amplitude, opt.link.noise, opt.link.jitter, 0.0, GBK_CHAN_DATA_PRBS31Q, 0);

  // Equalizer, references and their codes
  if (opt.alpha >= 0.0) {
    gbk_float_eq_default(&eq);
    for (k = 0; k < LEVEL_COUNT; k++) {
      eq.level[k] = 4.0 * opt.link.amplitude * (2 * k - 3) / 3.0;
      if (k) eq.thresh[k - 1] = 0.5 * (eq.level[k - 1] + eq.level[k]);
    }
    eq.dfe = opt.alpha * eq.level[3] / 3.0;
    offset = 0;
  } else if (gbk_meas_choose(&opt.link, &search, &offset, &eq) <= 0.0) {
    fprintf(stderr, "gbk_mlse_ber: no MMSE solution fits the coefficient format\n");
    return 1;
  }
  pi_code = offset & 127;
  for (k = 0; k < GBK_FLOAT_TAPS; k++) taps[k] = gbk_meas_tap_code(eq.tap[k]);
  for (k = 0; k < LEVEL_COUNT; k++) levels[k] = gbk_meas_code8(eq.level[k]);
  dfe_code = gbk_meas_code8(eq.dfe);

  // The DFE feedback b (2j - 3) equals alpha L(j) for evenly spaced levels
  // with L(j) = (L3 / 3) (2j - 3), so the MLSE takes alpha = b / (L3 / 3)
  alpha_float = eq.dfe / (eq.level[3] / 3.0);
  alpha_code = gbk_meas_tap_code(alpha_float);
  gbk_mlse_refs(levels, alpha_code, ref);
  gbk_ref_dfe_thresholds(levels, prog, dfe_code, 0, thresh);

  words = (long)ceil((opt.link.symbols + 2.0 * WARMUP) / SYMBOLS) + 2;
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
        if (s >= WARMUP && s < WARMUP + (long)opt.link.symbols) score(&s_dfe_fixed, dec[i], tx[s]);
      }
    }
  }

  for (n = WARMUP; n < WARMUP + (long)opt.link.symbols; n++) {
    int full = gbk_mlse_full_dec((int)n);
    score(&s_dfe_float, dfe_float[n], tx[n]);
    score(&s_mlse_float, gbk_float_mlse_dec(&fmlse, n), tx[n]);
    score(&s_full_fixed, full, tx[n]);
    score(&s_mlse_fixed, dec_window[n], tx[n]);
    compared++;
    differ += dec_window[n] != full;
    differ_path += dec_window[n] != gbk_mlse_full_path((int)n);
    ties += gbk_mlse_full_tied((int)n);
    if (dec_window[n] != full) differ_at[n % GBK_MLSE_BLOCK]++;
  }

  printf("pulse                              %s\n", opt.link.pulse);
  printf("amplitude, noise, jitter           %.2f LSB, %.3f LSB rms, %.4f UI rms\n",
         opt.link.amplitude, opt.link.noise, opt.link.jitter);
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
  printf("differing symbols by block position ");
  for (k = 0; k < GBK_MLSE_BLOCK; k++) printf(" %ld", differ_at[k]);
  printf("\nfull length: tied symbols           %ld (%.3e)\n", ties,
         compared ? ties / (double)compared : 0.0);
  printf("windowed against traceback path    %ld of %ld differ (%.3e)\n", differ_path, compared,
         compared ? differ_path / (double)compared : 0.0);
  if (s_mlse_float.bit_errors > 0)
    printf("fixed windowed BER / float MLSE BER %.3f, limit %.2f\n",
           ber(&s_mlse_fixed) / ber(&s_mlse_float), opt.ratio_limit);

  if (compared < (long)opt.link.symbols) {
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
  if (gbk_mlse_full_off_best() != 0) {
    printf("FAIL: the traceback path misses the least metric at %d symbols\n",
           gbk_mlse_full_off_best());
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
