// =============================================================================
// gbk_pkg.sv : shared parameters, types and register map
// =============================================================================

package gbk_pkg;

  // ---------------------------------------------------------------------------
  // Word and sample formats
  // ---------------------------------------------------------------------------
  localparam int ADC_BITS = 6;
  localparam int SAMPLE_BITS = 8;
  localparam int COEF_BITS = 8;
  localparam int COEF_FRAC = 6;
  localparam int FFE_TAPS = 12;
  localparam int CURSOR_BITS = 4;
  localparam int CURSOR_MAX = FFE_TAPS - 1;
  localparam int LEVELS = 4;
  localparam int THRESHOLDS = LEVELS - 1;
  localparam int DEC_BITS = 2;
  localparam int THRESH_BITS = 10;
  localparam int TRIM_BITS = 6;
  localparam int RES_OFFSET_BITS = 8;
  localparam int RES_GAIN_BITS = 8;
  localparam int RES_OFFSET_FRAC = 4;
  localparam int RES_GAIN_FRAC = 12;
  localparam int PI_BITS = 7;
  localparam int SET_ID_BITS = 5;
  localparam int CDR_FREQ_BITS = 24;

  // ---------------------------------------------------------------------------
  // Published latency, cycles from i_adc_data to o_sym_data
  // ---------------------------------------------------------------------------
  localparam int LATENCY_BASE = 11;
  localparam int LATENCY_MLSE = 18;
  localparam int TRIM_LATENCY = 4;
  localparam int PI_LATENCY = 4;

  // Stage at which each unit takes its word, counted from i_adc_data
  localparam int STAGE_CORR = 1;
  localparam int STAGE_FFE = 3;
  localparam int STAGE_DFE = 6;
  localparam int STAGE_MLSE = 6;
  localparam int STAGE_SYMOUT = 10;
  localparam int MLSE_EXTRA = LATENCY_MLSE - LATENCY_BASE;

  // ---------------------------------------------------------------------------
  // Soft reset copies
  // ---------------------------------------------------------------------------
  // Register stages from CTRL.SOFT_RESET to every unit, a root copy and then
  // the unit's own leaf copy
  localparam int SOFT_RESET_DEPTH = 2;

  // Leaf copies, one for each unit that takes soft reset
  typedef enum logic [3:0] {
    SOFT_ALIGN,
    SOFT_CORR,
    SOFT_FFE,
    SOFT_DFE,
    SOFT_DEC_Y_DELAY,
    SOFT_DEC_DELAY,
    SOFT_MLSE,
    SOFT_SYMOUT,
    SOFT_CAL_OG,
    SOFT_CAL_SKEW,
    SOFT_CDR,
    SOFT_ADAPT,
    SOFT_MON,
    SOFT_SEQ,
    SOFT_REGS
  } soft_leaf_e;
  localparam int SOFT_LEAVES = int'(SOFT_REGS) + 1;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [ADC_BITS-1:0] adc_code_t;
  typedef logic signed [SAMPLE_BITS-1:0] sample_t;
  typedef logic signed [COEF_BITS-1:0] coef_t;
  typedef logic signed [THRESH_BITS-1:0] thresh_t;
  typedef logic [DEC_BITS-1:0] dec_t;
  typedef logic signed [TRIM_BITS-1:0] trim_t;
  typedef logic signed [RES_OFFSET_BITS-1:0] res_offset_t;
  typedef logic signed [RES_GAIN_BITS-1:0] res_gain_t;
  typedef logic [PI_BITS-1:0] pi_code_t;
  typedef logic [CURSOR_BITS-1:0] cursor_t;
  typedef logic [SET_ID_BITS-1:0] set_id_t;

  // Commit groups, one bit each in COMMIT
  typedef enum logic [2:0] {
    GROUP_FFE    = 3'd0,
    GROUP_DFE    = 3'd1,
    GROUP_SLICER = 3'd2,
    GROUP_MLSE   = 3'd3,
    GROUP_MODE   = 3'd4
  } group_e;
  localparam int GROUPS = 5;
  typedef logic [GROUPS-1:0] group_mask_t;

  // One coefficient set, as held in shadow and active registers
  typedef struct packed {
    coef_t [FFE_TAPS-1:0]   ffe_tap;
    cursor_t                ffe_cursor;
    coef_t                  dfe_tap;
    coef_t [LEVELS-1:0]     level;
    coef_t [THRESHOLDS-1:0] thresh;
    coef_t                  alpha;
    logic                   precode_en;
    logic                   mlse_en;
    logic                   thresh_prog;
  } coef_set_t;

  // Set as seen by the FFE
  typedef struct packed {
    set_id_t              set_id;
    coef_t [FFE_TAPS-1:0] tap;
    cursor_t              cursor;
  } ffe_set_t;

  // Speculative thresholds, [previous decision][threshold], with the levels
  // and tap they came from for the units that work beside the DFE
  typedef struct packed {
    set_id_t                              set_id;
    thresh_t [LEVELS-1:0][THRESHOLDS-1:0] spec_thresh;
    coef_t [LEVELS-1:0]                   level;
    coef_t                                dfe_tap;
  } dfe_set_t;

  // MLSE references and branch metric limits
  localparam int MLSE_BLOCK = 16;
  localparam int MLSE_REF_BITS = 10;
  localparam int MLSE_ERR_MAX = 127;
  localparam int MLSE_BM_BITS = 14;
  typedef logic signed [MLSE_REF_BITS-1:0] mlse_ref_t;

  // Set as seen by the MLSE, reference[current level][previous level]
  typedef struct packed {
    set_id_t                            set_id;
    mlse_ref_t [LEVELS-1:0][LEVELS-1:0] target;
    logic                               mlse_en;
  } mlse_set_t;

  // Set as seen by symbol output
  typedef struct packed {
    set_id_t set_id;
    logic    precode_en;
    logic    mlse_en;
  } sym_set_t;

  // ---------------------------------------------------------------------------
  // Saturation to the sample range
  // ---------------------------------------------------------------------------
  localparam int WIDE_BITS = 32;
  localparam sample_t SAMPLE_MAX = 8'sd127;
  localparam sample_t SAMPLE_MIN = -8'sd128;

  function automatic sample_t saturate_sample(logic signed [WIDE_BITS-1:0] value);
    if (value > WIDE_BITS'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < WIDE_BITS'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values of the coefficient set
  // ---------------------------------------------------------------------------
  // A starting equalizer for the 20 dB channel, not a pass-through: with the
  // main tap alone the eye at the slicers is closed, and neither the CDR nor
  // decision-directed calibration can start from reset.
  localparam cursor_t RESET_CURSOR = 4'd2;
  localparam coef_t RESET_MAIN_TAP = 8'sd80;
  localparam coef_t RESET_PRE_TAP = -8'sd8;
  localparam coef_t RESET_POST_TAP = -8'sd8;
  localparam coef_t RESET_DFE_TAP = 8'sd9;
  localparam coef_t RESET_LEVEL_0 = -8'sd96;
  localparam coef_t RESET_LEVEL_1 = -8'sd32;
  localparam coef_t RESET_LEVEL_2 = 8'sd32;
  localparam coef_t RESET_LEVEL_3 = 8'sd96;
  localparam coef_t RESET_THRESH_0 = -8'sd64;
  localparam coef_t RESET_THRESH_1 = 8'sd0;
  localparam coef_t RESET_THRESH_2 = 8'sd64;

  function automatic coef_set_t reset_coef_set();
    coef_set_t set;
    set                         = '0;
    set.ffe_tap[RESET_CURSOR-1] = RESET_PRE_TAP;
    set.ffe_tap[RESET_CURSOR]   = RESET_MAIN_TAP;
    set.ffe_tap[RESET_CURSOR+1] = RESET_POST_TAP;
    set.ffe_cursor              = RESET_CURSOR;
    set.dfe_tap                 = RESET_DFE_TAP;
    set.level[0]                = RESET_LEVEL_0;
    set.level[1]                = RESET_LEVEL_1;
    set.level[2]                = RESET_LEVEL_2;
    set.level[3]                = RESET_LEVEL_3;
    set.thresh[0]               = RESET_THRESH_0;
    set.thresh[1]               = RESET_THRESH_1;
    set.thresh[2]               = RESET_THRESH_2;
    return set;
  endfunction

  localparam coef_set_t RESET_SET = reset_coef_set();

  // ---------------------------------------------------------------------------
  // Slicer set derivation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    set_id_t                set_id;
    coef_t [LEVELS-1:0]     level;
    coef_t [THRESHOLDS-1:0] thresh;
    coef_t                  dfe_tap;
    logic                   thresh_prog;
  } slicer_raw_t;

  typedef struct packed {
    set_id_t                set_id;
    coef_t [THRESHOLDS-1:0] midpoint;
    thresh_t                tap;
    thresh_t                tap_x3;
    coef_t [LEVELS-1:0]     level;
    coef_t                  dfe_tap;
  } slicer_mid_t;

  typedef logic signed [COEF_BITS:0] level_sum_t;

  // Midpoints and tap multiples
  function automatic slicer_mid_t derive_mid(slicer_raw_t raw);
    slicer_mid_t mid;
    level_sum_t  level_sum;
    mid.set_id = raw.set_id;
    for (int i = 0; i < THRESHOLDS; i++) begin
      level_sum = level_sum_t'(raw.level[i]) + level_sum_t'(raw.level[i+1]);
      mid.midpoint[i] = raw.thresh_prog ? raw.thresh[i] : coef_t'(level_sum >>> 1);
    end
    mid.tap     = thresh_t'(raw.dfe_tap);
    mid.tap_x3  = thresh_t'(raw.dfe_tap) + (thresh_t'(raw.dfe_tap) <<< 1);
    mid.level   = raw.level;
    mid.dfe_tap = raw.dfe_tap;
    return mid;
  endfunction

  // Speculative thresholds
  function automatic dfe_set_t derive_spec(slicer_mid_t mid);
    dfe_set_t spec;
    thresh_t  midpoint;
    spec.set_id  = mid.set_id;
    spec.level   = mid.level;
    spec.dfe_tap = mid.dfe_tap;
    for (int i = 0; i < THRESHOLDS; i++) begin
      midpoint = thresh_t'(mid.midpoint[i]);
      spec.spec_thresh[0][i] = midpoint - mid.tap_x3;
      spec.spec_thresh[1][i] = midpoint - mid.tap;
      spec.spec_thresh[2][i] = midpoint + mid.tap;
      spec.spec_thresh[3][i] = midpoint + mid.tap_x3;
    end
    return spec;
  endfunction

  // Slicer fields of the reset set, and the thresholds derived from them
  localparam slicer_raw_t SLICER_RESET = '{
      set_id: '0,
      level: RESET_SET.level,
      thresh: RESET_SET.thresh,
      dfe_tap: RESET_SET.dfe_tap,
      thresh_prog: RESET_SET.thresh_prog
  };

  localparam dfe_set_t DFE_RESET_SET = derive_spec(derive_mid(SLICER_RESET));

  // ---------------------------------------------------------------------------
  // APB register map, byte addresses
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_BITS = 16;
  localparam int APB_DATA_BITS = 32;

  localparam logic [31:0] ID_VALUE = 32'h4742_4B01;

  // Block control
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_CAP = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_COMMIT = 16'h000C;
  localparam logic [15:0] ADDR_SET_ID = 16'h0010;
  localparam logic [15:0] ADDR_STATUS = 16'h0014;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h001C;

  // Coefficient shadows
  localparam logic [15:0] ADDR_FFE_TAP = 16'h0040;
  localparam logic [15:0] ADDR_FFE_CURSOR = 16'h0070;
  localparam logic [15:0] ADDR_DFE_TAP = 16'h0074;
  localparam logic [15:0] ADDR_LEVELS = 16'h0078;
  localparam logic [15:0] ADDR_THRESH = 16'h007C;
  localparam logic [15:0] ADDR_ALPHA = 16'h0080;
  localparam logic [15:0] ADDR_MODE = 16'h0084;

  // Active set readback
  localparam logic [15:0] ADDR_ACT_FFE_TAP = 16'h00C0;
  localparam logic [15:0] ADDR_ACT_FFE_CURSOR = 16'h00F0;
  localparam logic [15:0] ADDR_ACT_DFE_TAP = 16'h00F4;
  localparam logic [15:0] ADDR_ACT_LEVELS = 16'h00F8;
  localparam logic [15:0] ADDR_ACT_THRESH = 16'h00FC;
  localparam logic [15:0] ADDR_ACT_ALPHA = 16'h0100;
  localparam logic [15:0] ADDR_ACT_MODE = 16'h0104;

  // Calibration
  localparam logic [15:0] ADDR_CAL_CTRL = 16'h0200;
  localparam logic [15:0] ADDR_CAL_WINDOW = 16'h0204;
  localparam logic [15:0] ADDR_CAL_GAIN = 16'h0208;
  localparam logic [15:0] ADDR_CAL_FLOOR = 16'h020C;
  localparam logic [15:0] ADDR_CAL_STATUS = 16'h0210;
  localparam logic [15:0] ADDR_CAL_SKEW_GEAR = 16'h0214;
  localparam logic [15:0] ADDR_CAL_BOUND = 16'h0218;

  // CDR
  localparam logic [15:0] ADDR_CDR_CTRL = 16'h0300;
  localparam logic [15:0] ADDR_PI_CODE = 16'h0304;
  localparam logic [15:0] ADDR_CDR_PHASE = 16'h0308;
  localparam logic [15:0] ADDR_CDR_FREQ = 16'h030C;
  localparam logic [15:0] ADDR_CDR_STATUS = 16'h0310;
  localparam logic [15:0] ADDR_CDR_LOCK = 16'h0314;
  localparam logic [15:0] ADDR_CDR_FD = 16'h0318;
  localparam logic [15:0] ADDR_CDR_SETTLE = 16'h031C;

  // Adaptation
  localparam logic [15:0] ADDR_ADAPT_CTRL = 16'h0380;
  localparam logic [15:0] ADDR_ADAPT_STEP = 16'h0384;
  localparam logic [15:0] ADDR_ADAPT_FLOOR = 16'h0388;
  localparam logic [15:0] ADDR_ADAPT_STATUS = 16'h038C;
  localparam logic [15:0] ADDR_ADAPT_TRACK = 16'h0390;
  localparam logic [15:0] ADDR_ADAPT_GEAR = 16'h0394;
  localparam logic [15:0] ADDR_ADAPT_SETTLE = 16'h0398;
  localparam logic [15:0] ADDR_ADAPT_HOLDS = 16'h03A0;
  localparam logic [15:0] ADDR_ADAPT_BURST = 16'h03A4;
  localparam logic [15:0] ADDR_ADAPT_HOLD = 16'h03A8;
  localparam logic [15:0] ADDR_ADAPT_PHASE = 16'h03AC;

  // Link monitor
  localparam logic [15:0] ADDR_MON_CTRL = 16'h0400;
  localparam logic [15:0] ADDR_MON_MSE = 16'h0404;
  localparam logic [15:0] ADDR_MON_STATUS = 16'h0408;
  localparam logic [15:0] ADDR_MON_LOL = 16'h040C;
  localparam logic [15:0] ADDR_MON_BITS_LO = 16'h0410;
  localparam logic [15:0] ADDR_MON_BITS_HI = 16'h0414;
  localparam logic [15:0] ADDR_MON_BERR_LO = 16'h0418;
  localparam logic [15:0] ADDR_MON_BERR_HI = 16'h041C;
  localparam logic [15:0] ADDR_MON_SERR_LO = 16'h0420;
  localparam logic [15:0] ADDR_MON_SERR_HI = 16'h0424;
  localparam logic [15:0] ADDR_MON_HIST = 16'h0500;
  localparam int MON_HIST_BINS = 16;

  // Sequencer
  localparam logic [15:0] ADDR_SEQ_CTRL = 16'h0600;
  localparam logic [15:0] ADDR_SEQ_STATUS = 16'h0604;
  localparam logic [15:0] ADDR_SEQ_TIMEOUT = 16'h0620;
  localparam int SEQ_PHASES = 7;

  // Per-interleave arrays
  localparam logic [15:0] ADDR_TRIM = 16'h1000;
  localparam logic [15:0] ADDR_RES = 16'h1100;
  localparam logic [15:0] ADDR_CLIP = 16'h1200;

  // ---------------------------------------------------------------------------
  // Interrupt causes, bit positions in IRQ_STATUS and IRQ_ENABLE
  // ---------------------------------------------------------------------------
  localparam int IRQ_CLIP = 0;
  localparam int IRQ_CAL_SAT = 1;
  localparam int IRQ_ADAPT_SAT = 2;
  localparam int IRQ_CDR_SAT = 3;
  localparam int IRQ_SEQ_TIMEOUT = 4;
  localparam int IRQ_SEQ_DONE = 5;
  localparam int IRQ_LOL = 6;
  localparam int IRQ_PRBS_ERR = 7;
  localparam int IRQ_MON_SAT = 8;
  localparam int IRQ_CAUSES = 9;

endpackage
