// =============================================================================
// gbk_dfe_word.sv : serial DFE resolve of one word
// =============================================================================

module gbk_dfe_word
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 8
) (
    input  sample_t  [SYMBOLS-1:0] i_y,
    input  dfe_set_t               i_set,
    input  dec_t                   i_carry,
    output dec_t     [SYMBOLS-1:0] o_dec,
    output dec_t                   o_carry
);

  // ---------------------------------------------------------------------------
  // Decision maps
  // ---------------------------------------------------------------------------
  // Entry j of a symbol's map is its decision when the previous one is j.
  dec_t [SYMBOLS-1:0][LEVELS-1:0] serial_map;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      for (int j = 0; j < LEVELS; j++) begin
        serial_map[n][j] = '0;
        for (int i = 0; i < THRESHOLDS; i++) begin
          if ($signed(i_y[n]) >= $signed(i_set.spec_thresh[j][i])) begin
            serial_map[n][j] = serial_map[n][j] + 2'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Serial recursion
  // ---------------------------------------------------------------------------
  always_comb begin
    dec_t previous;
    previous = i_carry;
    for (int n = 0; n < SYMBOLS; n++) begin
      o_dec[n] = serial_map[n][previous];
      previous = o_dec[n];
    end
  end

  assign o_carry = o_dec[SYMBOLS-1];

endmodule
