// =============================================================================
// gbk_ref_mlse_word.c : MLSE words of the cycle model
// =============================================================================

#include "gbk_ref.h"
#include "gbk_ref_int.h"
#include "gbk_ref_mlse.h"

#include <stddef.h>
#include <stdint.h>

// -----------------------------------------------------------------------------
// Detector of the cycle model
// -----------------------------------------------------------------------------
static const word_t *counted_word(uint64_t cycle) {
  const word_t *w = &gbk_m.ring[cycle % RING];
  return (w->present && w->cycle == cycle && w->alive) ? w : NULL;
}

// FFE outputs of a word as the FFE delivered them, with its own set
static void word_ffe(const word_t *w, int *y) {
  const word_t *prev = w->cycle > 0 ? counted_word(w->cycle - 1) : NULL;
  const word_t *next = counted_word(w->cycle + 1);
  gbk_ref_ffe(gbk_m.symbols, prev ? prev->z : NULL, w->z, next ? next->z : NULL, w->set.tap,
              w->set.cursor, y);
}

static unsigned long long word_count[GBK_MLSE_COUNTS];

unsigned long long gbk_ref_mlse_count(int kind) {
  return (kind >= 0 && kind < GBK_MLSE_COUNTS) ? word_count[kind] : 0;
}

// Neighbours' spans are taken with the word's own references
void gbk_ref_mlse_decide(const word_t *w, const int *y, int *dec) {
  const word_t *prev = w->cycle > 0 ? counted_word(w->cycle - 1) : NULL;
  const word_t *next = counted_word(w->cycle + 1);
  int prev_y[MAX_SYMBOLS];
  int next_y[MAX_SYMBOLS];
  int ref[GBK_MLSE_REFS];

  word_count[GBK_MLSE_WORDS]++;
  if (!prev) word_count[GBK_MLSE_PREV_ABSENT]++;
  if (!next) word_count[GBK_MLSE_NEXT_ABSENT]++;
  if ((prev && prev->set_id != w->set_id) || (next && next->set_id != w->set_id))
    word_count[GBK_MLSE_OTHER_SET]++;

  if (prev) word_ffe(prev, prev_y);
  if (next) word_ffe(next, next_y);
  gbk_mlse_refs(w->set.level, w->set.alpha, ref);
  gbk_mlse_word(gbk_m.symbols, prev ? prev_y + gbk_m.symbols - GBK_MLSE_WARMUP : NULL, y,
                next ? next_y : NULL, ref, dec);
}
