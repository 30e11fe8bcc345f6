// =============================================================================
// gbk_apb_if.sv : APB4 bus between testbench and block
// =============================================================================

interface gbk_apb_if (
    input logic clk
);
  import gbk_pkg::*;

  logic                       rst_n;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [  APB_ADDR_BITS-1:0] paddr;
  logic [  APB_DATA_BITS-1:0] pwdata;
  logic [APB_DATA_BITS/8-1:0] pstrb;
  logic [                2:0] pprot;
  logic [  APB_DATA_BITS-1:0] prdata;
  logic                       pready;
  logic                       pslverr;

  // Sampling just before the rising edge
  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

  // ---------------------------------------------------------------------------
  // Master-side protocol checks
  // ---------------------------------------------------------------------------
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel) && psel);

  a_hold_access :
  assert property (@(posedge clk) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_enable_drop :
  assert property (@(posedge clk) psel && penable && pready |=> !penable);

endinterface
