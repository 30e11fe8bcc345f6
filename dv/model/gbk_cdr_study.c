// =============================================================================
// gbk_cdr_study.c : shared parts of the CDR study programs
// =============================================================================

#include "gbk_cdr_study.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gbk_chan.h"
#include "gbk_ref.h"

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
static const gbk_study_option_t *find_option(const gbk_study_option_t *options, int count,
                                             const char *arg) {
  if (arg[0] != '-' || arg[1] == '\0' || arg[2] != '\0') return NULL;
  for (int k = 0; k < count; k++)
    if (options[k].letter == arg[1]) return &options[k];
  return NULL;
}

void gbk_study_parse(int argc, char **argv, const gbk_study_option_t *options, int count,
                     void (*usage)(void)) {
  for (int i = 1; i < argc; i++) {
    const gbk_study_option_t *option = find_option(options, count, argv[i]);
    const char               *value;
    gbk_study_writes_t       *writes;

    if (!option) usage();
    if (option->kind == GBK_STUDY_FLAG) {
      *(int *)option->value = 1;
      continue;
    }
    if (i + 1 >= argc) usage();
    value = argv[++i];

    switch (option->kind) {
      case GBK_STUDY_INT: *(int *)option->value = atoi(value); break;
      case GBK_STUDY_UNSIGNED: *(unsigned *)option->value = (unsigned)strtoul(value, NULL, 0); break;
      case GBK_STUDY_DOUBLE: *(double *)option->value = atof(value); break;
      case GBK_STUDY_TEXT: *(const char **)option->value = value; break;
      case GBK_STUDY_WRITE:
        writes = option->value;
        if (writes->count == GBK_STUDY_WRITES_MAX ||
            sscanf(value, "%x=%x", &writes->addr[writes->count], &writes->data[writes->count]) != 2)
          usage();
        writes->count++;
        break;
      default: usage();
    }
  }
}

// -----------------------------------------------------------------------------
// Equalizer and its Mueller-Muller optimum
// -----------------------------------------------------------------------------
void gbk_study_read_case(const char *program, const char *path, gbk_study_eq_t *eq) {
  FILE *file = fopen(path, "r");
  char  line[256];
  if (!file) {
    fprintf(stderr, "%s: cannot open %s\n", program, path);
    exit(1);
  }
  memset(eq, 0, sizeof *eq);
  eq->amplitude = GBK_CHAN_DEFAULT_AMPLITUDE;
  eq->noise     = GBK_CHAN_DEFAULT_NOISE;
  eq->jitter    = GBK_CHAN_DEFAULT_JITTER;
  while (fgets(line, sizeof line, file)) {
    int    k, v;
    double x;
    if (sscanf(line, "tap %d %d", &k, &v) == 2 && k >= 0 && k < GBK_STUDY_TAPS) eq->taps[k] = v;
    else if (sscanf(line, "cursor %d", &v) == 1) eq->cursor = v;
    else if (sscanf(line, "dfe %d", &v) == 1) eq->dfe = v;
    else if (sscanf(line, "amplitude %lf", &x) == 1) eq->amplitude = x;
    else if (sscanf(line, "noise %lf", &x) == 1) eq->noise = x;
    else if (sscanf(line, "jitter %lf", &x) == 1) eq->jitter = x;
  }
  fclose(file);
}

// Equalized response j symbols after the main cursor, in y units per unit
// of (2d - 3)
static double response(const gbk_study_eq_t *eq, double amplitude, int j, double phase) {
  double sum = 0.0;
  for (int k = 0; k < GBK_STUDY_TAPS; k++)
    sum += eq->taps[k] / 64.0 * gbk_chan_pulse((double)(j + eq->cursor - k) + phase);
  return 4.0 * amplitude / 3.0 * sum;
}

static double balance(const gbk_study_eq_t *eq, double amplitude, double phase) {
  return response(eq, amplitude, 1, phase) - eq->dfe - response(eq, amplitude, -1, phase);
}

int gbk_study_optimum(const gbk_study_eq_t *eq, double amplitude, double *optimum) {
  double best = 2.0;
  double step = 1.0 / 512.0;
  for (int point = -256; point < 256; point++) {
    double low = point * step, high = low + step;
    if (balance(eq, amplitude, low) > 0.0 && balance(eq, amplitude, high) <= 0.0) {
      for (int n = 0; n < 40; n++) {
        double middle = (low + high) / 2.0;
        if (balance(eq, amplitude, middle) > 0.0) low = middle;
        else high = middle;
      }
      if (fabs(low) < fabs(best)) best = low;
    }
  }
  if (best > 1.0) return 0;
  *optimum = best;
  return 1;
}

int gbk_study_signed8(uint32_t value) { return (int)(value & 0xFF) - ((value & 0x80) ? 256 : 0); }

double gbk_study_fold(double phase) { return phase - floor(phase + 0.5); }

// -----------------------------------------------------------------------------
// Closed loop on the reference model
// -----------------------------------------------------------------------------
void gbk_study_cycle(int symbols, int write, unsigned addr, uint32_t data) {
  int interleaves = symbols / 2;
  gbk_chan_cycle(gbk_ref_pi_code());
  for (int n = 0; n < symbols; n++)
    gbk_ref_set_adc_field(2 * (n % interleaves) + n / interleaves, gbk_chan_code(n));
  if (write) gbk_ref_apb(1, (int)addr, data, 0xF);
  gbk_ref_clock(1, 1);
}

void gbk_study_idle(int write, unsigned addr, uint32_t data) {
  if (write) gbk_ref_apb(1, (int)addr, data, 0xF);
  gbk_ref_clock(1, 0);
}
