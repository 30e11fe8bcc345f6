// =============================================================================
// gbk_mon_count_check.sv : proof harness for the monitor counters
// =============================================================================

module gbk_mon_count_check
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 16
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_soft_rst,
    input mon_cfg_t                           i_cfg,
    input logic                               i_sym_valid,
    input logic        [SYMBOLS*DEC_BITS-1:0] i_sym_data,
    input logic                               i_dec_valid,
    input dec_t        [         SYMBOLS-1:0] i_dec,
    input sample_t     [         SYMBOLS-1:0] i_dec_y,
    input dfe_set_t                           i_dec_set,
    input cdr_status_t                        i_cdr_status
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  mon_status_t status;

  gbk_mon #(
      .SYMBOLS(SYMBOLS)
  ) u_mon (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (i_soft_rst),
      .i_cfg       (i_cfg),
      .i_sym_valid (i_sym_valid),
      .i_sym_data  (i_sym_data),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .i_dec_y     (i_dec_y),
      .i_dec_set   (i_dec_set),
      .i_cdr_status(i_cdr_status),
      .o_status    (status)
  );

  logic unused_status;
  assign unused_status = ^status;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

endmodule
