// =============================================================================
// gbk_ref_mlse.c : windowed MLSE and full-length Viterbi of the model
// =============================================================================

#include "gbk_ref_mlse.h"
#include "gbk_ref_int.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define STATES   GBK_MLSE_STATES
#define BLOCK    GBK_MLSE_BLOCK
#define WARMUP   GBK_MLSE_WARMUP
#define TAIL     GBK_MLSE_TAIL
#define SPAN     (WARMUP + BLOCK + TAIL)

// Error magnitude clamp of the branch metric
#define METRIC_ERROR_MAX 127

// -----------------------------------------------------------------------------
// Arithmetic helpers
// -----------------------------------------------------------------------------
static int64_t asr(int64_t v, int n) {
  int64_t d = (int64_t)1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

// -----------------------------------------------------------------------------
// References and branch metrics
// -----------------------------------------------------------------------------
void gbk_mlse_refs(const int *levels, int alpha, int *ref) {
  for (int cur = 0; cur < STATES; cur++)
    for (int prev = 0; prev < STATES; prev++)
      ref[STATES * cur + prev] =
          levels[cur] + (int)asr((int64_t)alpha * levels[prev] + 32, 6);
}

long long gbk_mlse_metric(int y, int ref) {
  int64_t e = (int64_t)y - ref;
  if (e < 0) e = -e;
  if (e > METRIC_ERROR_MAX) e = METRIC_ERROR_MAX;
  return e * e;
}

// -----------------------------------------------------------------------------
// Windowed detector
// -----------------------------------------------------------------------------
// next[cur] = min over prev of (metric[prev] + branch of symbol y)
static void forward_step(const int64_t *metric, int y, const int *ref, int64_t *next) {
  for (int cur = 0; cur < STATES; cur++) {
    int64_t best = 0;
    for (int prev = 0; prev < STATES; prev++) {
      int64_t v = metric[prev] + gbk_mlse_metric(y, ref[STATES * cur + prev]);
      if (prev == 0 || v < best) best = v;
    }
    next[cur] = best;
  }
}

// earlier[prev] = min over cur of (branch of symbol y + later[cur])
static void backward_step(const int64_t *later, int y, const int *ref, int64_t *earlier) {
  for (int prev = 0; prev < STATES; prev++) {
    int64_t best = 0;
    for (int cur = 0; cur < STATES; cur++) {
      int64_t v = gbk_mlse_metric(y, ref[STATES * cur + prev]) + later[cur];
      if (cur == 0 || v < best) best = v;
    }
    earlier[prev] = best;
  }
}

// One block: samples win[0..SPAN-1], the block at WARMUP..WARMUP+BLOCK-1.
// first and last bound the samples that take part (a missing span).
static void block_decide(const int *win, int first, int last, const int *ref, int *dec) {
  int64_t forward[BLOCK][STATES];
  int64_t metric[STATES] = {0, 0, 0, 0};
  int64_t next[STATES];

  for (int m = first; m < WARMUP + BLOCK; m++) {
    forward_step(metric, win[m], ref, next);
    memcpy(metric, next, sizeof metric);
    if (m >= WARMUP) memcpy(forward[m - WARMUP], metric, sizeof metric);
  }

  memset(metric, 0, sizeof metric);
  for (int m = last; m >= WARMUP; m--) {
    int n = m - WARMUP;
    if (m < WARMUP + BLOCK) {
      int best = 0;
      for (int s = 1; s < STATES; s++)
        if (forward[n][s] + metric[s] < forward[n][best] + metric[best]) best = s;
      dec[n] = best;
    }
    if (m > WARMUP) {
      backward_step(metric, win[m], ref, next);
      memcpy(metric, next, sizeof metric);
    }
  }
}

void gbk_mlse_word(int count, const int *prev, const int *cur, const int *next,
                   const int *ref, int *dec) {
  for (int start = 0; start < count; start += BLOCK) {
    int win[SPAN];
    int first = 0;
    int last = SPAN - 1;
    for (int m = 0; m < SPAN; m++) {
      int n = start - WARMUP + m;
      if (n < 0) {
        win[m] = prev ? prev[WARMUP + n] : 0;
        if (!prev) first = m + 1;
      } else if (n < count) {
        win[m] = cur[n];
      } else {
        win[m] = next ? next[n - count] : 0;
        if (!next && last == SPAN - 1) last = m - 1;
      }
    }
    block_decide(win, first, last, ref, &dec[start]);
  }
}

// -----------------------------------------------------------------------------
// Full-length Viterbi
// -----------------------------------------------------------------------------
// Forward metrics are kept after each symbol, less their least, so that the
// decisions can take the datasheet's tie rule from a backward pass. The
// spread of the kept metrics never exceeds one branch metric.
#define FULL_TIED     1
#define FULL_OFF_BEST 2

static struct {
  int       ref[GBK_MLSE_REFS];
  int64_t   metric[STATES];
  int      *y;
  uint16_t *forward;
  uint8_t  *survivor;
  uint8_t  *path;
  uint8_t  *dec;
  uint8_t  *flag;
  int       length;
  int       capacity;
  int       ties;
  int       off_best;
} full;

void gbk_mlse_full_start(int levels0, int levels1, int levels2, int levels3, int alpha) {
  int levels[STATES] = {levels0, levels1, levels2, levels3};
  gbk_mlse_refs(levels, alpha, full.ref);
  memset(full.metric, 0, sizeof full.metric);
  full.length = 0;
  full.ties = 0;
  full.off_best = 0;
}

static void *grow(void *p, size_t size) {
  p = realloc(p, size);
  if (!p) abort();
  return p;
}

// Survivor byte: previous state of cur in bits 2cur+1:2cur
void gbk_mlse_full_push(int y) {
  int64_t next[STATES];
  uint8_t survivor = 0;
  int64_t least = 0;

  if (full.length == full.capacity) {
    size_t n;
    full.capacity = full.capacity ? 2 * full.capacity : 1 << 16;
    n = (size_t)full.capacity;
    full.y = (int *)grow(full.y, n * sizeof *full.y);
    full.forward = (uint16_t *)grow(full.forward, n * STATES * sizeof *full.forward);
    full.survivor = (uint8_t *)grow(full.survivor, n);
    full.path = (uint8_t *)grow(full.path, n);
    full.dec = (uint8_t *)grow(full.dec, n);
    full.flag = (uint8_t *)grow(full.flag, n);
  }

  for (int cur = 0; cur < STATES; cur++) {
    int best_prev = 0;
    int64_t best = 0;
    for (int prev = 0; prev < STATES; prev++) {
      int64_t v = full.metric[prev] + gbk_mlse_metric(y, full.ref[STATES * cur + prev]);
      if (prev == 0 || v < best) {
        best = v;
        best_prev = prev;
      }
    }
    next[cur] = best;
    survivor |= (uint8_t)(best_prev << (2 * cur));
    if (cur == 0 || best < least) least = best;
  }

  // Subtracting the least metric keeps the values small and changes no choice
  for (int s = 0; s < STATES; s++) {
    full.metric[s] = next[s] - least;
    if (full.metric[s] > UINT16_MAX) abort();
    full.forward[STATES * full.length + s] = (uint16_t)full.metric[s];
  }
  full.y[full.length] = y;
  full.survivor[full.length++] = survivor;
}

// The traceback gives one best path. The decisions come from the least sum
// of forward and backward metric at each symbol, lowest level index on a tie,
// and the path must reach that least sum at every symbol.
void gbk_mlse_full_finish(void) {
  int64_t backward[STATES] = {0, 0, 0, 0};
  int64_t earlier[STATES];
  int state = 0;

  for (int s = 1; s < STATES; s++)
    if (full.metric[s] < full.metric[state]) state = s;
  for (int n = full.length - 1; n >= 0; n--) {
    full.path[n] = (uint8_t)state;
    state = (full.survivor[n] >> (2 * state)) & 3;
  }

  for (int n = full.length - 1; n >= 0; n--) {
    const uint16_t *forward = &full.forward[STATES * n];
    int64_t least = 0;
    int best = 0;
    int tied = 0;
    for (int s = 0; s < STATES; s++) {
      int64_t total = forward[s] + backward[s];
      if (s == 0 || total < least) {
        least = total;
        best = s;
        tied = 0;
      } else if (total == least) {
        tied = 1;
      }
    }
    full.dec[n] = (uint8_t)best;
    full.flag[n] = (uint8_t)(tied ? FULL_TIED : 0);
    if (forward[full.path[n]] + backward[full.path[n]] != least) full.flag[n] |= FULL_OFF_BEST;
    full.ties += tied;
    full.off_best += (full.flag[n] & FULL_OFF_BEST) != 0;

    if (n > 0) {
      backward_step(backward, full.y[n], full.ref, earlier);
      least = earlier[0];
      for (int s = 1; s < STATES; s++)
        if (earlier[s] < least) least = earlier[s];
      for (int s = 0; s < STATES; s++) backward[s] = earlier[s] - least;
    }
  }
}

int gbk_mlse_full_dec(int index) {
  return (index >= 0 && index < full.length) ? full.dec[index] : 0;
}

int gbk_mlse_full_path(int index) {
  return (index >= 0 && index < full.length) ? full.path[index] : 0;
}

int gbk_mlse_full_tied(int index) {
  return (index >= 0 && index < full.length) ? (full.flag[index] & FULL_TIED) != 0 : 0;
}

int gbk_mlse_full_ties(void) { return full.ties; }

int gbk_mlse_full_off_best(void) { return full.off_best; }

int gbk_mlse_full_length(void) { return full.length; }

// -----------------------------------------------------------------------------
// Scalar access for DPI-C
// -----------------------------------------------------------------------------
static struct {
  int y[WARMUP + MAX_SYMBOLS + TAIL];
  int ref[GBK_MLSE_REFS];
  int dec[MAX_SYMBOLS];
} dpi;

void gbk_mlse_dpi_set_y(int m, int y) {
  if (m >= -WARMUP && m < MAX_SYMBOLS + TAIL) dpi.y[m + WARMUP] = y;
}

void gbk_mlse_dpi_set_set(int levels0, int levels1, int levels2, int levels3, int alpha) {
  int levels[STATES] = {levels0, levels1, levels2, levels3};
  gbk_mlse_refs(levels, alpha, dpi.ref);
}

void gbk_mlse_dpi_set_ref(int cur, int prev, int ref) {
  if (cur >= 0 && cur < STATES && prev >= 0 && prev < STATES) dpi.ref[STATES * cur + prev] = ref;
}

void gbk_mlse_dpi_run(int count, int prev_valid, int next_valid) {
  if (count < BLOCK || count > MAX_SYMBOLS || count % BLOCK) abort();
  gbk_mlse_word(count, prev_valid ? dpi.y : NULL, dpi.y + WARMUP,
                next_valid ? dpi.y + WARMUP + count : NULL, dpi.ref, dpi.dec);
}

int gbk_mlse_dpi_dec(int symbol) {
  return (symbol >= 0 && symbol < MAX_SYMBOLS) ? dpi.dec[symbol] : 0;
}
