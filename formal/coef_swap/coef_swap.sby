# =============================================================================
# coef_swap.sby : a coefficient swap never mixes sets within a word
# =============================================================================
# Unbounded proof by k-induction. Induction closes at 10 steps, so depth 14
# leaves margin. Run from the repository root, with the work folder under
# build, for example:
#   sby -f -d build/d_coef/coef_swap formal/coef_swap/coef_swap.sby

[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gbk_pkg.sv gbk_coef_line.sv gbk_coef.sv gbk_coef_swap_check.sv --top gbk_coef_swap_check
prep -top gbk_coef_swap_check

[files]
rtl/gbk_pkg.sv
rtl/gbk_coef_line.sv
rtl/gbk_coef.sv
formal/coef_swap/gbk_coef_swap_check.sv
