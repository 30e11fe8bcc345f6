// =============================================================================
// gbk_cdr.sv : clock recovery loop and PI code
// =============================================================================

module gbk_cdr
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input cdr_cfg_t i_cfg,

    // FFE output and the word's own slicer set, cycle 6
    input logic                   i_valid,
    input sample_t  [SYMBOLS-1:0] i_y,
    input dfe_set_t               i_set,

    output pi_code_t    o_pi_code,
    output cdr_status_t o_status
);

  // Loop not built: the manual code drives the interpolator
  assign o_pi_code = i_cfg.pi_code;
  assign o_status  = '0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_soft_rst, i_cfg, i_valid, i_y, i_set};

endmodule
