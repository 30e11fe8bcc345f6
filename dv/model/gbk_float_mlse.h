// =============================================================================
// gbk_float_mlse.h : floating-point MLSE for the BER bound
// =============================================================================
//
// Full-length Viterbi for y(n) = L(a(n)) + alpha L(a(n-1)) in double
// precision, with squared-error branch metrics like the block's detector.
// Survivors of the whole sequence are kept and one traceback from the best
// end state gives the decisions.

#ifndef GBK_FLOAT_MLSE_H
#define GBK_FLOAT_MLSE_H

#ifdef __cplusplus
extern "C" {
#endif

#define GBK_FLOAT_MLSE_STATES 4

typedef struct {
  double         ref[GBK_FLOAT_MLSE_STATES][GBK_FLOAT_MLSE_STATES];
  double         metric[GBK_FLOAT_MLSE_STATES];
  unsigned char *survivor;
  unsigned char *dec;
  long           length;
  long           capacity;
} gbk_float_mlse_t;

// ref[cur][prev] = level[cur] + alpha * level[prev]
void gbk_float_mlse_start(gbk_float_mlse_t *mlse, const double *level, double alpha);
void gbk_float_mlse_push(gbk_float_mlse_t *mlse, double y);
void gbk_float_mlse_finish(gbk_float_mlse_t *mlse);
int gbk_float_mlse_dec(const gbk_float_mlse_t *mlse, long index);
void gbk_float_mlse_free(gbk_float_mlse_t *mlse);

#ifdef __cplusplus
}
#endif

#endif
