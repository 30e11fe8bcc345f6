// =============================================================================
// gbk_mon_prbs.sv : PRBS31 checker with bit and symbol error counters
// =============================================================================

module gbk_mon_prbs
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input logic i_prbs_en,
    input logic i_snapshot,
    input logic i_clear,

    input logic                        i_sym_valid,
    input logic [SYMBOLS*DEC_BITS-1:0] i_sym_data,

    output logic                    o_sync,
    output logic [COUNTER_BITS-1:0] o_bits,
    output logic [COUNTER_BITS-1:0] o_bit_errors,
    output logic [COUNTER_BITS-1:0] o_symbol_errors,
    output logic                    o_error_event,
    output logic                    o_saturated_event
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int PRBS_ORDER = 31;
  localparam int PRBS_TAP = 28;
  localparam int WORD_BITS = SYMBOLS * DEC_BITS;
  localparam int BIT_GROUP = 32;
  localparam int BIT_GROUPS = WORD_BITS / BIT_GROUP;
  localparam int SYM_GROUP = 16;
  localparam int SYM_GROUPS = SYMBOLS / SYM_GROUP;
  localparam int BIT_GROUP_COUNT_BITS = $clog2(BIT_GROUP + 1);
  localparam int SYM_GROUP_COUNT_BITS = $clog2(SYM_GROUP + 1);
  localparam int BIT_COUNT_BITS = $clog2(WORD_BITS + 1);
  localparam int SYM_COUNT_BITS = $clog2(SYMBOLS + 1);
  localparam logic [COUNTER_BITS-1:0] COUNTER_MAX = '1;

  // Loss of synchronization: LOSS_WORDS checked words in a row, each with at
  // least LOSS_SYMBOLS symbol errors
  localparam int LOSS_SYMBOLS = SYMBOLS / 4;
  localparam int LOSS_WORDS = 4;
  localparam int RUN_BITS = $clog2(LOSS_WORDS);

  typedef logic [PRBS_ORDER-1:0] prbs_state_t;
  typedef logic [WORD_BITS-1:0] word_bits_t;
  typedef logic [COUNTER_BITS-1:0] counter_t;

  // ---------------------------------------------------------------------------
  // Received bit stream, earliest bit at index 0
  // ---------------------------------------------------------------------------
  word_bits_t received;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      received[2*n]   = i_sym_data[2*n+1];
      received[2*n+1] = i_sym_data[2*n];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence extension and self-check
  // ---------------------------------------------------------------------------
  // State bit i holds sequence bit -31+i, so bit 30 is the most recent.
  function automatic word_bits_t extend(prbs_state_t state);
    logic [PRBS_ORDER+WORD_BITS-1:0] stream;
    stream[PRBS_ORDER-1:0] = state;
    for (int k = 0; k < WORD_BITS; k++) begin
      stream[PRBS_ORDER+k] = stream[k] ^ stream[k+PRBS_ORDER-PRBS_TAP];
    end
    return stream[PRBS_ORDER+:WORD_BITS];
  endfunction

  word_bits_t  previous_r;
  logic        previous_valid_r;
  prbs_state_t state_r;
  logic        sync_r;

  word_bits_t  expected;
  logic        consistent;
  logic        checked;
  prbs_state_t received_tail;
  prbs_state_t expected_tail;

  always_comb begin
    logic [2*WORD_BITS-1:0] pair;
    pair       = {received, previous_r};
    consistent = 1'b1;
    for (int k = 0; k < WORD_BITS; k++) begin
      if (received[k] != (pair[WORD_BITS+k-PRBS_ORDER] ^ pair[WORD_BITS+k-PRBS_TAP])) begin
        consistent = 1'b0;
      end
    end
  end

  assign expected      = extend(state_r);
  assign received_tail = received[WORD_BITS-PRBS_ORDER+:PRBS_ORDER];
  assign expected_tail = expected[WORD_BITS-PRBS_ORDER+:PRBS_ORDER];
  assign checked       = i_sym_valid && i_prbs_en && sync_r;

  // ---------------------------------------------------------------------------
  // Checker state
  // ---------------------------------------------------------------------------
  logic        sync_nxt;
  prbs_state_t state_nxt;

  logic        acquire;
  logic        loss;

  assign acquire = i_sym_valid && previous_valid_r && consistent && received_tail != '0;

  always_comb begin
    sync_nxt = i_prbs_en && (sync_r ? !loss : acquire);
    if (sync_r) begin
      state_nxt = expected_tail;
    end else if (i_sym_valid) begin
      state_nxt = received_tail;
    end else begin
      state_nxt = state_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: error bits
  // ---------------------------------------------------------------------------
  word_bits_t               error_bits_r;
  logic       [SYMBOLS-1:0] error_symbols_r;
  logic                     checked1_r;
  logic                     judged1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      previous_r       <= '0;
      previous_valid_r <= 1'b0;
      state_r          <= '0;
      sync_r           <= 1'b0;
      error_bits_r     <= '0;
      error_symbols_r  <= '0;
      checked1_r       <= 1'b0;
      judged1_r        <= 1'b0;
    end else begin
      previous_r       <= received;
      previous_valid_r <= i_sym_valid;
      state_r          <= state_nxt;
      sync_r           <= sync_nxt;
      checked1_r       <= checked;
      judged1_r        <= checked && sync_nxt;
      for (int n = 0; n < SYMBOLS; n++) begin
        error_bits_r[2*n]   <= checked && (received[2*n] != expected[2*n]);
        error_bits_r[2*n+1] <= checked && (received[2*n+1] != expected[2*n+1]);
        error_symbols_r[n]  <= checked && (received[2*n+:2] != expected[2*n+:2]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: group counts
  // ---------------------------------------------------------------------------
  logic [BIT_GROUPS-1:0][BIT_GROUP_COUNT_BITS-1:0] bit_group_nxt;
  logic [SYM_GROUPS-1:0][SYM_GROUP_COUNT_BITS-1:0] sym_group_nxt;
  logic [BIT_GROUPS-1:0][BIT_GROUP_COUNT_BITS-1:0] bit_group_r;
  logic [SYM_GROUPS-1:0][SYM_GROUP_COUNT_BITS-1:0] sym_group_r;
  logic                                            checked2_r;
  logic                                            judged2_r;

  for (genvar g = 0; g < BIT_GROUPS; g++) begin : g_bit_group
    logic [           BIT_GROUP-1:0][BIT_GROUP_COUNT_BITS-1:0] row;
    logic [BIT_GROUP_COUNT_BITS-1:0]                           sum;
    logic [BIT_GROUP_COUNT_BITS-1:0]                           carry;

    for (genvar k = 0; k < BIT_GROUP; k++) begin : g_row
      assign row[k] = BIT_GROUP_COUNT_BITS'(error_bits_r[g*BIT_GROUP+k]);
    end

    gbk_csa_tree #(
        .ROWS (BIT_GROUP),
        .WIDTH(BIT_GROUP_COUNT_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (sum),
        .o_carry(carry)
    );

    assign bit_group_nxt[g] = sum + carry;
  end

  for (genvar g = 0; g < SYM_GROUPS; g++) begin : g_sym_group
    logic [           SYM_GROUP-1:0][SYM_GROUP_COUNT_BITS-1:0] row;
    logic [SYM_GROUP_COUNT_BITS-1:0]                           sum;
    logic [SYM_GROUP_COUNT_BITS-1:0]                           carry;

    for (genvar k = 0; k < SYM_GROUP; k++) begin : g_row
      assign row[k] = SYM_GROUP_COUNT_BITS'(error_symbols_r[g*SYM_GROUP+k]);
    end

    gbk_csa_tree #(
        .ROWS (SYM_GROUP),
        .WIDTH(SYM_GROUP_COUNT_BITS)
    ) u_tree (
        .i_row  (row),
        .o_sum  (sum),
        .o_carry(carry)
    );

    assign sym_group_nxt[g] = sum + carry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      bit_group_r <= '0;
      sym_group_r <= '0;
      checked2_r  <= 1'b0;
      judged2_r   <= 1'b0;
    end else begin
      bit_group_r <= bit_group_nxt;
      sym_group_r <= sym_group_nxt;
      checked2_r  <= checked1_r;
      judged2_r   <= judged1_r && sync_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: word counts
  // ---------------------------------------------------------------------------
  logic [BIT_COUNT_BITS-1:0] bit_errors_nxt;
  logic [SYM_COUNT_BITS-1:0] symbol_errors_nxt;
  logic [BIT_COUNT_BITS-1:0] bit_errors_r;
  logic [SYM_COUNT_BITS-1:0] symbol_errors_r;
  logic                      checked3_r;
  logic                      judged3_r;

  // The addends are widened by assignment, because at some widths the group
  // and word counts have the same width and a cast would be an empty one.
  logic [BIT_COUNT_BITS-1:0] bit_addend;
  logic [SYM_COUNT_BITS-1:0] sym_addend;

  always_comb begin
    bit_errors_nxt    = '0;
    symbol_errors_nxt = '0;
    bit_addend        = '0;
    sym_addend        = '0;
    for (int g = 0; g < BIT_GROUPS; g++) begin
      bit_addend[BIT_GROUP_COUNT_BITS-1:0] = bit_group_r[g];
      bit_errors_nxt += bit_addend;
    end
    for (int g = 0; g < SYM_GROUPS; g++) begin
      sym_addend[SYM_GROUP_COUNT_BITS-1:0] = sym_group_r[g];
      symbol_errors_nxt += sym_addend;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      bit_errors_r    <= '0;
      symbol_errors_r <= '0;
      checked3_r      <= 1'b0;
      judged3_r       <= 1'b0;
    end else begin
      bit_errors_r    <= bit_errors_nxt;
      symbol_errors_r <= symbol_errors_nxt;
      checked3_r      <= checked2_r;
      judged3_r       <= judged2_r && sync_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: loss of synchronization
  // ---------------------------------------------------------------------------
  // Words checked before the flag last cleared still reach the counters, but
  // their judged bits are dropped on the way so they never start a new run.
  logic [RUN_BITS-1:0] run_r;
  logic [RUN_BITS-1:0] run_nxt;
  logic                bad_word;

  assign bad_word = judged3_r && symbol_errors_r >= SYM_COUNT_BITS'(LOSS_SYMBOLS);
  assign loss     = bad_word && run_r == RUN_BITS'(LOSS_WORDS - 1);

  always_comb begin
    run_nxt = run_r;
    if (!sync_nxt) begin
      run_nxt = '0;
    end else if (bad_word) begin
      run_nxt = run_r + 1'b1;
    end else if (judged3_r) begin
      run_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      run_r <= '0;
    end else begin
      run_r <= run_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: saturating counters and snapshot
  // ---------------------------------------------------------------------------
  function automatic logic [COUNTER_BITS:0] add_saturating(counter_t base, counter_t increment);
    logic [COUNTER_BITS:0] sum;
    sum = {1'b0, base} + {1'b0, increment};
    if (sum[COUNTER_BITS]) begin
      return {1'b1, COUNTER_MAX};
    end
    return sum;
  endfunction

  counter_t                  bits_r;
  counter_t                  bit_errors_total_r;
  counter_t                  symbol_errors_total_r;
  counter_t                  bits_snap_r;
  counter_t                  bit_errors_snap_r;
  counter_t                  symbol_errors_snap_r;
  logic                      error_event_r;
  logic                      saturated_event_r;

  logic     [COUNTER_BITS:0] bits_sum;
  logic     [COUNTER_BITS:0] bit_errors_sum;
  logic     [COUNTER_BITS:0] symbol_errors_sum;

  always_comb begin
    counter_t bits_base;
    counter_t bit_errors_base;
    counter_t symbol_errors_base;
    bits_base          = i_clear ? '0 : bits_r;
    bit_errors_base    = i_clear ? '0 : bit_errors_total_r;
    symbol_errors_base = i_clear ? '0 : symbol_errors_total_r;
    bits_sum           = add_saturating(bits_base, checked3_r ? counter_t'(WORD_BITS) : '0);
    bit_errors_sum     = add_saturating(bit_errors_base, counter_t'(bit_errors_r));
    symbol_errors_sum  = add_saturating(symbol_errors_base, counter_t'(symbol_errors_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      bits_r                <= '0;
      bit_errors_total_r    <= '0;
      symbol_errors_total_r <= '0;
      bits_snap_r           <= '0;
      bit_errors_snap_r     <= '0;
      symbol_errors_snap_r  <= '0;
      error_event_r         <= 1'b0;
      saturated_event_r     <= 1'b0;
    end else begin
      bits_r                <= bits_sum[COUNTER_BITS-1:0];
      bit_errors_total_r    <= bit_errors_sum[COUNTER_BITS-1:0];
      symbol_errors_total_r <= symbol_errors_sum[COUNTER_BITS-1:0];
      if (i_snapshot) begin
        bits_snap_r          <= bits_r;
        bit_errors_snap_r    <= bit_errors_total_r;
        symbol_errors_snap_r <= symbol_errors_total_r;
      end
      error_event_r <= checked3_r && bit_errors_r != '0;
      saturated_event_r <= bits_sum[COUNTER_BITS] || bit_errors_sum[COUNTER_BITS]
                        || symbol_errors_sum[COUNTER_BITS];
    end
  end

  assign o_sync            = sync_r;
  assign o_bits            = bits_snap_r;
  assign o_bit_errors      = bit_errors_snap_r;
  assign o_symbol_errors   = symbol_errors_snap_r;
  assign o_error_event     = error_event_r;
  assign o_saturated_event = saturated_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WORD_BITS >= PRBS_ORDER)
    else $fatal(1, "the word must hold at least one PRBS state");
    assert (SYMBOLS % SYM_GROUP == 0)
    else $fatal(1, "the monitor needs SYMBOLS to be a multiple of 16");
  end

  a_errors_only_when_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      !checked3_r |-> bit_errors_r == '0 && symbol_errors_r == '0);

  a_judged_only_when_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) judged3_r |-> checked3_r);

  a_loss_only_when_synchronized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) loss |-> sync_r);

  a_symbol_errors_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      BIT_COUNT_BITS'(symbol_errors_r) <= bit_errors_r
      && bit_errors_r <= BIT_COUNT_BITS'(2 * symbol_errors_r));
`endif

endmodule
