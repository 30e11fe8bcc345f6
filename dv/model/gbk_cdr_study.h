// =============================================================================
// gbk_cdr_study.h : shared parts of the CDR study programs
// =============================================================================
#ifndef GBK_CDR_STUDY_H
#define GBK_CDR_STUDY_H

#include <stdint.h>

#define GBK_STUDY_TAPS       12
#define GBK_STUDY_WRITES_MAX 8

// Register map
#define GBK_STUDY_FFE_TAP    0x040u
#define GBK_STUDY_FFE_CURSOR 0x070u
#define GBK_STUDY_DFE_TAP    0x074u
#define GBK_STUDY_CDR_CTRL   0x300u
#define GBK_STUDY_PI_CODE    0x304u
#define GBK_STUDY_CDR_EN     0x1u

// Lock as the top-level tests see it: LOCK_HOLD cycles in a row with the
// word-centre phase within LOCK_WINDOW of the optimum
#define GBK_STUDY_LOCK_WINDOW (4.0 / 64.0)
#define GBK_STUDY_LOCK_HOLD   256
#define GBK_STUDY_RMS_LIMIT   (1.0 / 64.0)

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
typedef enum {
  GBK_STUDY_FLAG,
  GBK_STUDY_INT,
  GBK_STUDY_UNSIGNED,
  GBK_STUDY_DOUBLE,
  GBK_STUDY_TEXT,
  GBK_STUDY_WRITE
} gbk_study_kind_t;

// Register writes given as -w ADDR=DATA, in hexadecimal
typedef struct {
  int      count;
  unsigned addr[GBK_STUDY_WRITES_MAX];
  uint32_t data[GBK_STUDY_WRITES_MAX];
} gbk_study_writes_t;

// One option letter. A flag sets an int to 1, every other kind takes the
// next argument.
typedef struct {
  char             letter;
  gbk_study_kind_t kind;
  void            *value;
} gbk_study_option_t;

// Calls usage, which must not return, on an unknown option, a missing value
// or a ninth write
void gbk_study_parse(int argc, char **argv, const gbk_study_option_t *options, int count,
                     void (*usage)(void));

// -----------------------------------------------------------------------------
// Equalizer and its Mueller-Muller optimum
// -----------------------------------------------------------------------------
typedef struct {
  int    taps[GBK_STUDY_TAPS];
  int    cursor;
  int    dfe;
  double amplitude;
  double noise;
  double jitter;
} gbk_study_eq_t;

// Taps, cursor, DFE tap and channel settings of a case file, with the
// channel defaults for lines it lacks. Exits if the file cannot be read.
void gbk_study_read_case(const char *program, const char *path, gbk_study_eq_t *eq);

// Zero of the balance that falls with a later phase, nearest the pulse peak,
// in UI; returns 0 and leaves *optimum alone if there is none
int gbk_study_optimum(const gbk_study_eq_t *eq, double amplitude, double *optimum);

int gbk_study_signed8(uint32_t value);
double gbk_study_fold(double phase);

// -----------------------------------------------------------------------------
// Closed loop on the reference model
// -----------------------------------------------------------------------------
// One valid word from the channel at the model's PI code, with an APB write
// completing in the same cycle if write is set
void gbk_study_cycle(int symbols, int write, unsigned addr, uint32_t data);

// One cycle without a valid word
void gbk_study_idle(int write, unsigned addr, uint32_t data);

#endif
