// =============================================================================
// gbk_ref.c : transaction-level reference model of Grosbeak-RXDSP
// =============================================================================

#include "gbk_ref.h"
#include "gbk_ref_int.h"
#include "gbk_ref_cal.h"
#include "gbk_ref_cdr.h"
#include "gbk_ref_adapt.h"
#include "gbk_ref_mon.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
model_t gbk_m;

// -----------------------------------------------------------------------------
// Arithmetic helpers
// -----------------------------------------------------------------------------
static int sat8(int64_t v) {
  if (v > 127) return 127;
  if (v < -128) return -128;
  return (int)v;
}

// Floor shift, independent of how the compiler shifts negative numbers
static int64_t asr(int64_t v, int n) {
  int64_t d = (int64_t)1 << n;
  return v >= 0 ? v / d : -((-v + d - 1) / d);
}

static int sext(uint32_t v, int bits) {
  uint32_t sign = 1u << (bits - 1);
  v &= (sign << 1) - 1u;
  return (int)(v ^ sign) - (int)sign;
}

static int clamp(int v, int lo, int hi) {
  return v < lo ? lo : (v > hi ? hi : v);
}

// -----------------------------------------------------------------------------
// Main path arithmetic
// -----------------------------------------------------------------------------
int gbk_ref_align(int code) {
  return 4 * (code & 63) - 126;
}

int gbk_ref_correct(int x, int ro, int rg) {
  int64_t a = 16 * (int64_t)x + ro;
  int64_t p = a * (4096 + (int64_t)rg);
  return sat8(asr(p + 32768, 16));
}

void gbk_ref_ffe(int count, const int *prev, const int *cur, const int *next,
                 const int *taps, int cursor, int *y) {
  for (int n = 0; n < count; n++) {
    int64_t acc = 0;
    for (int k = 0; k < FFE_TAPS; k++) {
      int idx = n + cursor - k;
      int s = 0;
      if (idx < 0) {
        if (prev && idx >= -count) s = prev[count + idx];
      } else if (idx < count) {
        s = cur[idx];
      } else if (next && idx < 2 * count) {
        s = next[idx - count];
      }
      acc += (int64_t)taps[k] * s;
    }
    y[n] = sat8(asr(acc + 32, 6));
  }
}

void gbk_ref_dfe_thresholds(const int *levels, const int *prog, int tap,
                            int thresh_prog, int *thresh_out) {
  for (int i = 0; i < THRESHOLDS; i++) {
    int mid = thresh_prog ? prog[i] : (int)asr((int64_t)levels[i] + levels[i + 1], 1);
    for (int j = 0; j < LEVELS; j++)
      thresh_out[3 * j + i] = mid + tap * (2 * j - 3);
  }
}

int gbk_ref_dfe(int count, const int *y, const int *thresh, int carry, int *dec) {
  int d = carry & 3;
  for (int n = 0; n < count; n++) {
    const int *t = &thresh[3 * d];
    d = (y[n] >= t[0]) + (y[n] >= t[1]) + (y[n] >= t[2]);
    dec[n] = d;
  }
  return d;
}

static const int gray_bits[4] = {0, 1, 3, 2};

int gbk_ref_decode(int count, const int *r, int precode, int carry, int *sym) {
  int last = carry & 3;
  for (int n = 0; n < count; n++) {
    int g = precode ? (r[n] + last) & 3 : r[n] & 3;
    sym[n] = gray_bits[g];
    last = r[n] & 3;
  }
  return last;
}

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
static void reset_set(coef_set_t *s) {
  static const int level[LEVELS] = {-96, -32, 32, 96};
  static const int thresh[THRESHOLDS] = {-64, 0, 64};
  memset(s, 0, sizeof(*s));
  s->tap[1] = -8;
  s->tap[2] = 80;
  s->tap[3] = -8;
  s->cursor = 2;
  s->dfe_tap = 9;
  memcpy(s->level, level, sizeof(level));
  memcpy(s->thresh, thresh, sizeof(thresh));
}

