// =============================================================================
// gbk_csa_tree.sv : carry-save reduction of many rows to two
// =============================================================================

module gbk_csa_tree #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] i_row,
    output logic [WIDTH-1:0]            o_sum,
    output logic [WIDTH-1:0]            o_carry
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Every level feeds each group of three rows to one 3:2 compressor and passes
  // the one or two rows left over to the next level unchanged. The rows of all
  // levels sit end to end in one array.
  function automatic int rows_after(int rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int level_count(int rows);
    int count;

    count = 0;
    while (rows > 2) begin
      rows = rows_after(rows);
      count++;
    end
    return count;
  endfunction

  function automatic int level_rows(int level);
    int rows;

    rows = ROWS;
    for (int l = 0; l < level; l++) begin
      rows = rows_after(rows);
    end
    return rows;
  endfunction

  function automatic int level_base(int level);
    int base;
    int rows;

    base = 0;
    rows = ROWS;
    for (int l = 0; l < level; l++) begin
      base += rows;
      rows = rows_after(rows);
    end
    return base;
  endfunction

  localparam int LEVELS = level_count(ROWS);
  localparam int NODES = level_base(LEVELS) + 2;

  // ---------------------------------------------------------------------------
  // 3:2 compressor
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] csa_sum(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b,
                                               logic [WIDTH-1:0] c);
    return a ^ b ^ c;
  endfunction

  // The majority's top bit would leave the word, so the top input bits are
  // not taken.
  function automatic logic [WIDTH-1:0] csa_carry(logic [WIDTH-2:0] a, logic [WIDTH-2:0] b,
                                                 logic [WIDTH-2:0] c);
    return {(a & b) | (a & c) | (b & c), 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  logic [NODES-1:0][WIDTH-1:0] node;

  assign node[ROWS-1:0] = i_row;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int IN_BASE = level_base(l);
    localparam int IN_ROWS = level_rows(l);
    localparam int OUT_BASE = level_base(l + 1);
    localparam int GROUPS = IN_ROWS / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign node[OUT_BASE+2*g] = csa_sum(
          node[IN_BASE+3*g], node[IN_BASE+3*g+1], node[IN_BASE+3*g+2]
      );
      assign node[OUT_BASE+2*g+1] = csa_carry(
          node[IN_BASE+3*g][WIDTH-2:0],
          node[IN_BASE+3*g+1][WIDTH-2:0],
          node[IN_BASE+3*g+2][WIDTH-2:0]
      );
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign node[OUT_BASE+2*GROUPS+r-3*GROUPS] = node[IN_BASE+r];
    end
  end

  assign o_sum   = node[NODES-2];
  assign o_carry = node[NODES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ROWS >= 2 && WIDTH >= 2)
    else $fatal(1, "gbk_csa_tree needs at least two rows of two bits");
  end
`endif

endmodule
