// =============================================================================
// gbk_ref_mlse.h : fixed-point MLSE and full-length Viterbi of the model
// =============================================================================
//
// Decisions are level indices 0..3, y and the levels are in y units, alpha
// has six fraction bits, as in the interface datasheet. Every argument is an
// int, so the scalar calls work through DPI-C as they are.

#ifndef GBK_REF_MLSE_H
#define GBK_REF_MLSE_H

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define GBK_MLSE_STATES  4
#define GBK_MLSE_REFS    (GBK_MLSE_STATES * GBK_MLSE_STATES)
#define GBK_MLSE_BLOCK   16

// The design's window is 16 and 16. Shorter spans are for make
// mlse-window-short only, which shows that the full-length check sees them.
#ifndef GBK_MLSE_WARMUP
#define GBK_MLSE_WARMUP  16
#endif
#ifndef GBK_MLSE_TAIL
#define GBK_MLSE_TAIL    16
#endif

// -----------------------------------------------------------------------------
// Arithmetic on arrays
// -----------------------------------------------------------------------------

// The 16 branch references, ref[4 * cur + prev] for level index cur of the
// symbol and prev of the symbol before it.
void gbk_mlse_refs(const int *levels, int alpha, int *ref);

// Branch metric of sample y against one reference.
long long gbk_mlse_metric(int y, int ref);

// Windowed detector of one word of count symbols (a multiple of 16). prev
// holds the last 16 samples of the previous word and next the first 16 of
// the next word, or NULL where that neighbour gives no span. Writes count
// decisions.
void gbk_mlse_word(int count, const int *prev, const int *cur, const int *next,
                   const int *ref, int *dec);

// -----------------------------------------------------------------------------
// Full-length Viterbi
// -----------------------------------------------------------------------------
// One sequence at a time: start, push every sample in order, finish, then
// read the decisions. The detector of the datasheet runs over the whole
// sequence, with equal metrics at both ends. A decision is the lowest level
// index with the least sum of forward and backward metric, as in the
// windowed detector. The traceback from the best end state is kept beside
// it, and at every symbol its state must reach that least sum.

void gbk_mlse_full_start(int levels0, int levels1, int levels2, int levels3, int alpha);
void gbk_mlse_full_push(int y);
void gbk_mlse_full_finish(void);
int gbk_mlse_full_dec(int index);
int gbk_mlse_full_length(void);

// State on the traceback path, and whether several states share the least
// sum at a symbol
int gbk_mlse_full_path(int index);
int gbk_mlse_full_tied(int index);

// Symbols with a tie, and symbols where the traceback path misses the least
// sum, which is a fault of the model
int gbk_mlse_full_ties(void);
int gbk_mlse_full_off_best(void);

// -----------------------------------------------------------------------------
// Words the cycle model decided with the detector
// -----------------------------------------------------------------------------
// Counts since the program started: every MLSE word, those without a
// previous or a next word that counts, and those with a neighbour of
// another set.
#define GBK_MLSE_WORDS        0
#define GBK_MLSE_PREV_ABSENT  1
#define GBK_MLSE_NEXT_ABSENT  2
#define GBK_MLSE_OTHER_SET    3
#define GBK_MLSE_COUNTS       4

unsigned long long gbk_ref_mlse_count(int kind);

// -----------------------------------------------------------------------------
// Scalar access for DPI-C
// -----------------------------------------------------------------------------
// Sample m of the window, m = -16 .. count + 15, symbol 0 of the word at 0.
void gbk_mlse_dpi_set_y(int m, int y);
void gbk_mlse_dpi_set_set(int levels0, int levels1, int levels2, int levels3, int alpha);
void gbk_mlse_dpi_set_ref(int cur, int prev, int ref);
void gbk_mlse_dpi_run(int count, int prev_valid, int next_valid);
int gbk_mlse_dpi_dec(int symbol);

#ifdef __cplusplus
}
#endif

#endif
