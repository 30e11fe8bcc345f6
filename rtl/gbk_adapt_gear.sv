// =============================================================================
// gbk_adapt_gear.sv : adaptation gear and settle windows per loop
// =============================================================================

module gbk_adapt_gear
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_adapt_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Loop state of this cycle
    input logic       [ADAPT_LOOPS-1:0] i_running,
    input logic       [ADAPT_LOOPS-1:0] i_restart,
    input acq_count_t                   i_acq_updates,
    input limit_t                       i_limit,
    input shift_t                       i_window_log2,

    // Update cycle of a capture that counts for each loop, with its sums
    input logic [ADAPT_LOOPS-1:0] i_counted,
    input sum_t [      COEFS-1:0] i_sums,
    input logic [      COEFS-1:0] i_frozen,

    output logic [ADAPT_LOOPS-1:0] o_tracking,
    output logic [ADAPT_LOOPS-1:0] o_settled
);

  localparam int WINDOW_MAX_LOG2 = WINDOW_COUNT_BITS;
  localparam int BOUND_SCALE = SYMBOLS >= 16 ? SYMBOLS / 16 : 1;

  // ---------------------------------------------------------------------------
  // Gear
  // ---------------------------------------------------------------------------
  acq_count_t [ADAPT_LOOPS-1:0] acq_count_r;
  logic       [ADAPT_LOOPS-1:0] stop;
  logic       [ADAPT_LOOPS-1:0] tracking;

  always_comb begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      stop[loop]     = !i_rst_n || !i_running[loop] || i_restart[loop];
      tracking[loop] = i_running[loop] && acq_count_r[loop] >= i_acq_updates;
    end
  end

  // The count stops at ACQ_UPDATES, so it cannot pass 65535
  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      if (stop[loop]) begin
        acq_count_r[loop] <= '0;
      end else if (!tracking[loop] && i_counted[loop]) begin
        acq_count_r[loop] <= acq_count_r[loop] + acq_count_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // A capture's sums and freeze bits are held from two cycles before its
  // update, and a window sum only moves in an update cycle, so A + G is
  // formed a cycle early, on the value that the window sum holds then. A
  // window cleared in that cycle is taken care of in the update cycle, by
  // the registered clear, so that the clear of a RESTART write reaches no
  // adder. The update cycle then tests -B <= A' <= B, which needs no
  // magnitude.
  typedef logic [WINDOW_SUM_BITS-1:0] magnitude_t;
  typedef logic signed [WINDOW_SUM_BITS:0] bound_t;

  window_sum_t [      COEFS-1:0] window_sum_r;
  window_sum_t [      COEFS-1:0] added_r;
  window_sum_t [      COEFS-1:0] next_sum;
  logic        [ADAPT_LOOPS-1:0] cleared_r;
  logic        [      COEFS-1:0] coef_ok;
  logic        [ADAPT_LOOPS-1:0] keep_clear;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COEFS; c++) begin
      added_r[c] <= i_frozen[c] ? window_sum_r[c] : window_add(window_sum_r[c], i_sums[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= '1;
    end else begin
      cleared_r <= keep_clear;
    end
  end

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      if (cleared_r[loop_of(c)]) begin
        next_sum[c] = i_frozen[c] ? '0 : window_sum_t'(i_sums[c]);
      end else begin
        next_sum[c] = added_r[c];
      end
    end
  end

  // Settle bound, scaled by the word width
  magnitude_t bound;
  bound_t     bound_high;
  bound_t     bound_low;

  assign bound      = magnitude_t'(i_limit) * magnitude_t'(BOUND_SCALE);
  assign bound_high = bound_t'({1'b0, bound});
  assign bound_low  = -bound_high;

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      coef_ok[c] = bound_t'(next_sum[c]) <= bound_high && bound_t'(next_sum[c]) >= bound_low;
    end
  end

  // Close and verdict of each loop
  window_count_t [ADAPT_LOOPS-1:0] window_count_r;
  logic          [ADAPT_LOOPS-1:0] accumulate;
  logic          [ADAPT_LOOPS-1:0] close;
  logic          [ADAPT_LOOPS-1:0] loop_ok;
  logic          [ADAPT_LOOPS-1:0] settled_r;

  // WIN_LOG2 above the largest window is taken as the largest, so that the
  // comparison never needs a count wider than the window
  shift_t                          window_log2;
  assign window_log2 = i_window_log2 > shift_t'(WINDOW_MAX_LOG2) ? shift_t'(WINDOW_MAX_LOG2)
                                                                 : i_window_log2;

  always_comb begin
    loop_ok = '1;
    for (int c = 0; c < COEFS; c++) begin
      if (!coef_ok[c]) loop_ok[loop_of(c)] = 1'b0;
    end
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      keep_clear[loop] = stop[loop] || !tracking[loop];
      accumulate[loop] = !keep_clear[loop] && i_counted[loop];
      close[loop] = accumulate[loop]
                 && ({1'b0, window_count_r[loop]} + 1'b1) >= (WINDOW_COUNT_BITS + 1)'(1) << window_log2;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COEFS; c++) begin
      if (keep_clear[loop_of(c)] || close[loop_of(c)]) begin
        window_sum_r[c] <= '0;
      end else if (accumulate[loop_of(c)]) begin
        window_sum_r[c] <= next_sum[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      if (keep_clear[loop] || close[loop]) begin
        window_count_r[loop] <= '0;
      end else if (accumulate[loop]) begin
        window_count_r[loop] <= window_count_r[loop] + window_count_t'(1);
      end
      if (keep_clear[loop]) begin
        settled_r[loop] <= 1'b0;
      end else if (close[loop]) begin
        settled_r[loop] <= loop_ok[loop];
      end
    end
  end

  assign o_tracking = tracking;
  assign o_settled  = settled_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar loop = 0; loop < ADAPT_LOOPS; loop++) begin : g_check
    // SETTLED only ever follows a tracking cycle
    a_settled_after_tracking :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_r[loop] |-> $past(
        tracking[loop] && !stop[loop]
    ));

    a_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        acq_count_r[loop]
    ) == '1 |-> acq_count_r[loop] == '1 || $past(
        stop[loop]
    ));

    a_stopped_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop[loop] |=> acq_count_r[loop] == '0 && window_count_r[loop] == '0 && !settled_r[loop]);

    // A + G is registered from the window sum of the cycle before the update,
    // and cleared_r follows keep_clear alone, so the second of two counted
    // updates in a row would miss the first, or land in the window that the
    // first closed. One capture in flight keeps counted updates a processing
    // time apart (formal proof adapt_gap).
    a_counted_spaced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_counted[loop] |=> !i_counted[loop]);
  end

  // Sums and freeze bits of the capture held into the update cycle
  a_sums_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_counted != '0 |-> $stable(
      {i_sums, i_frozen}
  ));

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tracking, o_settled}));
`endif

endmodule
