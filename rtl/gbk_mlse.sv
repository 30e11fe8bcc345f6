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

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int BLOCKS = SYMBOLS / MLSE_BLOCK;

  // Cycles after the input cycle 6
  localparam int DETECT_STAGES = 11;
  localparam int START_STAGE = 6;
  localparam int SAMPLE_STAGE = 7;

  logic clear;

  assign clear = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Reference copies, cycle 6
  // ---------------------------------------------------------------------------
  // Each segment tree, and each neighbour word's segment, reads a copy of its
  // own, loaded from the set one cycle ahead of the samples, so that no one
  // register drives the wires to every symbol of the word. The copies carry
  // keep to stop synthesis from joining them.
  localparam int PREV_COPY = BLOCKS;
  localparam int NEXT_COPY = BLOCKS + 1;
  localparam int COPIES = BLOCKS + 2;

  (* keep *) ref_table_t [COPIES-1:0] target_copy_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < COPIES; b++) begin
      target_copy_r[b] <= i_set.target;
    end
  end

  // ---------------------------------------------------------------------------
  // Previous word's last segment
  // ---------------------------------------------------------------------------
  sample_t [MLSE_BLOCK-1:0] history_r;
  logic                     history_valid_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      history_valid_r <= 1'b0;
    end else begin
      history_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    history_r <= i_y[SYMBOLS-MLSE_BLOCK+:MLSE_BLOCK];
  end

  // ---------------------------------------------------------------------------
  // Word control, cycles 7 to 17
  // ---------------------------------------------------------------------------
  // Stage s of each register is cycle 7+s. The next word is on i_valid while
  // this word is in cycle 7.
  logic [DETECT_STAGES-1:0] valid_r;
  logic [  START_STAGE-1:0] prev_ok_r;
  logic [  START_STAGE-1:1] next_ok_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      valid_r   <= '0;
      prev_ok_r <= '0;
      next_ok_r <= '0;
    end else begin
      valid_r   <= {valid_r[DETECT_STAGES-2:0], i_valid};
      prev_ok_r <= {prev_ok_r[START_STAGE-2:0], history_valid_r};
      next_ok_r <= {next_ok_r[START_STAGE-2:1], i_valid};
    end
  end

  assign o_valid = valid_r[DETECT_STAGES-1];

  // ---------------------------------------------------------------------------
  // References for the next word's segment, cycle 7
  // ---------------------------------------------------------------------------
  // The end vector's row minimum reads a copy of its own, to keep the fan-out
  // of the segment's copy off that path. Its bounds are formed a cycle ahead
  // of the samples.
  (* keep *)
  ref_table_t next_target_r;
  (* keep *)
  ref_table_t end_target_r;
  row_split_t end_split_r;

  always_ff @(posedge i_clk) begin
    next_target_r <= target_copy_r[NEXT_COPY];
    end_target_r  <= target_copy_r[NEXT_COPY];
    end_split_r   <= row_split(target_copy_r[NEXT_COPY]);
  end

  // ---------------------------------------------------------------------------
  // Samples and references held for the last level
  // ---------------------------------------------------------------------------
  sample_t    [SAMPLE_STAGE-1:0][SYMBOLS-1:0] y_r;
  ref_table_t [SAMPLE_STAGE-1:0]              target_r;

  always_ff @(posedge i_clk) begin
    y_r[0]      <= i_y;
    target_r[0] <= target_copy_r[PREV_COPY];
    for (int s = 1; s < SAMPLE_STAGE; s++) begin
      y_r[s]      <= y_r[s-1];
      target_r[s] <= target_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Segment trees
  // ---------------------------------------------------------------------------
  // Own segments take their branch metrics in cycle 7. The previous word's
  // segment is formed in the same cycle with this word's references, and the
  // next word's first segment in cycle 8, when it reaches the input.
  mat_t     [MLSE_BLOCK-1:0]                     prev_bm;
  mat_t     [MLSE_BLOCK-1:0]                     next_bm;
  mag_vec_t                                      next_end;
  mat_t     [    BLOCKS-1:0][    MLSE_BLOCK-1:0] own_bm;

  vec_t                                          prev_fwd_start;
  vec_t                                          next_bwd_start;
  vec_t     [    BLOCKS-1:0]                     own_fwd_start;
  vec_t     [    BLOCKS-1:0]                     own_bwd_start;
  p2_mat_t  [    BLOCKS-1:0][ SEGMENT_PAIRS-1:0] own_p2;
  p4_mat_t  [    BLOCKS-1:0][ SEGMENT_QUADS-1:0] own_p4;
  p8_mat_t  [    BLOCKS-1:0][SEGMENT_OCTETS-1:0] own_p8;
  p8_mat_t  [    BLOCKS-1:0]                     own_p8_late;

  always_comb begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      prev_bm[n] = branch_metrics(history_r[n], target_copy_r[PREV_COPY]);
    end
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      next_bm[n] = branch_metrics(i_y[n], next_target_r);
    end
    next_end = row_min_pick(error_magnitudes(i_y[MLSE_BLOCK-1], end_target_r), i_y[MLSE_BLOCK-1],
                            end_split_r);
    for (int b = 0; b < BLOCKS; b++) begin
      for (int n = 0; n < MLSE_BLOCK; n++) begin
        own_bm[b][n] = branch_metrics(i_y[MLSE_BLOCK*b+n], target_copy_r[b]);
      end
    end
  end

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
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_valid    (history_valid_r),
      .i_bm       (prev_bm),
      .i_end      ('0),
      .o_p2       (prev_p2),
      .o_p4       (prev_p4),
      .o_p8       (prev_p8),
      .o_p8_late  (prev_p8_late),
      .o_fwd_start(prev_fwd_start),
      .o_bwd_start(prev_bwd_start)
  );

  gbk_mlse_tree #(
      .END_GIVEN(1'b1)
  ) u_next_tree (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_valid    (i_valid),
      .i_bm       (next_bm),
      .i_end      (next_end),
      .o_p2       (next_p2),
      .o_p4       (next_p4),
      .o_p8       (next_p8),
      .o_p8_late  (next_p8_late),
      .o_fwd_start(next_fwd_start),
      .o_bwd_start(next_bwd_start)
  );

  for (genvar b = 0; b < BLOCKS; b++) begin : g_segment
    gbk_mlse_tree #(
        .END_GIVEN(1'b0)
    ) u_tree (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_soft_rst (i_soft_rst),
        .i_valid    (i_valid),
        .i_bm       (own_bm[b]),
        .i_end      ('0),
        .o_p2       (own_p2[b]),
        .o_p4       (own_p4[b]),
        .o_p8       (own_p8[b]),
        .o_p8_late  (own_p8_late[b]),
        .o_fwd_start(own_fwd_start[b]),
        .o_bwd_start(own_bwd_start[b])
    );
  end

  logic unused_neighbours;
  assign unused_neighbours = ^{
    prev_p2, prev_p4, prev_p8, prev_p8_late, prev_bwd_start,
    next_p2, next_p4, next_p8, next_p8_late, next_fwd_start,
    own_fwd_start[BLOCKS-1], own_bwd_start[0], i_set.set_id, i_set.mlse_en
  };

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  // A neighbour word that does not count leaves equal metrics at the edge of
  // this word.
  vec_t                              first_fwd_start;
  vec_t                              last_bwd_start;
  dec_t [BLOCKS-1:0][MLSE_BLOCK-1:0] block_dec;

  assign first_fwd_start = prev_ok_r[START_STAGE-1] ? prev_fwd_start : '0;
  assign last_bwd_start  = next_ok_r[START_STAGE-1] ? next_bwd_start : '0;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    vec_t fwd_start;
    vec_t bwd_start;

    assign fwd_start = b == 0 ? first_fwd_start : own_fwd_start[(b+BLOCKS-1)%BLOCKS];
    assign bwd_start = b == BLOCKS - 1 ? last_bwd_start : own_bwd_start[(b+1)%BLOCKS];

    gbk_mlse_block u_block (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_soft_rst (i_soft_rst),
        .i_valid    (valid_r[START_STAGE-1]),
        .i_fwd_start(fwd_start),
        .i_bwd_start(bwd_start),
        .i_p8       (own_p8[b]),
        .i_p8_late  (own_p8_late[b]),
        .i_p4       (own_p4[b]),
        .i_p2       (own_p2[b]),
        .i_y        (y_r[SAMPLE_STAGE-1][MLSE_BLOCK*b+:MLSE_BLOCK]),
        .i_target   (target_r[SAMPLE_STAGE-1]),
        .o_dec      (block_dec[b])
    );
  end

  assign o_dec = block_dec;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= MLSE_BLOCK && SYMBOLS % MLSE_BLOCK == 0)
    else $fatal(1, "The MLSE needs SYMBOLS to be a multiple of 16");
  end

  // Cycles since either reset, saturating at the detector's depth
  int unsigned run_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      run_r <= 0;
    end else if (run_r < DETECT_STAGES) begin
      run_r <= run_r + 1;
    end
  end

  // verilator lint_off TICKCOUNT
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (run_r >= DETECT_STAGES && $past(
      i_valid, DETECT_STAGES
  )));
  // verilator lint_on TICKCOUNT

  a_history_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(clear) |-> !history_valid_r);

  a_first_word_no_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r < START_STAGE |->
      !prev_ok_r[START_STAGE-1]);

  // Every copy of the references holds the set that the word's samples meet
  ref_table_t check_target_r;
  set_id_t    check_set_id_r;

  always_ff @(posedge i_clk) begin
    check_target_r <= i_set.target;
    check_set_id_r <= i_set.set_id;
  end

  function automatic logic copies_match(ref_table_t [BLOCKS-1:0] copies, ref_table_t target);
    logic match;
    match = 1'b1;
    for (int b = 0; b < BLOCKS; b++) begin
      match &= copies[b] == target;
    end
    return match;
  endfunction

  a_segment_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r >= 1 |-> copies_match(
      target_copy_r[BLOCKS-1:0], check_target_r
  ) && target_copy_r[PREV_COPY] == check_target_r && target_copy_r[NEXT_COPY] == check_target_r)
  else $error("segment references differ from set %0d", check_set_id_r);

  a_next_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r >= 2 |-> next_target_r == $past(
      check_target_r
  ) && end_target_r == $past(
      check_target_r
  ));

  a_next_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r >= 2 && i_valid |-> squares(
      next_end
  ) == branch_row_min(
      i_y[MLSE_BLOCK-1], end_target_r
  ))
  else $error("end vector %h differs from the row minimum", next_end);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_dec));
`endif

endmodule
