// =============================================================================
// gbk_coef_swap_check.sv : proof harness for the coefficient swap
// =============================================================================

module gbk_coef_swap_check
  import gbk_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input coef_set_t   i_shadow_set,
    input logic        i_commit,
    input group_mask_t i_commit_mask,
    input logic        i_update,
    input group_mask_t i_update_mask,
    input coef_set_t   i_update_set
);

  localparam int SYMBOLS = 8;
  localparam int FFE_DELAY = 3;
  localparam int DFE_DELAY = 6;
  localparam int SYM_DELAY = 10;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  coef_set_t active_set;
  set_id_t   active_set_id;
  ffe_set_t  ffe_set;
  dfe_set_t  dfe_set;
  sym_set_t  sym_set;

  gbk_coef #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(1'b0)
  ) u_coef (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_set   (i_shadow_set),
      .i_commit       (i_commit),
      .i_commit_mask  (i_commit_mask),
      .i_update       (i_update),
      .i_update_mask  (i_update_mask),
      .i_update_set   (i_update_set),
      .o_active_set   (active_set),
      .o_active_set_id(active_set_id),
      .o_ffe_set      (ffe_set),
      .o_dfe_set      (dfe_set),
      .o_sym_set      (sym_set)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset set, as published in the register map
  // ---------------------------------------------------------------------------
  coef_set_t reset_set;

  always_comb begin
    reset_set            = '0;
    reset_set.ffe_tap[1] = -8'sd8;
    reset_set.ffe_tap[2] = 8'sd80;
    reset_set.ffe_tap[3] = -8'sd8;
    reset_set.ffe_cursor = 4'd2;
    reset_set.dfe_tap    = 8'sd9;
    reset_set.level[0]   = -8'sd96;
    reset_set.level[1]   = -8'sd32;
    reset_set.level[2]   = 8'sd32;
    reset_set.level[3]   = 8'sd96;
    reset_set.thresh[0]  = -8'sd64;
    reset_set.thresh[1]  = 8'sd0;
    reset_set.thresh[2]  = 8'sd64;
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic        prev_run_r = 1'b0;
  logic        prev_reset_r = 1'b0;
  logic        prev_commit_r;
  group_mask_t prev_mask_r;
  coef_set_t   prev_shadow_r;
  logic        prev_update_r;
  group_mask_t prev_update_mask_r;
  coef_set_t   prev_update_set_r;
  coef_set_t   prev_active_r;
  set_id_t     prev_set_id_r;

  always_ff @(posedge i_clk) begin
    prev_run_r    <= started_r && i_rst_n;
    prev_reset_r  <= !i_rst_n;
    prev_commit_r <= i_commit;
    prev_mask_r   <= i_commit_mask;
    prev_shadow_r <= i_shadow_set;
    prev_update_r <= i_update;
    prev_update_mask_r <= i_update_mask;
    prev_update_set_r <= i_update_set;
    prev_active_r <= active_set;
    prev_set_id_r <= active_set_id;
  end

  // ---------------------------------------------------------------------------
  // Active set update
  // ---------------------------------------------------------------------------
  // A commit wins over an adaptation update on the groups it names
  function automatic coef_set_t apply_groups(coef_set_t base, coef_set_t source,
                                             logic [GROUPS-1:0] mask);
    coef_set_t set;
    set = base;
    if (mask[0]) begin
      set.ffe_tap    = source.ffe_tap;
      set.ffe_cursor = source.ffe_cursor;
    end
    if (mask[1]) begin
      set.dfe_tap = source.dfe_tap;
    end
    if (mask[2]) begin
      set.level  = source.level;
      set.thresh = source.thresh;
    end
    if (mask[3]) begin
      set.alpha = source.alpha;
    end
    if (mask[4]) begin
      set.precode_en  = source.precode_en;
      set.mlse_en     = source.mlse_en;
      set.thresh_prog = source.thresh_prog;
    end
    return set;
  endfunction

  logic      [GROUPS-1:0] named;
  logic      [GROUPS-1:0] adapted;
  coef_set_t              expect_active;

  always_comb begin
    named = prev_commit_r ? prev_mask_r : '0;
    adapted = prev_update_r ? prev_update_mask_r & ~named : '0;
    expect_active =
        apply_groups(apply_groups(prev_active_r, prev_update_set_r, adapted), prev_shadow_r, named);
  end

  always_comb begin
    if (prev_reset_r) begin
      assert (active_set == reset_set);
      assert (active_set_id == '0);
    end else if (prev_run_r) begin
      assert (active_set == expect_active);
      assert (active_set_id == prev_set_id_r + set_id_t'({named, adapted} != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Words in flight
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;
    set_id_t   active_id;
    set_id_t   ffe_id;
    set_id_t   dfe_id;
    coef_set_t set;
  } word_t;

  word_t [SYM_DELAY-1:0] word_r;

  // A word offered in cycle v is at word_r[k] in cycle v+k+1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SYM_DELAY; k++) begin
        word_r[k].valid <= 1'b0;
      end
    end else begin
      word_r[0].valid     <= 1'b1;
      word_r[0].active_id <= active_set_id;
      word_r[0].set       <= active_set;
      for (int k = 1; k < SYM_DELAY; k++) begin
        word_r[k] <= word_r[k-1];
      end
      word_r[FFE_DELAY].ffe_id <= ffe_set.set_id;
      word_r[DFE_DELAY].dfe_id <= dfe_set.set_id;
    end
  end

  // ---------------------------------------------------------------------------
  // One set per word
  // ---------------------------------------------------------------------------
  // Words offered before the last reset are not valid. The lines then carry
  // the reset set with identifier 0.
  word_t     ffe_word;
  word_t     dfe_word;
  word_t     sym_word;
  coef_set_t ffe_record;
  coef_set_t dfe_record;
  coef_set_t sym_record;

  assign ffe_word   = word_r[FFE_DELAY-1];
  assign dfe_word   = word_r[DFE_DELAY-1];
  assign sym_word   = word_r[SYM_DELAY-1];
  assign ffe_record = ffe_word.valid ? ffe_word.set : reset_set;
  assign dfe_record = dfe_word.valid ? dfe_word.set : reset_set;
  assign sym_record = sym_word.valid ? sym_word.set : reset_set;

  always_comb begin
    if (started_r && i_rst_n) begin
      if (ffe_word.valid) begin
        assert (ffe_set.set_id == ffe_word.active_id);
      end else begin
        assert (ffe_set.set_id == '0);
      end

      if (dfe_word.valid) begin
        assert (dfe_set.set_id == dfe_word.active_id);
        assert (dfe_set.set_id == dfe_word.ffe_id);
      end else begin
        assert (dfe_set.set_id == '0);
      end

      if (sym_word.valid) begin
        assert (sym_set.set_id == sym_word.active_id);
        assert (sym_set.set_id == sym_word.ffe_id);
        assert (sym_set.set_id == sym_word.dfe_id);
      end else begin
        assert (sym_set.set_id == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Set contents
  // ---------------------------------------------------------------------------
  // Two bits of headroom over the threshold format, so that an overflow in
  // the design shows up as a mismatch
  typedef logic signed [THRESH_BITS+1:0] wide_t;

  logic  dfe_match;
  wide_t midpoint  [THRESHOLDS];

  always_comb begin
    dfe_match = 1'b1;
    for (int i = 0; i < THRESHOLDS; i++) begin
      if (dfe_record.thresh_prog) begin
        midpoint[i] = wide_t'(dfe_record.thresh[i]);
      end else begin
        midpoint[i] = (wide_t'(dfe_record.level[i]) + wide_t'(dfe_record.level[i+1])) >>> 1;
      end
      for (int j = 0; j < LEVELS; j++) begin
        if (wide_t'(dfe_set.spec_thresh[j][i]) !=
            midpoint[i] + wide_t'(dfe_record.dfe_tap) * wide_t'(2 * j - 3)) begin
          dfe_match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (ffe_set.tap == ffe_record.ffe_tap);
      assert (ffe_set.cursor == ffe_record.ffe_cursor);
      assert (dfe_match);
      assert (sym_set.precode_en == sym_record.precode_en);
      assert (sym_set.mlse_en == sym_record.mlse_en);
    end
  end

endmodule
