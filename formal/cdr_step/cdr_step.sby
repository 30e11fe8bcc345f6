# =============================================================================
# cdr_step.sby : the PI code moves at most one step per update
# =============================================================================
# Unbounded proof by k-induction at 8 symbols per word, where the clamp is one
# code. The property is one-step inductive, so depth 4 leaves margin. Run from
# the repository root, with the work folder under build, for example:
#   sby -f -d build/formal/cdr_step formal/cdr_step/cdr_step.sby

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gbk_pkg.sv gbk_regs_pkg.sv gbk_cdr_pkg.sv gbk_csa_tree.sv gbk_cdr_detect.sv gbk_cdr_fd.sv gbk_cdr_loop.sv gbk_cdr.sv gbk_cdr_step_check.sv --top gbk_cdr_step_check
prep -top gbk_cdr_step_check

[files]
rtl/gbk_pkg.sv
rtl/gbk_regs_pkg.sv
rtl/gbk_cdr_pkg.sv
rtl/gbk_csa_tree.sv
rtl/gbk_cdr_detect.sv
rtl/gbk_cdr_fd.sv
rtl/gbk_cdr_loop.sv
rtl/gbk_cdr.sv
formal/cdr_step/gbk_cdr_step_check.sv
