// =============================================================================
// gbk_align.sv : ADC word to samples in symbol order
// =============================================================================

module gbk_align
  import gbk_pkg::*;
#(
    parameter  int SYMBOLS     = 128,
    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_soft_rst,
    input  logic                           i_adc_valid,
    input  logic    [SYMBOLS*ADC_BITS-1:0] i_adc_data,
    output logic                           o_valid,
    output sample_t [         SYMBOLS-1:0] o_sample,
    output logic    [     INTERLEAVES-1:0] o_clip
);

  localparam int HALVES = 2;

  localparam adc_code_t CODE_MIN = '0;
  localparam adc_code_t CODE_MAX = '1;

  logic flush;
  logic accept;

  assign flush  = !i_rst_n || i_soft_rst;
  assign accept = i_adc_valid && !flush;

  // ---------------------------------------------------------------------------
  // Reorder and convert
  // ---------------------------------------------------------------------------
  // Half h of sub-ADC k is symbol k + h*INTERLEAVES.
  adc_code_t [INTERLEAVES-1:0][HALVES-1:0] code;
  sample_t   [    SYMBOLS-1:0]             sample_nxt;
  logic      [INTERLEAVES-1:0]             clip_nxt;

  assign code = i_adc_data;

  // 4c - 126 equals 4(c - 32) + 2, so the sample is the code with its top bit
  // inverted and 2'b10 appended, and no adder is needed.
  function automatic sample_t to_sample(adc_code_t c);
    return {~c[ADC_BITS-1], c[ADC_BITS-2:0], 2'b10};
  endfunction

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      clip_nxt[k] = 1'b0;
      for (int h = 0; h < HALVES; h++) begin
        sample_nxt[k+h*INTERLEAVES] = accept ? to_sample(code[k][h]) : '0;
        clip_nxt[k] |= accept && (code[k][h] == CODE_MIN || code[k][h] == CODE_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  logic                      valid_r;
  logic    [INTERLEAVES-1:0] clip_r;
  sample_t [    SYMBOLS-1:0] sample_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      valid_r <= 1'b0;
      clip_r  <= '0;
    end else begin
      valid_r <= i_adc_valid;
      clip_r  <= clip_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_r <= sample_nxt;
  end

  assign o_valid  = valid_r;
  assign o_sample = sample_r;
  assign o_clip   = clip_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS % 2 == 0 && SYMBOLS >= 2)
    else $fatal(1, "gbk_align needs an even SYMBOLS");
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == $past(accept));

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sample));

  a_bubble_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_sample == '0);

  a_clip_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clip != '0 |-> o_valid);

  // Every sample of a valid word is 4c - 126, within +-126 and even
  for (genvar n = 0; n < SYMBOLS; n++) begin : g_check
    a_sample_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_sample[n] >= -8'sd126 && o_sample[n] <= 8'sd126 && !o_sample[n][0]);
  end
`endif

endmodule
