// =============================================================================
// gbk_float.c : floating-point twin of the receive equalizer
// =============================================================================

#include "gbk_float.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define UNKNOWNS     (GBK_FLOAT_TAPS + 1)
#define OUTER_LEVEL  96.0
#define SYMBOL_POWER (5.0 / 9.0)

static const int gray_bits[GBK_FLOAT_LEVELS] = {0, 1, 3, 2};

void gbk_float_eq_default(gbk_float_eq_t *eq) {
  int k;
  memset(eq, 0, sizeof *eq);
  eq->cursor = 2;
  eq->tap[2] = 1.0;
  for (k = 0; k < GBK_FLOAT_LEVELS; k++)
    eq->level[k] = OUTER_LEVEL * (2 * k - 3) / 3.0;
  for (k = 0; k < GBK_FLOAT_LEVELS - 1; k++)
    eq->thresh[k] = 0.5 * (eq->level[k] + eq->level[k + 1]);
}

// -----------------------------------------------------------------------------
// MMSE solution
// -----------------------------------------------------------------------------
static double cursor_at(const gbk_float_channel_t *channel, int l) {
  int index = l + channel->main;
  return index >= 0 && index < channel->length ? channel->cursor[index] : 0.0;
}

static double slope_energy(const gbk_float_channel_t *channel) {
  double sum = 0.0;
  int l;
  if (!channel->slope) return 0.0;
  for (l = 0; l < channel->length; l++) sum += channel->slope[l] * channel->slope[l];
  return sum;
}

// Cholesky factor in place, then forward and back substitution
static int solve(double a[UNKNOWNS][UNKNOWNS], const double *b, double *x, int n) {
  double y[UNKNOWNS];
  int i, j, k;

  for (j = 0; j < n; j++) {
    double d = a[j][j];
    for (k = 0; k < j; k++) d -= a[j][k] * a[j][k];
    if (d <= 0.0) return -1;
    a[j][j] = sqrt(d);
    for (i = j + 1; i < n; i++) {
      double s = a[i][j];
      for (k = 0; k < j; k++) s -= a[i][k] * a[j][k];
      a[i][j] = s / a[j][j];
    }
  }

  for (i = 0; i < n; i++) {
    double s = b[i];
    for (k = 0; k < i; k++) s -= a[i][k] * y[k];
    y[i] = s / a[i][i];
  }
  for (i = n - 1; i >= 0; i--) {
    double s = y[i];
    for (k = i + 1; k < n; k++) s -= a[k][i] * x[k];
    x[i] = s / a[i][i];
  }
  return 0;
}

double gbk_float_mmse(const gbk_float_channel_t *channel, int cursor,
                      gbk_float_eq_t *eq) {
  double r[UNKNOWNS][UNKNOWNS];
  double p[UNKNOWNS];
  double w[UNKNOWNS];
  double signal = channel->gain * channel->gain * SYMBOL_POWER;
  double white = channel->noise_var +
                 signal * channel->jitter_ui * channel->jitter_ui * slope_energy(channel);
  double correlation[GBK_FLOAT_TAPS];
  double mse;
  int i, j, l, lag;

  if (cursor < 0 || cursor >= GBK_FLOAT_TAPS) return -1.0;

  // Sample covariance, tap i sees sample n + cursor - i
  for (lag = 0; lag < GBK_FLOAT_TAPS; lag++) {
    double sum = 0.0;
    for (l = -channel->main; l < channel->length - channel->main; l++)
      sum += cursor_at(channel, l) * cursor_at(channel, l + lag);
    correlation[lag] = signal * sum;
  }
  for (i = 0; i < GBK_FLOAT_TAPS; i++)
    for (j = 0; j < GBK_FLOAT_TAPS; j++)
      r[i][j] = correlation[abs(i - j)] + (i == j ? white : 0.0);

  // DFE regressor is the previous symbol's amplitude
  for (i = 0; i < GBK_FLOAT_TAPS; i++) {
    double cross = channel->gain * SYMBOL_POWER * cursor_at(channel, cursor - i + 1);
    r[i][GBK_FLOAT_TAPS] = cross;
    r[GBK_FLOAT_TAPS][i] = cross;
    p[i] = OUTER_LEVEL * channel->gain * SYMBOL_POWER * cursor_at(channel, cursor - i);
  }
  r[GBK_FLOAT_TAPS][GBK_FLOAT_TAPS] = SYMBOL_POWER;
  p[GBK_FLOAT_TAPS] = 0.0;

  {
    double copy[UNKNOWNS][UNKNOWNS];
    memcpy(copy, r, sizeof copy);
    if (solve(copy, p, w, UNKNOWNS)) return -1.0;
  }

  gbk_float_eq_default(eq);
  eq->cursor = cursor;
  for (i = 0; i < GBK_FLOAT_TAPS; i++) eq->tap[i] = w[i];

  // Slicer input is y - b(2j - 3) = y - 3b * a[n-1]
  eq->dfe = -w[GBK_FLOAT_TAPS] / 3.0;

  mse = OUTER_LEVEL * OUTER_LEVEL * SYMBOL_POWER;
  for (i = 0; i < UNKNOWNS; i++) mse -= w[i] * p[i];
  return mse;
}

// -----------------------------------------------------------------------------
// Receiver
// -----------------------------------------------------------------------------
void gbk_float_reset(gbk_float_rx_t *rx, const gbk_float_eq_t *eq, int precode) {
  memset(rx, 0, sizeof *rx);
  rx->eq = *eq;
  rx->precode = precode != 0;
}

int gbk_float_push(gbk_float_rx_t *rx, double x) {
  const gbk_float_eq_t *eq = &rx->eq;
  double y = 0.0;
  int k, decision, symbol;

  memmove(&rx->window[1], &rx->window[0], (GBK_FLOAT_TAPS - 1) * sizeof(double));
  rx->window[0] = x;
  rx->pushed++;
  if (rx->pushed <= eq->cursor) return 0;

  for (k = 0; k < GBK_FLOAT_TAPS; k++) y += eq->tap[k] * rx->window[k];

  rx->y = y;
  rx->slicer = y - eq->dfe * (2 * rx->last_decision - 3);
  decision = 0;
  for (k = 0; k < GBK_FLOAT_LEVELS - 1; k++) decision += rx->slicer >= eq->thresh[k];

  symbol = rx->precode ? (decision + rx->last_decision) & 3 : decision;
  rx->decision = decision;
  rx->bits = gray_bits[symbol];
  rx->last_decision = decision;
  return 1;
}

// -----------------------------------------------------------------------------
// Scoring
// -----------------------------------------------------------------------------
void gbk_float_score(gbk_float_stats_t *stats, const gbk_float_rx_t *rx,
                     int tx_level, int tx_bits) {
  double target = rx->eq.level[tx_level & 3];
  double error = rx->slicer - target;
  int diff = (rx->bits ^ tx_bits) & 3;

  stats->symbols++;
  stats->symbol_errors += rx->decision != (tx_level & 3);
  stats->bit_errors += (diff & 1) + (diff >> 1);
  stats->signal += target * target;
  stats->error += error * error;
}

double gbk_float_snr_db(const gbk_float_stats_t *stats) {
  if (stats->error <= 0.0) return INFINITY;
  return 10.0 * log10(stats->signal / stats->error);
}

double gbk_float_ser_gauss(double snr_db) {
  double sigma = sqrt(SYMBOL_POWER / pow(10.0, snr_db / 10.0));
  return 0.75 * erfc((1.0 / 3.0) / (sigma * sqrt(2.0)));
}
