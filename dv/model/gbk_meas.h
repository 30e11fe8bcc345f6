// =============================================================================
// gbk_meas.h : shared setup of the link measurement programs
// =============================================================================
#ifndef GBK_MEAS_H
#define GBK_MEAS_H

#include "gbk_float.h"

#define GBK_MEAS_COEF_ONE    64
#define GBK_MEAS_CHANNEL_MAX 4096
#define GBK_MEAS_ANY         (-1000)

// Channel and noise options that every program takes
typedef struct {
  const char *pulse;
  double      symbols;
  unsigned    seed;
  double      amplitude;
  double      noise;
  double      jitter;
} gbk_meas_link_t;

// Equalizer search: a PI code or GBK_MEAS_ANY, a cursor or any if negative,
// and the DFE tap's bound for a solution in format (none if zero)
typedef struct {
  int    pi_code;
  int    cursor;
  double dfe_limit;
} gbk_meas_search_t;

void   gbk_meas_defaults(gbk_meas_link_t *link, double symbols);
int    gbk_meas_option(gbk_meas_link_t *link, char flag, const char *value);

int    gbk_meas_tap_code(double tap);
int    gbk_meas_code8(double value);

double gbk_meas_choose(const gbk_meas_link_t *link, const gbk_meas_search_t *search,
                       int *offset_out, gbk_float_eq_t *eq_out);

#endif
