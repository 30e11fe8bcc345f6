// =============================================================================
// gbk_adapt_sums.sv : adaptation error signs and block sums
// =============================================================================

module gbk_adapt_sums
  import gbk_pkg::*;
  import gbk_adapt_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int BLOCKS = SYMBOLS / BLOCK,
    localparam int WINDOW = SYMBOLS + EDGE_SAMPLES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // Captured word
    input sign_t   [ WINDOW-1:0] i_window,
    input sample_t [SYMBOLS-1:0] i_y,
    input dec_t    [SYMBOLS-1:0] i_dec,
    input cursor_t               i_cursor,
    input coef_t   [ LEVELS-1:0] i_level,
    input post_t                 i_dfe_post,
    input post_t                 i_mlse_post,
    input logic                  i_mlse_en,

    // Block sequence
    input logic                                 i_clear,
    input logic                                 i_block_valid,
    input logic [BLOCKS-1:0][SELECT_COPIES-1:0] i_select,
    // Abandon of the capture in flight, read by an assertion alone
    input logic                                 i_abandon,

    output sums_t o_sums
);

  // ---------------------------------------------------------------------------
  // Block select
  // ---------------------------------------------------------------------------
  // Symbol 16j-1 comes along as the previous decision of the block's first
  // symbol. Symbol 0 of the word is never used. The select is one-hot, or
  // zero outside the block cycles, so the mux is an AND-OR. Symbol i and
  // slice position p read the copy of their own quarter of the block.
  sample_t [BLOCK-1:0] block_y;
  dec_t    [BLOCK-1:0] block_dec;
  dec_t    [BLOCK-1:0] block_prev;
  logic    [BLOCK-1:0] block_used;
  sign_t   [SLICE-1:0] block_slice;
  sign_t   [SLICE-1:0] shifted;
  logic                hit;

  always_comb begin
    block_y     = '0;
    block_dec   = '0;
    block_prev  = '0;
    block_used  = '1;
    block_slice = '0;
    shifted     = '0;
    hit         = 1'b0;
    for (int j = 0; j < BLOCKS; j++) begin
      for (int i = 0; i < BLOCK; i++) begin
        hit = i_select[j][i/COPY_SYMBOLS];
        block_y[i] |= {SAMPLE_BITS{hit}} & i_y[BLOCK*j+i];
        block_dec[i] |= {DEC_BITS{hit}} & i_dec[BLOCK*j+i];
        if (i > 0) begin
          block_prev[i] |= {DEC_BITS{hit}} & i_dec[BLOCK*j+i-1];
        end else if (j > 0) begin
          block_prev[i] |= {DEC_BITS{hit}} & i_dec[BLOCK*j-1];
        end else if (hit) begin
          block_used[i] = 1'b0;
        end
      end
      for (int position = 0; position < SLICE; position++) begin
        shifted[position] = '0;
        for (int cursor = 0; cursor <= CURSOR_MAX; cursor++) begin
          if (i_cursor == cursor_t'(cursor)) begin
            shifted[position] = i_window[BLOCK*j+cursor+position];
          end
        end
        hit = i_select[j][position*SELECT_COPIES/SLICE];
        block_slice[position] |= {$bits(sign_t) {hit}} & shifted[position];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error signs, stage A
  // ---------------------------------------------------------------------------
  sign_t  [BLOCK-1:0] error_sign_nxt;
  sign_t  [BLOCK-1:0] dfe_sign_nxt;
  sign_t  [BLOCK-1:0] mlse_sign_nxt;
  error_t             dfe_error;
  error_t             mlse_error;

  always_comb begin
    for (int i = 0; i < BLOCK; i++) begin
      dfe_error = error_t'(block_y[i]) - error_t'(i_level[block_dec[i]])
                - i_dfe_post[block_prev[i]];
      mlse_error = error_t'(block_y[i]) - error_t'(i_level[block_dec[i]])
                 - i_mlse_post[block_prev[i]];
      dfe_sign_nxt[i] = sign_of(dfe_error);
      mlse_sign_nxt[i] = sign_of(mlse_error);
      error_sign_nxt[i] = i_mlse_en ? mlse_sign_nxt[i] : dfe_sign_nxt[i];
    end
  end

  sign_t [BLOCK-1:0] error_sign_r;
  sign_t [BLOCK-1:0] dfe_sign_r;
  sign_t [BLOCK-1:0] mlse_sign_r;
  dec_t  [BLOCK-1:0] dec_r;
  dec_t  [BLOCK-1:0] prev_r;
  logic  [BLOCK-1:0] used_r;
  sign_t [SLICE-1:0] slice_r;
  logic              sum_valid_r;

  always_ff @(posedge i_clk) begin
    error_sign_r <= error_sign_nxt;
    dfe_sign_r   <= dfe_sign_nxt;
    mlse_sign_r  <= mlse_sign_nxt;
    dec_r        <= block_dec;
    prev_r       <= block_prev;
    used_r       <= block_used;
    slice_r      <= block_slice;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= i_block_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums, stage B
  // ---------------------------------------------------------------------------
  // A block sum is at most 16 in size, so it fits a 6-bit signed value
  localparam int BLOCK_SUM_BITS = $clog2(BLOCK) + 2;
  typedef logic signed [BLOCK_SUM_BITS-1:0] block_sum_t;

  function automatic sign_t sign_product(sign_t a, sign_t b);
    return a * b;
  endfunction

  // Count of set bits as a balanced tree, so that no chain runs through the
  // block's sixteen terms
  localparam int ONES_BITS = $clog2(BLOCK) + 1;
  typedef logic [BLOCK-1:0] mask_t;
  typedef logic [ONES_BITS-1:0] ones_t;

  function automatic ones_t ones(mask_t mask);
    ones_t level[BLOCK];
    for (int i = 0; i < BLOCK; i++) begin
      level[i] = ones_t'(mask[i]);
    end
    for (int width = BLOCK; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // Every term is -1, 0 or +1, so a block sum is the count of its positive
  // terms less the count of its negative ones
  function automatic block_sum_t signed_count(mask_t up, mask_t down);
    return block_sum_t'(ones(up)) - block_sum_t'(ones(down));
  endfunction

  mask_t      [COEFS-1:0] positive;
  mask_t      [COEFS-1:0] negative;
  mask_t                  changed;
  block_sum_t [COEFS-1:0] block_sum;
  block_sum_t             block_transitions;
  sign_t                  post_sign;
  sign_t                  term;

  always_comb begin
    positive  = '0;
    negative  = '0;
    changed   = '0;
    post_sign = '0;
    term      = '0;
    for (int i = 0; i < BLOCK; i++) begin
      if (used_r[i]) begin
        post_sign = prev_r[i][DEC_BITS-1] ? 2'sd1 : -2'sd1;
        for (int k = 0; k < FFE_TAPS; k++) begin
          term = sign_product(error_sign_r[i], slice_r[i+FFE_TAPS-1-k]);
          positive[FFE_FIRST+k][i] = term < 0;
          negative[FFE_FIRST+k][i] = term > 0;
        end
        term = sign_product(dfe_sign_r[i], post_sign);
        positive[DFE_INDEX][i] = term > 0;
        negative[DFE_INDEX][i] = term < 0;
        term = sign_product(mlse_sign_r[i], post_sign);
        positive[ALPHA_INDEX][i] = term > 0;
        negative[ALPHA_INDEX][i] = term < 0;
        positive[LEVEL_FIRST+int'(dec_r[i])][i] = error_sign_r[i] > 0;
        negative[LEVEL_FIRST+int'(dec_r[i])][i] = error_sign_r[i] < 0;
        changed[i] = dec_r[i] != prev_r[i];
      end
    end
    for (int c = 0; c < COEFS; c++) begin
      block_sum[c] = signed_count(positive[c], negative[c]);
    end
    block_transitions = block_sum_t'(ones(changed));
  end

  // Every sum stays within SYMBOLS - 1, so the accumulators never overflow
  sums_t sums_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      sums_r <= '0;
    end else if (sum_valid_r) begin
      for (int c = 0; c < COEFS; c++) begin
        sums_r.coef[c] <= sums_r.coef[c] + sum_t'(block_sum[c]);
      end
      sums_r.transitions <= sums_r.transitions + count_t'(block_transitions);
    end
  end

  assign o_sums = sums_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS % BLOCK == 0 && SYMBOLS - 1 <= 2 ** (SUM_BITS - 1) - 1)
    else $fatal(1, "SYMBOLS must be a multiple of 16 that the sums can hold");
  end

  // A capture abandoned while one of its blocks is in stage A can be followed
  // by a capture in the next cycle, whose clear then drops that block. Any
  // other block must reach the sums.
  logic block_abandoned_r;

  always_ff @(posedge i_clk) begin
    block_abandoned_r <= i_block_valid && i_abandon;
  end

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear && sum_valid_r |-> block_abandoned_r);

  // One block at most, with every copy of its select alike
  logic [BLOCKS-1:0] selected;
  logic [BLOCKS-1:0] copies_alike;

  always_comb begin
    for (int j = 0; j < BLOCKS; j++) begin
      selected[j]     = |i_select[j];
      copies_alike[j] = i_select[j] == '0 || i_select[j] == '1;
    end
  end

  a_select_one_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(selected));

  a_select_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &copies_alike);

  a_select_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_block_valid == |selected);
`endif

endmodule
