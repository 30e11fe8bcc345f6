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

// Close cycle of the window that last became full and whether it is kept,
// -1 while a window is counting
int64_t gbk_ref_cal_close_cycle(void);
int gbk_ref_cal_window_kept(void);

// Judged windows (loops 0 and 1) or counted updates (loop 2) in the current
// settle block, -1 while the next one is left out of the test
int gbk_ref_cal_block_position(int loop);

// Settled bit written at the end of this cycle, -1 when none is due
int gbk_ref_cal_settle_due(int loop);

// Cycle of the skew update in flight, -1 when none is
int64_t gbk_ref_cal_skew_update_cycle(void);

#ifdef __cplusplus
}
#endif

#endif
