// =============================================================================
// gbk_cdr_pkg.sv : CDR widths, gains and detector constants
// =============================================================================

package gbk_cdr_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  localparam int HISTORY = 3;
  localparam int LEVEL_BITS = 3;
  localparam int MID_BITS = THRESH_BITS + 1;
  localparam int TERM_BITS = 13;
  localparam int DETECT_BITS = 20;
  localparam int MARGIN = 16;
  localparam int AMBIGUOUS_BITS = 8;

  // The word sum leaves the detector as this many carry-save rows
  localparam int SUM_ROWS = 8;

  typedef logic signed [LEVEL_BITS-1:0] level_t;
  typedef logic signed [TERM_BITS-1:0] term_t;
  typedef logic signed [DETECT_BITS-1:0] detect_t;
  typedef logic [AMBIGUOUS_BITS-1:0] ambiguous_t;
  typedef detect_t [SUM_ROWS-1:0] sum_rows_t;

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------
  localparam int PHASE_BITS = 24;
  localparam int CODE_LSB = PHASE_BITS - PI_BITS;
  localparam int GAIN_BITS = 8;
  localparam int SCALED_BITS = DETECT_BITS + GAIN_BITS;
  localparam int STEP_BITS = SCALED_BITS + 1;
  localparam int ACQ_KP_DROP = 1;
  localparam int ACQ_KI_DROP = 2;

  typedef logic [PHASE_BITS-1:0] phase_t;
  typedef logic signed [CDR_FREQ_BITS-1:0] freq_t;
  typedef logic signed [SCALED_BITS-1:0] scaled_t;
  typedef logic signed [STEP_BITS-1:0] step_t;


  // ---------------------------------------------------------------------------
  // Frequency detector
  // ---------------------------------------------------------------------------
  localparam int EYE_BITS = 12;
  localparam int SUM_MEAN_BITS = 19;
  localparam int NORMAL_BITS = 8;
  localparam int CROSS_BITS = 17;
  localparam int CROSS_MAX = 32258;

  typedef logic signed [NORMAL_BITS-1:0] normal_t;
  typedef logic signed [CROSS_BITS-1:0] cross_t;

  localparam normal_t NORMAL_MAX = normal_t'(127);

  // ---------------------------------------------------------------------------
  // Lock detector
  // ---------------------------------------------------------------------------
  localparam int LOCK_BITS = 16;
  localparam int DWELL_MIN = 16;
  localparam int LIMIT_LSB = 3;
  localparam int LIMIT_BITS = 8;
  localparam int SLEW_CODES = 64;
  localparam int BAD_RATIO_LOG2 = 3;
  localparam int WINDOW_SUM_BITS = 32;
  localparam int SLIP_LSB = 16;
  localparam int MEAN_LIMIT_BITS = 16;

  typedef logic [LOCK_BITS-1:0] count_t;
  typedef logic signed [WINDOW_SUM_BITS-1:0] window_sum_t;

  localparam window_sum_t WINDOW_SUM_MAX = window_sum_t'(32'h7FFF_FFFF);
  localparam window_sum_t WINDOW_SUM_MIN = window_sum_t'(32'h8000_0000);

  // ---------------------------------------------------------------------------
  // Sums of the last loop cycle
  // ---------------------------------------------------------------------------
  // The loop's clamp and window-end tests and the frequency detector's adds
  // are sums of a few rows whose sign or low bits are wanted. They are written
  // as carry-save steps and a parallel prefix carry network, because synthesis
  // builds plain adds there as ripple chains that miss the clock. Every row is
  // extended to FAST_BITS, wide enough that no sum of the loop overflows.
  // Synthesis drops the carries above the bits that a caller keeps.
  localparam int FAST_BITS = 36;

  typedef logic signed [FAST_BITS-1:0] fast_t;

  typedef struct packed {
    fast_t sum;
    fast_t carry;
  } fast_pair_t;

  function automatic fast_pair_t compress(fast_t a, fast_t b, fast_t c);
    compress.sum   = a ^ b ^ c;
    compress.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Kogge-Stone carries
  function automatic fast_t prefix_add(fast_t a, fast_t b);
    fast_t generate_bits;
    fast_t propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < FAST_BITS; span *= 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
    return a ^ b ^ (generate_bits << 1);
  endfunction

  // The carry row of a compress step leaves bit 0 free for a carry in
  function automatic fast_t add3_carry(fast_t a, fast_t b, fast_t c, logic carry_in);
    fast_pair_t rows;
    rows          = compress(a, b, c);
    rows.carry[0] = carry_in;
    return prefix_add(rows.sum, rows.carry);
  endfunction

  function automatic fast_t add3(fast_t a, fast_t b, fast_t c);
    return add3_carry(a, b, c, 1'b0);
  endfunction

  function automatic fast_t add4(fast_t a, fast_t b, fast_t c, fast_t d);
    fast_pair_t rows;
    rows = compress(a, b, c);
    rows = compress(rows.sum, rows.carry, d);
    return prefix_add(rows.sum, rows.carry);
  endfunction

  function automatic fast_t add5(fast_t a, fast_t b, fast_t c, fast_t d, fast_t e);
    fast_pair_t rows;
    rows = compress(a, b, c);
    rows = compress(rows.sum, rows.carry, d);
    rows = compress(rows.sum, rows.carry, e);
    return prefix_add(rows.sum, rows.carry);
  endfunction

  // Largest W with symbols * 2^W <= 128, so sums read alike at every width
  function automatic int word_shift(int symbols);
    int shift;
    shift = 0;
    while ((symbols << (shift + 1)) <= 128) shift++;
    return shift;
  endfunction

  function automatic int step_codes(int symbols);
    return symbols / 16 > 1 ? symbols / 16 : 1;
  endfunction

endpackage
