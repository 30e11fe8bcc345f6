// =============================================================================
// gbk_cal_skew.sv : time-skew estimator and delay codes
// =============================================================================

module gbk_cal_skew
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input cal_cfg_t i_cfg,

    // Word at the estimators, cycle 3, and clip flags of the aligned word, cycle 1
    input logic                   i_valid,
    input logic [INTERLEAVES-1:0] i_clip,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    // Window and loop state of the other units
    input logic                            i_win_word,
    input logic                            i_win_close,
    input logic                            i_win_keep,
    input logic        [    LOG2_BITS-1:0] i_win_log2,
    input logic                            i_ofs_settled,
    input logic                            i_cdr_locked,
    input logic signed [CDR_FREQ_BITS-1:0] i_cdr_freq,

    // Stored delay codes, the start values, and live codes
    input  trim_t [INTERLEAVES-1:0] i_trim_delay,
    output trim_t [INTERLEAVES-1:0] o_trim_delay,

    output logic o_settled,
    output logic o_saturated
);

  // Words reach the decision stage this many cycles after the estimators
  localparam int DEC_DELAY = STAGE_SYMOUT - STAGE_FFE;

  // ---------------------------------------------------------------------------
  // Enables
  // ---------------------------------------------------------------------------
  logic run;
  logic enabled_r;
  logic follow;

  assign run = i_cfg.skew_en && !i_soft_rst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= 1'b0;
    end else begin
      enabled_r <= i_cfg.skew_en;
    end
  end

  // The accumulators load the stored codes while SKEW_EN is clear and in its
  // first set cycle, and that first cycle drives the stored codes, so a TRIM
  // write completed just before the enable is kept. The cycle after SKEW_EN
  // clears still drives the accumulators, so an update of the last enabled
  // cycle is handed over. The stored codes come from the register file's
  // trim registers, so driving them back here makes no loop.
  assign follow = !i_cfg.skew_en || !enabled_r;

  // Window settings reach this unit through i_win_log2
  logic unused_cfg;
  assign unused_cfg = ^{
    i_cfg.gain_en,
    i_cfg.win_log2,
    i_cfg.sub_log2,
    i_cfg.ofs_shift,
    i_cfg.gain_shift,
    i_cfg.win_floor,
    i_cfg.sub_floor,
    i_cfg.ofs_bound,
    i_cfg.gain_bound
  };

  // ---------------------------------------------------------------------------
  // Window acceptance
  // ---------------------------------------------------------------------------
  // armed: the offset loop has settled since the estimator was enabled.
  // whole: every counted word of the open window reached the clip counts.
  // locked_all: the CDR held lock from three cycles before the window's sums
  // restarted, because a restart keeps the terms of the decisions in flight.
  localparam int LOCK_LOOKBACK = 3;

  logic                     armed_r;
  logic                     whole_r;
  logic [LOCK_LOOKBACK-1:0] lock_history_r;
  logic                     locked_all_r;
  logic                     counted_word;
  logic                     heavy;
  logic                     start;
  logic                     discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      armed_r <= 1'b0;
    end else if (i_ofs_settled || !i_cfg.ofs_en) begin
      armed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst || i_win_close) begin
      whole_r <= 1'b1;
    end else if (counted_word && !i_cfg.skew_en) begin
      whole_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_history_r <= '0;
    end else begin
      lock_history_r <= {lock_history_r[LOCK_LOOKBACK-2:0], i_cdr_locked};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_all_r <= 1'b0;
    end else if (!run || i_win_close) begin
      locked_all_r <= &{lock_history_r, i_cdr_locked};
    end else if (!i_cdr_locked) begin
      locked_all_r <= 1'b0;
    end
  end

  assign start = i_win_close && i_win_keep && run && armed_r && whole_r && !heavy
              && locked_all_r && i_cdr_locked;
  assign discard = i_win_close && run && !start;

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  skew_dd_parts_t [INTERLEAVES-1:0] dd;
  logic           [  DEC_DELAY-1:0] counted_r;

  gbk_cal_skew_clip #(
      .SYMBOLS(SYMBOLS)
  ) u_clip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_word    (i_valid && i_win_word),
      .i_clip    (i_clip),
      .i_win_log2(i_win_log2),
      .i_run     (run),
      .i_close   (i_win_close),
      .o_word    (counted_word),
      .o_heavy   (heavy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      counted_r <= '0;
    end else begin
      counted_r <= {counted_r[DEC_DELAY-2:0], i_valid && i_win_word};
    end
  end

  gbk_cal_skew_dd #(
      .SYMBOLS(SYMBOLS)
  ) u_dd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_dec_valid(i_dec_valid),
      .i_counted  (counted_r[DEC_DELAY-1]),
      .i_dec      (i_dec),
      .i_dec_y    (i_dec_y),
      .i_dec_set  (i_dec_set),
      .i_run      (run),
      .i_close    (i_win_close),
      .o_dd       (dd)
  );

  // ---------------------------------------------------------------------------
  // Gear schedule
  // ---------------------------------------------------------------------------
  // Only updates advance the count, so discarded windows do not use up the
  // fast stage. The count stops at its top.
  typedef logic [7:0] update_count_t;

  update_count_t update_count_r;
  logic          fast;
  shift_t        shift;
  logic          update;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      update_count_r <= '0;
    end else if (update && update_count_r != '1) begin
      update_count_r <= update_count_r + update_count_t'(1);
    end
  end

  assign fast  = i_cfg.gear_en && update_count_r < i_cfg.fast_windows;
  assign shift = fast ? i_cfg.fast_shift : i_cfg.skew_shift;

  // ---------------------------------------------------------------------------
  // Solution
  // ---------------------------------------------------------------------------
  logic                         est_valid;
  skew_est_t  [INTERLEAVES-1:0] est;
  skew_step_t [INTERLEAVES-1:0] step;

  gbk_cal_skew_solve #(
      .SYMBOLS(SYMBOLS)
  ) u_solve (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_win_log2(i_win_log2),
      .i_cdr_freq(i_cdr_freq),
      .i_dd      (dd),
      .i_shift   (shift),
      .i_run     (run),
      .o_valid   (est_valid),
      .o_est     (est),
      .o_step    (step)
  );

  // ---------------------------------------------------------------------------
  // Code update
  // ---------------------------------------------------------------------------
  skew_acc_t  [INTERLEAVES-1:0] acc_r;
  trim_t      [INTERLEAVES-1:0] code;
  skew_step_t [INTERLEAVES-1:0] moved;
  skew_acc_t  [INTERLEAVES-1:0] acc_nxt;
  logic       [INTERLEAVES-1:0] clamped_low;
  logic       [INTERLEAVES-1:0] clamped_high;
  logic       [INTERLEAVES-1:0] clamped;

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      code[k] = enabled_r ? trim_t'(acc_r[k] >>> SKEW_ACC_FRAC) : i_trim_delay[k];
      moved[k] = skew_step_t'(acc_r[k]) - step[k];
      clamped_low[k] = moved[k] < skew_step_t'(SKEW_ACC_MIN);
      clamped_high[k] = moved[k] > skew_step_t'(SKEW_ACC_MAX);
      clamped[k] = clamped_low[k] || clamped_high[k];
      if (clamped_low[k]) begin
        acc_nxt[k] = SKEW_ACC_MIN;
      end else if (clamped_high[k]) begin
        acc_nxt[k] = SKEW_ACC_MAX;
      end else begin
        acc_nxt[k] = skew_acc_t'(moved[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay codes and status
  // ---------------------------------------------------------------------------
  // Soft reset keeps the accumulators
  logic settled_r;
  logic saturated_r;

  assign update = est_valid && run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (follow) begin
      for (int k = 0; k < INTERLEAVES; k++) begin
        acc_r[k] <= {i_trim_delay[k], {SKEW_ACC_FRAC{1'b0}}};
      end
    end else if (update) begin
      acc_r <= acc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Settle test
  // ---------------------------------------------------------------------------
  // The first update since the enable is left out, and the later ones are
  // summed in blocks of four. A block starts from zero, so the sums are
  // never cleared.
  localparam int BLOCK_WINDOWS = 4;
  localparam int BLOCK_SUM_BITS = SKEW_EST_BITS + 2;

  typedef logic [$clog2(BLOCK_WINDOWS)-1:0] block_count_t;
  typedef logic signed [BLOCK_SUM_BITS-1:0] block_sum_t;

  block_sum_t   [INTERLEAVES-1:0] block_sum_r;
  block_count_t                   block_count_r;
  logic                           block_end_r;
  logic         [            7:0] bound_r;
  logic         [INTERLEAVES-1:0] above;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else if (start) begin
      bound_r <= i_cfg.skew_bound;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update && update_count_r != '0) begin
      for (int k = 0; k < INTERLEAVES; k++) begin
        block_sum_r[k] <= (block_count_r != '0 ? block_sum_r[k] : '0) + block_sum_t'(est[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      block_count_r <= '0;
      block_end_r   <= 1'b0;
    end else if (update && update_count_r != '0) begin
      block_count_r <= block_count_r + block_count_t'(1);
      block_end_r   <= block_count_r == block_count_t'(BLOCK_WINDOWS - 1);
    end else if (discard) begin
      block_count_r <= '0;
      block_end_r   <= 1'b0;
    end else begin
      block_end_r <= 1'b0;
    end
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      above[k] = block_sum_r[k] > (block_sum_t'(bound_r) <<< 2)
              || block_sum_r[k] < -(block_sum_t'(bound_r) <<< 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      settled_r <= 1'b0;
    end else if (block_end_r) begin
      settled_r <= !(|above);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= 1'b0;
    end else begin
      saturated_r <= update && |clamped;
    end
  end

  assign o_trim_delay = code;
  assign o_settled    = settled_r;
  assign o_saturated  = saturated_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_reference_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> acc_nxt[0] == acc_r[0]);

  // Codes move only in the cycle after an update
  a_codes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_cfg.skew_en && $past(
      i_cfg.skew_en
  ) && !$past(
      update
  ) |-> code == $past(
      code
  ));

  a_accept_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_cdr_locked && $past(
      i_cdr_locked
  ) && $past(
      i_cdr_locked, 2
  ) && $past(
      i_cdr_locked, 3
  ));

  a_settled_at_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(settled_r) |-> $past(block_end_r));

  a_discard_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update && discard));

  a_update_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_valid |-> $past(start, 7));

  a_no_x_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_trim_delay, o_settled, o_saturated}
  ));
`endif

endmodule
