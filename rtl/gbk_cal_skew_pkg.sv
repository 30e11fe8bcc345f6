// =============================================================================
// gbk_cal_skew_pkg.sv : skew estimator formats
// =============================================================================

package gbk_cal_skew_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // Sized for the widest build (64 interleaves) and 2^15 words per window.
  localparam int SKEW_ERROR_BITS = 11;
  localparam int SKEW_TERM_BITS = 13;
  localparam int SKEW_DD_BITS = 28;
  localparam int SKEW_DIFF_BITS = SKEW_DD_BITS + 1;

  typedef logic signed [SKEW_ERROR_BITS-1:0] skew_error_t;
  typedef logic signed [SKEW_TERM_BITS-1:0] skew_term_t;
  typedef logic signed [SKEW_DD_BITS-1:0] skew_dd_t;
  typedef logic signed [SKEW_DIFF_BITS-1:0] skew_diff_t;

  // A decision-directed sum as its adders hold it: the value is
  // (high + carry) * 2^SKEW_DD_LOW_BITS + low, with low unsigned
  localparam int SKEW_DD_LOW_BITS = 14;

  typedef struct packed {
    logic [SKEW_DD_LOW_BITS-1:0]                     low;
    logic signed [SKEW_DD_BITS-SKEW_DD_LOW_BITS-1:0] high;
    logic signed [1:0]                               carry;
  } skew_dd_parts_t;

  // Clipped words per interleave in a window
  localparam int SKEW_CLIP_BITS = 16;
  typedef logic [SKEW_CLIP_BITS-1:0] skew_clip_t;
  localparam skew_clip_t SKEW_CLIP_MAX = '1;

  // Decision difference d[n+1] - d[n-1], -3..3
  localparam int SKEW_SLOPE_BITS = 3;
  typedef logic signed [SKEW_SLOPE_BITS-1:0] skew_slope_t;

  // ---------------------------------------------------------------------------
  // Solution
  // ---------------------------------------------------------------------------
  // The decision-directed sums are scaled by 2^(L + SKEW_DD_SCALE), which
  // puts one unit of the estimate near one delay code on the 20 dB channel.
  // The estimate keeps SKEW_EST_FRAC bits below that unit.
  localparam int SKEW_DD_SCALE = 1;
  localparam int SKEW_EST_FRAC = 4;

  // The CDR frequency accumulator holds the phase step per word in units of
  // 2^-24 UI, so one PI code is 2^SKEW_FREQ_FRAC of it. One PI code is close
  // to one delay code, and SKEW_DRIFT_GAIN/16 converts it to estimate units.
  localparam int SKEW_FREQ_FRAC = 17;
  localparam int SKEW_DRIFT_GAIN = 13;
  localparam int SKEW_DRIFT_GAIN_BITS = 4;
  localparam int SKEW_FREQ13_BITS = CDR_FREQ_BITS + SKEW_DRIFT_GAIN_BITS;
  localparam int SKEW_DRIFT_BITS = SKEW_FREQ13_BITS + 8;

  localparam int SKEW_VALUE_BITS = 32;
  localparam int SKEW_EST_BITS = 14;
  localparam int SKEW_EST_LIMIT = 8191;

  // Delay code accumulators, the code in the upper bits
  localparam int SKEW_ACC_FRAC = 8;
  localparam int SKEW_ACC_BITS = TRIM_BITS + SKEW_ACC_FRAC;
  localparam int SKEW_STEP_BITS = SKEW_ACC_BITS + 6;

  typedef logic signed [SKEW_DRIFT_BITS-1:0] skew_drift_t;
  typedef logic signed [SKEW_VALUE_BITS-1:0] skew_value_t;
  typedef logic signed [SKEW_EST_BITS-1:0] skew_est_t;
  typedef logic signed [SKEW_ACC_BITS-1:0] skew_acc_t;
  typedef logic signed [SKEW_STEP_BITS-1:0] skew_step_t;

  localparam skew_acc_t SKEW_ACC_MAX = {1'b0, {(SKEW_ACC_BITS - 1) {1'b1}}};
  localparam skew_acc_t SKEW_ACC_MIN = {1'b1, {(SKEW_ACC_BITS - 1) {1'b0}}};

  localparam skew_value_t SKEW_VALUE_HIGH = SKEW_EST_LIMIT;
  localparam skew_value_t SKEW_VALUE_LOW = -SKEW_EST_LIMIT;

  function automatic skew_est_t clamp_est(skew_value_t value);
    if (value > SKEW_VALUE_HIGH) begin
      return skew_est_t'(SKEW_VALUE_HIGH);
    end else if (value < SKEW_VALUE_LOW) begin
      return skew_est_t'(SKEW_VALUE_LOW);
    end
    return skew_est_t'(value);
  endfunction

endpackage
