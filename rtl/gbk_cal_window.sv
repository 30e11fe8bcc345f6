// =============================================================================
// gbk_cal_window.sv : calibration window, transition floors and update slots
// =============================================================================

module gbk_cal_window
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2,
    localparam int INDEX_BITS  = $clog2(INTERLEAVES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_active,
    input cal_cfg_t i_cfg,
    input gear_t    i_gear,

    input logic                  i_valid,
    input sample_t [SYMBOLS-1:0] i_sample,

    output logic      o_restart,
    output logic      o_win_word,
    output logic      o_win_close,
    output logic      o_win_keep,
    output win_log2_t o_win_log2,
    output logic      o_discarded,

    // Update pass: read slot of interleave o_read_index
    output logic                  o_read,
    output logic [INDEX_BITS-1:0] o_read_index
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_WAIT,
    STATE_OPEN,
    STATE_PASS
  } state_e;

  // Cycles after the window's last word: the pass reads interleave k in
  // cycle 5+k, writes it in cycle 7+k, and the next window restarts in
  // cycle INTERLEAVES+8. The restart waits a cycle after the last write
  // because the trim ports are registered, so the last interleave's code
  // reaches its port in that cycle.
  localparam int READ_FIRST = 5;
  localparam int READ_LAST = READ_FIRST + INTERLEAVES - 1;
  localparam int RESTART_AT = INTERLEAVES + 8;
  localparam int AFTER_BITS = $clog2(RESTART_AT + 1);
  localparam int WAIT_BITS = $clog2(WAIT_CYCLES);
  localparam int POP_BITS = $clog2(SYMBOLS);
  localparam int TRANS_BITS = WIN_LOG2_LIMIT + POP_BITS;
  localparam int PAIRS = SYMBOLS - 1;
  localparam int FLOOR_PRODUCT_BITS = FLOOR_BITS + POP_BITS + WIN_LOG2_LIMIT;

  typedef logic [AFTER_BITS-1:0] after_t;
  typedef logic [TRANS_BITS-1:0] trans_t;
  typedef logic [FLOOR_PRODUCT_BITS-1:0] floor_product_t;

  state_e                    state_r;
  state_e                    state_nxt;
  logic      [WAIT_BITS-1:0] wait_r;
  logic      [WAIT_BITS-1:0] wait_nxt;
  after_t                    after_r;
  after_t                    after_nxt;
  logic                      restart;
  logic                      counted;
  logic                      last_word;

  // ---------------------------------------------------------------------------
  // Window settings, taken at the restart
  // ---------------------------------------------------------------------------
  win_log2_t                 length_r;
  win_log2_t                 sub_length_r;
  trans_t                    win_floor_r;
  trans_t                    sub_floor_r;
  win_log2_t                 length_nxt;
  win_log2_t                 sub_length_nxt;

  always_comb begin
    length_nxt = i_cfg.win_log2 - win_log2_t'(GEAR_LAST) + win_log2_t'(i_gear);
    if (i_cfg.win_log2 < win_log2_t'(WIN_LOG2_FLOOR + GEAR_LAST) - win_log2_t'(i_gear)) begin
      length_nxt = win_log2_t'(WIN_LOG2_FLOOR);
    end
    sub_length_nxt = i_cfg.sub_log2 < length_nxt ? i_cfg.sub_log2 : length_nxt;
  end

  // Density in 2^-16 of the word's pairs, scaled to 2^length words
  function automatic trans_t density_floor(logic [FLOOR_BITS-1:0] density, win_log2_t length);
    floor_product_t product;
    product = (floor_product_t'(density) * floor_product_t'(PAIRS)) << length;
    return trans_t'(product >> FLOOR_BITS);
  endfunction

  // The floors are scaled in the cycle after the restart, from the captured
  // densities, to keep the product off the restart decision. They are first
  // compared at the end of the first sub-window, long after.
  logic [FLOOR_BITS-1:0] win_density_r;
  logic [FLOOR_BITS-1:0] sub_density_r;
  logic                  scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      length_r      <= win_log2_t'(WIN_LOG2_FLOOR);
      sub_length_r  <= win_log2_t'(WIN_LOG2_FLOOR);
      win_density_r <= '0;
      sub_density_r <= '0;
    end else if (restart) begin
      length_r      <= length_nxt;
      sub_length_r  <= sub_length_nxt;
      win_density_r <= i_cfg.win_floor;
      sub_density_r <= i_cfg.sub_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r     <= 1'b0;
      win_floor_r <= '0;
      sub_floor_r <= '0;
    end else begin
      scale_r <= restart;
      if (scale_r) begin
        win_floor_r <= density_floor(win_density_r, length_r);
        sub_floor_r <= density_floor(sub_density_r, sub_length_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sequence
  // ---------------------------------------------------------------------------
  word_count_t word_count_r;
  word_count_t length_mask;
  word_count_t sub_mask;

  assign length_mask = (word_count_t'(1) << length_r) - word_count_t'(1);
  assign sub_mask = (word_count_t'(1) << sub_length_r) - word_count_t'(1);

  assign counted = i_active && state_r == STATE_OPEN && i_valid;
  assign last_word = counted && word_count_r == length_mask;
  assign restart     = i_active
                    && (state_r == STATE_IDLE
                        || (state_r == STATE_PASS && after_r == after_t'(RESTART_AT)));

  always_comb begin
    state_nxt = state_r;
    wait_nxt  = wait_r;
    after_nxt = after_r;
    if (!i_active) begin
      state_nxt = STATE_IDLE;
    end else if (restart) begin
      state_nxt = STATE_WAIT;
      wait_nxt  = WAIT_BITS'(WAIT_CYCLES - 1);
    end else begin
      case (state_r)
        STATE_WAIT: begin
          wait_nxt = wait_r - WAIT_BITS'(1);
          if (wait_r == WAIT_BITS'(1)) begin
            state_nxt = STATE_OPEN;
          end
        end
        STATE_OPEN: begin
          if (last_word) begin
            state_nxt = STATE_PASS;
            after_nxt = after_t'(1);
          end
        end
        STATE_PASS: begin
          after_nxt = after_r + after_t'(1);
        end
        default: begin
          state_nxt = STATE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      wait_r  <= '0;
      after_r <= '0;
    end else begin
      state_r <= state_nxt;
      wait_r  <= wait_nxt;
      after_r <= after_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      word_count_r <= '0;
    end else if (counted) begin
      word_count_r <= word_count_r + word_count_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Transitions of the counted word
  // ---------------------------------------------------------------------------
  localparam int SLICE_LSB = SAMPLE_BITS - 2;

  logic [POP_BITS-1:0] pop_nxt;

  always_comb begin
    pop_nxt = '0;
    for (int n = 1; n < SYMBOLS; n++) begin
      pop_nxt += POP_BITS'(i_sample[n][SAMPLE_BITS-1:SLICE_LSB]
                          != i_sample[n-1][SAMPLE_BITS-1:SLICE_LSB]);
    end
  end

  logic [POP_BITS-1:0] pop_r;
  logic                counted_r;
  logic                last_r;
  logic                sub_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      counted_r  <= 1'b0;
      last_r     <= 1'b0;
      sub_last_r <= 1'b0;
    end else begin
      counted_r  <= counted;
      last_r     <= last_word;
      sub_last_r <= counted && (word_count_r & sub_mask) == sub_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    pop_r <= pop_nxt;
  end

  // ---------------------------------------------------------------------------
  // Window and sub-window counts
  // ---------------------------------------------------------------------------
  trans_t win_trans_r;
  trans_t sub_trans_r;
  logic   sub_fail_r;
  trans_t win_total;
  trans_t sub_total;
  logic   sub_low;

  // Exact: 2^15 words of at most S-1 transitions fit the counters
  assign win_total = win_trans_r + trans_t'(pop_r);
  assign sub_total = sub_trans_r + trans_t'(pop_r);
  assign sub_low   = sub_total < sub_floor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      win_trans_r <= '0;
      sub_trans_r <= '0;
      sub_fail_r  <= 1'b0;
    end else if (counted_r) begin
      win_trans_r <= win_total;
      sub_trans_r <= sub_last_r ? '0 : sub_total;
      sub_fail_r  <= sub_fail_r || (sub_last_r && sub_low);
    end
  end

  // ---------------------------------------------------------------------------
  // Close and keep
  // ---------------------------------------------------------------------------
  logic close_r;
  logic keep_r;
  logic discarded_r;
  logic kept_r;
  logic keep_nxt;

  assign keep_nxt = win_total >= win_floor_r && !sub_fail_r && !sub_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      close_r     <= 1'b0;
      keep_r      <= 1'b0;
      discarded_r <= 1'b0;
      kept_r      <= 1'b0;
    end else begin
      close_r <= last_r;
      keep_r  <= last_r && keep_nxt;
      if (last_r) begin
        discarded_r <= !keep_nxt;
        kept_r      <= keep_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update pass slots
  // ---------------------------------------------------------------------------
  assign o_read = i_active && kept_r && state_r == STATE_PASS
               && after_r >= after_t'(READ_FIRST) && after_r <= after_t'(READ_LAST);
  assign o_read_index = INDEX_BITS'(after_r - after_t'(READ_FIRST));

  assign o_restart = restart;
  assign o_win_word = counted;
  assign o_win_close = close_r && i_active;
  assign o_win_keep = keep_r && i_active;
  assign o_win_log2 = length_r;
  assign o_discarded = discarded_r && i_active;

  logic unused;
  assign unused = ^{
    i_cfg.ofs_en, i_cfg.gain_en, i_cfg.skew_en, i_cfg.gear_en, i_cfg.ofs_shift,
    i_cfg.gain_shift, i_cfg.skew_shift, i_cfg.fast_shift, i_cfg.fast_windows, i_cfg.ofs_bound,
    i_cfg.gain_bound, i_cfg.skew_bound
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 8 && SYMBOLS % 8 == 0)
    else $fatal(1, "gbk_cal_window needs SYMBOLS a multiple of 8");
  end

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    length_r >= win_log2_t'(WIN_LOG2_FLOOR) && sub_length_r <= length_r);

  a_keep_with_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_keep |-> o_win_close);

  a_close_two_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_close |-> $past(last_word, 2));

  a_word_only_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_word |-> state_r == STATE_OPEN && word_count_r <= length_mask);

  a_no_x_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_win_word, o_win_close, o_win_keep, o_read, o_discarded}
  ));
`endif

endmodule
