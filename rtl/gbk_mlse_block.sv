// =============================================================================
// gbk_mlse_block.sv : MLSE down-sweep and decisions of one block
// =============================================================================

module gbk_mlse_block
  import gbk_pkg::*;
  import gbk_mlse_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // Start vectors from the neighbouring segments, cycle 12
    input logic i_valid,
    input vec_t i_fwd_start,
    input vec_t i_bwd_start,

    // The block's own products, each in the cycle of its level
    input p8_mat_t [SEGMENT_OCTETS-1:0] i_p8,
    input p8_mat_t                      i_p8_late,
    input p4_mat_t [ SEGMENT_QUADS-1:0] i_p4,
    input p2_mat_t [ SEGMENT_PAIRS-1:0] i_p2,

    // Samples and references for the last level, cycle 13
    input sample_t    [MLSE_BLOCK-1:0] i_y,
    input ref_table_t                  i_target,

    // Decisions, cycle 17
    output dec_t [MLSE_BLOCK-1:0] o_dec
);

  // Forward index k holds the metric after k symbols of the block, and
  // backward index k the metric from symbol k-1 to the window's end, so
  // symbol n is decided from index n+1 of both.

  // ---------------------------------------------------------------------------
  // Level 1, span 8
  // ---------------------------------------------------------------------------
  vec_t [1:0] fwd_l1_r;
  vec_t [2:1] bwd_l1_r;

  always_ff @(posedge i_clk) begin
    fwd_l1_r[0] <= i_fwd_start;
    fwd_l1_r[1] <= vec_mat(i_fwd_start, widen_p8(i_p8[0]));
    bwd_l1_r[1] <= mat_vec(widen_p8(i_p8[1]), i_bwd_start);
    bwd_l1_r[2] <= i_bwd_start;
  end

  // ---------------------------------------------------------------------------
  // Level 2, span 4, and the error magnitudes for level 4
  // ---------------------------------------------------------------------------
  // The branch metrics are formed a second time from the held samples,
  // because holding the matrices from cycle 7 would cost far more flops.
  // The magnitudes are registered a cycle ahead of their squares, so the
  // subtract and the squarer never share a cycle.
  vec_t     [           4:0] fwd_l2_r;
  vec_t     [           4:1] bwd_l2_r;
  mag_mat_t [MLSE_BLOCK-1:0] mag_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      for (int i = 0; i < LEVELS; i++) begin
        for (int j = 0; j < LEVELS; j++) begin
          mag_r[n][i][j] <= error_magnitude(i_y[n], i_target[j][i]);
        end
      end
    end
    fwd_l2_r[0] <= fwd_l1_r[0];
    fwd_l2_r[1] <= vec_mat(fwd_l1_r[0], widen_p4(i_p4[0]));
    fwd_l2_r[2] <= fwd_l1_r[1];
    fwd_l2_r[3] <= vec_mat(fwd_l1_r[1], widen_p4(i_p4[2]));
    fwd_l2_r[4] <= vec_mat(fwd_l1_r[1], widen_p8(i_p8_late));
    bwd_l2_r[1] <= mat_vec(widen_p4(i_p4[1]), bwd_l1_r[1]);
    bwd_l2_r[2] <= bwd_l1_r[1];
    bwd_l2_r[3] <= mat_vec(widen_p4(i_p4[3]), bwd_l1_r[2]);
    bwd_l2_r[4] <= bwd_l1_r[2];
  end

  // ---------------------------------------------------------------------------
  // Level 3, span 2, and the branch metrics for level 4
  // ---------------------------------------------------------------------------
  vec_t    [           8:0] fwd_l3_r;
  vec_t    [           8:1] bwd_l3_r;
  bm_mat_t [MLSE_BLOCK-1:0] bm_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < 4; q++) begin
      fwd_l3_r[2*q]   <= fwd_l2_r[q];
      fwd_l3_r[2*q+1] <= vec_mat(fwd_l2_r[q], widen_p2(i_p2[2*q]));
      bwd_l3_r[2*q+1] <= mat_vec(widen_p2(i_p2[2*q+1]), bwd_l2_r[q+1]);
      bwd_l3_r[2*q+2] <= bwd_l2_r[q+1];
    end
    fwd_l3_r[8] <= fwd_l2_r[4];
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      for (int i = 0; i < LEVELS; i++) begin
        for (int j = 0; j < LEVELS; j++) begin
          bm_r[n][i][j] <= square(mag_r[n][i][j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Level 4, single symbols
  // ---------------------------------------------------------------------------
  vec_t [MLSE_BLOCK:1] fwd_l4_r;
  vec_t [MLSE_BLOCK:1] bwd_l4_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SEGMENT_PAIRS; p++) begin
      fwd_l4_r[2*p+1] <= vec_mat(fwd_l3_r[p], widen_bm(bm_r[2*p]));
      fwd_l4_r[2*p+2] <= fwd_l3_r[p+1];
      bwd_l4_r[2*p+1] <= mat_vec(widen_bm(bm_r[2*p+1]), bwd_l3_r[p+1]);
      bwd_l4_r[2*p+2] <= bwd_l3_r[p+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  // Held inverted, so that the flip-flops' inverting outputs drive o_dec
  // without an inverter. The decision select outside reads the port late.
  dec_t [MLSE_BLOCK-1:0] dec_n_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      dec_n_r[n] <= ~decide(fwd_l4_r[n+1], bwd_l4_r[n+1]);
    end
  end

  assign o_dec = ~dec_n_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Valid of the word in cycles 13 to 16, for the bound checks only
  localparam int CHECK_STAGES = 4;
  logic [CHECK_STAGES-1:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[CHECK_STAGES-2:0], i_valid};
    end
  end

  function automatic logic vectors_within(vec_t [MLSE_BLOCK:1] vectors, int limit);
    logic bounded;
    bounded = 1'b1;
    for (int k = 1; k <= MLSE_BLOCK; k++) begin
      bounded &= vec_within(vectors[k], limit);
    end
    return bounded;
  endfunction

  a_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> vec_within(
      i_fwd_start, START_MAX
  ) && vec_within(
      i_bwd_start, START_MAX
  ));

  a_vector_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[3] |-> vectors_within(
      fwd_l4_r, VECTOR_MAX
  ) && vectors_within(
      bwd_l4_r, VECTOR_MAX
  ));
`endif

endmodule
