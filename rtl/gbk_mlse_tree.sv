// =============================================================================
// gbk_mlse_tree.sv : MLSE segment tree and start vectors
// =============================================================================

module gbk_mlse_tree
  import gbk_pkg::*;
  import gbk_mlse_pkg::*;
#(
    parameter bit END_GIVEN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // Samples and references of the segment, whose branch metrics are
    // registered here in cycle c, and the copy and bounds that the end vector
    // reads (END_GIVEN only)
    input logic                        i_valid,
    input sample_t    [MLSE_BLOCK-1:0] i_y,
    input ref_table_t                  i_target,
    input ref_table_t                  i_end_target,
    input row_split_t                  i_end_split,

    // Products held for the down-sweep
    output p2_mat_t [ SEGMENT_PAIRS-1:0] o_p2,
    output p4_mat_t [ SEGMENT_QUADS-1:0] o_p4,
    output p8_mat_t [SEGMENT_OCTETS-1:0] o_p8,
    output p8_mat_t                      o_p8_late,

    // Vectors over the whole segment from equal metrics at its far end
    output vec_t o_fwd_start,
    output vec_t o_bwd_start
);

  // ---------------------------------------------------------------------------
  // Hold depths
  // ---------------------------------------------------------------------------
  // Stage h of a product is registered in cycle c+1+h (P2), c+2+h (P4) or
  // c+3+h (P8). The down-sweep reads P8 at c+5 and c+6, P4 at c+6 and P2 at
  // c+7.
  localparam int P2_HOLD = 7;
  localparam int P4_HOLD = 5;
  localparam int P8_HOLD = 4;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  bm_mat_t [    MLSE_BLOCK-1:0]                     bm_r;
  p2_mat_t [       P2_HOLD-2:0][ SEGMENT_PAIRS-1:0] p2_r;
  p4_mat_t [       P4_HOLD-2:0][ SEGMENT_QUADS-1:0] p4_r;
  p8_mat_t [       P8_HOLD-3:0][SEGMENT_OCTETS-1:0] p8_r;
  // Port stages
  p2_mat_t [ SEGMENT_PAIRS-1:0]                     p2_port_n_r;
  p4_mat_t [ SEGMENT_QUADS-1:0]                     p4_port_n_r;
  p8_mat_t [SEGMENT_OCTETS-1:0]                     p8_port_n_r;
  p8_mat_t                                          p8_late_n_r;

  // The late stage loads from a copy, so that the port stage drives the port
  // alone. Synthesis would join the equal registers again without the keep.
  (* keep *)
  p8_mat_t                                          p8_late_copy_n_r;

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  // They are formed right behind the inputs, so that the metric logic's own
  // delay covers part of the hold margin that an input needs against this
  // unit's clock tree.
  mat_t    [    MLSE_BLOCK-1:0]                     bm_nxt;

  always_comb begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      bm_nxt[n] = branch_metrics(i_y[n], i_target);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      bm_r[n] <= narrow_bm(bm_nxt[n]);
    end

    for (int p = 0; p < SEGMENT_PAIRS; p++) begin
      p2_r[0][p] <= narrow_p2(mat_mul(widen_bm(bm_r[2*p]), widen_bm(bm_r[2*p+1])));
    end
    for (int q = 0; q < SEGMENT_QUADS; q++) begin
      p4_r[0][q] <= narrow_p4(mat_mul(widen_p2(p2_r[0][2*q]), widen_p2(p2_r[0][2*q+1])));
    end
    for (int o = 0; o < SEGMENT_OCTETS; o++) begin
      p8_r[0][o] <= narrow_p8(mat_mul(widen_p4(p4_r[0][2*o]), widen_p4(p4_r[0][2*o+1])));
    end

    for (int h = 1; h < P2_HOLD - 1; h++) begin
      p2_r[h] <= p2_r[h-1];
    end
    for (int h = 1; h < P4_HOLD - 1; h++) begin
      p4_r[h] <= p4_r[h-1];
    end
    for (int h = 1; h < P8_HOLD - 2; h++) begin
      p8_r[h] <= p8_r[h-1];
    end
    p2_port_n_r <= ~p2_r[P2_HOLD-2];
    p4_port_n_r <= ~p4_r[P4_HOLD-2];
    p8_port_n_r <= ~p8_r[P8_HOLD-3];
    p8_late_copy_n_r <= ~p8_r[P8_HOLD-3][SEGMENT_OCTETS-1];
    p8_late_n_r <= p8_late_copy_n_r;
  end

  // Every register that drives an output is held inverted, so that the
  // flip-flops' inverting outputs drive the ports without an inverter. The
  // block reads each in a min-plus level, which leaves the ports little time.
  assign o_p2      = ~p2_port_n_r;
  assign o_p4      = ~p4_port_n_r;
  assign o_p8      = ~p8_port_n_r;
  assign o_p8_late = ~p8_late_n_r;

  // ---------------------------------------------------------------------------
  // Forward start vector
  // ---------------------------------------------------------------------------
  // Spans 2, 4, 8 and 16 in cycles c+2 to c+5
  vec_t fwd_span2_r;
  vec_t fwd_span4_r;
  vec_t fwd_span8_r;
  vec_t fwd_span16_n_r;

  always_ff @(posedge i_clk) begin
    fwd_span2_r    <= col_min(widen_p2(p2_r[0][0]));
    fwd_span4_r    <= vec_mat(fwd_span2_r, widen_p2(p2_r[1][1]));
    fwd_span8_r    <= vec_mat(fwd_span4_r, widen_p4(p4_r[1][1]));
    fwd_span16_n_r <= ~vec_mat(fwd_span8_r, widen_p8(p8_r[1][1]));
  end

  assign o_fwd_start = ~fwd_span16_n_r;

  // ---------------------------------------------------------------------------
  // Backward start vector
  // ---------------------------------------------------------------------------
  vec_t bwd_span2_r;
  vec_t bwd_span4_r;
  vec_t bwd_span8_r;
  vec_t bwd_span16_n_r;

  if (END_GIVEN) begin : g_end_given
    // The last symbol's row minimum comes with the branch metrics, so the
    // vector is ready in cycle c+4, one cycle ahead of the products' chain.
    // It arrives as error magnitudes and is squared in front of the first
    // step, so that cycle c ends the row minimum with one select.
    mag_vec_t end_nxt;
    mag_vec_t end_r;

    assign end_nxt = row_min_pick(
        error_magnitudes(i_y[MLSE_BLOCK-1], i_end_target), i_y[MLSE_BLOCK-1], i_end_split
    );

    always_ff @(posedge i_clk) begin
      end_r          <= end_nxt;
      bwd_span2_r    <= mat_vec(widen_bm(bm_r[MLSE_BLOCK-2]), squares(end_r));
      bwd_span4_r    <= mat_vec(widen_p2(p2_r[0][SEGMENT_PAIRS-2]), bwd_span2_r);
      bwd_span8_r    <= mat_vec(widen_p4(p4_r[0][SEGMENT_QUADS-2]), bwd_span4_r);
      bwd_span16_n_r <= ~mat_vec(widen_p8(p8_r[0][0]), bwd_span8_r);
    end
  end else begin : g_end_formed
    logic unused_end;
    assign unused_end = ^{i_end_target, i_end_split};

    always_ff @(posedge i_clk) begin
      bwd_span2_r <= row_min(widen_p2(p2_r[0][SEGMENT_PAIRS-1]));
      bwd_span4_r <= mat_vec(widen_p2(p2_r[1][SEGMENT_PAIRS-2]), bwd_span2_r);
      bwd_span8_r <= mat_vec(widen_p4(p4_r[1][SEGMENT_QUADS-2]), bwd_span4_r);
      bwd_span16_n_r <= ~mat_vec(widen_p8(p8_r[1][0]), bwd_span8_r);
    end
  end

  assign o_bwd_start = ~bwd_span16_n_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Valid of the word in cycles c to c+5, for the bound checks only
  localparam int CHECK_STAGES = 6;
  logic [CHECK_STAGES-1:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[CHECK_STAGES-2:0], i_valid};
    end
  end

  function automatic logic pairs_within(p2_mat_t [SEGMENT_PAIRS-1:0] pairs);
    logic bounded;
    bounded = 1'b1;
    for (int p = 0; p < SEGMENT_PAIRS; p++) begin
      bounded &= mat_within(widen_p2(pairs[p]), 2 * BM_MAX);
    end
    return bounded;
  endfunction

  function automatic logic symbols_within(mat_t [MLSE_BLOCK-1:0] bm);
    logic bounded;
    bounded = 1'b1;
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      bounded &= mat_within(bm[n], BM_MAX);
    end
    return bounded;
  endfunction

  function automatic logic quads_within(p4_mat_t [SEGMENT_QUADS-1:0] quads);
    logic bounded;
    bounded = 1'b1;
    for (int q = 0; q < SEGMENT_QUADS; q++) begin
      bounded &= mat_within(widen_p4(quads[q]), 4 * BM_MAX);
    end
    return bounded;
  endfunction

  a_bm_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> symbols_within(bm_nxt));

  if (END_GIVEN) begin : g_end_check
    a_end_row_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> squares(
        g_end_given.end_nxt
    ) == branch_row_min(
        i_y[MLSE_BLOCK-1], i_end_target
    ))
    else $error("end vector %h differs from the row minimum", g_end_given.end_nxt);
  end

  a_p2_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[1] |-> pairs_within(p2_r[0]));

  a_p4_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[2] |-> quads_within(p4_r[0]));

  a_p8_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[3] |-> mat_within(
      widen_p8(p8_r[0][0]), 8 * BM_MAX
  ) && mat_within(
      widen_p8(p8_r[0][1]), 8 * BM_MAX
  ));

  a_fwd_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[5] |-> vec_within(
      o_fwd_start, START_MAX
  ));

  a_bwd_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[END_GIVEN?4 : 5] |-> vec_within(
      o_bwd_start, START_MAX
  ));
`endif

endmodule
