// =============================================================================
// gbk_adapt_pkg.sv : adaptation types and integrator arithmetic
// =============================================================================

package gbk_adapt_pkg;

  import gbk_pkg::*;
  import gbk_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Engine geometry
  // ---------------------------------------------------------------------------
  localparam int BLOCK = 16;
  localparam int STAGE_CAPTURE = STAGE_FFE;

  // Samples of the neighbours that any tap of any used symbol can reach
  localparam int PREV_SAMPLES = FFE_TAPS - 1;
  localparam int NEXT_SAMPLES = FFE_TAPS - 1;
  localparam int EDGE_SAMPLES = PREV_SAMPLES + NEXT_SAMPLES;

  // Sample signs a block of symbols reaches across all taps
  localparam int SLICE = BLOCK + FFE_TAPS - 1;

  // Copies of each block select, one for every four symbols of the block
  localparam int SELECT_COPIES = 4;
  localparam int COPY_SYMBOLS = BLOCK / SELECT_COPIES;

  // Adapted coefficients, in this order
  localparam int FFE_FIRST = 0;
  localparam int DFE_INDEX = FFE_TAPS;
  localparam int ALPHA_INDEX = FFE_TAPS + 1;
  localparam int LEVEL_FIRST = FFE_TAPS + 2;
  localparam int COEFS = LEVEL_FIRST + LEVELS;

  // Integrator
  localparam int FRAC_BITS = 8;
  localparam int INTEG_BITS = COEF_BITS + FRAC_BITS;
  localparam int STEP_MAX = 15;
  localparam int SUM_BITS = 8;
  localparam int WIDE_SUM_BITS = SUM_BITS + STEP_MAX + 1;
  localparam int UPDATE_COUNT_BITS = 16;
  localparam int SINCE_BITS = 16;
  localparam logic [FRAC_BITS-1:0] FRAC_RESET = 8'h80;

  // Gear and settle windows
  localparam int ACQ_COUNT_BITS = 16;
  localparam int WINDOW_SUM_BITS = 20;
  localparam int WINDOW_COUNT_BITS = SETTLE_LOG2_MAX;
  localparam int LIMIT_BITS = 16;

  // Bursts and holds, of up to 2^15 updates
  localparam int BURST_LOG2_MAX = 15;
  localparam int BURST_COUNT_BITS = BURST_LOG2_MAX + 1;
  localparam int BURST_SUM_BITS = COEF_BITS + BURST_LOG2_MAX;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // Sign of a value: -1, 0 or +1
  typedef logic signed [1:0] sign_t;

  // Block sum of signs, at most SYMBOLS - 1 in size
  typedef logic signed [SUM_BITS-1:0] sum_t;
  typedef logic [SUM_BITS-1:0] count_t;

  typedef logic [FRAC_BITS-1:0] frac_t;
  typedef logic [$clog2(STEP_MAX+1)-1:0] step_t;
  typedef logic signed [WIDE_SUM_BITS-1:0] wide_sum_t;

  // A step beyond twice the integrator range saturates it from any value
  localparam int STEP_SUM_BITS = INTEG_BITS + 2;
  typedef logic signed [STEP_SUM_BITS-1:0] step_sum_t;
  typedef logic signed [STEP_SUM_BITS:0] total_t;

  // Error terms of the two targets, exact
  localparam int ERROR_BITS = 12;
  typedef logic signed [ERROR_BITS-1:0] error_t;

  // Post-cursor term for each previous decision
  typedef error_t [LEVELS-1:0] post_t;

  // Sums of one word
  typedef struct packed {
    sum_t [COEFS-1:0] coef;
    count_t           transitions;
  } sums_t;

  typedef logic [ACQ_COUNT_BITS-1:0] acq_count_t;
  typedef logic signed [WINDOW_SUM_BITS-1:0] window_sum_t;
  typedef logic [WINDOW_COUNT_BITS-1:0] window_count_t;
  typedef logic [LIMIT_BITS-1:0] limit_t;
  typedef logic [BURST_COUNT_BITS-1:0] burst_count_t;
  typedef logic signed [BURST_SUM_BITS-1:0] burst_sum_t;

  // Result of one integrator step
  typedef struct packed {
    coef_t value;
    frac_t frac;
    logic  limit;
  } step_result_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  // Loop of an adapted coefficient
  function automatic int loop_of(int index);
    if (index < DFE_INDEX) return ADAPT_LOOP_FFE;
    if (index == DFE_INDEX) return ADAPT_LOOP_DFE;
    if (index == ALPHA_INDEX) return ADAPT_LOOP_ALPHA;
    return ADAPT_LOOP_LEVELS;
  endfunction

  // Group that a loop's coefficients belong to
  function automatic group_e group_of_loop(int loop);
    if (loop == ADAPT_LOOP_FFE) return GROUP_FFE;
    if (loop == ADAPT_LOOP_DFE) return GROUP_DFE;
    if (loop == ADAPT_LOOP_ALPHA) return GROUP_MLSE;
    return GROUP_SLICER;
  endfunction

  // A + G on a window sum, saturated
  function automatic window_sum_t window_add(window_sum_t sum, sum_t value);
    localparam logic signed [WINDOW_SUM_BITS:0] LOW = -(1 <<< (WINDOW_SUM_BITS - 1));
    localparam logic signed [WINDOW_SUM_BITS:0] HIGH = (1 <<< (WINDOW_SUM_BITS - 1)) - 1;
    logic signed [WINDOW_SUM_BITS:0] total;
    total = (WINDOW_SUM_BITS + 1)'(sum) + (WINDOW_SUM_BITS + 1)'(value);
    if (total < LOW) return LOW[WINDOW_SUM_BITS-1:0];
    if (total > HIGH) return HIGH[WINDOW_SUM_BITS-1:0];
    return total[WINDOW_SUM_BITS-1:0];
  endfunction

  function automatic sign_t sign_of(error_t value);
    if (value > 0) return 2'sd1;
    if (value < 0) return -2'sd1;
    return 2'sd0;
  endfunction

  function automatic sign_t sample_sign(sample_t value);
    if (value > 0) return 2'sd1;
    if (value < 0) return -2'sd1;
    return 2'sd0;
  endfunction

  // G * 2^STEP, saturated where the integrator saturates whatever it holds
  function automatic step_sum_t shift_sum(sum_t sum, step_t step);
    localparam wide_sum_t LOW = -(wide_sum_t'(1) <<< (STEP_SUM_BITS - 1));
    localparam wide_sum_t HIGH = (wide_sum_t'(1) <<< (STEP_SUM_BITS - 1)) - 1;
    wide_sum_t shifted;
    shifted = wide_sum_t'(sum) <<< step;
    if (shifted < LOW) return LOW[STEP_SUM_BITS-1:0];
    if (shifted > HIGH) return HIGH[STEP_SUM_BITS-1:0];
    return shifted[STEP_SUM_BITS-1:0];
  endfunction

  // V + G * 2^STEP on the integrator, clamped to the coefficient range
  function automatic step_result_t integrate(coef_t value, frac_t frac, step_sum_t step_sum);
    localparam total_t LOW = -(total_t'(1) <<< (INTEG_BITS - 1));
    localparam total_t HIGH = (total_t'(1) <<< (INTEG_BITS - 1)) - 1;
    step_result_t                  result;
    total_t                        total;
    logic signed  [INTEG_BITS-1:0] clamped;
    total = total_t'($signed({value, frac})) + total_t'(step_sum);
    result.limit = total < LOW || total > HIGH;
    if (total < LOW) begin
      clamped = LOW[INTEG_BITS-1:0];
    end else if (total > HIGH) begin
      clamped = HIGH[INTEG_BITS-1:0];
    end else begin
      clamped = total[INTEG_BITS-1:0];
    end
    result.value = clamped[INTEG_BITS-1:FRAC_BITS];
    result.frac  = clamped[FRAC_BITS-1:0];
    return result;
  endfunction

endpackage
