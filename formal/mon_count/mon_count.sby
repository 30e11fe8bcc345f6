# =============================================================================
# mon_count.sby : every monitor counter saturates and never wraps
# =============================================================================
# Unbounded proof by k-induction at 16 symbols per word, the smallest width the
# PRBS checker takes. Every property relates one register update to the cycle
# before it, so induction closes in a few steps and depth 4 leaves margin. Run
# from the repository root, with the work folder under build, for example:
#   sby -f -d build/formal/mon_count formal/mon_count/mon_count.sby

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gbk_pkg.sv gbk_regs_pkg.sv gbk_csa_tree.sv gbk_mon_stats.sv gbk_mon_prbs.sv gbk_mon.sv gbk_mon_sat_check.sv gbk_mon_count_bind.sv gbk_mon_count_check.sv --top gbk_mon_count_check
prep -top gbk_mon_count_check

[files]
rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_csa_tree.sv
rtl/gbk_mon_stats.sv
rtl/gbk_mon_prbs.sv
rtl/gbk_mon.sv
formal/mon_count/gbk_mon_sat_check.sv
formal/mon_count/gbk_mon_count_bind.sv
formal/mon_count/gbk_mon_count_check.sv
