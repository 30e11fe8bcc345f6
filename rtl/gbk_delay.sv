// =============================================================================
// gbk_delay.sv : fixed delay line for a word and its valid
// =============================================================================

module gbk_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_soft_rst,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic clear;

  assign clear = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0]            valid_r;
  logic [DEPTH-1:0][WIDTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= i_valid;
      for (int k = 1; k < DEPTH; k++) begin
        valid_r[k] <= valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    for (int k = 1; k < DEPTH; k++) begin
      data_r[k] <= data_r[k-1];
    end
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_data  = data_r[DEPTH-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1)
    else $fatal(1, "gbk_delay needs DEPTH and WIDTH of at least 1");
  end

  // Cycles since either reset, saturating at DEPTH
  int unsigned run_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      run_r <= 0;
    end else if (run_r < DEPTH) begin
      run_r <= run_r + 1;
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (run_r >= DEPTH && $past(
      i_valid, DEPTH
  )));

  a_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == $past(
      i_data, DEPTH
  ));

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_data));
`endif

endmodule
