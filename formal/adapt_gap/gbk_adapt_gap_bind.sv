// =============================================================================
// gbk_adapt_gap_bind.sv : gap checker placed in the adaptation gear
// =============================================================================

bind gbk_adapt_gear gbk_adapt_gear_check u_gap_check (
    .i_clk    (i_clk),
    .i_counted(i_counted),
    .i_sums   (i_sums),
    .i_frozen (i_frozen)
);
