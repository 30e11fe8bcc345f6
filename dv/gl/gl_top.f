// =============================================================================
// gl_top.f : netlist shell and cell models for the top-level testbench
// =============================================================================
// The netlist, its top renamed gbk_top_netlist, and the testbench sources of
// dv/tb/tb_top.f without the RTL are given apart, so that the list of
// testbench files is kept in one place.
rtl/gbk_pkg.sv
-f dv/gl/gl_cells.f
dv/gl/gbk_gl_shell.sv
