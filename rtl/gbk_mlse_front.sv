// =============================================================================
// gbk_mlse_front.sv : MLSE reference copies, history and word control
// =============================================================================

module gbk_mlse_front
  import gbk_pkg::*;
  import gbk_mlse_pkg::*;
#(
    parameter  int SYMBOLS = 128,
    localparam int BLOCKS  = SYMBOLS / MLSE_BLOCK
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // FFE output, cycle 6, and the set of the word that follows it, cycle 5
    input logic                    i_valid,
    input sample_t   [SYMBOLS-1:0] i_y,
    input mlse_set_t               i_set,

    // Samples and references to the segment trees
    output logic                        o_prev_valid,
    output sample_t    [MLSE_BLOCK-1:0] o_prev_y,
    output ref_table_t                  o_prev_target,
    output ref_table_t                  o_next_target,
    output ref_table_t                  o_end_target,
    output row_split_t                  o_end_split,
    output ref_table_t [    BLOCKS-1:0] o_own_target,

    // Start vectors from the segment trees, cycle 12
    input vec_t              i_prev_fwd_start,
    input vec_t              i_next_bwd_start,
    input vec_t [BLOCKS-1:0] i_own_fwd_start,
    input vec_t [BLOCKS-1:0] i_own_bwd_start,

    // Start vectors, samples and references to the blocks
    output logic                     o_block_valid,
    output vec_t       [ BLOCKS-1:0] o_fwd_start,
    output vec_t       [ BLOCKS-1:0] o_bwd_start,
    output sample_t    [SYMBOLS-1:0] o_y,
    output ref_table_t               o_target,

    // Decisions valid, cycle 17
    output logic o_valid
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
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

  assign o_prev_valid  = history_valid_r;
  assign o_prev_y      = history_r;
  assign o_prev_target = target_copy_r[PREV_COPY];
  assign o_own_target  = target_copy_r[BLOCKS-1:0];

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

  assign o_block_valid = valid_r[START_STAGE-1];
  assign o_valid       = valid_r[DETECT_STAGES-1];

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

  assign o_next_target = next_target_r;
  assign o_end_target  = end_target_r;
  assign o_end_split   = end_split_r;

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

  assign o_y      = y_r[SAMPLE_STAGE-1];
  assign o_target = target_r[SAMPLE_STAGE-1];

  // ---------------------------------------------------------------------------
  // Start vectors of the blocks
  // ---------------------------------------------------------------------------
  // A neighbour word that does not count leaves equal metrics at the edge of
  // this word.
  vec_t first_fwd_start;
  vec_t last_bwd_start;

  assign first_fwd_start = prev_ok_r[START_STAGE-1] ? i_prev_fwd_start : '0;
  assign last_bwd_start  = next_ok_r[START_STAGE-1] ? i_next_bwd_start : '0;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    assign o_fwd_start[b] = b == 0 ? first_fwd_start : i_own_fwd_start[(b+BLOCKS-1)%BLOCKS];
    assign o_bwd_start[b] = b == BLOCKS - 1 ? last_bwd_start : i_own_bwd_start[(b+1)%BLOCKS];
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_own_fwd_start[BLOCKS-1], i_own_bwd_start[0], i_set.set_id,
                           i_set.mlse_en};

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

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
