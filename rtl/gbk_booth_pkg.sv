// =============================================================================
// gbk_booth_pkg.sv : radix-4 Booth digits for 8-bit multipliers
// =============================================================================

package gbk_booth_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Digit and row formats
  // ---------------------------------------------------------------------------
  localparam int BOOTH_MULTIPLIER_BITS = 8;
  localparam int BOOTH_DIGITS = BOOTH_MULTIPLIER_BITS / 2;
  localparam int BOOTH_ROW_BITS = SAMPLE_BITS + 1;

  // Row i of a product carries its sign bit inverted, which adds
  // 2^(BOOTH_ROW_BITS-1) * 4^i. The sum over the four rows is removed once per
  // product through the constant row.
  localparam int BOOTH_BIAS = (1 << (BOOTH_ROW_BITS - 1)) * ((4 ** BOOTH_DIGITS - 1) / 3);

  typedef logic [BOOTH_MULTIPLIER_BITS-1:0] booth_multiplier_t;
  typedef logic [BOOTH_ROW_BITS-1:0] booth_row_t;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_digit_t;

  typedef booth_digit_t [BOOTH_DIGITS-1:0] booth_code_t;

  // ---------------------------------------------------------------------------
  // Encoding
  // ---------------------------------------------------------------------------
  function automatic booth_code_t booth_encode(booth_multiplier_t multiplier);
    booth_code_t code;
    logic [BOOTH_MULTIPLIER_BITS:0] extended;

    extended = {multiplier, 1'b0};
    for (int i = 0; i < BOOTH_DIGITS; i++) begin
      logic [2:0] triple;
      triple      = extended[2*i+:3];
      code[i].one = triple[1] ^ triple[0];
      code[i].two = (triple == 3'b011) || (triple == 3'b100);
      // Digit -0 (111) is encoded as +0 so that it adds no correction bit
      code[i].neg = triple[2] && !(triple[1] && triple[0]);
    end
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Partial product row, ones' complement, sign inverted
  // ---------------------------------------------------------------------------
  function automatic booth_row_t booth_row(booth_digit_t digit, sample_t multiplicand);
    booth_row_t magnitude;
    booth_row_t row;

    magnitude = ({BOOTH_ROW_BITS{digit.one}} & {multiplicand[SAMPLE_BITS-1], multiplicand})
              | ({BOOTH_ROW_BITS{digit.two}} & {multiplicand, 1'b0});
    row = magnitude ^ {BOOTH_ROW_BITS{digit.neg}};
    return {~row[BOOTH_ROW_BITS-1], row[BOOTH_ROW_BITS-2:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Constant part of one product
  // ---------------------------------------------------------------------------
  // The +1 of each negated row and the sign inversion bias depend on the
  // multiplier only, so they are summed ahead of the multiplicand. The +1 bits
  // sit at even positions and never overlap.
  typedef logic [BOOTH_MULTIPLIER_BITS-1:0] booth_neg_t;

  function automatic booth_neg_t booth_neg_bits(booth_code_t code);
    booth_neg_t bits;

    bits = '0;
    for (int i = 0; i < BOOTH_DIGITS; i++) begin
      bits[2*i] = code[i].neg;
    end
    return bits;
  endfunction

  function automatic int booth_offset(booth_code_t code);
    return int'(booth_neg_bits(code)) - BOOTH_BIAS;
  endfunction

  // Multiplier value of a code, for checks
  function automatic int booth_value(booth_code_t code);
    int value;

    value = 0;
    for (int i = 0; i < BOOTH_DIGITS; i++) begin
      int digit;
      digit = code[i].two ? 2 : int'(code[i].one);
      value += (code[i].neg ? -digit : digit) << (2 * i);
    end
    return value;
  endfunction

endpackage
