// =============================================================================
// gbk_skew_m54_miter.sv : skew estimator against its clip-count mutant
// =============================================================================

module gbk_skew_m54_miter
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 8,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_soft_rst,
    input cal_cfg_t                        i_cfg,
    input logic                            i_valid,
    input logic        [  INTERLEAVES-1:0] i_clip,
    input logic                            i_dec_valid,
    input dec_t        [      SYMBOLS-1:0] i_dec,
    input sample_t     [      SYMBOLS-1:0] i_dec_y,
    input dfe_set_t                        i_dec_set,
    input logic                            i_win_word,
    input logic                            i_win_close,
    input logic                            i_win_keep,
    input logic        [    LOG2_BITS-1:0] i_win_log2,
    input logic                            i_ofs_settled,
    input logic                            i_cdr_locked,
    input logic signed [CDR_FREQ_BITS-1:0] i_cdr_freq,
    input trim_t       [  INTERLEAVES-1:0] i_trim_delay
);

  // ---------------------------------------------------------------------------
  // Original and mutant, same inputs
  // ---------------------------------------------------------------------------
  trim_t [INTERLEAVES-1:0] original_trim;
  logic                    original_settled;
  logic                    original_saturated;
  trim_t [INTERLEAVES-1:0] mutant_trim;
  logic                    mutant_settled;
  logic                    mutant_saturated;

  gbk_cal_skew #(
      .SYMBOLS(SYMBOLS)
  ) u_original (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_clip       (i_clip),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .i_dec_y      (i_dec_y),
      .i_dec_set    (i_dec_set),
      .i_win_word   (i_win_word),
      .i_win_close  (i_win_close),
      .i_win_keep   (i_win_keep),
      .i_win_log2   (i_win_log2),
      .i_ofs_settled(i_ofs_settled),
      .i_cdr_locked (i_cdr_locked),
      .i_cdr_freq   (i_cdr_freq),
      .i_trim_delay (i_trim_delay),
      .o_trim_delay (original_trim),
      .o_settled    (original_settled),
      .o_saturated  (original_saturated)
  );

  gbk_cal_skew_m54 #(
      .SYMBOLS(SYMBOLS)
  ) u_mutant (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_clip       (i_clip),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .i_dec_y      (i_dec_y),
      .i_dec_set    (i_dec_set),
      .i_win_word   (i_win_word),
      .i_win_close  (i_win_close),
      .i_win_keep   (i_win_keep),
      .i_win_log2   (i_win_log2),
      .i_ofs_settled(i_ofs_settled),
      .i_cdr_locked (i_cdr_locked),
      .i_cdr_freq   (i_cdr_freq),
      .i_trim_delay (i_trim_delay),
      .o_trim_delay (mutant_trim),
      .o_settled    (mutant_settled),
      .o_saturated  (mutant_saturated)
  );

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
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (original_trim == mutant_trim);
    assert (original_settled == mutant_settled);
    assert (original_saturated == mutant_saturated);
  end

  // ---------------------------------------------------------------------------
  // Where the two may differ
  // ---------------------------------------------------------------------------
  // Only the clip counts and the heavy flags drawn from them may differ, and
  // then no window can be accepted yet: locked_all_r is clear from the reset
  // and is set again only at a close or while the estimator is off, both of
  // which load the counts afresh.
  logic clip_differ;

  assign clip_differ = u_original.u_clip.clip_count_r != u_mutant.u_clip.clip_count_r
                    || u_original.u_clip.heavy_r != u_mutant.u_clip.heavy_r;

  always_comb begin
    if (started_r && clip_differ) begin
      assert (!u_original.locked_all_r);
    end
  end

  // Same start state but for the mutated register, and every other register
  // equal in every cycle, written by skew_m54.py from the register list
  `include "gbk_skew_m54_state.svh"

endmodule
