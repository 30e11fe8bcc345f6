// =============================================================================
// gl_reset.f : reset check of a gate-level netlist from X
// =============================================================================
// The netlist itself, its top renamed gbk_top_netlist, is given apart.
rtl/gbk_pkg.sv
-f dv/gl/gl_cells.f
dv/gl/gbk_gl_shell.sv
dv/gl/gbk_gl_reset_tb.sv
