// =============================================================================
// gbk_ref_cal.h : calibration estimators of the reference model
// =============================================================================

#ifndef GBK_REF_CAL_H
#define GBK_REF_CAL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Hooks of the cycle model
// -----------------------------------------------------------------------------

// Power-up and hard reset
void gbk_cal_reset(void);

// The edge that ends the current cycle, before the register file takes this
// cycle's APB write. soft is the soft reset in force this cycle.
void gbk_cal_clock(int soft);

// CAL_STATUS read value, and its write-one-to-clear bits
uint32_t gbk_cal_status(void);
void gbk_cal_status_clear(uint32_t bits);

// IRQ_STATUS bits raised at the edge just closed
uint32_t gbk_cal_irq_events(void);

// -----------------------------------------------------------------------------
// Window position, for placing stimulus in tests
// -----------------------------------------------------------------------------

// Cycles since the running window began, and cycles until it ends; -1 when
// no window runs.
int gbk_ref_cal_window_age(void);
int gbk_ref_cal_window_left(void);

#ifdef __cplusplus
}
#endif

#endif
