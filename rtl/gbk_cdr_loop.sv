// =============================================================================
// gbk_cdr_loop.sv : CDR loop filter, gear and lock detector
// =============================================================================

module gbk_cdr_loop
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_soft_rst,
    input  cdr_cfg_t    i_cfg,
    input  logic        i_valid,
    input  sum_rows_t   i_sum_rows,
    input  ambiguous_t  i_ambiguous,
    output phase_t      o_phase,
    output freq_t       o_freq,
    output logic        o_locked,
    output logic        o_settled,
    output logic        o_saturated,
    output cdr_events_t o_events
);

  localparam int WORD_SHIFT = word_shift(SYMBOLS);
  localparam int SYMBOLS_LOG2 = $clog2(SYMBOLS);
  localparam step_t STEP_LIMIT = step_t'(step_codes(SYMBOLS)) <<< CODE_LSB;
  localparam step_t PROPORTIONAL_LIMIT = STEP_LIMIT <<< 1;
  localparam fast_t CLAMP_ABOVE = -fast_t'(STEP_LIMIT) - fast_t'(1);
  localparam fast_t CLAMP_BELOW = fast_t'(STEP_LIMIT);
  localparam int PROPORTIONAL_BITS = CODE_LSB + $clog2(2 * step_codes(SYMBOLS) + 1) + 1;
  localparam int MAGNITUDE_BITS = DETECT_BITS - 1;
  localparam int SLEW_CYCLES = SLEW_CODES / step_codes(SYMBOLS);
  localparam int SLEW_BITS = $clog2(SLEW_CYCLES + 1);
  localparam int RATIO_BITS = LOCK_BITS + BAD_RATIO_LOG2;
  localparam int AMBIGUOUS_TEST_BITS = AMBIGUOUS_BITS + SYMBOLS_LOG2 + 1;
  localparam int SETTLE_BITS = WINDOW_SUM_BITS + 1;
  localparam int FD_BITS = CROSS_BITS + GAIN_BITS;
  localparam int MEAN_LIMIT_MAX = 2 ** MEAN_LIMIT_BITS - 1;
  localparam int LIMIT_MAX = 2 ** LIMIT_BITS - 1;

  // The loop restarts its acquisition whenever it is off or in soft reset
  logic restart;

  assign restart = !i_cfg.en || i_soft_rst;

  phase_t                      phase_r;
  freq_t                       freq_r;
  logic                        locked_r;
  logic                        settled_r;
  logic        [SLEW_BITS-1:0] slew_r;
  logic                        slew_up_r;
  logic                        next_slew_up_r;
  count_t                      window_r;
  count_t                      judged_r;
  count_t                      bad_r;
  window_sum_t                 sum_r;
  window_sum_t                 steps_r;
  logic                        enabled_r;

  logic                        armed;

  assign armed = !locked_r && i_cfg.fd_en;

  // ---------------------------------------------------------------------------
  // Cycle 9: gear and gain shifts
  // ---------------------------------------------------------------------------
  // A word that meets a restart is dropped here, so the first update after an
  // enable or a soft reset adds only the cleared frequency accumulator.
  logic    used;
  detect_t word_sum;
  detect_t detect;
  scaled_t scaled;

  // Carry-save tree and one prefix add, as the loop's other sums
  detect_t rows_sum;
  detect_t rows_carry;

  gbk_csa_tree #(
      .ROWS (SUM_ROWS),
      .WIDTH(DETECT_BITS)
  ) u_word_tree (
      .i_row  (i_sum_rows),
      .o_sum  (rows_sum),
      .o_carry(rows_carry)
  );

  assign word_sum = detect_t'(prefix_add(fast_t'(rows_sum), fast_t'(rows_carry)));

  assign used = i_valid && !restart;
  assign detect = used ? word_sum <<< WORD_SHIFT : '0;
  assign scaled = scaled_t'(detect) <<< GAIN_BITS;

  function automatic shift_t drop(shift_t shift, shift_t amount);
    return shift > amount ? shift - amount : '0;
  endfunction

  logic   acquiring;
  shift_t kp;
  shift_t ki;

  assign acquiring = i_cfg.gear_en && !settled_r;
  assign kp        = acquiring ? drop(i_cfg.kp_shift, shift_t'(ACQ_KP_DROP)) : i_cfg.kp_shift;

  always_comb begin
    if (armed) begin
      ki = i_cfg.ka_shift;
    end else if (acquiring) begin
      ki = drop(i_cfg.ki_shift, shift_t'(ACQ_KI_DROP));
    end else begin
      ki = i_cfg.ki_shift;
    end
  end

  // The proportional term is held to twice the step clamp. Beyond that the
  // clamped step and the window's step sum are the same, because the
  // frequency accumulator never exceeds the clamp, and the narrower term
  // shortens the sign tests of cycle 10.
  typedef logic signed [PROPORTIONAL_BITS-1:0] proportional_t;

  step_t         proportional_shifted;
  proportional_t proportional_nxt;
  proportional_t proportional_clamped_nxt;

  function automatic proportional_t clamp_step(step_t step, step_t bound);
    proportional_t held;
    held = proportional_t'(step);
    if (step > bound) begin
      held = proportional_t'(bound);
    end else if (step < -bound) begin
      held = proportional_t'(-bound);
    end
    return held;
  endfunction

  // A copy held to the step clamp itself feeds the window's step sum, so the
  // slip test of cycle 10 starts from a register
  assign proportional_shifted     = step_t'(scaled) >>> kp;
  assign proportional_nxt         = clamp_step(proportional_shifted, PROPORTIONAL_LIMIT);
  assign proportional_clamped_nxt = clamp_step(proportional_shifted, STEP_LIMIT);

  logic       [MAGNITUDE_BITS-1:0] magnitude_nxt;
  ambiguous_t                      ambiguous_nxt;

  assign magnitude_nxt = MAGNITUDE_BITS'(detect < 0 ? -detect : detect);
  assign ambiguous_nxt = used ? i_ambiguous : '0;

  logic                               used_r;
  detect_t                            detect_r;
  proportional_t                      proportional_r;
  proportional_t                      proportional_clamped_r;
  step_t                              integral_r;
  logic          [MAGNITUDE_BITS-1:0] magnitude_r;
  ambiguous_t                         ambiguous_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r                 <= 1'b0;
      detect_r               <= '0;
      proportional_r         <= '0;
      proportional_clamped_r <= '0;
      integral_r             <= '0;
      magnitude_r            <= '0;
      ambiguous_r            <= '0;
    end else begin
      used_r                 <= used;
      detect_r               <= detect;
      proportional_r         <= proportional_nxt;
      proportional_clamped_r <= proportional_clamped_nxt;
      integral_r             <= step_t'(scaled) >>> ki;
      magnitude_r            <= magnitude_nxt;
      ambiguous_r            <= ambiguous_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: phase step
  // ---------------------------------------------------------------------------
  // The sum and both clamped alternatives are formed side by side and then
  // selected, to keep an add, a clamp and a second add out of one cycle. The
  // clamp tests are the signs of P + f against -(C + 1) and +C.
  fast_t  step_above;
  fast_t  step_below;
  phase_t phase_free;
  phase_t phase_up;
  phase_t phase_down;
  phase_t phase_tracked;

  assign step_above = add3(fast_t'(proportional_r), fast_t'(freq_r), CLAMP_ABOVE);
  assign step_below = add3(fast_t'(proportional_r), fast_t'(freq_r), CLAMP_BELOW);
  assign phase_free = phase_t'(add3(fast_t'(phase_r), fast_t'(proportional_r), fast_t'(freq_r)));
  assign phase_up   = phase_r + phase_t'(STEP_LIMIT);
  assign phase_down = phase_r - phase_t'(STEP_LIMIT);

  function automatic phase_t clamp(fast_t above, fast_t below, phase_t up, phase_t down,
                                   phase_t free);
    phase_t phase;
    phase = free;
    if (!above[FAST_BITS-1]) begin
      phase = up;
    end else if (below[FAST_BITS-1]) begin
      phase = down;
    end
    return phase;
  endfunction

  assign phase_tracked = clamp(step_above, step_below, phase_up, phase_down, phase_free);

  // A slew replaces the proportional term by a full step, which moves the
  // phase half a UI away from a false lock point of the detector without
  // leaving the step clamp. Its step is formed beside the tracking step and
  // selected last.
  step_t  slew_step;
  fast_t  slew_above;
  fast_t  slew_below;
  phase_t phase_slewed_free;
  phase_t phase_slewed;
  phase_t phase_step;
  logic   slewing;

  assign slewing           = slew_r != '0;
  assign slew_step         = slew_up_r ? STEP_LIMIT : -STEP_LIMIT;
  assign slew_above        = add3(fast_t'(freq_r), fast_t'(slew_step), CLAMP_ABOVE);
  assign slew_below        = add3(fast_t'(freq_r), fast_t'(slew_step), CLAMP_BELOW);
  assign phase_slewed_free = phase_t'(add3(fast_t'(phase_r), fast_t'(freq_r), fast_t'(slew_step)));
  assign phase_slewed      = clamp(slew_above, slew_below, phase_up, phase_down, phase_slewed_free);
  assign phase_step        = slewing ? phase_slewed : phase_tracked;

  // ---------------------------------------------------------------------------
  // Cycle 10: frequency detector and accumulator
  // ---------------------------------------------------------------------------
  cross_t cross_product;

  gbk_cdr_fd #(
      .SYMBOLS(SYMBOLS)
  ) u_fd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (restart),
      .i_used          (used_r),
      .i_detect        (detect_r),
      .i_detect_next   (detect),
      .i_ambiguous     (ambiguous_r),
      .i_ambiguous_next(ambiguous_nxt),
      .i_mean_shift    (i_cfg.mean_shift),
      .o_cross         (cross_product)
  );

  // The accumulator is held to the step clamp, because a larger value only
  // slips at the clamp while the detector drives it further away. The sum is
  // formed beside its two clamp tests, which are the signs of the same rows
  // against -(C + 1) and +C, so that no compare waits on the sum.
  logic signed [FD_BITS-1:0] fd_term;
  fast_t freq_driven;
  freq_t freq_free;
  fast_t freq_above;
  fast_t freq_below;
  logic freq_high;
  logic freq_low;
  freq_t freq_integrated;
  logic freq_clamped;

  assign fd_term = ((FD_BITS'(cross_product) <<< GAIN_BITS) >>> i_cfg.fd_shift) >>> WORD_SHIFT;
  assign freq_driven = armed ? fast_t'(fd_term) : '0;
  assign freq_free = freq_t'(add3(fast_t'(freq_r), fast_t'(integral_r), freq_driven));
  assign freq_above = add4(fast_t'(freq_r), fast_t'(integral_r), freq_driven, CLAMP_ABOVE);
  assign freq_below = add4(fast_t'(freq_r), fast_t'(integral_r), freq_driven, CLAMP_BELOW);
  assign freq_high = !freq_above[FAST_BITS-1];
  assign freq_low = freq_below[FAST_BITS-1];

  always_comb begin
    if (freq_high) begin
      freq_integrated = freq_t'(STEP_LIMIT);
    end else if (freq_low) begin
      freq_integrated = freq_t'(-STEP_LIMIT);
    end else begin
      freq_integrated = freq_free;
    end
  end

  assign freq_clamped = freq_high || freq_low;

  // ---------------------------------------------------------------------------
  // Cycle 10: lock detector windows
  // ---------------------------------------------------------------------------
  logic       [   LOCK_BITS:0] window_count;
  logic                        window_end;
  logic                        judging;
  logic                        judged;
  logic                        large_sum;
  logic                        crowded;
  logic                        bad;
  logic       [LIMIT_BITS-1:0] limit;
  ambiguous_t                  ambiguous_limit;
  count_t                      judged_total;
  count_t                      bad_total;
  count_t                      judged_more;
  count_t                      bad_more;
  logic                        pass_unjudged;
  logic                        pass_good;
  logic                        pass_bad;
  logic                        pass;

  // The window length is max(DWELL, 16), and each comparison with it is split
  // into one with DWELL and one with 16, so the setting meets only a
  // comparator on its way to the state.
  assign window_count = window_r + 1'b1;
  assign window_end = window_count >= (LOCK_BITS + 1)'(i_cfg.lock_dwell) && window_count >= (LOCK_BITS + 1)'(DWELL_MIN);
  assign judging = window_r >= (i_cfg.lock_dwell >> 1) && window_r >= count_t'(DWELL_MIN / 2);
  assign limit = i_cfg.lock_limit[LIMIT_BITS-1:0];
  assign ambiguous_limit = i_cfg.lock_limit[LIMIT_BITS+:AMBIGUOUS_BITS];
  assign judged = used_r && (locked_r || judging);
  assign large_sum = magnitude_r >= (MAGNITUDE_BITS'(limit) << LIMIT_LSB);
  assign crowded = (AMBIGUOUS_TEST_BITS'(ambiguous_r) << 4)
      > AMBIGUOUS_TEST_BITS'(ambiguous_limit) * AMBIGUOUS_TEST_BITS'(SYMBOLS);
  assign bad = judged && (large_sum || crowded);

  // Counts stay below the window length, but saturate all the same
  assign judged_total = &judged_r ? judged_r : judged_r + count_t'(judged);
  assign bad_total = &bad_r ? bad_r : bad_r + count_t'(bad);

  // The verdict is formed for each outcome of this cycle's word and selected
  // by it, to keep the limit comparisons apart from the count comparison.
  function automatic logic ratio_ok(count_t bad_count, count_t judged_count);
    return judged_count != '0 && (RATIO_BITS'(bad_count) << BAD_RATIO_LOG2) <= RATIO_BITS'(judged_count);
  endfunction

  assign judged_more   = &judged_r ? judged_r : judged_r + 1'b1;
  assign bad_more      = &bad_r ? bad_r : bad_r + 1'b1;
  assign pass_unjudged = ratio_ok(bad_r, judged_r);
  assign pass_good     = ratio_ok(bad_r, judged_more);
  assign pass_bad      = ratio_ok(bad_more, judged_more);
  assign pass          = !judged ? pass_unjudged : bad ? pass_bad : pass_good;

  // ---------------------------------------------------------------------------
  // Cycle 10: window sums, settle and slip tests
  // ---------------------------------------------------------------------------
  // The exact sum fits FAST_BITS, so it overflows the window sum exactly when
  // its bits from the window sum's sign up are not all equal
  localparam int OVERFLOW_BITS = FAST_BITS - WINDOW_SUM_BITS + 1;

  function automatic window_sum_t add_saturated(window_sum_t sum, window_sum_t addend,
                                                output logic saturated);
    fast_t                     total;
    logic  [OVERFLOW_BITS-1:0] top;
    total = prefix_add(fast_t'(sum), fast_t'(addend));
    top = total[FAST_BITS-1:WINDOW_SUM_BITS-1];
    saturated = top != '0 && top != '1;
    if (saturated) return total[FAST_BITS-1] ? WINDOW_SUM_MIN : WINDOW_SUM_MAX;
    return window_sum_t'(total);
  endfunction

  window_sum_t sum_total;
  window_sum_t steps_total;
  logic        sum_clamped;
  logic        steps_clamped;
  window_sum_t sum_added;
  logic        sum_added_clamped;
  window_sum_t steps_slewed;
  logic        steps_slewed_clamped;
  window_sum_t steps_tracked;
  logic        steps_tracked_clamped;

  // The step sum is formed for the slew step and for the proportional term,
  // and the slew state selects last
  always_comb begin
    sum_added = add_saturated(sum_r, window_sum_t'(detect_r), sum_added_clamped);
    steps_slewed = add_saturated(steps_r, window_sum_t'(slew_step), steps_slewed_clamped);
    steps_tracked =
        add_saturated(steps_r, window_sum_t'(proportional_clamped_r), steps_tracked_clamped);
  end

  assign steps_total = slewing ? steps_slewed : steps_tracked;
  assign steps_clamped = slewing ? steps_slewed_clamped : steps_tracked_clamped;

  assign sum_total = judged ? sum_added : sum_r;
  assign sum_clamped = judged && sum_added_clamped;

  // Slip test
  // |STEPS'| >= SLIP * 2^16 is taken on the unsaturated sum, which gives the
  // same answer because the threshold lies far inside the saturation range.
  // The tests for the slew step and for the proportional step are formed side
  // by side and selected last.
  function automatic logic beyond(window_sum_t steps, step_t step, fast_t threshold);
    fast_t above;
    fast_t below;
    above = add4(fast_t'(steps), fast_t'(step), ~threshold, fast_t'(1));
    below = add4(fast_t'(steps), fast_t'(step), threshold, -fast_t'(1));
    return !above[FAST_BITS-1] || below[FAST_BITS-1];
  endfunction

  fast_t slip_threshold;
  logic  slip_slewed;
  logic  slip_tracked;
  logic  slip;

  assign slip_threshold = fast_t'(i_cfg.slip) <<< SLIP_LSB;
  assign slip_slewed    = beyond(steps_r, slew_step, slip_threshold);
  assign slip_tracked   = beyond(steps_r, step_t'(proportional_clamped_r), slip_threshold);
  assign slip           = locked_r && (slewing ? slip_slewed : slip_tracked);

  // Every judged word adds MEAN_LIMIT and LIMIT of its own cycle to the
  // window's settle and false-lock limits, so no multiplier meets the window
  // end.
  typedef logic [SETTLE_BITS-1:0] allowance_t;

  logic       counted;
  allowance_t settle_limit_r;
  allowance_t false_limit_r;
  allowance_t settle_limit_nxt;
  allowance_t false_limit_nxt;

  assign counted = judged && !(&judged_r);

  always_comb begin
    settle_limit_nxt = settle_limit_r + allowance_t'(i_cfg.mean_limit);
    false_limit_nxt  = false_limit_r + allowance_t'(limit);
    if (restart || window_end) begin
      settle_limit_nxt = '0;
      false_limit_nxt  = '0;
    end else if (!counted) begin
      settle_limit_nxt = settle_limit_r;
      false_limit_nxt  = false_limit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_limit_r <= '0;
      false_limit_r  <= '0;
    end else begin
      settle_limit_r <= settle_limit_nxt;
      false_limit_r  <= false_limit_nxt;
    end
  end

  // Settle and false-lock tests
  // |SUM'| <= limit + share for a judged word is tested on the exact sum
  // sum_r + D as two signed bounds, and on both saturation values, beside
  // the add, and the overflow of the add selects last. The tests with and
  // without this cycle's word are selected by the judging compare, because
  // that compare waits on DWELL.
  // The bounds are the signs of sum - share - limit - 1 and of
  // -sum - share - limit - 1, taken as sums of inverted rows. A plain
  // negate and compare on the window sum ripples through all of its bits.
  function automatic logic bounded(window_sum_t sum, allowance_t share, allowance_t limit_sum);
    fast_t high;
    fast_t low;
    high = add3_carry(fast_t'(sum), ~fast_t'(share), ~fast_t'(limit_sum), 1'b1);
    low  = add4(~fast_t'(sum), ~fast_t'(share), ~fast_t'(limit_sum), fast_t'(2));
    return high[FAST_BITS-1] && low[FAST_BITS-1];
  endfunction

  // high is negative exactly when sum_r + D - share - limit <= 0, and low
  // when -(sum_r + D) - share - limit <= 0. over is negative unless the add
  // overflows upwards, and under is negative when it overflows downwards.
  function automatic logic bounded_added(window_sum_t sum, detect_t addend, allowance_t share,
                                         allowance_t limit_sum);
    fast_t high;
    fast_t low;
    fast_t over;
    fast_t under;
    high  = add5(fast_t'(sum), fast_t'(addend), ~fast_t'(share), ~fast_t'(limit_sum), fast_t'(1));
    low   = add5(~fast_t'(sum), ~fast_t'(addend), ~fast_t'(share), ~fast_t'(limit_sum), fast_t'(3));
    over  = add3(fast_t'(sum), fast_t'(addend), -fast_t'(WINDOW_SUM_MAX) - fast_t'(1));
    under = add3(fast_t'(sum), fast_t'(addend), -fast_t'(WINDOW_SUM_MIN));
    if (!over[FAST_BITS-1]) return bounded(WINDOW_SUM_MAX, share, limit_sum);
    if (under[FAST_BITS-1]) return bounded(WINDOW_SUM_MIN, share, limit_sum);
    return high[FAST_BITS-1] && low[FAST_BITS-1];
  endfunction

  allowance_t mean_share;
  allowance_t limit_share;
  logic settle_judged;
  logic settle_held;
  logic false_judged;
  logic false_held;
  logic settle;
  logic false_lock;

  assign mean_share    = &judged_r ? '0 : allowance_t'(i_cfg.mean_limit);
  assign limit_share   = &judged_r ? '0 : allowance_t'(limit);
  assign settle_judged = bounded_added(sum_r, detect_r, mean_share, settle_limit_r);
  assign settle_held   = bounded(sum_r, '0, settle_limit_r);
  assign false_judged  = bounded_added(sum_r, detect_r, limit_share, false_limit_r);
  assign false_held    = bounded(sum_r, '0, false_limit_r);
  assign settle        = judged ? settle_judged : settle_held;
  assign false_lock    = judged ? false_judged : false_held;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  phase_t                      phase_nxt;
  freq_t                       freq_nxt;
  logic                        locked_nxt;
  logic                        settled_nxt;
  count_t                      window_nxt;
  count_t                      judged_nxt;
  count_t                      bad_nxt;
  window_sum_t                 sum_nxt;
  window_sum_t                 steps_nxt;
  logic        [SLEW_BITS-1:0] slew_nxt;
  logic                        slew_up_nxt;
  logic                        next_slew_up_nxt;
  logic                        saturated_nxt;
  cdr_events_t                 events_nxt;

  always_comb begin
    phase_nxt                  = phase_step;
    freq_nxt                   = freq_integrated;
    locked_nxt                 = locked_r;
    settled_nxt                = settled_r;
    window_nxt                 = window_r + 1'b1;
    judged_nxt                 = judged_total;
    bad_nxt                    = bad_total;
    sum_nxt                    = sum_total;
    steps_nxt                  = steps_total;
    slew_nxt                   = slewing ? slew_r - 1'b1 : '0;
    slew_up_nxt                = slew_up_r;
    next_slew_up_nxt           = next_slew_up_r;
    saturated_nxt              = freq_clamped;
    events_nxt.slip            = window_end && slip;
    events_nxt.sum_saturated   = sum_clamped;
    events_nxt.steps_saturated = steps_clamped;

    if (window_end) begin
      window_nxt = '0;
      judged_nxt = '0;
      bad_nxt    = '0;
      sum_nxt    = '0;
      steps_nxt  = '0;
      if (!pass || slip) begin
        locked_nxt  = 1'b0;
        settled_nxt = 1'b0;
      end else if (!locked_r) begin
        locked_nxt = 1'b1;
      end else if (settle) begin
        settled_nxt = 1'b1;
      end
      if (!pass && armed && false_lock) begin
        slew_nxt         = SLEW_BITS'(SLEW_CYCLES);
        slew_up_nxt      = next_slew_up_r;
        next_slew_up_nxt = !next_slew_up_r;
      end
    end

    // The phase holds in the first cycle with the loop off, because the
    // register file takes the live code at the end of that cycle and PI_CODE
    // still holds the code of the cycle before.
    if (restart) begin
      phase_nxt        = i_cfg.en || enabled_r ? phase_r : phase_t'(i_cfg.pi_code) << CODE_LSB;
      freq_nxt         = '0;
      locked_nxt       = 1'b0;
      settled_nxt      = 1'b0;
      window_nxt       = '0;
      judged_nxt       = '0;
      bad_nxt          = '0;
      sum_nxt          = '0;
      steps_nxt        = '0;
      slew_nxt         = '0;
      slew_up_nxt      = 1'b1;
      next_slew_up_nxt = 1'b1;
      saturated_nxt    = 1'b0;
      events_nxt       = '0;
    end
  end

  logic        saturated_r;
  cdr_events_t events_r;

  // Loop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= '0;
      freq_r         <= '0;
      locked_r       <= 1'b0;
      settled_r      <= 1'b0;
      slew_r         <= '0;
      slew_up_r      <= 1'b1;
      next_slew_up_r <= 1'b1;
      events_r       <= '0;
      enabled_r      <= 1'b0;
    end else begin
      phase_r        <= phase_nxt;
      freq_r         <= freq_nxt;
      locked_r       <= locked_nxt;
      settled_r      <= settled_nxt;
      slew_r         <= slew_nxt;
      slew_up_r      <= slew_up_nxt;
      next_slew_up_r <= next_slew_up_nxt;
      events_r       <= events_nxt;
      enabled_r      <= i_cfg.en;
    end
  end

  // Window counts and sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r    <= '0;
      judged_r    <= '0;
      bad_r       <= '0;
      sum_r       <= '0;
      steps_r     <= '0;
      saturated_r <= 1'b0;
    end else begin
      window_r    <= window_nxt;
      judged_r    <= judged_nxt;
      bad_r       <= bad_nxt;
      sum_r       <= sum_nxt;
      steps_r     <= steps_nxt;
      saturated_r <= saturated_nxt;
    end
  end

  // The detector polarity is set upstream
  logic unused_cfg;
  assign unused_cfg  = i_cfg.dfe_sub;

  assign o_phase     = phase_r;
  assign o_freq      = freq_r;
  assign o_locked    = locked_r;
  assign o_settled   = settled_r;
  assign o_saturated = saturated_r;
  assign o_events    = events_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_settled_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_r |-> locked_r);

  a_counts_judged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_r <= judged_r && judged_r <= window_r);

  a_limits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settle_limit_r <= allowance_t'(MEAN_LIMIT_MAX) * allowance_t'(judged_r)
      && false_limit_r <= allowance_t'(LIMIT_MAX) * allowance_t'(judged_r));

  a_no_x_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {phase_r, freq_r, locked_r, settled_r, slew_r, window_r, sum_r, steps_r, saturated_r}
  ));
`endif

endmodule
