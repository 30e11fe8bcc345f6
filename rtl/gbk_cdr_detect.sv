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

  thresh_t [THRESHOLDS-1:0] midpoint;

  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      midpoint[i] = thresh_t'((MID_BITS'(i_set.spec_thresh[1][i])
                               + MID_BITS'(i_set.spec_thresh[2][i])) >>> 1);
    end
  end

  // A plain slice of the previous output picks each symbol's slicer, so no
  // decision waits for another.
  dec_t   [SPAN-1:0] plain;
  dec_t   [SPAN-1:0] tentative;
  level_t [SPAN-1:0] level;

  always_comb begin
    for (int k = 0; k < SPAN; k++) begin
      plain[k] = slice(span[k], midpoint);
    end
    tentative[0] = '0;
    for (int k = 1; k < SPAN; k++) begin
      tentative[k] = slice(span[k], i_set.spec_thresh[plain[k-1]]);
    end
    for (int k = 0; k < SPAN; k++) begin
      level[k] = level_t'(2 * int'(tentative[k]) - 3);
    end
  end

  // u[n] a[n-1] - u[n-1] a[n] with u[n] = y[n] - b a[n-1], expanded so that
  // every product is a sample or the tap times a small constant.
  term_t [SYMBOLS-1:0] term_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      automatic int sample_part;
      automatic int tap_part;
      sample_part = int'(span[k]) * int'(level[k-1]) - int'(span[k-1]) * int'(level[k]);
      tap_part = int'(i_set.dfe_tap) * (int'(level[k-2]) * int'(level[k])
                                        - int'(level[k-1]) * int'(level[k-1]));
      term_nxt[n] = term_t'(i_dfe_sub ? sample_part + tap_part : sample_part);
    end
  end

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

  logic [SYMBOLS-1:0] ambiguous_nxt;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      automatic int k = n + HISTORY;
      ambiguous_nxt[n] = near(span[k], i_set.spec_thresh[tentative[k-1]]);
    end
  end

  term_t [SYMBOLS-1:0] term_r;
  logic  [SYMBOLS-1:0] ambiguous_r;
  logic                term_valid_r;

  always_ff @(posedge i_clk) begin
    term_r      <= term_nxt;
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
  detect_t sum_nxt;
  detect_t sum_r;
  logic    sum_valid_r;

  always_comb begin
    sum_nxt = '0;
    for (int n = 0; n < SYMBOLS; n++) begin
      sum_nxt = sum_nxt + detect_t'(term_r[n]);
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
  function automatic logic terms_in_range(term_t [SYMBOLS-1:0] terms);
    for (int n = 0; n < SYMBOLS; n++) begin
      if (int'(terms[n]) > TERM_LIMIT || int'(terms[n]) < -TERM_LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> terms_in_range(term_r));

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {term_valid_r, sum_valid_r}
  ));

  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> !$isunknown(sum_r));
`endif

endmodule
