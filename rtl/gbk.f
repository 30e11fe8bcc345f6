rtl/gbk_pkg.sv
rtl/gbk_delay.sv
rtl/gbk_align.sv
rtl/gbk_corr.sv
rtl/gbk_ffe.sv
rtl/gbk_dfe.sv
rtl/gbk_symout.sv
rtl/gbk_coef.sv
rtl/gbk_regs.sv
rtl/gbk_top.sv
