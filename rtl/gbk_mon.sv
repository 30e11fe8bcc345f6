// =============================================================================
// gbk_mon.sv : link monitor, error statistics and PRBS checker
// =============================================================================

module gbk_mon
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input mon_cfg_t i_cfg,

    // Output symbols
    input logic                        i_sym_valid,
    input logic [SYMBOLS*DEC_BITS-1:0] i_sym_data,

    // DFE decisions with their FFE outputs and slicer set, cycle 10
    input logic                   i_dec_valid,
    input dec_t     [SYMBOLS-1:0] i_dec,
    input sample_t  [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t               i_dec_set,

    input cdr_status_t i_cdr_status,

    output mon_status_t o_status
);

  // ---------------------------------------------------------------------------
  // Snapshot and clear
  // ---------------------------------------------------------------------------
  // The MON_CTRL strobes are registered before they reach the counters and
  // bins, because they are decoded from the APB inputs late in the cycle and
  // fan out to every counter bit. Both take the same delay, so a write with
  // both set still loses no word between the snapshot and the clear.
  logic snapshot_r;
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      snapshot_r <= 1'b0;
      clear_r    <= 1'b0;
    end else begin
      snapshot_r <= i_cfg.snapshot;
      clear_r    <= i_cfg.clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Error statistics
  // ---------------------------------------------------------------------------
  logic stats_saturated;

  gbk_mon_stats #(
      .SYMBOLS(SYMBOLS)
  ) u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_soft_rst       (i_soft_rst),
      .i_en             (i_cfg.en),
      .i_clear          (clear_r),
      .i_mse_log2       (i_cfg.mse_log2),
      .i_hist_shift     (i_cfg.hist_shift),
      .i_lol_limit      (i_cfg.lol_limit),
      .i_dec_valid      (i_dec_valid),
      .i_dec            (i_dec),
      .i_dec_y          (i_dec_y),
      .i_dec_set        (i_dec_set),
      .i_cdr_locked     (i_cdr_status.locked),
      .o_mse            (o_status.mse),
      .o_loss_of_lock   (o_status.loss_of_lock),
      .o_hist           (o_status.hist),
      .o_lol_event      (o_status.lol_detected),
      .o_saturated_event(stats_saturated)
  );

  // ---------------------------------------------------------------------------
  // PRBS checker
  // ---------------------------------------------------------------------------
  logic prbs_saturated;

  gbk_mon_prbs #(
      .SYMBOLS(SYMBOLS)
  ) u_prbs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_soft_rst       (i_soft_rst),
      .i_prbs_en        (i_cfg.prbs_en),
      .i_snapshot       (snapshot_r),
      .i_clear          (clear_r),
      .i_sym_valid      (i_sym_valid),
      .i_sym_data       (i_sym_data),
      .o_sync           (o_status.prbs_sync),
      .o_bits           (o_status.bits_checked),
      .o_bit_errors     (o_status.bit_errors),
      .o_symbol_errors  (o_status.symbol_errors),
      .o_error_event    (o_status.prbs_error),
      .o_saturated_event(prbs_saturated)
  );

  assign o_status.counter_saturated = stats_saturated || prbs_saturated;

  // The CDR's phase and frequency are not monitored
  logic unused;
  assign unused = ^{
    i_cdr_status.phase, i_cdr_status.freq, i_cdr_status.searching, i_cdr_status.freq_saturated,
    i_cdr_status.settled
  };

endmodule
