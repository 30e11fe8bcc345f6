// =============================================================================
// gbk_cal_skew_solve.sv : direct solution of the delay errors
// =============================================================================

module gbk_cal_skew_solve
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_skew_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window sums and settings, read in the close cycle
    input logic                            i_start,
    input logic                            i_directed,
    input logic        [    LOG2_BITS-1:0] i_win_log2,
    input logic signed [CDR_FREQ_BITS-1:0] i_cdr_freq,
    input skew_agree_t [  INTERLEAVES-1:0] i_agree,
    input skew_dd_t    [  INTERLEAVES-1:0] i_dd,

    // Low in any cycle drops the solution in flight
    input logic i_run,

    output logic                        o_valid,
    output skew_est_t [INTERLEAVES-1:0] o_est
);

  localparam int LOG2_I = $clog2(INTERLEAVES);
  localparam int LOG2_S = $clog2(SYMBOLS);
  localparam int GROUP = INTERLEAVES < 8 ? INTERLEAVES : 8;
  localparam int SUM_GROUPS = INTERLEAVES / GROUP;
  localparam int PREFIX_EARLY = (LOG2_I + 1) / 2;
  localparam int DRIFT_SHIFT = LOG2_S + SKEW_FREQ_FRAC + SKEW_DRIFT_GAIN_BITS - SKEW_EST_FRAC;
  localparam int STAGES = 6;

  typedef logic [LOG2_BITS-1:0] log2_t;
  typedef logic [LOG2_BITS:0] shift_wide_t;

  // ---------------------------------------------------------------------------
  // Stage valid and settings
  // ---------------------------------------------------------------------------
  logic  [  STAGES:1] valid_r;
  logic  [STAGES-1:1] directed_r;
  log2_t [       3:1] log2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1] & {(STAGES - 1) {i_run}}, i_start && i_run};
    end
  end

  always_ff @(posedge i_clk) begin
    directed_r <= {directed_r[STAGES-2:1], i_directed};
    log2_r     <= {log2_r[2:1], i_win_log2};
  end

  // ---------------------------------------------------------------------------
  // Stage 1: group totals, differences against interleave 0, drift gain
  // ---------------------------------------------------------------------------
  skew_agree_t  [INTERLEAVES-1:0] agree1_r;
  skew_total_t  [ SUM_GROUPS-1:0] group_r;
  skew_diff_t   [INTERLEAVES-1:0] diff1_r;
  skew_freq13_t                   freq13_r;

  always_ff @(posedge i_clk) begin
    agree1_r <= i_agree;
    for (int g = 0; g < SUM_GROUPS; g++) begin
      skew_total_t sum;
      sum = '0;
      for (int j = 0; j < GROUP; j++) begin
        sum = sum + SKEW_TOTAL_BITS'(i_agree[g*GROUP+j]);
      end
      group_r[g] <= sum;
    end
    for (int k = 0; k < INTERLEAVES; k++) begin
      diff1_r[k] <= skew_diff_t'(i_dd[k]) - skew_diff_t'(i_dd[0]);
    end
    freq13_r <= skew_freq13_t'(SKEW_DRIFT_GAIN) * skew_freq13_t'(i_cdr_freq);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: total and drift per interleave
  // ---------------------------------------------------------------------------
  skew_agree_t [INTERLEAVES-1:0] agree2_r;
  skew_total_t                   total_r;
  skew_diff_t  [INTERLEAVES-1:0] diff2_r;
  skew_value_t [INTERLEAVES-1:0] drift2_r;

  always_ff @(posedge i_clk) begin
    skew_total_t sum;
    sum = '0;
    for (int g = 0; g < SUM_GROUPS; g++) begin
      sum = sum + group_r[g];
    end
    total_r  <= sum;
    agree2_r <= agree1_r;
    diff2_r  <= diff1_r;
    for (int k = 0; k < INTERLEAVES; k++) begin
      skew_drift_t scaled;
      scaled = skew_drift_t'(k) * skew_drift_t'(freq13_r) + (skew_drift_t'(1) <<< (DRIFT_SHIFT - 1));
      drift2_r[k] <= skew_value_t'(scaled >>> DRIFT_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: spacing terms and scaled decision-directed sums
  // ---------------------------------------------------------------------------
  skew_run_t   [INTERLEAVES-1:0] spacing_r;
  skew_value_t [INTERLEAVES-1:0] directed3_r;
  skew_value_t [INTERLEAVES-1:0] drift3_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < INTERLEAVES; j++) begin
      spacing_r[j] <= (skew_run_t'(agree2_r[j]) <<< LOG2_I) - skew_run_t'(total_r);
    end
    for (int k = 0; k < INTERLEAVES; k++) begin
      directed3_r[k] <= skew_value_t'(diff2_r[k]) >>> (shift_wide_t'(log2_r[2]) + shift_wide_t'(SKEW_DD_SCALE) - shift_wide_t'(SKEW_EST_FRAC));
    end
    drift3_r <= drift2_r;
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: running sum of the spacing terms
  // ---------------------------------------------------------------------------
  skew_run_t   [INTERLEAVES-1:0] prefix4_r;
  skew_run_t   [INTERLEAVES-1:0] prefix5_r;
  skew_est_t   [INTERLEAVES-1:0] directed4_r;
  skew_est_t   [INTERLEAVES-1:0] directed5_r;
  shift_wide_t                   blind_shift4_r;
  shift_wide_t                   blind_shift5_r;

  always_ff @(posedge i_clk) begin
    skew_run_t [INTERLEAVES-1:0] level;
    level = spacing_r;
    for (int l = 0; l < PREFIX_EARLY; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    prefix4_r <= level;
    for (int k = 0; k < INTERLEAVES; k++) begin
      directed4_r[k] <= clamp_est(directed3_r[k] + drift3_r[k]);
    end
    blind_shift4_r <= shift_wide_t'(log2_r[3]) + shift_wide_t'(LOG2_I) - shift_wide_t'(SKEW_BLIND_SCALE)
                    - shift_wide_t'(SKEW_EST_FRAC);
  end

  always_ff @(posedge i_clk) begin
    skew_run_t [INTERLEAVES-1:0] level;
    level = prefix4_r;
    for (int l = PREFIX_EARLY; l < LOG2_I; l++) begin
      for (int k = INTERLEAVES - 1; k >= (1 << l); k--) begin
        level[k] = level[k] + level[k-(1<<l)];
      end
    end
    prefix5_r      <= level;
    directed5_r    <= directed4_r;
    blind_shift5_r <= blind_shift4_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: estimate of each interleave against interleave 0
  // ---------------------------------------------------------------------------
  // prefix5_r[k] sums spacing terms 0..k, so interleave k takes entry k-1.
  skew_est_t [INTERLEAVES-1:0] est_r;

  always_ff @(posedge i_clk) begin
    est_r[0] <= '0;
    for (int k = 1; k < INTERLEAVES; k++) begin
      if (directed_r[STAGES-1]) begin
        est_r[k] <= directed5_r[k];
      end else begin
        est_r[k] <= clamp_est(skew_value_t'(-prefix5_r[k-1]) >>> blind_shift5_r);
      end
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_est   = est_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The blind scale needs L + log2(I) >= 11, which holds from 16 symbols up
  initial begin
    assert (SYMBOLS >= 16)
    else $fatal(1, "gbk_cal_skew_solve needs SYMBOLS of 16 or more");
  end

  a_window_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_win_log2 >= log2_t'(8));

  a_no_x_est :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_est));
`endif

endmodule
