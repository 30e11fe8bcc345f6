// =============================================================================
// gbk_cdr_detect.sv : Mueller-Muller phase detector on tentative decisions
// =============================================================================

module gbk_cdr_detect
  import gbk_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_soft_rst,
    input  logic                     i_dfe_sub,
    input  logic                     i_valid,
    input  sample_t    [SYMBOLS-1:0] i_y,
    input  dfe_set_t                 i_set,
    output logic                     o_valid,
    output detect_t                  o_sum,
    output ambiguous_t               o_ambiguous
);

  localparam int SPAN = SYMBOLS + HISTORY;
  localparam int COUNT_BITS = $clog2(SYMBOLS + 1);
  localparam int TERM_LIMIT = 3072;
  localparam int PAIRS = SYMBOLS / 2;
  localparam int ADDENDS = 4;
  localparam int PAIR_ROWS = 2 * ADDENDS;

  logic clear;

  assign clear = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Outputs carried from the last valid word
  // ---------------------------------------------------------------------------
  sample_t [HISTORY-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      history_r <= '0;
    end else if (i_valid) begin
      history_r <= i_y[SYMBOLS-1-:HISTORY];
    end
  end

  // Position k holds y[k - HISTORY]
  sample_t [SPAN-1:0] span;

  assign span = {i_y, history_r};

  // ---------------------------------------------------------------------------
  // Cycle 7: tentative decisions and terms
  // ---------------------------------------------------------------------------
  function automatic dec_t slice(sample_t y, thresh_t [THRESHOLDS-1:0] thresh);
    dec_t decision;
    decision = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      decision = decision + dec_t'(thresh_t'(y) >= thresh[i]);
    end
    return decision;
  endfunction

  // A symbol is ambiguous when it lies within MARGIN of a threshold of the
  // slicer that its previous tentative decision selects
  function automatic logic near(sample_t y, thresh_t [THRESHOLDS-1:0] thresh);
    logic result;
    result = 1'b0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      result |= int'(y) > int'(thresh[i]) - MARGIN && int'(y) < int'(thresh[i]) + MARGIN;
    end
    return result;
  endfunction

  // Levels -3 and +3
  function automatic logic is_outer(dec_t decision);
    return decision[1] == decision[0];
  endfunction

  thresh_t [THRESHOLDS-1:0] midpoint;

  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      midpoint[i] = thresh_t'((MID_BITS'(i_set.spec_thresh[1][i])
                               + MID_BITS'(i_set.spec_thresh[2][i])) >>> 1);
    end
  end

  // Every output is sliced against all four speculative slicers while the
  // midpoints are formed, so the plain slice of the previous output only
  // selects among finished decisions.
  dec_t [SPAN-1:0]             plain;
  dec_t [SPAN-1:0][LEVELS-1:0] candidate;
  logic [SPAN-1:0][LEVELS-1:0] candidate_near;
  dec_t [SPAN-1:0]             tentative;

  always_comb begin
    for (int k = 0; k < SPAN; k++) begin
      plain[k] = slice(span[k], midpoint);
      for (int j = 0; j < LEVELS; j++) begin
        candidate[k][j]      = slice(span[k], i_set.spec_thresh[j]);
        candidate_near[k][j] = near(span[k], i_set.spec_thresh[j]);
      end
    end
    tentative[0] = '0;
    for (int k = 1; k < SPAN; k++) begin
      tentative[k] = candidate[k][plain[k-1]];
    end
  end

  // Multiples of each output and of the tap. The tap's are indexed by the
  // sign of the product and by which of its two levels are outer ones.
  localparam int TAP_SIGNS = 2;
  localparam int TAP_OUTER_CASES = 4;

  term_t [     SPAN-1:0][         LEVELS-1:0] sample_multiple;
  term_t [TAP_SIGNS-1:0][TAP_OUTER_CASES-1:0] tap_multiple;

  always_comb begin
    term_t single;
    term_t triple;
    term_t nine;
    for (int k = 0; k < SPAN; k++) begin
      single                = term_t'(span[k]);
      triple                = single + (single <<< 1);
      sample_multiple[k][0] = -triple;
      sample_multiple[k][1] = -single;
      sample_multiple[k][2] = single;
      sample_multiple[k][3] = triple;
    end
    single             = term_t'(i_set.dfe_tap);
    triple             = single + (single <<< 1);
    nine               = triple + (triple <<< 1);
    tap_multiple[0][0] = single;
    tap_multiple[0][1] = triple;
    tap_multiple[0][2] = triple;
    tap_multiple[0][3] = nine;
    tap_multiple[1][0] = -single;
    tap_multiple[1][1] = -triple;
    tap_multiple[1][2] = -triple;
    tap_multiple[1][3] = -nine;
  end

  // u[n] a[n-1] - u[n-1] a[n] with u[n] = y[n] - b a[n-1], expanded into
  // y[n] a[n-1] - y[n-1] a[n] + b a[n-2] a[n] - b a[n-1]^2. Each product is
  // picked from the multiples, and y a for the decision d is y (2d - 3), so
  // -y a takes the inverted decision.
  term_t [SYMBOLS-1:0][ADDENDS-1:0] addend;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int   k = n + HISTORY;
      automatic logic negative;

      negative     = tentative[k-2][1] ^ tentative[k][1];
      addend[n][0] = sample_multiple[k][tentative[k-1]];
      addend[n][1] = sample_multiple[k-1][~tentative[k]];
      addend[n][2] = tap_multiple[negative][{is_outer(tentative[k-2]), is_outer(tentative[k])}];
      addend[n][3] = tap_multiple[1][{2{is_outer(tentative[k-1])}}];
      if (!i_dfe_sub) begin
        addend[n][2] = '0;
        addend[n][3] = '0;
      end
    end
  end

  // The terms of each pair of symbols are kept in carry-save form at the
  // width of the word sum, because a carry-propagate add here would be the
  // longest part of the cycle.
  detect_t [PAIRS-1:0] pair_sum_nxt;
  detect_t [PAIRS-1:0] pair_carry_nxt;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    detect_t [PAIR_ROWS-1:0] row;

    for (genvar k = 0; k < PAIR_ROWS; k++) begin : g_row
      assign row[k] = detect_t'(addend[2*pair+k/ADDENDS][k%ADDENDS]);
    end

    gbk_csa_tree #(
        .ROWS (PAIR_ROWS),
        .WIDTH(DETECT_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (pair_sum_nxt[pair]),
        .o_carry(pair_carry_nxt[pair])
    );
  end

  logic [SYMBOLS-1:0] ambiguous_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      ambiguous_nxt[n] = candidate_near[k][tentative[k-1]];
    end
  end

  detect_t [  PAIRS-1:0] pair_sum_r;
  detect_t [  PAIRS-1:0] pair_carry_r;
  logic    [SYMBOLS-1:0] ambiguous_r;
  logic                  term_valid_r;

  always_ff @(posedge i_clk) begin
    pair_sum_r   <= pair_sum_nxt;
    pair_carry_r <= pair_carry_nxt;
    ambiguous_r  <= ambiguous_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= i_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 8: sum over the word
  // ---------------------------------------------------------------------------
  detect_t sum_nxt;
  detect_t sum_r;
  logic    sum_valid_r;

  // The word sum fits the width, so the carry-save rows add modulo 2^20
  always_comb begin
    sum_nxt = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      sum_nxt = sum_nxt + pair_sum_r[pair] + pair_carry_r[pair];
    end
  end

  logic [COUNT_BITS-1:0] count_nxt;
  logic [COUNT_BITS-1:0] count_r;

  always_comb begin
    count_nxt = '0;
    for (int n = 0; n < SYMBOLS; n++) begin
      count_nxt = count_nxt + COUNT_BITS'(ambiguous_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r   <= sum_nxt;
    count_r <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= term_valid_r;
    end
  end

  assign o_valid = sum_valid_r;
  assign o_sum = sum_r;
  assign o_ambiguous = ambiguous_t'(count_r);

  logic unused_set_fields;
  assign unused_set_fields = ^{i_set.set_id, i_set.level};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS % 2 == 0)
    else $fatal(1, "the detector adds its terms in pairs of symbols");
  end

  function automatic logic pairs_in_range(detect_t [PAIRS-1:0] sums, detect_t [PAIRS-1:0] carries);
    detect_t pair_total;
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_total = sums[pair] + carries[pair];
      if (int'(pair_total) > 2 * TERM_LIMIT || int'(pair_total) < -2 * TERM_LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> pairs_in_range(
      pair_sum_r, pair_carry_r
  ));

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {term_valid_r, sum_valid_r}
  ));

  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !$isunknown(sum_r));
`endif

endmodule
