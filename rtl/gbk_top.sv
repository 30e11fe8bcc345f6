// =============================================================================
// gbk_top.sv : Grosbeak-RXDSP receive DSP top level
// =============================================================================

module gbk_top
  import gbk_pkg::*;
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
  // Register file
  // ---------------------------------------------------------------------------
  logic                          soft_rst;
  coef_set_t                     shadow_set;
  logic                          commit;
  group_mask_t                   commit_mask;
  coef_set_t                     active_set;
  set_id_t                       active_set_id;
  trim_t       [INTERLEAVES-1:0] trim_offset;
  trim_t       [INTERLEAVES-1:0] trim_gain;
  trim_t       [INTERLEAVES-1:0] trim_delay;
  res_offset_t [INTERLEAVES-1:0] res_offset;
  res_gain_t   [INTERLEAVES-1:0] res_gain;
  pi_code_t                      pi_code;
  logic        [INTERLEAVES-1:0] clip;

  gbk_regs #(
      .SYMBOLS    (SYMBOLS),
      .HAS_MLSE   (HAS_MLSE),
      .HAS_MONITOR(HAS_MONITOR)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_soft_rst     (soft_rst),
      .o_shadow_set   (shadow_set),
      .o_commit       (commit),
      .o_commit_mask  (commit_mask),
      .i_active_set   (active_set),
      .i_active_set_id(active_set_id),
      .o_trim_offset  (trim_offset),
      .o_trim_gain    (trim_gain),
      .o_trim_delay   (trim_delay),
      .o_res_offset   (res_offset),
      .o_res_gain     (res_gain),
      .o_pi_code      (pi_code),
      .i_clip         (clip),
      .o_irq          (o_irq)
  );

  assign o_trim_offset = trim_offset;
  assign o_trim_gain   = trim_gain;
  assign o_trim_delay  = trim_delay;
  assign o_pi_code     = pi_code;

  // ---------------------------------------------------------------------------
  // Coefficient bank
  // ---------------------------------------------------------------------------
  ffe_set_t ffe_set;
  dfe_set_t dfe_set;
  sym_set_t sym_set;

  gbk_coef #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_coef (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_set   (shadow_set),
      .i_commit       (commit),
      .i_commit_mask  (commit_mask),
      .o_active_set   (active_set),
      .o_active_set_id(active_set_id),
      .o_ffe_set      (ffe_set),
      .o_dfe_set      (dfe_set),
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
      .i_soft_rst (soft_rst),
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
      .i_soft_rst  (soft_rst),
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

  gbk_ffe #(
      .SYMBOLS(SYMBOLS)
  ) u_ffe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (corr_valid),
      .i_sample  (corr_sample),
      .i_set     (ffe_set),
      .o_valid   (ffe_valid),
      .o_y       (ffe_y)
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
      .i_soft_rst(soft_rst),
      .i_valid   (ffe_valid),
      .i_y       (ffe_y),
      .i_set     (dfe_set),
      .o_valid   (dfe_valid),
      .o_dec     (dfe_dec)
  );

  // ---------------------------------------------------------------------------
  // MLSE slot
  // ---------------------------------------------------------------------------
  // The detector itself is not in this release. The MLSE build still delays
  // the DFE decisions to the detector's output cycle so that its published
  // latency is the one it will keep.
  logic               sel_valid;
  dec_t [SYMBOLS-1:0] sel_dec;

  if (HAS_MLSE) begin : g_mlse_slot
    gbk_delay #(
        .WIDTH(SYMBOLS * DEC_BITS),
        .DEPTH(MLSE_EXTRA)
    ) u_dec_delay (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_soft_rst(soft_rst),
        .i_valid   (dfe_valid),
        .i_data    (dfe_dec),
        .o_valid   (sel_valid),
        .o_data    (sel_dec)
    );
  end else begin : g_no_mlse_slot
    assign sel_valid = dfe_valid;
    assign sel_dec   = dfe_dec;
  end

  // ---------------------------------------------------------------------------
  // Symbol output
  // ---------------------------------------------------------------------------
  gbk_symout #(
      .SYMBOLS(SYMBOLS)
  ) u_symout (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (soft_rst),
      .i_valid    (sel_valid),
      .i_dec      (sel_dec),
      .i_set      (sym_set),
      .o_sym_valid(o_sym_valid),
      .o_sym_data (o_sym_data)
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
    if (!i_rst_n || soft_rst) begin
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
