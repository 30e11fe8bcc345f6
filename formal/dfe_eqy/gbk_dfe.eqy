# =============================================================================
# gbk_dfe.eqy : look-ahead DFE datapath equals the serial resolve
# =============================================================================
# Run from the repository root with the work folder under build, for example:
#   eqy -f -d build/formal/dfe_eqy formal/dfe_eqy/gbk_dfe.eqy

[gold]
read_slang -D SYNTHESIS -G SYMBOLS=8 --top gbk_dfe_word rtl/gbk_pkg.sv formal/dfe_eqy/gbk_dfe_word.sv
prep -top gbk_dfe_word

# Registers become port pairs, joined again combinationally by the wrapper
[gate]
read_slang -D SYNTHESIS -G SYMBOLS=8 --top gbk_dfe rtl/gbk_pkg.sv rtl/gbk_dfe_compose.sv rtl/gbk_dfe_prefix.sv rtl/gbk_dfe.sv
hierarchy -top gbk_dfe
proc
expose -evert-dff -sep _ t:$dff
read_verilog -sv formal/dfe_eqy/gbk_dfe_bypass.sv
hierarchy -top gbk_dfe_bypass
flatten
prep -top gbk_dfe_bypass
rename gbk_dfe_bypass gbk_dfe_word

# One partition for the whole word. The serial side reuses each decision as the
# next one's select, and a cut there would pair it with nothing in the gate.
[partition *]
merge *

[strategy sat]
use sat
depth 1
