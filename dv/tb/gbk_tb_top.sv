// =============================================================================
// gbk_tb_top.sv : testbench top of gbk_top
// =============================================================================

`timescale 1ps / 1ps

module gbk_tb_top #(
    parameter int SYMBOLS     = 16,
    parameter bit HAS_MLSE    = 1'b1,
    parameter bit HAS_MONITOR = 1'b1
);
  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  localparam int INTERLEAVES = SYMBOLS / 2;
  localparam int LATENCY = HAS_MLSE ? LATENCY_MLSE : LATENCY_BASE;

  // ---------------------------------------------------------------------------
  // Clock, 2409 ps
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always begin
    #1204 clk = 1'b1;
    #1205 clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Interfaces and design
  // ---------------------------------------------------------------------------
  gbk_lane_if lane (.clk(clk));
  gbk_apb_if bus (.clk(clk));

  logic [INTERLEAVES*TRIM_BITS-1:0] trim_offset;
  logic [INTERLEAVES*TRIM_BITS-1:0] trim_gain;
  logic [INTERLEAVES*TRIM_BITS-1:0] trim_delay;
  logic [              PI_BITS-1:0] pi_code;
  logic                             sym_valid;
  logic [     SYMBOLS*DEC_BITS-1:0] sym_data;
  logic [        APB_DATA_BITS-1:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  gbk_top #(
      .SYMBOLS    (SYMBOLS),
      .HAS_MLSE   (HAS_MLSE),
      .HAS_MONITOR(HAS_MONITOR)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (lane.rst_n),
      .i_adc_valid  (lane.adc_valid),
      .i_adc_data   (lane.adc_data[SYMBOLS*ADC_BITS-1:0]),
      .o_trim_offset(trim_offset),
      .o_trim_gain  (trim_gain),
      .o_trim_delay (trim_delay),
      .o_pi_code    (pi_code),
      .o_sym_valid  (sym_valid),
      .o_sym_data   (sym_data),
      .i_psel       (bus.psel),
      .i_penable    (bus.penable),
      .i_pwrite     (bus.pwrite),
      .i_paddr      (bus.paddr),
      .i_pwdata     (bus.pwdata),
      .i_pstrb      (bus.pstrb),
      .i_pprot      (bus.pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq)
  );

  assign bus.rst_n        = lane.rst_n;
  assign bus.prdata       = prdata;
  assign bus.pready       = pready;
  assign bus.pslverr      = pslverr;
  assign lane.trim_offset = (lane.MAX_INTERLEAVES * TRIM_BITS)'(trim_offset);
  assign lane.trim_gain   = (lane.MAX_INTERLEAVES * TRIM_BITS)'(trim_gain);
  assign lane.trim_delay  = (lane.MAX_INTERLEAVES * TRIM_BITS)'(trim_delay);
  assign lane.pi_code     = pi_code;
  assign lane.sym_valid   = sym_valid;
  assign lane.sym_data    = (lane.MAX_SYMBOLS * DEC_BITS)'(sym_data);
  assign lane.irq         = irq;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    gbk_cfg  cfg;
    gbk_env  env;
    gbk_test test;

    cfg  = new(SYMBOLS, int'(HAS_MLSE), int'(HAS_MONITOR));
    env  = new(cfg, lane, bus);
    test = gbk_test_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_mlse_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_mlse_edge_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_cdr_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_cal_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_adapt_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_mon_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_bringup_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_handback_pkg::create_test(cfg.test_name, env);
    if (test == null) test = gbk_test_reset_pkg::create_test(cfg.test_name, env);
    if (test == null) begin
      $display("TEST FAILED: %s errors=1 (no test named %s)", cfg.run_name, cfg.test_name);
      $fatal(1, "unknown test %s", cfg.test_name);
    end
    $display("test %s: SYMBOLS %0d, HAS_MLSE %0d, HAS_MONITOR %0d, %0d words", cfg.test_name,
             SYMBOLS, HAS_MLSE, HAS_MONITOR, cfg.words);
    test.run();
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset is synchronous, so the outputs are undefined until the first
  // edge. Verilator starts them at random values, not X, and an assertion on
  // them would fire at that edge.
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  a_sym_zero :
  assert property (@(posedge clk) lane.rst_n && !sym_valid |-> sym_data == '0);

  a_sym_source :
  assert property (@(posedge clk) clocked && sym_valid |-> $past(lane.adc_valid, LATENCY));

  a_pready_reset :
  assert property (@(posedge clk) !lane.rst_n |-> !pready);

  a_pready_after_reset :
  assert property (@(posedge clk) clocked && lane.rst_n && !$past(lane.rst_n) |-> !pready);

  a_pready_access :
  assert property (@(posedge clk) clocked && lane.rst_n && $past(
      lane.rst_n
  ) && bus.psel && bus.penable |-> pready);

  a_outputs_known :
  assert property (@(posedge clk) $past(
      lane.rst_n
  ) |-> !$isunknown(
      {sym_valid, sym_data, pi_code, trim_offset, trim_gain, trim_delay, irq}
  ));

  // ---------------------------------------------------------------------------
  // Corner-case cover points
  // ---------------------------------------------------------------------------
  initial gbk_test_cover_pkg::watch_corners(lane, bus, SYMBOLS);

endmodule
