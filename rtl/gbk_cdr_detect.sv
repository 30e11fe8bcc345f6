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
  localparam int ADDENDS = 4;
  localparam int FIRST_OUTPUT = HISTORY - 1;
  localparam int TRIPLE_BITS = SAMPLE_BITS + 2;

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

  typedef struct packed {
    thresh_t [LEVELS-1:0][THRESHOLDS-1:0] thresh;
    bound_t [LEVELS-1:0][THRESHOLDS-1:0]  near_low;
    bound_t [LEVELS-1:0][THRESHOLDS-1:0]  near_high;
    plain_sum_t [THRESHOLDS-1:0]          plain_sum;
    term_t                                tap;
    term_t                                tap_negative;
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
    prepared.tap          = term_t'(dfe_tap);
    prepared.tap_negative = -term_t'(dfe_tap);
    return prepared;
  endfunction

  prepared_t prepared_r;

  always_ff @(posedge i_clk) begin
    prepared_r <= prepare(i_set_ahead.spec_thresh, i_set_ahead.dfe_tap);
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

  // Levels -3 and +3
  function automatic logic is_outer(dec_t decision);
    return decision[1] == decision[0];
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

  // The tap part b (a[n-2] a[n] - a[n-1]^2) takes the values 0, 2b, 8b, -2b,
  // -4b, -6b, -8b, -10b, -12b and -18b, each the sum of two rows from the
  // short lists below. Every row is b or -b shifted, so the tap reaches the
  // symbols after one negation instead of the adds of 3b and 9b.
  localparam int ROW_X_CHOICES = 6;
  localparam int ROW_Y_CHOICES = 2;

  typedef enum int {
    X_PLUS_2,
    X_MINUS_2,
    X_MINUS_4,
    X_PLUS_8,
    X_MINUS_8,
    X_MINUS_16
  } row_x_t;

  typedef enum int {
    Y_MINUS_2,
    Y_MINUS_4
  } row_y_t;

  term_t [ROW_X_CHOICES-1:0] row_x_multiple;
  term_t [ROW_Y_CHOICES-1:0] row_y_multiple;

  always_comb begin
    term_t tap;
    term_t tap_negative;
    tap                        = i_dfe_sub ? prepared_r.tap : '0;
    tap_negative               = i_dfe_sub ? prepared_r.tap_negative : '0;
    row_x_multiple[X_PLUS_2]   = tap <<< 1;
    row_x_multiple[X_MINUS_2]  = tap_negative <<< 1;
    row_x_multiple[X_MINUS_4]  = tap_negative <<< 2;
    row_x_multiple[X_PLUS_8]   = tap <<< 3;
    row_x_multiple[X_MINUS_8]  = tap_negative <<< 3;
    row_x_multiple[X_MINUS_16] = tap_negative <<< 4;
    row_y_multiple[Y_MINUS_2]  = tap_negative <<< 1;
    row_y_multiple[Y_MINUS_4]  = tap_negative <<< 2;
  end

  typedef logic signed [TRIPLE_BITS-1:0] triple_t;

  typedef struct packed {
    logic                     first_outer;
    logic                     first_negative;
    logic                     second_outer;
    logic                     second_negative;
    logic [ROW_X_CHOICES-1:0] row_x;
    logic [ROW_Y_CHOICES-1:0] row_y;
  } select_t;

  // The product a[n-2] a[n] is negative when the signs differ, and its
  // magnitude is 1, 3 or 9 for zero, one or two outer levels. a[n-1]^2 is 1
  // or 9.
  function automatic select_t decode(dec_t earlier, dec_t previous, dec_t current);
    select_t       select;
    logic    [1:0] outer_count;
    logic          negative;
    select.first_outer     = is_outer(previous);
    select.first_negative  = !previous[1];
    select.second_outer    = is_outer(current);
    select.second_negative = current[1];
    negative               = earlier[1] ^ current[1];
    outer_count            = 2'(is_outer(earlier)) + 2'(is_outer(current));
    select.row_x           = '0;
    select.row_y           = '0;
    case ({
      is_outer(previous), negative, outer_count
    })
      4'b0_1_00: select.row_x[X_MINUS_2] = 1'b1;
      4'b0_0_01: select.row_x[X_PLUS_2] = 1'b1;
      4'b0_1_01: select.row_x[X_MINUS_4] = 1'b1;
      4'b0_0_10: select.row_x[X_PLUS_8] = 1'b1;
      4'b0_1_10: begin
        select.row_x[X_MINUS_8] = 1'b1;
        select.row_y[Y_MINUS_2] = 1'b1;
      end
      4'b1_0_00: select.row_x[X_MINUS_8] = 1'b1;
      4'b1_1_00: begin
        select.row_x[X_MINUS_8] = 1'b1;
        select.row_y[Y_MINUS_2] = 1'b1;
      end
      4'b1_0_01: begin
        select.row_x[X_MINUS_4] = 1'b1;
        select.row_y[Y_MINUS_2] = 1'b1;
      end
      4'b1_1_01: begin
        select.row_x[X_MINUS_8] = 1'b1;
        select.row_y[Y_MINUS_4] = 1'b1;
      end
      4'b1_1_10: begin
        select.row_x[X_MINUS_16] = 1'b1;
        select.row_y[Y_MINUS_2]  = 1'b1;
      end
      default:   ;
    endcase
    return select;
  endfunction

  select_t [SYMBOLS-1:0] symbol_select;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      symbol_select[n] =
          decode(tentative[n+HISTORY-2], tentative[n+HISTORY-1], tentative[n+HISTORY]);
    end
  end

  // u[n] a[n-1] - u[n-1] a[n] with u[n] = y[n] - b a[n-1], expanded into
  // y[n] a[n-1] - y[n-1] a[n] + b a[n-2] a[n] - b a[n-1]^2. The tap products
  // are picked from the multiples. A sample product is y or 3y, inverted
  // bitwise when it is negative, and the ones that the inversions leave out
  // are added once for the word (below).
  function automatic term_t sample_product(sample_t y, triple_t triple, logic outer,
                                           logic negative);
    term_t magnitude;
    magnitude = outer ? term_t'(triple) : term_t'(y);
    return negative ? ~magnitude : magnitude;
  endfunction

  function automatic term_t pick(logic [ROW_X_CHOICES-1:0] choice,
                                 term_t [ROW_X_CHOICES-1:0] multiple);
    term_t row;
    row = '0;
    for (int i = 0; i < ROW_X_CHOICES; i++) begin
      row |= {TERM_BITS{choice[i]}} & multiple[i];
    end
    return row;
  endfunction

  // The addends are picked at the end of cycle 7 and registered, so that
  // cycle 8 holds nothing but the carry-save tree. Each select then fans out
  // inside its own symbol in cycle 7, where the decisions leave time for it.
  triple_t [SPAN-1:FIRST_OUTPUT]              span_triple;
  term_t   [        SYMBOLS-1:0][ADDENDS-1:0] addend_nxt;

  always_comb begin
    for (int k = FIRST_OUTPUT; k < SPAN; k++) begin
      span_triple[k] = triple_t'(span[k]) + (triple_t'(span[k]) <<< 1);
    end
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      addend_nxt[n][0] = sample_product(span[k], span_triple[k], symbol_select[n].first_outer,
                                        symbol_select[n].first_negative);
      addend_nxt[n][1] = sample_product(span[k-1], span_triple[k-1], symbol_select[n].second_outer,
                                        symbol_select[n].second_negative);
      addend_nxt[n][2] = pick(symbol_select[n].row_x, row_x_multiple);
      addend_nxt[n][3] =
          ({TERM_BITS{symbol_select[n].row_y[Y_MINUS_2]}} & row_y_multiple[Y_MINUS_2])
          | ({TERM_BITS{symbol_select[n].row_y[Y_MINUS_4]}} & row_y_multiple[Y_MINUS_4]);
    end
  end

  term_t [SYMBOLS-1:0][ADDENDS-1:0] addend_r;
  logic  [SYMBOLS-1:0]              first_negative_r;
  logic  [SYMBOLS-1:0]              second_negative_r;
  logic  [SYMBOLS-1:0]              ambiguous_r;
  logic                             term_valid_r;

  always_ff @(posedge i_clk) begin
    addend_r    <= addend_nxt;
    ambiguous_r <= ambiguous_nxt;
    for (int n = 0; n < SYMBOLS; n++) begin
      first_negative_r[n]  <= symbol_select[n].first_negative;
      second_negative_r[n] <= symbol_select[n].second_negative;
    end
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
  // The first sample product of symbol n is negative when d[n-1] < 2 and the
  // second when d[n] >= 2, so the ones left out by the inversions add up to
  // S - d[-1][1] + d[S-1][1] over the word, where d[-1][1] is the inverse of
  // the first symbol's first sign.
  detect_t inverted_ones;

  always_comb begin
    case ({
      first_negative_r[0], second_negative_r[SYMBOLS-1]
    })
      2'b00:   inverted_ones = detect_t'(SYMBOLS - 1);
      2'b11:   inverted_ones = detect_t'(SYMBOLS + 1);
      default: inverted_ones = detect_t'(SYMBOLS);
    endcase
  end

  // The word sum leaves as SUM_ROWS carry-save rows, one pair from each
  // group of symbols, and the loop completes it in cycle 9, which has the time
  // for the last compressors and the add. The word sum fits the width, so the
  // rows add modulo 2^20 to the exact sum.
  localparam int SUM_GROUPS = SUM_ROWS / 2;
  localparam int GROUP_ROWS = SYMBOLS * ADDENDS / SUM_GROUPS;

  sum_rows_t sum_rows_nxt;

  for (genvar group = 0; group < SUM_GROUPS; group++) begin : g_group
    localparam int ROWS = group == 0 ? GROUP_ROWS + 1 : GROUP_ROWS;

    detect_t [ROWS-1:0] row;

    for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_row
      assign row[k] = detect_t'(addend_r[(group*GROUP_ROWS+k)/ADDENDS][(group*GROUP_ROWS+k)%ADDENDS]);
    end

    if (group == 0) begin : g_ones
      assign row[GROUP_ROWS] = inverted_ones;
    end

    gbk_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(DETECT_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (sum_rows_nxt[2*group]),
        .o_carry(sum_rows_nxt[2*group+1])
    );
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
  // Each term is its four addends and the ones of its inverted products
  function automatic logic terms_in_range(term_t [SYMBOLS-1:0][ADDENDS-1:0] addends,
                                          logic [SYMBOLS-1:0] first_negative,
                                          logic [SYMBOLS-1:0] second_negative);
    int term;
    for (int n = 0; n < SYMBOLS; n++) begin
      term = int'(first_negative[n]) + int'(second_negative[n]);
      for (int i = 0; i < ADDENDS; i++) term += int'(addends[n][i]);
      if (term > TERM_LIMIT || term < -TERM_LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> terms_in_range(
      addend_r, first_negative_r, second_negative_r
  ));

  // The prepared thresholds belong to the set that travels with the word
  a_prepared_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> prepared_r == prepare(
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
