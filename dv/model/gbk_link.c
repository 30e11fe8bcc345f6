// =============================================================================
// gbk_link.c : link measurement of the channel into the float twin
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_ref.h"

#define SYMBOLS      128
#define WARMUP       1024
#define RING         256
#define CHANNEL_MAX  4096
#define COEF_ONE     64

typedef struct {
  const char *pulse;
  double      symbols;
  unsigned    seed;
  double      amplitude;
  double      noise;
  double      jitter;
  int         pi_code;
  int         cursor;
  int         precode;
} options_t;

typedef struct {
  double cursor[CHANNEL_MAX];
  double slope[CHANNEL_MAX];
  gbk_float_channel_t view;
} channel_t;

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
  opt->pulse = "dv/tests/cases/pulse_20db.txt";
  opt->symbols = 1e7;
  opt->seed = 1;
  opt->amplitude = GBK_CHAN_DEFAULT_AMPLITUDE;
  opt->noise = GBK_CHAN_DEFAULT_NOISE;
  opt->jitter = GBK_CHAN_DEFAULT_JITTER;
  opt->pi_code = -1000;
  opt->cursor = -1;
  opt->precode = 0;

  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (!strcmp(arg, "-q")) {
      opt->precode = 1;
      continue;
    }
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    switch (arg[1]) {
      case 'f': opt->pulse = argv[++i]; break;
      case 'n': opt->symbols = atof(argv[++i]); break;
      case 's': opt->seed = (unsigned)strtoul(argv[++i], NULL, 0); break;
      case 'a': opt->amplitude = atof(argv[++i]); break;
      case 'w': opt->noise = atof(argv[++i]); break;
      case 'j': opt->jitter = atof(argv[++i]); break;
      case 'c': opt->pi_code = atoi(argv[++i]); break;
      case 'P': opt->cursor = atoi(argv[++i]); break;
      default: usage();
    }
  }
}

// -----------------------------------------------------------------------------
// Coefficient formats
// -----------------------------------------------------------------------------
static int sat8(long v) { return v < -128 ? -128 : v > 127 ? 127 : (int)v; }

static int quantize_tap(double tap) { return sat8(lround(tap * COEF_ONE)); }

static int quantize_dfe(double dfe) { return sat8(lround(dfe)); }

static int fits(const gbk_float_eq_t *eq) {
  int k;
  for (k = 0; k < GBK_FLOAT_TAPS; k++) {
    long q = lround(eq->tap[k] * COEF_ONE);
    if (q < -128 || q > 127) return 0;
  }
  return fabs(eq->dfe) < 127.5;
}

static void quantized_eq(const gbk_float_eq_t *eq, gbk_float_eq_t *out) {
  int k;
  *out = *eq;
  for (k = 0; k < GBK_FLOAT_TAPS; k++) out->tap[k] = quantize_tap(eq->tap[k]) / (double)COEF_ONE;
  out->dfe = quantize_dfe(eq->dfe);
}

// -----------------------------------------------------------------------------
// Equalizer choice
// -----------------------------------------------------------------------------
static void build_channel(channel_t *ch, const options_t *opt, double phase_ui) {
  int pre = (int)floor(gbk_chan_pulse_pre());
  int post = (int)floor(gbk_chan_pulse_post());
  double step = 1.0 / 64;
  int l;

  if (pre + post + 1 > CHANNEL_MAX) {
    fprintf(stderr, "gbk_link: pulse too long\n");
    exit(1);
  }
  for (l = -pre; l <= post; l++) {
    double tau = l + phase_ui;
    ch->cursor[l + pre] = gbk_chan_pulse(tau);
    ch->slope[l + pre] = (gbk_chan_pulse(tau + step) - gbk_chan_pulse(tau - step)) / (2 * step);
  }
  ch->view.cursor = ch->cursor;
  ch->view.slope = ch->slope;
  ch->view.length = pre + post + 1;
  ch->view.main = pre;
  ch->view.gain = 4.0 * opt->amplitude;
  ch->view.noise_var = 16.0 * (opt->noise * opt->noise + 1.0 / 12.0);
  ch->view.jitter_ui = opt->jitter;
}

// Offsets -64..63 cover one UI around the peak; code = offset mod 128
static double choose(const options_t *opt, int *offset_out, gbk_float_eq_t *eq_out) {
  static channel_t ch;
  double best = -1.0;
  int offset, cursor;

  for (offset = -64; offset < 64; offset++) {
    if (opt->pi_code != -1000 && ((offset - opt->pi_code) & 127)) continue;
    build_channel(&ch, opt, offset / 128.0);
    for (cursor = 0; cursor < GBK_FLOAT_TAPS; cursor++) {
      gbk_float_eq_t eq;
      double mse;
      if (opt->cursor >= 0 && cursor != opt->cursor) continue;
      mse = gbk_float_mmse(&ch.view, cursor, &eq);
      if (mse <= 0.0 || !fits(&eq)) continue;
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
  for (k = 0; k < GBK_FLOAT_TAPS; k++) fx->taps[k] = quantize_tap(eq->tap[k]);
  for (k = 0; k < GBK_FLOAT_LEVELS; k++) fx->levels[k] = (int)lround(eq->level[k]);
  fx->cursor = eq->cursor;
  fx->dfe = quantize_dfe(eq->dfe);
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
  gbk_chan_init(SYMBOLS, opt.pulse, opt.seed);
  gbk_chan_config(opt.amplitude, opt.noise, opt.jitter, 0.0, GBK_CHAN_DATA_PRBS31Q,
                  opt.precode);

  mse = choose(&opt, &offset, &eq);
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
  cycles = (long)ceil((opt.symbols + WARMUP + SYMBOLS) / SYMBOLS);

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
        if (n >= WARMUP && decided < (long)opt.symbols) {
          gbk_float_score(&st, &rx, ring_level[n % RING], ring_bits[n % RING]);
          gbk_float_score(&st_q, &rx_q, ring_level[n % RING], ring_bits[n % RING]);
          decided++;
        }
      }
    }

    // Word cycle - 1 is scored once its neighbours are in
    fixed_word(&fixed, word_code, word_level, word_bits,
               (cycle - 1) * SYMBOLS >= WARMUP && st_fx.symbols < (long)opt.symbols, &st_fx);
  }

  printf("pulse                        %s\n", opt.pulse);
  printf("amplitude, noise, jitter     %.2f LSB, %.3f LSB rms, %.4f UI rms\n", opt.amplitude,
         opt.noise, opt.jitter);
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
    int q = quantize_tap(eq.tap[k]);
    printf("%-6d %10.5f %6d   0x%02X%s\n", k, eq.tap[k], q, q & 0xFF,
           k == eq.cursor ? "  main" : "");
  }
  printf("%-6s %10.5f %6d   0x%02X\n", "dfe", eq.dfe, quantize_dfe(eq.dfe),
         quantize_dfe(eq.dfe) & 0xFF);
  printf("levels -96 -32 32 96, thresholds -64 0 64 (y units)\n");
  return 0;
}
