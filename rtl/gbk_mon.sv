// =============================================================================
// gbk_mon.sv : link monitor, error statistics and PRBS checker
// =============================================================================

module gbk_mon
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input mon_cfg_t i_cfg,

    // Output symbols
    input logic                        i_sym_valid,
    input logic [SYMBOLS*DEC_BITS-1:0] i_sym_data,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    input cdr_status_t i_cdr_status,

    output mon_status_t o_status
);

  // Monitor not built: status reads zero
  assign o_status = '0;

  logic unused;
  assign unused = ^{
    i_clk, i_rst_n, i_soft_rst, i_cfg, i_sym_valid, i_sym_data, i_dec_valid, i_dec, i_dec_y,
    i_dec_set, i_cdr_status
  };

endmodule
