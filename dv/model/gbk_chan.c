// =============================================================================
// gbk_chan.c : channel and time-interleaved ADC model
// =============================================================================

#include "gbk_chan.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
#define PULSE_MAX      65536
#define HISTORY        8192
#define INTERLEAVE_MAX (GBK_CHAN_MAX_SYMBOLS / 2)
#define START_MARGIN   64

typedef struct {
  uint64_t s[4];
} rng_t;

typedef struct {
  double offset_lsb;
  double gain_frac;
  double skew_ps;
  int    trim_staged[3];
  int    trim_pipe[GBK_CHAN_TRIM_LATENCY][3];
  int    trim_applied[3];
} interleave_t;

typedef struct {
  int          ready;
  int          symbols;
  int          interleaves;

  double       pulse[PULSE_MAX];
  int          pulse_points;
  int          pulse_cursor;
  int          pulse_grid;
  double       pulse_pre;
  double       pulse_post;

  double       amplitude;
  double       noise;
  double       jitter;
  double       ppm;
  int          data_mode;
  int          precode;

  rng_t        data_rng;
  rng_t        analog_rng;
  uint32_t     prbs;
  int          precode_last;

  // Symbols m in [next_symbol - HISTORY, next_symbol) are kept
  int64_t      next_symbol;
  int          started;
  signed char  tx_level[HISTORY];
  signed char  tx_bits[HISTORY];

  int64_t      cycle;
  int          pi_pipe[GBK_CHAN_PI_LATENCY];
  int          pi_last;
  int64_t      pi_unwrapped;

  interleave_t lane[INTERLEAVE_MAX];

  int          code[GBK_CHAN_MAX_SYMBOLS];
  double       sample[GBK_CHAN_MAX_SYMBOLS];
  int64_t      aligned[GBK_CHAN_MAX_SYMBOLS];
  double       phase;
} chan_t;

static chan_t chan;

