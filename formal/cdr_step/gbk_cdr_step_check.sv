// =============================================================================
// gbk_cdr_step_check.sv : proof harness for the PI code step clamp
// =============================================================================

module gbk_cdr_step_check
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_soft_rst,
    input cdr_cfg_t               i_cfg,
    input logic                   i_valid,
    input sample_t  [SYMBOLS-1:0] i_y,
    input dfe_set_t               i_set,
    input dfe_set_t               i_set_ahead
);

  localparam int STEP_CODES = step_codes(SYMBOLS);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  pi_code_t    pi_code;
  cdr_status_t status;

  gbk_cdr #(
      .SYMBOLS(SYMBOLS)
  ) u_cdr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_cfg      (i_cfg),
      .i_valid    (i_valid),
      .i_y        (i_y),
      .i_set      (i_set),
      .i_set_ahead(i_set_ahead),
      .o_pi_code  (pi_code),
      .o_status   (status)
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

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic     previous_rst_n_r;
  logic     earlier_rst_n_r;
  pi_code_t previous_code_r;
  logic     previous_restart_r;
  logic     earlier_restart_r;
  logic     previous_en_r;
  logic     earlier_en_r;
  pi_code_t previous_manual_r;
  pi_code_t earlier_manual_r;

  always_ff @(posedge i_clk) begin
    previous_rst_n_r   <= i_rst_n;
    earlier_rst_n_r    <= previous_rst_n_r;
    previous_code_r    <= pi_code;
    previous_restart_r <= !i_cfg.en || i_soft_rst;
    earlier_restart_r  <= previous_restart_r;
    previous_en_r      <= i_cfg.en;
    earlier_en_r       <= previous_en_r;
    previous_manual_r  <= i_cfg.pi_code;
    earlier_manual_r   <= previous_manual_r;
  end

  // ---------------------------------------------------------------------------
  // PI_CODE as the register file drives it
  // ---------------------------------------------------------------------------
  // The register takes the live code in every enabled cycle and in the first
  // cycle after the loop is turned off. A PI_CODE write
  // and the write that sets EN are separate transfers, so the register does
  // not change in the cycle before the first enabled cycle. Both registers
  // leave a hard reset at their reset values.
  always_comb begin
    if (started_r && !previous_rst_n_r) begin
      assume (i_cfg.pi_code == '0 && !i_cfg.en);
    end
    if (started_r && previous_rst_n_r && (previous_en_r || earlier_en_r)) begin
      assume (i_cfg.pi_code == previous_code_r);
    end
    if (started_r && i_cfg.en && !previous_en_r) begin
      assume (previous_manual_r == earlier_manual_r);
    end
  end

  // ---------------------------------------------------------------------------
  // At most one step per update, modulo 128
  // ---------------------------------------------------------------------------
  pi_code_t ahead;
  logic     step_ok;

  assign ahead = pi_code - previous_code_r;
  assign step_ok = ahead <= pi_code_t'(STEP_CODES) || ahead >= pi_code_t'(2 ** PI_BITS - STEP_CODES);

  always_comb begin
    if (started_r && previous_rst_n_r && i_rst_n && i_cfg.en) begin
      assert (step_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // No move from the first update after a restart
  // ---------------------------------------------------------------------------
  // The first update after an enable or a soft reset adds the cleared
  // frequency accumulator and a term register loaded with zero. The first
  // enabled cycle itself may still show the manual code arriving, which the
  // step check above bounds.
  logic restart_quiet;

  assign restart_quiet = (previous_restart_r && previous_en_r) || (earlier_restart_r && previous_en_r);

  always_comb begin
    if (started_r && earlier_rst_n_r && previous_rst_n_r && i_rst_n && i_cfg.en && restart_quiet) begin
      assert (pi_code == previous_code_r);
    end
  end

endmodule
