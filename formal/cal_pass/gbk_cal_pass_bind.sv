// =============================================================================
// gbk_cal_pass_bind.sv : pass checker bound into the calibration loops
// =============================================================================

// The accumulators update on write and live, and take scale_index_r as the
// interleave updated and index_r as the one read ahead
bind gbk_cal_og gbk_cal_pass_check #(
    .INDEX_BITS(INDEX_BITS)
) u_pass_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_read_r       (read_r),
    .i_read_index   (read_index),
    .i_index_r      (index_r),
    .i_scale_r      (scale_r),
    .i_scale_index_r(scale_index_r),
    .i_update       (write & live)
);
