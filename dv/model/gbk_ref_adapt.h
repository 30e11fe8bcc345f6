// =============================================================================
// gbk_ref_adapt.h : sign-sign LMS adaptation of the reference model
// =============================================================================

#ifndef GBK_REF_ADAPT_H
#define GBK_REF_ADAPT_H

#include <stdint.h>

#include "gbk_ref_int.h"

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Hooks of the cycle model
// -----------------------------------------------------------------------------

// Power-up and hard reset
void gbk_adapt_reset(void);

// The edge that ends the current cycle, after the words of this cycle are
// captured and killed by a reset, and before the register file takes this
// cycle's APB write. hard and soft are the resets in force this cycle.
void gbk_adapt_clock(int hard, int soft);

// A word being delivered, with its valid neighbours (NULL otherwise), its
// FFE outputs and its selected decisions
void gbk_adapt_deliver(const word_t *w, const word_t *prev, const word_t *next, const int *y,
                       const int *r);

// After the APB write of this cycle. commit is the mask of a COMMIT write
// completing this cycle, merging the mask that merges into the active set at
// this edge. Writes the update into the active set and returns the groups
// it names.
int gbk_adapt_commit(int commit, int merging);

// ADAPT_STATUS read value, and its write-one-to-clear bits
uint32_t gbk_adapt_status(void);
void gbk_adapt_status_clear(uint32_t bits);

// ADAPT_PHASE read value: loops in a burst in bits 3:0, in a hold in bits 7:4
uint32_t gbk_adapt_track_status(void);

// IRQ_STATUS bits raised at the edge just closed
uint32_t gbk_adapt_irq_events(void);

// -----------------------------------------------------------------------------
// Views for tests
// -----------------------------------------------------------------------------

// Levels (which 0..3) and DFE tap (which 4) of the set of the word now on
// the output
int gbk_ref_adapt_out_coef(int which);

// Counts since power-up: updates applied (0), captures abandoned (1),
// updates in which a coefficient reached a limit (2), captures (3), updates
// that named a group (4), bursts ended with held values (5), hold updates
// of the loops (6), cycles with a capture held back, captures abandoned and
// writes dropped while the CDR was enabled and unlocked (7), and coefficient
// writes dropped by a commit (8)
unsigned long long gbk_ref_adapt_count(int kind);

// Hidden fraction of a coefficient: FFE taps 0..11, DFE 12, alpha 13,
// levels 14..17
int gbk_ref_adapt_fraction(int index);

// Whether a capture is in flight, and its update cycle U
int gbk_ref_adapt_in_flight(void);
unsigned long long gbk_ref_adapt_update_cycle(void);

// Capture cycle u of the capture in flight, or of the last one
unsigned long long gbk_ref_adapt_capture_cycle(void);

#ifdef __cplusplus
}
#endif

#endif
