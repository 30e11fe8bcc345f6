// =============================================================================
// gbk_settle_noise.c : largest window corrections of the calibration on noise
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "gbk_chan.h"

#define SYMBOLS      128
#define INTERLEAVES  (SYMBOLS / 2)
#define WINDOWS      16
#define SEEDS        4
#define BOUND        128.0

// Largest |po| and |pg| of one window, in 1/16 of a trim code, with no
// sub-ADC errors and zero trims and residues, so z = x
static void window(int length, double *offset, double *gain) {
  long long sum[INTERLEAVES] = {0};
  long long magnitude[INTERLEAVES] = {0};
  long long total = 0;
  int lead = 0;

  for (long word = 0; word < (1L << length); word++) {
    gbk_chan_cycle(0);
    for (int n = 0; n < SYMBOLS; n++) {
      int x = 4 * gbk_chan_code(n) - 126;
      sum[n % INTERLEAVES] += x;
      magnitude[n % INTERLEAVES] += abs(x);
    }
  }
  for (int k = 0; k < INTERLEAVES; k++) total += magnitude[k];
  for (int b = 0; b < 62; b++) {
    if ((total >> b) & 1) lead = b;
  }

  *offset = 0.0;
  *gain = 0.0;
  for (int k = 0; k < INTERLEAVES; k++) {
    double po = ldexp((double)sum[k], 11 - length);
    double pg = ldexp((double)(INTERLEAVES * magnitude[k] - total), 20 - lead - 1);
    if (fabs(po) > *offset) *offset = fabs(po);
    if (fabs(pg) > *gain) *gain = fabs(pg);
  }
  *offset /= 256.0;
  *gain /= 256.0;
}

int main(int argc, char **argv) {
  const char *pulse = argc > 1 ? argv[1] : "dv/tests/cases/pulse_20db.txt";

  printf("window  offset mean  offset max  offset > %.0f  gain mean  gain max  gain > %.0f\n",
         BOUND, BOUND);
  for (int length = 9; length <= 12; length++) {
    double offset_sum = 0.0, offset_max = 0.0, gain_sum = 0.0, gain_max = 0.0;
    int offset_above = 0, gain_above = 0;
    for (int seed = 1; seed <= SEEDS; seed++) {
      gbk_chan_init(SYMBOLS, pulse, (unsigned)seed);
      gbk_chan_config(GBK_CHAN_DEFAULT_AMPLITUDE, GBK_CHAN_DEFAULT_NOISE,
                      GBK_CHAN_DEFAULT_JITTER, 0.0, GBK_CHAN_DATA_PRBS31Q, 0);
      for (int w = 0; w < WINDOWS; w++) {
        double offset, gain;
        window(length, &offset, &gain);
        offset_sum += offset;
        gain_sum += gain;
        if (offset > offset_max) offset_max = offset;
        if (gain > gain_max) gain_max = gain;
        offset_above += offset > BOUND;
        gain_above += gain > BOUND;
      }
    }
    printf("%6d  %11.1f  %10.1f  %9d/%d  %9.1f  %8.1f  %7d/%d\n", 1 << length,
           offset_sum / (SEEDS * WINDOWS), offset_max, offset_above, SEEDS * WINDOWS,
           gain_sum / (SEEDS * WINDOWS), gain_max, gain_above, SEEDS * WINDOWS);
  }
  return 0;
}
