// =============================================================================
// gbk_cal_sums.sv : per-interleave window sums, clip counts and gain reference
// =============================================================================

module gbk_cal_sums
  import gbk_pkg::*;
  import gbk_cal_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2,
    localparam int INDEX_BITS  = $clog2(INTERLEAVES),
    localparam int COUNT_BITS  = $clog2(INTERLEAVES + 1),
    localparam int TOTAL_BITS  = ABS_BITS + INDEX_BITS,
    localparam int LEAD_BITS   = $clog2(TOTAL_BITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_restart,
    input logic      i_word,
    input win_log2_t i_win_log2,
    input logic      i_close,

    input sample_t [    SYMBOLS-1:0] i_sample,
    input logic    [INTERLEAVES-1:0] i_clip,

    // Gain reference and its leading one, valid from three cycles after
    // the close
    output logic [TOTAL_BITS-1:0] o_total,
    output logic [ LEAD_BITS-1:0] o_lead,
    output logic [COUNT_BITS-1:0] o_count,

    // Update pass: interleave i_fetch_index, out in the next cycle
    input  logic     [INDEX_BITS-1:0] i_fetch_index,
    output win_sum_t                  o_sum,
    output win_abs_t                  o_abs,
    output logic                      o_heavy
);

  // ---------------------------------------------------------------------------
  // Pairs of the counted word
  // ---------------------------------------------------------------------------
  // The clip flags come from the aligned word, two cycles ahead of i_sample.
  logic      [INTERLEAVES-1:0] clip_d1_r;
  logic      [INTERLEAVES-1:0] clip_d2_r;
  pair_sum_t [INTERLEAVES-1:0] pair_sum_r;
  pair_abs_t [INTERLEAVES-1:0] pair_abs_r;
  logic      [INTERLEAVES-1:0] pair_clip_r;

  // The counted-word flag and the clear are held in equal copies, one for
  // every eight interleaves, because a single flag loads the enables of
  // every sum bit. keep stops synthesis from joining the copies.
  localparam int ADD_COPIES = (INTERLEAVES + 7) / 8;

  (* keep *) logic [ADD_COPIES-1:0] word_copy_r;

  function automatic pair_abs_t magnitude(sample_t value);
    return value[SAMPLE_BITS-1] ? pair_abs_t'(-PAIR_BITS'(value)) : pair_abs_t'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_d1_r   <= '0;
      clip_d2_r   <= '0;
      word_copy_r <= '0;
    end else begin
      clip_d1_r   <= i_clip;
      clip_d2_r   <= clip_d1_r;
      word_copy_r <= {ADD_COPIES{i_word}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      pair_sum_r[k]  <= pair_sum_t'(i_sample[k]) + pair_sum_t'(i_sample[k+INTERLEAVES]);
      pair_abs_r[k]  <= magnitude(i_sample[k]) + magnitude(i_sample[k+INTERLEAVES]);
      pair_clip_r[k] <= clip_d2_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  win_sum_t    [INTERLEAVES-1:0] sum_r;
  win_abs_t    [INTERLEAVES-1:0] abs_r;
  clip_count_t [INTERLEAVES-1:0] clip_count_r;
  logic        [INTERLEAVES-1:0] heavy_r;
  clip_count_t                   heavy_last;

  // The flags are also held in equal copies that mask the gain reference,
  // each for every third bit of the sums, because one flag register loaded
  // with all the bits of its interleave's sum sat at the start of the close.
  // keep stops synthesis from joining the copies back into one.
  localparam int HEAVY_COPIES = 3;

  (* keep *) logic [INTERLEAVES-1:0] heavy_copy_r[HEAVY_COPIES];

  // An interleave clipped in half the window's words or more sits out the
  // pass. Its count stops there, and the flag is a register so that the gain
  // reference starts from flops.
  assign heavy_last = (clip_count_t'(1) << (i_win_log2 - win_log2_t'(1))) - clip_count_t'(1);

  // The sums are cleared in the cycle after the restart, from a register,
  // which keeps the restart decision off the adders. The first counted word
  // is added seven cycles later, and the last read of the old sums comes
  // before the restart.
  (* keep *) logic [ADD_COPIES-1:0] clear_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_copy_r <= '0;
    end else begin
      clear_copy_r <= {ADD_COPIES{i_restart}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      if (!i_rst_n || clear_copy_r[k/8]) begin
        sum_r[k]        <= '0;
        abs_r[k]        <= '0;
        clip_count_r[k] <= '0;
        heavy_r[k]      <= 1'b0;
        for (int copy = 0; copy < HEAVY_COPIES; copy++) begin
          heavy_copy_r[copy][k] <= 1'b0;
        end
      end else if (word_copy_r[k/8]) begin
        sum_r[k] <= sum_r[k] + win_sum_t'(pair_sum_r[k]);
        abs_r[k] <= abs_r[k] + win_abs_t'(pair_abs_r[k]);
        if (pair_clip_r[k] && !heavy_r[k]) begin
          clip_count_r[k] <= clip_count_r[k] + clip_count_t'(1);
          heavy_r[k]      <= clip_count_r[k] == heavy_last;
          for (int copy = 0; copy < HEAVY_COPIES; copy++) begin
            heavy_copy_r[copy][k] <= clip_count_r[k] == heavy_last;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain reference
  // ---------------------------------------------------------------------------
  // Three stages from the close: each group of eight masked sums is reduced
  // to carry-save form, then all groups to one carry-save pair, and the
  // last stage adds the pair. No stage holds more than one carry chain.
  localparam int ADD_GROUP = 8;
  localparam int ADD_GROUPS = (INTERLEAVES + ADD_GROUP - 1) / ADD_GROUP;
  localparam int GROUP_ROWS = INTERLEAVES < ADD_GROUP ? INTERLEAVES : ADD_GROUP;

  typedef logic [TOTAL_BITS-1:0] total_t;

  total_t [INTERLEAVES-1:0] kept_abs;
  total_t [ ADD_GROUPS-1:0] part_sum;
  total_t [ ADD_GROUPS-1:0] part_carry;
  total_t [ ADD_GROUPS-1:0] part_sum_r;
  total_t [ ADD_GROUPS-1:0] part_carry_r;
  total_t                   total_sum;
  total_t                   total_carry;
  total_t                   total_sum_r;
  total_t                   total_carry_r;
  total_t                   total_r;
  logic   [ COUNT_BITS-1:0] count_r;
  logic   [            2:1] close_r;

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      kept_abs[k] = total_t'(abs_r[k]);
      for (int bit_index = 0; bit_index < ABS_BITS; bit_index++) begin
        kept_abs[k][bit_index] = abs_r[k][bit_index] && !heavy_copy_r[bit_index%HEAVY_COPIES][k];
      end
    end
  end

  for (genvar group = 0; group < ADD_GROUPS; group++) begin : g_part
    gbk_csa_tree #(
        .ROWS (GROUP_ROWS),
        .WIDTH(TOTAL_BITS)
    ) u_part (
        .i_row  (kept_abs[group*GROUP_ROWS+:GROUP_ROWS]),
        .o_sum  (part_sum[group]),
        .o_carry(part_carry[group])
    );
  end

  gbk_csa_tree #(
      .ROWS (2 * ADD_GROUPS),
      .WIDTH(TOTAL_BITS)
  ) u_total (
      .i_row  ({part_sum_r, part_carry_r}),
      .o_sum  (total_sum),
      .o_carry(total_carry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_r       <= '0;
      part_sum_r    <= '0;
      part_carry_r  <= '0;
      count_r       <= '0;
      total_sum_r   <= '0;
      total_carry_r <= '0;
      total_r       <= '0;
    end else begin
      close_r <= {close_r[1], i_close};
      if (i_close) begin
        part_sum_r   <= part_sum;
        part_carry_r <= part_carry;
        count_r      <= COUNT_BITS'(INTERLEAVES) - COUNT_BITS'($countones(heavy_r));
      end
      if (close_r[1]) begin
        total_sum_r   <= total_sum;
        total_carry_r <= total_carry;
      end
      if (close_r[2]) begin
        total_r <= total_sum_r + total_carry_r;
      end
    end
  end

  function automatic logic [LEAD_BITS-1:0] leading_one(total_t value);
    logic [LEAD_BITS-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < TOTAL_BITS; bit_index++) begin
      if (value[bit_index]) begin
        position = LEAD_BITS'(bit_index);
      end
    end
    return position;
  endfunction

  assign o_total = total_r;
  assign o_lead  = leading_one(total_r);
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Read port of the update pass
  // ---------------------------------------------------------------------------
  // The interleave is selected ahead of its read slot to keep the 64-way
  // select off the gain difference. The sums hold still from two cycles after
  // the window's last word until the restart.
  win_sum_t sum_read_r;
  win_abs_t abs_read_r;
  logic     heavy_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_read_r   <= '0;
      abs_read_r   <= '0;
      heavy_read_r <= 1'b0;
    end else begin
      sum_read_r   <= sum_r[i_fetch_index];
      abs_read_r   <= abs_r[i_fetch_index];
      heavy_read_r <= heavy_r[i_fetch_index];
    end
  end

  assign o_sum   = sum_read_r;
  assign o_abs   = abs_read_r;
  assign o_heavy = heavy_read_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_heavy_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_BITS'(INTERLEAVES));

  a_no_x_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_sum, o_abs, o_heavy, o_total, o_lead}
  ));
`endif

endmodule
