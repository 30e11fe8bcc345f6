// =============================================================================
// gbk_coef.sv : active coefficient set and per-unit delay lines
// =============================================================================

module gbk_coef
  import gbk_pkg::*;
#(
    parameter int SYMBOLS  = 128,
    parameter bit HAS_MLSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input coef_set_t   i_shadow_set,
    input logic        i_commit,
    input group_mask_t i_commit_mask,

    // Adaptation update of the active set
    input logic        i_update,
    input group_mask_t i_update_mask,
    input coef_set_t   i_update_set,

    output coef_set_t o_active_set,
    output set_id_t   o_active_set_id,

    output ffe_set_t  o_ffe_set,
    output dfe_set_t  o_dfe_set,
    // Set that o_dfe_set takes next, except under reset
    output dfe_set_t  o_dfe_set_ahead,
    output mlse_set_t o_mlse_set,
    output sym_set_t  o_sym_set
);

  // ---------------------------------------------------------------------------
  // Delay line depths
  // ---------------------------------------------------------------------------
  localparam int FFE_DELAY = STAGE_FFE;
  localparam int DFE_DELAY = STAGE_DFE;
  localparam int MLSE_DELAY = STAGE_MLSE - 1;  // the MLSE copies its references in cycle 6
  localparam int SYM_DELAY = HAS_MLSE ? STAGE_SYMOUT + MLSE_EXTRA : STAGE_SYMOUT;

  // The last two DFE stages derive the thresholds, the rest carry raw fields
  localparam int DFE_RAW_STAGES = DFE_DELAY - 2;

  // ---------------------------------------------------------------------------
  // Group merge
  // ---------------------------------------------------------------------------
  function automatic coef_set_t merge_groups(coef_set_t base, coef_set_t source, group_mask_t mask);
    coef_set_t set;
    set = base;
    if (mask[GROUP_FFE]) begin
      set.ffe_tap    = source.ffe_tap;
      set.ffe_cursor = source.ffe_cursor;
    end
    if (mask[GROUP_DFE]) begin
      set.dfe_tap = source.dfe_tap;
    end
    if (mask[GROUP_SLICER]) begin
      set.level  = source.level;
      set.thresh = source.thresh;
    end
    if (mask[GROUP_MLSE]) begin
      set.alpha = source.alpha;
    end
    if (mask[GROUP_MODE]) begin
      set.precode_en  = source.precode_en;
      set.mlse_en     = source.mlse_en;
      set.thresh_prog = source.thresh_prog;
    end
    return set;
  endfunction

  // ---------------------------------------------------------------------------
  // Active set
  // ---------------------------------------------------------------------------
  // Any other writer of the active set is merged into active_nxt before the
  // commit, so that the commit overrides it group by group, and its groups are
  // added to set_changed.
  group_mask_t commit_groups;
  logic        set_changed;
  coef_set_t   active_nxt;
  coef_set_t   active_r;
  set_id_t     set_id_nxt;
  set_id_t     set_id_r;

  group_mask_t update_groups;
  coef_set_t   adapted;

  assign commit_groups = i_commit ? i_commit_mask : '0;
  assign update_groups = i_update ? i_update_mask & ~commit_groups : '0;
  assign set_changed   = |{commit_groups, update_groups};
  assign adapted       = merge_groups(active_r, i_update_set, update_groups);

  always_comb begin
    active_nxt = merge_groups(adapted, i_shadow_set, commit_groups);
    set_id_nxt = set_id_r;
    if (set_changed) begin
      set_id_nxt = set_id_r + set_id_t'(1);
    end
  end

  // SET_ID is an identifier and wraps by definition
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= RESET_SET;
      set_id_r <= '0;
    end else begin
      active_r <= active_nxt;
      set_id_r <= set_id_nxt;
    end
  end

  assign o_active_set    = active_r;
  assign o_active_set_id = set_id_r;

  // ---------------------------------------------------------------------------
  // FFE delay line
  // ---------------------------------------------------------------------------
  localparam ffe_set_t FFE_RESET = '{
      set_id: '0,
      tap: RESET_SET.ffe_tap,
      cursor: RESET_SET.ffe_cursor
  };

  ffe_set_t ffe_head;

  assign ffe_head.set_id = set_id_r;
  assign ffe_head.tap    = active_r.ffe_tap;
  assign ffe_head.cursor = active_r.ffe_cursor;

  gbk_coef_line #(
      .WIDTH($bits(ffe_set_t)),
      .DEPTH(FFE_DELAY),
      .RESET(FFE_RESET)
  ) u_ffe_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (ffe_head),
      .o_data (o_ffe_set)
  );

  // ---------------------------------------------------------------------------
  // DFE delay line, raw stages
  // ---------------------------------------------------------------------------
  slicer_raw_t slicer_head;
  slicer_raw_t slicer_raw;

  assign slicer_head.set_id      = set_id_r;
  assign slicer_head.level       = active_r.level;
  assign slicer_head.thresh      = active_r.thresh;
  assign slicer_head.dfe_tap     = active_r.dfe_tap;
  assign slicer_head.thresh_prog = active_r.thresh_prog;

  gbk_coef_line #(
      .WIDTH($bits(slicer_raw_t)),
      .DEPTH(DFE_RAW_STAGES),
      .RESET(SLICER_RESET)
  ) u_slicer_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (slicer_head),
      .o_data (slicer_raw)
  );

  // ---------------------------------------------------------------------------
  // DFE delay line, midpoints and tap multiples
  // ---------------------------------------------------------------------------
  slicer_mid_t slicer_mid_nxt;
  slicer_mid_t slicer_mid_reset;
  slicer_mid_t slicer_mid_r;

  assign slicer_mid_nxt   = derive_mid(slicer_raw);
  assign slicer_mid_reset = derive_mid(SLICER_RESET);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slicer_mid_r <= slicer_mid_reset;
    end else begin
      slicer_mid_r <= slicer_mid_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // DFE delay line, speculative thresholds
  // ---------------------------------------------------------------------------
  dfe_set_t dfe_nxt;
  dfe_set_t dfe_r;

  assign dfe_nxt = derive_spec(slicer_mid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dfe_r <= DFE_RESET_SET;
    end else begin
      dfe_r <= dfe_nxt;
    end
  end

  // The reset select is kept off o_dfe_set_ahead, because the CDR adds on that
  // set for a whole cycle. The CDR loads the prepared form of DFE_RESET_SET
  // itself, so its products match o_dfe_set in every cycle.
  assign o_dfe_set       = dfe_r;
  assign o_dfe_set_ahead = dfe_nxt;

  // ---------------------------------------------------------------------------
  // MLSE delay line
  // ---------------------------------------------------------------------------
  // The last two stages derive the 16 references of the set
  localparam int MLSE_RAW_STAGES = MLSE_DELAY - 2;

  typedef struct packed {
    set_id_t            set_id;
    coef_t [LEVELS-1:0] level;
    coef_t              alpha;
    logic               mlse_en;
  } mlse_raw_t;

  typedef struct packed {
    set_id_t                set_id;
    coef_t [LEVELS-1:0]     level;
    mlse_ref_t [LEVELS-1:0] post;
    logic                   mlse_en;
  } mlse_post_t;

  typedef logic signed [2*COEF_BITS-1:0] alpha_product_t;

  localparam mlse_raw_t MLSE_RESET = '{
      set_id: '0,
      level: RESET_SET.level,
      alpha: RESET_SET.alpha,
      mlse_en: RESET_SET.mlse_en
  };

  mlse_raw_t mlse_head;
  mlse_raw_t mlse_raw;

  assign mlse_head.set_id  = set_id_r;
  assign mlse_head.level   = active_r.level;
  assign mlse_head.alpha   = active_r.alpha;
  assign mlse_head.mlse_en = active_r.mlse_en;

  gbk_coef_line #(
      .WIDTH($bits(mlse_raw_t)),
      .DEPTH(MLSE_RAW_STAGES),
      .RESET(MLSE_RESET)
  ) u_mlse_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (mlse_head),
      .o_data (mlse_raw)
  );

  // Post-cursor of each level, alpha * L rounded
  function automatic mlse_post_t derive_post(mlse_raw_t raw);
    mlse_post_t     post;
    alpha_product_t product;
    post.set_id  = raw.set_id;
    post.level   = raw.level;
    post.mlse_en = raw.mlse_en;
    for (int i = 0; i < LEVELS; i++) begin
      product = alpha_product_t'(raw.alpha) * alpha_product_t'(raw.level[i]);
      post.post[i] = mlse_ref_t'((product + alpha_product_t'(32)) >>> COEF_FRAC);
    end
    return post;
  endfunction

  // References, [current level][previous level]
  function automatic mlse_set_t derive_references(mlse_post_t post);
    mlse_set_t set;
    set.set_id  = post.set_id;
    set.mlse_en = post.mlse_en;
    for (int j = 0; j < LEVELS; j++) begin
      for (int i = 0; i < LEVELS; i++) begin
        set.target[j][i] = mlse_ref_t'(post.level[j]) + post.post[i];
      end
    end
    return set;
  endfunction

  mlse_post_t mlse_post_r;
  mlse_set_t  mlse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mlse_post_r <= derive_post(MLSE_RESET);
      mlse_r      <= derive_references(derive_post(MLSE_RESET));
    end else begin
      mlse_post_r <= derive_post(mlse_raw);
      mlse_r      <= derive_references(mlse_post_r);
    end
  end

  assign o_mlse_set = mlse_r;

  // ---------------------------------------------------------------------------
  // Symbol output delay line
  // ---------------------------------------------------------------------------
  localparam sym_set_t SYM_RESET = '{
      set_id: '0,
      precode_en: RESET_SET.precode_en,
      mlse_en: RESET_SET.mlse_en
  };

  sym_set_t sym_head;

  assign sym_head.set_id     = set_id_r;
  assign sym_head.precode_en = active_r.precode_en;
  assign sym_head.mlse_en    = active_r.mlse_en;

  gbk_coef_line #(
      .WIDTH($bits(sym_set_t)),
      .DEPTH(SYM_DELAY),
      .RESET(SYM_RESET)
  ) u_sym_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (sym_head),
      .o_data (o_sym_set)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 8 && SYMBOLS % 8 == 0)
    else $fatal(1, "SYMBOLS must be a multiple of 8");
  end

  // Cycles since the last hard reset, so that $past never looks across it
  localparam int HISTORY = SYM_DELAY + 1;
  int history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= 0;
    end else if (history_r < HISTORY) begin
      history_r <= history_r + 1;
    end
  end

  // Reference derivation, in plain integers
  function automatic logic thresholds_match(slicer_raw_t raw, dfe_set_t dfe);
    int   midpoint;
    int   expected;
    logic match;
    match = dfe.set_id == raw.set_id && dfe.level == raw.level && dfe.dfe_tap == raw.dfe_tap;
    for (int i = 0; i < THRESHOLDS; i++) begin
      if (raw.thresh_prog) begin
        midpoint = int'(raw.thresh[i]);
      end else begin
        midpoint = (int'(raw.level[i]) + int'(raw.level[i+1])) >>> 1;
      end
      for (int j = 0; j < LEVELS; j++) begin
        expected = midpoint + int'(raw.dfe_tap) * (2 * j - 3);
        if (int'(dfe.spec_thresh[j][i]) != expected) begin
          match = 1'b0;
        end
      end
    end
    return match;
  endfunction

  // Set changes
  a_set_id_on_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) history_r >= 1 && set_id_r != $past(
      set_id_r
  ) |-> $past(
      set_changed
  ));

  a_set_id_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) history_r >= 1 && $past(
      set_changed
  ) |-> set_id_r == $past(
      set_id_r
  ) + 1'b1);

  a_active_on_set_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) history_r >= 1 && set_id_r == $past(
      set_id_r
  ) |-> active_r == $past(
      active_r
  ));

  // Delay line identifiers
  a_ffe_set_id :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= FFE_DELAY |-> o_ffe_set.set_id == $past(
      set_id_r, FFE_DELAY
  ));

  a_dfe_set_id :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= DFE_DELAY |-> o_dfe_set.set_id == $past(
      set_id_r, DFE_DELAY
  ));

  // verilator lint_off TICKCOUNT
  a_sym_set_id :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= SYM_DELAY |-> o_sym_set.set_id == $past(
      set_id_r, SYM_DELAY
  ));

  // Delay line contents
  a_ffe_set_fields :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= FFE_DELAY |->
      o_ffe_set.tap == $past(
      active_r.ffe_tap, FFE_DELAY
  ) && o_ffe_set.cursor == $past(
      active_r.ffe_cursor, FFE_DELAY
  ));

  a_dfe_thresholds :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= DFE_DELAY |-> thresholds_match(
      $past(slicer_head, DFE_DELAY), o_dfe_set
  ));

  a_sym_set_fields :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r >= SYM_DELAY |->
      o_sym_set.precode_en == $past(
      active_r.precode_en, SYM_DELAY
  ) && o_sym_set.mlse_en == $past(
      active_r.mlse_en, SYM_DELAY
  ));
  // verilator lint_on TICKCOUNT

  // Lines just out of reset carry the reset set
  a_ffe_reset_set :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r < FFE_DELAY |->
      o_ffe_set.set_id == '0 && o_ffe_set.tap == RESET_SET.ffe_tap &&
      o_ffe_set.cursor == RESET_SET.ffe_cursor
  );

  a_dfe_reset_set :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r < DFE_DELAY |-> thresholds_match(
      SLICER_RESET, o_dfe_set
  ));

  a_sym_reset_set :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    history_r < SYM_DELAY |->
      o_sym_set.set_id == '0 && o_sym_set.precode_en == RESET_SET.precode_en &&
      o_sym_set.mlse_en == RESET_SET.mlse_en
  );

  a_no_x_set_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {set_id_r, o_ffe_set.set_id, o_dfe_set.set_id, o_sym_set.set_id}
  ));
`endif

endmodule
