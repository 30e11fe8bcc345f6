// =============================================================================
// gbk_adapt_snr.c : adapted fixed-point receiver against the float twin
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"
#include "gbk_ref.h"
#include "gbk_ref_adapt.h"
#include "gbk_ref_cdr.h"

#define MAX_WORD     GBK_CHAN_MAX_SYMBOLS
#define WORD_RING    64
#define FLOAT_RING   1024
#define COEF_ONE     64

// Register map
#define ADDR_COMMIT      0x00C
#define ADDR_FFE_TAP     0x040
#define ADDR_FFE_CURSOR  0x070
#define ADDR_PI_CODE     0x304
#define ADDR_CDR_CTRL    0x300
#define CDR_CTRL_ON      0xA40Fu
#define ADDR_ADAPT_CTRL  0x380
#define ADDR_ADAPT_STEP  0x384
#define ADDR_ADAPT_FLOOR 0x388
#define ADDR_ADAPT_HOLDS 0x3A0
#define ADDR_ADAPT_BURST 0x3A4
#define ADDR_ADAPT_HOLD  0x3A8
#define ADAPT_EN         0x001u
#define ADAPT_FRZ_MAIN   0x200u
#define ADAPT_FRZ_PRE1   0x400u
#define ADAPT_FRZ_LEVELS 0x2000u

// Targets of the requirements
#define SNR_MARGIN_DB    0.5
#define BER_RATIO        2.0
#define MIN_SYMBOLS      1e7
#define MIN_ERRORS       100

typedef struct {
  gbk_meas_link_t link;
  int         word;
  long        adapt_cycles;
  int         ber;
  unsigned    freeze;
  int         stop;
  unsigned    track;
  int         burst_log2;
  int         hold_log2;
  int         mmse_start;
  int         outer;
  int         open_loop;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: gbk_adapt_snr [-f PULSE] [-n SYMBOLS] [-s SEED] [-a AMPLITUDE_LSB]\n"
          "                     [-w NOISE_LSB] [-j JITTER_UI] [-S WORD] [-u ADAPT_CYCLES] [-z FREEZE]\n"
          "                     [-T HOLDS] [-B BURST_LOG2] [-H HOLD_LOG2] [-b] [-e] [-o] [-m]\n"
          "  -z gives the freeze bits of ADAPT_CTRL (default 0x2400, levels and P-1).\n"
          "  -b checks the BER target instead of the slicer SNR target.\n"
          "  -e stops adaptation for the measurement.\n"
          "  -o keeps the PI code fixed instead of closing the CDR loop at half of the\n"
          "     adaptation cycles.\n"
          "  -m starts from the rounded MMSE taps instead of a unit main tap.\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  gbk_meas_defaults(&opt->link, MIN_SYMBOLS);
  opt->word         = 128;
  opt->adapt_cycles = 200000;
  opt->ber          = 0;
  opt->stop         = 0;
  opt->freeze       = ADAPT_FRZ_PRE1 | ADAPT_FRZ_LEVELS;
  opt->track        = 0xF;
  opt->outer        = 96;
  opt->mmse_start   = 0;
  opt->open_loop    = 0;
  opt->burst_log2   = -1;
  opt->hold_log2    = -1;

  for (int i = 1; i < argc; i++) {
    const char *arg = argv[i];
    if (!strcmp(arg, "-b")) {
      opt->ber = 1;
      continue;
    }
    if (!strcmp(arg, "-o")) {
      opt->open_loop = 1;
      continue;
    }
    if (!strcmp(arg, "-m")) {
      opt->mmse_start = 1;
      continue;
    }
    if (!strcmp(arg, "-e")) {
      opt->stop = 1;
      continue;
    }
    if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0' || i + 1 >= argc) usage();
    if (gbk_meas_option(&opt->link, arg[1], argv[i + 1])) {
      i++;
      continue;
    }
    switch (arg[1]) {
      case 'S': opt->word = atoi(argv[++i]); break;
      case 'u': opt->adapt_cycles = atol(argv[++i]); break;
      case 'z': opt->freeze = (unsigned)strtoul(argv[++i], NULL, 0); break;
      case 'T': opt->track = (unsigned)strtoul(argv[++i], NULL, 0); break;
      case 'B': opt->burst_log2 = atoi(argv[++i]); break;
      case 'H': opt->hold_log2 = atoi(argv[++i]); break;
      case 'L': opt->outer = atoi(argv[++i]); break;
      default: usage();
    }
  }
  if (opt->word < 16 || opt->word > MAX_WORD || opt->word % 16) usage();
}

// -----------------------------------------------------------------------------
// Cycle model with adaptation
// -----------------------------------------------------------------------------
typedef struct {
  int      writes;
  unsigned addr[32];
  unsigned data[32];
} apb_queue_t;

static void post(apb_queue_t *q, unsigned addr, unsigned data) {
  q->addr[q->writes] = addr;
  q->data[q->writes] = data;
  q->writes++;
}

typedef struct {
  long   symbols;
  long   symbol_errors;
  long   bit_errors;
  double signal;
  double error;
} stats_t;

