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
    input  detect_t    i_sum,
    input  ambiguous_t i_ambiguous,
    output phase_t     o_phase,
    output freq_t      o_freq,
    output logic       o_locked,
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
  // Detector output
  // ---------------------------------------------------------------------------
  typedef logic signed [STEP_BITS:0] lifted_t;

  detect_t detect;
  scaled_t scaled;

  assign detect = i_valid ? i_sum <<< WORD_SHIFT : '0;
  assign scaled = scaled_t'(detect) <<< GAIN_BITS;

  // ---------------------------------------------------------------------------
  // Gear and gain shifts
  // ---------------------------------------------------------------------------
  // The acquisition gear lowers each shift by one or two, but never below
  // zero. The word is shifted by the setting itself, widened by the largest
  // drop, and the gear picks the bits afterwards, so that neither the gear
  // nor the drop sits in front of the shifters.
  logic acquiring;
  logic judging;
  logic integrate;
  logic kp_drop;
  logic ki_drop_one;
  logic ki_drop_two;

  assign acquiring   = i_cfg.gear_en && !settled_r;
  assign integrate   = locked_r || !i_cfg.fsearch || judging;
  assign kp_drop     = acquiring && i_cfg.kp_shift != '0;
  assign ki_drop_one = acquiring && i_cfg.ki_shift == shift_t'(1);
  assign ki_drop_two = acquiring && i_cfg.ki_shift > shift_t'(1);

  lifted_t kp_shifted;
  lifted_t ki_shifted;
  step_t   proportional_term;
  step_t   integral;

  assign kp_shifted = (lifted_t'(scaled) <<< ACQ_KP_DROP) >>> i_cfg.kp_shift;
  assign ki_shifted = (lifted_t'(scaled) <<< ACQ_KI_DROP) >>> i_cfg.ki_shift;

  assign proportional_term = kp_drop ? step_t'(kp_shifted) : step_t'(kp_shifted >>> 1);

  always_comb begin
    if (ki_drop_two) begin
      integral = step_t'(ki_shifted);
    end else if (ki_drop_one) begin
      integral = step_t'(ki_shifted >>> 1);
    end else begin
      integral = step_t'(ki_shifted >>> 2);
    end
  end

  // A slew replaces the proportional term by a full step against the preset,
  // which moves the phase about half a UI away from a false lock point of the
  // detector without leaving the step clamp.
  step_t slew_step;
  step_t proportional;

  assign slew_step    = freq_r < 0 ? STEP_LIMIT : -STEP_LIMIT;
  assign proportional = slew_r != '0 ? slew_step : proportional_term;

  // ---------------------------------------------------------------------------
  // Carry-select sums
  // ---------------------------------------------------------------------------
  // Each sum is cut into short segments that are added for both carries in
  // and then chosen, and the segment sums are kept. Synthesis otherwise
  // rebuilds any carry network on this path as one ripple chain, because its
  // own estimate shows time to spare where the timing report does not.
  localparam int SUMS = 4;
  localparam int FREE = 0;
  localparam int ABOVE = 1;
  localparam int BELOW = 2;
  localparam int INTEGRATED = 3;
  localparam int SEGMENTS = 4;
  localparam int SEGMENT_BITS = 8;
  localparam int TOP_BASE = CDR_FREQ_BITS - 1;

  // Segment boundaries, the top one at the sign bit of the frequency
  function automatic int segment_base(int segment);
    return segment == SEGMENTS ? STEP_BITS : segment == SEGMENTS - 1 ? TOP_BASE : segment * SEGMENT_BITS;
  endfunction

  function automatic step_t csa_sum(step_t a, step_t b, step_t c);
    return a ^ b ^ c;
  endfunction

  function automatic step_t csa_carry(step_t a, step_t b, step_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  step_t [SUMS-1:0] addend_a;
  step_t [SUMS-1:0] addend_b;
  step_t [SUMS-1:0] sum;
  logic  [SUMS-1:0] top_uniform;

  for (genvar k = 0; k < SUMS; k++) begin : g_sum
    logic [SEGMENTS:0] carry;
    logic [       1:0] uniform;

    assign carry[0] = 1'b0;

    for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
      localparam int BASE = segment_base(segment);
      localparam int WIDTH = segment_base(segment + 1) - BASE;

      (* keep *)logic [WIDTH:0] without_carry;
      (* keep *)logic [WIDTH:0] with_carry;

      assign without_carry = (WIDTH + 1)'(addend_a[k][BASE+:WIDTH]) + (WIDTH + 1)'(addend_b[k][BASE+:WIDTH]);
      assign with_carry = (WIDTH + 1)'(addend_a[k][BASE+:WIDTH]) + (WIDTH + 1)'(addend_b[k][BASE+:WIDTH])
          + 1'b1;
      assign {carry[segment+1], sum[k][BASE+:WIDTH]} = carry[segment] ? with_carry : without_carry;

      // The range test of the top segment is made before the choice
      if (segment == SEGMENTS - 1) begin : g_top
        assign uniform[0] = without_carry[WIDTH-1:0] == '0 || &without_carry[WIDTH-1:0];
        assign uniform[1] = with_carry[WIDTH-1:0] == '0 || &with_carry[WIDTH-1:0];
      end
    end

    assign top_uniform[k] = carry[SEGMENTS-1] ? uniform[1] : uniform[0];

    logic unused_carry;
    assign unused_carry = carry[SEGMENTS];
  end

  // ---------------------------------------------------------------------------
  // Phase step
  // ---------------------------------------------------------------------------
  // The free sum and both clamp tests are three-input sums side by side, and
  // the clamped alternatives come from the phase alone.
  step_t  frequency;
  logic   above;
  logic   below;
  phase_t phase_free;
  phase_t phase_up;
  phase_t phase_down;
  phase_t phase_step;

  assign frequency       = step_t'(freq_r);
  assign addend_a[FREE]  = csa_sum(step_t'(phase_r), proportional, frequency);
  assign addend_b[FREE]  = csa_carry(step_t'(phase_r), proportional, frequency);
  assign addend_a[ABOVE] = csa_sum(proportional, frequency, -STEP_LIMIT - 1'b1);
  assign addend_b[ABOVE] = csa_carry(proportional, frequency, -STEP_LIMIT - 1'b1);
  assign addend_a[BELOW] = csa_sum(proportional, frequency, STEP_LIMIT);
  assign addend_b[BELOW] = csa_carry(proportional, frequency, STEP_LIMIT);

  assign above           = !sum[ABOVE][STEP_BITS-1];
  assign below           = sum[BELOW][STEP_BITS-1];
  assign phase_free      = phase_t'(sum[FREE]);
  assign phase_up        = phase_r + phase_t'(STEP_LIMIT);
  assign phase_down      = phase_r - phase_t'(STEP_LIMIT);

  always_comb begin
    if (above) begin
      phase_step = phase_up;
    end else if (below) begin
      phase_step = phase_down;
    end else begin
      phase_step = phase_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency accumulator
  // ---------------------------------------------------------------------------
  freq_t freq_integrated;
  logic  freq_clamped;

  assign addend_a[INTEGRATED] = frequency;
  assign addend_b[INTEGRATED] = integral;

  always_comb begin
    freq_clamped = 1'b1;
    if (top_uniform[INTEGRATED]) begin
      freq_integrated = freq_t'(sum[INTEGRATED]);
      freq_clamped    = 1'b0;
    end else if (sum[INTEGRATED][STEP_BITS-1]) begin
      freq_integrated = FREQ_MIN;
    end else begin
      freq_integrated = FREQ_MAX;
    end
  end

  logic unused_uniform;
  assign unused_uniform = ^top_uniform[BELOW:FREE];

  // ---------------------------------------------------------------------------
  // Lock detector windows
  // ---------------------------------------------------------------------------
  logic                            dwell_short;
  logic                            window_end;
  logic                            judged;
  logic                            bad;
  logic                            negative;
  logic       [MAGNITUDE_BITS-1:0] ones;
  logic       [MAGNITUDE_BITS-1:0] threshold;
  logic                            oversized;
  logic       [    LIMIT_BITS-1:0] limit;
  logic       [AMBIGUOUS_BITS-1:0] ambiguous_limit;
  ambiguous_t                      ambiguous;
  count_t                          judged_total;
  count_t                          bad_total;
  count_t                          judged_more;
  count_t                          bad_more;
  logic                            pass_if_unjudged;
  logic                            pass_if_good;
  logic                            pass_if_bad;
  logic                            pass;

  // The window length is max(DWELL, 16). Each test is made against both
  // lengths side by side, and the end test against DWELL less one compares
  // the count and the count plus one, so that no subtraction feeds a compare.
  assign dwell_short = i_cfg.lock_dwell <= count_t'(DWELL_MIN);
  assign window_end = dwell_short ? window_r >= count_t'(DWELL_MIN - 1)
      : window_r >= i_cfg.lock_dwell || window_r + 1'b1 == i_cfg.lock_dwell;
  assign judging = dwell_short ? window_r >= count_t'(DWELL_MIN / 2) : window_r >= (i_cfg.lock_dwell >> 1);
  assign limit = i_cfg.lock_limit[LIMIT_BITS-1:0];
  assign ambiguous_limit = i_cfg.lock_limit[LIMIT_BITS+:AMBIGUOUS_BITS];
  assign ambiguous = i_ambiguous << WORD_SHIFT;
  assign judged = i_valid && (locked_r || judging);

  // The size test takes the ones' complement of a negative sum, which needs
  // no carry, against the threshold less one. The magnitude keeps its 19-bit
  // width, so the most negative sum counts as zero.
  assign negative = detect[DETECT_BITS-1];
  assign ones = MAGNITUDE_BITS'(negative ? ~detect : detect);
  assign threshold = MAGNITUDE_BITS'(limit) << LIMIT_LSB;
  assign oversized = negative ? threshold == '0 || (!(&ones) && ones >= threshold - 1'b1) : ones >= threshold;
  assign bad = judged && (oversized || ambiguous > ambiguous_limit);

  // Counts stay below the window length, but saturate all the same
  assign judged_total = &judged_r ? judged_r : judged_r + count_t'(judged);
  assign bad_total = &bad_r ? bad_r : bad_r + count_t'(bad);

  // The ratio test is made for each outcome of the word, which comes late
  assign judged_more = &judged_r ? judged_r : judged_r + 1'b1;
  assign bad_more = &bad_r ? bad_r : bad_r + 1'b1;
  assign pass_if_unjudged = judged_r != '0 && (RATIO_BITS'(bad_r) << BAD_RATIO_LOG2) <= RATIO_BITS'(judged_r);
  assign pass_if_good = (RATIO_BITS'(bad_r) << BAD_RATIO_LOG2) <= RATIO_BITS'(judged_more);
  assign pass_if_bad = (RATIO_BITS'(bad_more) << BAD_RATIO_LOG2) <= RATIO_BITS'(judged_more);
  assign pass = bad ? pass_if_bad : judged ? pass_if_good : pass_if_unjudged;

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
  freq_t   freq_held;
  logic    freq_take;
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
    freq_held     = freq_r;
    freq_take     = integrate;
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
            freq_held  = preset_value;
          end else begin
            freq_held = preset_current;
            slew_nxt  = SLEW_BITS'(SLEW_CYCLES);
          end
          freq_take     = 1'b0;
          second_nxt    = !second_r;
          saturated_nxt = 1'b0;
        end
      end
    end

    if (restart) begin
      phase_nxt     = i_cfg.en ? phase_r : phase_t'(i_cfg.pi_code) << CODE_LSB;
      freq_held     = '0;
      freq_take     = 1'b0;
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

  // The integrated frequency is the latest input, so it is chosen last
  assign freq_nxt = freq_take ? freq_integrated : freq_held;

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
