// =============================================================================
// gbk_gl_reset_tb.sv : control outputs known after reset from X
// =============================================================================

`timescale 1ps / 1ps

module gbk_gl_reset_tb;
  import gbk_pkg::*;

  localparam int SYMBOLS = `GBK_GL_SYMBOLS;
  localparam int INTERLEAVES = SYMBOLS / 2;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 32;

  // ---------------------------------------------------------------------------
  // Clock, 2409 ps
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always begin
    #1204 clk = 1'b1;
    #1205 clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Design, idle bus and idle ADC, data inputs unknown
  // ---------------------------------------------------------------------------
  logic                             rst_n;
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

  gbk_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_adc_valid  (1'b0),
      .i_adc_data   ('x),
      .o_trim_offset(trim_offset),
      .o_trim_gain  (trim_gain),
      .o_trim_delay (trim_delay),
      .o_pi_code    (pi_code),
      .o_sym_valid  (sym_valid),
      .o_sym_data   (sym_data),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'bx),
      .i_paddr      ('x),
      .i_pwdata     ('x),
      .i_pstrb      ('x),
      .i_pprot      ('x),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Reset from X, then check every cycle
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  // Narrower outputs are widened with zeros, which are known
  task automatic check_known(string name, logic [1023:0] value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      $error("%s unknown after reset: %h", name, value);
    end
  endtask

  initial begin
    rst_n = 1'bx;
    repeat (2) @(posedge clk);
    #100 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #100 rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #100;
      check_known("o_sym_valid", sym_valid);
      check_known("o_pready", pready);
      check_known("o_pslverr", pslverr);
      check_known("o_irq", irq);
      check_known("o_pi_code", pi_code);
      check_known("o_trim_offset", trim_offset);
      check_known("o_trim_gain", trim_gain);
      check_known("o_trim_delay", trim_delay);
    end

    if (errors == 0) $display("TEST PASSED: gbk_gl_reset checks=%0d", checks);
    else $display("TEST FAILED: gbk_gl_reset errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
