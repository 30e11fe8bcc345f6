// =============================================================================
// gbk_float_stream.c : float twin on the testbench's channel stream
// =============================================================================

#include <string.h>

#include "gbk_chan.h"
#include "gbk_float.h"
#include "gbk_meas.h"

// C linkage also when the simulator compiles this file as C++, because the
// testbench imports these functions through DPI-C
#ifdef __cplusplus
extern "C" {
#endif

#define LEVEL_RING 1024
#define COUNT_RING 256

static struct {
  gbk_float_rx_t rx;
  int            ready;
  int            cursor;
  long long      pushed;
  long long      words;
  int            level[LEVEL_RING];
  long long      symbols;
  long long      errors;
  long long      word_symbols[COUNT_RING];
  long long      word_errors[COUNT_RING];
} twin;

// -----------------------------------------------------------------------------
// Equalizer choice
// -----------------------------------------------------------------------------
int gbk_float_stream_start(double amplitude, double noise, double jitter) {
  gbk_meas_link_t   link;
  gbk_meas_search_t search = {GBK_MEAS_ANY, -1, 0.0};
  gbk_float_eq_t    eq;
  int               offset = GBK_MEAS_ANY;

  memset(&twin, 0, sizeof twin);
  gbk_meas_defaults(&link, 0.0);
  link.amplitude = amplitude;
  link.noise     = noise;
  link.jitter    = jitter;
  if (gbk_meas_choose(&link, &search, &offset, &eq) <= 0.0) return GBK_MEAS_ANY;

  gbk_float_reset(&twin.rx, &eq, 0);
  twin.cursor = eq.cursor;
  twin.ready  = 1;
  return offset;
}

int gbk_float_stream_cursor(void) { return twin.cursor; }

// -----------------------------------------------------------------------------
// Per cycle
// -----------------------------------------------------------------------------
// Every sample of the channel's current word, in stream order. A decision
// lags its sample by the cursor, so it is scored against the level kept
// that many samples back.
void gbk_float_stream_word(int symbols) {
  if (!twin.ready) return;
  for (int i = 0; i < symbols; i++) {
    twin.level[twin.pushed % LEVEL_RING] = gbk_chan_tx_level(i);
    twin.pushed++;
    if (gbk_float_push(&twin.rx, 4.0 * gbk_chan_code(i) - 126.0)) {
      long long n = twin.pushed - 1 - twin.cursor;
      twin.symbols++;
      twin.errors += twin.rx.decision != twin.level[n % LEVEL_RING];
    }
  }
  twin.word_symbols[twin.words % COUNT_RING] = twin.symbols;
  twin.word_errors[twin.words % COUNT_RING]  = twin.errors;
  twin.words++;
}

// Totals as they stood lag words ago, so that a caller can line them up
// with the words now leaving the design. A lag beyond the ring gives -1.
void gbk_float_stream_counts(int lag, long long *symbols, long long *errors) {
  long long word = twin.words - 1 - lag;
  *symbols = lag < 0 || lag >= COUNT_RING ? -1 : 0;
  *errors  = 0;
  if (*symbols < 0 || word < 0) return;
  *symbols = twin.word_symbols[word % COUNT_RING];
  *errors  = twin.word_errors[word % COUNT_RING];
}

#ifdef __cplusplus
}
#endif
