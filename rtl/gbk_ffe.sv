// =============================================================================
// gbk_ffe.sv : 12-tap feed-forward equalizer across word boundaries
// =============================================================================

module gbk_ffe
  import gbk_pkg::*;
  import gbk_booth_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_soft_rst,
    input  logic                   i_valid,
    input  sample_t  [SYMBOLS-1:0] i_sample,
    input  ffe_set_t               i_set,
    output logic                   o_valid,
    output sample_t  [SYMBOLS-1:0] o_y
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // Window position j holds s[j + P - SPAN], so output n takes tap k from
  // position n + SPAN - k whatever the cursor.
  localparam int SPAN = FFE_TAPS - 1;
  localparam int WINDOW = SYMBOLS + SPAN;
  localparam int STREAM = SPAN + SYMBOLS;
  localparam int POSITIONS = CURSOR_MAX + 1;

  // Twelve products of at most 2^14 and the rounding constant fit 19 bits
  localparam int ACC_BITS = 19;
  localparam int ROUND = 1 << (COEF_FRAC - 1);
  localparam int ROWS = FFE_TAPS * BOOTH_DIGITS + 1;
  localparam int HIGH_BITS = ACC_BITS - COEF_FRAC;

  localparam sample_t SAMPLE_MAX = 8'sd127;
  localparam sample_t SAMPLE_MIN = -8'sd128;

  typedef logic [ACC_BITS-1:0] acc_t;

  logic flush;

  assign flush = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Stage 4: cursor shift of the previous tail and the current word
  // ---------------------------------------------------------------------------
  // The positions that need the next word are left zero here and filled in
  // stage 5, once that word is on the input.
  logic                        stage4_valid_r;
  sample_t     [     SPAN-1:0] stage4_tail_r;
  sample_t     [   WINDOW-1:0] stage4_window_r;
  logic        [POSITIONS-1:0] stage4_cursor_r;
  booth_code_t [ FFE_TAPS-1:0] stage4_code_r;
  acc_t                        stage4_constant_r;

  sample_t     [   STREAM-1:0] stream;
  logic        [POSITIONS-1:0] cursor_hot;
  sample_t     [   WINDOW-1:0] window_nxt;
  booth_code_t [ FFE_TAPS-1:0] code_nxt;
  acc_t                        constant_nxt;

  // A word whose valid is low arrives with zero samples (checked below). A
  // previous word cut by a reset after it arrived takes the current word with
  // it, so its tail needs no gating either.
  assign stream = {i_sample, stage4_tail_r};

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      cursor_hot[p] = i_set.cursor == cursor_t'(p);
    end
  end

  always_comb begin
    for (int j = 0; j < WINDOW; j++) begin
      window_nxt[j] = '0;
      for (int p = 0; p < POSITIONS; p++) begin
        if (j + p < STREAM) begin
          window_nxt[j] |= cursor_hot[p] ? stream[j+p] : '0;
        end
      end
    end
  end

  // Taps and the constant row of the word
  always_comb begin
    constant_nxt = acc_t'(ROUND);
    for (int k = 0; k < FFE_TAPS; k++) begin
      code_nxt[k] = booth_encode(i_set.tap[k]);
      constant_nxt += acc_t'(booth_offset(code_nxt[k]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      stage4_valid_r <= 1'b0;
    end else begin
      stage4_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    stage4_tail_r     <= i_sample[SYMBOLS-1-:SPAN];
    stage4_window_r   <= window_nxt;
    stage4_cursor_r   <= cursor_hot;
    stage4_code_r     <= code_nxt;
    stage4_constant_r <= constant_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: head of the next word, products and carry-save reduction
  // ---------------------------------------------------------------------------
  sample_t [WINDOW-1:0]  operand;
  acc_t    [SYMBOLS-1:0] sum_nxt;
  acc_t    [SYMBOLS-1:0] carry_nxt;

  // Window position SYMBOLS + i takes next-word sample q when P = q + SPAN - i.
  always_comb begin
    operand = stage4_window_r;
    for (int i = 0; i < SPAN; i++) begin
      for (int q = 0; q <= i; q++) begin
        operand[SYMBOLS+i] |= stage4_cursor_r[q+SPAN-i] ? i_sample[q] : '0;
      end
    end
  end

  for (genvar n = 0; n < SYMBOLS; n++) begin : g_symbol
    logic [ROWS-1:0][ACC_BITS-1:0] row;

    always_comb begin
      for (int k = 0; k < FFE_TAPS; k++) begin
        for (int i = 0; i < BOOTH_DIGITS; i++) begin
          row[k*BOOTH_DIGITS+i] = acc_t'(booth_row(stage4_code_r[k][i], operand[n+SPAN-k])) <<
              (2 * i);
        end
      end
      row[ROWS-1] = stage4_constant_r;
    end

    gbk_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(ACC_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (sum_nxt[n]),
        .o_carry(carry_nxt[n])
    );
  end

  logic               stage5_valid_r;
  acc_t [SYMBOLS-1:0] stage5_sum_r;
  acc_t [SYMBOLS-1:0] stage5_carry_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      stage5_valid_r <= 1'b0;
    end else begin
      stage5_valid_r <= stage4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage5_sum_r   <= sum_nxt;
    stage5_carry_r <= carry_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: final add, round and saturate
  // ---------------------------------------------------------------------------
  // The rounding constant is already in the constant row.
  function automatic sample_t saturate(logic signed [HIGH_BITS-1:0] value);
    if (value > HIGH_BITS'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < HIGH_BITS'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return sample_t'(value);
  endfunction

  acc_t    [SYMBOLS-1:0] total;
  sample_t [SYMBOLS-1:0] y_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      total[n] = stage5_sum_r[n] + stage5_carry_r[n];
      y_nxt[n] = saturate(total[n][ACC_BITS-1:COEF_FRAC]);
    end
  end

  logic                  valid_r;
  sample_t [SYMBOLS-1:0] y_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= stage5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    y_r <= y_nxt;
  end

  assign o_valid = valid_r;
  assign o_y     = y_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS > SPAN)
    else $fatal(1, "gbk_ffe needs more symbols in a word than taps");
  end

  // Reference valid pipeline and previous set
  logic        [         2:0] valid_model_r;
  ffe_set_t                   set_prev_r;
  int unsigned                set_age_r;
  logic        [FFE_TAPS-1:0] tap_match;
  logic        [ SYMBOLS-1:0] saturate_match;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      valid_model_r <= '0;
    end else begin
      valid_model_r <= {valid_model_r[1:0], i_valid};
    end
    set_prev_r <= i_set;
  end

  // Hard reset restarts the set_id count while sets from before it are still
  // in the delay line, so ids are compared only once those have left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_age_r <= 0;
    end else if (set_age_r <= STAGE_FFE) begin
      set_age_r <= set_age_r + 1;
    end
  end

  always_comb begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      tap_match[k] = booth_value(stage4_code_r[k]) == int'(set_prev_r.tap[k]);
    end
  end

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      logic signed [ACC_BITS-1:0] exact;
      exact = total[n];
      saturate_match[n] = (y_nxt[n] == SAMPLE_MAX) == (exact >= (ACC_BITS'(SAMPLE_MAX) <<< COEF_FRAC))
                       && (y_nxt[n] == SAMPLE_MIN) == (exact < ((ACC_BITS'(SAMPLE_MIN) + 1) <<< COEF_FRAC));
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_model_r[2]);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y));

  a_bubble_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> i_sample == '0);

  a_cursor_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set.cursor <= cursor_t'(CURSOR_MAX));

  // A set_id names one set, so an unchanged id brings unchanged taps and cursor
  a_set_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set_age_r > STAGE_FFE && i_set.set_id == set_prev_r.set_id |-> i_set == set_prev_r);

  a_tap_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &tap_match);

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage5_valid_r |-> &saturate_match);
`endif

endmodule
