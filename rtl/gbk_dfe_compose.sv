// =============================================================================
// gbk_dfe_compose.sv : composition of two DFE decision maps
// =============================================================================

module gbk_dfe_compose
  import gbk_pkg::*;
(
    input  dec_t [LEVELS-1:0] i_later,
    input  dec_t [LEVELS-1:0] i_earlier,
    output dec_t [LEVELS-1:0] o_map
);

  // o_map(j) = i_later(i_earlier(j))
  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      o_map[j] = i_later[i_earlier[j]];
    end
  end

endmodule
