// =============================================================================
// gbk_cal_og.sv : offset and gain estimators and calibration window
// =============================================================================

module gbk_cal_og
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input cal_cfg_t i_cfg,

    // Corrected samples, cycle 3, and clip flags of the aligned word, cycle 1
    input logic                      i_valid,
    input sample_t [    SYMBOLS-1:0] i_sample,
    input logic    [INTERLEAVES-1:0] i_clip,

    // Stored trims and residues, the start values
    input trim_t       [INTERLEAVES-1:0] i_trim_offset,
    input trim_t       [INTERLEAVES-1:0] i_trim_gain,
    input res_offset_t [INTERLEAVES-1:0] i_res_offset,
    input res_gain_t   [INTERLEAVES-1:0] i_res_gain,

    // Live trims and residues, used while the loop is enabled
    output trim_t       [INTERLEAVES-1:0] o_trim_offset,
    output trim_t       [INTERLEAVES-1:0] o_trim_gain,
    output res_offset_t [INTERLEAVES-1:0] o_res_offset,
    output res_gain_t   [INTERLEAVES-1:0] o_res_gain,

    // Window shared with the skew estimator
    output logic o_win_close,
    output logic o_win_keep,

    // Status: [0] offset, [1] gain
    output logic [1:0] o_settled,
    output logic [1:0] o_saturated,
    output logic       o_discarded
);

  // Estimators not built: the stored values pass through
  assign o_trim_offset = i_trim_offset;
  assign o_trim_gain   = i_trim_gain;
  assign o_res_offset  = i_res_offset;
  assign o_res_gain    = i_res_gain;
  assign o_win_close   = 1'b0;
  assign o_win_keep    = 1'b0;
  assign o_settled     = '0;
  assign o_saturated   = '0;
  assign o_discarded   = 1'b0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_soft_rst, i_cfg, i_valid, i_sample, i_clip};

endmodule
