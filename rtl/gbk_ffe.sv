// =============================================================================
// gbk_ffe.sv : 12-tap feed-forward equalizer across word boundaries
// =============================================================================

module gbk_ffe
  import gbk_pkg::*;
  import gbk_booth_pkg::*;
#(
    parameter int SYMBOLS  = 128,
    parameter bit HAS_MLSE = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_soft_rst,
    input  logic                   i_valid,
    input  sample_t  [SYMBOLS-1:0] i_sample,
    input  ffe_set_t               i_set,
    output logic                   o_valid,
    output sample_t  [SYMBOLS-1:0] o_y,
    output sample_t  [SYMBOLS-1:0] o_y_mlse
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

  // Taps 0 to 6 and the rest with the constant row each take seven 3:2
  // levels. Stage 5 adds an eighth and leaves three rows, because nine levels
  // after the products do not fit the stage. Stage 6 adds the three rows.
  localparam int LOW_ROWS = 7 * BOOTH_DIGITS;
  localparam int HIGH_ROWS = ROWS - LOW_ROWS;
  localparam int PARTS = 3;

  // A code bit selects nine row bits in every symbol, over a thousand loads
  // at 128 symbols. Each group of CODE_GROUP symbols reads its own copy of
  // the codes and of the constant row, to keep that buffer tree out of the
  // product cycle.
  localparam int CODE_GROUP = 8;
  localparam int CODE_COPIES = (SYMBOLS + CODE_GROUP - 1) / CODE_GROUP;

  typedef logic [ACC_BITS-1:0] acc_t;
  typedef acc_t [PARTS-1:0] parts_t;

  logic flush;

  assign flush = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Stage 4: cursor shift of the previous tail and the current word
  // ---------------------------------------------------------------------------
  // The positions that need the next word are left zero here, and stage 5
  // reads that word in their place.
  logic                        stage4_valid_r;
  sample_t     [     SPAN-1:0] stage4_tail_r;
  sample_t     [   WINDOW-1:0] stage4_window_r;
  logic        [     SPAN-1:0] stage4_ahead_r;
  booth_code_t [     SPAN-1:0] stage4_ahead_code_r;

  sample_t     [   STREAM-1:0] stream;
  logic        [POSITIONS-1:0] cursor_hot;
  sample_t     [   WINDOW-1:0] window_nxt;
  booth_code_t [ FFE_TAPS-1:0] code_nxt;
  logic        [     SPAN-1:0] ahead_nxt;
  booth_code_t [     SPAN-1:0] ahead_code_nxt;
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

  // The window shifts in binary steps of the cursor, and only the boundary
  // slots decode it. Each window select drives over a thousand bits, so the
  // boundary codes take their own decoder (cursor_hot) to stay off that tree.
  sample_t [STREAM-1:0] shifted;
  logic                 cursor_over;

  always_comb begin
    shifted = stream;
    for (int b = 0; b < CURSOR_BITS; b++) begin
      if (i_set.cursor[b]) begin
        shifted = shifted >> (SAMPLE_BITS << b);
      end
    end
  end

  // A cursor past CURSOR_MAX leaves the window empty
  assign cursor_over = i_set.cursor > cursor_t'(CURSOR_MAX);
  assign window_nxt  = cursor_over ? '0 : shifted[WINDOW-1:0];

  // Taps and the constant row of the word
  always_comb begin
    constant_nxt = acc_t'(ROUND);
    for (int k = 0; k < FFE_TAPS; k++) begin
      code_nxt[k] = booth_encode(i_set.tap[k]);
      constant_nxt += acc_t'(booth_offset(code_nxt[k]));
    end
  end

  // Boundary slot taps, by lag d
  always_comb begin
    for (int d = 0; d < SPAN; d++) begin
      ahead_nxt[d]      = i_set.cursor > cursor_t'(d);
      ahead_code_nxt[d] = '0;
      for (int p = d + 1; p < POSITIONS; p++) begin
        ahead_code_nxt[d] |= cursor_hot[p] ? code_nxt[p-1-d] : '0;
      end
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
    stage4_tail_r       <= i_sample[SYMBOLS-1-:SPAN];
    stage4_window_r     <= window_nxt;
    stage4_ahead_r      <= ahead_nxt;
    stage4_ahead_code_r <= ahead_code_nxt;
  end

  // Each boundary slot flag gates the operands of its slots and selects their
  // codes, some two hundred loads, so the code select reads a copy.
  (* keep *) logic [SPAN-1:0] stage4_select_r;

  always_ff @(posedge i_clk) begin
    stage4_select_r <= ahead_nxt;
  end

  // Tap and constant copies. keep stops synthesis from merging them.
  (* keep *) booth_code_t [CODE_COPIES-1:0][FFE_TAPS-1:0] stage4_code_r;
  (* keep *) acc_t [CODE_COPIES-1:0] stage4_constant_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CODE_COPIES; c++) begin
      stage4_code_r[c]     <= code_nxt;
      stage4_constant_r[c] <= constant_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: head of the next word, products and reduction to three rows
  // ---------------------------------------------------------------------------
  // Slot k of output n reads window position n + SPAN - k. Past the word end
  // that position holds next-word sample P - 1 - d once P > d, with lag
  // d = SYMBOLS - 1 - n + k. Such a slot takes next-word sample k and tap
  // P - 1 - d instead, which gives the output the same products and the same
  // taps, so the constant row still holds. The slot's select is then a single
  // registered bit, the next word passes one AND-OR gate, and the tap choice
  // is made in stage 4.
  parts_t [SYMBOLS-1:0] parts_nxt;

  for (genvar n = 0; n < SYMBOLS; n++) begin : g_symbol
    logic        [    ROWS-1:0][ACC_BITS-1:0] row;
    acc_t        [         3:0]               half;
    booth_code_t [FFE_TAPS-1:0]               code;
    sample_t     [FFE_TAPS-1:0]               operand;

    always_comb begin
      for (int k = 0; k < FFE_TAPS; k++) begin
        code[k]    = stage4_code_r[n/CODE_GROUP][k];
        operand[k] = stage4_window_r[n+SPAN-k];
        if (n + SPAN - k >= SYMBOLS) begin
          if (stage4_select_r[SYMBOLS-1-n+k]) begin
            code[k] = stage4_ahead_code_r[SYMBOLS-1-n+k];
          end
          operand[k] |= stage4_ahead_r[SYMBOLS-1-n+k] ? i_sample[k] : '0;
        end
      end
    end

    always_comb begin
      for (int k = 0; k < FFE_TAPS; k++) begin
        for (int i = 0; i < BOOTH_DIGITS; i++) begin
          row[k*BOOTH_DIGITS+i] = acc_t'(booth_row(code[k][i], operand[k])) << (2 * i);
        end
      end
      row[ROWS-1] = stage4_constant_r[n/CODE_GROUP];
    end

    gbk_csa_tree #(
        .ROWS (LOW_ROWS),
        .WIDTH(ACC_BITS)
    ) u_low_tree (
        .i_row  (row[LOW_ROWS-1:0]),
        .o_sum  (half[0]),
        .o_carry(half[1])
    );

    gbk_csa_tree #(
        .ROWS (HIGH_ROWS),
        .WIDTH(ACC_BITS)
    ) u_high_tree (
        .i_row  (row[ROWS-1:LOW_ROWS]),
        .o_sum  (half[2]),
        .o_carry(half[3])
    );

    // Eighth 3:2 level, on three of the four rows. The carry's top bit would
    // leave the word.
    always_comb begin
      parts_nxt[n][0] = half[0] ^ half[1] ^ half[2];
      parts_nxt[n][1] = {
        (half[0][ACC_BITS-2:0] & half[1][ACC_BITS-2:0])
            | (half[0][ACC_BITS-2:0] & half[2][ACC_BITS-2:0])
            | (half[1][ACC_BITS-2:0] & half[2][ACC_BITS-2:0]),
        1'b0
      };
      parts_nxt[n][2] = half[3];
    end
  end

  logic                 stage5_valid_r;
  parts_t [SYMBOLS-1:0] stage5_parts_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      stage5_valid_r <= 1'b0;
    end else begin
      stage5_valid_r <= stage4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage5_parts_r <= parts_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sum of three rows, round and saturate
  // ---------------------------------------------------------------------------
  // The rounding constant is already in the constant row.
  acc_t    [SYMBOLS-1:0] total;
  sample_t [SYMBOLS-1:0] y_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      total[n] = stage5_parts_r[n][0] + stage5_parts_r[n][1] + stage5_parts_r[n][2];
      y_nxt[n] = saturate_sample(WIDE_BITS'(signed'(total[n][ACC_BITS-1:COEF_FRAC])));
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
  // Output copy for the MLSE
  // ---------------------------------------------------------------------------
  // The MLSE reads every sample several dozen times on top of the DFE, CDR
  // and delay lines, so it gets a register of its own. Keep stops synthesis
  // from joining the copy with y_r.
  if (HAS_MLSE) begin : g_mlse_copy
    (* keep *) sample_t [SYMBOLS-1:0] y_mlse_r;

    always_ff @(posedge i_clk) begin
      y_mlse_r <= y_nxt;
    end

    assign o_y_mlse = y_mlse_r;
  end else begin : g_no_mlse_copy
    assign o_y_mlse = '0;
  end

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
  logic        [    SPAN-1:0] ahead_match;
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
      tap_match[k] = booth_value(stage4_code_r[0][k]) == int'(set_prev_r.tap[k]);
    end
  end

  // Tap P - 1 - d of the boundary slots at lag d
  always_comb begin
    for (int d = 0; d < SPAN; d++) begin
      int tap_index;
      tap_index = int'(set_prev_r.cursor) - 1 - d;
      ahead_match[d] = stage4_ahead_r[d] == (tap_index >= 0) &&
          (tap_index < 0 || booth_value(stage4_ahead_code_r[d]) == int'(set_prev_r.tap[tap_index]));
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

  if (HAS_MLSE) begin : g_mlse_copy_check
    a_mlse_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_y_mlse == o_y);
  end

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

  a_code_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage4_code_r == {CODE_COPIES{stage4_code_r[0]}}
        && stage4_constant_r == {CODE_COPIES{stage4_constant_r[0]}});

  a_select_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage4_select_r == stage4_ahead_r);

  a_ahead_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ahead_match);

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage5_valid_r |-> &saturate_match);
`endif

endmodule
