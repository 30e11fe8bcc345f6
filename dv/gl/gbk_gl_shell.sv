// =============================================================================
// gbk_gl_shell.sv : parameterized gbk_top around a gate-level netlist
// =============================================================================

module gbk_top
  import gbk_pkg::*;
#(
    parameter int SYMBOLS     = `GBK_GL_SYMBOLS,
    parameter bit HAS_MLSE    = `GBK_GL_HAS_MLSE,
    parameter bit HAS_MONITOR = `GBK_GL_HAS_MONITOR,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_adc_valid,
    input  logic [     SYMBOLS*ADC_BITS-1:0] i_adc_data,
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_offset,
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_gain,
    output logic [INTERLEAVES*TRIM_BITS-1:0] o_trim_delay,
    output logic [              PI_BITS-1:0] o_pi_code,
    output logic                             o_sym_valid,
    output logic [     SYMBOLS*DEC_BITS-1:0] o_sym_data,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic [        APB_ADDR_BITS-1:0] i_paddr,
    input  logic [        APB_DATA_BITS-1:0] i_pwdata,
    input  logic [      APB_DATA_BITS/8-1:0] i_pstrb,
    input  logic [                      2:0] i_pprot,
    output logic [        APB_DATA_BITS-1:0] o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output logic                             o_irq
);

  // The netlist is built for one set of parameters only
  initial begin
    if (SYMBOLS != `GBK_GL_SYMBOLS || HAS_MLSE != `GBK_GL_HAS_MLSE ||
        HAS_MONITOR != `GBK_GL_HAS_MONITOR) begin
      $fatal(1, "netlist built for SYMBOLS %0d HAS_MLSE %0d HAS_MONITOR %0d", `GBK_GL_SYMBOLS,
             `GBK_GL_HAS_MLSE, `GBK_GL_HAS_MONITOR);
    end
  end

  gbk_top_netlist u_netlist (.*);

endmodule