static const uint32_t seq_timeout_reset[SEQ_PHASES] = {0x001E00, 0x002200, 0x00C000, 0x001100,
                                                       0x010000, 0x010000, 0x010000};

static void reset_regs(void) {
  regs_t *r = &gbk_m.r;
  memset(r, 0, sizeof(*r));
  reset_set(&r->shadow);
  reset_set(&r->active);
  reset_set(&r->commit_set);
  r->cal_ctrl      = 0x10;
  r->cal_window    = 0x8C;
  r->cal_gain      = 0x233;
  r->cal_floor     = 0x50006000;
  r->cal_skew_gear = 0x401;
  r->cal_bound     = 0x30A080;
  r->cdr_ctrl    = 0xA40E;
  r->cdr_lock    = 0x02FF0080;
  r->cdr_fd      = 0xC45;
  r->cdr_settle  = 0x00800040;
  r->adapt_ctrl  = 0x640;
  r->adapt_floor = (uint32_t)gbk_m.symbols / 8;
  r->adapt_step   = 0x2222;
  r->adapt_gear   = 0;
  r->adapt_settle = 0x70200;
  r->adapt_holds  = 0xF;
  r->adapt_burst = 0x6666;
  r->adapt_hold  = 0x8888;
  r->mon_ctrl    = 0xA00;
  r->mon_lol     = 0xFFFFFFFFu;
  for (int p = 0; p < SEQ_PHASES; p++) r->seq_timeout[p] = seq_timeout_reset[p];
}

static void kill_words(void) {
  for (int i = 0; i < RING; i++) gbk_m.ring[i].alive = 0;
  for (int i = 0; i < CLIP_STAGES; i++) gbk_m.clip_pipe[i] = 0;
  gbk_m.dfe_carry = 0;
  gbk_m.sym_carry = 0;
}

void gbk_ref_init(int symbols, int has_mlse, int has_monitor) {
  memset(&gbk_m, 0, sizeof(gbk_m));
  if (symbols < 8 || symbols > MAX_SYMBOLS || symbols % 8) abort();
  gbk_m.symbols     = symbols;
  gbk_m.interleaves = symbols / 2;
  gbk_m.has_mlse    = has_mlse ? 1 : 0;
  gbk_m.has_monitor = has_monitor ? 1 : 0;
  gbk_m.latency     = gbk_m.has_mlse ? LATENCY_MLSE : LATENCY_BASE;
  reset_regs();
  kill_words();
  gbk_cal_reset();
  gbk_cdr_reset();
  gbk_adapt_reset();
  gbk_mon_reset();
}

// -----------------------------------------------------------------------------
// Register file
// -----------------------------------------------------------------------------
static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1 << b)) mask |= 0xFFu << (8 * b);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t mask) {
  return (old & ~mask) | (wdata & mask);
}

static uint32_t pack_levels(const coef_set_t *s) {
  uint32_t v = 0;
  for (int i = 0; i < LEVELS; i++) v |= (uint32_t)(s->level[i] & 0xFF) << (8 * i);
  return v;
}

static uint32_t pack_thresh(const coef_set_t *s) {
  uint32_t v = 0;
  for (int i = 0; i < THRESHOLDS; i++) v |= (uint32_t)(s->thresh[i] & 0xFF) << (8 * i);
  return v;
}

static uint32_t pack_mode(const coef_set_t *s) {
  return (uint32_t)(s->precode | s->mlse_en << 1 | s->thresh_prog << 2);
}

static int interleave_of(unsigned addr, unsigned base) {
  if (addr < base || addr >= base + 4u * (unsigned)gbk_m.interleaves) return -1;
  return (int)((addr - base) / 4);
}

