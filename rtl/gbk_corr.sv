// =============================================================================
// gbk_corr.sv : per-interleave fine offset and gain correction
// =============================================================================

module gbk_corr
  import gbk_pkg::*;
  import gbk_booth_pkg::*;
#(
    parameter  int SYMBOLS     = 128,
    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_soft_rst,
    input  logic                          i_valid,
    input  sample_t     [    SYMBOLS-1:0] i_sample,
    input  res_offset_t [INTERLEAVES-1:0] i_res_offset,
    input  res_gain_t   [INTERLEAVES-1:0] i_res_gain,
    output logic                          o_valid,
    output sample_t     [    SYMBOLS-1:0] o_sample
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // p + 2^15 lies within +-9.2e6 for every sample and residue.
  localparam int PRODUCT_BITS = 25;
  localparam int GAIN_SHIFT = RES_GAIN_FRAC;
  localparam int SAMPLE_SHIFT = RES_OFFSET_FRAC;
  localparam int OUT_SHIFT = RES_GAIN_FRAC + RES_OFFSET_FRAC;
  localparam int ROUND = 1 << (OUT_SHIFT - 1);
  localparam int ROWS = BOOTH_DIGITS + 2;

  typedef logic signed [PRODUCT_BITS-1:0] product_t;

  logic flush;

  assign flush = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Residue registers
  // ---------------------------------------------------------------------------
  // p + 2^15 = (x << 16) + 16 * x * rg + ro * (4096 + rg) + 2^15, and every
  // term but x * rg depends on the residues alone. Those terms, with the Booth
  // corrections of both products by rg, form a constant row per interleave.
  // It is registered as a carry-save pair, so that the residue cycle holds no
  // carry-propagate adder.
  localparam int CONSTANT_ROWS = BOOTH_DIGITS + 4;
  localparam int CONSTANT_BIAS = ROUND - (BOOTH_BIAS << SAMPLE_SHIFT) - BOOTH_BIAS;

  booth_code_t [INTERLEAVES-1:0] gain_code_nxt;
  booth_code_t [INTERLEAVES-1:0] gain_code_r;
  product_t    [INTERLEAVES-1:0] constant_sum_nxt;
  product_t    [INTERLEAVES-1:0] constant_carry_nxt;
  product_t    [INTERLEAVES-1:0] constant_sum_r;
  product_t    [INTERLEAVES-1:0] constant_carry_r;

  for (genvar k = 0; k < INTERLEAVES; k++) begin : g_interleave
    logic       [CONSTANT_ROWS-1:0][PRODUCT_BITS-1:0] row;
    booth_neg_t                                       neg;

    always_comb begin
      gain_code_nxt[k] = booth_encode(i_res_gain[k]);
      neg              = booth_neg_bits(gain_code_nxt[k]);
      for (int i = 0; i < BOOTH_DIGITS; i++) begin
        row[i] = PRODUCT_BITS'(booth_row(gain_code_nxt[k][i], i_res_offset[k])) << (2 * i);
      end
      row[BOOTH_DIGITS]   = product_t'(i_res_offset[k]) <<< GAIN_SHIFT;
      row[BOOTH_DIGITS+1] = PRODUCT_BITS'(neg);
      row[BOOTH_DIGITS+2] = PRODUCT_BITS'(neg) << SAMPLE_SHIFT;
      row[BOOTH_DIGITS+3] = product_t'(CONSTANT_BIAS);
    end

    gbk_csa_tree #(
        .ROWS (CONSTANT_ROWS),
        .WIDTH(PRODUCT_BITS)
    ) u_constant_tree (
        .i_row  (row),
        .o_sum  (constant_sum_nxt[k]),
        .o_carry(constant_carry_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    gain_code_r      <= gain_code_nxt;
    constant_sum_r   <= constant_sum_nxt;
    constant_carry_r <= constant_carry_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products and carry-save reduction
  // ---------------------------------------------------------------------------
  // x << 16 and the first Booth row occupy disjoint bits and share one row.
  product_t [SYMBOLS-1:0] sum_nxt;
  product_t [SYMBOLS-1:0] carry_nxt;

  for (genvar n = 0; n < SYMBOLS; n++) begin : g_sample
    localparam int K = n % INTERLEAVES;

    logic [ROWS-1:0][PRODUCT_BITS-1:0] row;

    always_comb begin
      for (int i = 0; i < BOOTH_DIGITS; i++) begin
        row[i] = PRODUCT_BITS'(booth_row(gain_code_r[K][i], i_sample[n])) << (SAMPLE_SHIFT + 2 * i);
      end
      row[0] |= product_t'(i_sample[n]) <<< OUT_SHIFT;
      row[BOOTH_DIGITS]   = constant_sum_r[K];
      row[BOOTH_DIGITS+1] = constant_carry_r[K];
    end

    gbk_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(PRODUCT_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (sum_nxt[n]),
        .o_carry(carry_nxt[n])
    );
  end

  logic                   stage1_valid_r;
  product_t [SYMBOLS-1:0] sum_r;
  product_t [SYMBOLS-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r   <= sum_nxt;
    carry_r <= carry_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: final add, round and saturate
  // ---------------------------------------------------------------------------
  // The rounding constant is already in the constant row.
  // A word leaves with zero samples whenever its valid is low, so the FFE
  // can take the next word's head without gating it by that valid.
  logic                   keep;
  product_t [SYMBOLS-1:0] total;
  sample_t  [SYMBOLS-1:0] sample_nxt;

  assign keep = stage1_valid_r && !flush;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      total[n] = sum_r[n] + carry_r[n];
      sample_nxt[n] = keep ?
          saturate_sample(WIDE_BITS'(signed'(total[n][PRODUCT_BITS-1:OUT_SHIFT]))) : '0;
    end
  end

  logic                  valid_r;
  sample_t [SYMBOLS-1:0] sample_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_r <= sample_nxt;
  end

  assign o_valid  = valid_r;
  assign o_sample = sample_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS % 2 == 0 && SYMBOLS >= 2)
    else $fatal(1, "gbk_corr needs an even SYMBOLS");
  end

  // Reference valid pipeline and previous residues
  logic      [            1:0] valid_model_r;
  res_gain_t [INTERLEAVES-1:0] gain_prev_r;
  logic      [INTERLEAVES-1:0] code_match;
  logic      [    SYMBOLS-1:0] saturate_match;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      valid_model_r <= '0;
    end else begin
      valid_model_r <= {valid_model_r[0], i_valid};
    end
    gain_prev_r <= i_res_gain;
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      code_match[k] = booth_value(gain_code_r[k]) == int'(gain_prev_r[k]);
    end
  end

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      saturate_match[n] = (sample_nxt[n] == SAMPLE_MAX) == (total[n] >= (product_t'(SAMPLE_MAX) <<< OUT_SHIFT))
                       && (sample_nxt[n] == SAMPLE_MIN) == (total[n] < ((product_t'(SAMPLE_MIN) + 1) <<< OUT_SHIFT));
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_model_r[1]);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sample));

  a_bubble_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_sample == '0);

  a_gain_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &code_match);

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep |-> &saturate_match);
`endif

endmodule
