// =============================================================================
// gbk_cal_skew.sv : time-skew estimator and delay codes
// =============================================================================

module gbk_cal_skew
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

    // Corrected samples, cycle 3
    input logic                  i_valid,
    input sample_t [SYMBOLS-1:0] i_sample,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    // Window and loop state of the other units
    input logic                            i_win_close,
    input logic                            i_win_keep,
    input logic                            i_ofs_settled,
    input logic                            i_cdr_locked,
    input logic signed [CDR_FREQ_BITS-1:0] i_cdr_freq,
    input logic                            i_adapt_active,

    // Stored delay codes, the start values, and live codes
    input  trim_t [INTERLEAVES-1:0] i_trim_delay,
    output trim_t [INTERLEAVES-1:0] o_trim_delay,

    output logic o_settled,
    output logic o_saturated
);

  // Estimator not built: the stored codes pass through
  assign o_trim_delay = i_trim_delay;
  assign o_settled    = 1'b0;
  assign o_saturated  = 1'b0;

  logic unused;
  assign unused = ^{
    i_clk, i_rst_n, i_soft_rst, i_cfg, i_valid, i_sample, i_dec_valid, i_dec, i_dec_y,
    i_dec_set, i_win_close, i_win_keep, i_ofs_settled, i_cdr_locked, i_cdr_freq, i_adapt_active
  };

endmodule
