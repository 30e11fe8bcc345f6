// =============================================================================
// gbk_cal_og.sv : offset and gain estimators and calibration window
// =============================================================================

module gbk_cal_og
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_cal_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input cal_cfg_t i_cfg,

    // Corrected samples, cycle 3, and clip flags of the aligned word, cycle 1
    input logic                      i_valid,
    input sample_t [    SYMBOLS-1:0] i_sample,
    input logic    [INTERLEAVES-1:0] i_clip,

    // Stored trims and residues, the start values
    input trim_t       [INTERLEAVES-1:0] i_trim_offset,
    input trim_t       [INTERLEAVES-1:0] i_trim_gain,
    input res_offset_t [INTERLEAVES-1:0] i_res_offset,
    input res_gain_t   [INTERLEAVES-1:0] i_res_gain,

    // Live trims and residues, used while the loop is enabled
    output trim_t       [INTERLEAVES-1:0] o_trim_offset,
    output trim_t       [INTERLEAVES-1:0] o_trim_gain,
    output res_offset_t [INTERLEAVES-1:0] o_res_offset,
    output res_gain_t   [INTERLEAVES-1:0] o_res_gain,

    // Residue changes to the register file, and hand writes that cancel them
    output res_land_t   o_res_land,
    input  res_cancel_t i_res_cancel,

    // Window shared with the skew estimator
    output logic      o_win_word,
    output logic      o_win_close,
    output logic      o_win_keep,
    output win_log2_t o_win_log2,

    // Status: [0] offset, [1] gain
    output logic [1:0] o_settled,
    output logic [1:0] o_saturated,
    output logic       o_discarded
);

  localparam int LOOPS = 2;
  localparam int LOOP_OFFSET = 0;
  localparam int LOOP_GAIN = 1;
  localparam int INDEX_BITS = $clog2(INTERLEAVES);
  localparam int COUNT_BITS = $clog2(INTERLEAVES + 1);
  localparam int TOTAL_BITS = ABS_BITS + INDEX_BITS;
  localparam int LEAD_BITS = $clog2(TOTAL_BITS);

  // ---------------------------------------------------------------------------
  // Enables
  // ---------------------------------------------------------------------------
  logic             active;
  logic [LOOPS-1:0] enable;
  logic [LOOPS-1:0] enable_r;
  logic [LOOPS-1:0] enable_rr;
  logic [LOOPS-1:0] live;

  assign active = (i_cfg.ofs_en || i_cfg.gain_en || i_cfg.skew_en) && !i_soft_rst;
  assign enable = {i_cfg.gain_en, i_cfg.ofs_en};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= '0;
      enable_rr <= '0;
    end else begin
      enable_r  <= enable;
      enable_rr <= enable_r;
    end
  end

  // A loop enabled again within LIVE_WAIT cycles of its last live cycle is
  // held back until its residue changes have landed, with one spare cycle
  // for the read-ahead register. The wait follows the live history alone,
  // so it does not depend on what the pass wrote.
  localparam int LIVE_WAIT = RES_DELAY + 1;

  logic [LOOPS-1:0][LIVE_WAIT-1:0] live_past_r;
  logic [LOOPS-1:0]                drained;

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      drained[loop] = live_past_r[loop][0] || live_past_r[loop][LIVE_WAIT-1:1] == '0;
    end
  end

  assign live = enable & enable_r & enable_rr & drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_past_r <= '0;
    end else begin
      for (int loop = 0; loop < LOOPS; loop++) begin
        live_past_r[loop] <= {live_past_r[loop][LIVE_WAIT-2:0], live[loop]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gear stages
  // ---------------------------------------------------------------------------
  gear_t [LOOPS-1:0]                stage_r;
  logic  [LOOPS-1:0][GEAR_BITS-1:0] stage_windows_r;
  gear_t                            window_gear;
  logic                             close;
  logic                             keep;

  assign close = o_win_close;
  assign keep  = o_win_keep;

  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      if (!i_rst_n || i_soft_rst || !enable[loop]) begin
        stage_r[loop]         <= '0;
        stage_windows_r[loop] <= '0;
      end else if (keep && live[loop] && stage_r[loop] != gear_t'(GEAR_LAST)) begin
        if (stage_windows_r[loop] == GEAR_BITS'(GEAR_WINDOWS - 1)) begin
          stage_r[loop]         <= stage_r[loop] + gear_t'(1);
          stage_windows_r[loop] <= '0;
        end else begin
          stage_windows_r[loop] <= stage_windows_r[loop] + GEAR_BITS'(1);
        end
      end
    end
  end

  // The shortest window among the enabled loops, tracking when none is
  always_comb begin
    window_gear = gear_t'(GEAR_LAST);
    if (i_cfg.gear_en) begin
      for (int loop = 0; loop < LOOPS; loop++) begin
        if (enable[loop] && stage_r[loop] < window_gear) begin
          window_gear = stage_r[loop];
        end
      end
    end
  end

  // Shifts and tracking of the pass, taken at the close
  shift_t [LOOPS-1:0] shift_nxt;
  shift_t [LOOPS-1:0] shift_r;
  gear_t  [LOOPS-1:0] pass_stage;
  shift_t [LOOPS-1:0] loop_shift;

  assign loop_shift = {i_cfg.gain_shift, i_cfg.ofs_shift};

  function automatic shift_t stage_shift(shift_t shift, gear_t stage);
    logic [LOG2_BITS:0] raised;
    raised = (LOG2_BITS + 1)'(shift) + (LOG2_BITS + 1)'(stage);
    if (raised < (LOG2_BITS + 1)'(GEAR_LAST)) begin
      return '0;
    end
    return shift_t'(raised - (LOG2_BITS + 1)'(GEAR_LAST));
  endfunction

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      pass_stage[loop] = i_cfg.gear_en ? stage_r[loop] : gear_t'(GEAR_LAST);
      shift_nxt[loop]  = stage_shift(loop_shift[loop], pass_stage[loop]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
    end else if (close) begin
      shift_r <= shift_nxt;
    end
  end

  // Settle bounds of the pass, taken at the close
  typedef logic [7:0] bound_t;

  bound_t [LOOPS-1:0] bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else if (close) begin
      bound_r <= {i_cfg.gain_bound, i_cfg.ofs_bound};
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  logic                  restart;
  logic                  read;
  logic [INDEX_BITS-1:0] read_index;
  logic [INDEX_BITS-1:0] fetch_index;

  gbk_cal_window #(
      .SYMBOLS(SYMBOLS)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_active    (active),
      .i_cfg       (i_cfg),
      .i_gear      (window_gear),
      .i_valid     (i_valid),
      .i_sample    (i_sample),
      .o_restart   (restart),
      .o_win_word  (o_win_word),
      .o_win_close (o_win_close),
      .o_win_keep  (o_win_keep),
      .o_win_log2  (o_win_log2),
      .o_discarded (o_discarded),
      .o_read      (read),
      .o_read_index(read_index)
  );

  // The sums are fetched two cycles ahead of the read slot
  assign fetch_index = read_index + INDEX_BITS'(2);

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  logic     [TOTAL_BITS-1:0] total;
  logic     [ LEAD_BITS-1:0] lead;
  logic     [COUNT_BITS-1:0] count;
  win_sum_t                  sum;
  win_abs_t                  magnitude;
  logic                      heavy;

  gbk_cal_sums #(
      .SYMBOLS(SYMBOLS)
  ) u_sums (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (restart),
      .i_word       (o_win_word),
      .i_win_log2   (o_win_log2),
      .i_close      (close),
      .i_sample     (i_sample),
      .i_clip       (i_clip),
      .o_total      (total),
      .o_lead       (lead),
      .o_count      (count),
      .i_fetch_index(fetch_index),
      .o_sum        (sum),
      .o_abs        (magnitude),
      .o_heavy      (heavy)
  );

  // ---------------------------------------------------------------------------
  // Update pass, product stage
  // ---------------------------------------------------------------------------
  localparam int OFS_WIDE_BITS = SUM_BITS + OFS_UPDATE_SHIFT;
  localparam int DIFF_BITS = TOTAL_BITS + 1;
  localparam int GAIN_WIDE_BITS = DIFF_BITS + GAIN_UPDATE_SHIFT;
  localparam int OFS_AMOUNT_BITS = WIN_LOG2_BITS + 1;
  localparam int GAIN_AMOUNT_BITS = LEAD_BITS + 2;

  typedef logic signed [OFS_WIDE_BITS-1:0] ofs_wide_t;
  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [GAIN_WIDE_BITS-1:0] gain_wide_t;

  localparam gain_wide_t STEP_HIGH = GAIN_WIDE_BITS'(2 ** (STEP_BITS - 1) - 1);
  localparam gain_wide_t STEP_LOW = -GAIN_WIDE_BITS'(2 ** (STEP_BITS - 1));

  // Clamped to the step range, which leaves every clamped accumulator result
  // as it would be without the clamp. The accumulator subtracts the step, so
  // no wide negation is needed.
  function automatic step_t clamp_step(gain_wide_t value);
    if (value > STEP_HIGH) begin
      return step_t'(STEP_HIGH);
    end else if (value < STEP_LOW) begin
      return step_t'(STEP_LOW);
    end
    return step_t'(value);
  endfunction

  // The gain difference count * magnitude - total is split over two stages,
  // the product kept in carry-save form, because a ripple multiplier and
  // subtractor in series do not fit one cycle at this clock.
  logic     [COUNT_BITS-1:0][DIFF_BITS-1:0] product_row;
  diff_t                                    product_sum;
  diff_t                                    product_carry;
  win_sum_t                                 ofs_sum_r;
  logic                                     product_heavy_r;
  diff_t                                    product_sum_r;
  diff_t                                    product_carry_r;

  always_comb begin
    for (int bit_index = 0; bit_index < COUNT_BITS; bit_index++) begin
      product_row[bit_index] = count[bit_index] ? DIFF_BITS'(magnitude) << bit_index : '0;
    end
  end

  gbk_csa_tree #(
      .ROWS (COUNT_BITS),
      .WIDTH(DIFF_BITS)
  ) u_product (
      .i_row  (product_row),
      .o_sum  (product_sum),
      .o_carry(product_carry)
  );

  always_ff @(posedge i_clk) begin
    ofs_sum_r       <= sum;
    product_heavy_r <= heavy;
    product_sum_r   <= product_sum;
    product_carry_r <= product_carry;
  end

  // ---------------------------------------------------------------------------
  // Update pass, read stage
  // ---------------------------------------------------------------------------
  ofs_wide_t                       ofs_scaled;
  logic      [OFS_AMOUNT_BITS-1:0] ofs_amount;
  diff_t                           diff_nxt;

  assign ofs_scaled = ofs_wide_t'(ofs_sum_r) <<< OFS_UPDATE_SHIFT;
  assign ofs_amount = OFS_AMOUNT_BITS'(o_win_log2) + OFS_AMOUNT_BITS'(shift_r[LOOP_OFFSET]);
  assign diff_nxt   = product_sum_r + product_carry_r - diff_t'(total);

  localparam int PART_BITS = 14;
  localparam int PART_LIMIT = 2 ** (PART_BITS - 1) - 1;
  localparam int BLOCK_SUM_BITS = PART_BITS + 2;

  typedef logic signed [PART_BITS-1:0] part_t;
  typedef logic signed [BLOCK_SUM_BITS-1:0] block_sum_t;

  localparam gain_wide_t PART_HIGH = GAIN_WIDE_BITS'(PART_LIMIT);

  // Correction before the loop gain in 1/16 of a trim code, clamped
  function automatic part_t settle_part(gain_wide_t value);
    gain_wide_t sixteenths;
    sixteenths = value >>> SETTLE_BOUND_SHIFT;
    return sixteenths > PART_HIGH ? part_t'(PART_LIMIT)
         : sixteenths < -PART_HIGH ? -part_t'(PART_LIMIT) : part_t'(sixteenths);
  endfunction

  logic                       read_r;
  logic      [INDEX_BITS-1:0] index_r;
  logic                       heavy_r;
  step_t                      ofs_step_r;
  diff_t                      diff_r;
  part_t                      ofs_part_r;
  ofs_wide_t                  ofs_whole;

  assign ofs_whole = ofs_scaled >>> o_win_log2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= read_index;
    heavy_r <= product_heavy_r;
    ofs_step_r <= clamp_step(GAIN_WIDE_BITS'(ofs_scaled >>> ofs_amount));
    diff_r <= diff_nxt;
    ofs_part_r <= settle_part(GAIN_WIDE_BITS'(ofs_whole));
  end

  // The gain shift is registered a cycle ahead of the scale stage, from the
  // gain reference's leading one, which holds still through the pass.
  // shift_r changes only at a close, four cycles before the first scale.
  localparam int AMOUNT_COPIES = 4;

  typedef logic [GAIN_AMOUNT_BITS-1:0] gain_amount_t;

  logic [GAIN_AMOUNT_BITS-1:0] gain_amount;

  assign gain_amount = GAIN_AMOUNT_BITS'(lead) + GAIN_AMOUNT_BITS'(1)
                     + GAIN_AMOUNT_BITS'(shift_r[LOOP_GAIN]);

  // The shift amount is held in several equal registers, each of which
  // selects for every fourth bit of the gain shifter, because one register
  // loaded with all the shifter's selects sat at the start of the stage.
  // keep stops synthesis from joining the copies back into one.
  (* keep *)gain_amount_t gain_amount_r[AMOUNT_COPIES];
  gain_amount_t gain_lead_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < AMOUNT_COPIES; copy++) begin
      if (!i_rst_n) begin
        gain_amount_r[copy] <= '0;
      end else begin
        gain_amount_r[copy] <= gain_amount;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_lead_r <= '0;
    end else begin
      gain_lead_r <= GAIN_AMOUNT_BITS'(lead) + GAIN_AMOUNT_BITS'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Update pass, scale stage
  // ---------------------------------------------------------------------------
  // The gain error is shifted by the leading one here, a stage ahead of the
  // accumulators, so that the write holds only the accumulator's adder.
  gain_wide_t                     gain_scaled;
  gain_wide_t [AMOUNT_COPIES-1:0] gain_shifted_copy;
  gain_wide_t                     gain_shifted;
  gain_wide_t                     gain_whole;

  assign gain_scaled = gain_wide_t'(diff_r) <<< GAIN_UPDATE_SHIFT;

  always_comb begin
    for (int copy = 0; copy < AMOUNT_COPIES; copy++) begin
      gain_shifted_copy[copy] = gain_scaled >>> gain_amount_r[copy];
    end
    for (int bit_index = 0; bit_index < GAIN_WIDE_BITS; bit_index++) begin
      gain_shifted[bit_index] = gain_shifted_copy[bit_index%AMOUNT_COPIES][bit_index];
    end
  end

  assign gain_whole = gain_scaled >>> gain_lead_r;

  logic                   scale_r;
  logic  [INDEX_BITS-1:0] scale_index_r;
  logic                   scale_heavy_r;
  logic                   scale_empty_r;
  step_t                  scale_ofs_step_r;
  step_t                  scale_gain_step_r;
  logic  [           1:0] scale_gain_limit_r;
  part_t [     LOOPS-1:0] scale_part_r;
  logic  [     LOOPS-1:0] scale_void_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= 1'b0;
    end else begin
      scale_r <= read_r && active;
    end
  end

  // The accumulator clamps by the limit flags, so the gain step is not
  // clamped here.
  always_ff @(posedge i_clk) begin
    scale_index_r <= index_r;
    scale_heavy_r <= heavy_r;
    scale_empty_r <= total == '0;
    scale_ofs_step_r <= ofs_step_r;
    scale_gain_step_r <= step_t'(gain_shifted);
    scale_gain_limit_r <= {gain_shifted > STEP_HIGH, gain_shifted < STEP_LOW};
    scale_part_r[LOOP_OFFSET] <= ofs_part_r;
    scale_part_r[LOOP_GAIN] <= settle_part(gain_whole);
    scale_void_r[LOOP_OFFSET] <= count == '0;
    scale_void_r[LOOP_GAIN] <= total == '0;
  end

  // ---------------------------------------------------------------------------
  // Update pass, write stage
  // ---------------------------------------------------------------------------
  logic             slot;
  logic [LOOPS-1:0] write;

  assign slot = scale_r && active;
  assign write[LOOP_OFFSET] = slot && !scale_heavy_r;
  assign write[LOOP_GAIN] = slot && !scale_heavy_r && !scale_empty_r;

  // ---------------------------------------------------------------------------
  // Settle test
  // ---------------------------------------------------------------------------
  localparam logic [INDEX_BITS-1:0] INDEX_LAST = INDEX_BITS'(INTERLEAVES - 1);
  localparam int BLOCK_WINDOWS = 4;

  typedef logic [$clog2(BLOCK_WINDOWS)-1:0] block_count_t;

  block_sum_t   [     LOOPS-1:0][INTERLEAVES-1:0] block_sum_r;
  block_sum_t   [     LOOPS-1:0]                  block_read_r;
  block_sum_t   [     LOOPS-1:0]                  block_total;
  block_sum_t   [     LOOPS-1:0]                  total_r;
  logic         [     LOOPS-1:0]                  void_r;
  logic                                           judge_r;
  logic         [INDEX_BITS-1:0]                  judge_index_r;
  logic         [     LOOPS-1:0]                  whole_r;
  logic         [     LOOPS-1:0]                  judged_r;
  block_count_t [     LOOPS-1:0]                  block_count_r;
  logic         [     LOOPS-1:0]                  block_above_r;
  logic         [     LOOPS-1:0]                  block_last;
  logic         [     LOOPS-1:0]                  outside;
  logic         [     LOOPS-1:0]                  above;
  logic         [     LOOPS-1:0]                  settled_r;

  // Block sum of the interleave, read a cycle ahead of the write stage
  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      block_read_r[loop] <= block_sum_r[loop][index_r];
    end
  end

  // A block starts from zero, so the sums left by a first or partial
  // window never need clearing
  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      block_total[loop] = (block_count_r[loop] != '0 ? block_read_r[loop] : '0)
                        + (scale_heavy_r ? '0 : block_sum_t'(scale_part_r[loop]));
    end
  end

  always_ff @(posedge i_clk) begin
    total_r       <= block_total;
    void_r        <= scale_void_r;
    judge_index_r <= scale_index_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_r <= 1'b0;
    end else begin
      judge_r <= slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (judge_r) begin
      for (int loop = 0; loop < LOOPS; loop++) begin
        block_sum_r[loop][judge_index_r] <= total_r[loop];
      end
    end
  end

  // The sums are complete only in the block's fourth window, so the bound
  // is compared there alone. A void window fails the block wherever it falls.
  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      block_last[loop] = block_count_r[loop] == block_count_t'(BLOCK_WINDOWS - 1);
      outside[loop] = total_r[loop] > (block_sum_t'(bound_r[loop]) <<< 2)
                   || total_r[loop] < -(block_sum_t'(bound_r[loop]) <<< 2);
      above[loop] = void_r[loop] || (block_last[loop] && outside[loop]);
    end
  end

  // whole: the loop's enable has held since the write of interleave 0, so
  // the pass is judged
  always_ff @(posedge i_clk) begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      if (!i_rst_n || i_soft_rst || !enable[loop]) begin
        whole_r[loop]       <= 1'b0;
        judged_r[loop]      <= 1'b0;
        block_count_r[loop] <= '0;
        block_above_r[loop] <= 1'b0;
        settled_r[loop]     <= 1'b0;
      end else begin
        if (slot && scale_index_r == '0) begin
          whole_r[loop] <= 1'b1;
        end
        if (judge_r && whole_r[loop] && judged_r[loop]) begin
          block_above_r[loop] <= block_above_r[loop] || above[loop];
        end
        if (judge_r && whole_r[loop] && judge_index_r == INDEX_LAST) begin
          judged_r[loop] <= 1'b1;
          if (judged_r[loop]) begin
            block_count_r[loop] <= block_count_r[loop] + block_count_t'(1);
            if (block_last[loop]) begin
              settled_r[loop]     <= !block_above_r[loop] && !above[loop];
              block_above_r[loop] <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign o_settled = settled_r;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  logic [INDEX_BITS-1:0] cancel_index;
  logic [INDEX_BITS-1:0] land_offset_index;
  logic [INDEX_BITS-1:0] land_gain_index;

  assign cancel_index = i_res_cancel.index[INDEX_BITS-1:0];

  gbk_cal_acc #(
      .SYMBOLS(SYMBOLS),
      .GAIN   (1'b0)
  ) u_offset (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (enable[LOOP_OFFSET]),
      .i_live        (live[LOOP_OFFSET]),
      .i_trim        (i_trim_offset),
      .i_res         (i_res_offset),
      .i_slot        (slot),
      .i_write       (write[LOOP_OFFSET]),
      .i_index       (scale_index_r),
      .i_index_ahead (index_r),
      .i_step        (scale_ofs_step_r),
      .i_step_limit  (2'b00),
      .i_cancel      (i_res_cancel.offset),
      .i_cancel_index(cancel_index),
      .o_trim        (o_trim_offset),
      .o_res         (o_res_offset),
      .o_saturated   (o_saturated[LOOP_OFFSET]),
      .o_land        (o_res_land.offset),
      .o_land_index  (land_offset_index),
      .o_land_res    (o_res_land.res_offset)
  );

  gbk_cal_acc #(
      .SYMBOLS(SYMBOLS),
      .GAIN   (1'b1)
  ) u_gain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (enable[LOOP_GAIN]),
      .i_live        (live[LOOP_GAIN]),
      .i_trim        (i_trim_gain),
      .i_res         (i_res_gain),
      .i_slot        (slot),
      .i_write       (write[LOOP_GAIN]),
      .i_index       (scale_index_r),
      .i_index_ahead (index_r),
      .i_step        (scale_gain_step_r),
      .i_step_limit  (scale_gain_limit_r),
      .i_cancel      (i_res_cancel.gain),
      .i_cancel_index(cancel_index),
      .o_trim        (o_trim_gain),
      .o_res         (o_res_gain),
      .o_saturated   (o_saturated[LOOP_GAIN]),
      .o_land        (o_res_land.gain),
      .o_land_index  (land_gain_index),
      .o_land_res    (o_res_land.res_gain)
  );

  // Both lines carry the pass's interleave in every cycle, so either index
  // serves the register file
  always_comb begin
    o_res_land.index = '0;
    o_res_land.index[INDEX_BITS-1:0] = land_offset_index;
  end

  logic unused;
  assign unused = ^{
    i_cfg.skew_shift, i_cfg.fast_shift, i_cfg.fast_windows, i_cfg.skew_bound, i_res_cancel.index
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r && read && active |-> read_index == index_r + INDEX_BITS'(1));

  a_stage_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      enable[LOOP_OFFSET]
  ) |-> stage_r[LOOP_OFFSET] == '0);

  a_live_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enable[LOOP_OFFSET] && !live[LOOP_OFFSET]
    |-> o_trim_offset == i_trim_offset && o_res_offset == i_res_offset);

  a_settled_at_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      settled_r[LOOP_GAIN]
  ) |-> $past(
      judge_r && judge_index_r == INDEX_LAST
  ));

  // Before the fourth window only a void window can fail the block
  for (genvar loop = 0; loop < LOOPS; loop++) begin : g_block
    a_bound_at_block_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        block_above_r[loop]
    ) |-> $past(
        void_r[loop] || block_last[loop]
    ));
  end

  a_land_index_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_land.gain |-> land_gain_index == land_offset_index);

  a_no_x_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_settled, o_saturated, o_discarded, o_win_close, o_win_keep}
  ));
`endif

endmodule
