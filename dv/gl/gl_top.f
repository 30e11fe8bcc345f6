// =============================================================================
// gl_top.f : testbench of gbk_top on a gate-level netlist
// =============================================================================
// The netlist itself, its top renamed gbk_top_netlist, is given apart.
rtl/gbk_pkg.sv
-f dv/gl/gl_cells.f
dv/gl/gbk_gl_shell.sv
+incdir+dv/tb
dv/tb/gbk_apb_if.sv
dv/tb/gbk_lane_if.sv
dv/tb/gbk_tb_pkg.sv
dv/tb/gbk_test_pkg.sv
dv/tb/gbk_test_mlse_pkg.sv
dv/tb/gbk_test_cdr_pkg.sv
dv/tb/gbk_test_cal_pkg.sv
dv/tb/gbk_test_adapt_pkg.sv
dv/tb/gbk_test_mon_pkg.sv
dv/tb/gbk_test_cover_pkg.sv
dv/tb/gbk_test_bringup_pkg.sv
dv/tb/gbk_tb_top.sv
dv/model/gbk_ref.c
dv/model/gbk_ref_mlse.c
dv/model/gbk_ref_mlse_word.c
dv/model/gbk_ref_cal.c
dv/model/gbk_ref_cdr.c
dv/model/gbk_ref_adapt.c
dv/model/gbk_ref_mon.c
dv/model/gbk_chan.c
