// =============================================================================
// gbk_seq.sv : startup sequencer
// =============================================================================

module gbk_seq
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter bit HAS_MLSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input seq_cfg_t i_cfg,

    input cal_status_t   i_cal_status,
    input cdr_status_t   i_cdr_status,
    input adapt_status_t i_adapt_status,

    output seq_drive_t  o_drive,
    output seq_status_t o_status
);

  // Sequencer not built: it never runs
  assign o_drive  = '0;
  assign o_status = '0;

  logic unused;
  assign unused = ^{HAS_MLSE, i_clk, i_rst_n, i_soft_rst, i_cfg, i_cal_status, i_cdr_status, i_adapt_status};

endmodule
