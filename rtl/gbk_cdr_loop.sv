// =============================================================================
// gbk_cdr_loop.sv : CDR loop filter, lock detector and frequency search
// =============================================================================

module gbk_cdr_loop
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_soft_rst,
    input  cdr_cfg_t   i_cfg,
    input  logic       i_valid,
    input  sum_rows_t  i_sum_rows,
    input  ambiguous_t i_ambiguous,
    output phase_t     o_phase,
    output freq_t      o_freq,
    output logic       o_locked,
    output logic       o_settled,
    output logic       o_saturated
);

  localparam int WORD_SHIFT = word_shift(SYMBOLS);
  localparam step_t STEP_LIMIT = step_t'(step_codes(SYMBOLS)) <<< CODE_LSB;
  localparam int MAGNITUDE_BITS = DETECT_BITS - 1;
  localparam int SLEW_CYCLES = SLEW_CODES / step_codes(SYMBOLS);
  localparam int SLEW_BITS = $clog2(SLEW_CYCLES + 1);
  localparam int RATIO_BITS = LOCK_BITS + BAD_RATIO_LOG2;

  // The loop restarts its acquisition whenever it is off or in soft reset
  logic restart;

  assign restart = !i_cfg.en || i_soft_rst;

  phase_t  phase_r;
  freq_t   freq_r;
  logic    locked_r;
  logic    settled_r;
  preset_t preset_r;
  logic    second_r;
  logic [SLEW_BITS-1:0] slew_r;
  count_t  window_r;
  count_t  judged_r;
  count_t  bad_r;

  // ---------------------------------------------------------------------------
  // Cycle 9: gear and gain shifts
  // ---------------------------------------------------------------------------
  // A word that meets a restart is dropped here, so the first update after an
  // enable or a soft reset adds only the cleared frequency accumulator.
  logic    used;
  detect_t word_sum;
  detect_t detect;
  scaled_t scaled;

  always_comb begin
    word_sum = '0;
    for (int row = 0; row < SUM_ROWS; row++) begin
      word_sum = word_sum + i_sum_rows[row];
    end
  end

  assign used   = i_valid && !restart;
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
  assign ki        = acquiring ? drop(i_cfg.ki_shift, shift_t'(ACQ_KI_DROP)) : i_cfg.ki_shift;

  logic       [MAGNITUDE_BITS-1:0] magnitude_nxt;
  ambiguous_t                      ambiguous_nxt;

  assign magnitude_nxt = MAGNITUDE_BITS'(detect < 0 ? -detect : detect);
  assign ambiguous_nxt = used ? i_ambiguous << WORD_SHIFT : '0;

  logic                            used_r;
  step_t                           proportional_r;
  step_t                           integral_r;
  logic       [MAGNITUDE_BITS-1:0] magnitude_r;
  ambiguous_t                      ambiguous_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r         <= 1'b0;
      proportional_r <= '0;
      integral_r     <= '0;
      magnitude_r    <= '0;
      ambiguous_r    <= '0;
    end else begin
      used_r         <= used;
      proportional_r <= step_t'(scaled) >>> kp;
      integral_r     <= step_t'(scaled) >>> ki;
      magnitude_r    <= magnitude_nxt;
      ambiguous_r    <= ambiguous_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: phase step
  // ---------------------------------------------------------------------------
  // The sum and both clamped alternatives are formed side by side and then
  // selected, to keep an add, a clamp and a second add out of one cycle.
  step_t  above;
  step_t  below;
  phase_t phase_free;
  phase_t phase_up;
  phase_t phase_down;
  phase_t phase_tracked;

  assign above      = proportional_r + step_t'(freq_r) - STEP_LIMIT;
  assign below      = proportional_r + step_t'(freq_r) + STEP_LIMIT;
  assign phase_free = phase_r + phase_t'(proportional_r) + phase_t'(freq_r);
  assign phase_up   = phase_r + phase_t'(STEP_LIMIT);
  assign phase_down = phase_r - phase_t'(STEP_LIMIT);

  always_comb begin
    if (above > 0) begin
      phase_tracked = phase_up;
    end else if (below < 0) begin
      phase_tracked = phase_down;
    end else begin
      phase_tracked = phase_free;
    end
  end

  // A slew replaces the proportional term by a full step against the preset,
  // which moves the phase about half a UI away from a false lock point of the
  // detector without leaving the step clamp. Its step is formed beside the
  // tracking step and selected last. With the step against the sign of f,
  // only one side of the clamp can apply.
  localparam freq_t SLEW_CLAMP = freq_t'(2 * STEP_LIMIT);

  phase_t slew_step;
  phase_t phase_slewed_free;
  phase_t phase_slewed;
  phase_t phase_step;

  assign slew_step         = freq_r < 0 ? phase_t'(STEP_LIMIT) : -phase_t'(STEP_LIMIT);
  assign phase_slewed_free = phase_r + phase_t'(freq_r) + slew_step;

  always_comb begin
    if (freq_r > SLEW_CLAMP) begin
      phase_slewed = phase_up;
    end else if (freq_r < -SLEW_CLAMP) begin
      phase_slewed = phase_down;
    end else begin
      phase_slewed = phase_slewed_free;
    end
  end

  assign phase_step = slew_r != '0 ? phase_slewed : phase_tracked;

  // ---------------------------------------------------------------------------
  // Cycle 10: frequency accumulator
  // ---------------------------------------------------------------------------
  logic  judging;
  logic  integrate;
  step_t freq_sum;
  freq_t freq_integrated;
  logic  freq_clamped;

  assign integrate = locked_r || !i_cfg.fsearch || judging;
  assign freq_sum  = step_t'(freq_r) + integral_r;

  always_comb begin
    freq_clamped = 1'b1;
    if (freq_sum > step_t'(FREQ_MAX)) begin
      freq_integrated = FREQ_MAX;
    end else if (freq_sum < step_t'(FREQ_MIN)) begin
      freq_integrated = FREQ_MIN;
    end else begin
      freq_integrated = freq_t'(freq_sum);
      freq_clamped    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: lock detector windows
  // ---------------------------------------------------------------------------
  logic       [   LOCK_BITS:0] window_count;
  logic                        window_end;
  logic                        judged;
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
  assign bad = judged && (magnitude_r >= (MAGNITUDE_BITS'(limit) << LIMIT_LSB) || ambiguous_r > ambiguous_limit);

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
  // Frequency search
  // ---------------------------------------------------------------------------
  preset_t preset_next;
  freq_t   preset_value;
  freq_t   preset_current;

  assign preset_next = preset_r == preset_t'(PRESETS - 1) ? '0 : preset_r + 1'b1;
  assign preset_value = freq_t'(preset_multiple(preset_next) * SYMBOLS * (1 << PRESET_STEP_LOG2));
  assign preset_current = freq_t'(preset_multiple(preset_r) * SYMBOLS * (1 << PRESET_STEP_LOG2));

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  phase_t  phase_nxt;
  freq_t   freq_nxt;
  logic    locked_nxt;
  logic    settled_nxt;
  preset_t preset_nxt;
  count_t  window_nxt;
  count_t  judged_nxt;
  count_t  bad_nxt;
  logic    saturated_nxt;
  logic    second_nxt;
  logic [SLEW_BITS-1:0] slew_nxt;

  always_comb begin
    phase_nxt     = phase_step;
    freq_nxt      = integrate ? freq_integrated : freq_r;
    locked_nxt    = locked_r;
    settled_nxt   = settled_r;
    preset_nxt    = preset_r;
    window_nxt    = slew_r != '0 ? window_r : window_r + 1'b1;
    judged_nxt    = judged_total;
    bad_nxt       = bad_total;
    saturated_nxt = integrate && freq_clamped;
    second_nxt    = second_r;
    slew_nxt      = slew_r != '0 ? slew_r - 1'b1 : '0;

    if (window_end) begin
      window_nxt = '0;
      judged_nxt = '0;
      bad_nxt    = '0;
      if (pass) begin
        locked_nxt  = 1'b1;
        settled_nxt = locked_r;
      end else begin
        locked_nxt  = 1'b0;
        settled_nxt = 1'b0;
        if (i_cfg.fsearch) begin
          if (second_r) begin
            preset_nxt = preset_next;
            freq_nxt   = preset_value;
          end else begin
            freq_nxt = preset_current;
            slew_nxt = SLEW_BITS'(SLEW_CYCLES);
          end
          second_nxt    = !second_r;
          saturated_nxt = 1'b0;
        end
      end
    end

    if (restart) begin
      phase_nxt     = i_cfg.en ? phase_r : phase_t'(i_cfg.pi_code) << CODE_LSB;
      freq_nxt      = '0;
      locked_nxt    = 1'b0;
      settled_nxt   = 1'b0;
      preset_nxt    = '0;
      window_nxt    = '0;
      judged_nxt    = '0;
      bad_nxt       = '0;
      saturated_nxt = 1'b0;
      second_nxt    = 1'b0;
      slew_nxt      = '0;
    end
  end

  logic saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      freq_r      <= '0;
      locked_r    <= 1'b0;
      settled_r   <= 1'b0;
      preset_r    <= '0;
      second_r    <= 1'b0;
      slew_r      <= '0;
      window_r    <= '0;
      judged_r    <= '0;
      bad_r       <= '0;
      saturated_r <= 1'b0;
    end else begin
      phase_r     <= phase_nxt;
      freq_r      <= freq_nxt;
      locked_r    <= locked_nxt;
      settled_r   <= settled_nxt;
      preset_r    <= preset_nxt;
      second_r    <= second_nxt;
      slew_r      <= slew_nxt;
      window_r    <= window_nxt;
      judged_r    <= judged_nxt;
      bad_r       <= bad_nxt;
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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_preset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preset_r < preset_t'(PRESETS));

  a_settled_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_r |-> locked_r);

  a_bad_judged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_r <= judged_r && judged_r <= window_r);

  a_no_x_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {phase_r, freq_r, locked_r, settled_r, preset_r, window_r, saturated_r}
  ));
`endif

endmodule
