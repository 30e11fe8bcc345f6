# =============================================================================
# cal_pass.sby : no accumulator update meets its own read ahead
# =============================================================================
# Unbounded proof by k-induction at 16 symbols per word. The read and scale
# stages each follow the stage before by one interleave, which the induction
# closes on in a few steps. Run from the repository root, with the work
# folder under build, for example:
#   sby -f -d build/formal/cal_pass formal/cal_pass/cal_pass.sby

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G SYMBOLS=16 gbk_pkg.sv gbk_regs_pkg.sv gbk_csa_tree.sv gbk_cal_pkg.sv gbk_cal_window.sv gbk_cal_sums.sv gbk_cal_acc.sv gbk_cal_og.sv gbk_cal_pass_check.sv gbk_cal_pass_bind.sv --top gbk_cal_og
prep -top gbk_cal_og

[files]
rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_csa_tree.sv
rtl/gbk_cal_pkg.sv
rtl/gbk_cal_window.sv
rtl/gbk_cal_sums.sv
rtl/gbk_cal_acc.sv
rtl/gbk_cal_og.sv
formal/cal_pass/gbk_cal_pass_check.sv
formal/cal_pass/gbk_cal_pass_bind.sv
