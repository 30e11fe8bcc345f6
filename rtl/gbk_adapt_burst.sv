// =============================================================================
// gbk_adapt_burst.sv : tracking bursts and holds per loop
// =============================================================================

module gbk_adapt_burst
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Loop state of this cycle
    input logic        [ADAPT_LOOPS-1:0] i_tracking,
    input group_mask_t                   i_commit,

    // Settings of the capture in flight, taken two cycles before its update
    input logic                     i_settings,
    input logic   [ADAPT_LOOPS-1:0] i_enable,
    input shift_t [ADAPT_LOOPS-1:0] i_burst_log2,
    input shift_t [ADAPT_LOOPS-1:0] i_hold_log2,

    // Codes after the update, the cycle before it
    input logic              i_candidate,
    input coef_t [COEFS-1:0] i_codes,

    // Update cycle of a capture that counts for each loop's bursts
    input logic [ADAPT_LOOPS-1:0] i_counts,

    // What the update does to each loop, valid in the update cycle
    output logic  [ADAPT_LOOPS-1:0] o_held,
    output logic  [ADAPT_LOOPS-1:0] o_still,
    output coef_t [      COEFS-1:0] o_held_codes,

    output logic [ADAPT_LOOPS-1:0] o_in_burst,
    output logic [ADAPT_LOOPS-1:0] o_in_hold
);

  typedef enum logic [1:0] {
    PHASE_PLAIN,
    PHASE_BURST,
    PHASE_HOLD
  } phase_e;

  // ---------------------------------------------------------------------------
  // Settings of the capture in flight
  // ---------------------------------------------------------------------------
  logic   [ADAPT_LOOPS-1:0] enable_r;
  shift_t [ADAPT_LOOPS-1:0] burst_read_r;
  shift_t [ADAPT_LOOPS-1:0] hold_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= '0;
      burst_read_r <= '0;
      hold_read_r  <= '0;
    end else if (i_settings) begin
      enable_r     <= i_enable;
      burst_read_r <= i_burst_log2;
      hold_read_r  <= i_hold_log2;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase of each loop
  // ---------------------------------------------------------------------------
  phase_e       [ADAPT_LOOPS-1:0] phase_r;
  burst_count_t [ADAPT_LOOPS-1:0] count_r;
  burst_count_t [ADAPT_LOOPS-1:0] count_base;
  burst_count_t [ADAPT_LOOPS-1:0] count_next;
  shift_t       [ADAPT_LOOPS-1:0] burst_length_r;
  shift_t       [ADAPT_LOOPS-1:0] hold_length_r;
  shift_t       [ADAPT_LOOPS-1:0] burst_length;
  logic         [ADAPT_LOOPS-1:0] first;
  logic         [ADAPT_LOOPS-1:0] burst_ends;
  logic         [ADAPT_LOOPS-1:0] hold_ends;
  logic         [ADAPT_LOOPS-1:0] restart;

  // An update of a plain loop is the first of a burst. A burst keeps the
  // length read for its first update, and a hold the one read for the last
  // update of its burst.
  always_comb begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      first[loop] = phase_r[loop] == PHASE_PLAIN
                 || (phase_r[loop] == PHASE_BURST && count_r[loop] == '0);
      burst_length[loop] = first[loop] ? burst_read_r[loop] : burst_length_r[loop];
      count_base[loop] = phase_r[loop] == PHASE_PLAIN ? '0 : count_r[loop];
      count_next[loop] = count_base[loop] + burst_count_t'(1);
      // The count ends a burst or hold when count + 1 = 2^length, compared
      // as count = 2^length - 1 to keep the increment off this path
      burst_ends[loop] = phase_r[loop] != PHASE_HOLD
                      && count_base[loop] == (burst_count_t'(1) << burst_length[loop]) - 1'b1;
      hold_ends[loop] = phase_r[loop] == PHASE_HOLD
                     && count_base[loop] == (burst_count_t'(1) << hold_length_r[loop]) - 1'b1;
      restart[loop] = !i_tracking[loop] || i_commit[group_of_loop(loop)];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      if (!i_rst_n) begin
        burst_length_r[loop] <= '0;
        hold_length_r[loop]  <= '0;
      end else if (i_counts[loop] && !restart[loop] && enable_r[loop]) begin
        if (first[loop]) burst_length_r[loop] <= burst_read_r[loop];
        if (burst_ends[loop]) hold_length_r[loop] <= hold_read_r[loop];
      end
    end
  end

  // A burst ends only in tracking, while the phase of the update cycle alone
  // decides a hold
  always_comb begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      o_held[loop]  = i_tracking[loop] && enable_r[loop] && burst_ends[loop];
      o_still[loop] = enable_r[loop] && phase_r[loop] == PHASE_HOLD;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      if (!i_rst_n || !i_tracking[loop]) begin
        phase_r[loop] <= PHASE_PLAIN;
        count_r[loop] <= '0;
      end else if (i_commit[group_of_loop(loop)]) begin
        if (phase_r[loop] != PHASE_PLAIN) phase_r[loop] <= PHASE_BURST;
        count_r[loop] <= '0;
      end else if (i_counts[loop]) begin
        if (!enable_r[loop]) begin
          phase_r[loop] <= PHASE_PLAIN;
          count_r[loop] <= '0;
        end else if (burst_ends[loop]) begin
          phase_r[loop] <= PHASE_HOLD;
          count_r[loop] <= '0;
        end else if (hold_ends[loop]) begin
          phase_r[loop] <= PHASE_BURST;
          count_r[loop] <= '0;
        end else begin
          phase_r[loop] <= phase_r[loop] == PHASE_HOLD ? PHASE_HOLD : PHASE_BURST;
          count_r[loop] <= count_next[loop];
        end
      end
    end
  end

  always_comb begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      o_in_burst[loop] = phase_r[loop] == PHASE_BURST;
      o_in_hold[loop]  = phase_r[loop] == PHASE_HOLD;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums of the codes
  // ---------------------------------------------------------------------------
  // The candidate codes are only registered in the cycle before the update,
  // which ends in the integrator's clamp. The update cycle adds them to the
  // sums, and the held value adds the rounding in the same three-input sum.
  burst_sum_t [COEFS-1:0] burst_sum_r;
  burst_sum_t [COEFS-1:0] total;
  coef_t      [COEFS-1:0] codes_r;

  always_ff @(posedge i_clk) begin
    if (i_candidate) begin
      codes_r <= i_codes;
    end
  end

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      total[c] = burst_sum_r[c] + burst_sum_t'(codes_r[c]);
    end
  end

  // Sums restart with every burst; a plain or holding loop keeps them at 0
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COEFS; c++) begin
      if (!i_rst_n || restart[loop_of(c)]) begin
        burst_sum_r[c] <= '0;
      end else if (i_counts[loop_of(c)]) begin
        if (!enable_r[loop_of(
                c
            )] || burst_ends[loop_of(
                c
            )] || phase_r[loop_of(
                c
            )] == PHASE_HOLD) begin
          burst_sum_r[c] <= '0;
        end else begin
          burst_sum_r[c] <= total[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held values
  // ---------------------------------------------------------------------------
  // The mean code, rounded half up, of exactly 2^BL codes lies within the
  // code range. (A + 2^(BL-1)) >>> BL is formed as ((A >>> (BL-1)) + 1) >>> 1,
  // which is equal, so that the shift runs beside the sum and the rounding
  // adds to a value of a few bits.
  typedef logic signed [COEF_BITS+1:0] half_t;

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      shift_t length;
      half_t  half;
      length = burst_length[loop_of(c)];
      half   = half_t'(total[c] >>> (length == '0 ? '0 : length - 1'b1));
      if (length == '0) begin
        o_held_codes[c] = coef_t'(half);
      end else begin
        o_held_codes[c] = coef_t'((half + half_t'(1)) >>> 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar loop = 0; loop < ADAPT_LOOPS; loop++) begin : g_check
    a_plain_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r[loop] == PHASE_PLAIN |-> count_r[loop] == '0);

    a_phase_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r[loop] != 2'd3);

    a_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[loop] < burst_count_t'(1) << BURST_LOG2_MAX);
  end

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_held, o_still, o_in_burst, o_in_hold}
  ));
`endif

endmodule
