rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_delay.sv
rtl/gbk_booth_pkg.sv
rtl/gbk_csa_tree.sv
rtl/gbk_align.sv
rtl/gbk_corr.sv
rtl/gbk_ffe.sv
rtl/gbk_dfe_compose.sv
rtl/gbk_dfe_prefix.sv
rtl/gbk_dfe.sv
rtl/gbk_symout.sv
rtl/gbk_mlse_pkg.sv
rtl/gbk_mlse_tree.sv
rtl/gbk_mlse_block.sv
rtl/gbk_mlse_front.sv
rtl/gbk_mlse.sv
rtl/gbk_cdr_pkg.sv
rtl/gbk_cdr_detect.sv
rtl/gbk_cdr_fd.sv
rtl/gbk_cdr_loop.sv
rtl/gbk_cdr.sv
rtl/gbk_cal_pkg.sv
rtl/gbk_cal_window.sv
rtl/gbk_cal_sums.sv
rtl/gbk_cal_acc.sv
rtl/gbk_cal_og.sv
rtl/gbk_cal_skew_pkg.sv
rtl/gbk_cal_skew_clip.sv
rtl/gbk_cal_skew_dd.sv
rtl/gbk_cal_skew_solve.sv
rtl/gbk_cal_skew.sv
rtl/gbk_adapt_pkg.sv
rtl/gbk_adapt_sums.sv
rtl/gbk_adapt_gear.sv
rtl/gbk_adapt_burst.sv
rtl/gbk_adapt.sv
rtl/gbk_mon_stats.sv
rtl/gbk_mon_prbs.sv
rtl/gbk_mon.sv
rtl/gbk_seq.sv
rtl/gbk_coef_line.sv
rtl/gbk_coef.sv
rtl/gbk_soft_reset.sv
rtl/gbk_regs_apb.sv
rtl/gbk_regs.sv
rtl/gbk_top.sv
