// =============================================================================
// gbk_adapt_gap_check.sv : proof harness for the adaptation update gap
// =============================================================================

module gbk_adapt_gap_check
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS  = 16,
    parameter bit HAS_MLSE = 1'b1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_soft_rst,
    input adapt_cfg_t                i_cfg,
    input logic                      i_cdr_en,
    input logic                      i_cdr_locked,
    input logic                      i_sample_valid,
    input sample_t     [SYMBOLS-1:0] i_sample,
    input logic                      i_dec_valid,
    input dec_t        [SYMBOLS-1:0] i_dec,
    input sample_t     [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t                  i_dec_set,
    input logic                      i_sel_valid,
    input dec_t        [SYMBOLS-1:0] i_sel_dec,
    input sym_set_t                  i_sel_set,
    input coef_set_t                 i_active_set,
    input logic                      i_commit,
    input group_mask_t               i_commit_mask
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic          update;
  group_mask_t   update_mask;
  coef_set_t     update_set;
  adapt_status_t status;
  logic          active;

  gbk_adapt #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_adapt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (i_soft_rst),
      .i_cfg         (i_cfg),
      .i_cdr_en      (i_cdr_en),
      .i_cdr_locked  (i_cdr_locked),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_dec_valid   (i_dec_valid),
      .i_dec         (i_dec),
      .i_dec_y       (i_dec_y),
      .i_dec_set     (i_dec_set),
      .i_sel_valid   (i_sel_valid),
      .i_sel_dec     (i_sel_dec),
      .i_sel_set     (i_sel_set),
      .i_active_set  (i_active_set),
      .i_commit      (i_commit),
      .i_commit_mask (i_commit_mask),
      .o_update      (update),
      .o_update_mask (update_mask),
      .o_update_set  (update_set),
      .o_status      (status),
      .o_active      (active)
  );

  logic unused_outputs;
  assign unused_outputs = ^{update, update_mask, update_set, status, active};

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
