// =============================================================================
// gbk_mon_count_bind.sv : counter checkers bound into the monitor
// =============================================================================

// -----------------------------------------------------------------------------
// PRBS counters
// -----------------------------------------------------------------------------
bind gbk_mon_prbs gbk_mon_sat_check #(
    .WIDTH     (COUNTER_BITS),
    .STEP_WIDTH(BIT_COUNT_BITS)
) u_bits_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (1'b1),
    .i_add            (checked3_r),
    .i_base           (i_clear ? COUNTER_BITS'(0) : bits_r),
    .i_step           (BIT_COUNT_BITS'(WORD_BITS)),
    .i_value          (bits_r),
    .i_saturated_event(saturated_event_r)
);

bind gbk_mon_prbs gbk_mon_sat_check #(
    .WIDTH     (COUNTER_BITS),
    .STEP_WIDTH(BIT_COUNT_BITS)
) u_bit_errors_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (1'b1),
    .i_add            (1'b1),
    .i_base           (i_clear ? COUNTER_BITS'(0) : bit_errors_total_r),
    .i_step           (bit_errors_r),
    .i_value          (bit_errors_total_r),
    .i_saturated_event(saturated_event_r)
);

bind gbk_mon_prbs gbk_mon_sat_check #(
    .WIDTH     (COUNTER_BITS),
    .STEP_WIDTH(SYM_COUNT_BITS)
) u_symbol_errors_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (1'b1),
    .i_add            (1'b1),
    .i_base           (i_clear ? COUNTER_BITS'(0) : symbol_errors_total_r),
    .i_step           (symbol_errors_r),
    .i_value          (symbol_errors_total_r),
    .i_saturated_event(saturated_event_r)
);

// -----------------------------------------------------------------------------
// Histogram bins, MSE window sum and window count
// -----------------------------------------------------------------------------
bind gbk_mon_stats gbk_mon_sat_check #(
    .WIDTH     (HIST_BITS),
    .COUNT     (HIST_ENTRIES),
    .STEP_WIDTH(COUNT_BITS)
) u_hist_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (1'b1),
    .i_add            (take),
    .i_base           (i_clear ? '0 : hist_r),
    .i_step           (word_count_r),
    .i_value          (hist_r),
    .i_saturated_event(saturated_event_r)
);

bind gbk_mon_stats gbk_mon_sat_check #(
    .WIDTH     (MSE_BITS),
    .STEP_WIDTH(WORD_SUM_BITS)
) u_window_sum_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (i_en && take && !window_close),
    .i_add            (1'b1),
    .i_base           (window_sum_r),
    .i_step           (word_sum_r),
    .i_value          (window_sum_r),
    .i_saturated_event(saturated_event_r)
);

bind gbk_mon_stats gbk_mon_sat_check #(
    .WIDTH     (MSE_BITS),
    .STEP_WIDTH(WORD_SUM_BITS)
) u_mse_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (i_en && window_close),
    .i_add            (1'b1),
    .i_base           (window_sum_r),
    .i_step           (word_sum_r),
    .i_value          (mse_r),
    .i_saturated_event(saturated_event_r)
);

// MSE_LOG2 is at most 15, so a window closes by its 2^15th word and the
// 17-bit count never passes 2^15 - 1.
bind gbk_mon_stats gbk_mon_sat_check #(
    .WIDTH     (WINDOW_COUNT_BITS),
    .STEP_WIDTH(1),
    .LIMIT     (WINDOW_COUNT_BITS'(2 ** 15 - 1))
) u_window_count_check (
    .i_clk            (i_clk),
    .i_restart        (!i_rst_n || i_soft_rst),
    .i_load           (i_en && take && !window_close),
    .i_add            (1'b1),
    .i_base           (window_count_r),
    .i_step           (1'b1),
    .i_value          (window_count_r),
    .i_saturated_event(saturated_event_r)
);
