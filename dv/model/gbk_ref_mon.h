// =============================================================================
// gbk_ref_mon.h : link monitor of the reference model
// =============================================================================

#ifndef GBK_REF_MON_H
#define GBK_REF_MON_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Power-up and hard reset
void gbk_mon_reset(void);

// The edge that ends the current cycle, for the monitor and the sequencer,
// after the words of this cycle are captured and killed by a reset and the
// next output word is formed, and before calibration, the CDR and adaptation
// step and the register file takes this cycle's APB write.
// hard and soft are the resets in force this cycle.
void gbk_mon_clock(int hard, int soft);

// Read value of a monitor status, counter or histogram address
uint32_t gbk_mon_read(unsigned addr);

// MON_STATUS.LOL, also STATUS bit 4
int gbk_mon_lol(void);

// Interrupt causes of the monitor and the sequencer raised in the cycle
// just closed
uint32_t gbk_mon_irq_events(void);

// Sequencer: the enables and freeze bits it drives, applied after the
// register file takes this cycle's APB write; returns the commit mask of its
// MLSE switch-on. SEQ_STATUS and STATUS bits 1 and 2.
int gbk_seq_drive(void);
uint32_t gbk_seq_status(void);
int gbk_seq_busy(void);
int gbk_seq_done(void);

#ifdef __cplusplus
}
#endif

#endif
