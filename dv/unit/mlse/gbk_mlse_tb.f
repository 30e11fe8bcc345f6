// =============================================================================
// gbk_mlse_tb.f : sources of the MLSE unit testbench
// =============================================================================
-f rtl/gbk.f
dv/unit/mlse/gbk_mlse_tb.sv
dv/model/gbk_ref_mlse.c
