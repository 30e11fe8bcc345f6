// =============================================================================
// gbk_meas.c : shared setup of the link measurement programs
// =============================================================================

#include "gbk_meas.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "gbk_chan.h"

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
void gbk_meas_defaults(gbk_meas_link_t *link, double symbols) {
  link->pulse     = "dv/tests/cases/pulse_20db.txt";
  link->symbols   = symbols;
  link->seed      = 1;
  link->amplitude = GBK_CHAN_DEFAULT_AMPLITUDE;
  link->noise     = GBK_CHAN_DEFAULT_NOISE;
  link->jitter    = GBK_CHAN_DEFAULT_JITTER;
}

// Takes one of -f -n -s -a -w -j; returns 0 for any other flag
int gbk_meas_option(gbk_meas_link_t *link, char flag, const char *value) {
  switch (flag) {
    case 'f': link->pulse = value; return 1;
    case 'n': link->symbols = atof(value); return 1;
    case 's': link->seed = (unsigned)strtoul(value, NULL, 0); return 1;
    case 'a': link->amplitude = atof(value); return 1;
    case 'w': link->noise = atof(value); return 1;
    case 'j': link->jitter = atof(value); return 1;
    default: return 0;
  }
}

// -----------------------------------------------------------------------------
// Coefficient formats
// -----------------------------------------------------------------------------
static int saturate8(long value) { return value < -128 ? -128 : value > 127 ? 127 : (int)value; }

int gbk_meas_tap_code(double tap) { return saturate8(lround(tap * GBK_MEAS_COEF_ONE)); }

int gbk_meas_code8(double value) { return saturate8(lround(value)); }

// A dfe_limit of zero or below takes every solution, in or out of format
static int fits(const gbk_float_eq_t *eq, double dfe_limit) {
  if (dfe_limit <= 0.0) return 1;
  for (int k = 0; k < GBK_FLOAT_TAPS; k++) {
    long code = lround(eq->tap[k] * GBK_MEAS_COEF_ONE);
    if (code < -128 || code > 127) return 0;
  }
  return fabs(eq->dfe) < dfe_limit;
}

// -----------------------------------------------------------------------------
// Equalizer choice
// -----------------------------------------------------------------------------
typedef struct {
  double              cursor[GBK_MEAS_CHANNEL_MAX];
  double              slope[GBK_MEAS_CHANNEL_MAX];
  gbk_float_channel_t view;
} channel_t;

static void build_channel(channel_t *channel, const gbk_meas_link_t *link, double phase_ui) {
  int    pre  = (int)floor(gbk_chan_pulse_pre());
  int    post = (int)floor(gbk_chan_pulse_post());
  double step = 1.0 / 64;

  if (pre + post + 1 > GBK_MEAS_CHANNEL_MAX) {
    fprintf(stderr, "gbk_meas: pulse too long\n");
    exit(1);
  }
  for (int l = -pre; l <= post; l++) {
    double tau = l + phase_ui;
    channel->cursor[l + pre] = gbk_chan_pulse(tau);
    channel->slope[l + pre]  = (gbk_chan_pulse(tau + step) - gbk_chan_pulse(tau - step)) / (2 * step);
  }
  channel->view.cursor    = channel->cursor;
  channel->view.slope     = channel->slope;
  channel->view.length    = pre + post + 1;
  channel->view.main      = pre;
  channel->view.gain      = 4.0 * link->amplitude;
  channel->view.noise_var = 16.0 * (link->noise * link->noise + 1.0 / 12.0);
  channel->view.jitter_ui = link->jitter;
}

// Least predicted MSE over PI code offsets -64..63 (one UI around the pulse
// peak, code = offset mod 128) and cursors; returns -1 when nothing fits
double gbk_meas_choose(const gbk_meas_link_t *link, const gbk_meas_search_t *search,
                       int *offset_out, gbk_float_eq_t *eq_out) {
  static channel_t channel;
  double           best = -1.0;

  for (int offset = -64; offset < 64; offset++) {
    if (search->pi_code != GBK_MEAS_ANY && ((offset - search->pi_code) & 127)) continue;
    build_channel(&channel, link, offset / 128.0);
    for (int cursor = 0; cursor < GBK_FLOAT_TAPS; cursor++) {
      gbk_float_eq_t eq;
      double         mse;
      if (search->cursor >= 0 && cursor != search->cursor) continue;
      mse = gbk_float_mmse(&channel.view, cursor, &eq);
      if (mse <= 0.0 || !fits(&eq, search->dfe_limit)) continue;
      if (best < 0.0 || mse < best) {
        best        = mse;
        *offset_out = offset;
        *eq_out     = eq;
      }
    }
  }
  return best;
}
