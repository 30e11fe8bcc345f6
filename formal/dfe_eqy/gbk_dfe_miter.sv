// =============================================================================
// gbk_dfe_miter.sv : look-ahead DFE against the serial recursion
// =============================================================================

module gbk_dfe_miter
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_soft_rst,
    input logic                   i_valid,
    input sample_t  [SYMBOLS-1:0] i_y,
    input dfe_set_t               i_set
);

  // ---------------------------------------------------------------------------
  // Both sides on the same inputs
  // ---------------------------------------------------------------------------
  logic               gold_valid;
  dec_t [SYMBOLS-1:0] gold_dec;
  logic               gate_valid;
  dec_t [SYMBOLS-1:0] gate_dec;

  gbk_dfe_serial #(
      .SYMBOLS(SYMBOLS)
  ) u_gold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_valid   (i_valid),
      .i_y       (i_y),
      .i_set     (i_set),
      .o_valid   (gold_valid),
      .o_dec     (gold_dec)
  );

  gbk_dfe #(
      .SYMBOLS(SYMBOLS)
  ) u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_valid   (i_valid),
      .i_y       (i_y),
      .i_set     (i_set),
      .o_valid   (gate_valid),
      .o_dec     (gate_dec)
  );

  // ---------------------------------------------------------------------------
  // Checked from the first cycle after a hard reset
  // ---------------------------------------------------------------------------
  // The power-up value stands in for the unknown state before the first
  // reset. Registers of both sides start arbitrary.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) if (!i_rst_n) reset_seen_r <= 1'b1;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (reset_seen_r) begin
      a_valid_equal : assert (gate_valid == gold_valid);
      if (gold_valid) a_decisions_equal : assert (gate_dec == gold_dec);
    end
  end

  // Both carries are cleared by the first hard reset and advance on the same
  // words. Asserting that they agree gives k-induction the invariant it needs
  // across a run of bubbles, where no output shows the carry.
  always_comb begin
    if (reset_seen_r) begin
      a_carry_equal : assert (u_gate.carry_r == u_gold.carry_r);
    end
  end

endmodule
