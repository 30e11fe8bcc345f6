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
  typedef mag_t [LEVELS-1:0][LEVELS-1:0] mag_mat_t;

  // ---------------------------------------------------------------------------
  // Four-way minimum by six parallel comparisons
  // ---------------------------------------------------------------------------
  // One-hot pick of the first least entry
  function automatic logic [LEVELS-1:0] pick_least(sum_t a, sum_t b, sum_t c, sum_t d);
    logic ab;
    logic ac;
    logic ad;
    logic bc;
    logic bd;
    logic cd;
    ab = a <= b;
    ac = a <= c;
    ad = a <= d;
    bc = b <= c;
    bd = b <= d;
    cd = c <= d;
    return {!ad && !bd && !cd, !ac && !bc && cd, !ab && bc && bd, ab && ac && ad};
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

  function automatic mat_t branch_metrics(sample_t y, ref_table_t target);
    mat_t bm;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        bm[i][j] = metric_t'(square(error_magnitude(y, target[j][i])));
      end
    end
    return bm;
  endfunction

  // Least branch metric out of each previous level. The magnitudes are
  // compared before squaring, so the minimum fits in the branch metric cycle.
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
