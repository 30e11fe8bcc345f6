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
    input  dfe_set_t                 i_set_ahead,
    output logic                     o_valid,
    output sum_rows_t                o_sum_rows,
    output ambiguous_t               o_ambiguous
);

  localparam int SPAN = SYMBOLS + HISTORY;
  localparam int COUNT_BITS = $clog2(SYMBOLS + 1);
  localparam int TERM_LIMIT = 3072;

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
  // Slicer set products, one cycle ahead
  // ---------------------------------------------------------------------------
  // The thresholds are prepared from the set that the coefficient bank loads
  // into its own register in the same edge, so they still belong to the word
  // in cycle 7 and the adds leave the decision path.
  typedef logic signed [MID_BITS:0] plain_sum_t;
  typedef logic signed [MID_BITS-1:0] bound_t;

  // The tap part b (a[n-2] a[n] - a[n-1]^2) takes one of these multiples of
  // b, or zero
  localparam int TAP_WEIGHTS = 9;
  localparam int TAP_WEIGHT[TAP_WEIGHTS] = '{2, 8, -2, -4, -6, -8, -10, -12, -18};

  typedef struct packed {
    thresh_t [LEVELS-1:0][THRESHOLDS-1:0] thresh;
    bound_t [LEVELS-1:0][THRESHOLDS-1:0]  near_low;
    bound_t [LEVELS-1:0][THRESHOLDS-1:0]  near_high;
    plain_sum_t [THRESHOLDS-1:0]          plain_sum;
    term_t [TAP_WEIGHTS-1:0]              tap_multiple;
  } prepared_t;

  function automatic prepared_t prepare(thresh_t [LEVELS-1:0][THRESHOLDS-1:0] spec_thresh,
                                        coef_t dfe_tap);
    prepared_t prepared;
    prepared.thresh = spec_thresh;
    for (int j = 0; j < LEVELS; j++) begin
      for (int i = 0; i < THRESHOLDS; i++) begin
        prepared.near_low[j][i]  = bound_t'(spec_thresh[j][i]) - bound_t'(MARGIN);
        prepared.near_high[j][i] = bound_t'(spec_thresh[j][i]) + bound_t'(MARGIN);
      end
    end
    for (int i = 0; i < THRESHOLDS; i++) begin
      prepared.plain_sum[i] = plain_sum_t'(spec_thresh[1][i]) + plain_sum_t'(spec_thresh[2][i]);
    end
    for (int i = 0; i < TAP_WEIGHTS; i++) begin
      prepared.tap_multiple[i] = term_t'(TAP_WEIGHT[i]) * term_t'(dfe_tap);
    end
    return prepared;
  endfunction

  // Under reset the register loads the prepared form of DFE_RESET_SET, which
  // the coefficient bank loads in the same edge. A reset select on i_set_ahead
  // would put the reset in front of the adds.
  localparam prepared_t PREPARED_RESET = prepare(DFE_RESET_SET.spec_thresh, DFE_RESET_SET.dfe_tap);

  prepared_t prepared_nxt;
  prepared_t prepared_r;

  assign prepared_nxt = prepare(i_set_ahead.spec_thresh, i_set_ahead.dfe_tap);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prepared_r <= PREPARED_RESET;
    end else begin
      prepared_r <= prepared_nxt;
    end
  end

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
  function automatic logic near(sample_t y, bound_t [THRESHOLDS-1:0] low,
                                bound_t [THRESHOLDS-1:0] high);
    logic result;
    result = 1'b0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      result |= int'(y) > int'(low[i]) && int'(y) < int'(high[i]);
    end
    return result;
  endfunction

  // The plain slice compares 2y + 1 with the sum of the thresholds of slicers
  // 1 and 2, which is y >= their midpoint without the midpoint's own add.
  // Neither side can overflow the sum's width, so the compare is exact.
  function automatic dec_t slice_plain(sample_t y, plain_sum_t [THRESHOLDS-1:0] plain_sum);
    dec_t decision;
    decision = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      decision = decision + dec_t'(plain_sum_t'(signed'({y, 1'b1})) >= plain_sum[i]);
    end
    return decision;
  endfunction

  // Every output is sliced against all four speculative slicers beside its
  // plain slice, so the plain slice of the previous output only selects among
  // finished decisions.
  dec_t [SPAN-1:0]             plain;
  dec_t [SPAN-1:0][LEVELS-1:0] candidate;
  logic [SPAN-1:0][LEVELS-1:0] candidate_near;
  dec_t [SPAN-1:0]             tentative;

  always_comb begin
    for (int k = 0; k < SPAN; k++) begin
      plain[k] = slice_plain(span[k], prepared_r.plain_sum);
      for (int j = 0; j < LEVELS; j++) begin
        candidate[k][j] = slice(span[k], prepared_r.thresh[j]);
        candidate_near[k][j] = near(span[k], prepared_r.near_low[j], prepared_r.near_high[j]);
      end
    end
    tentative[0] = '0;
    for (int k = 1; k < SPAN; k++) begin
      tentative[k] = candidate[k][plain[k-1]];
    end
  end

  logic [SYMBOLS-1:0] ambiguous_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      ambiguous_nxt[n] = candidate_near[k][tentative[k-1]];
    end
  end

  // Decisions as levels -3, -1, +1 and +3
  function automatic level_t level_of(dec_t decision);
    return level_t'({~decision[1], decision[0], 1'b1});
  endfunction

  // The word sum of y[n] a[n-1] - y[n-1] a[n] is taken sample by sample as
  // y[m] (a[m-1] - a[m+1]) for m = 0 to S-2, with y[S-1] a[S-2] and
  // -y[-1] a[0] at the ends, so every sample gives one row instead of two.
  // A row picks the sample's multiple for its weight, negatives included, and
  // needs no correction.
  localparam int WEIGHT_BITS = 6;
  localparam int SAMPLE_WEIGHTS = 10;
  localparam int SAMPLE_WEIGHT[SAMPLE_WEIGHTS] = '{1, 2, 3, 4, 6, -1, -2, -3, -4, -6};

  typedef logic signed [WEIGHT_BITS-1:0] weight_t;
  typedef weight_t [SAMPLE_WEIGHTS-1:0] weight_list_t;
  typedef term_t [SAMPLE_WEIGHTS-1:0] multiple_list_t;

  function automatic multiple_list_t sample_multiples(sample_t y);
    multiple_list_t multiple;
    term_t          one;
    term_t          three;
    one         = term_t'(y);
    three       = one + (one <<< 1);
    multiple[0] = one;
    multiple[1] = one <<< 1;
    multiple[2] = three;
    multiple[3] = one <<< 2;
    multiple[4] = three <<< 1;
    for (int i = 0; i < 5; i++) multiple[5+i] = -multiple[i];
    return multiple;
  endfunction

  function automatic weight_t sample_weight(dec_t earlier, dec_t later);
    return weight_t'(level_of(earlier)) - weight_t'(level_of(later));
  endfunction

  function automatic weight_t tap_weight(dec_t earlier, dec_t previous, dec_t current);
    return weight_t'(level_of(earlier)) * weight_t'(level_of(current)) -
        weight_t'(level_of(previous)) * weight_t'(level_of(previous));
  endfunction

  // Both weight lists have the sample list's length. The tap list is padded
  // with weight 0, whose multiple is zero.
  function automatic weight_list_t listed_weights(logic tap);
    weight_list_t listed;
    listed = '0;
    for (int i = 0; i < SAMPLE_WEIGHTS; i++) begin
      if (!tap) begin
        listed[i] = weight_t'(SAMPLE_WEIGHT[i]);
      end else if (i < TAP_WEIGHTS) begin
        listed[i] = weight_t'(TAP_WEIGHT[i]);
      end
    end
    return listed;
  endfunction

  localparam weight_list_t SAMPLE_LIST = listed_weights(1'b0);
  localparam weight_list_t TAP_LIST = listed_weights(1'b1);

  function automatic term_t weigh(weight_t weight, weight_list_t listed, multiple_list_t multiple);
    term_t row;
    row = '0;
    for (int i = 0; i < SAMPLE_WEIGHTS; i++) begin
      row |= {TERM_BITS{weight == listed[i]}} & multiple[i];
    end
    return row;
  endfunction

  // Rows 0 to S-1 are the tap parts of the symbols, rows S to 2S the samples
  // y[-1] to y[S-1]
  localparam int ADDENDS = 2 * SYMBOLS + 1;

  multiple_list_t [SPAN-1:HISTORY-1] sample_multiple;
  multiple_list_t                    tap_multiple;
  term_t          [     ADDENDS-1:0] addend_nxt;

  assign tap_multiple = multiple_list_t'(prepared_r.tap_multiple);

  always_comb begin
    for (int k = HISTORY - 1; k < SPAN; k++) begin
      sample_multiple[k] = sample_multiples(span[k]);
    end
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      addend_nxt[n] = i_dfe_sub ? weigh(tap_weight(tentative[k-2], tentative[k-1], tentative[k]),
                                        TAP_LIST, tap_multiple) : '0;
    end
    addend_nxt[SYMBOLS] =
        weigh(-weight_t'(level_of(tentative[HISTORY])), SAMPLE_LIST, sample_multiple[HISTORY-1]);
    for (int m = 0; m < SYMBOLS - 1; m++) begin
      automatic int k = m + HISTORY;
      addend_nxt[SYMBOLS+1+m] =
          weigh(sample_weight(tentative[k-1], tentative[k+1]), SAMPLE_LIST, sample_multiple[k]);
    end
    addend_nxt[ADDENDS-1] =
        weigh(weight_t'(level_of(tentative[SPAN-2])), SAMPLE_LIST, sample_multiple[SPAN-1]);
  end

  term_t [ADDENDS-1:0] addend_r;
  logic  [SYMBOLS-1:0] ambiguous_r;
  logic                term_valid_r;

  always_ff @(posedge i_clk) begin
    addend_r    <= addend_nxt;
    ambiguous_r <= ambiguous_nxt;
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
  // All rows go through one carry-save tree down to SUM_ROWS rows, which the
  // loop adds in cycle 9. gbk_csa_tree cannot serve here, because it always
  // ends at two rows, four 3:2 levels deeper. The word sum fits the width, so
  // the rows add modulo 2^20 to the exact sum.
  function automatic int rows_after(int rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int tree_levels(int rows);
    int count;
    count = 0;
    while (rows > SUM_ROWS) begin
      rows = rows_after(rows);
      count++;
    end
    return count;
  endfunction

  function automatic int level_rows(int tree_level);
    int rows;
    rows = ADDENDS;
    for (int l = 0; l < tree_level; l++) rows = rows_after(rows);
    return rows;
  endfunction

  function automatic int level_base(int tree_level);
    int base;
    int rows;
    base = 0;
    rows = ADDENDS;
    for (int l = 0; l < tree_level; l++) begin
      base += rows;
      rows = rows_after(rows);
    end
    return base;
  endfunction

  localparam int TREE_LEVELS = tree_levels(ADDENDS);
  localparam int LAST_ROWS = level_rows(TREE_LEVELS);
  localparam int NODES = level_base(TREE_LEVELS) + LAST_ROWS;

  detect_t [NODES-1:0] node;

  for (genvar r = 0; r < ADDENDS; r++) begin : g_leaf
    assign node[r] = detect_t'(addend_r[r]);
  end

  // The carry's top bit would leave the word and is not formed
  for (genvar l = 0; l < TREE_LEVELS; l++) begin : g_level
    localparam int IN_BASE = level_base(l);
    localparam int IN_ROWS = level_rows(l);
    localparam int OUT_BASE = level_base(l + 1);
    localparam int COMPRESSORS = IN_ROWS / 3;

    for (genvar g = 0; g < COMPRESSORS; g++) begin : g_group
      detect_t a;
      detect_t b;
      detect_t c;

      assign a = node[IN_BASE+3*g];
      assign b = node[IN_BASE+3*g+1];
      assign c = node[IN_BASE+3*g+2];
      assign node[OUT_BASE+2*g] = a ^ b ^ c;
      assign node[OUT_BASE+2*g+1] = {
        (a[DETECT_BITS-2:0] & b[DETECT_BITS-2:0])
            | (a[DETECT_BITS-2:0] & c[DETECT_BITS-2:0])
            | (b[DETECT_BITS-2:0] & c[DETECT_BITS-2:0]),
        1'b0
      };
    end

    for (genvar r = 3 * COMPRESSORS; r < IN_ROWS; r++) begin : g_pass
      assign node[OUT_BASE+2*COMPRESSORS+r-3*COMPRESSORS] = node[IN_BASE+r];
    end
  end

  sum_rows_t sum_rows_nxt;

  for (genvar r = 0; r < SUM_ROWS; r++) begin : g_out
    if (r < LAST_ROWS) begin : g_row
      assign sum_rows_nxt[r] = node[level_base(TREE_LEVELS)+r];
    end else begin : g_zero
      assign sum_rows_nxt[r] = '0;
    end
  end

  sum_rows_t                  sum_rows_r;
  logic                       sum_valid_r;

  logic      [COUNT_BITS-1:0] count_nxt;
  logic      [COUNT_BITS-1:0] count_r;

  always_comb begin
    count_nxt = '0;
    for (int n = 0; n < SYMBOLS; n++) begin
      count_nxt = count_nxt + COUNT_BITS'(ambiguous_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_rows_r <= sum_rows_nxt;
    count_r    <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= term_valid_r;
    end
  end

  assign o_valid = sum_valid_r;
  assign o_sum_rows = sum_rows_r;
  assign o_ambiguous = ambiguous_t'(count_r);

  logic unused_set_fields;
  assign unused_set_fields = ^{i_set, i_set_ahead.set_id, i_set_ahead.level};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The word as it stands before the regrouping, symbol by symbol
  sample_t [SPAN-1:0] check_span_r;
  dec_t    [SPAN-1:0] check_tentative_r;
  int                 check_tap_r;
  detect_t            check_addend_sum_r;

  function automatic int symbol_term(sample_t [SPAN-1:0] y, dec_t [SPAN-1:0] decision, int tap,
                                     int k);
    int earlier;
    int previous;
    int current;
    earlier  = 2 * int'(decision[k-2]) - 3;
    previous = 2 * int'(decision[k-1]) - 3;
    current  = 2 * int'(decision[k]) - 3;
    return int'(y[k]) * previous - int'(y[k-1]) * current
        + tap * (earlier * current - previous * previous);
  endfunction

  function automatic logic terms_in_range(sample_t [SPAN-1:0] y, dec_t [SPAN-1:0] decision,
                                          int tap);
    int term;
    for (int n = 0; n < SYMBOLS; n++) begin
      term = symbol_term(y, decision, tap, n + HISTORY);
      if (term > TERM_LIMIT || term < -TERM_LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic detect_t word_sum(sample_t [SPAN-1:0] y, dec_t [SPAN-1:0] decision, int tap);
    int sum;
    sum = 0;
    for (int n = 0; n < SYMBOLS; n++) sum += symbol_term(y, decision, tap, n + HISTORY);
    return detect_t'(sum);
  endfunction

  function automatic detect_t addend_sum(term_t [ADDENDS-1:0] addends);
    detect_t sum;
    sum = '0;
    for (int r = 0; r < ADDENDS; r++) sum += detect_t'(addends[r]);
    return sum;
  endfunction

  function automatic detect_t rows_sum(sum_rows_t rows);
    detect_t sum;
    sum = '0;
    for (int r = 0; r < SUM_ROWS; r++) sum += rows[r];
    return sum;
  endfunction

  always_ff @(posedge i_clk) begin
    check_span_r       <= span;
    check_tentative_r  <= tentative;
    check_tap_r        <= i_dfe_sub ? int'(i_set.dfe_tap) : 0;
    check_addend_sum_r <= addend_sum(addend_r);
  end

  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> terms_in_range(
      check_span_r, check_tentative_r, check_tap_r
  ));

  a_regrouped_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> addend_sum(
      addend_r
  ) == word_sum(
      check_span_r, check_tentative_r, check_tap_r
  ));

  a_tree_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> rows_sum(
      sum_rows_r
  ) == check_addend_sum_r);

  // The prepared thresholds belong to the set that travels with the word. In
  // the first cycle after a reset this compares PREPARED_RESET with the
  // coefficient bank's own reset set.
  a_prepared_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prepared_r == prepare(
      i_set.spec_thresh, i_set.dfe_tap
  ));

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {term_valid_r, sum_valid_r}
  ));

  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !$isunknown(sum_rows_r));
`endif

endmodule
