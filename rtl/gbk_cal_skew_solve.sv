// =============================================================================
// gbk_cal_skew_solve.sv : direct solution of the delay errors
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
    input logic                               i_directed,
    input logic           [    LOG2_BITS-1:0] i_win_log2,
    input logic signed    [CDR_FREQ_BITS-1:0] i_cdr_freq,
    input skew_agree_t    [  INTERLEAVES-1:0] i_agree,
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

  localparam int LOG2_I = $clog2(INTERLEAVES);
  localparam int LOG2_S = $clog2(SYMBOLS);
  localparam int GROUP = INTERLEAVES < 8 ? INTERLEAVES : 8;
  localparam int SUM_GROUPS = INTERLEAVES / GROUP;
  localparam int PREFIX_FIRST = 2;
  localparam int PREFIX_AHEAD = LOG2_I < 4 ? LOG2_I : 4;
  localparam int PREFIX_EARLY = PREFIX_AHEAD + (LOG2_I - PREFIX_AHEAD + 1) / 2;
  localparam int WINDOW_BITS = SKEW_AGREE_BITS + PREFIX_AHEAD;
  localparam int TOTAL_COPIES = INTERLEAVES / 4;
  localparam int HIGH_DIFF_BITS = SKEW_DD_BITS - SKEW_DD_LOW_BITS + 2;
  localparam int DRIFT_SHIFT = LOG2_S + SKEW_FREQ_FRAC + SKEW_DRIFT_GAIN_BITS - SKEW_EST_FRAC;
  localparam int DIGIT_BITS = 3;
  localparam int DIGITS = 1 << DIGIT_BITS;
  localparam int STAGES = 7;

  typedef logic [LOG2_BITS-1:0] log2_t;
  typedef logic [LOG2_BITS:0] shift_wide_t;
  typedef logic [WINDOW_BITS-1:0] window_t;


  // Spacing terms in the window sum of entry j
  function automatic int window_terms(int j);
    return j < (1 << PREFIX_AHEAD) ? j + 1 : 1 << PREFIX_AHEAD;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage valid and settings
  // ---------------------------------------------------------------------------
  logic  [  STAGES:1] valid_r;
  logic  [STAGES-2:1] directed_r;
  log2_t [       3:1] log2_r;
  log2_t              shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1] & {(STAGES - 1) {i_run}}, i_start && i_run};
    end
  end

  always_ff @(posedge i_clk) begin
    directed_r <= {directed_r[STAGES-3:1], i_directed};
    log2_r     <= {log2_r[2:1], i_win_log2};
  end

  logic [7:0] bound_r;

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
  // Stage 1: group totals, decision-directed sums joined, frequency
  // ---------------------------------------------------------------------------
  // The first levels of the running sum are taken on the agreements, over
  // stages 1 and 2, ahead of the total that every spacing term needs. Entry
  // k of window2_r sums the agreements k-15 to k (from 0 at the start).
  // D[k] - D[0] is formed from the parts of the sums: the low parts and the
  // high parts with their carries are subtracted apart here, and the
  // borrow of the low difference is taken into the high one in stage 2, so
  // neither stage holds the full carry chain.
  typedef logic signed [SKEW_DD_LOW_BITS:0] low_diff_t;
  typedef logic signed [HIGH_DIFF_BITS-1:0] high_diff_t;

  window_t     [  INTERLEAVES-1:0] window1_r;
  skew_total_t [   SUM_GROUPS-1:0] group_r;
  low_diff_t   [  INTERLEAVES-1:0] low_diff1_r;
  high_diff_t  [  INTERLEAVES-1:0] high_diff1_r;
  logic signed [CDR_FREQ_BITS-1:0] freq1_r;

  always_ff @(posedge i_clk) begin
    window_t [INTERLEAVES-1:0] level;
    for (int k = 0; k < INTERLEAVES; k++) begin
      level[k] = window_t'(i_agree[k]);
    end
    for (int l = 0; l < PREFIX_FIRST; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    window1_r <= level;
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < SUM_GROUPS; g++) begin
      skew_total_t sum;
      sum = '0;
      for (int j = 0; j < GROUP; j++) begin
        sum = sum + SKEW_TOTAL_BITS'(i_agree[g*GROUP+j]);
      end
      group_r[g] <= sum;
    end
    for (int k = 0; k < INTERLEAVES; k++) begin
      low_diff1_r[k] <= low_diff_t'({1'b0, i_dd[k].low}) - low_diff_t'({1'b0, i_dd[0].low});
      high_diff1_r[k] <= high_diff_t'(i_dd[k].high) + high_diff_t'(i_dd[k].carry)
                       - high_diff_t'(i_dd[0].high) - high_diff_t'(i_dd[0].carry);
    end
    freq1_r <= i_cdr_freq;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: total, window sums of agreements, differences, drift gain
  // ---------------------------------------------------------------------------
  // keep on the spacing sums: their equal bits (the low bits) would
  // otherwise be joined by synthesis into single registers that load every
  // interleave's adder. The total is held in equal copies, each read by a
  // quarter of the spacing sums, for the same reason.
  window_t      [INTERLEAVES-1:0] window2_r;
  (* keep *)skew_total_t                    total_r   [TOTAL_COPIES];
  skew_diff_t   [INTERLEAVES-1:0] diff2_r;
  skew_freq13_t                   freq13_r;

  always_ff @(posedge i_clk) begin
    skew_total_t sum;
    sum = '0;
    for (int g = 0; g < SUM_GROUPS; g++) begin
      sum = sum + group_r[g];
    end
    for (int copy = 0; copy < TOTAL_COPIES; copy++) begin
      total_r[copy] <= sum;
    end
    for (int k = 0; k < INTERLEAVES; k++) begin
      high_diff_t high;
      high = high_diff1_r[k] + (high_diff_t'(low_diff1_r[k]) >>> SKEW_DD_LOW_BITS);
      diff2_r[k] <= (skew_diff_t'(high) <<< SKEW_DD_LOW_BITS)
                  | skew_diff_t'(low_diff1_r[k][SKEW_DD_LOW_BITS-1:0]);
    end
    freq13_r <= skew_freq13_t'(SKEW_DRIFT_GAIN) * skew_freq13_t'(freq1_r);
  end

  always_ff @(posedge i_clk) begin
    window_t [INTERLEAVES-1:0] level;
    level = window1_r;
    for (int l = PREFIX_FIRST; l < PREFIX_AHEAD; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    window2_r <= level;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: window sums of spacing terms, scaled decision-directed sums
  // ---------------------------------------------------------------------------
  // The spacing terms are negated here, where it costs nothing, so that the
  // last stage takes the running sum as it is. The sums cannot overflow.
  // Entry j holds the terms max(0, j-15) to j, that is min(j+1, 16) totals
  // less the agreements of window2_r.
  // The multiples of the drift gain leave this stage in carry-save form, one
  // 3:2 compression of the shifted copies of 13 F, so that their carry
  // chain falls into the next stage. The two vectors are exact modulo the
  // width of 7 * 13 F, which holds the true value. keep on the multiples:
  // bits that two multiples share would otherwise be joined into single
  // registers.
  (* keep *)skew_run_t   [INTERLEAVES-1:0] spacing_r;
  skew_value_t [INTERLEAVES-1:0] directed3_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple_sum_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple_carry_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < INTERLEAVES; j++) begin
      spacing_r[j] <= skew_run_t'(total_r[j%TOTAL_COPIES]) * skew_run_t'(window_terms(j)) -
          (skew_run_t'(window2_r[j]) <<< LOG2_I);
    end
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
  // Stages 4 and 5: running sum of the spacing terms
  // ---------------------------------------------------------------------------
  // The multiples are joined in stage 4, at the width of 7 * 13 F. Interleave
  // k = 8a + b takes its drift in stage 5 from 8 times multiple a plus
  // multiple b, rounded, and the decision-directed estimate takes the drift
  // in stage 6.
  localparam int MULTIPLE_BITS = SKEW_FREQ13_BITS + DIGIT_BITS;

  typedef logic signed [MULTIPLE_BITS-1:0] multiple_t;

  // The drift stays below 512 in magnitude, so a decision-directed sum that
  // is clamped to +-16383 before the drift is added still clamps to the same
  // estimate, and the last addition is only 17 bits wide.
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

  skew_run_t   [INTERLEAVES-1:0] prefix4_r;
  skew_run_t   [INTERLEAVES-1:0] prefix5_r;
  skew_value_t [INTERLEAVES-1:0] directed4_r;
  (* keep *)skew_drift_t [     DIGITS-1:0] multiple4_r;
  near_t       [INTERLEAVES-1:0] drift5_r;
  near_t       [INTERLEAVES-1:0] directed5_r;
  shift_wide_t                   blind_shift4_r;
  shift_wide_t                   blind_shift5_r;

  always_ff @(posedge i_clk) begin
    skew_run_t [INTERLEAVES-1:0] level;
    level = spacing_r;
    for (int l = PREFIX_AHEAD; l < PREFIX_EARLY; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    prefix4_r   <= level;
    directed4_r <= directed3_r;
    for (int j = 0; j < DIGITS; j++) begin
      multiple_t joined;
      joined = multiple_t'(multiple_sum_r[j]) + multiple_t'(multiple_carry_r[j]);
      multiple4_r[j] <= skew_drift_t'(joined);
    end
    blind_shift4_r <= shift_wide_t'(log2_r[3]) + shift_wide_t'(LOG2_I) - shift_wide_t'(SKEW_BLIND_SCALE)
                    - shift_wide_t'(SKEW_EST_FRAC);
  end

  always_ff @(posedge i_clk) begin
    skew_run_t [INTERLEAVES-1:0] level;
    level = prefix4_r;
    for (int l = PREFIX_EARLY; l < LOG2_I; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    prefix5_r      <= level;
    blind_shift5_r <= blind_shift4_r;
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
  // prefix5_r[k] sums the negated spacing terms 0..k, so interleave k takes
  // entry k-1.
  skew_est_t [INTERLEAVES-1:0] est6_r;

  always_ff @(posedge i_clk) begin
    est6_r[0] <= '0;
    for (int k = 1; k < INTERLEAVES; k++) begin
      skew_est_t est;
      if (directed_r[STAGES-2]) begin
        near_sum_t directed_sum;
        directed_sum = near_sum_t'(directed5_r[k]) + near_sum_t'(drift5_r[k]);
        est = clamp_est(skew_value_t'(directed_sum));
      end else begin
        est = clamp_est(skew_value_t'(prefix5_r[k-1]) >>> blind_shift5_r);
      end
      est6_r[k] <= est;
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
  // The blind scale needs L + log2(I) >= 11, which holds from 16 symbols up
  initial begin
    assert (SYMBOLS >= 16)
    else $fatal(1, "gbk_cal_skew_solve needs SYMBOLS of 16 or more");
  end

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
