// =============================================================================
// gbk_cal_skew_dd.sv : equalized error against neighbouring decisions
// =============================================================================

module gbk_cal_skew_dd
  import gbk_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input logic                   i_counted,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    // Sums run while i_run is high, and restart at a close
    input logic i_run,
    input logic i_close,

    output skew_dd_parts_t [INTERLEAVES-1:0] o_dd
);

  localparam int TERMS = SYMBOLS - 1;
  localparam int LEVEL_BITS = COEF_BITS + 2;

  typedef logic signed [LEVEL_BITS-1:0] feedback_t;

  // DFE feedback b * (2d - 3) for each previous decision d, formed from the
  // set as it arrives and registered with the word
  feedback_t [LEVELS-1:0] feedback;

  always_comb begin
    feedback[0] = -(feedback_t'(i_dec_set.dfe_tap) <<< 1) - feedback_t'(i_dec_set.dfe_tap);
    feedback[1] = -feedback_t'(i_dec_set.dfe_tap);
    feedback[2] = feedback_t'(i_dec_set.dfe_tap);
    feedback[3] = (feedback_t'(i_dec_set.dfe_tap) <<< 1) + feedback_t'(i_dec_set.dfe_tap);
  end

  // ---------------------------------------------------------------------------
  // Decisions, registered on arrival
  // ---------------------------------------------------------------------------
  // The word is taken into registers before the arithmetic of its symbols,
  // because the decisions come late in their cycle.
  logic                    dec_valid_r;
  logic                    dec_counted_r;
  dec_t      [SYMBOLS-1:0] dec_r;
  sample_t   [SYMBOLS-1:0] dec_y_r;
  feedback_t [ LEVELS-1:0] feedback_r;
  coef_t     [ LEVELS-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r   <= 1'b0;
      dec_counted_r <= 1'b0;
    end else begin
      dec_valid_r   <= i_dec_valid;
      dec_counted_r <= i_dec_valid && i_counted;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r      <= i_dec;
    dec_y_r    <= i_dec_y;
    feedback_r <= feedback;
    level_r    <= i_dec_set.level;
  end

  logic unused_set;
  assign unused_set = ^{i_dec_set.set_id, i_dec_set.spec_thresh};

  // ---------------------------------------------------------------------------
  // Previous decision across words
  // ---------------------------------------------------------------------------
  dec_t carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      carry_r <= '0;
    end else if (dec_valid_r) begin
      carry_r <= dec_r[SYMBOLS-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Error and decision slope per symbol
  // ---------------------------------------------------------------------------
  dec_t        [SYMBOLS:0] history;
  skew_error_t [TERMS-1:0] error;
  skew_slope_t [TERMS-1:0] slope;

  always_comb begin
    history[0] = carry_r;
    for (int n = 0; n < SYMBOLS; n++) begin
      history[n+1] = dec_r[n];
    end
    for (int n = 0; n < TERMS; n++) begin
      error[n] = skew_error_t'(dec_y_r[n]) - skew_error_t'(level_r[dec_r[n]])
               - skew_error_t'(feedback_r[history[n]]);
      slope[n] = skew_slope_t'({1'b0, history[n+2]}) - skew_slope_t'({1'b0, history[n]});
    end
  end

  logic                    word_r;
  skew_error_t [TERMS-1:0] error_r;
  skew_slope_t [TERMS-1:0] slope_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= 1'b0;
    end else begin
      word_r <= dec_counted_r;
    end
  end

  always_ff @(posedge i_clk) begin
    error_r <= error;
    slope_r <= slope;
  end

  // ---------------------------------------------------------------------------
  // Terms per interleave
  // ---------------------------------------------------------------------------
  // Interleave I-1 has no right neighbour for its second symbol inside the
  // word, so its one term counts twice.
  skew_term_t [TERMS-1:0] product;
  skew_term_t [INTERLEAVES-1:0] term;

  always_comb begin
    for (int n = 0; n < TERMS; n++) begin
      product[n] = skew_term_t'(error_r[n]) * skew_term_t'(slope_r[n]);
    end
    for (int k = 0; k < INTERLEAVES - 1; k++) begin
      term[k] = product[k] + product[k+INTERLEAVES];
    end
    term[INTERLEAVES-1] = product[INTERLEAVES-1] <<< 1;
  end

  logic                         term_word_r;
  skew_term_t [INTERLEAVES-1:0] term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_word_r <= 1'b0;
    end else begin
      term_word_r <= word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    term_r <= term;
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // Each sum is kept as a low part, a high part and the carry of the last
  // low addition, which the high part takes a cycle later. This keeps each
  // adder to half the width. The sum is the three added together, which the
  // solution does in its first stage. The sums are exact: a window of 2^15
  // words and the few words that spill into it cannot reach 2^27 in
  // magnitude.
  localparam int HIGH_BITS = SKEW_DD_BITS - SKEW_DD_LOW_BITS;

  typedef logic [SKEW_DD_LOW_BITS-1:0] low_t;
  typedef logic signed [SKEW_DD_LOW_BITS+1:0] low_sum_t;
  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef logic signed [1:0] carry_t;

  low_t   [INTERLEAVES-1:0] low_r;
  high_t  [INTERLEAVES-1:0] high_r;
  carry_t [INTERLEAVES-1:0] carry_low_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      low_sum_t low_sum;
      low_sum = low_sum_t'({2'b00, low_r[k]}) + (term_word_r ? low_sum_t'(term_r[k]) : '0);
      if (!i_rst_n || !i_run) begin
        low_r[k]       <= '0;
        high_r[k]      <= '0;
        carry_low_r[k] <= '0;
      end else if (i_close) begin
        low_r[k]       <= term_word_r ? low_t'(term_r[k]) : '0;
        high_r[k]      <= term_word_r && term_r[k] < 0 ? '1 : '0;
        carry_low_r[k] <= '0;
      end else begin
        low_r[k]       <= low_t'(low_sum);
        high_r[k]      <= high_r[k] + high_t'(carry_low_r[k]);
        carry_low_r[k] <= carry_t'(low_sum >>> SKEW_DD_LOW_BITS);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      o_dd[k] = '{low: low_r[k], high: high_r[k], carry: carry_low_r[k]};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_x_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_dd));

  a_restart_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && i_close && !term_word_r |=> o_dd == '0);

  // The high part never wraps, so the sums stay exact
  localparam high_t HIGH_MAX = {1'b0, {(HIGH_BITS - 1) {1'b1}}};
  localparam high_t HIGH_MIN = {1'b1, {(HIGH_BITS - 1) {1'b0}}};

  for (genvar k = 0; k < INTERLEAVES; k++) begin : g_exact
    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_run && !i_close |-> !(carry_low_r[k] == carry_t'(1) && high_r[k] == HIGH_MAX)
                           && !(carry_low_r[k] == carry_t'(-1) && high_r[k] == HIGH_MIN));
  end
`endif

endmodule
