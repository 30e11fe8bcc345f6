// =============================================================================
// gbk_top.sv : Grosbeak-RXDSP receive DSP top level
// =============================================================================

module gbk_top
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_pkg::res_land_t;
  import gbk_cal_pkg::res_cancel_t;
#(
    parameter int SYMBOLS     = 128,
    parameter bit HAS_MLSE    = 1'b1,
    parameter bit HAS_MONITOR = 1'b1,

    localparam int INTERLEAVES = SYMBOLS / 2,
    localparam int LATENCY     = HAS_MLSE ? LATENCY_MLSE : LATENCY_BASE
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC word
    input logic                        i_adc_valid,
    input logic [SYMBOLS*ADC_BITS-1:0] i_adc_data,

    // Trim DACs, one field per interleave
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_offset,
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_gain,
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_delay,

    // Phase interpolator
    output logic [PI_BITS-1:0] o_pi_code,

    // PCS symbols
    output logic                        o_sym_valid,
    output logic [SYMBOLS*DEC_BITS-1:0] o_sym_data,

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

    output logic o_irq
);

  // ---------------------------------------------------------------------------
  // Soft reset copies
  // ---------------------------------------------------------------------------
  logic                   soft_rst_request;
  logic [SOFT_LEAVES-1:0] soft_rst;

  gbk_soft_reset u_soft_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (soft_rst_request),
      .o_soft_rst(soft_rst)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  coef_set_t                       shadow_set;
  logic                            commit;
  group_mask_t                     commit_mask;
  coef_set_t                       active_set;
  set_id_t                         active_set_id;
  trim_t         [INTERLEAVES-1:0] trim_offset;
  trim_t         [INTERLEAVES-1:0] trim_gain;
  trim_t         [INTERLEAVES-1:0] trim_delay;
  res_offset_t   [INTERLEAVES-1:0] res_offset;
  res_gain_t     [INTERLEAVES-1:0] res_gain;
  trim_t         [INTERLEAVES-1:0] held_trim_offset;
  trim_t         [INTERLEAVES-1:0] held_trim_gain;
  res_offset_t   [INTERLEAVES-1:0] held_res_offset;
  res_gain_t     [INTERLEAVES-1:0] held_res_gain;
  trim_t         [INTERLEAVES-1:0] cal_trim_offset;
  trim_t         [INTERLEAVES-1:0] cal_trim_gain;
  trim_t         [INTERLEAVES-1:0] cal_trim_delay;
  res_offset_t   [INTERLEAVES-1:0] cal_res_offset;
  res_gain_t     [INTERLEAVES-1:0] cal_res_gain;
  pi_code_t                        pi_code;
  logic          [INTERLEAVES-1:0] clip;
  cal_cfg_t                        cal_cfg;
  cdr_cfg_t                        cdr_cfg;
  adapt_cfg_t                      adapt_cfg;
  mon_cfg_t                        mon_cfg;
  seq_cfg_t                        seq_cfg;
  cal_status_t                     cal_status;
  cdr_status_t                     cdr_status;
  cdr_events_t                     cdr_events;
  adapt_status_t                   adapt_status;
  mon_status_t                     mon_status;
  seq_status_t                     seq_status;
  seq_drive_t                      seq_drive;
  res_land_t                       cal_res_land;
  res_cancel_t                     cal_res_cancel;

  gbk_regs #(
      .SYMBOLS    (SYMBOLS),
      .HAS_MLSE   (HAS_MLSE),
      .HAS_MONITOR(HAS_MONITOR)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_soft_rst_request(soft_rst_request),
      .i_soft_rst        (soft_rst[SOFT_REGS]),
      .o_shadow_set      (shadow_set),
      .o_commit          (commit),
      .o_commit_mask     (commit_mask),
      .i_active_set      (active_set),
      .i_active_set_id   (active_set_id),
      .o_trim_offset     (trim_offset),
      .o_trim_gain       (trim_gain),
      .o_trim_delay      (trim_delay),
      .o_res_offset      (res_offset),
      .o_res_gain        (res_gain),
      .i_clip            (clip),
      .o_held_trim_offset(held_trim_offset),
      .o_held_trim_gain  (held_trim_gain),
      .o_held_res_offset (held_res_offset),
      .o_held_res_gain   (held_res_gain),
      .i_cal_trim_offset (cal_trim_offset),
      .i_cal_trim_gain   (cal_trim_gain),
      .i_cal_trim_delay  (cal_trim_delay),
      .i_cal_res_offset  (cal_res_offset),
      .i_cal_res_gain    (cal_res_gain),
      .i_pi_code_live    (pi_code),
      .i_cal_res_land    (cal_res_land),
      .o_cal_res_cancel  (cal_res_cancel),
      .o_cal_cfg         (cal_cfg),
      .o_cdr_cfg         (cdr_cfg),
      .o_adapt_cfg       (adapt_cfg),
      .o_mon_cfg         (mon_cfg),
      .o_seq_cfg         (seq_cfg),
      .i_cal_status      (cal_status),
      .i_cdr_status      (cdr_status),
      .i_cdr_events      (cdr_events),
      .i_adapt_status    (adapt_status),
      .i_mon_status      (mon_status),
      .i_seq_status      (seq_status),
      .i_seq_drive       (seq_drive),
      .o_irq             (o_irq)
  );

  assign o_trim_offset = trim_offset;
  assign o_trim_gain   = trim_gain;
  assign o_trim_delay  = trim_delay;
  assign o_pi_code     = pi_code;

  // ---------------------------------------------------------------------------
  // Coefficient bank
  // ---------------------------------------------------------------------------
  ffe_set_t    ffe_set;
  dfe_set_t    dfe_set;
  dfe_set_t    dfe_set_ahead;
  mlse_set_t   mlse_set;
  sym_set_t    sym_set;
  logic        adapt_update;
  group_mask_t adapt_update_mask;
  coef_set_t   adapt_update_set;

  gbk_coef #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_coef (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_set   (shadow_set),
      .i_commit       (commit),
      .i_commit_mask  (commit_mask),
      .i_update       (adapt_update),
      .i_update_mask  (adapt_update_mask),
      .i_update_set   (adapt_update_set),
      .o_active_set   (active_set),
      .o_active_set_id(active_set_id),
      .o_ffe_set      (ffe_set),
      .o_dfe_set      (dfe_set),
      .o_dfe_set_ahead(dfe_set_ahead),
      .o_mlse_set     (mlse_set),
      .o_sym_set      (sym_set)
  );

  // ---------------------------------------------------------------------------
  // Sample alignment
  // ---------------------------------------------------------------------------
  logic                  align_valid;
  sample_t [SYMBOLS-1:0] align_sample;

  gbk_align #(
      .SYMBOLS(SYMBOLS)
  ) u_align (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (soft_rst[SOFT_ALIGN]),
      .i_adc_valid(i_adc_valid),
      .i_adc_data (i_adc_data),
      .o_valid    (align_valid),
      .o_sample   (align_sample),
      .o_clip     (clip)
  );

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  logic                  corr_valid;
  sample_t [SYMBOLS-1:0] corr_sample;

  gbk_corr #(
      .SYMBOLS(SYMBOLS)
  ) u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (soft_rst[SOFT_CORR]),
      .i_valid     (align_valid),
      .i_sample    (align_sample),
      .i_res_offset(res_offset),
      .i_res_gain  (res_gain),
      .o_valid     (corr_valid),
      .o_sample    (corr_sample)
  );

  // ---------------------------------------------------------------------------
  // FFE
  // ---------------------------------------------------------------------------
  logic                  ffe_valid;
  sample_t [SYMBOLS-1:0] ffe_y;
  sample_t [SYMBOLS-1:0] ffe_y_mlse;

  gbk_ffe #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_ffe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst[SOFT_FFE]),
      .i_valid   (corr_valid),
      .i_sample  (corr_sample),
      .i_set     (ffe_set),
      .o_valid   (ffe_valid),
      .o_y       (ffe_y),
      .o_y_mlse  (ffe_y_mlse)
  );

  // ---------------------------------------------------------------------------
  // DFE
  // ---------------------------------------------------------------------------
  logic               dfe_valid;
  dec_t [SYMBOLS-1:0] dfe_dec;

  gbk_dfe #(
      .SYMBOLS(SYMBOLS)
  ) u_dfe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst[SOFT_DFE]),
      .i_valid   (ffe_valid),
      .i_y       (ffe_y),
      .i_set     (dfe_set),
      .o_valid   (dfe_valid),
      .o_dec     (dfe_dec)
  );

  // FFE outputs and slicer set beside their decisions, for the estimators,
  // adaptation and the monitor
  localparam int DEC_DELAY = STAGE_SYMOUT - STAGE_DFE;

  logic                   dec_y_valid;
  sample_t  [SYMBOLS-1:0] dec_y;
  dfe_set_t               dec_set;

  gbk_delay #(
      .WIDTH(SYMBOLS * SAMPLE_BITS + $bits(dfe_set_t)),
      .DEPTH(DEC_DELAY)
  ) u_dec_y_delay (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst[SOFT_DEC_Y_DELAY]),
      .i_valid   (ffe_valid),
      .i_data    ({ffe_y, dfe_set}),
      .o_valid   (dec_y_valid),
      .o_data    ({dec_y, dec_set})
  );

  // ---------------------------------------------------------------------------
  // MLSE slot
  // ---------------------------------------------------------------------------
  // The DFE decisions are delayed to the detector's output cycle, so that
  // the latency is the same with the detector enabled or not.
  logic               sel_valid;
  dec_t [SYMBOLS-1:0] sel_dfe_dec;
  dec_t [SYMBOLS-1:0] sel_mlse_dec;
  dec_t [SYMBOLS-1:0] sel_dec;

  if (HAS_MLSE) begin : g_mlse
    logic               dfe_late_valid;
    dec_t [SYMBOLS-1:0] dfe_late_dec;
    logic               mlse_valid;
    dec_t [SYMBOLS-1:0] mlse_dec;

    gbk_delay #(
        .WIDTH(SYMBOLS * DEC_BITS),
        .DEPTH(MLSE_EXTRA)
    ) u_dec_delay (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_soft_rst(soft_rst[SOFT_DEC_DELAY]),
        .i_valid   (dfe_valid),
        .i_data    (dfe_dec),
        .o_valid   (dfe_late_valid),
        .o_data    (dfe_late_dec)
    );

    gbk_mlse #(
        .SYMBOLS(SYMBOLS)
    ) u_mlse (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_soft_rst(soft_rst[SOFT_MLSE]),
        .i_valid   (ffe_valid),
        .i_y       (ffe_y_mlse),
        .i_set     (mlse_set),
        .o_valid   (mlse_valid),
        .o_dec     (mlse_dec)
    );

    assign sel_valid    = dfe_late_valid;
    assign sel_dfe_dec  = dfe_late_dec;
    assign sel_mlse_dec = mlse_dec;

    logic unused_mlse_valid;
    assign unused_mlse_valid = mlse_valid;
  end else begin : g_no_mlse
    assign sel_valid    = dfe_valid;
    assign sel_dfe_dec  = dfe_dec;
    assign sel_mlse_dec = '0;

    logic unused_mlse_inputs;
    assign unused_mlse_inputs = ^{
      mlse_set, ffe_y_mlse, soft_rst[SOFT_DEC_DELAY], soft_rst[SOFT_MLSE]
    };
  end

  // ---------------------------------------------------------------------------
  // Symbol output
  // ---------------------------------------------------------------------------
  gbk_symout #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_symout (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (soft_rst[SOFT_SYMOUT]),
      .i_valid    (sel_valid),
      .i_dfe_dec  (sel_dfe_dec),
      .i_mlse_dec (sel_mlse_dec),
      .i_set      (sym_set),
      .o_dec      (sel_dec),
      .o_sym_valid(o_sym_valid),
      .o_sym_data (o_sym_data)
  );

  // ---------------------------------------------------------------------------
  // Offset and gain estimators
  // ---------------------------------------------------------------------------
  logic                         win_word;
  logic                         win_close;
  logic                         win_keep;
  gbk_cal_pkg::win_log2_t       win_log2;
  logic                   [1:0] og_settled;
  logic                   [1:0] og_saturated;
  logic                         og_discarded;

  gbk_cal_og #(
      .SYMBOLS(SYMBOLS)
  ) u_cal_og (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (soft_rst[SOFT_CAL_OG]),
      .i_cfg        (cal_cfg),
      .i_valid      (corr_valid),
      .i_sample     (corr_sample),
      .i_clip       (clip),
      .i_trim_offset(held_trim_offset),
      .i_trim_gain  (held_trim_gain),
      .i_res_offset (held_res_offset),
      .i_res_gain   (held_res_gain),
      .o_trim_offset(cal_trim_offset),
      .o_trim_gain  (cal_trim_gain),
      .o_res_offset (cal_res_offset),
      .o_res_gain   (cal_res_gain),
      .o_res_land   (cal_res_land),
      .i_res_cancel (cal_res_cancel),
      .o_win_word   (win_word),
      .o_win_close  (win_close),
      .o_win_keep   (win_keep),
      .o_win_log2   (win_log2),
      .o_settled    (og_settled),
      .o_saturated  (og_saturated),
      .o_discarded  (og_discarded)
  );

  // ---------------------------------------------------------------------------
  // Skew estimator
  // ---------------------------------------------------------------------------
  logic skew_settled;
  logic skew_saturated;

  // The decision-directed skew form needs CDR lock only, so the adaptation
  // activity is not used here
  logic adapt_active;
  logic unused_adapt_active;
  assign unused_adapt_active = adapt_active;

  gbk_cal_skew #(
      .SYMBOLS(SYMBOLS)
  ) u_cal_skew (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (soft_rst[SOFT_CAL_SKEW]),
      .i_cfg        (cal_cfg),
      .i_valid      (corr_valid),
      .i_clip       (clip),
      .i_dec_valid  (dfe_valid),
      .i_dec        (dfe_dec),
      .i_dec_y      (dec_y),
      .i_dec_set    (dec_set),
      .i_win_word   (win_word),
      .i_win_close  (win_close),
      .i_win_keep   (win_keep),
      .i_win_log2   (win_log2),
      .i_ofs_settled(og_settled[0]),
      .i_cdr_locked (cdr_status.locked),
      .i_cdr_freq   (cdr_status.freq),
      .i_trim_delay (trim_delay),
      .o_trim_delay (cal_trim_delay),
      .o_settled    (skew_settled),
      .o_saturated  (skew_saturated)
  );

  assign cal_status.settled   = {skew_settled, og_settled};
  assign cal_status.discarded = og_discarded;
  assign cal_status.saturated = {skew_saturated, og_saturated};

  // ---------------------------------------------------------------------------
  // CDR
  // ---------------------------------------------------------------------------
  gbk_cdr #(
      .SYMBOLS(SYMBOLS)
  ) u_cdr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (soft_rst[SOFT_CDR]),
      .i_cfg      (cdr_cfg),
      .i_valid    (ffe_valid),
      .i_y        (ffe_y),
      .i_set      (dfe_set),
      .i_set_ahead(dfe_set_ahead),
      .o_pi_code  (pi_code),
      .o_status   (cdr_status),
      .o_events   (cdr_events)
  );

  // ---------------------------------------------------------------------------
  // Adaptation
  // ---------------------------------------------------------------------------
  gbk_adapt #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_adapt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (soft_rst[SOFT_ADAPT]),
      .i_cfg         (adapt_cfg),
      .i_cdr_en      (cdr_cfg.en),
      .i_cdr_locked  (cdr_status.locked),
      .i_sample_valid(corr_valid),
      .i_sample      (corr_sample),
      .i_dec_valid   (dfe_valid),
      .i_dec         (dfe_dec),
      .i_dec_y       (dec_y),
      .i_dec_set     (dec_set),
      .i_sel_valid   (sel_valid),
      .i_sel_dec     (sel_dec),
      .i_sel_set     (sym_set),
      .i_active_set  (active_set),
      .i_commit      (commit),
      .i_commit_mask (commit_mask),
      .o_update      (adapt_update),
      .o_update_mask (adapt_update_mask),
      .o_update_set  (adapt_update_set),
      .o_status      (adapt_status),
      .o_active      (adapt_active)
  );

  // ---------------------------------------------------------------------------
  // Link monitor
  // ---------------------------------------------------------------------------
  if (HAS_MONITOR) begin : g_mon
    gbk_mon #(
        .SYMBOLS(SYMBOLS)
    ) u_mon (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_soft_rst  (soft_rst[SOFT_MON]),
        .i_cfg       (mon_cfg),
        .i_sym_valid (o_sym_valid),
        .i_sym_data  (o_sym_data),
        .i_dec_valid (dfe_valid),
        .i_dec       (dfe_dec),
        .i_dec_y     (dec_y),
        .i_dec_set   (dec_set),
        .i_cdr_status(cdr_status),
        .o_status    (mon_status)
    );
  end else begin : g_no_mon
    assign mon_status = '0;

    logic unused_mon;
    assign unused_mon = ^{mon_cfg, soft_rst[SOFT_MON]};
  end

  // The decisions' own valid qualifies the delayed FFE outputs
  logic unused_dec_y_valid;
  assign unused_dec_y_valid = dec_y_valid;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  gbk_seq #(
      .HAS_MLSE(HAS_MLSE)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (soft_rst[SOFT_SEQ]),
      .i_cfg         (seq_cfg),
      .i_cal_status  (cal_status),
      .i_cdr_status  (cdr_status),
      .i_adapt_status(adapt_status),
      .o_drive       (seq_drive),
      .o_status      (seq_status)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS % 16 == 0 && SYMBOLS >= 16 && SYMBOLS <= 128)
    else $fatal(1, "SYMBOLS must be 16, 32, 64 or 128");
  end

  // Constant latency: a valid output word is always the word offered
  // LATENCY cycles earlier, with no reset in between.
  logic [LATENCY-1:0] in_flight_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || soft_rst[SOFT_SYMOUT]) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= {in_flight_r[LATENCY-2:0], i_adc_valid};
    end
  end

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_sym_valid == in_flight_r[LATENCY-1];
  endproperty
  a_latency :
  assert property (p_latency);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sym_valid));
`endif

endmodule
