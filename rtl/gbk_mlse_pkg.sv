// =============================================================================
// gbk_mlse_pkg.sv : MLSE metric types and min-plus operations
// =============================================================================

package gbk_mlse_pkg;
  import gbk_pkg::*;

  // ---------------------------------------------------------------------------
  // Metric widths and bounds
  // ---------------------------------------------------------------------------
  // Every metric is an exact sum of branch metrics, and the window bounds the
  // number of terms, so no metric is saturated or normalized.
  localparam int BM_MAX = MLSE_ERR_MAX * MLSE_ERR_MAX;
  localparam int P2_BITS = MLSE_BM_BITS + 1;
  localparam int P4_BITS = MLSE_BM_BITS + 2;
  localparam int P8_BITS = MLSE_BM_BITS + 3;
  localparam int METRIC_BITS = MLSE_BM_BITS + 5;
  localparam int SUM_BITS = MLSE_BM_BITS + 6;
  localparam int ERR_BITS = MLSE_REF_BITS + 1;
  localparam int MAG_BITS = $clog2(MLSE_ERR_MAX + 1);

  // Terms in a metric: start vectors span one block, forward and backward
  // vectors at most two, and a decision sum three
  localparam int START_MAX = MLSE_BLOCK * BM_MAX;
  localparam int VECTOR_MAX = 2 * MLSE_BLOCK * BM_MAX;
  localparam int SUM_MAX = 3 * MLSE_BLOCK * BM_MAX;

  // Pairs of the four levels, in the order of the six comparisons
  localparam int LEVEL_PAIRS = LEVELS * (LEVELS - 1) / 2;

  localparam int SEGMENT_PAIRS = MLSE_BLOCK / 2;
  localparam int SEGMENT_QUADS = MLSE_BLOCK / 4;
  localparam int SEGMENT_OCTETS = MLSE_BLOCK / 8;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // Matrices are [previous level][current level]
  typedef logic [METRIC_BITS-1:0] metric_t;
  typedef logic [SUM_BITS-1:0] sum_t;
  typedef metric_t [LEVELS-1:0] vec_t;
  typedef vec_t [LEVELS-1:0] mat_t;

  typedef logic [MLSE_BM_BITS-1:0] bm_entry_t;
  typedef logic [P2_BITS-1:0] p2_entry_t;
  typedef logic [P4_BITS-1:0] p4_entry_t;
  typedef logic [P8_BITS-1:0] p8_entry_t;
  typedef bm_entry_t [LEVELS-1:0][LEVELS-1:0] bm_mat_t;
  typedef p2_entry_t [LEVELS-1:0][LEVELS-1:0] p2_mat_t;
  typedef p4_entry_t [LEVELS-1:0][LEVELS-1:0] p4_mat_t;
  typedef p8_entry_t [LEVELS-1:0][LEVELS-1:0] p8_mat_t;

  typedef mlse_ref_t [LEVELS-1:0][LEVELS-1:0] ref_table_t;
  typedef logic signed [ERR_BITS-1:0] err_t;
  typedef logic [MAG_BITS-1:0] mag_t;
  typedef mag_t [LEVELS-1:0] mag_vec_t;
  typedef mag_t [LEVELS-1:0][LEVELS-1:0] mag_mat_t;

  // Sample value at which the nearer of two references changes, per previous
  // level and pair of current levels
  typedef logic signed [SAMPLE_BITS:0] bound_t;
  typedef struct packed {
    bound_t [LEVELS-1:0][LEVEL_PAIRS-1:0] bound;
    logic [LEVELS-1:0][LEVEL_PAIRS-1:0]   first_below;
  } row_split_t;

  // ---------------------------------------------------------------------------
  // Four-way minimum by six parallel comparisons
  // ---------------------------------------------------------------------------
  // One-hot pick from the six "not after" flags ab, ac, ad, bc, bd and cd
  function automatic logic [LEVELS-1:0] pick_first(logic [LEVEL_PAIRS-1:0] order);
    logic ab;
    logic ac;
    logic ad;
    logic bc;
    logic bd;
    logic cd;
    {cd, bd, bc, ad, ac, ab} = order;
    return {!ad && !bd && !cd, !ac && !bc && cd, !ab && bc && bd, ab && ac && ad};
  endfunction

  // One-hot pick of the first least entry
  function automatic logic [LEVELS-1:0] pick_least(sum_t a, sum_t b, sum_t c, sum_t d);
    return pick_first({c <= d, b <= d, b <= c, a <= d, a <= c, a <= b});
  endfunction

  function automatic metric_t min4(vec_t v);
    logic    [LEVELS-1:0] pick;
    metric_t              least;
    pick  = pick_least(sum_t'(v[0]), sum_t'(v[1]), sum_t'(v[2]), sum_t'(v[3]));
    least = '0;
    for (int k = 0; k < LEVELS; k++) begin
      least |= {METRIC_BITS{pick[k]}} & v[k];
    end
    return least;
  endfunction

  // Level index of the least sum, the lowest index on a tie
  function automatic dec_t decide(vec_t forward, vec_t backward);
    sum_t [LEVELS-1:0] total;
    logic [LEVELS-1:0] pick;
    dec_t              level;
    for (int k = 0; k < LEVELS; k++) begin
      total[k] = sum_t'(forward[k]) + sum_t'(backward[k]);
    end
    pick  = pick_least(total[0], total[1], total[2], total[3]);
    level = '0;
    for (int k = 0; k < LEVELS; k++) begin
      level |= {DEC_BITS{pick[k]}} & dec_t'(k);
    end
    return level;
  endfunction

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  function automatic mag_t error_magnitude(sample_t y, mlse_ref_t target);
    err_t error;
    err_t magnitude;
    error     = err_t'(y) - err_t'(target);
    magnitude = error < 0 ? -error : error;
    if (magnitude > err_t'(MLSE_ERR_MAX)) begin
      return mag_t'(MLSE_ERR_MAX);
    end
    return mag_t'(magnitude);
  endfunction

  function automatic bm_entry_t square(mag_t magnitude);
    return bm_entry_t'(magnitude) * bm_entry_t'(magnitude);
  endfunction

  function automatic mag_mat_t error_magnitudes(sample_t y, ref_table_t target);
    mag_mat_t magnitude;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        magnitude[i][j] = error_magnitude(y, target[j][i]);
      end
    end
    return magnitude;
  endfunction

  function automatic vec_t squares(mag_vec_t magnitude);
    vec_t square_vec;
    for (int k = 0; k < LEVELS; k++) begin
      square_vec[k] = metric_t'(square(magnitude[k]));
    end
    return square_vec;
  endfunction

  function automatic mat_t branch_metrics(sample_t y, ref_table_t target);
    mat_t bm;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        bm[i][j] = metric_t'(square(error_magnitude(y, target[j][i])));
      end
    end
    return bm;
  endfunction

  // Least branch metric out of each previous level, the reference form
  function automatic vec_t branch_row_min(sample_t y, ref_table_t target);
    vec_t              row;
    mag_t [LEVELS-1:0] magnitude;
    logic [LEVELS-1:0] pick;
    mag_t              least;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        magnitude[j] = error_magnitude(y, target[j][i]);
      end
      pick = pick_least(sum_t'(magnitude[0]), sum_t'(magnitude[1]), sum_t'(magnitude[2]),
                        sum_t'(magnitude[3]));
      least = '0;
      for (int j = 0; j < LEVELS; j++) begin
        least |= {MAG_BITS{pick[j]}} & magnitude[j];
      end
      row[i] = metric_t'(square(least));
    end
    return row;
  endfunction

  // Of two references with values a < b, the sample y is nearer to a, or
  // tied, exactly when 2y <= a + b. The bounds are formed from the references
  // a cycle ahead, so the row minimum needs only a sample compare beside the
  // branch metrics. Equal references always pick the first, which keeps every
  // tie in index order and the pick one-hot.
  function automatic row_split_t row_split(ref_table_t target);
    row_split_t split;
    int         pair;
    int         first;
    int         second;
    int         bound;
    for (int i = 0; i < LEVELS; i++) begin
      pair = 0;
      for (int a = 0; a < LEVELS - 1; a++) begin
        for (int b = a + 1; b < LEVELS; b++) begin
          first  = int'(target[a][i]);
          second = int'(target[b][i]);
          if (second > first) begin
            bound = ((first + second) >>> 1) + 1;
            split.first_below[i][pair] = 1'b1;
          end else if (second < first) begin
            bound = (first + second + 1) >>> 1;
            split.first_below[i][pair] = 1'b0;
          end else begin
            bound = int'(SAMPLE_MIN);
            split.first_below[i][pair] = 1'b0;
          end
          if (bound < int'(SAMPLE_MIN)) begin
            bound = int'(SAMPLE_MIN);
          end else if (bound > int'(SAMPLE_MAX) + 1) begin
            bound = int'(SAMPLE_MAX) + 1;
          end
          split.bound[i][pair] = bound_t'(bound);
          pair++;
        end
      end
    end
    return split;
  endfunction

  // Least error magnitude out of each previous level, picked by the sample's
  // side of each bound
  function automatic mag_vec_t row_min_pick(mag_mat_t magnitude, sample_t y, row_split_t split);
    mag_vec_t                   row;
    logic     [LEVEL_PAIRS-1:0] order;
    logic     [     LEVELS-1:0] pick;
    for (int i = 0; i < LEVELS; i++) begin
      for (int k = 0; k < LEVEL_PAIRS; k++) begin
        order[k] = (bound_t'(y) >= split.bound[i][k]) ^ split.first_below[i][k];
      end
      pick   = pick_first(order);
      row[i] = '0;
      for (int j = 0; j < LEVELS; j++) begin
        row[i] |= {MAG_BITS{pick[j]}} & magnitude[i][j];
      end
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Min-plus products
  // ---------------------------------------------------------------------------
  function automatic mat_t mat_mul(mat_t a, mat_t b);
    mat_t product;
    vec_t path;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        for (int k = 0; k < LEVELS; k++) begin
          path[k] = a[i][k] + b[k][j];
        end
        product[i][j] = min4(path);
      end
    end
    return product;
  endfunction

  // Forward step, row vector times matrix
  function automatic vec_t vec_mat(vec_t v, mat_t m);
    vec_t result;
    vec_t path;
    for (int j = 0; j < LEVELS; j++) begin
      for (int i = 0; i < LEVELS; i++) begin
        path[i] = v[i] + m[i][j];
      end
      result[j] = min4(path);
    end
    return result;
  endfunction

  // Backward step, matrix times column vector
  function automatic vec_t mat_vec(mat_t m, vec_t v);
    vec_t result;
    vec_t path;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        path[j] = m[i][j] + v[j];
      end
      result[i] = min4(path);
    end
    return result;
  endfunction

  function automatic vec_t col_min(mat_t m);
    vec_t result;
    vec_t column;
    for (int j = 0; j < LEVELS; j++) begin
      for (int i = 0; i < LEVELS; i++) begin
        column[i] = m[i][j];
      end
      result[j] = min4(column);
    end
    return result;
  endfunction

  function automatic vec_t row_min(mat_t m);
    vec_t result;
    for (int i = 0; i < LEVELS; i++) begin
      result[i] = min4(m[i]);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stored widths
  // ---------------------------------------------------------------------------
  // A stored matrix drops only bits that the bounds keep at zero
  function automatic mat_t widen_bm(bm_mat_t m);
    mat_t wide;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        wide[i][j] = metric_t'(m[i][j]);
      end
    end
    return wide;
  endfunction

  function automatic mat_t widen_p2(p2_mat_t m);
    mat_t wide;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        wide[i][j] = metric_t'(m[i][j]);
      end
    end
    return wide;
  endfunction

  function automatic mat_t widen_p4(p4_mat_t m);
    mat_t wide;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        wide[i][j] = metric_t'(m[i][j]);
      end
    end
    return wide;
  endfunction

  function automatic mat_t widen_p8(p8_mat_t m);
    mat_t wide;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        wide[i][j] = metric_t'(m[i][j]);
      end
    end
    return wide;
  endfunction

  function automatic bm_mat_t narrow_bm(mat_t m);
    bm_mat_t narrow;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        narrow[i][j] = bm_entry_t'(m[i][j]);
      end
    end
    return narrow;
  endfunction

  function automatic p2_mat_t narrow_p2(mat_t m);
    p2_mat_t narrow;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        narrow[i][j] = p2_entry_t'(m[i][j]);
      end
    end
    return narrow;
  endfunction

  function automatic p4_mat_t narrow_p4(mat_t m);
    p4_mat_t narrow;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        narrow[i][j] = p4_entry_t'(m[i][j]);
      end
    end
    return narrow;
  endfunction

  function automatic p8_mat_t narrow_p8(mat_t m);
    p8_mat_t narrow;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        narrow[i][j] = p8_entry_t'(m[i][j]);
      end
    end
    return narrow;
  endfunction

  // ---------------------------------------------------------------------------
  // Bound checks for assertions
  // ---------------------------------------------------------------------------
  function automatic logic mat_within(mat_t m, int limit);
    logic bounded;
    bounded = 1'b1;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        if (longint'(m[i][j]) > longint'(limit)) begin
          bounded = 1'b0;
        end
      end
    end
    return bounded;
  endfunction

  function automatic logic vec_within(vec_t v, int limit);
    logic bounded;
    bounded = 1'b1;
    for (int k = 0; k < LEVELS; k++) begin
      if (longint'(v[k]) > longint'(limit)) begin
        bounded = 1'b0;
      end
    end
    return bounded;
  endfunction

endpackage
