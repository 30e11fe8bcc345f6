// =============================================================================
// gbk_regs_pkg.sv : register identifiers, field layouts and unit status
// =============================================================================

package gbk_regs_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Decoded register select
  // ---------------------------------------------------------------------------
  localparam int REG_INDEX_BITS = 6;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CAP,
    REG_COMMIT,
    REG_SET_ID,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_CFG,
    REG_FFE_TAP,
    REG_FFE_CURSOR,
    REG_DFE_TAP,
    REG_LEVELS,
    REG_THRESH,
    REG_ALPHA,
    REG_MODE,
    REG_ACT_FFE_TAP,
    REG_ACT_FFE_CURSOR,
    REG_ACT_DFE_TAP,
    REG_ACT_LEVELS,
    REG_ACT_THRESH,
    REG_ACT_ALPHA,
    REG_ACT_MODE,
    REG_CAL_STATUS,
    REG_CDR_PHASE,
    REG_CDR_FREQ,
    REG_CDR_STATUS,
    REG_ADAPT_STATUS,
    REG_ADAPT_PHASE,
    REG_MON_MSE,
    REG_MON_STATUS,
    REG_MON_BITS_LO,
    REG_MON_BITS_HI,
    REG_MON_BERR_LO,
    REG_MON_BERR_HI,
    REG_MON_SERR_LO,
    REG_MON_SERR_HI,
    REG_MON_HIST,
    REG_SEQ_STATUS,
    REG_TRIM,
    REG_RES,
    REG_CLIP
  } reg_e;

  // Register and entry within an array (tap, interleave, bin, phase or plain
  // register number for REG_CFG)
  typedef struct packed {
    reg_e                      id;
    logic [REG_INDEX_BITS-1:0] index;
  } reg_sel_t;

  // Fields of a coefficient set, laid out alike in the shadow and active views
  typedef enum logic [2:0] {
    FIELD_FFE_TAP,
    FIELD_FFE_CURSOR,
    FIELD_DFE_TAP,
    FIELD_LEVELS,
    FIELD_THRESH,
    FIELD_ALPHA,
    FIELD_MODE
  } set_field_e;

  // ---------------------------------------------------------------------------
  // Field positions used by the register file
  // ---------------------------------------------------------------------------
  localparam int SOFT_RESET_BIT = 0;

  localparam int CAL_OFS_EN_BIT = 0;
  localparam int CAL_GAIN_EN_BIT = 1;
  localparam int CAL_SKEW_EN_BIT = 2;
  localparam int WIN_LOG2_LSB = 0;
  localparam int SUB_LOG2_LSB = 4;
  localparam int LOG2_BITS = 4;
  localparam int WIN_LOG2_MIN = 8;
  localparam int SUB_LOG2_MIN = 4;
  localparam int CDR_EN_BIT = 0;
  localparam int ADAPT_EN_BIT = 0;
  localparam int N_LOG2_LSB = 4;
  localparam int N_LOG2_MIN = 3;
  localparam int SETTLE_LOG2_LSB = 16;
  localparam int SETTLE_LOG2_MIN = 1;
  localparam int SETTLE_LOG2_MAX = 12;
  localparam int RESTART_LSB = 16;

  localparam int MODE_PRECODE_BIT = 0;
  localparam int MODE_MLSE_EN_BIT = 1;
  localparam int MODE_THRESH_BIT = 2;

  localparam int TRIM_OFFSET_LSB = 0;
  localparam int TRIM_GAIN_LSB = 8;
  localparam int TRIM_DELAY_LSB = 16;
  localparam int RES_OFFSET_LSB = 0;
  localparam int RES_GAIN_LSB = 16;

  localparam int CLIP_WORD_BITS = 32;

  localparam int CAL_LOOPS = 3;
  localparam int CAL_SAT_LSB = 8;
  localparam int CDR_SAT_BIT = 8;
  localparam int CDR_SLIP_BIT = 9;
  localparam int CDR_SUM_SAT_BIT = 10;
  localparam int CDR_STEPS_SAT_BIT = 11;
  localparam int ADAPT_LIMIT_BIT = 16;
  localparam int ADAPT_TRACKING_LSB = 20;
  localparam int ADAPT_SETTLED_LSB = 24;
  localparam int SEQ_DONE_LSB = 8;
  localparam int SEQ_TIMEOUT_LSB = 16;
  localparam int COUNTER_BITS = 48;
  localparam int HIST_BITS = 16;
  localparam int HIST_ENTRIES = LEVELS * MON_HIST_BINS;

  // ---------------------------------------------------------------------------
  // Plain read-write registers, stored as 32-bit words
  // ---------------------------------------------------------------------------
  localparam int CFG_CTRL = 0;
  localparam int CFG_IRQ_ENABLE = 1;
  localparam int CFG_PI_CODE = 2;
  localparam int CFG_CAL_CTRL = 3;
  localparam int CFG_CAL_WINDOW = 4;
  localparam int CFG_CAL_GAIN = 5;
  localparam int CFG_CAL_FLOOR = 6;
  localparam int CFG_CDR_CTRL = 7;
  localparam int CFG_CDR_LOCK = 8;
  localparam int CFG_ADAPT_CTRL = 9;
  localparam int CFG_ADAPT_STEP = 10;
  localparam int CFG_ADAPT_FLOOR = 11;
  localparam int CFG_MON_CTRL = 12;
  localparam int CFG_MON_LOL = 13;
  localparam int CFG_SEQ_CTRL = 14;
  localparam int CFG_SEQ_TIMEOUT = 15;
  localparam int CFG_SKEW_GEAR = CFG_SEQ_TIMEOUT + SEQ_PHASES;
  localparam int CFG_CAL_BOUND = CFG_SKEW_GEAR + 1;
  localparam int CFG_ADAPT_TRACK = CFG_CAL_BOUND + 1;
  localparam int CFG_ADAPT_GEAR = CFG_ADAPT_TRACK + 1;
  localparam int CFG_ADAPT_SETTLE = CFG_ADAPT_GEAR + 1;
  localparam int CFG_ADAPT_HOLDS = CFG_ADAPT_SETTLE + 1;
  localparam int CFG_ADAPT_BURST = CFG_ADAPT_HOLDS + 1;
  localparam int CFG_ADAPT_HOLD = CFG_ADAPT_BURST + 1;
  localparam int CFG_CDR_FD = CFG_ADAPT_HOLD + 1;
  localparam int CFG_CDR_SETTLE = CFG_CDR_FD + 1;
  localparam int CFG_REGS = CFG_CDR_SETTLE + 1;

  typedef logic [APB_DATA_BITS-1:0] word_t;

  typedef struct packed {
    word_t bits;
    word_t reset;
  } cfg_spec_t;

  // ADAPT_FLOOR resets to one transition for every eight symbols, a floor
  // that a word of any width can meet
  function automatic word_t adapt_floor_reset(int symbols);
    return word_t'(symbols / 8);
  endfunction

  // Phase budgets of a bring-up from reset at 128 symbols
  function automatic word_t seq_timeout_reset(int index);
    case (index - CFG_SEQ_TIMEOUT)
      0:       return 32'h0000_1E00;
      1:       return 32'h0000_2200;
      2:       return 32'h0000_C000;
      3:       return 32'h0000_1100;
      default: return 32'h0001_0000;
    endcase
  endfunction

  // Writable bits and reset value of each plain register
  function automatic cfg_spec_t cfg_spec(int index, int symbols);
    case (index)
      CFG_CTRL:        return '{bits: 32'h0000_0001, reset: 32'h0000_0000};
      CFG_IRQ_ENABLE:  return '{bits: 32'h0000_01FF, reset: 32'h0000_0000};
      CFG_PI_CODE:     return '{bits: 32'h0000_007F, reset: 32'h0000_0000};
      CFG_CAL_CTRL:    return '{bits: 32'h0000_0017, reset: 32'h0000_0010};
      CFG_CAL_WINDOW:  return '{bits: 32'h0000_00FF, reset: 32'h0000_008C};
      CFG_CAL_GAIN:    return '{bits: 32'h0000_0FFF, reset: 32'h0000_0233};
      CFG_CAL_FLOOR:   return '{bits: 32'hFFFF_FFFF, reset: 32'h5000_6000};
      CFG_CDR_CTRL:    return '{bits: 32'h0000_FF0F, reset: 32'h0000_A40E};
      CFG_CDR_LOCK:    return '{bits: 32'hFFFF_FFFF, reset: 32'h02FF_0080};
      CFG_CDR_FD:      return '{bits: 32'h0000_0F7F, reset: 32'h0000_0C45};
      CFG_CDR_SETTLE:  return '{bits: 32'h00FF_FFFF, reset: 32'h0080_0040};
      CFG_ADAPT_CTRL:  return '{bits: 32'h0000_3FF1, reset: 32'h0000_0640};
      CFG_ADAPT_STEP:  return '{bits: 32'h0000_FFFF, reset: 32'h0000_2222};
      CFG_ADAPT_FLOOR: return '{bits: 32'h0000_00FF, reset: adapt_floor_reset(symbols)};
      CFG_ADAPT_TRACK: return '{bits: 32'h0000_FFFF, reset: 32'h0000_0000};
      CFG_ADAPT_GEAR:  return '{bits: 32'h0000_FFFF, reset: 32'h0000_0000};
      CFG_ADAPT_SETTLE: return '{bits: 32'h000F_FFFF, reset: 32'h0007_0200};
      CFG_ADAPT_HOLDS: return '{bits: 32'h0000_000F, reset: 32'h0000_000F};
      CFG_ADAPT_BURST: return '{bits: 32'h0000_FFFF, reset: 32'h0000_6666};
      CFG_ADAPT_HOLD:  return '{bits: 32'h0000_FFFF, reset: 32'h0000_8888};
      CFG_MON_CTRL:    return '{bits: 32'h0000_FF03, reset: 32'h0000_0A00};
      CFG_MON_LOL:     return '{bits: 32'hFFFF_FFFF, reset: 32'hFFFF_FFFF};
      CFG_SEQ_CTRL:    return '{bits: 32'h0000_7F02, reset: 32'h0000_0000};
      CFG_SKEW_GEAR:   return '{bits: 32'h0000_FF0F, reset: 32'h0000_0401};
      CFG_CAL_BOUND:   return '{bits: 32'h00FF_FFFF, reset: 32'h0030_A080};
      // SEQ_TIMEOUT[p]
      default:         return '{bits: 32'h00FF_FFFF, reset: seq_timeout_reset(index)};
    endcase
  endfunction

  function automatic bit cfg_is_monitor(int index);
    return index == CFG_MON_CTRL || index == CFG_MON_LOL;
  endfunction

  // Out-of-range values of a ranged field store the nearest end
  function automatic word_t cfg_clamp(int index, word_t value);
    word_t                 result;
    logic  [LOG2_BITS-1:0] window;
    logic  [LOG2_BITS-1:0] sub;
    logic  [LOG2_BITS-1:0] rate;
    logic  [LOG2_BITS-1:0] settle;
    result = value;
    window = value[WIN_LOG2_LSB+:LOG2_BITS];
    sub    = value[SUB_LOG2_LSB+:LOG2_BITS];
    rate   = value[N_LOG2_LSB+:LOG2_BITS];
    if (window < LOG2_BITS'(WIN_LOG2_MIN)) window = LOG2_BITS'(WIN_LOG2_MIN);
    if (sub < LOG2_BITS'(SUB_LOG2_MIN)) sub = LOG2_BITS'(SUB_LOG2_MIN);
    if (sub > window) sub = window;
    if (rate < LOG2_BITS'(N_LOG2_MIN)) rate = LOG2_BITS'(N_LOG2_MIN);
    settle = value[SETTLE_LOG2_LSB+:LOG2_BITS];
    if (settle < LOG2_BITS'(SETTLE_LOG2_MIN)) settle = LOG2_BITS'(SETTLE_LOG2_MIN);
    if (settle > LOG2_BITS'(SETTLE_LOG2_MAX)) settle = LOG2_BITS'(SETTLE_LOG2_MAX);
    if (index == CFG_CAL_WINDOW) begin
      result[WIN_LOG2_LSB+:LOG2_BITS] = window;
      result[SUB_LOG2_LSB+:LOG2_BITS] = sub;
    end
    if (index == CFG_ADAPT_CTRL) begin
      result[N_LOG2_LSB+:LOG2_BITS] = rate;
    end
    if (index == CFG_ADAPT_SETTLE) begin
      result[SETTLE_LOG2_LSB+:LOG2_BITS] = settle;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Read hits
  // ---------------------------------------------------------------------------
  // Registers that a read address hits, one bit for each identifier. A plain
  // register sets its bit in cfg and the REG_CFG bit.
  localparam int REG_IDS = int'(REG_CLIP) + 1;

  typedef struct packed {
    logic [REG_IDS-1:0]  id;
    logic [CFG_REGS-1:0] cfg;
  } read_hits_t;

  // ---------------------------------------------------------------------------
  // Settings of the units beside the main path, as held in the register file
  // ---------------------------------------------------------------------------
  typedef logic [LOG2_BITS-1:0] shift_t;

  typedef struct packed {
    logic        ofs_en;
    logic        gain_en;
    logic        skew_en;
    logic        gear_en;
    shift_t      win_log2;
    shift_t      sub_log2;
    shift_t      ofs_shift;
    shift_t      gain_shift;
    shift_t      skew_shift;
    logic [15:0] win_floor;
    logic [15:0] sub_floor;
    shift_t      fast_shift;
    logic [7:0]  fast_windows;
    logic [7:0]  ofs_bound;
    logic [7:0]  gain_bound;
    logic [7:0]  skew_bound;
  } cal_cfg_t;

  typedef struct packed {
    logic        en;
    logic        fd_en;
    logic        gear_en;
    logic        dfe_sub;
    shift_t      kp_shift;
    shift_t      ki_shift;
    pi_code_t    pi_code;
    logic [15:0] lock_dwell;
    logic [15:0] lock_limit;
    shift_t      fd_shift;
    logic [2:0]  mean_shift;
    shift_t      ka_shift;
    logic [15:0] mean_limit;
    logic [7:0]  slip;
  } cdr_cfg_t;

  typedef struct packed {
    logic        en;
    logic        prbs_en;
    logic        snapshot;
    logic        clear;
    shift_t      mse_log2;
    shift_t      hist_shift;
    logic [31:0] lol_limit;
  } mon_cfg_t;

  localparam int SEQ_TIMEOUT_BITS = 24;

  // Timeouts padded to a power of two, so that a 3-bit phase index never
  // reads past the array. Entries from SEQ_PHASES up are zero.
  localparam int SEQ_TIMEOUT_SLOTS = 2 ** $clog2(SEQ_PHASES);

  typedef struct packed {
    logic                                               start;
    logic                                               stop_on_timeout;
    logic [SEQ_PHASES-1:0]                              skip;
    logic [SEQ_TIMEOUT_SLOTS-1:0][SEQ_TIMEOUT_BITS-1:0] timeout;
  } seq_cfg_t;

  // Adaptation loops, in the order of their status and run bits
  localparam int ADAPT_LOOPS = 4;
  localparam int ADAPT_LOOP_FFE = 0;
  localparam int ADAPT_LOOP_DFE = 1;
  localparam int ADAPT_LOOP_ALPHA = 2;
  localparam int ADAPT_LOOP_LEVELS = 3;

  // Steps, freeze bits and restarts are indexed by loop
  typedef struct packed {
    logic                                en;
    shift_t                              n_log2;
    logic                                frz_ffe;
    logic                                frz_main;
    logic                                frz_pre1;
    logic                                frz_dfe;
    logic                                frz_alpha;
    logic                                frz_levels;
    shift_t [ADAPT_LOOPS-1:0]            acq_step;
    shift_t [ADAPT_LOOPS-1:0]            track_step;
    logic   [7:0]                        floor;
    logic   [15:0]                       acq_updates;
    logic   [ADAPT_LOOPS-1:0]            restart;
    logic   [15:0]                       settle_limit;
    shift_t                              settle_log2;
    logic   [ADAPT_LOOPS-1:0]            holds_en;
    shift_t [ADAPT_LOOPS-1:0]            burst_log2;
    shift_t [ADAPT_LOOPS-1:0]            hold_log2;
  } adapt_cfg_t;

  // Enables and loop runs that the sequencer drives while it is busy, and
  // the single-cycle MLSE switch-on. A loop whose run bit is clear has its
  // freeze bit set.
  typedef struct packed {
    logic                   busy;
    logic [CAL_LOOPS-1:0]   cal_en;
    logic                   cdr_en;
    logic                   adapt_en;
    logic [ADAPT_LOOPS-1:0] adapt_run;
    logic                   mlse_on;
  } seq_drive_t;

  // ---------------------------------------------------------------------------
  // Status and events from the units beside the main path
  // ---------------------------------------------------------------------------
  // Event fields are single-cycle pulses that set sticky bits. An owns_ field
  // is high while that unit drives the field, so software writes are ignored.
  typedef struct packed {
    logic [CAL_LOOPS-1:0] settled;
    logic                 discarded;
    logic [CAL_LOOPS-1:0] saturated;
  } cal_status_t;

  typedef struct packed {
    logic [15:0] phase;
    logic [23:0] freq;
    logic        locked;
    logic        searching;
    logic        freq_saturated;
    logic        settled;
  } cdr_status_t;

  // Events of the sticky CDR status bits, one cycle each
  typedef struct packed {
    logic slip;
    logic sum_saturated;
    logic steps_saturated;
  } cdr_events_t;

  typedef struct packed {
    logic [15:0]            updates;
    logic                   limit_reached;
    logic [ADAPT_LOOPS-1:0] settled;
    logic [ADAPT_LOOPS-1:0] tracking;
    logic [ADAPT_LOOPS-1:0] in_burst;
    logic [ADAPT_LOOPS-1:0] in_hold;
  } adapt_status_t;

  typedef struct packed {
    logic [31:0]                            mse;
    logic                                   prbs_sync;
    logic                                   loss_of_lock;
    logic [COUNTER_BITS-1:0]                bits_checked;
    logic [COUNTER_BITS-1:0]                bit_errors;
    logic [COUNTER_BITS-1:0]                symbol_errors;
    logic [HIST_ENTRIES-1:0][HIST_BITS-1:0] hist;
    logic                                   lol_detected;
    logic                                   prbs_error;
    logic                                   counter_saturated;
  } mon_status_t;

  typedef struct packed {
    logic [2:0]            phase;
    logic                  busy;
    logic                  done;
    logic [SEQ_PHASES-1:0] completed;
    logic [SEQ_PHASES-1:0] timed_out;
    logic                  timeout_event;
    logic                  done_event;
  } seq_status_t;

endpackage
