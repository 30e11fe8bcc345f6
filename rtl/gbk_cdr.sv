// =============================================================================
// gbk_cdr.sv : clock recovery loop and PI code
// =============================================================================

module gbk_cdr
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input cdr_cfg_t i_cfg,

    // FFE output and the word's own slicer set, cycle 6
    input logic                   i_valid,
    input sample_t  [SYMBOLS-1:0] i_y,
    input dfe_set_t               i_set,
    input dfe_set_t               i_set_ahead,

    output pi_code_t    o_pi_code,
    output cdr_status_t o_status,
    output cdr_events_t o_events
);

  localparam int STEP_CODES = step_codes(SYMBOLS);
  localparam int STATUS_PHASE_BITS = 16;

  // ---------------------------------------------------------------------------
  // Cycles 7 and 8: phase detector
  // ---------------------------------------------------------------------------
  logic       detect_valid;
  sum_rows_t  detect_sum_rows;
  ambiguous_t detect_ambiguous;

  gbk_cdr_detect #(
      .SYMBOLS(SYMBOLS)
  ) u_detect (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_dfe_sub  (i_cfg.dfe_sub),
      .i_valid    (i_valid),
      .i_y        (i_y),
      .i_set      (i_set),
      .i_set_ahead(i_set_ahead),
      .o_valid    (detect_valid),
      .o_sum_rows (detect_sum_rows),
      .o_ambiguous(detect_ambiguous)
  );

  // ---------------------------------------------------------------------------
  // Cycles 9 and 10: loop filter
  // ---------------------------------------------------------------------------
  phase_t phase;
  freq_t  freq;
  logic   locked;
  logic   settled;
  logic   saturated;

  gbk_cdr_loop #(
      .SYMBOLS(SYMBOLS)
  ) u_loop (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_cfg      (i_cfg),
      .i_valid    (detect_valid),
      .i_sum_rows (detect_sum_rows),
      .i_ambiguous(detect_ambiguous),
      .o_phase    (phase),
      .o_freq     (freq),
      .o_locked   (locked),
      .o_settled  (settled),
      .o_saturated(saturated),
      .o_events   (o_events)
  );

  // ---------------------------------------------------------------------------
  // PI code and status
  // ---------------------------------------------------------------------------
  // The port is the phase register itself in every cycle. While the loop is
  // off that register loads PI_CODE, so a manual code arrives one cycle after
  // the register file takes it.
  assign o_pi_code               = phase[PHASE_BITS-1-:PI_BITS];

  assign o_status.phase          = phase[PHASE_BITS-1-:STATUS_PHASE_BITS];
  assign o_status.freq           = freq;
  assign o_status.locked         = locked;
  assign o_status.searching      = i_cfg.en && i_cfg.fd_en && !locked;
  assign o_status.freq_saturated = saturated;
  assign o_status.settled        = settled;

  logic unused_phase_fraction;
  assign unused_phase_fraction = ^phase[PHASE_BITS-STATUS_PHASE_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The code moves by at most STEP_CODES modulo 128 between enabled cycles.
  // The first enabled cycle is left out, because it can still show a manual
  // code that the phase register took in the last disabled cycle.
  function automatic logic step_ok(pi_code_t current, pi_code_t previous);
    pi_code_t ahead;
    ahead = current - previous;
    return ahead <= pi_code_t'(STEP_CODES) || ahead >= pi_code_t'(2 ** PI_BITS - STEP_CODES);
  endfunction

  a_pi_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_cfg.en
  ) && i_cfg.en |-> step_ok(
      o_pi_code, $past(o_pi_code)
  ));

  a_no_x_pi_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_pi_code));
`endif

endmodule
