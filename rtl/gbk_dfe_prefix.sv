// =============================================================================
// gbk_dfe_prefix.sv : Kogge-Stone levels of DFE map composition
// =============================================================================

module gbk_dfe_prefix
  import gbk_pkg::*;
#(
    parameter int SYMBOLS     = 128,
    parameter int FIRST_LEVEL = 0,
    parameter int LEVEL_COUNT = 1
) (
    input  dec_t [SYMBOLS-1:0][LEVELS-1:0] i_map,
    output dec_t [SYMBOLS-1:0][LEVELS-1:0] o_map
);

  // ---------------------------------------------------------------------------
  // Composition levels
  // ---------------------------------------------------------------------------
  // Entering level l, node n holds the composition of maps max(0, n-2^l+1)
  // to n. Level l composes node n with node n-2^l, so after the last level of
  // the whole network node n holds the composition of maps 0 to n.
  dec_t [LEVEL_COUNT:0][SYMBOLS-1:0][LEVELS-1:0] level_map;

  assign level_map[0] = i_map;

  for (genvar k = 0; k < LEVEL_COUNT; k++) begin : g_level
    localparam int SPAN = 2 ** (FIRST_LEVEL + k);

    for (genvar n = 0; n < SYMBOLS; n++) begin : g_node
      if (n >= SPAN) begin : g_compose
        gbk_dfe_compose u_compose (
            .i_later  (level_map[k][n]),
            .i_earlier(level_map[k][n-SPAN]),
            .o_map    (level_map[k+1][n])
        );
      end else begin : g_pass
        assign level_map[k+1][n] = level_map[k][n];
      end
    end
  end

  assign o_map = level_map[LEVEL_COUNT];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LEVEL_COUNT >= 1 && FIRST_LEVEL >= 0)
    else $fatal(1, "gbk_dfe_prefix needs at least one level");
  end
`endif

endmodule