static void fail(const char *message, const char *detail) {
  fprintf(stderr, "gbk_chan: %s%s%s\n", message, detail ? " " : "",
          detail ? detail : "");
  exit(1);
}

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static void rng_seed(rng_t *rng, uint64_t seed) {
  int k;
  for (k = 0; k < 4; k++) rng->s[k] = splitmix(&seed);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// xoshiro256**
static uint64_t rng_next(rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_uniform(rng_t *rng) {
  return ((rng_next(rng) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

// Box-Muller, one value per call to keep the draw count fixed
static double rng_gauss(rng_t *rng) {
  double u1 = rng_uniform(rng);
  double u2 = rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

// -----------------------------------------------------------------------------
// Pulse file
// -----------------------------------------------------------------------------
static void load_pulse(const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int points = 0;

  if (!file) fail("cannot open pulse file", path);
  chan.pulse_cursor = -1;
  chan.pulse_grid = 0;

  while (fgets(line, sizeof line, file)) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '#') {
      char *field = strstr(text, "cursor index");
      if (field) chan.pulse_cursor = atoi(field + strlen("cursor index"));
      field = strstr(text, "grid 1/");
      if (field) chan.pulse_grid = atoi(field + strlen("grid 1/"));
      continue;
    }
    if (*text == '\n' || *text == '\0') continue;
    if (points >= PULSE_MAX) fail("pulse file too long", path);
    chan.pulse[points++] = strtod(text, NULL);
  }
  fclose(file);

  if (chan.pulse_cursor < 0 || chan.pulse_cursor >= points || chan.pulse_grid <= 0)
    fail("pulse file header lacks grid or cursor index", path);
  chan.pulse_points = points;
  chan.pulse_pre = (double)chan.pulse_cursor / chan.pulse_grid;
  chan.pulse_post = (double)(points - 1 - chan.pulse_cursor) / chan.pulse_grid;
}

double gbk_chan_pulse(double tau_ui) {
  double position = chan.pulse_cursor + tau_ui * chan.pulse_grid;
  double base = floor(position);
  int index = (int)base;
  double frac = position - base;

  if (index < 0 || index + 1 >= chan.pulse_points) return 0.0;
  return chan.pulse[index] + frac * (chan.pulse[index + 1] - chan.pulse[index]);
}

double gbk_chan_pulse_pre(void) { return chan.pulse_pre; }

double gbk_chan_pulse_post(void) { return chan.pulse_post; }

// -----------------------------------------------------------------------------
// Transmitter
// -----------------------------------------------------------------------------
static int prbs_bit(void) {
  uint32_t bit = ((chan.prbs >> 30) ^ (chan.prbs >> 27)) & 1u;
  chan.prbs = ((chan.prbs << 1) | bit) & 0x7FFFFFFFu;
  return (int)bit;
}

static void transmit_one(void) {
  static const int gray_index[4] = {0, 1, 3, 2};
  int bits, level, slot;

  if (chan.data_mode == GBK_CHAN_DATA_RANDOM) {
    bits = (int)(rng_next(&chan.data_rng) >> 62);
  } else {
    bits = prbs_bit() << 1;
    bits |= prbs_bit();
  }

  level = gray_index[bits];
  if (chan.precode) {
    level = (level - chan.precode_last + 4) & 3;
    chan.precode_last = level;
  }

  slot = (int)(chan.next_symbol & (HISTORY - 1));
  chan.tx_level[slot] = (signed char)level;
  chan.tx_bits[slot] = (signed char)bits;
  chan.next_symbol++;
}

// Makes symbols first..last available
static void transmit_to(int64_t first, int64_t last) {
  if (!chan.started) {
    chan.next_symbol = first - START_MARGIN;
    chan.started = 1;
  }
  if (first < chan.next_symbol - HISTORY)
    fail("sampling phase moved back beyond the symbol history", NULL);
  while (chan.next_symbol <= last) transmit_one();
}

static int slot_of(int64_t m) { return (int)(m & (HISTORY - 1)); }

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
void gbk_chan_init(int symbols, const char *pulse_file, unsigned seed) {
  if (symbols < 2 || symbols > GBK_CHAN_MAX_SYMBOLS || symbols % 2)
    fail("unsupported word width", NULL);

  memset(&chan, 0, sizeof chan);
  load_pulse(pulse_file);

  chan.symbols = symbols;
  chan.interleaves = symbols / 2;
  chan.amplitude = GBK_CHAN_DEFAULT_AMPLITUDE;
  chan.noise = GBK_CHAN_DEFAULT_NOISE;
  chan.jitter = GBK_CHAN_DEFAULT_JITTER;
  chan.data_mode = GBK_CHAN_DATA_PRBS31Q;

  rng_seed(&chan.data_rng, (uint64_t)seed);
  rng_seed(&chan.analog_rng, (uint64_t)seed ^ 0xA5A5A5A55A5A5A5AULL);
  chan.prbs = (uint32_t)(rng_next(&chan.data_rng) & 0x7FFFFFFFu);
  if (chan.prbs == 0) chan.prbs = 1;
  chan.ready = 1;
}

void gbk_chan_config(double amplitude_lsb, double noise_lsb, double jitter_ui,
                     double ppm, int data_mode, int precode) {
  chan.amplitude = amplitude_lsb;
  chan.noise = noise_lsb;
  chan.jitter = jitter_ui;
  chan.ppm = ppm;
  chan.data_mode = data_mode ? GBK_CHAN_DATA_RANDOM : GBK_CHAN_DATA_PRBS31Q;
  chan.precode = precode != 0;
}

void gbk_chan_set_error(int interleave, double offset_lsb, double gain_frac,
                        double skew_ps) {
  if (interleave < 0 || interleave >= chan.interleaves) return;
  chan.lane[interleave].offset_lsb = offset_lsb;
  chan.lane[interleave].gain_frac = gain_frac;
  chan.lane[interleave].skew_ps = skew_ps;
}

static int trim_value(int code) {
  code &= 63;
  return code >= 32 ? code - 64 : code;
}

void gbk_chan_set_trim(int interleave, int offset_code, int gain_code,
                       int delay_code) {
  interleave_t *lane;
  if (interleave < 0 || interleave >= chan.interleaves) return;
  lane = &chan.lane[interleave];
  lane->trim_staged[0] = trim_value(offset_code);
  lane->trim_staged[1] = trim_value(gain_code);
  lane->trim_staged[2] = trim_value(delay_code);
}

// -----------------------------------------------------------------------------
// Per cycle
// -----------------------------------------------------------------------------
static void advance_pipes(int pi_code) {
  int k, j, applied, delta;

  pi_code &= GBK_CHAN_PI_STEPS - 1;
  if (chan.cycle == 0) {
    for (j = 0; j < GBK_CHAN_PI_LATENCY; j++) chan.pi_pipe[j] = pi_code;
    chan.pi_last = pi_code;
    chan.pi_unwrapped = pi_code;
  }

  // Oldest stage is the code given PI_LATENCY cycles ago
  applied = chan.pi_pipe[GBK_CHAN_PI_LATENCY - 1];
  delta = ((applied - chan.pi_last + 64) & 127) - 64;
  chan.pi_unwrapped += delta;
  chan.pi_last = applied;
  for (j = GBK_CHAN_PI_LATENCY - 1; j > 0; j--) chan.pi_pipe[j] = chan.pi_pipe[j - 1];
  chan.pi_pipe[0] = pi_code;

  for (k = 0; k < chan.interleaves; k++) {
    interleave_t *lane = &chan.lane[k];
    memcpy(lane->trim_applied, lane->trim_pipe[GBK_CHAN_TRIM_LATENCY - 1],
           sizeof lane->trim_applied);
    for (j = GBK_CHAN_TRIM_LATENCY - 1; j > 0; j--)
      memcpy(lane->trim_pipe[j], lane->trim_pipe[j - 1], sizeof lane->trim_pipe[j]);
    memcpy(lane->trim_pipe[0], lane->trim_staged, sizeof lane->trim_pipe[0]);
  }
}

static double received(double time_ui) {
  int64_t first = (int64_t)ceil(time_ui - chan.pulse_post);
  int64_t last = (int64_t)floor(time_ui + chan.pulse_pre);
  double sum = 0.0;
  int64_t m;

  transmit_to(first, last);

  for (m = first; m <= last; m++) {
    int level = chan.tx_level[slot_of(m)];
    double amplitude = (2 * level - 3) / 3.0;
    sum += amplitude * gbk_chan_pulse(time_ui - (double)m);
  }
  return sum;
}

void gbk_chan_cycle(int pi_code) {
  int i;
  int64_t base;

  if (!chan.ready) fail("gbk_chan_cycle called before gbk_chan_init", NULL);
  advance_pipes(pi_code);
  base = chan.cycle * chan.symbols;

  for (i = 0; i < chan.symbols; i++) {
    int k = i % chan.interleaves;
    interleave_t *lane = &chan.lane[k];
    int64_t n = base + i;
    double common = chan.pi_unwrapped / (double)GBK_CHAN_PI_STEPS +
                    chan.ppm * 1e-6 * (double)n;
    double skew = (lane->skew_ps + 0.15 * lane->trim_applied[2]) / GBK_CHAN_UI_PS;
    double jitter = chan.jitter > 0.0 ? chan.jitter * rng_gauss(&chan.analog_rng) : 0.0;
    double noise = chan.noise > 0.0 ? chan.noise * rng_gauss(&chan.analog_rng) : 0.0;
    double gain = (1.0 + lane->gain_frac) * (1.0 + 0.005 * lane->trim_applied[1]);
    double v = gain * chan.amplitude * received((double)n + common + skew + jitter) +
               lane->offset_lsb + 0.25 * lane->trim_applied[0] + noise;
    double code = floor(v + 32.0);

    chan.sample[i] = v;
    chan.code[i] = code < 0.0 ? 0 : code > 63.0 ? 63 : (int)code;
    chan.aligned[i] = n + (int64_t)floor(common + 0.5);
    if (i == 0) chan.phase = common - floor(common + 0.5);
  }
  chan.cycle++;
}

// -----------------------------------------------------------------------------
// Word access
// -----------------------------------------------------------------------------
static int symbol_ok(int symbol) { return symbol >= 0 && symbol < chan.symbols; }

int gbk_chan_code(int symbol) { return symbol_ok(symbol) ? chan.code[symbol] : 0; }

int gbk_chan_adc_field(int interleave) {
  if (interleave < 0 || interleave >= chan.interleaves) return 0;
  return chan.code[interleave] | (chan.code[interleave + chan.interleaves] << 6);
}

int gbk_chan_tx_level(int symbol) {
  return symbol_ok(symbol) ? chan.tx_level[slot_of(chan.aligned[symbol])] : 0;
}

int gbk_chan_tx_bits(int symbol) {
  return symbol_ok(symbol) ? chan.tx_bits[slot_of(chan.aligned[symbol])] : 0;
}

double gbk_chan_sample(int symbol) {
  return symbol_ok(symbol) ? chan.sample[symbol] : 0.0;
}

double gbk_chan_phase(void) { return chan.phase; }
