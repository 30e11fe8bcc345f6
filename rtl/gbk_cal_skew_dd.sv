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

    output skew_dd_t [INTERLEAVES-1:0] o_dd
);

  localparam int TERMS = SYMBOLS - 1;
  localparam int LEVEL_BITS = COEF_BITS + 2;

  typedef logic signed [LEVEL_BITS-1:0] feedback_t;

  logic unused_set;
  assign unused_set = ^{i_dec_set.set_id, i_dec_set.spec_thresh};

  // ---------------------------------------------------------------------------
  // Previous decision across words
  // ---------------------------------------------------------------------------
  dec_t carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      carry_r <= '0;
    end else if (i_dec_valid) begin
      carry_r <= i_dec[SYMBOLS-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Error and decision slope per symbol
  // ---------------------------------------------------------------------------
  dec_t        [ SYMBOLS:0] history;
  feedback_t   [LEVELS-1:0] feedback;
  skew_error_t [ TERMS-1:0] error;
  skew_slope_t [ TERMS-1:0] slope;

  // DFE feedback b * (2d - 3) for each previous decision d
  always_comb begin
    feedback[0] = -(feedback_t'(i_dec_set.dfe_tap) <<< 1) - feedback_t'(i_dec_set.dfe_tap);
    feedback[1] = -feedback_t'(i_dec_set.dfe_tap);
    feedback[2] = feedback_t'(i_dec_set.dfe_tap);
    feedback[3] = (feedback_t'(i_dec_set.dfe_tap) <<< 1) + feedback_t'(i_dec_set.dfe_tap);
  end

  always_comb begin
    history[0] = carry_r;
    for (int n = 0; n < SYMBOLS; n++) begin
      history[n+1] = i_dec[n];
    end
    for (int n = 0; n < TERMS; n++) begin
      error[n] = skew_error_t'(i_dec_y[n]) - skew_error_t'(i_dec_set.level[i_dec[n]])
               - skew_error_t'(feedback[history[n]]);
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
      word_r <= i_dec_valid && i_counted;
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
  skew_dd_t [INTERLEAVES-1:0] dd_sum_r;
  skew_dd_t [INTERLEAVES-1:0] dd_sum_nxt;

  // The sum can only leave the range when its upper bits sit at a limit and
  // the lower bits carry or borrow, so saturation is told from the lower
  // bits and the register, beside the full addition instead of after it.
  localparam int LOW_BITS = SKEW_TERM_BITS - 1;
  localparam int HIGH_BITS = SKEW_DD_BITS - LOW_BITS;

  typedef logic signed [LOW_BITS+1:0] low_sum_t;
  typedef logic [HIGH_BITS-1:0] high_t;

  localparam high_t HIGH_MAX = high_t'(SKEW_DD_MAX >>> LOW_BITS);
  localparam high_t HIGH_MIN = high_t'(SKEW_DD_MIN >>> LOW_BITS);

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      low_sum_t low_sum;
      logic     carry;
      logic     borrow;
      low_sum = low_sum_t'({2'b00, dd_sum_r[k][LOW_BITS-1:0]}) + low_sum_t'(term_r[k]);
      carry   = low_sum[LOW_BITS+1:LOW_BITS] == 2'b01;
      borrow  = low_sum[LOW_BITS+1];
      if (carry && dd_sum_r[k][SKEW_DD_BITS-1:LOW_BITS] == HIGH_MAX) begin
        dd_sum_nxt[k] = SKEW_DD_MAX;
      end else if (borrow && dd_sum_r[k][SKEW_DD_BITS-1:LOW_BITS] == HIGH_MIN) begin
        dd_sum_nxt[k] = SKEW_DD_MIN;
      end else begin
        dd_sum_nxt[k] = dd_sum_r[k] + skew_dd_t'(term_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      dd_sum_r <= '0;
    end else if (i_close) begin
      for (int k = 0; k < INTERLEAVES; k++) begin
        dd_sum_r[k] <= term_word_r ? skew_dd_t'(term_r[k]) : '0;
      end
    end else if (term_word_r) begin
      dd_sum_r <= dd_sum_nxt;
    end
  end

  assign o_dd = dd_sum_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_x_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_dd));

  a_restart_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && i_close && !term_word_r |=> o_dd == '0);
`endif

endmodule
