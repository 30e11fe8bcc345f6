// =============================================================================
// gbk_cdr_pkg.sv : CDR widths, gains and frequency presets
// =============================================================================

package gbk_cdr_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  localparam int HISTORY = 3;
  localparam int LEVEL_BITS = 3;
  localparam int MID_BITS = THRESH_BITS + 1;
  localparam int TERM_BITS = 13;
  localparam int DETECT_BITS = 20;
  localparam int MARGIN = 16;
  localparam int AMBIGUOUS_BITS = 8;

  // The word sum leaves the detector as this many carry-save rows
  localparam int SUM_ROWS = 8;

  typedef logic signed [LEVEL_BITS-1:0] level_t;
  typedef logic signed [TERM_BITS-1:0] term_t;
  typedef logic signed [DETECT_BITS-1:0] detect_t;
  typedef logic [AMBIGUOUS_BITS-1:0] ambiguous_t;
  typedef detect_t [SUM_ROWS-1:0] sum_rows_t;

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------
  localparam int PHASE_BITS = 24;
  localparam int CODE_LSB = PHASE_BITS - PI_BITS;
  localparam int GAIN_BITS = 8;
  localparam int SCALED_BITS = DETECT_BITS + GAIN_BITS;
  localparam int STEP_BITS = SCALED_BITS + 1;
  localparam int ACQ_KP_DROP = 1;
  localparam int ACQ_KI_DROP = 2;

  typedef logic [PHASE_BITS-1:0] phase_t;
  typedef logic signed [CDR_FREQ_BITS-1:0] freq_t;
  typedef logic signed [SCALED_BITS-1:0] scaled_t;
  typedef logic signed [STEP_BITS-1:0] step_t;

  localparam freq_t FREQ_MAX = freq_t'((1 << (CDR_FREQ_BITS - 1)) - 1);
  localparam freq_t FREQ_MIN = freq_t'(-(1 << (CDR_FREQ_BITS - 1)));

  // ---------------------------------------------------------------------------
  // Lock detector and frequency search
  // ---------------------------------------------------------------------------
  localparam int LOCK_BITS = 16;
  localparam int DWELL_MIN = 16;
  localparam int LIMIT_LSB = 3;
  localparam int LIMIT_BITS = 8;
  localparam int SLEW_CODES = 64;
  localparam int BAD_RATIO_LOG2 = 3;
  localparam int PRESETS = 11;
  localparam int PRESET_BITS = 4;
  localparam int PRESET_STEP_LOG2 = 10;

  typedef logic [LOCK_BITS-1:0] count_t;
  typedef logic [PRESET_BITS-1:0] preset_t;

  // Presets are taken 0, +1, -1, +2, -2 and so on
  function automatic int preset_multiple(preset_t index);
    int half;
    half = (int'(index) + 1) / 2;
    return index[0] ? half : -half;
  endfunction

  // Largest W with symbols * 2^W <= 128, so sums read alike at every width
  function automatic int word_shift(int symbols);
    int shift;
    shift = 0;
    while ((symbols << (shift + 1)) <= 128) shift++;
    return shift;
  endfunction

  function automatic int step_codes(int symbols);
    return symbols / 16 > 1 ? symbols / 16 : 1;
  endfunction

endpackage
