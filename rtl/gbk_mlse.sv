// =============================================================================
// gbk_mlse.sv : windowed 4-state MLSE detector
// =============================================================================

module gbk_mlse
  import gbk_pkg::*;
  import gbk_mlse_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // FFE output, cycle 6, and the set of the word that follows it, cycle 5
    input logic                    i_valid,
    input sample_t   [SYMBOLS-1:0] i_y,
    input mlse_set_t               i_set,

    // Decisions, cycle 17
    output logic               o_valid,
    output dec_t [SYMBOLS-1:0] o_dec
);

  localparam int BLOCKS = SYMBOLS / MLSE_BLOCK;

  // ---------------------------------------------------------------------------
  // Samples, reference copies and word control
  // ---------------------------------------------------------------------------
  logic                                            prev_valid;
  sample_t    [MLSE_BLOCK-1:0]                     prev_y;
  ref_table_t                                      prev_target;
  ref_table_t                                      next_target;
  ref_table_t                                      end_target;
  row_split_t                                      end_split;
  ref_table_t [    BLOCKS-1:0]                     own_target;

  vec_t                                            prev_fwd_start;
  vec_t                                            next_bwd_start;
  vec_t       [    BLOCKS-1:0]                     own_fwd_start;
  vec_t       [    BLOCKS-1:0]                     own_bwd_start;
  p2_mat_t    [    BLOCKS-1:0][ SEGMENT_PAIRS-1:0] own_p2;
  p4_mat_t    [    BLOCKS-1:0][ SEGMENT_QUADS-1:0] own_p4;
  p8_mat_t    [    BLOCKS-1:0][SEGMENT_OCTETS-1:0] own_p8;
  p8_mat_t    [    BLOCKS-1:0]                     own_p8_late;

  logic                                            block_valid;
  vec_t       [    BLOCKS-1:0]                     block_fwd_start;
  vec_t       [    BLOCKS-1:0]                     block_bwd_start;
  sample_t    [   SYMBOLS-1:0]                     block_y;
  ref_table_t                                      block_target;

  gbk_mlse_front #(
      .SYMBOLS(SYMBOLS)
  ) u_front (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_rst      (i_soft_rst),
      .i_valid         (i_valid),
      .i_y             (i_y),
      .i_set           (i_set),
      .o_prev_valid    (prev_valid),
      .o_prev_y        (prev_y),
      .o_prev_target   (prev_target),
      .o_next_target   (next_target),
      .o_end_target    (end_target),
      .o_end_split     (end_split),
      .o_own_target    (own_target),
      .i_prev_fwd_start(prev_fwd_start),
      .i_next_bwd_start(next_bwd_start),
      .i_own_fwd_start (own_fwd_start),
      .i_own_bwd_start (own_bwd_start),
      .o_block_valid   (block_valid),
      .o_fwd_start     (block_fwd_start),
      .o_bwd_start     (block_bwd_start),
      .o_y             (block_y),
      .o_target        (block_target),
      .o_valid         (o_valid)
  );

  // ---------------------------------------------------------------------------
  // Segment trees
  // ---------------------------------------------------------------------------
  // Only the start vector that faces this word is used from each neighbour
  p2_mat_t [ SEGMENT_PAIRS-1:0] prev_p2;
  p4_mat_t [ SEGMENT_QUADS-1:0] prev_p4;
  p8_mat_t [SEGMENT_OCTETS-1:0] prev_p8;
  p8_mat_t                      prev_p8_late;
  vec_t                         prev_bwd_start;
  p2_mat_t [ SEGMENT_PAIRS-1:0] next_p2;
  p4_mat_t [ SEGMENT_QUADS-1:0] next_p4;
  p8_mat_t [SEGMENT_OCTETS-1:0] next_p8;
  p8_mat_t                      next_p8_late;
  vec_t                         next_fwd_start;

  gbk_mlse_tree #(
      .END_GIVEN(1'b0)
  ) u_prev_tree (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (i_soft_rst),
      .i_valid     (prev_valid),
      .i_y         (prev_y),
      .i_target    (prev_target),
      .i_end_target('0),
      .i_end_split ('0),
      .o_p2        (prev_p2),
      .o_p4        (prev_p4),
      .o_p8        (prev_p8),
      .o_p8_late   (prev_p8_late),
      .o_fwd_start (prev_fwd_start),
      .o_bwd_start (prev_bwd_start)
  );

  gbk_mlse_tree #(
      .END_GIVEN(1'b1)
  ) u_next_tree (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (i_soft_rst),
      .i_valid     (i_valid),
      .i_y         (i_y[MLSE_BLOCK-1:0]),
      .i_target    (next_target),
      .i_end_target(end_target),
      .i_end_split (end_split),
      .o_p2        (next_p2),
      .o_p4        (next_p4),
      .o_p8        (next_p8),
      .o_p8_late   (next_p8_late),
      .o_fwd_start (next_fwd_start),
      .o_bwd_start (next_bwd_start)
  );

  for (genvar b = 0; b < BLOCKS; b++) begin : g_segment
    gbk_mlse_tree #(
        .END_GIVEN(1'b0)
    ) u_tree (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_soft_rst  (i_soft_rst),
        .i_valid     (i_valid),
        .i_y         (i_y[MLSE_BLOCK*b+:MLSE_BLOCK]),
        .i_target    (own_target[b]),
        .i_end_target('0),
        .i_end_split ('0),
        .o_p2        (own_p2[b]),
        .o_p4        (own_p4[b]),
        .o_p8        (own_p8[b]),
        .o_p8_late   (own_p8_late[b]),
        .o_fwd_start (own_fwd_start[b]),
        .o_bwd_start (own_bwd_start[b])
    );
  end

  logic unused_neighbours;
  assign unused_neighbours = ^{
    prev_p2, prev_p4, prev_p8, prev_p8_late, prev_bwd_start,
    next_p2, next_p4, next_p8, next_p8_late, next_fwd_start
  };

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  dec_t [BLOCKS-1:0][MLSE_BLOCK-1:0] block_dec;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    gbk_mlse_block u_block (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_soft_rst (i_soft_rst),
        .i_valid    (block_valid),
        .i_fwd_start(block_fwd_start[b]),
        .i_bwd_start(block_bwd_start[b]),
        .i_p8       (own_p8[b]),
        .i_p8_late  (own_p8_late[b]),
        .i_p4       (own_p4[b]),
        .i_p2       (own_p2[b]),
        .i_y        (block_y[MLSE_BLOCK*b+:MLSE_BLOCK]),
        .i_target   (block_target),
        .o_dec      (block_dec[b])
    );
  end

  assign o_dec = block_dec;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_x_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_dec));
`endif

endmodule
