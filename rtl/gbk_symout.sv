// =============================================================================
// gbk_symout.sv : decision select, precoder inverse, Gray decode
// =============================================================================

module gbk_symout
  import gbk_pkg::*;
#(
    parameter int SYMBOLS  = 128,
    parameter bit HAS_MLSE = 1'b1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_soft_rst,
    input  logic                            i_valid,
    input  dec_t     [         SYMBOLS-1:0] i_dfe_dec,
    input  dec_t     [         SYMBOLS-1:0] i_mlse_dec,
    input  sym_set_t                        i_set,
    // Decisions as selected, for the adaptation
    output dec_t     [         SYMBOLS-1:0] o_dec,
    output logic                            o_sym_valid,
    output logic     [SYMBOLS*DEC_BITS-1:0] o_sym_data
);

  localparam int LATENCY = 1;

  logic clear;

  assign clear = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Decision select
  // ---------------------------------------------------------------------------
  // The word's own MODE.MLSE_EN picks the detector
  dec_t [SYMBOLS-1:0] dec;

  if (HAS_MLSE) begin : g_select
    assign dec = i_set.mlse_en ? i_mlse_dec : i_dfe_dec;
  end else begin : g_dfe_only
    logic unused_mlse;

    assign dec         = i_dfe_dec;
    assign unused_mlse = ^{i_mlse_dec, i_set.mlse_en};
  end

  // ---------------------------------------------------------------------------
  // Precoder inverse
  // ---------------------------------------------------------------------------
  // The previous decision is tracked whether or not precoding is on, so that
  // a word which turns it on sees the right neighbour.
  dec_t               previous_nxt;
  dec_t               previous_r;
  dec_t [  SYMBOLS:0] stream;
  dec_t [SYMBOLS-1:0] symbol;

  // stream[n] is r[n-1]
  assign stream = {dec, previous_r};

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      symbol[n] = i_set.precode_en ? stream[n+1] + stream[n] : stream[n+1];
    end
  end

  assign previous_nxt = i_valid ? dec[SYMBOLS-1] : previous_r;

  // ---------------------------------------------------------------------------
  // Gray decode
  // ---------------------------------------------------------------------------
  logic [SYMBOLS*DEC_BITS-1:0] data_nxt;
  logic [SYMBOLS*DEC_BITS-1:0] data_r;
  logic                        valid_r;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      data_nxt[DEC_BITS*n+:DEC_BITS] = {symbol[n][1], symbol[n][1] ^ symbol[n][0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // The data register is reset and zeroed in bubbles because the symbol word
  // must read zero whenever it is not valid.
  always_ff @(posedge i_clk) begin
    if (clear) begin
      valid_r    <= 1'b0;
      data_r     <= '0;
      previous_r <= '0;
    end else begin
      valid_r    <= i_valid;
      data_r     <= i_valid ? data_nxt : '0;
      previous_r <= previous_nxt;
    end
  end

  assign o_dec       = dec;
  assign o_sym_valid = valid_r;
  assign o_sym_data  = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= i_valid;
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_valid == valid_history_r[LATENCY-1]);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sym_valid));

  a_no_x_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown({dec, i_set}));

  a_no_x_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_sym_data, previous_r}));

  a_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_sym_valid |-> o_sym_data == '0);

  a_previous_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear && !i_valid |=> $stable(
      previous_r
  ));

  a_previous_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clear && i_valid |=> previous_r == $past(
      dec[SYMBOLS-1]
  ))
  else $error("precoder neighbour not taken from the word of set %0d", $past(i_set.set_id));

  a_previous_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |=> previous_r == '0);
`endif

endmodule
