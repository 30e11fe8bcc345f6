// =============================================================================
// gbk_ref_int.h : state of the reference model, shared by its unit files
// =============================================================================

#ifndef GBK_REF_INT_H
#define GBK_REF_INT_H

#include <stdint.h>

// C linkage also when the simulator compiles the model as C++, because the
// testbench imports some of these functions through DPI-C
#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define MAX_SYMBOLS      128
#define MAX_INTERLEAVES  (MAX_SYMBOLS / 2)
#define FFE_TAPS         12
#define LEVELS           4
#define THRESHOLDS       3
#define LATENCY_BASE     11
#define LATENCY_MLSE     18
#define RING             32
#define CLIP_STAGES      1
#define ID_VALUE         0x47424B01u
#define IRQ_CLIP         0x001u
#define IRQ_MASK         0x1FFu
#define SEQ_PHASES       7

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  int tap[FFE_TAPS];
  int cursor;
  int dfe_tap;
  int level[LEVELS];
  int thresh[THRESHOLDS];
  int alpha;
  int precode;
  int mlse_en;
  int thresh_prog;
} coef_set_t;

typedef struct {
  uint64_t   cycle;
  int        present;
  int        valid;
  int        alive;
  int        z[MAX_SYMBOLS];
  coef_set_t set;
  int        set_id;
} word_t;

typedef struct {
  int      soft_reset_ctrl;
  int      soft_reset_copy;
  int      soft_reset;
  uint32_t irq_status;
  uint32_t irq_enable;

  coef_set_t shadow;
  coef_set_t active;
  int        set_id;
  int        commit_mask;
  coef_set_t commit_set;

  uint32_t cal_ctrl;
  uint32_t cal_window;
  uint32_t cal_gain;
  uint32_t cal_floor;
  uint32_t cal_skew_gear;
  uint32_t cal_bound;
  int      trim[3][MAX_INTERLEAVES];
  int      trim_out[3][MAX_INTERLEAVES];
  uint32_t trim_owner_prev;
  int      trim_write;
  int      trim_write_kinds;
  int      trim_write_value[3];
  int      res_offset[MAX_INTERLEAVES];
  int      res_gain[MAX_INTERLEAVES];
  uint64_t clip;

  uint32_t cdr_ctrl;
  int      pi_code;
  uint32_t cdr_lock;
  uint32_t cdr_fd;
  uint32_t cdr_settle;

  uint32_t adapt_ctrl;
  uint32_t adapt_step;
  uint32_t adapt_floor;
  uint32_t adapt_track;
  uint32_t adapt_gear;
  uint32_t adapt_settle;
  int      adapt_restart;
  uint32_t adapt_holds;
  uint32_t adapt_burst;
  uint32_t adapt_hold;

  uint32_t mon_ctrl;
  uint32_t mon_lol;

  uint32_t seq_ctrl;
  uint32_t seq_timeout[SEQ_PHASES];

  int irq;
} regs_t;

typedef struct {
  int       valid;
  int       sym[MAX_SYMBOLS];
  int       y[MAX_SYMBOLS];
  int       dec[MAX_SYMBOLS];
  int       set_id;
  uint64_t  word_cycle;
} output_t;

typedef struct {
  int      symbols;
  int      interleaves;
  int      has_mlse;
  int      has_monitor;
  int      latency;
  uint64_t cycle;

  int adc[MAX_SYMBOLS];

  int      apb_valid;
  int      apb_write;
  unsigned apb_addr;
  uint32_t apb_wdata;
  int      apb_strb;
  int      pslverr;

  int      setup_valid;
  int      setup_write;
  unsigned setup_addr;
  uint32_t setup_rdata;
  int      setup_slverr;
  uint32_t resp_rdata;
  int      resp_slverr;

  regs_t   r;
  word_t   ring[RING];
  uint64_t clip_pipe[CLIP_STAGES];
  int      dfe_carry;
  int      sym_carry;
  output_t out;
} model_t;

// The one model instance, shared by the unit files of the model
extern model_t gbk_m;

// MLSE decisions of a word being delivered, from its FFE outputs y
void gbk_ref_mlse_decide(const word_t *w, const int *y, int *dec);

// Read value of a register in the current cycle, 0 for an unmapped address
uint32_t gbk_ref_reg_value(unsigned addr);

#ifdef __cplusplus
}
#endif

#endif
