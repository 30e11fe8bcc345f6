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
    input logic           [              7:0] i_bound,

    // Low in any cycle drops the solution in flight
    input logic i_run,

    // Code step of each interleave, the estimate scaled by 2^-i_shift, and
    // whether any estimate lies beyond i_bound
    output logic                         o_valid,
    output skew_step_t [INTERLEAVES-1:0] o_step,
    output logic                         o_above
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
  logic  [     7:0] bound_r;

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
      bound_r <= '0;
    end else if (i_start) begin
      shift_r <= i_shift;
      bound_r <= i_bound;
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
  // Stage 2: differences joined, drift gain
  // ---------------------------------------------------------------------------
  skew_diff_t   [INTERLEAVES-1:0] diff2_r;
  skew_freq13_t                   freq13_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      high_diff_t high;
      high = high_diff1_r[k] + (high_diff_t'(low_diff1_r[k]) >>> SKEW_DD_LOW_BITS);
      diff2_r[k] <= (skew_diff_t'(high) <<< SKEW_DD_LOW_BITS)
                  | skew_diff_t'(low_diff1_r[k][SKEW_DD_LOW_BITS-1:0]);
    end
    freq13_r <= skew_freq13_t'(SKEW_DRIFT_GAIN) * skew_freq13_t'(freq1_r);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: scaled sums, multiples of the drift gain
  // ---------------------------------------------------------------------------
  // The multiples leave this stage in carry-save form, one 3:2 compression
  // of the shifted copies of 13 F, so that their carry chain falls into the
  // next stage. The two vectors are exact modulo the width of 7 * 13 F,
  // which holds the true value. keep on the multiples: bits that two
  // multiples share would otherwise be joined into single registers.
  skew_value_t [INTERLEAVES-1:0] directed3_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple_sum_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple_carry_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      directed3_r[k] <= skew_value_t'(diff2_r[k]) >>> (shift_wide_t'(log2_r[2]) + shift_wide_t'(SKEW_DD_SCALE) - shift_wide_t'(SKEW_EST_FRAC));
    end
    for (int j = 0; j < DIGITS; j++) begin
      skew_drift_t [DIGIT_BITS-1:0] row;
      for (int b = 0; b < DIGIT_BITS; b++) begin
        row[b] = ((j >> b) & 1) != 0 ? skew_drift_t'(freq13_r) <<< b : '0;
      end
      multiple_sum_r[j]   <= row[0] ^ row[1] ^ row[2];
      multiple_carry_r[j] <= ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: drift of every interleave, sums clamped
  // ---------------------------------------------------------------------------
  // The multiples are joined in stage 4, at the width of 7 * 13 F. Interleave
  // k = 8a + b takes its drift in stage 5 from 8 times multiple a plus
  // multiple b, rounded.
  localparam int MULTIPLE_BITS = SKEW_FREQ13_BITS + DIGIT_BITS;

  typedef logic signed [MULTIPLE_BITS-1:0] multiple_t;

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
      multiple_t joined;
      joined = multiple_t'(multiple_sum_r[j]) + multiple_t'(multiple_carry_r[j]);
      multiple4_r[j] <= skew_drift_t'(joined);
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
  // Stage 7: step of each interleave, and the settle test
  // ---------------------------------------------------------------------------
  // The interleaves' bound checks are combined after the registers, in the
  // update cycle.
  skew_step_t [INTERLEAVES-1:0] step_r;
  logic       [INTERLEAVES-1:0] above_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      step_r[k]  <= (skew_step_t'(est6_r[k]) <<< (SKEW_ACC_FRAC - SKEW_EST_FRAC)) >>> shift_r;
      above_r[k] <= est6_r[k] > skew_est_t'(bound_r) || est6_r[k] < -skew_est_t'(bound_r);
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_step  = step_r;
  assign o_above = |above_r;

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
