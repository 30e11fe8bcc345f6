// =============================================================================
// gbk_adapt_gear_check.sv : gap between counted updates and held sums
// =============================================================================

module gbk_adapt_gear_check
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_adapt_pkg::*;
(
    input logic                   i_clk,
    input logic [ADAPT_LOOPS-1:0] i_counted,
    input sum_t [      COEFS-1:0] i_sums,
    input logic [      COEFS-1:0] i_frozen
);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                   seen_r = 1'b0;
  logic [ADAPT_LOOPS-1:0] counted_r = '0;
  sum_t [      COEFS-1:0] sums_r;
  logic [      COEFS-1:0] frozen_r;

  always_ff @(posedge i_clk) begin
    seen_r    <= 1'b1;
    counted_r <= i_counted;
    sums_r    <= i_sums;
    frozen_r  <= i_frozen;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Neither is qualified by a reset, so both also hold across every reset
  // edge. The gear's own assertions state them for simulation.
  a_counted_spaced :
  assert property (@(posedge i_clk) (counted_r & i_counted) == '0);

  a_sums_held :
  assert property (@(posedge i_clk)
    !seen_r || i_counted == '0 || (i_sums == sums_r && i_frozen == frozen_r));

endmodule
