// =============================================================================
// gbk_coef_line.sv : coefficient delay line, reset to a constant
// =============================================================================

module gbk_coef_line #(
    parameter int               WIDTH = 1,
    parameter int               DEPTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // Only the hard reset clears the line, so soft reset never loses a set
  logic [DEPTH-1:0][WIDTH-1:0] line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= {DEPTH{RESET}};
    end else begin
      line_r[0] <= i_data;
      for (int stage = 1; stage < DEPTH; stage++) begin
        line_r[stage] <= line_r[stage-1];
      end
    end
  end

  assign o_data = line_r[DEPTH-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1)
    else $fatal(1, "gbk_coef_line needs DEPTH and WIDTH of at least 1");
  end

  // Cycles since the hard reset, saturating at DEPTH
  int unsigned run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 0;
    end else if (run_r < DEPTH) begin
      run_r <= run_r + 1;
    end
  end

  a_reset_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r < DEPTH |-> o_data == RESET);

  // verilator lint_off TICKCOUNT
  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r >= DEPTH |-> o_data == $past(
      i_data, DEPTH
  ));
  // verilator lint_on TICKCOUNT
`endif

endmodule
