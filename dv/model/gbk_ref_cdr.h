// =============================================================================
// gbk_ref_cdr.h : clock recovery of the reference model
// =============================================================================

#ifndef GBK_REF_CDR_H
#define GBK_REF_CDR_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Hooks of the cycle model
// -----------------------------------------------------------------------------

// Power-up and hard reset
void gbk_cdr_reset(void);

// The edge that ends the current cycle, after the words of this cycle are
// captured and killed by a reset, and before the register file takes this
// cycle's APB write. hard and soft are the resets in force this cycle.
void gbk_cdr_clock(int hard, int soft);

// Code on o_pi_code and the PI_CODE read value, the phase register's code in
// every cycle. The register takes the live code in every enabled cycle and
// in the first one after the loop is turned off, when the phase holds, and
// the phase register takes the register's code in every later disabled one.
int gbk_cdr_pi_code(void);

// Whether a PI_CODE write completing in the cycle just clocked is taken,
// false in every enabled cycle and in the first cycle with EN clear after one
int gbk_cdr_pi_code_open(void);

// CDR_STATUS.LOCKED, also STATUS.3
int gbk_cdr_locked(void);

// LOCKED as it was in the cycle whose edge gbk_cdr_clock just took, for the
// units clocked after the CDR
int gbk_cdr_locked_cycle(void);

// Read value of PI_CODE, CDR_PHASE, CDR_FREQ or CDR_STATUS; 0 for other
// addresses
uint32_t gbk_cdr_read(unsigned addr);

// Write-one-to-clear bits of CDR_STATUS
void gbk_cdr_status_clear(uint32_t bits);

// IRQ_STATUS bits raised at the edge just closed
uint32_t gbk_cdr_irq_events(void);

// Detector outputs of the word whose sum was registered for the edge just
// closed, whether or not the loop is on: the scaled sum D, the ambiguous
// count A and whether the word came through without a reset
void gbk_cdr_probe(long long *sum, int *ambiguous, int *used);

#ifdef __cplusplus
}
#endif

#endif
