# =============================================================================
# adapt_gap.sby : counted adaptation updates never fall in consecutive cycles
# =============================================================================
# Unbounded proof by k-induction of the whole adaptation unit at 16 symbols
# with the MLSE, every input free. Induction closes at 4 steps. The depth of 24
# lets the base case reach the first update after reset (cycle 21), so that a
# fault there gives a trace and not only a failed induction. Run from the
# repository root, with the work folder under build, for example:
#   sby -f -d build/formal/adapt_gap formal/adapt_gap/adapt_gap.sby

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gbk_pkg.sv gbk_regs_pkg.sv gbk_adapt_pkg.sv gbk_adapt_sums.sv gbk_adapt_gear.sv gbk_adapt_burst.sv gbk_adapt.sv gbk_adapt_gear_check.sv gbk_adapt_gap_bind.sv gbk_adapt_gap_check.sv --top gbk_adapt_gap_check
prep -top gbk_adapt_gap_check

[files]
rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_adapt_pkg.sv
rtl/gbk_adapt_sums.sv
rtl/gbk_adapt_gear.sv
rtl/gbk_adapt_burst.sv
rtl/gbk_adapt.sv
formal/adapt_gap/gbk_adapt_gear_check.sv
formal/adapt_gap/gbk_adapt_gap_bind.sv
formal/adapt_gap/gbk_adapt_gap_check.sv
