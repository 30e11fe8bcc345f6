// =============================================================================
// gbk_float.h : floating-point twin of the receive equalizer
// =============================================================================

#ifndef GBK_FLOAT_H
#define GBK_FLOAT_H

// -----------------------------------------------------------------------------
// Conventions
// -----------------------------------------------------------------------------
//
// The twin has the block's structure in floating point: a 12-tap FFE with
// main-cursor position P, where tap k multiplies s[n + P - k], a one-tap
// DFE whose feedback for previous decision j is b * (2j - 3), and slicers
// at the midpoints of the levels -96, -32, 32 and 96. All values are in the
// block's y units (quarter LSB), so the taps carry over to the block as
// they are.

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Equalizer
// -----------------------------------------------------------------------------
#define GBK_FLOAT_TAPS    12
#define GBK_FLOAT_LEVELS  4

typedef struct {
  int    cursor;
  double tap[GBK_FLOAT_TAPS];
  double dfe;
  double level[GBK_FLOAT_LEVELS];
  double thresh[GBK_FLOAT_LEVELS - 1];
} gbk_float_eq_t;

// Levels -96, -32, 32, 96, thresholds at the midpoints, main tap 1.0 at
// position 2 and no DFE, as the block after reset.
void gbk_float_eq_default(gbk_float_eq_t *eq);

// -----------------------------------------------------------------------------
// MMSE solution
// -----------------------------------------------------------------------------

// Channel seen by the equalizer, for iid PAM4 amplitudes. cursor[l] is the
// pulse (peak 1.0) at (l - main) UI plus the sampling phase, and slope[l]
// its derivative in 1/UI, which turns jitter_ui into noise. gain is the
// sample value of a unit cursor (4 * amplitude_lsb for x = 4c - 126), and
// noise_var the white noise variance of the samples in the same units.
typedef struct {
  const double *cursor;
  const double *slope;
  int           length;
  int           main;
  double        gain;
  double        noise_var;
  double        jitter_ui;
} gbk_float_channel_t;

// Joint MMSE of the FFE taps and the DFE tap for main-cursor position
// cursor, with the default levels as targets. Returns the predicted mean
// square slicer error in y units squared, or a negative value if the
// normal equations are singular.
double gbk_float_mmse(const gbk_float_channel_t *channel, int cursor,
                      gbk_float_eq_t *eq);

// -----------------------------------------------------------------------------
// Receiver
// -----------------------------------------------------------------------------
typedef struct {
  gbk_float_eq_t eq;
  int            precode;
  double         window[GBK_FLOAT_TAPS];
  long           pushed;
  int            last_decision;

  // Result of the last push that gave a decision
  double         y;
  double         slicer;
  int            decision;
  int            bits;
} gbk_float_rx_t;

void gbk_float_reset(gbk_float_rx_t *rx, const gbk_float_eq_t *eq, int precode);

// Takes the next sample x (quarter LSB). Returns 1 and fills y, slicer,
// decision and bits when the symbol P samples back is decided, 0 while the
// FFE fills. The decided symbol lags the pushed sample by eq.cursor.
int gbk_float_push(gbk_float_rx_t *rx, double x);

// -----------------------------------------------------------------------------
// Scoring
// -----------------------------------------------------------------------------
typedef struct {
  long   symbols;
  long   symbol_errors;
  long   bit_errors;
  double signal;
  double error;
} gbk_float_stats_t;

// Scores the last decision against the transmitted level index and data
// bits. The slicer error is taken against the transmitted level, so the
// SNR does not depend on the decisions being right.
void gbk_float_score(gbk_float_stats_t *stats, const gbk_float_rx_t *rx,
                     int tx_level, int tx_bits);

// 10 log10 of the mean square level over the mean square slicer error
double gbk_float_snr_db(const gbk_float_stats_t *stats);

// Symbol error ratio of PAM4 with Gray coding at a given slicer SNR, for
// Gaussian noise, as a cross-check of measured counts.
double gbk_float_ser_gauss(double snr_db);

#ifdef __cplusplus
}
#endif

#endif
