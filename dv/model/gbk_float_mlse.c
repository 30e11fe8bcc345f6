// =============================================================================
// gbk_float_mlse.c : floating-point MLSE for the BER bound
// =============================================================================

#include "gbk_float_mlse.h"

#include <stdlib.h>
#include <string.h>

#define STATES GBK_FLOAT_MLSE_STATES

void gbk_float_mlse_start(gbk_float_mlse_t *mlse, const double *level, double alpha) {
  int cur, prev;
  memset(mlse, 0, sizeof *mlse);
  for (cur = 0; cur < STATES; cur++)
    for (prev = 0; prev < STATES; prev++)
      mlse->ref[cur][prev] = level[cur] + alpha * level[prev];
}

// Survivor byte: previous state of cur in bits 2cur+1:2cur
void gbk_float_mlse_push(gbk_float_mlse_t *mlse, double y) {
  double next[STATES];
  double least = 0.0;
  unsigned char survivor = 0;
  int cur, prev, s;

  if (mlse->length == mlse->capacity) {
    mlse->capacity = mlse->capacity ? 2 * mlse->capacity : 1L << 16;
    mlse->survivor = (unsigned char *)realloc(mlse->survivor, (size_t)mlse->capacity);
    mlse->dec = (unsigned char *)realloc(mlse->dec, (size_t)mlse->capacity);
    if (!mlse->survivor || !mlse->dec) abort();
  }

  for (cur = 0; cur < STATES; cur++) {
    int best_prev = 0;
    double best = 0.0;
    for (prev = 0; prev < STATES; prev++) {
      double e = y - mlse->ref[cur][prev];
      double v = mlse->metric[prev] + e * e;
      if (prev == 0 || v < best) {
        best = v;
        best_prev = prev;
      }
    }
    next[cur] = best;
    survivor |= (unsigned char)(best_prev << (2 * cur));
    if (cur == 0 || best < least) least = best;
  }
  for (s = 0; s < STATES; s++) mlse->metric[s] = next[s] - least;
  mlse->survivor[mlse->length++] = survivor;
}

void gbk_float_mlse_finish(gbk_float_mlse_t *mlse) {
  int state = 0, s;
  long n;
  for (s = 1; s < STATES; s++)
    if (mlse->metric[s] < mlse->metric[state]) state = s;
  for (n = mlse->length - 1; n >= 0; n--) {
    mlse->dec[n] = (unsigned char)state;
    state = (mlse->survivor[n] >> (2 * state)) & 3;
  }
}

int gbk_float_mlse_dec(const gbk_float_mlse_t *mlse, long index) {
  return (index >= 0 && index < mlse->length) ? mlse->dec[index] : 0;
}

void gbk_float_mlse_free(gbk_float_mlse_t *mlse) {
  free(mlse->survivor);
  free(mlse->dec);
  memset(mlse, 0, sizeof *mlse);
}
