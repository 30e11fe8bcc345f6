# =============================================================================
# adapt_m25.sby : mutant m25 leaves the engine's control unchanged
# =============================================================================
# Run through formal/adapt_m25/adapt_m25.py, which plants the mutant's row of
# the mutant table into a copy under build first. k-induction closes on the
# asserted pairs, so depth 4 leaves margin.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G SYMBOLS=16 -G HAS_MLSE=1 --top gbk_adapt_m25_miter gbk_pkg.sv gbk_regs_pkg.sv gbk_adapt_pkg.sv gbk_adapt_sums.sv gbk_adapt_gear.sv gbk_adapt_burst.sv gbk_adapt.sv gbk_adapt_m25.sv gbk_adapt_m25_miter.sv
prep -top gbk_adapt_m25_miter

[files]
rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_adapt_pkg.sv
rtl/gbk_adapt_sums.sv
rtl/gbk_adapt_gear.sv
rtl/gbk_adapt_burst.sv
rtl/gbk_adapt.sv
build/formal/adapt_m25_copy/gbk_adapt_m25.sv
formal/adapt_m25/gbk_adapt_m25_miter.sv
