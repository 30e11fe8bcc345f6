# =============================================================================
# gbk_dfe.sby : look-ahead DFE equals the serial recursion
# =============================================================================
# Run from the repository root with the work folder under build, for example:
#   sby -f -d build/formal/dfe_prove formal/dfe_eqy/gbk_dfe.sby prove
# Induction closes at 4 steps, so depth 8 leaves margin.

[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove
prove: depth 8

[engines]
bmc: smtbmc yices
prove: smtbmc yices

[script]
read_slang -D SYNTHESIS -G SYMBOLS=8 --top gbk_dfe_miter gbk_pkg.sv gbk_dfe_compose.sv gbk_dfe_prefix.sv gbk_dfe.sv gbk_dfe_word.sv gbk_dfe_serial.sv gbk_dfe_miter.sv
prep -top gbk_dfe_miter

[files]
rtl/gbk_pkg.sv
rtl/gbk_dfe_compose.sv
rtl/gbk_dfe_prefix.sv
rtl/gbk_dfe.sv
formal/dfe_eqy/gbk_dfe_word.sv
formal/dfe_eqy/gbk_dfe_serial.sv
formal/dfe_eqy/gbk_dfe_miter.sv
