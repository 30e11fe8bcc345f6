// =============================================================================
// gbk_adapt.sv : sign-sign LMS adaptation on one word in N
// =============================================================================

module gbk_adapt
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_adapt_pkg::*;
#(
    parameter int SYMBOLS  = 128,
    parameter bit HAS_MLSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input adapt_cfg_t i_cfg,
    input logic       i_cdr_en,
    input logic       i_cdr_locked,

    // FFE input, corrected samples, cycle 3
    input logic                  i_sample_valid,
    input sample_t [SYMBOLS-1:0] i_sample,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    // Selected decisions and the word's output set, at symbol output's input
    input logic                   i_sel_valid,
    input dec_t     [SYMBOLS-1:0] i_sel_dec,
    input sym_set_t               i_sel_set,

    // Active set and commits
    input coef_set_t   i_active_set,
    input logic        i_commit,
    input group_mask_t i_commit_mask,

    // Write of the active set, driven from the write stage
    output logic        o_update,
    output group_mask_t o_update_mask,
    output coef_set_t   o_update_set,

    output adapt_status_t o_status,
    output logic          o_active
);

  // ---------------------------------------------------------------------------
  // Engine schedule, in cycles after the capture
  // ---------------------------------------------------------------------------
  localparam int BLOCKS = SYMBOLS / BLOCK;
  localparam int WINDOW = SYMBOLS + EDGE_SAMPLES;
  localparam int LATENCY = HAS_MLSE ? LATENCY_MLSE : LATENCY_BASE;

  localparam int NEXT_AGE = 1;
  localparam int Y_AGE = STAGE_SYMOUT - STAGE_CAPTURE;
  localparam int SEL_AGE = LATENCY - 1 - STAGE_CAPTURE;
  localparam int FIRST_BLOCK_AGE = SEL_AGE + 1;
  localparam int SETTINGS_AGE = FIRST_BLOCK_AGE + BLOCKS + 1;
  localparam int CANDIDATE_AGE = SETTINGS_AGE + 1;
  localparam int UPDATE_AGE = CANDIDATE_AGE + 1;
  localparam int AGE_BITS = $clog2(UPDATE_AGE + 1);

  localparam int COMMIT_HISTORY = STAGE_CAPTURE;

  typedef logic [AGE_BITS-1:0] age_t;
  typedef logic [SINCE_BITS-1:0] since_t;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic   live;
  logic   locked;
  logic   take;
  logic   busy_r;
  logic   done;
  age_t   age_r;
  since_t since_r;
  logic   spaced;
  logic   capture;
  logic   slot_r;
  logic   at_update;

  assign live      = i_cfg.en && !i_soft_rst;
  assign locked    = !i_cdr_en || i_cdr_locked;
  assign take      = live && locked;
  assign spaced    = since_r >= (since_t'(1) << i_cfg.n_log2);
  assign capture   = take && !busy_r && spaced && i_sample_valid;
  assign at_update = slot_r && take;
  assign done      = !take || age_r == age_t'(UPDATE_AGE);

  // Leaving EN, entering soft reset or losing the CDR lock abandons the word
  // in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      busy_r <= 1'b0;
    end else if (capture) begin
      busy_r <= 1'b1;
    end else if (busy_r && done) begin
      busy_r <= 1'b0;
    end
  end

  // The age has no reset. It is read only while busy_r is set, and an idle
  // engine loads it with a constant, so its start value never reaches an
  // output (formal proof adapt_m25).
  always_ff @(posedge i_clk) begin
    if (capture) begin
      age_r <= age_t'(1);
    end else if (busy_r && !done) begin
      age_r <= age_r + age_t'(1);
    end else begin
      age_r <= '0;
    end
  end

  // The capture reaches its update cycle next, unless it is abandoned there
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= busy_r && take && age_r == age_t'(UPDATE_AGE - 1);
    end
  end

  // Cycles since the last capture, saturating. A reset counts as long ago.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      since_r <= '1;
    end else if (capture) begin
      since_r <= since_t'(1);
    end else if (since_r != '1) begin
      since_r <= since_r + since_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Set of the word at the capture stage
  // ---------------------------------------------------------------------------
  // The active set of cycle v is the set of the word offered in cycle v, so
  // a delay of STAGE_CAPTURE cycles gives the captured word's own cursor and
  // alpha.
  typedef struct packed {
    cursor_t cursor;
    coef_t   alpha;
  } word_set_t;

  word_set_t word_set_head;
  word_set_t [STAGE_CAPTURE-1:0] word_set_line_r;

  assign word_set_head.cursor = i_active_set.ffe_cursor;
  assign word_set_head.alpha  = i_active_set.alpha;

  always_ff @(posedge i_clk) begin
    word_set_line_r[0] <= word_set_head;
    for (int stage = 1; stage < STAGE_CAPTURE; stage++) begin
      word_set_line_r[stage] <= word_set_line_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  sign_t     [PREV_SAMPLES-1:0] tail_r;
  sign_t     [      WINDOW-1:0] window_r;
  sample_t   [     SYMBOLS-1:0] y_r;
  dec_t      [     SYMBOLS-1:0] dec_r;
  coef_t     [      LEVELS-1:0] level_r;
  post_t                        dfe_post_r;
  post_t                        mlse_post_r;
  logic                         mlse_en_r;
  word_set_t                    word_set_r;

  logic                         at_next;
  logic                         at_y;
  logic                         at_sel;

  assign at_next = busy_r && age_r == age_t'(NEXT_AGE);
  assign at_y    = busy_r && age_r == age_t'(Y_AGE);
  assign at_sel  = busy_r && age_r == age_t'(SEL_AGE);

  // Last samples of every word, zeros for a word that is not valid
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PREV_SAMPLES; i++) begin
      tail_r[i] <= i_sample_valid ? sample_sign(i_sample[SYMBOLS-PREV_SAMPLES+i]) : 2'sd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      window_r[PREV_SAMPLES-1:0] <= tail_r;
      for (int n = 0; n < SYMBOLS; n++) begin
        window_r[PREV_SAMPLES+n] <= sample_sign(i_sample[n]);
      end
      word_set_r <= word_set_line_r[STAGE_CAPTURE-1];
    end
    if (at_next) begin
      for (int i = 0; i < NEXT_SAMPLES; i++) begin
        window_r[PREV_SAMPLES+SYMBOLS+i] <= i_sample_valid ? sample_sign(i_sample[i]) : 2'sd0;
      end
    end
  end

  // FFE outputs and the post-cursor terms of both targets
  function automatic post_t dfe_post(coef_t tap);
    post_t post;
    for (int j = 0; j < LEVELS; j++) begin
      post[j] = error_t'(tap) * error_t'(2 * j - 3);
    end
    return post;
  endfunction

  function automatic post_t mlse_post(coef_t alpha, coef_t [LEVELS-1:0] level);
    localparam int PRODUCT_BITS = 2 * COEF_BITS;
    localparam logic signed [PRODUCT_BITS-1:0] HALF = PRODUCT_BITS'(1) <<< (COEF_FRAC - 1);
    post_t post;
    logic signed [PRODUCT_BITS-1:0] product;
    for (int j = 0; j < LEVELS; j++) begin
      product = PRODUCT_BITS'(alpha) * PRODUCT_BITS'(level[j]);
      post[j] = error_t'((product + HALF) >>> COEF_FRAC);
    end
    return post;
  endfunction

  always_ff @(posedge i_clk) begin
    if (at_y) begin
      y_r         <= i_dec_y;
      level_r     <= i_dec_set.level;
      dfe_post_r  <= dfe_post(i_dec_set.dfe_tap);
      mlse_post_r <= mlse_post(word_set_r.alpha, i_dec_set.level);
    end
    if (at_sel) begin
      dec_r     <= i_sel_dec;
      mlse_en_r <= HAS_MLSE && i_sel_set.mlse_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  logic  [BLOCKS-1:0]                    select_nxt;
  logic                                  block_valid_r;
  sums_t                                 sums;

  // Each copy drives a quarter of its block. Synthesis would join the equal
  // registers again without the keep.
  (* keep *)
  logic  [BLOCKS-1:0][SELECT_COPIES-1:0] select_r;

  // Block j is selected in the cycle of age FIRST_BLOCK_AGE + j. The select
  // is decoded from the next age and registered, so that the block mux sees
  // a flip-flop and not the age compare. An idle engine selects no block.
  always_comb begin
    for (int j = 0; j < BLOCKS; j++) begin
      select_nxt[j] = busy_r && take && age_r + age_t'(1) == age_t'(FIRST_BLOCK_AGE + j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      select_r      <= '0;
      block_valid_r <= 1'b0;
    end else begin
      for (int j = 0; j < BLOCKS; j++) begin
        select_r[j] <= {SELECT_COPIES{select_nxt[j]}};
      end
      block_valid_r <= |select_nxt;
    end
  end

  gbk_adapt_sums #(
      .SYMBOLS(SYMBOLS)
  ) u_sums (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_window     (window_r),
      .i_y          (y_r),
      .i_dec        (dec_r),
      .i_cursor     (word_set_r.cursor),
      .i_level      (level_r),
      .i_dfe_post   (dfe_post_r),
      .i_mlse_post  (mlse_post_r),
      .i_mlse_en    (mlse_en_r),
      .i_clear      (capture),
      .i_block_valid(block_valid_r),
      .i_select     (select_r),
      .i_abandon    (busy_r && !take),
      .o_sums       (sums)
  );

  // ---------------------------------------------------------------------------
  // Commits that overlap a capture
  // ---------------------------------------------------------------------------
  // A group committed between the captured word and its update has moved
  // away from the values the sums were taken on, so its update is dropped.
  group_mask_t                      commit_now;
  group_mask_t [COMMIT_HISTORY-1:0] commit_history_r;
  group_mask_t                      stale_r;
  group_mask_t                      stale;
  group_mask_t                      recent;

  assign commit_now = i_commit ? i_commit_mask : '0;
  assign stale      = stale_r | commit_now;

  always_comb begin
    recent = commit_now;
    for (int cycle = 0; cycle < COMMIT_HISTORY; cycle++) begin
      recent |= commit_history_r[cycle];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      commit_history_r <= '0;
      stale_r          <= '0;
    end else begin
      commit_history_r[0] <= commit_now;
      for (int cycle = 1; cycle < COMMIT_HISTORY; cycle++) begin
        commit_history_r[cycle] <= commit_history_r[cycle-1];
      end
      if (capture) begin
        stale_r <= recent;
      end else if (busy_r) begin
        stale_r <= stale;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient map
  // ---------------------------------------------------------------------------
  function automatic group_e group_of(int index);
    if (index < DFE_INDEX) return GROUP_FFE;
    if (index == DFE_INDEX) return GROUP_DFE;
    if (index == ALPHA_INDEX) return GROUP_MLSE;
    return GROUP_SLICER;
  endfunction

  function automatic coef_t [COEFS-1:0] coefs_of(coef_t [FFE_TAPS-1:0] ffe_tap, coef_t dfe_tap,
                                                 coef_t alpha, coef_t [LEVELS-1:0] level);
    coef_t [COEFS-1:0] coefs;
    for (int k = 0; k < FFE_TAPS; k++) begin
      coefs[FFE_FIRST+k] = ffe_tap[k];
    end
    coefs[DFE_INDEX]   = dfe_tap;
    coefs[ALPHA_INDEX] = alpha;
    for (int i = 0; i < LEVELS; i++) begin
      coefs[LEVEL_FIRST+i] = level[i];
    end
    return coefs;
  endfunction

  function automatic coef_set_t with_coefs(coef_set_t set, coef_t [COEFS-1:0] coefs);
    coef_set_t set_out;
    set_out = set;
    for (int k = 0; k < FFE_TAPS; k++) begin
      set_out.ffe_tap[k] = coefs[FFE_FIRST+k];
    end
    set_out.dfe_tap = coefs[DFE_INDEX];
    set_out.alpha   = coefs[ALPHA_INDEX];
    for (int i = 0; i < LEVELS; i++) begin
      set_out.level[i] = coefs[LEVEL_FIRST+i];
    end
    return set_out;
  endfunction

  // ---------------------------------------------------------------------------
  // Loops and gears
  // ---------------------------------------------------------------------------
  logic [ADAPT_LOOPS-1:0] running;
  logic [ADAPT_LOOPS-1:0] tracking;
  logic [ADAPT_LOOPS-1:0] settled;
  logic [ADAPT_LOOPS-1:0] loop_counted;

  assign running[ADAPT_LOOP_FFE]    = live && !i_cfg.frz_ffe;
  assign running[ADAPT_LOOP_DFE]    = live && !i_cfg.frz_dfe;
  assign running[ADAPT_LOOP_ALPHA]  = live && !i_cfg.frz_alpha && HAS_MLSE;
  assign running[ADAPT_LOOP_LEVELS] = live && !i_cfg.frz_levels;

  // ---------------------------------------------------------------------------
  // Freeze of each coefficient
  // ---------------------------------------------------------------------------
  logic    [COEFS-1:0] frozen;
  cursor_t             cursor;

  assign cursor = word_set_r.cursor;

  always_comb begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      frozen[FFE_FIRST+k] = i_cfg.frz_ffe
                         || (i_cfg.frz_main && cursor == cursor_t'(k))
                         || (i_cfg.frz_pre1 && i_cdr_en && cursor == cursor_t'(k + 1));
    end
    frozen[DFE_INDEX]   = i_cfg.frz_dfe;
    frozen[ALPHA_INDEX] = i_cfg.frz_alpha || !HAS_MLSE;
    for (int i = 0; i < LEVELS; i++) begin
      frozen[LEVEL_FIRST+i] = i_cfg.frz_levels;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings and scaled sums, two cycles before the update
  // ---------------------------------------------------------------------------
  // Each sum is scaled by both steps of its loop, and the gear picks one at
  // the end, so that the gear's compare runs beside the shifts.
  logic                        at_settings;
  step_sum_t [      COEFS-1:0] acq_sum;
  step_sum_t [      COEFS-1:0] track_sum;
  step_sum_t [      COEFS-1:0] step_sum_r;
  logic      [      COEFS-1:0] frozen_r;
  logic                        floor_ok_r;
  logic      [ADAPT_LOOPS-1:0] loop_run_r;

  assign at_settings = busy_r && age_r == age_t'(SETTINGS_AGE);

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      acq_sum[c]   = shift_sum(sums.coef[c], i_cfg.acq_step[loop_of(c)]);
      track_sum[c] = shift_sum(sums.coef[c], i_cfg.track_step[loop_of(c)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_settings) begin
      for (int c = 0; c < COEFS; c++) begin
        step_sum_r[c] <= tracking[loop_of(c)] ? track_sum[c] : acq_sum[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      frozen_r   <= '1;
      floor_ok_r <= 1'b0;
      loop_run_r <= '0;
    end else if (at_settings) begin
      frozen_r   <= frozen;
      floor_ok_r <= sums.transitions >= count_t'(i_cfg.floor);
      loop_run_r <= running;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate values, the cycle before the update
  // ---------------------------------------------------------------------------
  // The active values of a group that is not dropped are the same in this
  // cycle and the next, because a commit in either cycle marks it stale and
  // no other update is in flight.
  logic                     at_candidate;
  coef_t        [COEFS-1:0] active_coefs;
  frac_t        [COEFS-1:0] frac_r;
  step_result_t [COEFS-1:0] result;
  coef_t        [COEFS-1:0] candidate_coefs;

  assign at_candidate = busy_r && age_r == age_t'(CANDIDATE_AGE);
  assign active_coefs = coefs_of(
      i_active_set.ffe_tap, i_active_set.dfe_tap, i_active_set.alpha, i_active_set.level
  );

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      result[c] = integrate(active_coefs[c], frac_r[c], step_sum_r[c]);
      candidate_coefs[c] = frozen_r[c] ? active_coefs[c] : result[c].value;
    end
  end

  coef_set_t               candidate_set_r;
  frac_t       [COEFS-1:0] candidate_frac_r;
  group_mask_t             group_limit_r;
  group_mask_t             group_limit;

  always_comb begin
    group_limit = '0;
    for (int c = 0; c < COEFS; c++) begin
      if (!frozen_r[c] && result[c].limit) group_limit[group_of(c)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      group_limit_r <= '0;
    end else if (at_candidate) begin
      group_limit_r <= group_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_candidate) begin
      candidate_set_r <= with_coefs(i_active_set, candidate_coefs);
      for (int c = 0; c < COEFS; c++) begin
        candidate_frac_r[c] <= result[c].frac;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts and holds
  // ---------------------------------------------------------------------------
  logic        [ADAPT_LOOPS-1:0] burst_counts;
  logic        [ADAPT_LOOPS-1:0] held;
  logic        [ADAPT_LOOPS-1:0] still;
  coef_t       [      COEFS-1:0] held_codes;
  logic        [ADAPT_LOOPS-1:0] in_burst;
  logic        [ADAPT_LOOPS-1:0] in_hold;
  logic                          counted;
  logic                          counted_r;
  logic                          lock_lost;
  group_mask_t                   group_live;
  group_mask_t                   restart_groups;

  assign counted        = at_update && floor_ok_r;
  assign group_live     = counted ? ~stale : '0;

  // Losing the lock in the write cycle restarts every burst, as a commit does
  assign lock_lost      = counted_r && !locked;
  assign restart_groups = commit_now | (lock_lost ? '1 : '0);

  always_comb begin
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      burst_counts[loop] = loop_run_r[loop] && group_live[group_of_loop(loop)];
    end
  end

  gbk_adapt_burst u_burst (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tracking  (tracking),
      .i_commit    (restart_groups),
      .i_settings  (at_settings),
      .i_enable    (i_cfg.holds_en),
      .i_burst_log2(i_cfg.burst_log2),
      .i_hold_log2 (i_cfg.hold_log2),
      .i_candidate (at_candidate),
      .i_codes     (candidate_coefs),
      .i_counts    (burst_counts),
      .o_held      (held),
      .o_still     (still),
      .o_held_codes(held_codes),
      .o_in_burst  (in_burst),
      .o_in_hold   (in_hold)
  );

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  // Each group belongs to one loop, so a loop's burst or hold decides what its
  // group writes
  logic        [COEFS-1:0] coef_live;
  logic        [COEFS-1:0] coef_held;
  group_mask_t             group_held;
  group_mask_t             group_still;
  coef_t       [COEFS-1:0] update_coefs;

  always_comb begin
    group_held  = '0;
    group_still = '0;
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      group_held[group_of_loop(loop)]  = held[loop];
      group_still[group_of_loop(loop)] = still[loop];
    end
  end

  always_comb begin
    update_coefs = coefs_of(candidate_set_r.ffe_tap, candidate_set_r.dfe_tap, candidate_set_r.alpha,
                            candidate_set_r.level);
    for (int c = 0; c < COEFS; c++) begin
      coef_live[c] = group_live[group_of(c)] && !group_still[group_of(c)] && !frozen_r[c];
      coef_held[c] = group_held[group_of(c)] && !frozen_r[c];
      if (coef_held[c]) update_coefs[c] = held_codes[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // The update formed in the update cycle is written one cycle later. The
  // write of a group is dropped if that group is committed, its loop is
  // frozen, or the engine is stopped or unlocked in the write cycle.
  logic        [COEFS-1:0] write_live_r;
  coef_set_t               write_set_r;
  frac_t       [COEFS-1:0] write_frac_r;
  group_mask_t             write_limit_r;
  coef_t       [COEFS-1:0] write_coefs;
  group_mask_t             loop_frozen;
  group_mask_t             write_ok;
  group_mask_t             write_changed;
  group_mask_t             write_groups;
  logic                    limit_event;

  // Fractions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      frac_r <= {COEFS{FRAC_RESET}};
    end else begin
      for (int c = 0; c < COEFS; c++) begin
        if (commit_now[group_of(c)]) begin
          frac_r[c] <= FRAC_RESET;
        end else if (write_live_r[c] && write_ok[group_of(c)]) begin
          frac_r[c] <= write_frac_r[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      write_live_r  <= '0;
      write_limit_r <= '0;
      counted_r     <= 1'b0;
    end else begin
      write_live_r  <= coef_live;
      write_limit_r <= counted ? group_live & ~group_still & group_limit_r : '0;
      counted_r     <= counted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (counted) begin
      write_set_r <= with_coefs(candidate_set_r, update_coefs);
      for (int c = 0; c < COEFS; c++) begin
        write_frac_r[c] <= coef_held[c] ? FRAC_RESET : candidate_frac_r[c];
      end
    end
  end

  always_comb begin
    loop_frozen               = '0;
    loop_frozen[GROUP_FFE]    = i_cfg.frz_ffe;
    loop_frozen[GROUP_DFE]    = i_cfg.frz_dfe;
    loop_frozen[GROUP_MLSE]   = i_cfg.frz_alpha;
    loop_frozen[GROUP_SLICER] = i_cfg.frz_levels;
  end

  assign write_ok = take ? ~(commit_now | loop_frozen) : '0;
  assign write_coefs = coefs_of(
      write_set_r.ffe_tap, write_set_r.dfe_tap, write_set_r.alpha, write_set_r.level
  );

  // The active values of a group that is not dropped are those the update was
  // formed from, so the compare against them waits for the write cycle
  always_comb begin
    write_changed = '0;
    for (int c = 0; c < COEFS; c++) begin
      if (write_live_r[c] && write_coefs[c] != active_coefs[c]) begin
        write_changed[group_of(c)] = 1'b1;
      end
    end
  end

  assign write_groups  = write_changed & write_ok;
  assign limit_event   = (write_limit_r & write_ok) != '0;

  assign o_update      = write_groups != '0;
  assign o_update_mask = write_groups;
  assign o_update_set  = write_set_r;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic [UPDATE_COUNT_BITS-1:0] updates_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      updates_r <= '0;
    end else if (counted && updates_r != '1) begin
      updates_r <= updates_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gear and settle windows
  // ---------------------------------------------------------------------------
  assign loop_counted = counted ? loop_run_r : '0;

  gbk_adapt_gear #(
      .SYMBOLS(SYMBOLS)
  ) u_gear (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_running    (running),
      .i_restart    (i_cfg.restart),
      .i_acq_updates(i_cfg.acq_updates),
      .i_limit      (i_cfg.settle_limit),
      .i_window_log2(i_cfg.settle_log2),
      .i_counted    (loop_counted),
      .i_sums       (sums.coef),
      .i_frozen     (frozen_r),
      .o_tracking   (tracking),
      .o_settled    (settled)
  );

  assign o_status.updates       = updates_r;
  assign o_status.limit_reached = limit_event;
  assign o_status.settled       = settled;
  assign o_status.tracking      = tracking;
  assign o_status.in_burst      = in_burst;
  assign o_status.in_hold       = in_hold;
  assign o_active               = i_cfg.en && !i_cfg.frz_ffe && !i_soft_rst;

  // DFE decisions arrive again, selected, at symbol output's input
  logic unused;
  assign unused = ^{i_dec, i_dec_set.spec_thresh, i_dec_set.set_id, i_sel_set.set_id,
                    i_sel_set.precode_en};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SEL_AGE >= Y_AGE && Y_AGE > NEXT_AGE && FIRST_BLOCK_AGE > 1)
    else $fatal(1, "adaptation schedule out of order");
  end

  // The captured word is still in the pipeline when its results arrive
  a_word_at_dfe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_y && take |-> i_dec_valid);

  a_word_at_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_sel && take |-> i_sel_valid);

  // One word in flight, writes only in the write cycle
  a_no_capture_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !capture);

  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    block_valid_r == (busy_r && age_r >= age_t'(FIRST_BLOCK_AGE)
                      && age_r < age_t'(FIRST_BLOCK_AGE + BLOCKS)));

  a_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_r == (busy_r && age_r == age_t'(UPDATE_AGE)));

  a_update_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> counted_r);

  // Nothing is written while stopped, frozen or unlocked
  a_update_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> take);

  a_update_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cdr_en && !i_cdr_locked |-> !o_update && !capture);

  a_update_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_update_mask & loop_frozen) == '0);

  a_limit_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_event |-> counted_r);

  a_update_not_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_update_mask & stale) == '0);

  // A named group carries new values and keeps its other fields
  a_update_changes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> coefs_of(
      o_update_set.ffe_tap, o_update_set.dfe_tap, o_update_set.alpha, o_update_set.level
  ) != active_coefs);

  a_update_keeps_cursor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_update_mask[GROUP_FFE] |-> o_update_set.ffe_cursor == i_active_set.ffe_cursor);

  a_update_keeps_thresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_update_mask[GROUP_SLICER] |-> o_update_set.thresh == i_active_set.thresh);

  if (!HAS_MLSE) begin : g_no_alpha
    a_frozen_alpha :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_update_mask[GROUP_MLSE]);
  end

  a_no_x_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_update, o_update_mask, o_status, o_active}
  ));
`endif

endmodule