// Shadow and active sets share a layout, offset by 0x80
static int read_set(const coef_set_t *s, unsigned off, uint32_t *v) {
  if (off < 0x30) { *v = (uint32_t)s->tap[off / 4] & 0xFF; return 1; }
  switch (off) {
    case 0x30: *v = (uint32_t)s->cursor; return 1;
    case 0x34: *v = (uint32_t)s->dfe_tap & 0xFF; return 1;
    case 0x38: *v = pack_levels(s); return 1;
    case 0x3C: *v = pack_thresh(s); return 1;
    case 0x40: *v = (uint32_t)s->alpha & 0xFF; return 1;
    case 0x44: *v = pack_mode(s); return 1;
    default: return 0;
  }
}

static int is_monitor(unsigned a) {
  return (a >= 0x400 && a <= 0x424) || (a >= 0x500 && a <= 0x5FC);
}

// Read value of a mapped address; 0 for an unmapped one
static int reg_read(unsigned a, uint32_t *v) {
  regs_t *r = &gbk_m.r;
  int k;
  *v = 0;

  if (a >= 0x040 && a < 0x088) return read_set(&r->shadow, a - 0x040, v);
  if (a >= 0x0C0 && a < 0x108) return read_set(&r->active, a - 0x0C0, v);

  if ((k = interleave_of(a, 0x1000)) >= 0) {
    *v = (uint32_t)(r->trim_out[0][k] & 63) | (uint32_t)(r->trim_out[1][k] & 63) << 8 |
         (uint32_t)(r->trim_out[2][k] & 63) << 16;
    return 1;
  }
  if ((k = interleave_of(a, 0x1100)) >= 0) {
    *v = (uint32_t)(r->res_offset[k] & 0xFF) | (uint32_t)(r->res_gain[k] & 0xFF) << 16;
    return 1;
  }
  if (a == 0x1200) { *v = (uint32_t)r->clip; return 1; }
  if (a == 0x1204 && gbk_m.interleaves > 32) { *v = (uint32_t)(r->clip >> 32); return 1; }

  if (is_monitor(a)) {
    if (a >= 0x500) { *v = gbk_mon_read(a); return 1; }
    switch (a) {
      case 0x400: if (gbk_m.has_monitor) *v = r->mon_ctrl & 0xFF03; return 1;
      case 0x40C: if (gbk_m.has_monitor) *v = r->mon_lol; return 1;
      case 0x404: case 0x408: case 0x410: case 0x414:
      case 0x418: case 0x41C: case 0x420: case 0x424: *v = gbk_mon_read(a); return 1;
      default: return 0;
    }
  }

  if (a >= 0x620 && a < 0x620 + 4 * SEQ_PHASES) {
    *v = r->seq_timeout[(a - 0x620) / 4];
    return 1;
  }

  switch (a) {
    case 0x000: *v = ID_VALUE; return 1;
    case 0x004: *v = (uint32_t)gbk_m.has_mlse | (uint32_t)gbk_m.has_monitor << 1 |
                     (uint32_t)gbk_m.symbols << 16; return 1;
    case 0x008: *v = (uint32_t)r->soft_reset_ctrl; return 1;
    case 0x00C: return 1;
    case 0x010: *v = (uint32_t)r->set_id; return 1;
    case 0x014: *v = (uint32_t)r->soft_reset | (uint32_t)gbk_cdr_locked() << 3 |
                     (uint32_t)gbk_seq_busy() << 1 | (uint32_t)gbk_seq_done() << 2 |
                     (uint32_t)gbk_mon_lol() << 4; return 1;
    case 0x018: *v = r->irq_status; return 1;
    case 0x01C: *v = r->irq_enable; return 1;
    case 0x200: *v = r->cal_ctrl; return 1;
    case 0x204: *v = r->cal_window; return 1;
    case 0x208: *v = r->cal_gain; return 1;
    case 0x20C: *v = r->cal_floor; return 1;
    case 0x210: *v = gbk_cal_status(); return 1;
    case 0x214: *v = r->cal_skew_gear; return 1;
    case 0x218: *v = r->cal_bound; return 1;
    case 0x300: *v = r->cdr_ctrl; return 1;
    case 0x304: case 0x308: case 0x30C: case 0x310: *v = gbk_cdr_read(a); return 1;
    case 0x314: *v = r->cdr_lock; return 1;
    case 0x318: *v = r->cdr_fd; return 1;
    case 0x31C: *v = r->cdr_settle; return 1;
    case 0x380: *v = r->adapt_ctrl; return 1;
    case 0x384: *v = r->adapt_step; return 1;
    case 0x388: *v = r->adapt_floor; return 1;
    case 0x38C: *v = gbk_adapt_status(); return 1;
    case 0x390: *v = r->adapt_track; return 1;
    case 0x394: *v = r->adapt_gear; return 1;
    case 0x398: *v = r->adapt_settle; return 1;
    case 0x3A0: *v = r->adapt_holds; return 1;
    case 0x3A4: *v = r->adapt_burst; return 1;
    case 0x3A8: *v = r->adapt_hold; return 1;
    case 0x3AC: *v = gbk_adapt_track_status(); return 1;
    case 0x600: *v = r->seq_ctrl & 0x7F02; return 1;
    case 0x604: *v = gbk_seq_status(); return 1;
    default: return 0;
  }
}

