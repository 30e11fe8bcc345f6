// =============================================================================
// gbk_regs.sv : register file, shadow set, status and interrupt
// =============================================================================

module gbk_regs
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS     = 128,
    parameter bit HAS_MLSE    = 1'b1,
    parameter bit HAS_MONITOR = 1'b1,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic [  APB_ADDR_BITS-1:0] i_paddr,
    input  logic [  APB_DATA_BITS-1:0] i_pwdata,
    input  logic [APB_DATA_BITS/8-1:0] i_pstrb,
    input  logic [                2:0] i_pprot,
    output logic [  APB_DATA_BITS-1:0] o_prdata,
    output logic                       o_pready,
    output logic                       o_pslverr,

    // Data path control
    output logic        o_soft_rst_request,
    input  logic        i_soft_rst,
    output coef_set_t   o_shadow_set,
    output logic        o_commit,
    output group_mask_t o_commit_mask,
    input  coef_set_t   i_active_set,
    input  set_id_t     i_active_set_id,

    // Sub-ADC and correction
    output trim_t       [INTERLEAVES-1:0] o_trim_offset,
    output trim_t       [INTERLEAVES-1:0] o_trim_gain,
    output trim_t       [INTERLEAVES-1:0] o_trim_delay,
    output res_offset_t [INTERLEAVES-1:0] o_res_offset,
    output res_gain_t   [INTERLEAVES-1:0] o_res_gain,
    input  logic        [INTERLEAVES-1:0] i_clip,

    // Stored trims and residues, the start values of the estimators
    output trim_t       [INTERLEAVES-1:0] o_held_trim_offset,
    output trim_t       [INTERLEAVES-1:0] o_held_trim_gain,
    output res_offset_t [INTERLEAVES-1:0] o_held_res_offset,
    output res_gain_t   [INTERLEAVES-1:0] o_held_res_gain,

    // Live values of the estimators, used while their loop is enabled
    input trim_t       [INTERLEAVES-1:0] i_cal_trim_offset,
    input trim_t       [INTERLEAVES-1:0] i_cal_trim_gain,
    input trim_t       [INTERLEAVES-1:0] i_cal_trim_delay,
    input res_offset_t [INTERLEAVES-1:0] i_cal_res_offset,
    input res_gain_t   [INTERLEAVES-1:0] i_cal_res_gain,
    input pi_code_t                      i_pi_code_live,

    // Residue changes of the estimators, and hand writes that cancel them
    input  gbk_cal_pkg::res_land_t   i_cal_res_land,
    output gbk_cal_pkg::res_cancel_t o_cal_res_cancel,

    // Settings and status of the units beside the main path
    output cal_cfg_t      o_cal_cfg,
    output cdr_cfg_t      o_cdr_cfg,
    output adapt_cfg_t    o_adapt_cfg,
    output mon_cfg_t      o_mon_cfg,
    output seq_cfg_t      o_seq_cfg,
    input  cal_status_t   i_cal_status,
    input  cdr_status_t   i_cdr_status,
    input  cdr_events_t   i_cdr_events,
    input  adapt_status_t i_adapt_status,
    input  mon_status_t   i_mon_status,
    input  seq_status_t   i_seq_status,
    input  seq_drive_t    i_seq_drive,

    output logic o_irq
);

  localparam int ILV_INDEX_BITS = $clog2(INTERLEAVES);
  localparam int TAP_INDEX_BITS = $clog2(FFE_TAPS);

  // ---------------------------------------------------------------------------
  // Unit status
  // ---------------------------------------------------------------------------
  cal_status_t   cal_status;
  cdr_status_t   cdr_status;
  adapt_status_t adapt_status;
  mon_status_t   mon_status;
  seq_status_t   seq_status;

  assign cal_status   = i_cal_status;
  assign cdr_status   = i_cdr_status;
  assign adapt_status = i_adapt_status;
  assign mon_status   = i_mon_status;
  assign seq_status   = i_seq_status;

  // Monitor registers read zero in a build without the monitor
  mon_status_t mon_view;

  assign mon_view = HAS_MONITOR ? mon_status : '0;

  // ---------------------------------------------------------------------------
  // APB front end
  // ---------------------------------------------------------------------------
  reg_sel_t                        sel;
  read_hits_t                      strobe;
  logic                            write;
  word_t                           wdata;
  word_t                           wmask;
  read_hits_t                      read_hits;
  logic       [REG_INDEX_BITS-1:0] read_index;
  word_t                           rdata;
  word_t                           reset_rdata;

  gbk_regs_apb #(
      .SYMBOLS(SYMBOLS)
  ) u_apb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_sel        (sel),
      .o_strobe     (strobe),
      .o_write      (write),
      .o_wdata      (wdata),
      .o_wmask      (wmask),
      .o_read_hits  (read_hits),
      .o_read_index (read_index),
      .i_rdata      (rdata),
      .i_reset_rdata(reset_rdata)
  );

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  // Registered request, qualified by its access cycle
  reg_e                       write_id;
  word_t                      clear;
  logic  [ILV_INDEX_BITS-1:0] ilv_index;
  logic  [TAP_INDEX_BITS-1:0] tap_index;

  assign write_id  = write ? sel.id : REG_NONE;
  assign ilv_index = sel.index[ILV_INDEX_BITS-1:0];
  assign tap_index = sel.index[TAP_INDEX_BITS-1:0];

  assign clear     = wdata & wmask;

  // ---------------------------------------------------------------------------
  // Single-cycle actions
  // ---------------------------------------------------------------------------
  logic [ADAPT_LOOPS-1:0] restart;
  logic                   snapshot;
  logic                   mon_clear;
  logic                   start;
  logic                   mon_write;

  assign mon_write = write && strobe.cfg[CFG_MON_CTRL] && HAS_MONITOR;
  assign restart   = write && strobe.cfg[CFG_ADAPT_GEAR] ? clear[RESTART_LSB+:ADAPT_LOOPS] : '0;
  assign snapshot  = mon_write && clear[2];
  assign mon_clear = mon_write && clear[3];
  assign start     = write && strobe.cfg[CFG_SEQ_CTRL] && clear[0];

  // ---------------------------------------------------------------------------
  // Plain read-write registers
  // ---------------------------------------------------------------------------
  word_t cfg_r        [CFG_REGS];
  word_t cfg_locked   [CFG_REGS];

  // Trims, residues and the PI code belong to their loop while it is enabled
  logic  owns_offset;
  logic  owns_gain;
  logic  owns_delay;
  logic  owns_pi_code;

  assign owns_offset  = cfg_r[CFG_CAL_CTRL][CAL_OFS_EN_BIT];
  assign owns_gain    = cfg_r[CFG_CAL_CTRL][CAL_GAIN_EN_BIT];
  assign owns_delay   = cfg_r[CFG_CAL_CTRL][CAL_SKEW_EN_BIT];
  assign owns_pi_code = cfg_r[CFG_CDR_CTRL][CDR_EN_BIT];

  // PI_CODE takes the live code for one more cycle after the CDR is disabled,
  // because the CDR holds its phase in that cycle and loads PI_CODE only from
  // the next, so the last phase update is handed over.
  logic owned_pi_code_r;
  logic takes_pi_code;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_pi_code_r <= 1'b0;
    end else begin
      owned_pi_code_r <= owns_pi_code;
    end
  end

  assign takes_pi_code = owns_pi_code || owned_pi_code_r;

  // Freeze bits of ADAPT_CTRL, in the order of the adaptation loops
  localparam int FREEZE_BITS[ADAPT_LOOPS] = '{8, 11, 12, 13};

  // Bits that a unit drives, so software writes to them are ignored
  always_comb begin
    for (int index = 0; index < CFG_REGS; index++) begin
      cfg_locked[index] = '0;
    end
    cfg_locked[CFG_PI_CODE]                   = {APB_DATA_BITS{takes_pi_code}};
    cfg_locked[CFG_CAL_CTRL][CAL_OFS_EN_BIT]  = i_seq_drive.busy;
    cfg_locked[CFG_CAL_CTRL][CAL_GAIN_EN_BIT] = i_seq_drive.busy;
    cfg_locked[CFG_CAL_CTRL][CAL_SKEW_EN_BIT] = i_seq_drive.busy;
    cfg_locked[CFG_CDR_CTRL][CDR_EN_BIT]      = i_seq_drive.busy;
    cfg_locked[CFG_ADAPT_CTRL][ADAPT_EN_BIT]  = i_seq_drive.busy;
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      cfg_locked[CFG_ADAPT_CTRL][FREEZE_BITS[loop]] = i_seq_drive.busy;
    end
  end

  // Values of the bits that the sequencer drives while busy
  word_t cfg_driven[CFG_REGS];

  always_comb begin
    for (int index = 0; index < CFG_REGS; index++) begin
      cfg_driven[index] = '0;
    end
    cfg_driven[CFG_CAL_CTRL][CAL_OFS_EN_BIT]  = i_seq_drive.cal_en[0];
    cfg_driven[CFG_CAL_CTRL][CAL_GAIN_EN_BIT] = i_seq_drive.cal_en[1];
    cfg_driven[CFG_CAL_CTRL][CAL_SKEW_EN_BIT] = i_seq_drive.cal_en[2];
    cfg_driven[CFG_CDR_CTRL][CDR_EN_BIT]      = i_seq_drive.cdr_en;
    cfg_driven[CFG_ADAPT_CTRL][ADAPT_EN_BIT]  = i_seq_drive.adapt_en;
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      cfg_driven[CFG_ADAPT_CTRL][FREEZE_BITS[loop]] = !i_seq_drive.adapt_run[loop];
    end
  end

  for (genvar index = 0; index < CFG_REGS; index++) begin : g_cfg
    localparam cfg_spec_t SPEC = cfg_spec(index, SYMBOLS);

    if (HAS_MONITOR || !cfg_is_monitor(index)) begin : g_built
      word_t value_r;
      word_t writable;

      assign writable = SPEC.bits & ~cfg_locked[index] & wmask;

      word_t written;

      assign written = write && strobe.cfg[index] ? cfg_clamp(
          index, (value_r & ~writable) | (wdata & writable)
      ) : value_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          value_r <= SPEC.reset;
        end else if (index == CFG_PI_CODE && takes_pi_code) begin
          value_r <= word_t'(i_pi_code_live);
        end else if (i_seq_drive.busy) begin
          value_r <= (written & ~cfg_locked[index]) | (cfg_driven[index] & cfg_locked[index]);
        end else begin
          value_r <= written;
        end
      end

      assign cfg_r[index] = value_r;
    end else begin : g_absent
      assign cfg_r[index] = '0;
    end
  end

  // The units take soft reset from registered copies of this bit
  assign o_soft_rst_request = cfg_r[CFG_CTRL][SOFT_RESET_BIT];

  // ---------------------------------------------------------------------------
  // Unit settings
  // ---------------------------------------------------------------------------
  word_t cal_ctrl;
  word_t cal_window;
  word_t cal_gain;
  word_t cal_floor;
  word_t skew_gear;
  word_t cal_bound;
  word_t cdr_ctrl;
  word_t cdr_lock;
  word_t adapt_ctrl;
  word_t adapt_step;
  word_t mon_ctrl;
  word_t seq_ctrl;

  assign cal_ctrl   = cfg_r[CFG_CAL_CTRL];
  assign cal_window = cfg_r[CFG_CAL_WINDOW];
  assign cal_gain   = cfg_r[CFG_CAL_GAIN];
  assign cal_floor  = cfg_r[CFG_CAL_FLOOR];
  assign skew_gear  = cfg_r[CFG_SKEW_GEAR];
  assign cal_bound  = cfg_r[CFG_CAL_BOUND];
  assign cdr_ctrl   = cfg_r[CFG_CDR_CTRL];
  assign cdr_lock   = cfg_r[CFG_CDR_LOCK];
  assign adapt_ctrl = cfg_r[CFG_ADAPT_CTRL];
  assign adapt_step = cfg_r[CFG_ADAPT_STEP];
  assign mon_ctrl   = cfg_r[CFG_MON_CTRL];
  assign seq_ctrl   = cfg_r[CFG_SEQ_CTRL];

  // Bits above the fields read zero and drive nothing
  logic unused_cfg_bits;
  assign unused_cfg_bits = ^{
    cal_window[31:8], cal_gain[31:12], skew_gear[31:16], skew_gear[7:4], cal_bound[31:24],
    adapt_step[31:16], cfg_r[CFG_ADAPT_TRACK][31:16], cfg_r[CFG_ADAPT_GEAR][31:16],
    cfg_r[CFG_ADAPT_SETTLE][31:20], cfg_r[CFG_ADAPT_HOLDS][31:4], cfg_r[CFG_ADAPT_BURST][31:16],
    cfg_r[CFG_ADAPT_HOLD][31:16], mon_ctrl[31:16], mon_ctrl[7:2],
    seq_ctrl[31:15], seq_ctrl[7:2], seq_ctrl[0]
  };

  always_comb begin
    o_cal_cfg.ofs_en = cal_ctrl[CAL_OFS_EN_BIT];
    o_cal_cfg.gain_en = cal_ctrl[CAL_GAIN_EN_BIT];
    o_cal_cfg.skew_en = cal_ctrl[CAL_SKEW_EN_BIT];
    o_cal_cfg.gear_en = cal_ctrl[4];
    o_cal_cfg.win_log2 = cal_window[WIN_LOG2_LSB+:LOG2_BITS];
    o_cal_cfg.sub_log2 = cal_window[SUB_LOG2_LSB+:LOG2_BITS];
    o_cal_cfg.ofs_shift = cal_gain[3:0];
    o_cal_cfg.gain_shift = cal_gain[7:4];
    o_cal_cfg.skew_shift = cal_gain[11:8];
    o_cal_cfg.win_floor = cal_floor[15:0];
    o_cal_cfg.sub_floor = cal_floor[31:16];
    o_cal_cfg.fast_shift = skew_gear[3:0];
    o_cal_cfg.fast_windows = skew_gear[15:8];
    o_cal_cfg.ofs_bound = cal_bound[7:0];
    o_cal_cfg.gain_bound = cal_bound[15:8];
    o_cal_cfg.skew_bound = cal_bound[23:16];

    o_cdr_cfg.en = cdr_ctrl[CDR_EN_BIT];
    o_cdr_cfg.fd_en = cdr_ctrl[1];
    o_cdr_cfg.gear_en = cdr_ctrl[2];
    o_cdr_cfg.dfe_sub = cdr_ctrl[3];
    o_cdr_cfg.kp_shift = cdr_ctrl[11:8];
    o_cdr_cfg.ki_shift = cdr_ctrl[15:12];
    o_cdr_cfg.pi_code = cfg_r[CFG_PI_CODE][PI_BITS-1:0];
    o_cdr_cfg.lock_dwell = cdr_lock[15:0];
    o_cdr_cfg.lock_limit = cdr_lock[31:16];
    o_cdr_cfg.fd_shift = cfg_r[CFG_CDR_FD][3:0];
    o_cdr_cfg.mean_shift = cfg_r[CFG_CDR_FD][6:4];
    o_cdr_cfg.ka_shift = cfg_r[CFG_CDR_FD][11:8];
    o_cdr_cfg.mean_limit = cfg_r[CFG_CDR_SETTLE][15:0];
    o_cdr_cfg.slip = cfg_r[CFG_CDR_SETTLE][23:16];

    o_adapt_cfg.en = adapt_ctrl[ADAPT_EN_BIT];
    o_adapt_cfg.n_log2 = adapt_ctrl[N_LOG2_LSB+:LOG2_BITS];
    o_adapt_cfg.frz_ffe = adapt_ctrl[8];
    o_adapt_cfg.frz_main = adapt_ctrl[9];
    o_adapt_cfg.frz_pre1 = adapt_ctrl[10];
    o_adapt_cfg.frz_dfe = adapt_ctrl[11];
    o_adapt_cfg.frz_alpha = adapt_ctrl[12];
    o_adapt_cfg.frz_levels = adapt_ctrl[13];
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      o_adapt_cfg.acq_step[loop]   = adapt_step[LOG2_BITS*loop+:LOG2_BITS];
      o_adapt_cfg.track_step[loop] = cfg_r[CFG_ADAPT_TRACK][LOG2_BITS*loop+:LOG2_BITS];
    end
    o_adapt_cfg.floor = cfg_r[CFG_ADAPT_FLOOR][7:0];
    o_adapt_cfg.acq_updates = cfg_r[CFG_ADAPT_GEAR][15:0];
    o_adapt_cfg.settle_limit = cfg_r[CFG_ADAPT_SETTLE][15:0];
    o_adapt_cfg.settle_log2 = cfg_r[CFG_ADAPT_SETTLE][SETTLE_LOG2_LSB+:LOG2_BITS];
    o_adapt_cfg.holds_en = cfg_r[CFG_ADAPT_HOLDS][ADAPT_LOOPS-1:0];
    for (int loop = 0; loop < ADAPT_LOOPS; loop++) begin
      o_adapt_cfg.burst_log2[loop] = cfg_r[CFG_ADAPT_BURST][LOG2_BITS*loop+:LOG2_BITS];
      o_adapt_cfg.hold_log2[loop]  = cfg_r[CFG_ADAPT_HOLD][LOG2_BITS*loop+:LOG2_BITS];
    end

    // RESTART is a single-cycle action of an ADAPT_GEAR write
    o_adapt_cfg.restart = restart;

    // SNAPSHOT and CLEAR are single-cycle actions of a MON_CTRL write
    o_mon_cfg.en = mon_ctrl[0];
    o_mon_cfg.prbs_en = mon_ctrl[1];
    o_mon_cfg.snapshot = snapshot;
    o_mon_cfg.clear = mon_clear;
    o_mon_cfg.mse_log2 = mon_ctrl[11:8];
    o_mon_cfg.hist_shift = mon_ctrl[15:12];
    o_mon_cfg.lol_limit = cfg_r[CFG_MON_LOL];

    // START is a single-cycle action of a SEQ_CTRL write
    o_seq_cfg.start = start;
    o_seq_cfg.stop_on_timeout = seq_ctrl[1];
    o_seq_cfg.skip = seq_ctrl[SEQ_DONE_LSB+:SEQ_PHASES];
    o_seq_cfg.timeout = '0;
    for (int phase = 0; phase < SEQ_PHASES; phase++) begin
      o_seq_cfg.timeout[phase] = cfg_r[CFG_SEQ_TIMEOUT+phase][SEQ_TIMEOUT_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient set fields
  // ---------------------------------------------------------------------------
  // Registers of each field, in the order of set_field_e
  localparam int SET_FIELDS = int'(FIELD_MODE) + 1;
  localparam reg_e SHADOW_REGS[SET_FIELDS] = '{
      REG_FFE_TAP,
      REG_FFE_CURSOR,
      REG_DFE_TAP,
      REG_LEVELS,
      REG_THRESH,
      REG_ALPHA,
      REG_MODE
  };
  localparam reg_e ACTIVE_REGS[SET_FIELDS] = '{
      REG_ACT_FFE_TAP,
      REG_ACT_FFE_CURSOR,
      REG_ACT_DFE_TAP,
      REG_ACT_LEVELS,
      REG_ACT_THRESH,
      REG_ACT_ALPHA,
      REG_ACT_MODE
  };

  // The items assign a result instead of returning, because Verilator counts
  // no line coverage in a case item that ends in return.
  function automatic set_field_e set_field_of(reg_e id);
    set_field_e field;
    case (id)
      REG_FFE_CURSOR, REG_ACT_FFE_CURSOR: field = FIELD_FFE_CURSOR;
      REG_DFE_TAP, REG_ACT_DFE_TAP:       field = FIELD_DFE_TAP;
      REG_LEVELS, REG_ACT_LEVELS:         field = FIELD_LEVELS;
      REG_THRESH, REG_ACT_THRESH:         field = FIELD_THRESH;
      REG_ALPHA, REG_ACT_ALPHA:           field = FIELD_ALPHA;
      REG_MODE, REG_ACT_MODE:             field = FIELD_MODE;
      default:                            field = FIELD_FFE_TAP;
    endcase
    return field;
  endfunction

  function automatic word_t read_set(coef_set_t set, set_field_e field,
                                     logic [TAP_INDEX_BITS-1:0] tap_select);
    word_t value;
    value = '0;
    case (field)
      FIELD_FFE_TAP: begin
        for (int tap = 0; tap < FFE_TAPS; tap++) begin
          if (tap_select == TAP_INDEX_BITS'(tap)) value[COEF_BITS-1:0] = set.ffe_tap[tap];
        end
      end
      FIELD_FFE_CURSOR: value[CURSOR_BITS-1:0] = set.ffe_cursor;
      FIELD_DFE_TAP:    value[COEF_BITS-1:0] = set.dfe_tap;
      FIELD_LEVELS:     value[LEVELS*COEF_BITS-1:0] = set.level;
      FIELD_THRESH:     value[THRESHOLDS*COEF_BITS-1:0] = set.thresh;
      FIELD_ALPHA:      value[COEF_BITS-1:0] = set.alpha;
      FIELD_MODE: begin
        value[MODE_PRECODE_BIT] = set.precode_en;
        value[MODE_MLSE_EN_BIT] = set.mlse_en;
        value[MODE_THRESH_BIT]  = set.thresh_prog;
      end
      default:          ;
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow coefficient set
  // ---------------------------------------------------------------------------
  coef_set_t shadow_r;
  coef_set_t shadow_nxt;
  word_t     shadow_old;
  word_t     merged;
  cursor_t   cursor_written;

  // Fields are merged under the strobes with their own contents
  assign shadow_old     = read_set(shadow_r, set_field_of(sel.id), tap_index);
  assign merged         = (shadow_old & ~wmask) | (wdata & wmask);
  assign cursor_written = merged[CURSOR_BITS-1:0];

  always_comb begin
    shadow_nxt = shadow_r;
    if (write) begin
      case (sel.id)
        REG_FFE_TAP: begin
          for (int tap = 0; tap < FFE_TAPS; tap++) begin
            if (tap_index == TAP_INDEX_BITS'(tap)) shadow_nxt.ffe_tap[tap] = merged[COEF_BITS-1:0];
          end
        end
        REG_FFE_CURSOR: begin
          shadow_nxt.ffe_cursor = cursor_written > cursor_t'(CURSOR_MAX)
                                ? cursor_t'(CURSOR_MAX) : cursor_written;
        end
        REG_DFE_TAP: shadow_nxt.dfe_tap = merged[COEF_BITS-1:0];
        REG_LEVELS:  shadow_nxt.level = merged[LEVELS*COEF_BITS-1:0];
        REG_THRESH:  shadow_nxt.thresh = merged[THRESHOLDS*COEF_BITS-1:0];
        REG_ALPHA:   shadow_nxt.alpha = merged[COEF_BITS-1:0];
        REG_MODE: begin
          shadow_nxt.precode_en  = merged[MODE_PRECODE_BIT];
          shadow_nxt.mlse_en     = HAS_MLSE && merged[MODE_MLSE_EN_BIT];
          shadow_nxt.thresh_prog = merged[MODE_THRESH_BIT];
        end
        default:     ;
      endcase
    end

    // The sequencer's MLSE switch-on sets the bit over any MODE write
    if (HAS_MLSE && i_seq_drive.mlse_on) begin
      shadow_nxt.mlse_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= RESET_SET;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  assign o_shadow_set = shadow_r;

  // ---------------------------------------------------------------------------
  // Commit pulse
  // ---------------------------------------------------------------------------
  logic        commit_hit;
  logic        commit_r;
  group_mask_t commit_mask_r;

  assign commit_hit = write && strobe.id[REG_COMMIT] && wmask[0] && wdata[GROUPS-1:0] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r      <= 1'b0;
      commit_mask_r <= '0;
    end else begin
      commit_r      <= commit_hit;
      commit_mask_r <= commit_hit ? wdata[GROUPS-1:0] : '0;
    end
  end

  // The switch-on commits MODE in the cycle that an APB commit of the same
  // access cycle would take, and joins its groups when both come together
  logic switch_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_on_r <= 1'b0;
    end else begin
      switch_on_r <= HAS_MLSE && i_seq_drive.mlse_on;
    end
  end

  assign o_commit      = commit_r || switch_on_r;
  assign o_commit_mask = commit_mask_r | (switch_on_r ? group_mask_t'(1 << GROUP_MODE) : '0);

  // ---------------------------------------------------------------------------
  // Trims and residues
  // ---------------------------------------------------------------------------
  // The trim registers drive the trim ports and hold the codes in force. They
  // follow a loop one cycle behind its own outputs, so a loop's trim update
  // reaches the port a cycle later than its residue would, and the loops
  // delay their residue changes by one more cycle to match. Each field sits
  // in one byte lane, so its lane strobe decides the write.
  trim_t       [INTERLEAVES-1:0] trim_offset_r;
  trim_t       [INTERLEAVES-1:0] trim_gain_r;
  trim_t       [INTERLEAVES-1:0] trim_delay_r;
  res_offset_t [INTERLEAVES-1:0] res_offset_r;
  res_gain_t   [INTERLEAVES-1:0] res_gain_r;
  logic                          owned_offset_r;
  logic                          owned_gain_r;
  logic                          owned_delay_r;
  logic                          takes_offset;
  logic                          takes_gain;
  logic                          takes_delay;

  // The fields still follow a loop in the cycle after its enable clears,
  // because an update of its last live cycle is on its outputs only then
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_offset_r <= 1'b0;
      owned_gain_r   <= 1'b0;
      owned_delay_r  <= 1'b0;
    end else begin
      owned_offset_r <= owns_offset;
      owned_gain_r   <= owns_gain;
      owned_delay_r  <= owns_delay;
    end
  end

  assign takes_offset = owns_offset || owned_offset_r;
  assign takes_gain   = owns_gain || owned_gain_r;
  assign takes_delay  = owns_delay || owned_delay_r;

  // A residue change from a loop lands here in its own cycle, also after the
  // loop is disabled. A TRIM or RES write cancels the changes of its
  // interleave in the fields it writes. This register file drops a change
  // that lands in the write's own cycle, and the loops drop the later ones
  // from the registered cancel.
  localparam int LAND_INDEX_BITS = gbk_cal_pkg::LAND_INDEX_BITS;

  logic                                       cancel_offset;
  logic                                       cancel_gain;
  logic                     [INTERLEAVES-1:0] land_offset;
  logic                     [INTERLEAVES-1:0] land_gain;
  gbk_cal_pkg::land_index_t                   cancel_index;
  gbk_cal_pkg::res_cancel_t                   res_cancel_r;

  assign cancel_offset = !owns_offset && (write_id == REG_TRIM && wmask[TRIM_OFFSET_LSB]
                                       || write_id == REG_RES && wmask[RES_OFFSET_LSB]);
  assign cancel_gain = !owns_gain && (write_id == REG_TRIM && wmask[TRIM_GAIN_LSB]
                                   || write_id == REG_RES && wmask[RES_GAIN_LSB]);

  always_comb begin
    cancel_index = '0;
    cancel_index[ILV_INDEX_BITS-1:0] = ilv_index;
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      land_offset[k] = i_cal_res_land.offset && i_cal_res_land.index == LAND_INDEX_BITS'(k)
                     && !(cancel_offset && ilv_index == ILV_INDEX_BITS'(k));
      land_gain[k] = i_cal_res_land.gain && i_cal_res_land.index == LAND_INDEX_BITS'(k)
                   && !(cancel_gain && ilv_index == ILV_INDEX_BITS'(k));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_cancel_r <= '0;
    end else begin
      res_cancel_r.offset <= cancel_offset;
      res_cancel_r.gain   <= cancel_gain;
      res_cancel_r.index  <= cancel_index;
    end
  end

  assign o_cal_res_cancel = res_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_offset_r <= '0;
      trim_gain_r   <= '0;
      trim_delay_r  <= '0;
      res_offset_r  <= '0;
      res_gain_r    <= '0;
    end else begin
      if (takes_offset) begin
        trim_offset_r <= i_cal_trim_offset;
        res_offset_r  <= i_cal_res_offset;
      end
      if (takes_gain) begin
        trim_gain_r <= i_cal_trim_gain;
        res_gain_r  <= i_cal_res_gain;
      end
      if (takes_delay) begin
        trim_delay_r <= i_cal_trim_delay;
      end
      for (int k = 0; k < INTERLEAVES; k++) begin
        if (land_offset[k]) res_offset_r[k] <= i_cal_res_land.res_offset;
        if (land_gain[k]) res_gain_r[k] <= i_cal_res_land.res_gain;
      end
      if (write_id == REG_TRIM) begin
        if (!owns_offset) begin
          if (wmask[TRIM_OFFSET_LSB]) trim_offset_r[ilv_index] <= wdata[TRIM_OFFSET_LSB+:TRIM_BITS];
        end
        if (!owns_gain) begin
          if (wmask[TRIM_GAIN_LSB]) trim_gain_r[ilv_index] <= wdata[TRIM_GAIN_LSB+:TRIM_BITS];
        end
        if (!owns_delay) begin
          if (wmask[TRIM_DELAY_LSB]) trim_delay_r[ilv_index] <= wdata[TRIM_DELAY_LSB+:TRIM_BITS];
        end
      end
      if (write_id == REG_RES) begin
        if (!owns_offset) begin
          if (wmask[RES_OFFSET_LSB])
            res_offset_r[ilv_index] <= wdata[RES_OFFSET_LSB+:RES_OFFSET_BITS];
        end
        if (!owns_gain) begin
          if (wmask[RES_GAIN_LSB]) res_gain_r[ilv_index] <= wdata[RES_GAIN_LSB+:RES_GAIN_BITS];
        end
      end
    end
  end

  // While a loop is enabled its live residues drive the correction and the
  // reads. Residues stay inside the block, so they need no output register.
  res_offset_t [INTERLEAVES-1:0] res_offset_live;
  res_gain_t   [INTERLEAVES-1:0] res_gain_live;

  assign res_offset_live    = takes_offset ? i_cal_res_offset : res_offset_r;
  assign res_gain_live      = takes_gain ? i_cal_res_gain : res_gain_r;

  assign o_trim_offset      = trim_offset_r;
  assign o_trim_gain        = trim_gain_r;
  assign o_trim_delay       = trim_delay_r;
  assign o_res_offset       = res_offset_live;
  assign o_res_gain         = res_gain_live;
  assign o_held_trim_offset = trim_offset_r;
  assign o_held_trim_gain   = trim_gain_r;
  assign o_held_res_offset  = res_offset_r;
  assign o_held_res_gain    = res_gain_r;

  // ---------------------------------------------------------------------------
  // Sticky status
  // ---------------------------------------------------------------------------
  // A clear and a new event on one bit in the same cycle leave the bit set.
  logic [INTERLEAVES-1:0] clip_r;
  logic [INTERLEAVES-1:0] clip_clear;
  logic [ IRQ_CAUSES-1:0] irq_status_r;
  logic [ IRQ_CAUSES-1:0] irq_set;
  logic [ IRQ_CAUSES-1:0] irq_clear;
  logic [  CAL_LOOPS-1:0] cal_sat_r;
  logic                   cdr_sat_r;
  logic                   cdr_slip_r;
  logic                   cdr_sum_sat_r;
  logic                   cdr_steps_sat_r;
  logic                   adapt_limit_r;

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      clip_clear[k] = write_id == REG_CLIP
                   && sel.index == REG_INDEX_BITS'(k / CLIP_WORD_BITS)
                   && clear[k % CLIP_WORD_BITS];
    end
  end

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_CLIP]        = |i_clip;
    irq_set[IRQ_CAL_SAT]     = |cal_status.saturated;
    irq_set[IRQ_ADAPT_SAT]   = adapt_status.limit_reached;
    irq_set[IRQ_CDR_SAT]     = cdr_status.freq_saturated;
    irq_set[IRQ_SEQ_TIMEOUT] = seq_status.timeout_event;
    irq_set[IRQ_SEQ_DONE]    = seq_status.done_event;
    irq_set[IRQ_LOL]         = mon_view.lol_detected;
    irq_set[IRQ_PRBS_ERR]    = mon_view.prbs_error;
    irq_set[IRQ_MON_SAT]     = mon_view.counter_saturated;
  end

  assign irq_clear = write_id == REG_IRQ_STATUS ? clear[IRQ_CAUSES-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_r        <= '0;
      irq_status_r  <= '0;
      cal_sat_r     <= '0;
      cdr_sat_r     <= 1'b0;
      adapt_limit_r <= 1'b0;
    end else begin
      clip_r <= (clip_r & ~clip_clear) | i_clip;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;

      cal_sat_r     <= (cal_sat_r & ~(write_id == REG_CAL_STATUS ? clear[CAL_SAT_LSB+:CAL_LOOPS] : '0))
                     | cal_status.saturated;
      cdr_sat_r     <= (cdr_sat_r && !(write_id == REG_CDR_STATUS && clear[CDR_SAT_BIT]))
                     || cdr_status.freq_saturated;
      adapt_limit_r <= (adapt_limit_r && !(write_id == REG_ADAPT_STATUS && clear[ADAPT_LIMIT_BIT]))
                     || adapt_status.limit_reached;
    end
  end

  // CDR slip and window sum saturation, sticky
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cdr_slip_r      <= 1'b0;
      cdr_sum_sat_r   <= 1'b0;
      cdr_steps_sat_r <= 1'b0;
    end else begin
      cdr_slip_r <= (cdr_slip_r && !(write_id == REG_CDR_STATUS && clear[CDR_SLIP_BIT]))
          || i_cdr_events.slip;
      cdr_sum_sat_r <= (cdr_sum_sat_r && !(write_id == REG_CDR_STATUS && clear[CDR_SUM_SAT_BIT]))
          || i_cdr_events.sum_saturated;
      cdr_steps_sat_r <= (cdr_steps_sat_r && !(write_id == REG_CDR_STATUS && clear[CDR_STEPS_SAT_BIT]))
          || i_cdr_events.steps_saturated;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status_r & cfg_r[CFG_IRQ_ENABLE][IRQ_CAUSES-1:0]);
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Read contents
  // ---------------------------------------------------------------------------
  // What a read of each register returns, array entries at the read index
  // taken from the setup-phase address. Plain registers are read through
  // their own hits below.
  localparam word_t CAP_VALUE = {16'(SYMBOLS), 14'd0, HAS_MONITOR, HAS_MLSE};

  logic  [ILV_INDEX_BITS-1:0] read_ilv;
  logic  [TAP_INDEX_BITS-1:0] read_tap;
  word_t                      contents    [ REG_IDS];
  word_t                      cfg_contents[CFG_REGS];

  assign read_ilv = read_index[ILV_INDEX_BITS-1:0];
  assign read_tap = read_index[TAP_INDEX_BITS-1:0];

  always_comb begin
    for (int index = 0; index < CFG_REGS; index++) begin
      cfg_contents[index] = cfg_r[index];
    end
    cfg_contents[CFG_PI_CODE] = word_t'(i_pi_code_live);
  end

  always_comb begin
    for (int id = 0; id < REG_IDS; id++) begin
      contents[id] = '0;
    end

    contents[REG_ID] = ID_VALUE;
    contents[REG_CAP] = CAP_VALUE;
    contents[REG_SET_ID][SET_ID_BITS-1:0] = i_active_set_id;
    contents[REG_STATUS][0] = i_soft_rst;
    contents[REG_STATUS][1] = seq_status.busy;
    contents[REG_STATUS][2] = seq_status.done;
    contents[REG_STATUS][3] = cdr_status.locked;
    contents[REG_STATUS][4] = mon_view.loss_of_lock;
    contents[REG_IRQ_STATUS][IRQ_CAUSES-1:0] = irq_status_r;

    // Shadow and active sets
    for (int field = 0; field < SET_FIELDS; field++) begin
      contents[SHADOW_REGS[field]] = read_set(shadow_r, set_field_e'(field), read_tap);
      contents[ACTIVE_REGS[field]] = read_set(i_active_set, set_field_e'(field), read_tap);
    end

    // Calibration, CDR and adaptation status
    contents[REG_CAL_STATUS][CAL_LOOPS-1:0] = cal_status.settled;
    contents[REG_CAL_STATUS][CAL_LOOPS] = cal_status.discarded;
    contents[REG_CAL_STATUS][CAL_SAT_LSB+:CAL_LOOPS] = cal_sat_r;
    contents[REG_CDR_PHASE][15:0] = cdr_status.phase;
    contents[REG_CDR_FREQ][23:0] = cdr_status.freq;
    contents[REG_CDR_STATUS][0] = cdr_status.locked;
    contents[REG_CDR_STATUS][1] = cdr_status.searching;
    contents[REG_CDR_STATUS][2] = cdr_status.settled;
    contents[REG_CDR_STATUS][CDR_SAT_BIT] = cdr_sat_r;
    contents[REG_CDR_STATUS][CDR_SLIP_BIT] = cdr_slip_r;
    contents[REG_CDR_STATUS][CDR_SUM_SAT_BIT] = cdr_sum_sat_r;
    contents[REG_CDR_STATUS][CDR_STEPS_SAT_BIT] = cdr_steps_sat_r;
    contents[REG_ADAPT_STATUS][15:0] = adapt_status.updates;
    contents[REG_ADAPT_STATUS][ADAPT_LIMIT_BIT] = adapt_limit_r;
    contents[REG_ADAPT_STATUS][ADAPT_TRACKING_LSB+:ADAPT_LOOPS] = adapt_status.tracking;
    contents[REG_ADAPT_STATUS][ADAPT_SETTLED_LSB+:ADAPT_LOOPS] = adapt_status.settled;
    contents[REG_ADAPT_PHASE][ADAPT_LOOPS-1:0] = adapt_status.in_burst;
    contents[REG_ADAPT_PHASE][ADAPT_LOOPS+:ADAPT_LOOPS] = adapt_status.in_hold;

    // Link monitor
    contents[REG_MON_MSE] = mon_view.mse;
    contents[REG_MON_STATUS][0] = mon_view.prbs_sync;
    contents[REG_MON_STATUS][1] = mon_view.loss_of_lock;
    contents[REG_MON_BITS_LO] = mon_view.bits_checked[31:0];
    contents[REG_MON_BITS_HI][15:0] = mon_view.bits_checked[COUNTER_BITS-1:32];
    contents[REG_MON_BERR_LO] = mon_view.bit_errors[31:0];
    contents[REG_MON_BERR_HI][15:0] = mon_view.bit_errors[COUNTER_BITS-1:32];
    contents[REG_MON_SERR_LO] = mon_view.symbol_errors[31:0];
    contents[REG_MON_SERR_HI][15:0] = mon_view.symbol_errors[COUNTER_BITS-1:32];
    contents[REG_MON_HIST][HIST_BITS-1:0] = mon_view.hist[read_index];

    // Sequencer
    contents[REG_SEQ_STATUS][2:0] = seq_status.phase;
    contents[REG_SEQ_STATUS][3] = seq_status.busy;
    contents[REG_SEQ_STATUS][4] = seq_status.done;
    contents[REG_SEQ_STATUS][SEQ_DONE_LSB+:SEQ_PHASES] = seq_status.completed;
    contents[REG_SEQ_STATUS][SEQ_TIMEOUT_LSB+:SEQ_PHASES] = seq_status.timed_out;

    // Per-interleave arrays
    contents[REG_TRIM][TRIM_OFFSET_LSB+:TRIM_BITS] = trim_offset_r[read_ilv];
    contents[REG_TRIM][TRIM_GAIN_LSB+:TRIM_BITS] = trim_gain_r[read_ilv];
    contents[REG_TRIM][TRIM_DELAY_LSB+:TRIM_BITS] = trim_delay_r[read_ilv];
    contents[REG_RES][RES_OFFSET_LSB+:RES_OFFSET_BITS] = res_offset_live[read_ilv];
    contents[REG_RES][RES_GAIN_LSB+:RES_GAIN_BITS] = res_gain_live[read_ilv];
    for (int k = 0; k < INTERLEAVES; k++) begin
      if (read_index == REG_INDEX_BITS'(k / CLIP_WORD_BITS)) begin
        contents[REG_CLIP][k%CLIP_WORD_BITS] = clip_r[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  // Each register's contents are gated by its hit and the results ORed, so
  // the mux adds an OR tree to the address compare. An unmapped address
  // reads zero.
  function automatic word_t gate(logic hit, word_t value);
    return {APB_DATA_BITS{hit}} & value;
  endfunction

  always_comb begin
    rdata = '0;
    for (int id = 0; id < REG_IDS; id++) begin
      rdata |= gate(read_hits.id[id], contents[id]);
    end
    for (int index = 0; index < CFG_REGS; index++) begin
      rdata |= gate(read_hits.cfg[index], cfg_contents[index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset contents
  // ---------------------------------------------------------------------------
  // What a read returns when its access phase is held through a hard reset.
  // Every other register and status field reads zero after a hard reset.
  function automatic word_t cfg_reset_read(int index);
    if (index == CFG_PI_CODE || (cfg_is_monitor(index) && !HAS_MONITOR)) return '0;
    return cfg_spec(index, SYMBOLS).reset;
  endfunction

  word_t reset_contents[REG_IDS];

  always_comb begin
    for (int id = 0; id < REG_IDS; id++) begin
      reset_contents[id] = '0;
    end

    reset_contents[REG_ID]  = ID_VALUE;
    reset_contents[REG_CAP] = CAP_VALUE;
    for (int field = 0; field < SET_FIELDS; field++) begin
      reset_contents[SHADOW_REGS[field]] = read_set(RESET_SET, set_field_e'(field), read_tap);
      reset_contents[ACTIVE_REGS[field]] = read_set(RESET_SET, set_field_e'(field), read_tap);
    end
  end

  always_comb begin
    reset_rdata = '0;
    for (int id = 0; id < REG_IDS; id++) begin
      reset_rdata |= gate(read_hits.id[id], reset_contents[id]);
    end
    for (int index = 0; index < CFG_REGS; index++) begin
      reset_rdata |= gate(read_hits.cfg[index], cfg_reset_read(index));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |=> !commit_r);

  a_commit_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit == (o_commit_mask != '0));

  a_cursor_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    shadow_r.ffe_cursor <= cursor_t'(CURSOR_MAX)
  );

  a_window_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    cfg_r[CFG_CAL_WINDOW][WIN_LOG2_LSB+:LOG2_BITS] >= LOG2_BITS'(WIN_LOG2_MIN)
    && cfg_r[CFG_CAL_WINDOW][SUB_LOG2_LSB+:LOG2_BITS] >= LOG2_BITS'(SUB_LOG2_MIN)
    && cfg_r[CFG_CAL_WINDOW][SUB_LOG2_LSB+:LOG2_BITS]
       <= cfg_r[CFG_CAL_WINDOW][WIN_LOG2_LSB+:LOG2_BITS]
  );

  // The actions of the strobes are those of the encoded select
  localparam logic [REG_INDEX_BITS-1:0] GEAR_INDEX = REG_INDEX_BITS'(CFG_ADAPT_GEAR);
  localparam logic [REG_INDEX_BITS-1:0] MON_INDEX = REG_INDEX_BITS'(CFG_MON_CTRL);
  localparam logic [REG_INDEX_BITS-1:0] SEQ_INDEX = REG_INDEX_BITS'(CFG_SEQ_CTRL);

  function automatic logic access_hits(logic [REG_INDEX_BITS-1:0] index);
    return write_id == REG_CFG && sel.index == index;
  endfunction

  logic gear_access;
  logic mon_access;
  logic seq_access;

  assign gear_access = access_hits(GEAR_INDEX);
  assign mon_access  = access_hits(MON_INDEX) && HAS_MONITOR;
  assign seq_access  = access_hits(SEQ_INDEX);

  function automatic logic [CFG_REGS-1:0] cfg_access_hits();
    logic [CFG_REGS-1:0] hits;
    for (int index = 0; index < CFG_REGS; index++) begin
      hits[index] = access_hits(REG_INDEX_BITS'(index));
    end
    return hits;
  endfunction

  a_cfg_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write |-> strobe.cfg == cfg_access_hits());

  a_restart_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_adapt_cfg.restart == (gear_access ? clear[RESTART_LSB+:ADAPT_LOOPS] : '0));

  a_snapshot_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mon_cfg.snapshot == (mon_access && clear[2]));

  a_clear_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_mon_cfg.clear == (mon_access && clear[3]));

  a_start_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_seq_cfg.start == (seq_access && clear[0]));

  a_no_mlse_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HAS_MLSE || !shadow_r.mlse_en);

  // A trim port moves only to follow its loop or a hand write
  logic trim_write;

  assign trim_write = write_id == REG_TRIM;

  a_offset_trims_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !takes_offset && !trim_write |=> $stable(
      o_trim_offset
  ));

  a_gain_trims_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !takes_gain && !trim_write |=> $stable(
      o_trim_gain
  ));

  a_delay_trims_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !takes_delay && !trim_write |=> $stable(
      o_trim_delay
  ));

  // A residue moves only to follow its loop, at a landing or by a hand write
  logic res_write;

  assign res_write = write_id == REG_RES;

  a_offset_residues_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !takes_offset && !res_write && land_offset == '0 |=> $stable(
      o_res_offset
  ));

  a_gain_residues_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !takes_gain && !res_write && land_gain == '0 |=> $stable(
      o_res_gain
  ));

  // At an enable the loop starts from the codes in force
  a_offset_enable_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   owns_offset && !owned_offset_r |-> i_cal_trim_offset == trim_offset_r);

  a_gain_enable_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   owns_gain && !owned_gain_r |-> i_cal_trim_gain == trim_gain_r);

  // No unknown value leaves the block after reset
  logic apb_known;
  logic control_known;
  logic trims_known;
  logic residues_known;
  logic outputs_known;

  assign apb_known = !$isunknown({o_prdata, o_pready, o_pslverr});
  assign control_known = !$isunknown(
      {o_soft_rst_request, o_shadow_set, o_commit, o_commit_mask, o_irq}
  );
  assign trims_known = !$isunknown({o_trim_offset, o_trim_gain, o_trim_delay, o_cdr_cfg});
  assign residues_known = !$isunknown({o_res_offset, o_res_gain});
  assign outputs_known = apb_known && control_known && trims_known && residues_known;

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outputs_known);
`endif

endmodule
