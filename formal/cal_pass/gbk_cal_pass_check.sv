// =============================================================================
// gbk_cal_pass_check.sv : update pass takes a new interleave each slot
// =============================================================================

module gbk_cal_pass_check #(
    parameter int INDEX_BITS = 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_read_r,
    input logic [INDEX_BITS-1:0] i_read_index,
    input logic [INDEX_BITS-1:0] i_index_r,
    input logic                  i_scale_r,
    input logic [INDEX_BITS-1:0] i_scale_index_r,
    input logic [           1:0] i_update
);

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The read and scale stages each hold the interleave before the one a stage
  // earlier, so the update never meets the interleave read ahead for the next
  // slot
  always_comb begin
    if (started_r && i_rst_n) begin
      if (i_read_r) begin
        assert (i_read_index == i_index_r + INDEX_BITS'(1));
      end
      if (i_scale_r) begin
        assert (i_index_r == i_scale_index_r + INDEX_BITS'(1));
      end
      if (|i_update) begin
        assert (i_scale_index_r != i_index_r);
      end
    end
  end

endmodule