static void write_set(coef_set_t *s, unsigned off, uint32_t wd, uint32_t mask) {
  if (off < 0x30) {
    if (mask & 0xFF) s->tap[off / 4] = sext(wd, 8);
    return;
  }
  switch (off) {
    case 0x30: if (mask & 0xFF) s->cursor = clamp((int)(wd & 15), 0, FFE_TAPS - 1); break;
    case 0x34: if (mask & 0xFF) s->dfe_tap = sext(wd, 8); break;
    case 0x38:
      for (int i = 0; i < LEVELS; i++)
        if (mask & (0xFFu << (8 * i))) s->level[i] = sext(wd >> (8 * i), 8);
      break;
    case 0x3C:
      for (int i = 0; i < THRESHOLDS; i++)
        if (mask & (0xFFu << (8 * i))) s->thresh[i] = sext(wd >> (8 * i), 8);
      break;
    case 0x40: if (mask & 0xFF) s->alpha = sext(wd, 8); break;
    case 0x44:
      // MLSE_EN is read-only zero in a build without the MLSE
      if (mask & 0xFF) {
        s->precode     = (int)(wd & 1);
        s->mlse_en     = gbk_m.has_mlse ? (int)((wd >> 1) & 1) : 0;
        s->thresh_prog = (int)((wd >> 2) & 1);
      }
      break;
    default: break;
  }
}

static void merge_set(coef_set_t *dst, const coef_set_t *src, int groups) {
  if (groups & 1) {
    memcpy(dst->tap, src->tap, sizeof(dst->tap));
    dst->cursor = src->cursor;
  }
  if (groups & 2) dst->dfe_tap = src->dfe_tap;
  if (groups & 4) {
    memcpy(dst->level, src->level, sizeof(dst->level));
    memcpy(dst->thresh, src->thresh, sizeof(dst->thresh));
  }
  if (groups & 8) dst->alpha = src->alpha;
  if (groups & 16) {
    dst->precode     = src->precode;
    dst->mlse_en     = src->mlse_en;
    dst->thresh_prog = src->thresh_prog;
  }
}

