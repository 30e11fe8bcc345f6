// =============================================================================
// gbk_mon_stats.sv : error histograms, MSE window and loss of lock
// =============================================================================

module gbk_mon_stats
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input logic          i_en,
    input logic          i_clear,
    input shift_t        i_mse_log2,
    input shift_t        i_hist_shift,
    input logic   [31:0] i_lol_limit,

    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    input logic i_cdr_locked,

    output logic [            31:0]                o_mse,
    output logic                                   o_loss_of_lock,
    output logic [HIST_ENTRIES-1:0][HIST_BITS-1:0] o_hist,
    output logic                                   o_lol_event,
    output logic                                   o_saturated_event
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int ERROR_BITS = 11;
  localparam int ERROR_CLAMP = 127;
  localparam int SQUARE_BITS = 14;
  localparam int BIN_BITS = $clog2(MON_HIST_BINS);
  localparam int CODE_BITS = DEC_BITS + BIN_BITS;
  localparam int GROUP = 16;
  localparam int SYMBOL_GROUPS = SYMBOLS / GROUP;
  localparam int GROUP_COUNT_BITS = $clog2(GROUP + 1);
  localparam int GROUP_SUM_BITS = SQUARE_BITS + $clog2(GROUP);
  localparam int COUNT_BITS = $clog2(SYMBOLS + 1);
  localparam int WORD_SUM_BITS = SQUARE_BITS + $clog2(SYMBOLS);
  localparam int MSE_BITS = 32;
  localparam int WINDOW_COUNT_BITS = 17;

  typedef logic signed [ERROR_BITS-1:0] error_t;
  typedef logic [SQUARE_BITS-1:0] square_t;
  typedef logic [CODE_BITS-1:0] code_t;
  typedef logic [MSE_BITS-1:0] mse_t;
  typedef logic [MSE_BITS+1:0] excess_t;

  // ---------------------------------------------------------------------------
  // Stage 1: error against the DFE target
  // ---------------------------------------------------------------------------
  dec_t                 carry_r;
  error_t [SYMBOLS-1:0] error_nxt;
  error_t [SYMBOLS-1:0] error_r;
  dec_t   [SYMBOLS-1:0] level_r;
  logic                 valid1_r;

  always_comb begin
    dec_t   previous;
    error_t tap_term;
    for (int n = 0; n < SYMBOLS; n++) begin
      previous = n == 0 ? carry_r : i_dec[n-1];
      case (previous)
        2'd0:    tap_term = -error_t'(3) * error_t'(i_dec_set.dfe_tap);
        2'd1:    tap_term = -error_t'(i_dec_set.dfe_tap);
        2'd2:    tap_term = error_t'(i_dec_set.dfe_tap);
        default: tap_term = error_t'(3) * error_t'(i_dec_set.dfe_tap);
      endcase
      error_nxt[n] = error_t'(i_dec_y[n]) - error_t'(i_dec_set.level[i_dec[n]]) - tap_term;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      carry_r  <= '0;
      error_r  <= '0;
      level_r  <= '0;
      valid1_r <= 1'b0;
    end else begin
      if (i_dec_valid) begin
        carry_r <= i_dec[SYMBOLS-1];
      end
      error_r  <= error_nxt;
      level_r  <= i_dec;
      valid1_r <= i_dec_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: squares and bins
  // ---------------------------------------------------------------------------
  square_t [SYMBOLS-1:0] square_nxt;
  code_t   [SYMBOLS-1:0] code_nxt;
  square_t [SYMBOLS-1:0] square_r;
  code_t   [SYMBOLS-1:0] code_r;
  logic                  valid2_r;

  always_comb begin
    error_t                magnitude;
    logic   [BIN_BITS-1:0] bin;
    error_t                shifted;
    for (int n = 0; n < SYMBOLS; n++) begin
      magnitude = error_r[n] < 0 ? -error_r[n] : error_r[n];
      if (magnitude > error_t'(ERROR_CLAMP)) magnitude = error_t'(ERROR_CLAMP);
      square_nxt[n] = SQUARE_BITS'(magnitude[6:0] * magnitude[6:0]);

      shifted = error_r[n] >>> i_hist_shift;
      if (shifted < -error_t'(MON_HIST_BINS / 2)) begin
        bin = '0;
      end else if (shifted >= error_t'(MON_HIST_BINS / 2)) begin
        bin = '1;
      end else begin
        bin = BIN_BITS'(shifted + error_t'(MON_HIST_BINS / 2));
      end
      code_nxt[n] = {level_r[n], bin};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      square_r <= '0;
      code_r   <= '0;
      valid2_r <= 1'b0;
    end else begin
      square_r <= square_nxt;
      code_r   <= code_nxt;
      valid2_r <= valid1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sums over groups of symbols
  // ---------------------------------------------------------------------------
  logic [SYMBOL_GROUPS-1:0][GROUP_SUM_BITS-1:0]                       group_sum_nxt;
  logic [SYMBOL_GROUPS-1:0][  HIST_ENTRIES-1:0][GROUP_COUNT_BITS-1:0] group_count_nxt;
  logic [SYMBOL_GROUPS-1:0][GROUP_SUM_BITS-1:0]                       group_sum_r;
  logic [SYMBOL_GROUPS-1:0][  HIST_ENTRIES-1:0][GROUP_COUNT_BITS-1:0] group_count_r;
  logic                                                               valid3_r;

  // Carry-save trees keep each group sum to a few adder delays
  for (genvar g = 0; g < SYMBOL_GROUPS; g++) begin : g_group
    logic [         GROUP-1:0][GROUP_SUM_BITS-1:0] square_row;
    logic [GROUP_SUM_BITS-1:0]                     square_sum;
    logic [GROUP_SUM_BITS-1:0]                     square_carry;

    for (genvar k = 0; k < GROUP; k++) begin : g_square_row
      assign square_row[k] = GROUP_SUM_BITS'(square_r[g*GROUP+k]);
    end

    gbk_csa_tree #(
        .ROWS (GROUP),
        .WIDTH(GROUP_SUM_BITS)
    ) u_square_tree (
        .i_row  (square_row),
        .o_sum  (square_sum),
        .o_carry(square_carry)
    );

    assign group_sum_nxt[g] = square_sum + square_carry;

    for (genvar entry = 0; entry < HIST_ENTRIES; entry++) begin : g_entry
      logic [           GROUP-1:0][GROUP_COUNT_BITS-1:0] hit_row;
      logic [GROUP_COUNT_BITS-1:0]                       hit_sum;
      logic [GROUP_COUNT_BITS-1:0]                       hit_carry;

      for (genvar k = 0; k < GROUP; k++) begin : g_hit_row
        assign hit_row[k] = GROUP_COUNT_BITS'(code_r[g*GROUP+k] == CODE_BITS'(entry));
      end

      gbk_csa_tree #(
          .ROWS (GROUP),
          .WIDTH(GROUP_COUNT_BITS)
      ) u_hit_tree (
          .i_row  (hit_row),
          .o_sum  (hit_sum),
          .o_carry(hit_carry)
      );

      assign group_count_nxt[g][entry] = hit_sum + hit_carry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      group_sum_r   <= '0;
      group_count_r <= '0;
      valid3_r      <= 1'b0;
    end else begin
      group_sum_r   <= group_sum_nxt;
      group_count_r <= group_count_nxt;
      valid3_r      <= valid2_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: word totals
  // ---------------------------------------------------------------------------
  logic [WORD_SUM_BITS-1:0]                 word_sum_nxt;
  logic [ HIST_ENTRIES-1:0][COUNT_BITS-1:0] word_count_nxt;
  logic [WORD_SUM_BITS-1:0]                 word_sum_r;
  logic [ HIST_ENTRIES-1:0][COUNT_BITS-1:0] word_count_r;
  logic                                     valid4_r;

  // The addends are widened by assignment, because at some widths the group
  // and word sums have the same width and a cast would be an empty one.
  logic [WORD_SUM_BITS-1:0]                 sum_addend;
  logic [   COUNT_BITS-1:0]                 count_addend;

  always_comb begin
    word_sum_nxt   = '0;
    word_count_nxt = '0;
    sum_addend     = '0;
    count_addend   = '0;
    for (int g = 0; g < SYMBOL_GROUPS; g++) begin
      sum_addend[GROUP_SUM_BITS-1:0] = group_sum_r[g];
      word_sum_nxt += sum_addend;
      for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
        count_addend[GROUP_COUNT_BITS-1:0] = group_count_r[g][entry];
        word_count_nxt[entry] += count_addend;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      word_sum_r   <= '0;
      word_count_r <= '0;
      valid4_r     <= 1'b0;
    end else begin
      word_sum_r   <= word_sum_nxt;
      word_count_r <= word_count_nxt;
      valid4_r     <= valid3_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: histograms
  // ---------------------------------------------------------------------------
  logic                                   take;
  logic [HIST_ENTRIES-1:0][HIST_BITS-1:0] hist_r;
  logic [HIST_ENTRIES-1:0][HIST_BITS-1:0] hist_nxt;
  logic                                   hist_saturated;

  assign take = valid4_r && i_en;

  // The clear selects after the add, off the carry into the saturation flag.
  // A cleared entry takes one word's count, which never reaches that bit.
  always_comb begin
    logic [HIST_BITS:0] sum;
    hist_saturated = 1'b0;
    for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
      sum = {1'b0, hist_r[entry]} + (take ? (HIST_BITS + 1)'(word_count_r[entry]) : '0);
      if (i_clear) begin
        hist_nxt[entry] = take ? HIST_BITS'(word_count_r[entry]) : '0;
      end else if (sum[HIST_BITS]) begin
        hist_nxt[entry] = '1;
        hist_saturated  = 1'b1;
      end else begin
        hist_nxt[entry] = sum[HIST_BITS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: MSE window
  // ---------------------------------------------------------------------------
  mse_t                            window_sum_r;
  logic    [WINDOW_COUNT_BITS-1:0] window_count_r;
  mse_t                            mse_r;

  logic    [           MSE_BITS:0] window_total;
  mse_t                            window_with_word;
  logic                            window_saturated;
  mse_t                            inverse_limit;
  excess_t                         window_excess;
  logic                            window_above;
  logic    [WINDOW_COUNT_BITS-1:0] window_count_plus;
  logic                            window_close;

  // The limit compare is taken on the unsaturated total, as one sum with the
  // complement of the limit, so the add and the compare share a carry chain.
  // The total is above the limit when that sum reaches 2^32. A saturated
  // total is all ones, which is above every limit but all ones.
  always_comb begin
    window_total      = {1'b0, window_sum_r} + (MSE_BITS + 1)'(word_sum_r);
    window_saturated  = take && window_total[MSE_BITS];
    window_with_word  = window_total[MSE_BITS] ? '1 : window_total[MSE_BITS-1:0];
    inverse_limit     = ~i_lol_limit;
    window_excess     = excess_t'(window_sum_r) + excess_t'(word_sum_r) + excess_t'(inverse_limit);
    window_above      = window_excess[MSE_BITS+1:MSE_BITS] != 2'b00 && i_lol_limit != '1;
    window_count_plus = window_count_r + 1'b1;
    window_close      = take && window_count_plus >= (WINDOW_COUNT_BITS'(1) << i_mse_log2);
  end

  // Only the carries of the limit sum are read
  logic unused_excess;
  assign unused_excess = ^window_excess[MSE_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Stage 5: loss of lock
  // ---------------------------------------------------------------------------
  logic mse_high_r;
  logic seen_lock_r;
  logic lol_r;
  logic mse_high_nxt;
  logic lol_nxt;

  always_comb begin
    mse_high_nxt = mse_high_r;
    if (window_close) begin
      mse_high_nxt = window_above;
    end
    lol_nxt = i_en && (mse_high_nxt || (seen_lock_r && !i_cdr_locked));
  end

  // ---------------------------------------------------------------------------
  // Stage 5: registers
  // ---------------------------------------------------------------------------
  logic lol_event_r;
  logic saturated_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      hist_r            <= '0;
      window_sum_r      <= '0;
      window_count_r    <= '0;
      mse_r             <= '0;
      mse_high_r        <= 1'b0;
      seen_lock_r       <= 1'b0;
      lol_r             <= 1'b0;
      lol_event_r       <= 1'b0;
      saturated_event_r <= 1'b0;
    end else begin
      hist_r <= hist_nxt;

      if (!i_en) begin
        window_sum_r   <= '0;
        window_count_r <= '0;
      end else if (window_close) begin
        window_sum_r   <= '0;
        window_count_r <= '0;
        mse_r          <= window_with_word;
      end else if (take) begin
        window_sum_r   <= window_with_word;
        window_count_r <= window_count_plus;
      end

      mse_high_r        <= i_en && mse_high_nxt;
      seen_lock_r       <= i_en && (seen_lock_r || i_cdr_locked);
      lol_r             <= lol_nxt;
      lol_event_r       <= lol_nxt && !lol_r;
      saturated_event_r <= hist_saturated || window_saturated;
    end
  end

  // Thresholds and the set identifier are the DFE's own
  logic unused;
  assign unused            = ^{i_dec_set.set_id, i_dec_set.spec_thresh};

  assign o_mse             = mse_r;
  assign o_loss_of_lock    = lol_r;
  assign o_hist            = hist_r;
  assign o_lol_event       = lol_event_r;
  assign o_saturated_event = saturated_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_window_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      window_count_r < (WINDOW_COUNT_BITS'(1) << (2 ** LOG2_BITS - 1)));

  function automatic int count_total(logic [HIST_ENTRIES-1:0][COUNT_BITS-1:0] counts);
    int total;
    total = 0;
    for (int entry = 0; entry < HIST_ENTRIES; entry++) begin
      total += int'(counts[entry]);
    end
    return total;
  endfunction

  a_word_counts_sum_to_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) valid4_r |-> count_total(
      word_count_r
  ) == SYMBOLS);
`endif

endmodule