static double snr_db(const stats_t *st) {
  return st->error > 0.0 ? 10.0 * log10(st->signal / st->error) : 99.0;
}

static void report(const char *name, const stats_t *st) {
  printf("%-30s %8.2f dB   SER %.3e (%ld)   BER %.3e (%ld)\n", name, snr_db(st),
         st->symbol_errors / (double)(st->symbols ? st->symbols : 1), st->symbol_errors,
         st->bit_errors / (2.0 * (st->symbols ? st->symbols : 1)), st->bit_errors);
}

int main(int argc, char **argv) {
  options_t      opt;
  gbk_meas_search_t search = {GBK_MEAS_ANY, -1, 0.0};
  gbk_float_eq_t eq;
  gbk_float_rx_t rx;
  apb_queue_t    queue = {0};
  stats_t        fx = {0}, fl = {0};
  static int     ring_level[WORD_RING][MAX_WORD], ring_bits[WORD_RING][MAX_WORD];
  static int     float_level[FLOAT_RING], float_bits[FLOAT_RING];
  long           pushed = 0, head = 0, cycle = 0, unlocked = 0;
  int            code_min = 127, code_max = 0;
  int            offset = 0, pi_code, word, fail = 0;
  double         mse;

  parse(argc, argv, &opt);
  word = opt.word;
  gbk_chan_init(word, opt.link.pulse, opt.link.seed);
  gbk_chan_config(opt.link.amplitude, opt.link.noise, opt.link.jitter, 0.0, GBK_CHAN_DATA_PRBS31Q, 0);
  mse = gbk_meas_choose(&opt.link, &search, &offset, &eq);
  if (mse <= 0.0) {
    fprintf(stderr, "gbk_adapt_snr: no MMSE solution\n");
    return 1;
  }
  pi_code = offset & 127;
  gbk_float_reset(&rx, &eq, 0);

  // Reset coefficients with the twin's cursor, then adaptation from them
  gbk_ref_init(word, 1, 1);
  gbk_ref_clock(0, 0);
  post(&queue, ADDR_PI_CODE, (unsigned)pi_code);
  for (int k = 0; k < GBK_FLOAT_TAPS; k++)
    post(&queue, ADDR_FFE_TAP + 4u * (unsigned)k,
         opt.mmse_start ? (unsigned)gbk_meas_tap_code(eq.tap[k] * opt.outer / 96.0) & 0xFF
                        : k == eq.cursor ? COEF_ONE : 0);
  post(&queue, 0x074, opt.mmse_start ? (unsigned)gbk_meas_code8(eq.dfe * opt.outer / 96.0) & 0xFF : 0);
  {
    int inner = (opt.outer + 1) / 3;
    post(&queue, 0x078, (unsigned)(-opt.outer & 0xFF) | (unsigned)(-inner & 0xFF) << 8 |
                            (unsigned)inner << 16 | (unsigned)opt.outer << 24);
  }
  post(&queue, ADDR_FFE_CURSOR, (unsigned)eq.cursor);
  post(&queue, ADDR_COMMIT, 7);
  if (opt.burst_log2 >= 0) post(&queue, ADDR_ADAPT_BURST, 0x1111u * (unsigned)opt.burst_log2);
  if (opt.hold_log2 >= 0) post(&queue, ADDR_ADAPT_HOLD, 0x1111u * (unsigned)opt.hold_log2);
  post(&queue, ADDR_ADAPT_HOLDS, opt.track);
  post(&queue, ADDR_ADAPT_FLOOR, (unsigned)(word - 1) / 4);
  post(&queue, ADDR_ADAPT_CTRL, ADAPT_EN | 3u << 4 | opt.freeze);

  while (fx.symbols < (long)opt.link.symbols || fl.symbols < (long)opt.link.symbols) {
    int scoring = cycle >= opt.adapt_cycles;
    int code;

    // CDR closed from half of the adaptation run, once P-1 has adapted
    if (cycle == opt.adapt_cycles / 2 && !opt.open_loop) post(&queue, ADDR_CDR_CTRL, CDR_CTRL_ON);

    if (cycle == opt.adapt_cycles - 64 && opt.stop) post(&queue, ADDR_ADAPT_CTRL, opt.freeze);

    code = opt.open_loop ? pi_code : gbk_ref_pi_code();
    if (scoring) {
      code_min = code < code_min ? code : code_min;
      code_max = code > code_max ? code : code_max;
      unlocked += !opt.open_loop && !gbk_cdr_locked();
    }
    gbk_chan_cycle(code);
    for (int i = 0; i < word; i++) {
      int code = gbk_chan_code(i);
      ring_level[cycle % WORD_RING][i] = gbk_chan_tx_level(i);
      ring_bits[cycle % WORD_RING][i]  = gbk_chan_tx_bits(i);
      float_level[pushed % FLOAT_RING] = gbk_chan_tx_level(i);
      float_bits[pushed % FLOAT_RING]  = gbk_chan_tx_bits(i);
      pushed++;
      if (gbk_float_push(&rx, 4.0 * code - 126.0)) {
        long n = pushed - 1 - eq.cursor;
        if (scoring && fl.symbols < (long)opt.link.symbols && n >= 0) {
          double target = rx.eq.level[float_level[n % FLOAT_RING]];
          double error  = rx.slicer - target;
          int    diff   = (rx.bits ^ float_bits[n % FLOAT_RING]) & 3;
          fl.symbols++;
          fl.symbol_errors += rx.decision != float_level[n % FLOAT_RING];
          fl.bit_errors += (diff & 1) + (diff >> 1);
          fl.signal += target * target;
          fl.error += error * error;
        }
      }
    }
    for (int k = 0; k < word / 2; k++) {
      int field = gbk_chan_adc_field(k);
      gbk_ref_set_adc_field(2 * k, field & 63);
      gbk_ref_set_adc_field(2 * k + 1, (field >> 6) & 63);
    }
    if (head < queue.writes) {
      gbk_ref_apb(1, (int)queue.addr[head], queue.data[head], 15);
      head++;
    }
    gbk_ref_clock(1, 1);
    cycle++;

    // Word now on the output, with its own levels and DFE tap
    if (scoring && gbk_ref_sym_valid() && fx.symbols < (long)opt.link.symbols) {
      long source = (long)gbk_ref_out_word_cycle() - 1;
      int  level[4];
      int  dfe = gbk_ref_adapt_out_coef(4);
      for (int i = 0; i < 4; i++) level[i] = gbk_ref_adapt_out_coef(i);
      for (int n = 1; n < word; n++) {
        int    sent   = ring_level[source % WORD_RING][n];
        int    before = ring_level[source % WORD_RING][n - 1];
        double error  = gbk_ref_y(n) - dfe * (2 * before - 3) - level[sent];
        int    diff   = (gbk_ref_sym(n) ^ ring_bits[source % WORD_RING][n]) & 3;
        fx.symbols++;
        fx.symbol_errors += gbk_ref_dec(n) != sent;
        fx.bit_errors += (diff & 1) + (diff >> 1);
        fx.signal += (double)level[sent] * level[sent];
        fx.error += error * error;
      }
    }
    if (queue.writes > 16 && head == queue.writes) queue.writes = head = 0;
  }

  printf("pulse                          %s\n", opt.link.pulse);
  printf("amplitude, noise, jitter       %.2f LSB, %.3f LSB rms, %.4f UI rms\n", opt.link.amplitude,
         opt.link.noise, opt.link.jitter);
  printf("word, PI code, cursor          %d symbols, %d, %d\n", word, pi_code, eq.cursor);
  if (opt.open_loop)
    printf("CDR                            open, PI code fixed\n");
  else
    printf("CDR                            closed, PI codes %d to %d while scored, "
           "%ld cycles unlocked\n", code_min, code_max, unlocked);
  printf("adaptation cycles              %ld, %llu updates%s\n", opt.adapt_cycles,
         gbk_ref_adapt_count(0), opt.stop ? ", stopped for the measurement" : "");
  report("float twin, MMSE taps", &fl);
  report("fixed point, adapted", &fx);
  printf("active set                     taps");
  for (int k = 0; k < GBK_FLOAT_TAPS; k++)
    printf(" %d", (int)(signed char)gbk_ref_reg_value(0x0C0 + 4u * (unsigned)k));
  printf(", dfe %d, levels %d %d %d %d\n", gbk_ref_adapt_out_coef(4), gbk_ref_adapt_out_coef(0),
         gbk_ref_adapt_out_coef(1), gbk_ref_adapt_out_coef(2), gbk_ref_adapt_out_coef(3));

  if (unlocked) {
    printf("FAIL: the CDR was out of lock while scored\n");
    fail = 1;
  }
  if (fx.symbols < MIN_SYMBOLS || fl.symbols < MIN_SYMBOLS) {
    printf("FAIL: fewer than %.0e symbols scored\n", MIN_SYMBOLS);
    fail = 1;
  }
  if (!opt.ber) {
    double gap = snr_db(&fl) - snr_db(&fx);
    printf("slicer SNR gap                 %.2f dB (target %.1f dB)\n", gap, SNR_MARGIN_DB);
    if (gap > SNR_MARGIN_DB) {
      printf("FAIL: slicer SNR gap over the target\n");
      fail = 1;
    }
  } else {
    double ratio = fl.bit_errors > 0 ? (double)fx.bit_errors / (double)fl.bit_errors : 0.0;
    printf("BER ratio                      %.3f (target %.1f)\n", ratio, BER_RATIO);
    if (fl.symbol_errors < MIN_ERRORS) {
      printf("FAIL: the float twin made fewer than %d symbol errors\n", MIN_ERRORS);
      fail = 1;
    } else if (ratio > BER_RATIO) {
      printf("FAIL: BER ratio over the target\n");
      fail = 1;
    }
  }
  printf("%s\n", fail ? "RESULT FAIL" : "RESULT PASS");
  return fail;
}