// Write at the edge that ends the access phase; returns the commit mask
static int reg_write(unsigned a, uint32_t wd, int strb, uint32_t *clip_clear,
                     uint32_t *irq_clear) {
  regs_t *r = &gbk_m.r;
  uint32_t mask = strobe_mask(strb);
  int k;

  if (a >= 0x040 && a < 0x088) {
    write_set(&r->shadow, a - 0x040, wd, mask);
    return 0;
  }

  // A hand write reaches the trim register at the end of this cycle
  if ((k = interleave_of(a, 0x1000)) >= 0) {
    r->trim_write = k + 1;
    r->trim_write_kinds = 0;
    for (int kind = 0; kind < 3; kind++) {
      if ((mask >> (8 * kind)) & 1) r->trim_write_kinds |= 1 << kind;
      r->trim_write_value[kind] = sext(wd >> (8 * kind), 6);
    }
    return 0;
  }
  if ((k = interleave_of(a, 0x1100)) >= 0) {
    if ((mask & 0xFF) && !(r->cal_ctrl & 1)) r->res_offset[k] = sext(wd, 8);
    if ((mask & 0xFF0000) && !(r->cal_ctrl & 2)) r->res_gain[k] = sext(wd >> 16, 8);
    return 0;
  }
  if (a == 0x1200) { clip_clear[0] = wd & mask; return 0; }
  if (a == 0x1204) { clip_clear[1] = wd & mask; return 0; }

  if (is_monitor(a)) {
    if (!gbk_m.has_monitor) return 0;
    if (a == 0x400) r->mon_ctrl = merge(r->mon_ctrl, wd, mask & 0xFF03);
    if (a == 0x40C) r->mon_lol = merge(r->mon_lol, wd, mask);
    return 0;
  }

  if (a >= 0x620 && a < 0x620 + 4 * SEQ_PHASES) {
    k = (int)(a - 0x620) / 4;
    r->seq_timeout[k] = merge(r->seq_timeout[k], wd, mask & 0xFFFFFF);
    return 0;
  }

  switch (a) {
    case 0x008: r->soft_reset_ctrl = (int)merge((uint32_t)r->soft_reset_ctrl, wd, mask & 1); break;
    case 0x00C: return (int)(wd & mask & 0x1F);
    case 0x018: *irq_clear = wd & mask & IRQ_MASK; break;
    case 0x01C: r->irq_enable = merge(r->irq_enable, wd, mask & IRQ_MASK); break;
    case 0x200: r->cal_ctrl = merge(r->cal_ctrl, wd, mask & 0x17); break;
    case 0x204:
      if (mask & 0xFF) {
        int win = clamp((int)(wd & 15), 8, 15);
        int sub = clamp((int)((wd >> 4) & 15), 4, win);
        r->cal_window = (uint32_t)(win | sub << 4);
      }
      break;
    case 0x208: r->cal_gain = merge(r->cal_gain, wd, mask & 0xFFF); break;
    case 0x20C: r->cal_floor = merge(r->cal_floor, wd, mask); break;
    case 0x214: r->cal_skew_gear = merge(r->cal_skew_gear, wd, mask & 0xFF0F); break;
    case 0x218: r->cal_bound = merge(r->cal_bound, wd, mask & 0xFFFFFF); break;
    case 0x310: gbk_cdr_status_clear(wd & mask); break;
    case 0x210: gbk_cal_status_clear(wd & mask); break;
    case 0x300: r->cdr_ctrl = merge(r->cdr_ctrl, wd, mask & 0xFF0F); break;
    case 0x304:
      if ((mask & 0xFF) && gbk_cdr_pi_code_open()) r->pi_code = (int)(wd & 0x7F);
      break;
    case 0x314: r->cdr_lock = merge(r->cdr_lock, wd, mask); break;
    case 0x318: r->cdr_fd = merge(r->cdr_fd, wd, mask & 0xF7F); break;
    case 0x31C: r->cdr_settle = merge(r->cdr_settle, wd, mask & 0x00FFFFFF); break;
    case 0x380: {
      uint32_t v = merge(r->adapt_ctrl, wd, mask & 0x3FF1);
      int n = clamp((int)((v >> 4) & 15), 3, 15);
      r->adapt_ctrl = (v & ~0xF0u) | (uint32_t)n << 4;
      break;
    }
    case 0x384: r->adapt_step = merge(r->adapt_step, wd, mask & 0xFFFF); break;
    case 0x388: r->adapt_floor = merge(r->adapt_floor, wd, mask & 0xFF); break;
    case 0x38C: gbk_adapt_status_clear(wd & mask); break;
    case 0x390: r->adapt_track = merge(r->adapt_track, wd, mask & 0xFFFF); break;
    case 0x394:
      r->adapt_gear = merge(r->adapt_gear, wd, mask & 0xFFFF);
      r->adapt_restart = (int)((wd & mask) >> 16) & 15;
      break;
    case 0x398: {
      uint32_t v = merge(r->adapt_settle, wd, mask & 0xFFFFF);
      int n = clamp((int)((v >> 16) & 15), 1, 12);
      r->adapt_settle = (v & 0xFFFFu) | (uint32_t)n << 16;
      break;
    }
    case 0x3A0: r->adapt_holds = merge(r->adapt_holds, wd, mask & 0xF); break;
    case 0x3A4: r->adapt_burst = merge(r->adapt_burst, wd, mask & 0xFFFF); break;
    case 0x3A8: r->adapt_hold = merge(r->adapt_hold, wd, mask & 0xFFFF); break;
    case 0x600: r->seq_ctrl = merge(r->seq_ctrl, wd, mask & 0x7F02); break;
    default: break;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Cycle interface
// -----------------------------------------------------------------------------
void gbk_ref_set_adc_field(int field, int code) {
  if (field >= 0 && field < gbk_m.symbols) gbk_m.adc[field] = code & 63;
}

// Response of an access to addr from the registers as they stand now
static void respond(int write, unsigned addr, uint32_t *rdata, int *slverr) {
  uint32_t v;
  int mapped = reg_read(addr, &v);
  *slverr = !mapped;
  *rdata  = (mapped && !write) ? v : 0;
}

void gbk_ref_apb_setup(int write, int addr) {
  gbk_m.setup_valid = 1;
  gbk_m.setup_write = write != 0;
  gbk_m.setup_addr  = (unsigned)addr & 0xFFFC;
  respond(gbk_m.setup_write, gbk_m.setup_addr, &gbk_m.setup_rdata, &gbk_m.setup_slverr);
}

void gbk_ref_apb(int write, int addr, unsigned wdata, int strb) {
  uint32_t v;
  unsigned a = (unsigned)addr & 0xFFFC;
  gbk_m.apb_valid = 1;
  gbk_m.apb_write = write != 0;
  gbk_m.apb_addr  = a;
  gbk_m.apb_wdata = wdata;
  gbk_m.apb_strb  = strb & 15;
  gbk_m.pslverr   = !reg_read(a, &v);
}

unsigned gbk_ref_prdata(void) { return gbk_m.resp_rdata; }
int gbk_ref_pslverr(void) { return gbk_m.resp_slverr; }

static word_t *word_at(uint64_t cycle) {
  word_t *w = &gbk_m.ring[cycle % RING];
  return (w->present && w->cycle == cycle) ? w : NULL;
}

static void capture_word(int valid) {
  word_t *w = &gbk_m.ring[gbk_m.cycle % RING];
  int interleaves = gbk_m.interleaves;
  w->cycle   = gbk_m.cycle;
  w->present = 1;
  w->valid   = valid;
  w->alive   = valid;
  w->set     = gbk_m.r.active;
  w->set_id  = gbk_m.r.set_id;
  for (int k = 0; k < interleaves; k++) {
    for (int half = 0; half < 2; half++) {
      int n = k + half * interleaves;
      int x = valid ? gbk_ref_align(gbk_m.adc[2 * k + half]) : 0;
      w->z[n] = gbk_ref_correct(x, gbk_m.r.res_offset[k], gbk_m.r.res_gain[k]);
    }
  }
}

static uint64_t clip_mask(void) {
  uint64_t mask = 0;
  for (int f = 0; f < gbk_m.symbols; f++)
    if (gbk_m.adc[f] == 0 || gbk_m.adc[f] == 63) mask |= 1ull << (f / 2);
  return mask;
}

// Trim registers at the end of the cycle. A loop whose enable is set in this
// cycle or the one before hands its code of this cycle to the register, and
// otherwise a hand write lands on the fields it strobes.
static void update_trim_outputs(uint32_t owner, int code[3][MAX_INTERLEAVES]) {
  regs_t *r = &gbk_m.r;
  uint32_t owned = (owner | r->trim_owner_prev) & 7;
  int k = r->trim_write - 1;

  for (int kind = 0; kind < 3; kind++) {
    if ((owned >> kind) & 1) {
      memcpy(r->trim_out[kind], code[kind], sizeof(r->trim_out[kind]));
    } else if (k >= 0 && (r->trim_write_kinds >> kind) & 1) {
      r->trim_out[kind][k] = r->trim_write_value[kind];
    }
  }
  r->trim_owner_prev = owner & 7;
  r->trim_write = 0;
}

static void deliver(word_t *w) {
  word_t *prev = w->cycle > 0 ? word_at(w->cycle - 1) : NULL;
  word_t *next = word_at(w->cycle + 1);
  const coef_set_t *s = &w->set;
  int thresh[LEVELS * THRESHOLDS];
  output_t *o = &gbk_m.out;
  int mlse_dec[MAX_SYMBOLS];
  const int *selected = o->dec;

  gbk_ref_ffe(gbk_m.symbols, (prev && prev->alive) ? prev->z : NULL, w->z,
              (next && next->alive) ? next->z : NULL, s->tap, s->cursor, o->y);
  gbk_ref_dfe_thresholds(s->level, s->thresh, s->dfe_tap, s->thresh_prog, thresh);
  gbk_m.dfe_carry = gbk_ref_dfe(gbk_m.symbols, o->y, thresh, gbk_m.dfe_carry, o->dec);

  // MLSE decisions replace the DFE's in a word whose own set enables it
  if (gbk_m.has_mlse && s->mlse_en) {
    gbk_ref_mlse_decide(w, o->y, mlse_dec);
    selected = mlse_dec;
  }
  gbk_m.sym_carry = gbk_ref_decode(gbk_m.symbols, selected, s->precode, gbk_m.sym_carry, o->sym);
  gbk_adapt_deliver(w, (prev && prev->alive) ? prev : NULL, (next && next->alive) ? next : NULL,
                    o->y, selected);
  o->valid      = 1;
  o->set_id     = w->set_id;
  o->word_cycle = w->cycle;
}

void gbk_ref_clock(int rst_n, int adc_valid) {
  regs_t *r = &gbk_m.r;
  int hard = !rst_n;
  int in_reset = hard || r->soft_reset;
  int access = gbk_m.apb_valid && !hard;
  uint32_t clip_clear[2] = {0, 0};
  uint32_t irq_clear = 0;
  uint64_t clip_set;
  int commit = 0;
  int adapted;
  int irq_next = (r->irq_status & r->irq_enable) != 0;
  uint32_t trim_owner = r->cal_ctrl;
  int loop_code[3][MAX_INTERLEAVES];

  memcpy(loop_code, r->trim, sizeof(loop_code));

  // Word offered this cycle
  capture_word(adc_valid && !in_reset);

  // Reset discards every word in flight
  if (in_reset) kill_words();

  // Word on the output in the next cycle
  memset(&gbk_m.out, 0, sizeof(gbk_m.out));
  if (gbk_m.cycle + 1 >= (uint64_t)gbk_m.latency) {
    word_t *w = word_at(gbk_m.cycle + 1 - (uint64_t)gbk_m.latency);
    if (w && w->alive) deliver(w);
  }

  // Clip detection pipeline
  clip_set       = gbk_m.clip_pipe[CLIP_STAGES - 1];
  for (int i = CLIP_STAGES - 1; i > 0; i--) gbk_m.clip_pipe[i] = gbk_m.clip_pipe[i - 1];
  gbk_m.clip_pipe[0] = (adc_valid && !in_reset) ? clip_mask() : 0;
  if (hard) {
    for (int i = 0; i < CLIP_STAGES; i++) gbk_m.clip_pipe[i] = 0;
    clip_set = 0;
  }

  // Calibration, with this cycle's enables and soft reset
  gbk_mon_clock(hard, r->soft_reset);
  gbk_cal_clock(r->soft_reset);
  gbk_cdr_clock(hard, r->soft_reset);
  gbk_adapt_clock(hard, r->soft_reset);

  // Soft reset copies, in force two cycles after the CTRL bit
  r->soft_reset      = r->soft_reset_copy;
  r->soft_reset_copy = r->soft_reset_ctrl;

  // APB write
  if (access && gbk_m.apb_write && !gbk_m.pslverr)
    commit = reg_write(gbk_m.apb_addr, gbk_m.apb_wdata, gbk_m.apb_strb, clip_clear, &irq_clear);
  gbk_m.apb_valid = 0;
  commit |= gbk_seq_drive();
  update_trim_outputs(trim_owner, loop_code);

  // Sticky bits, a new event wins over a clear
  r->clip = (r->clip & ~((uint64_t)clip_clear[0] | (uint64_t)clip_clear[1] << 32)) | clip_set;
  r->irq_status = (r->irq_status & ~irq_clear) | (clip_set ? IRQ_CLIP : 0) | gbk_cal_irq_events() |
                  gbk_cdr_irq_events() | gbk_adapt_irq_events() | gbk_mon_irq_events();
  r->irq = irq_next;

  // Commit pipeline, a set reaches the active set one cycle after its write,
  // and an adaptation update in the same cycle advances SET_ID with it
  adapted = gbk_adapt_commit(commit, r->commit_mask);
  if (r->commit_mask) merge_set(&r->active, &r->commit_set, r->commit_mask);
  if (r->commit_mask || adapted) r->set_id = (r->set_id + 1) & 31;
  r->commit_mask = commit;
  if (commit) r->commit_set = r->shadow;

  if (hard) {
    reset_regs();
    kill_words();
    gbk_cal_reset();
    gbk_cdr_reset();
  }

  // Read response registered at the end of a setup cycle. A reset cycle
  // registers the reset contents, which every register now holds.
  gbk_m.resp_rdata  = 0;
  gbk_m.resp_slverr = 0;
  if (gbk_m.setup_valid) {
    if (hard) respond(gbk_m.setup_write, gbk_m.setup_addr, &gbk_m.setup_rdata,
                      &gbk_m.setup_slverr);
    gbk_m.resp_rdata  = gbk_m.setup_rdata;
    gbk_m.resp_slverr = gbk_m.setup_slverr;
  }
  gbk_m.setup_valid = 0;
  gbk_m.cycle++;
}

// -----------------------------------------------------------------------------
// Outputs
// -----------------------------------------------------------------------------
int gbk_ref_sym_valid(void) { return gbk_m.out.valid; }

int gbk_ref_sym(int symbol) {
  return (symbol >= 0 && symbol < gbk_m.symbols) ? gbk_m.out.sym[symbol] : 0;
}

int gbk_ref_pi_code(void) { return gbk_cdr_pi_code(); }

int gbk_ref_trim(int kind, int interleave) {
  if (kind < 0 || kind > 2 || interleave < 0 || interleave >= gbk_m.interleaves) return 0;
  return gbk_m.r.trim_out[kind][interleave] & 63;
}

int gbk_ref_irq(void) { return gbk_m.r.irq; }

int gbk_ref_y(int symbol) {
  return (symbol >= 0 && symbol < gbk_m.symbols) ? gbk_m.out.y[symbol] : 0;
}

int gbk_ref_dec(int symbol) {
  return (symbol >= 0 && symbol < gbk_m.symbols) ? gbk_m.out.dec[symbol] : 0;
}

int gbk_ref_out_set_id(void) { return gbk_m.out.set_id; }

unsigned long long gbk_ref_out_word_cycle(void) { return gbk_m.out.word_cycle; }

unsigned long long gbk_ref_cycle(void) { return gbk_m.cycle; }

uint32_t gbk_ref_reg_value(unsigned addr) {
  uint32_t v;
  reg_read(addr & 0xFFFCu, &v);
  return v;
}
