// =============================================================================
// gbk_mlse.sv : windowed 4-state MLSE detector
// =============================================================================

module gbk_mlse
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // FFE output and the word's own MLSE set, cycle 6
    input logic                    i_valid,
    input sample_t   [SYMBOLS-1:0] i_y,
    input mlse_set_t               i_set,

    // Decisions, cycle 17
    output logic               o_valid,
    output dec_t [SYMBOLS-1:0] o_dec
);

  // Detector not built: no decisions, and MODE.MLSE_EN stays zero
  assign o_valid = 1'b0;
  assign o_dec   = '0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_soft_rst, i_valid, i_y, i_set};

endmodule
