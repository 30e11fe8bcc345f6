// =============================================================================
// gbk_lane_if.sv : ADC word, symbol word and loop outputs
// =============================================================================

interface gbk_lane_if (
    input logic clk
);
  import gbk_pkg::*;

  // Widths of the widest build, the top connects the low part
  localparam int MAX_SYMBOLS = 128;
  localparam int MAX_INTERLEAVES = MAX_SYMBOLS / 2;

  logic                                 rst_n;
  logic                                 adc_valid;
  logic [     MAX_SYMBOLS*ADC_BITS-1:0] adc_data;
  logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_offset;
  logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_gain;
  logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_delay;
  logic [                  PI_BITS-1:0] pi_code;
  logic                                 sym_valid;
  logic [     MAX_SYMBOLS*DEC_BITS-1:0] sym_data;
  logic                                 irq;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, adc_valid, adc_data;
    input trim_offset, trim_gain, trim_delay, pi_code;
    input sym_valid, sym_data, irq;
  endclocking

endinterface
