// =============================================================================
// gbk_cdr_fd.sv : CDR rotational frequency detector
// =============================================================================

module gbk_cdr_fd
  import gbk_pkg::*;
  import gbk_cdr_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_restart,
    input  logic             i_used,
    input  detect_t          i_detect,
    input  detect_t          i_detect_next,
    input  ambiguous_t       i_ambiguous,
    input  ambiguous_t       i_ambiguous_next,
    input  logic       [2:0] i_mean_shift,
    output cross_t           o_cross
);

  localparam int WORD_SHIFT = word_shift(SYMBOLS);
  localparam int BLOCK_BITS = WORD_SHIFT > 0 ? WORD_SHIFT : 1;
  localparam int SCALED_SUM_BITS = DETECT_BITS + 4;

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  // A block is 2^W updates, so it holds 128 symbols at every word width. The
  // word's own sum and count close the block in its last cycle.
  logic    [BLOCK_BITS-1:0] block_r;
  detect_t                  block_sum_r;
  logic    [  EYE_BITS-1:0] block_count_r;
  logic                     block_good_r;
  logic                     previous_good_r;

  logic                     block_last;
  detect_t                  word_sum;
  detect_t                  block_sum;
  logic    [  EYE_BITS-1:0] block_count;
  logic                     block_good;

  assign block_last  = WORD_SHIFT == 0 || block_r == BLOCK_BITS'((1 << WORD_SHIFT) - 1);
  assign word_sum    = i_detect >>> WORD_SHIFT;
  assign block_sum   = block_sum_r + word_sum;
  assign block_count = block_count_r + EYE_BITS'(i_ambiguous);
  assign block_good  = block_good_r && i_used;

  // ---------------------------------------------------------------------------
  // Normalization by leading-one shifts
  // ---------------------------------------------------------------------------
  logic    [SUM_MEAN_BITS-1:0] sum_mean_r;
  logic    [     EYE_BITS-1:0] eye_mean_r;
  logic    [     EYE_BITS-1:0] spread_mean_r;
  normal_t                     sum_previous_r;
  normal_t                     spread_previous_r;

  // Position of the leading one as a one-hot word, zero taking position 0
  function automatic logic [SUM_MEAN_BITS-1:0] leading_hot(logic [SUM_MEAN_BITS-1:0] value);
    logic [SUM_MEAN_BITS-1:0] hot;
    logic                     above;
    above = 1'b0;
    for (int bit_index = SUM_MEAN_BITS - 1; bit_index > 0; bit_index--) begin
      hot[bit_index] = value[bit_index] && !above;
      above |= value[bit_index];
    end
    hot[0] = !above;
    return hot;
  endfunction

  function automatic normal_t clamp_normal(logic signed [SCALED_SUM_BITS-1:0] value);
    if (value > SCALED_SUM_BITS'(NORMAL_MAX)) return NORMAL_MAX;
    if (value < -SCALED_SUM_BITS'(NORMAL_MAX)) return -NORMAL_MAX;
    return normal_t'(value);
  endfunction

  // Eye metric: the block's ambiguous count against its running mean. It is
  // formed a cycle ahead from the next cycle's count and mean and registered,
  // so that the cross product starts from a register.
  logic signed [       EYE_BITS:0] spread_r;

  // The leading-one positions of the means are kept one-hot in registers. A
  // good block close loads them from the means as registered before it, so a
  // new mean scales the block after next, and the leading-one logic starts
  // from a register instead of following the mean adds.
  logic        [SUM_MEAN_BITS-1:0] sum_shift_r;
  logic        [     EYE_BITS-1:0] spread_shift_r;

  // Each position has its own shifted and clamped value and the one-hot
  // position picks one, so no shifter or compare stands ahead of the products
  function automatic normal_t pick_normal(logic signed [SCALED_SUM_BITS-1:0] value,
                                          logic [SUM_MEAN_BITS-1:0] hot);
    normal_t picked;
    picked = '0;
    for (int shift = 0; shift < SUM_MEAN_BITS; shift++) begin
      picked |= {NORMAL_BITS{hot[shift]}} & clamp_normal((value <<< 4) >>> shift);
    end
    return picked;
  endfunction

  // The normals are picked a cycle ahead and registered, from the block sum
  // and eye metric of the next cycle and the shifts that will be in force then
  normal_t sum_normal_r;
  normal_t spread_normal_r;
  normal_t sum_normal;
  normal_t spread_normal;

  assign sum_normal    = sum_normal_r;
  assign spread_normal = spread_normal_r;

  // ---------------------------------------------------------------------------
  // Cross product and running means
  // ---------------------------------------------------------------------------
  // The two products are one carry-save sum of partial products. The rows
  // of the first product's sign bit and of the second product are negated by
  // inverting them, and the ones this leaves out form one more row.
  localparam int CROSS_ROWS = 2 * NORMAL_BITS + 1;

  function automatic cross_t [CROSS_ROWS-1:0] cross_rows(normal_t a, normal_t b, normal_t c,
                                                         normal_t d);
    cross_t [CROSS_ROWS-1:0] row;
    for (int i = 0; i < NORMAL_BITS - 1; i++) begin
      row[i]             = b[i] ? cross_t'(a) << i : '0;
      row[NORMAL_BITS+i] = d[i] ? ~cross_t'(c) << i : '0;
    end
    row[NORMAL_BITS-1]   = b[NORMAL_BITS-1] ? ~cross_t'(a) << (NORMAL_BITS - 1) : '0;
    row[2*NORMAL_BITS-1] = d[NORMAL_BITS-1] ? cross_t'(c) << (NORMAL_BITS - 1) : '0;
    row[2*NORMAL_BITS]   = cross_t'({b[NORMAL_BITS-1], d[NORMAL_BITS-2:0]});
    return row;
  endfunction

  cross_t [CROSS_ROWS-1:0] cross_row;
  cross_t                  cross_sum;
  cross_t                  cross_carry;
  cross_t                  cross_product;

  assign cross_row = cross_rows(sum_previous_r, spread_normal, sum_normal, spread_previous_r);

  gbk_csa_tree #(
      .ROWS (CROSS_ROWS),
      .WIDTH(CROSS_BITS)
  ) u_cross_tree (
      .i_row  (cross_row),
      .o_sum  (cross_sum),
      .o_carry(cross_carry)
  );

  assign cross_product = previous_good_r && block_good ? cross_t'(prefix_add(
      fast_t'(cross_sum), fast_t'(cross_carry)
  )) : '0;

  // Each mean moves by a floor of part of its distance to the input, so it
  // stays within the input's range and needs no saturation. The floor of
  // (x - m) / 2^s is taken as (x >> s) - (m >> s), less one where the low s
  // bits of x are below those of m, so each new mean is a single add of three
  // terms and a carry.
  detect_t                         sum_ones;
  logic        [SUM_MEAN_BITS-1:0] sum_magnitude;
  logic        [     EYE_BITS-1:0] spread_magnitude;
  logic signed [       EYE_BITS:0] spread_ones;
  logic signed [       EYE_BITS:0] eye_distance;

  assign sum_ones = block_sum < 0 ? ~block_sum : block_sum;
  assign sum_magnitude = SUM_MEAN_BITS'(prefix_add(fast_t'(sum_ones), fast_t'(block_sum < 0)));
  assign spread_ones = spread_r < 0 ? ~spread_r : spread_r;
  assign spread_magnitude = EYE_BITS'(prefix_add(fast_t'(spread_ones), fast_t'(spread_r < 0)));
  assign eye_distance = spread_r;

  // The means are formed for every MEAN_SHIFT and the setting selects one, so
  // it meets only a multiplexer on its way to the registers.
  localparam int MEAN_SHIFTS = 8;
  localparam int SPREAD_BITS = EYE_BITS + 1;

  logic [SUM_MEAN_BITS-1:0] sum_mean_by_shift   [MEAN_SHIFTS];
  logic [     EYE_BITS-1:0] eye_mean_by_shift   [MEAN_SHIFTS];
  logic [     EYE_BITS-1:0] spread_mean_by_shift[MEAN_SHIFTS];

  always_comb begin
    for (int shift = 0; shift < MEAN_SHIFTS; shift++) begin
      automatic logic [SUM_MEAN_BITS-1:0] sum_low_mask = SUM_MEAN_BITS'((1 << shift) - 1);
      automatic logic [EYE_BITS-1:0] spread_low_mask = EYE_BITS'((1 << shift) - 1);
      sum_mean_by_shift[shift] = SUM_MEAN_BITS'(add3_carry(
        fast_t'(sum_mean_r),
        fast_t'(sum_magnitude) >> shift,
        ~(fast_t'(sum_mean_r) >> shift),
        (sum_magnitude & sum_low_mask) >= (sum_mean_r & sum_low_mask)
      ));
      eye_mean_by_shift[shift] =
          EYE_BITS'(prefix_add(fast_t'(eye_mean_r), fast_t'(eye_distance) >>> shift));
      spread_mean_by_shift[shift] = EYE_BITS'(add3_carry(
        fast_t'(spread_mean_r),
        fast_t'(spread_magnitude) >> shift,
        ~(fast_t'(spread_mean_r) >> shift),
        (spread_magnitude & spread_low_mask) >= (spread_mean_r & spread_low_mask)
      ));
    end
  end

  logic [SUM_MEAN_BITS-1:0] sum_mean_next;
  logic [     EYE_BITS-1:0] eye_mean_next;
  logic [     EYE_BITS-1:0] spread_mean_next;

  assign sum_mean_next    = sum_mean_by_shift[i_mean_shift];
  assign eye_mean_next    = eye_mean_by_shift[i_mean_shift];
  assign spread_mean_next = spread_mean_by_shift[i_mean_shift];

  // Count and mean that the next cycle starts from, as the state below
  // leaves them
  logic        [EYE_BITS-1:0] count_ahead;
  logic        [EYE_BITS-1:0] eye_mean_ahead;
  logic        [EYE_BITS-1:0] eye_ahead;
  logic signed [  EYE_BITS:0] spread_nxt;

  always_comb begin
    if (i_restart) begin
      count_ahead    = '0;
      eye_mean_ahead = '0;
    end else if (block_last) begin
      count_ahead    = '0;
      eye_mean_ahead = block_good ? eye_mean_next : eye_mean_r;
    end else begin
      count_ahead    = block_count;
      eye_mean_ahead = eye_mean_r;
    end
    eye_ahead  = (count_ahead + EYE_BITS'(i_ambiguous_next)) << 4;
    spread_nxt = SPREAD_BITS'(add3_carry(fast_t'(eye_ahead), ~fast_t'(eye_mean_ahead), '0, 1'b1));
  end

  // Block sum, shifts and normals that the next cycle starts from
  detect_t                     word_sum_ahead;
  detect_t                     block_sum_ahead;
  logic    [SUM_MEAN_BITS-1:0] sum_shift_ahead;
  logic    [     EYE_BITS-1:0] spread_shift_ahead;
  normal_t                     sum_normal_nxt;
  normal_t                     spread_normal_nxt;

  always_comb begin
    if (i_restart) begin
      sum_shift_ahead    = SUM_MEAN_BITS'(1);
      spread_shift_ahead = EYE_BITS'(1);
    end else if (block_last && block_good) begin
      sum_shift_ahead    = leading_hot(sum_mean_r);
      spread_shift_ahead = EYE_BITS'(leading_hot(SUM_MEAN_BITS'(spread_mean_r)));
    end else begin
      sum_shift_ahead    = sum_shift_r;
      spread_shift_ahead = spread_shift_r;
    end
    word_sum_ahead = i_detect_next >>> WORD_SHIFT;
    if (i_restart || block_last) begin
      block_sum_ahead = word_sum_ahead;
    end else begin
      block_sum_ahead = block_sum + word_sum_ahead;
    end
    sum_normal_nxt = pick_normal(SCALED_SUM_BITS'(block_sum_ahead), sum_shift_ahead);
    spread_normal_nxt =
        pick_normal(SCALED_SUM_BITS'(spread_nxt), SUM_MEAN_BITS'(spread_shift_ahead));
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  cross_t cross_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spread_r        <= '0;
      sum_normal_r    <= '0;
      spread_normal_r <= '0;
    end else begin
      spread_r        <= spread_nxt;
      sum_normal_r    <= sum_normal_nxt;
      spread_normal_r <= spread_normal_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      block_r           <= '0;
      block_sum_r       <= '0;
      block_count_r     <= '0;
      block_good_r      <= 1'b1;
      previous_good_r   <= 1'b0;
      sum_mean_r        <= '0;
      eye_mean_r        <= '0;
      spread_mean_r     <= '0;
      sum_shift_r       <= SUM_MEAN_BITS'(1);
      spread_shift_r    <= EYE_BITS'(1);
      sum_previous_r    <= '0;
      spread_previous_r <= '0;
      cross_r           <= '0;
    end else if (block_last) begin
      block_r         <= '0;
      block_sum_r     <= '0;
      block_count_r   <= '0;
      block_good_r    <= 1'b1;
      previous_good_r <= block_good;
      cross_r         <= cross_product;
      if (block_good) begin
        sum_mean_r        <= sum_mean_next;
        eye_mean_r        <= eye_mean_next;
        spread_mean_r     <= spread_mean_next;
        sum_shift_r       <= leading_hot(sum_mean_r);
        spread_shift_r    <= EYE_BITS'(leading_hot(SUM_MEAN_BITS'(spread_mean_r)));
        sum_previous_r    <= sum_normal;
        spread_previous_r <= spread_normal;
      end
    end else begin
      block_r       <= block_r + 1'b1;
      block_sum_r   <= block_sum;
      block_count_r <= block_count;
      block_good_r  <= block_good;
      cross_r       <= '0;
    end
  end

  assign o_cross = cross_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_means_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eye_mean_r <= EYE_BITS'(2048)
      && spread_mean_r <= EYE_BITS'(2048) && sum_mean_r <= SUM_MEAN_BITS'(393216));

  a_spread_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spread_r == $signed(
      {1'b0, block_count << 4}
  ) - $signed(
      {1'b0, eye_mean_r}
  ));

  function automatic int leading_one(logic [SUM_MEAN_BITS-1:0] value);
    int position;
    position = 0;
    for (int bit_index = 0; bit_index < SUM_MEAN_BITS; bit_index++) begin
      if (value[bit_index]) position = bit_index;
    end
    return position;
  endfunction

  // Means as they stood before the last good block close
  logic [SUM_MEAN_BITS-1:0] check_sum_mean_r;
  logic [     EYE_BITS-1:0] check_spread_mean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      check_sum_mean_r    <= '0;
      check_spread_mean_r <= '0;
    end else if (block_last && block_good) begin
      check_sum_mean_r    <= sum_mean_r;
      check_spread_mean_r <= spread_mean_r;
    end
  end

  a_shifts_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_shift_r == SUM_MEAN_BITS'(1) << leading_one(
      check_sum_mean_r
  ) && spread_shift_r == EYE_BITS'(1) << leading_one(
      SUM_MEAN_BITS'(check_spread_mean_r)
  ));

  a_normals_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_normal == clamp_normal(
      (SCALED_SUM_BITS'(block_sum) <<< 4) >>> leading_one(check_sum_mean_r)
  ) && spread_normal == clamp_normal(
      (SCALED_SUM_BITS'(spread_r) <<< 4) >>> leading_one(SUM_MEAN_BITS'(check_spread_mean_r))
  ));

  a_normals_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_normal_r == pick_normal(
      SCALED_SUM_BITS'(block_sum), sum_shift_r
  ) && spread_normal_r == pick_normal(
      SCALED_SUM_BITS'(spread_r), SUM_MEAN_BITS'(spread_shift_r)
  ));

  a_cross_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cross_product == (
      previous_good_r && block_good
      ? cross_t'(sum_previous_r) * cross_t'(spread_normal)
        - cross_t'(sum_normal) * cross_t'(spread_previous_r) : '0));

  a_cross_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cross_r <= cross_t'(CROSS_MAX)
      && cross_r >= -cross_t'(CROSS_MAX));
`endif

endmodule
