// =============================================================================
// gbk_cal_pkg.sv : offset and gain calibration formats
// =============================================================================

package gbk_cal_pkg;

  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  localparam int WIN_LOG2_BITS = 4;
  localparam int WIN_LOG2_FLOOR = 8;
  localparam int WIN_LOG2_LIMIT = 15;
  localparam int WORD_COUNT_BITS = WIN_LOG2_LIMIT + 1;
  localparam int FLOOR_BITS = 16;
  localparam int WAIT_CYCLES = 7;

  // Gear stages, 0 to 3, with four kept windows in each stage before the last
  localparam int GEAR_STAGES = 4;
  localparam int GEAR_BITS = 2;
  localparam int GEAR_LAST = GEAR_STAGES - 1;
  localparam int GEAR_WINDOWS = 4;

  typedef logic [WIN_LOG2_BITS-1:0] win_log2_t;
  typedef logic [GEAR_BITS-1:0] gear_t;
  typedef logic [WORD_COUNT_BITS-1:0] word_count_t;

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // Sized for 2^(WIN_LOG2_LIMIT+1) samples per interleave, so they never
  // overflow and need no clamp.
  localparam int PAIR_BITS = SAMPLE_BITS + 1;
  localparam int SUM_BITS = SAMPLE_BITS + WIN_LOG2_LIMIT + 1;
  localparam int ABS_BITS = SAMPLE_BITS + WIN_LOG2_LIMIT + 1;
  localparam int CLIP_COUNT_BITS = WORD_COUNT_BITS;

  typedef logic signed [PAIR_BITS-1:0] pair_sum_t;
  typedef logic [PAIR_BITS-1:0] pair_abs_t;
  typedef logic signed [SUM_BITS-1:0] win_sum_t;
  typedef logic [ABS_BITS-1:0] win_abs_t;
  typedef logic [CLIP_COUNT_BITS-1:0] clip_count_t;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  localparam int ACC_BITS = 18;
  localparam int ACC_FRAC = ACC_BITS - TRIM_BITS;
  localparam int STEP_BITS = ACC_BITS + 2;
  localparam int OFS_RES_LSB = 8;
  localparam int OFS_RES_WIDTH = ACC_FRAC - OFS_RES_LSB;
  localparam int OFS_LOAD_SHIFT = OFS_RES_LSB;
  localparam int OFS_UPDATE_SHIFT = 11;
  localparam int GAIN_UPDATE_SHIFT = 20;

  // A residue change lands this many cycles after its update, one more than
  // TRIM_LATENCY because the register file puts a cycle before the trim port
  localparam int RES_DELAY = TRIM_LATENCY + 1;

  // Settle bounds are in 1/16 of a trim code
  localparam int SETTLE_BOUND_SHIFT = ACC_FRAC - 4;

  // One gain residue step is 4096 / 20.48 = 200 accumulator steps. The
  // residue of the lower bits is taken as (low * 41) >> 13, within 0.1 %.
  localparam int GAIN_LOAD_SCALE = 200;
  localparam int GAIN_RES_SCALE = 41;
  localparam int GAIN_RES_SHIFT = 13;

  localparam logic signed [ACC_BITS-1:0] ACC_MAX = {1'b0, {(ACC_BITS - 1) {1'b1}}};
  localparam logic signed [ACC_BITS-1:0] ACC_MIN = {1'b1, {(ACC_BITS - 1) {1'b0}}};

  typedef logic signed [ACC_BITS-1:0] acc_t;
  typedef logic signed [STEP_BITS-1:0] step_t;

  // Wider values clamped to the accumulator range
  function automatic acc_t clamp_acc(logic signed [STEP_BITS:0] value);
    if (value > (STEP_BITS + 1)'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (value < (STEP_BITS + 1)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return acc_t'(value);
  endfunction

  function automatic logic acc_outside(logic signed [STEP_BITS:0] value);
    return value > (STEP_BITS + 1)'(ACC_MAX) || value < (STEP_BITS + 1)'(ACC_MIN);
  endfunction

  // ---------------------------------------------------------------------------
  // Residue hand-over
  // ---------------------------------------------------------------------------
  // Sized for the widest build, 64 interleaves
  localparam int LAND_INDEX_BITS = 6;

  typedef logic [LAND_INDEX_BITS-1:0] land_index_t;

  // Residue changes landing at the end of the cycle, from the loops to the
  // register file. Both loops land on the same interleave, because their
  // delay lines carry the same pass.
  typedef struct packed {
    logic        offset;
    logic        gain;
    land_index_t index;
    res_offset_t res_offset;
    res_gain_t   res_gain;
  } res_land_t;

  // Hand writes that cancel waiting changes, a cycle after the write
  typedef struct packed {
    logic        offset;
    logic        gain;
    land_index_t index;
  } res_cancel_t;

endpackage
