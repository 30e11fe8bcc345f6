// =============================================================================
// gbk_adapt.sv : sign-sign LMS adaptation on one word in N
// =============================================================================

module gbk_adapt
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS  = 128,
    parameter bit HAS_MLSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input adapt_cfg_t i_cfg,
    input logic       i_cdr_en,

    // FFE input, corrected samples, cycle 3
    input logic                  i_sample_valid,
    input sample_t [SYMBOLS-1:0] i_sample,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    // Selected decisions and the word's output set, at symbol output's input
    input logic                   i_sel_valid,
    input dec_t     [SYMBOLS-1:0] i_sel_dec,
    input sym_set_t               i_sel_set,

    // Active set and commits
    input coef_set_t   i_active_set,
    input logic        i_commit,
    input group_mask_t i_commit_mask,

    // Update of the active set
    output logic        o_update,
    output group_mask_t o_update_mask,
    output coef_set_t   o_update_set,

    output adapt_status_t o_status,
    output logic          o_active
);

  // Adaptation not built: no updates
  assign o_update      = 1'b0;
  assign o_update_mask = '0;
  assign o_update_set  = i_active_set;
  assign o_status      = '0;
  assign o_active      = 1'b0;

  logic unused;
  assign unused = ^{
    HAS_MLSE, i_clk, i_rst_n, i_soft_rst, i_cfg, i_cdr_en, i_sample_valid, i_sample, i_dec_valid, i_dec,
    i_dec_y, i_dec_set, i_sel_valid, i_sel_dec, i_sel_set, i_commit, i_commit_mask
  };

endmodule
