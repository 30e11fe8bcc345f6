// =============================================================================
// gbk_dfe_serial.sv : serial-recursion DFE, gold side of the proof
// =============================================================================

module gbk_dfe_serial
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_soft_rst,
    input  logic                   i_valid,
    input  sample_t  [SYMBOLS-1:0] i_y,
    input  dfe_set_t               i_set,
    output logic                   o_valid,
    output dec_t     [SYMBOLS-1:0] o_dec
);

  localparam int DELAY = 3;

  // ---------------------------------------------------------------------------
  // Word delay
  // ---------------------------------------------------------------------------
  logic     [DELAY-1:0]              valid_r;
  sample_t  [DELAY-1:0][SYMBOLS-1:0] y_r;
  dfe_set_t [DELAY-1:0]              set_r;
  logic                              clear;

  assign clear = !i_rst_n || i_soft_rst;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < DELAY; s++) begin
      valid_r[s] <= clear ? 1'b0 : (s == 0 ? i_valid : valid_r[s-1]);
      y_r[s]     <= s == 0 ? i_y : y_r[s-1];
      set_r[s]   <= s == 0 ? i_set : set_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Serial recursion
  // ---------------------------------------------------------------------------
  dec_t               carry_r;
  dec_t [SYMBOLS-1:0] dec_nxt;
  dec_t [SYMBOLS-1:0] dec_r;
  logic               valid_out_r;
  dec_t               carry_nxt;

  gbk_dfe_word #(
      .SYMBOLS(SYMBOLS)
  ) u_word (
      .i_y    (y_r[DELAY-1]),
      .i_set  (set_r[DELAY-1]),
      .i_carry(carry_r),
      .o_dec  (dec_nxt),
      .o_carry(carry_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (clear) begin
      carry_r     <= '0;
      valid_out_r <= 1'b0;
    end else begin
      valid_out_r <= valid_r[DELAY-1];
      if (valid_r[DELAY-1]) carry_r <= carry_nxt;
    end
    dec_r <= dec_nxt;
  end

  assign o_valid = valid_out_r;
  assign o_dec   = dec_r;

endmodule
