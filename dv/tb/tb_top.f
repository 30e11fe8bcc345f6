// =============================================================================
// tb_top.f : sources of the testbench of gbk_top
// =============================================================================
-f rtl/gbk.f
+incdir+dv/tb
dv/tb/gbk_apb_if.sv
dv/tb/gbk_lane_if.sv
dv/tb/gbk_tb_pkg.sv
dv/tb/gbk_test_pkg.sv
dv/tb/gbk_test_mlse_pkg.sv
dv/tb/gbk_test_mlse_edge_pkg.sv
dv/tb/gbk_test_cdr_pkg.sv
dv/tb/gbk_test_cal_pkg.sv
dv/tb/gbk_test_adapt_pkg.sv
dv/tb/gbk_test_mon_pkg.sv
dv/tb/gbk_test_cover_pkg.sv
dv/tb/gbk_test_bringup_pkg.sv
dv/tb/gbk_test_handback_pkg.sv
dv/tb/gbk_test_reset_pkg.sv
dv/tb/gbk_tb_top.sv
dv/model/gbk_ref.c
dv/model/gbk_ref_mlse.c
dv/model/gbk_ref_mlse_word.c
dv/model/gbk_ref_cal.c
dv/model/gbk_ref_cdr.c
dv/model/gbk_ref_adapt.c
dv/model/gbk_ref_mon.c
dv/model/gbk_chan.c
dv/model/gbk_float.c
dv/model/gbk_meas.c
dv/model/gbk_float_stream.c
