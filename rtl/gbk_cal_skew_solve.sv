// =============================================================================
// gbk_cal_skew_solve.sv : delay estimates from the window sums
// =============================================================================

module gbk_cal_skew_solve
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window sums and settings, read in the close cycle
    input logic                               i_start,
    input logic           [    LOG2_BITS-1:0] i_win_log2,
    input logic signed    [CDR_FREQ_BITS-1:0] i_cdr_freq,
    input skew_dd_parts_t [  INTERLEAVES-1:0] i_dd,
    input logic           [    LOG2_BITS-1:0] i_shift,

    // Low in any cycle drops the solution in flight
    input logic i_run,

    // Estimate of each interleave and its code step, scaled by 2^-i_shift
    output logic                         o_valid,
    output skew_est_t  [INTERLEAVES-1:0] o_est,
    output skew_step_t [INTERLEAVES-1:0] o_step
);

  localparam int LOG2_S = $clog2(SYMBOLS);
  localparam int HIGH_DIFF_BITS = SKEW_DD_BITS - SKEW_DD_LOW_BITS + 2;
  localparam int DRIFT_SHIFT = LOG2_S + SKEW_FREQ_FRAC + SKEW_DRIFT_GAIN_BITS - SKEW_EST_FRAC;
  localparam int DIGIT_BITS = 3;
  localparam int DIGITS = 1 << DIGIT_BITS;
  localparam int STAGES = 7;

  typedef logic [LOG2_BITS-1:0] log2_t;
  typedef logic [LOG2_BITS:0] shift_wide_t;

  // ---------------------------------------------------------------------------
  // Stage valid and settings
  // ---------------------------------------------------------------------------
  logic  [STAGES:1] valid_r;
  log2_t [     2:1] log2_r;
  log2_t            shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1] & {(STAGES - 1) {i_run}}, i_start && i_run};
    end
  end

  always_ff @(posedge i_clk) begin
    log2_r <= {log2_r[1], i_win_log2};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
    end else if (i_start) begin
      shift_r <= i_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: parts of D[k] - D[0], frequency
  // ---------------------------------------------------------------------------
  // The low parts and the high parts with their carries are subtracted apart
  // here, and the borrow of the low difference is taken into the high one in
  // stage 2, so neither stage holds the full carry chain.
  typedef logic signed [SKEW_DD_LOW_BITS:0] low_diff_t;
  typedef logic signed [HIGH_DIFF_BITS-1:0] high_diff_t;

  low_diff_t   [  INTERLEAVES-1:0] low_diff1_r;
  high_diff_t  [  INTERLEAVES-1:0] high_diff1_r;
  logic signed [CDR_FREQ_BITS-1:0] freq1_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      low_diff1_r[k] <= low_diff_t'({1'b0, i_dd[k].low}) - low_diff_t'({1'b0, i_dd[0].low});
      high_diff1_r[k] <= high_diff_t'(i_dd[k].high) + high_diff_t'(i_dd[k].carry)
                       - high_diff_t'(i_dd[0].high) - high_diff_t'(i_dd[0].carry);
    end
    freq1_r <= i_cdr_freq;
  end

  // ---------------------------------------------------------------------------
  // Multiples of the drift gain
  // ---------------------------------------------------------------------------
  // Multiple j is 13 j F, exact in the width of 7 * 13 F. It is built in
  // carry-save form in stage 2 and joined over stages 3 and 4, half the width
  // in each, so that no stage of the drift holds a full-width carry chain.
  localparam int MULTIPLE_BITS = SKEW_FREQ13_BITS + DIGIT_BITS;
  localparam int GAIN_BITS = SKEW_DRIFT_GAIN_BITS + DIGIT_BITS;
  localparam int LOW_BITS = MULTIPLE_BITS / 2;
  localparam int HIGH_BITS = MULTIPLE_BITS - LOW_BITS;

  typedef logic signed [MULTIPLE_BITS-1:0] multiple_t;
  typedef logic [LOW_BITS:0] multiple_low_t;
  typedef logic [HIGH_BITS-1:0] multiple_high_t;

  typedef struct packed {
    multiple_t sum;
    multiple_t carry;
  } carry_save_t;

  function automatic carry_save_t add3(multiple_t a, multiple_t b, multiple_t c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 2: differences joined, multiples in carry-save form
  // ---------------------------------------------------------------------------
  // keep on the multiples: bits that two multiples share would otherwise be
  // joined into single registers.
  skew_diff_t  [INTERLEAVES-1:0] diff2_r;
  (* keep *)carry_save_t [     DIGITS-1:0] multiple2_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      high_diff_t high;
      high = high_diff1_r[k] + (high_diff_t'(low_diff1_r[k]) >>> SKEW_DD_LOW_BITS);
      diff2_r[k] <= (skew_diff_t'(high) <<< SKEW_DD_LOW_BITS)
                  | skew_diff_t'(low_diff1_r[k][SKEW_DD_LOW_BITS-1:0]);
    end
    for (int j = 0; j < DIGITS; j++) begin
      logic [GAIN_BITS-1:0] gain;
      multiple_t [GAIN_BITS-1:0] row;
      carry_save_t level1_a, level1_b, level2, level3;
      gain = GAIN_BITS'(SKEW_DRIFT_GAIN * j);
      for (int b = 0; b < GAIN_BITS; b++) begin
        row[b] = gain[b] ? multiple_t'(freq1_r) <<< b : '0;
      end
      level1_a = add3(row[0], row[1], row[2]);
      level1_b = add3(row[3], row[4], row[5]);
      level2   = add3(level1_a.sum, level1_a.carry, level1_b.sum);
      level3   = add3(level1_b.carry, row[6], level2.sum);
      multiple2_r[j] <= add3(level2.carry, level3.sum, level3.carry);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: scaled sums, low halves of the multiples
  // ---------------------------------------------------------------------------
  skew_value_t [INTERLEAVES-1:0] directed3_r;
  (* keep *) multiple_low_t [DIGITS-1:0] multiple_low3_r;
  (* keep *) multiple_high_t [DIGITS-1:0] multiple_sum3_r;
  (* keep *) multiple_high_t [DIGITS-1:0] multiple_carry3_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      directed3_r[k] <= skew_value_t'(diff2_r[k]) >>> (shift_wide_t'(log2_r[2]) + shift_wide_t'(SKEW_DD_SCALE) - shift_wide_t'(SKEW_EST_FRAC));
    end
    for (int j = 0; j < DIGITS; j++) begin
      multiple_t sum;
      multiple_t carry;
      sum   = multiple2_r[j].sum;
      carry = multiple2_r[j].carry;
      multiple_low3_r[j] <= multiple_low_t'(sum[LOW_BITS-1:0]) + multiple_low_t'(carry[LOW_BITS-1:0]);
      multiple_sum3_r[j] <= sum[MULTIPLE_BITS-1:LOW_BITS];
      multiple_carry3_r[j] <= carry[MULTIPLE_BITS-1:LOW_BITS];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: drift of every interleave, sums clamped
  // ---------------------------------------------------------------------------
  // The high halves take the carry of the low ones in stage 4. Interleave
  // k = 8a + b takes its drift in stage 5 from 8 times multiple a plus
  // multiple b, rounded.
  //
  // The drift stays below 512 in magnitude, so a sum that is clamped to
  // +-16383 before the drift is added still clamps to the same estimate, and
  // the last addition is only 17 bits wide.
  localparam int NEAR_BITS = SKEW_EST_BITS + 2;
  localparam int NEAR_LIMIT = 2 * SKEW_EST_LIMIT + 1;

  typedef logic signed [NEAR_BITS-1:0] near_t;
  typedef logic signed [NEAR_BITS:0] near_sum_t;

  function automatic near_t clamp_near(skew_value_t value);
    if (value > skew_value_t'(NEAR_LIMIT)) begin
      return near_t'(NEAR_LIMIT);
    end else if (value < -skew_value_t'(NEAR_LIMIT)) begin
      return -near_t'(NEAR_LIMIT);
    end
    return near_t'(value);
  endfunction

  skew_value_t [INTERLEAVES-1:0] directed4_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple4_r;
  near_t       [INTERLEAVES-1:0] drift5_r;
  near_t       [INTERLEAVES-1:0] directed5_r;

  always_ff @(posedge i_clk) begin
    directed4_r <= directed3_r;
    for (int j = 0; j < DIGITS; j++) begin
      multiple_high_t high;
      high = multiple_sum3_r[j] + multiple_carry3_r[j]
           + multiple_high_t'(multiple_low3_r[j][LOW_BITS]);
      multiple4_r[j] <= skew_drift_t'(multiple_t'({high, multiple_low3_r[j][LOW_BITS-1:0]}));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      directed5_r[k] <= clamp_near(directed4_r[k]);
    end
    for (int k = 0; k < INTERLEAVES; k++) begin
      skew_drift_t scaled;
      scaled = (multiple4_r[k>>DIGIT_BITS] <<< DIGIT_BITS) + multiple4_r[k&(DIGITS-1)]
             + (skew_drift_t'(1) <<< (DRIFT_SHIFT - 1));
      drift5_r[k] <= near_t'(scaled >>> DRIFT_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: estimate of each interleave against interleave 0
  // ---------------------------------------------------------------------------
  skew_est_t [INTERLEAVES-1:0] est6_r;

  always_ff @(posedge i_clk) begin
    est6_r[0] <= '0;
    for (int k = 1; k < INTERLEAVES; k++) begin
      near_sum_t sum;
      sum = near_sum_t'(directed5_r[k]) + near_sum_t'(drift5_r[k]);
      est6_r[k] <= clamp_est(skew_value_t'(sum));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: step of each interleave
  // ---------------------------------------------------------------------------
  skew_step_t [INTERLEAVES-1:0] step_r;
  skew_est_t  [INTERLEAVES-1:0] est7_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      step_r[k] <= (skew_step_t'(est6_r[k]) <<< (SKEW_ACC_FRAC - SKEW_EST_FRAC)) >>> shift_r;
    end
    est7_r <= est6_r;
  end

  assign o_valid = valid_r[STAGES];
  assign o_est   = est7_r;
  assign o_step  = step_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The drift takes k as two digits of three bits
  initial begin
    assert (INTERLEAVES <= DIGITS * DIGITS)
    else $fatal(1, "gbk_cal_skew_solve needs 64 interleaves or fewer");
  end

  a_window_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_win_log2 >= log2_t'(8));

  a_no_x_est :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_step));
`endif

endmodule
