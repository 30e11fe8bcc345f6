// =============================================================================
// gbk_dfe_tb.f : sources of the DFE unit testbench
// =============================================================================
rtl/gbk_pkg.sv
rtl/gbk_dfe_compose.sv
rtl/gbk_dfe_prefix.sv
rtl/gbk_dfe.sv
dv/unit/dfe/gbk_dfe_tb.sv
