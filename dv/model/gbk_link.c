// =============================================================================
// gbk_link.c : link measurement of the channel into the float twin
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"
#include "gbk_ref.h"

#define SYMBOLS      128
#define WARMUP       1024
#define RING         256

typedef struct {
  gbk_meas_link_t link;
  int         pi_code;
  int         cursor;
  int         precode;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_link [-f PULSE] [-n SYMBOLS] [-s SEED] [-a AMPLITUDE_LSB]\n"
          "                [-w NOISE_LSB] [-j JITTER_UI] [-c PI_CODE] [-P CURSOR] [-q]\n"
          "  -c and -P fix the PI code and the main-cursor position, which are\n"
          "  otherwise chosen for the least predicted MSE. -q turns on the precoder.\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  int i;
  gbk_meas_defaults(&opt->link, 1e7);
  opt->pi_code = GBK_MEAS_ANY;
  opt->cursor = -1;
  opt->precode = 0;

  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (!strcmp(arg, "-q")) {
      opt->precode = 1;
      continue;
    }
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    if (gbk_meas_option(&opt->link, arg[1], argv[i + 1])) {
      i++;
      continue;
    }
    switch (arg[1]) {
      case 'c': opt->pi_code = atoi(argv[++i]); break;
      case 'P': opt->cursor = atoi(argv[++i]); break;
      default: usage();
    }
  }
}

// -----------------------------------------------------------------------------
// Coefficient formats
// -----------------------------------------------------------------------------
static void quantized_eq(const gbk_float_eq_t *eq, gbk_float_eq_t *out) {
  int k;
  *out = *eq;
  for (k = 0; k < GBK_FLOAT_TAPS; k++)
    out->tap[k] = gbk_meas_tap_code(eq->tap[k]) / (double)GBK_MEAS_COEF_ONE;
  out->dfe = gbk_meas_code8(eq->dfe);
}

// -----------------------------------------------------------------------------
// Fixed-point path
// -----------------------------------------------------------------------------
typedef struct {
  int taps[GBK_FLOAT_TAPS];
  int cursor;
  int dfe;
  int levels[GBK_FLOAT_LEVELS];
  int thresh[3 * GBK_FLOAT_LEVELS];
  int precode;
  int z[3][SYMBOLS];
  int level[2][SYMBOLS];
  int bits[2][SYMBOLS];
  int words;
  int dec_carry;
  int sym_carry;
} fixed_t;

static void fixed_reset(fixed_t *fx, const gbk_float_eq_t *eq, int precode) {
  static const int prog_unused[3] = {0, 0, 0};
  int k;
  memset(fx, 0, sizeof *fx);
  for (k = 0; k < GBK_FLOAT_TAPS; k++) fx->taps[k] = gbk_meas_tap_code(eq->tap[k]);
  for (k = 0; k < GBK_FLOAT_LEVELS; k++) fx->levels[k] = (int)lround(eq->level[k]);
  fx->cursor = eq->cursor;
  fx->dfe = gbk_meas_code8(eq->dfe);
  fx->precode = precode;
  gbk_ref_dfe_thresholds(fx->levels, prog_unused, fx->dfe, 0, fx->thresh);
}

