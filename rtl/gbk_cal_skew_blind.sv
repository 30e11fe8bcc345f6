// =============================================================================
// gbk_cal_skew_blind.sv : sign agreement sums of neighbouring interleaves
// =============================================================================

module gbk_cal_skew_blind
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Counted word at the estimators, cycle 3, and clip flags, cycle 1
    input logic                      i_word,
    input sample_t [    SYMBOLS-1:0] i_sample,
    input logic    [INTERLEAVES-1:0] i_clip,
    input logic    [  LOG2_BITS-1:0] i_win_log2,

    // Sums run while i_run is high, and restart at a close
    input logic i_run,
    input logic i_close,

    output logic                          o_word,
    output skew_agree_t [INTERLEAVES-1:0] o_agree,
    output logic                          o_heavy
);

  localparam int PAIRS = SYMBOLS - 1;

  // ---------------------------------------------------------------------------
  // Sign agreements
  // ---------------------------------------------------------------------------
  logic             word_r;
  logic [PAIRS-1:0] agree_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= 1'b0;
    end else begin
      word_r <= i_word;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < PAIRS; n++) begin
      agree_r[n] <= i_sample[n][SAMPLE_BITS-1] == i_sample[n+1][SAMPLE_BITS-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Agreements per interleave pair
  // ---------------------------------------------------------------------------
  // Pair I-1 meets interleave 0 only inside the word, so its one agreement
  // counts twice.
  logic [1:0] word_agree[INTERLEAVES];

  always_comb begin
    for (int j = 0; j < INTERLEAVES - 1; j++) begin
      word_agree[j] = 2'(agree_r[j]) + 2'(agree_r[j+INTERLEAVES]);
    end
    word_agree[INTERLEAVES-1] = {agree_r[INTERLEAVES-1], 1'b0};
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  skew_agree_t [INTERLEAVES-1:0] agree_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      agree_sum_r <= '0;
    end else if (i_close) begin
      for (int j = 0; j < INTERLEAVES; j++) begin
        agree_sum_r[j] <= word_r ? SKEW_AGREE_BITS'(word_agree[j]) : '0;
      end
    end else if (word_r) begin
      for (int j = 0; j < INTERLEAVES; j++) begin
        if (agree_sum_r[j] > SKEW_AGREE_MAX - SKEW_AGREE_BITS'(word_agree[j])) begin
          agree_sum_r[j] <= SKEW_AGREE_MAX;
        end else begin
          agree_sum_r[j] <= agree_sum_r[j] + SKEW_AGREE_BITS'(word_agree[j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clipped words per interleave
  // ---------------------------------------------------------------------------
  // The clip flags come from the aligned word, two cycles ahead of i_sample.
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

  // The heavy flags are registered beside the counts, so that a close reads
  // them from flops. The mask of counts of 2^(L-1) and more comes from the
  // window length of the cycle before, which holds still from the restart
  // until the close.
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
  assign o_agree = agree_sum_r;
  assign o_heavy = |heavy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_restart_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && i_close && !word_r |=> o_agree == '0);

  a_no_x_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_agree));
`endif

endmodule
