// =============================================================================
// gbk_cal_skew_clip.sv : clipped words per interleave in a window
// =============================================================================

module gbk_cal_skew_clip
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Counted word at the estimators, cycle 3, and clip flags, cycle 1
    input logic                   i_word,
    input logic [INTERLEAVES-1:0] i_clip,
    input logic [  LOG2_BITS-1:0] i_win_log2,

    // Counts run while i_run is high, and restart at a close
    input logic i_run,
    input logic i_close,

    output logic o_word,
    output logic o_heavy
);

  // ---------------------------------------------------------------------------
  // Counted word, a cycle on
  // ---------------------------------------------------------------------------
  logic word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= 1'b0;
    end else begin
      word_r <= i_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Clip counts
  // ---------------------------------------------------------------------------
  // The clip flags come from the aligned word, two cycles ahead of the word
  // at the estimators.
  logic       [INTERLEAVES-1:0] clip_d1_r;
  logic       [INTERLEAVES-1:0] clip_d2_r;
  logic       [INTERLEAVES-1:0] clip_d3_r;
  skew_clip_t [INTERLEAVES-1:0] clip_count_r;
  skew_clip_t [INTERLEAVES-1:0] clip_count_nxt;
  logic       [INTERLEAVES-1:0] heavy_r;
  skew_clip_t                   heavy_mask_r;

  always_ff @(posedge i_clk) begin
    clip_d1_r <= i_clip;
    clip_d2_r <= clip_d1_r;
    clip_d3_r <= clip_d2_r;
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      if (!i_run) begin
        clip_count_nxt[k] = '0;
      end else if (i_close) begin
        clip_count_nxt[k] = skew_clip_t'(word_r && clip_d3_r[k]);
      end else if (word_r && clip_d3_r[k] && clip_count_r[k] != SKEW_CLIP_MAX) begin
        clip_count_nxt[k] = clip_count_r[k] + 1'b1;
      end else begin
        clip_count_nxt[k] = clip_count_r[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Heavy flags
  // ---------------------------------------------------------------------------
  // The flags are registered beside the counts, so that a close reads them
  // from flops. The mask of counts of 2^(L-1) and more comes from the window
  // length of the cycle before, which holds still from the restart until
  // the close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_count_r <= '0;
      heavy_r      <= '0;
      heavy_mask_r <= '0;
    end else begin
      clip_count_r <= clip_count_nxt;
      heavy_mask_r <= ~((skew_clip_t'(1) << (i_win_log2 - 1'b1)) - skew_clip_t'(1));
      for (int k = 0; k < INTERLEAVES; k++) begin
        heavy_r[k] <= (clip_count_nxt[k] & heavy_mask_r) != '0;
      end
    end
  end

  assign o_word  = word_r;
  assign o_heavy = |heavy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_restart_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && i_close && !word_r |=> clip_count_r == '0);

  a_no_x_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_heavy));
`endif

endmodule