// Takes one word and scores the word before it, once the FFE has its next
// neighbour
static void fixed_word(fixed_t *fx, const int *codes, const int *level, const int *bits,
                       int score, gbk_float_stats_t *st) {
  int y[SYMBOLS], dec[SYMBOLS], sym[SYMBOLS];
  int i, prev_dec;

  memmove(fx->z[0], fx->z[1], 2 * sizeof fx->z[0]);
  memmove(fx->level[0], fx->level[1], sizeof fx->level[0]);
  memmove(fx->bits[0], fx->bits[1], sizeof fx->bits[0]);
  for (i = 0; i < SYMBOLS; i++) {
    fx->z[2][i] = gbk_ref_correct(gbk_ref_align(codes[i]), 0, 0);
    fx->level[1][i] = level[i];
    fx->bits[1][i] = bits[i];
  }
  fx->words++;
  if (fx->words < 2) return;

  gbk_ref_ffe(SYMBOLS, fx->words > 2 ? fx->z[0] : NULL, fx->z[1], fx->z[2], fx->taps,
              fx->cursor, y);
  prev_dec = fx->dec_carry;
  fx->dec_carry = gbk_ref_dfe(SYMBOLS, y, fx->thresh, fx->dec_carry, dec);
  fx->sym_carry = gbk_ref_decode(SYMBOLS, dec, fx->precode, fx->sym_carry, sym);
  if (!score) return;

  for (i = 0; i < SYMBOLS; i++) {
    int last = i ? dec[i - 1] : prev_dec;
    double target = fx->levels[fx->level[0][i] & 3];
    double error = y[i] - fx->dfe * (2 * last - 3) - target;
    int diff = (sym[i] ^ fx->bits[0][i]) & 3;
    st->symbols++;
    st->symbol_errors += dec[i] != fx->level[0][i];
    st->bit_errors += (diff & 1) + (diff >> 1);
    st->signal += target * target;
    st->error += error * error;
  }
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------
// With no error seen, the ratio is given as the 95 % upper bound 3 / count
static void report_rx(const char *name, const gbk_float_stats_t *st) {
  double symbols = st->symbols > 0 ? (double)st->symbols : 1.0;
  double ser = st->symbol_errors / symbols;
  double ber = st->bit_errors / (2.0 * symbols);
  printf("%-28s %8.2f dB   SER %s%.2e (%ld)   BER %s%.2e (%ld)   Gauss SER %.2e\n", name,
         gbk_float_snr_db(st), st->symbol_errors ? "" : "< ",
         st->symbol_errors ? ser : 3.0 / symbols, st->symbol_errors,
         st->bit_errors ? "" : "< ", st->bit_errors ? ber : 3.0 / (2.0 * symbols),
         st->bit_errors, gbk_float_ser_gauss(gbk_float_snr_db(st)));
}

int main(int argc, char **argv) {
  options_t opt;
  gbk_meas_search_t search;
  gbk_float_eq_t eq, eq_q;
  gbk_float_rx_t rx, rx_q;
  gbk_float_stats_t st, st_q, st_fx;
  static fixed_t fixed;
  int word_code[SYMBOLS], word_level[SYMBOLS], word_bits[SYMBOLS];
  int ring_level[RING], ring_bits[RING];
  long cycles, cycle, clipped = 0, samples = 0, decided = 0;
  int offset = 0, pi_code, k;
  double mse;

  parse(argc, argv, &opt);
  gbk_chan_init(SYMBOLS, opt.link.pulse, opt.link.seed);
  gbk_chan_config(opt.link.amplitude, opt.link.noise, opt.link.jitter, 0.0, GBK_CHAN_DATA_PRBS31Q,
                  opt.precode);

  search.pi_code = opt.pi_code;
  search.cursor = opt.cursor;
  search.dfe_limit = 127.5;
  mse = gbk_meas_choose(&opt.link, &search, &offset, &eq);
  if (mse <= 0.0) {
    fprintf(stderr, "gbk_link: no MMSE solution fits the coefficient format\n");
    return 1;
  }
  pi_code = offset & 127;
  quantized_eq(&eq, &eq_q);

  // Channel into both twins
  gbk_float_reset(&rx, &eq, opt.precode);
  gbk_float_reset(&rx_q, &eq_q, opt.precode);
  memset(&st, 0, sizeof st);
  memset(&st_q, 0, sizeof st_q);
  memset(&st_fx, 0, sizeof st_fx);
  fixed_reset(&fixed, &eq, opt.precode);
  cycles = (long)ceil((opt.link.symbols + WARMUP + SYMBOLS) / SYMBOLS);

  for (cycle = 0; cycle < cycles; cycle++) {
    int i;
    gbk_chan_cycle(pi_code);
    for (i = 0; i < SYMBOLS; i++) {
      int code = gbk_chan_code(i);
      double x = 4.0 * code - 126.0;
      int got = gbk_float_push(&rx, x);

      gbk_float_push(&rx_q, x);
      ring_level[samples % RING] = word_level[i] = gbk_chan_tx_level(i);
      ring_bits[samples % RING] = word_bits[i] = gbk_chan_tx_bits(i);
      word_code[i] = code;
      clipped += code == 0 || code == 63;
      samples++;

      if (got) {
        long n = samples - 1 - eq.cursor;
        if (n >= WARMUP && decided < (long)opt.link.symbols) {
          gbk_float_score(&st, &rx, ring_level[n % RING], ring_bits[n % RING]);
          gbk_float_score(&st_q, &rx_q, ring_level[n % RING], ring_bits[n % RING]);
          decided++;
        }
      }
    }

    // Word cycle - 1 is scored once its neighbours are in
    fixed_word(&fixed, word_code, word_level, word_bits,
               (cycle - 1) * SYMBOLS >= WARMUP && st_fx.symbols < (long)opt.link.symbols, &st_fx);
  }

  printf("pulse                        %s\n", opt.link.pulse);
  printf("amplitude, noise, jitter     %.2f LSB, %.3f LSB rms, %.4f UI rms\n", opt.link.amplitude,
         opt.link.noise, opt.link.jitter);
  printf("PI code                      %d (%+.4f UI from the pulse peak)\n", pi_code,
         offset / 128.0);
  printf("precoder                     %s\n", opt.precode ? "on" : "off");
  printf("symbols scored               %ld\n", st.symbols);
  printf("ADC codes clipped            %ld (%.3e)\n", clipped, clipped / (double)samples);
  printf("predicted MMSE SNR           %8.2f dB\n",
         10.0 * log10(96.0 * 96.0 * 5.0 / 9.0 / mse));
  report_rx("float twin SNR", &st);
  report_rx("quantized coefficients SNR", &st_q);
  report_rx("fixed-point path SNR", &st_fx);

  printf("\nFFE cursor P                 %d\n", eq.cursor);
  printf("%-6s %10s %6s %6s\n", "tap", "float", "code", "hex");
  for (k = 0; k < GBK_FLOAT_TAPS; k++) {
    int q = gbk_meas_tap_code(eq.tap[k]);
    printf("%-6d %10.5f %6d   0x%02X%s\n", k, eq.tap[k], q, q & 0xFF,
           k == eq.cursor ? "  main" : "");
  }
  printf("%-6s %10.5f %6d   0x%02X\n", "dfe", eq.dfe, gbk_meas_code8(eq.dfe),
         gbk_meas_code8(eq.dfe) & 0xFF);
  printf("levels -96 -32 32 96, thresholds -64 0 64 (y units)\n");
  return 0;
}
