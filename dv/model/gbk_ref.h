// =============================================================================
// gbk_ref.h : transaction-level reference model of Grosbeak-RXDSP
// =============================================================================
//
// One model instance serves the whole program. Every argument and result is
// an int, an unsigned int or an unsigned 64-bit count, so the same calls work
// through DPI-C in the simulator and from plain C.
//
// Call order in a testbench, once per clock cycle, reset cycles included:
//
//   gbk_ref_set_adc_field(f, code)   for every field of this cycle's i_adc_data
//   gbk_ref_prdata(), gbk_ref_pslverr()   expected o_prdata and o_pslverr of
//                                    this cycle, registered at the last edge
//   gbk_ref_apb_setup(...)           only if i_psel is high and no access
//                                    phase completes this cycle
//   gbk_ref_apb(...)                 only if an access phase completes this
//                                    cycle (i_psel, i_penable and o_pready high)
//   gbk_ref_clock(rst_n, adc_valid)  the rising edge that ends the cycle
//   gbk_ref_sym_valid(), ...         expected outputs of the next cycle
//
// Cycles are counted from 0, the first cycle after gbk_ref_init(). After
// gbk_ref_init() the output getters return reset values. The hardware powers
// up unknown, so a testbench holds i_rst_n low for at least one cycle first.
//
// o_pready is not modelled: it equals i_rst_n in every cycle. An access given
// to gbk_ref_apb() in a cycle that gbk_ref_clock() then closes with rst_n low
// did not complete and has no effect. The read response is registered in the
// setup phase: it holds the register as it stood in the cycle given to
// gbk_ref_apb_setup(), or its reset value when that cycle was a hard reset
// cycle. o_prdata is 0 for a write, and both outputs are 0 in a cycle that
// follows no gbk_ref_apb_setup() cycle.

#ifndef GBK_REF_H
#define GBK_REF_H

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Cycle model
// -----------------------------------------------------------------------------

// Power-up: every register, set, word in flight and carry at its reset
// value. symbols is a multiple of 8 from 8 to 128; has_mlse and has_monitor
// are the build options (0 or 1).
void gbk_ref_init(int symbols, int has_mlse, int has_monitor);

// Bits [6*field+5:6*field] of i_adc_data in this cycle (field 0..symbols-1).
void gbk_ref_set_adc_field(int field, int code);

// A cycle with i_psel high in which no access phase completes: a setup phase,
// or an access phase held by o_pready low. addr is the byte address (bits 1:0
// ignored).
void gbk_ref_apb_setup(int write, int addr);

// An APB access phase that completes in this cycle. addr is the byte address
// (bits 1:0 ignored), strb the four write strobes.
void gbk_ref_apb(int write, int addr, unsigned wdata, int strb);

// Expected o_prdata and o_pslverr in this cycle.
unsigned gbk_ref_prdata(void);
int gbk_ref_pslverr(void);

// The rising edge at the end of this cycle, with this cycle's i_rst_n and
// i_adc_valid.
void gbk_ref_clock(int rst_n, int adc_valid);

// Expected outputs in the cycle after the last gbk_ref_clock(). Symbols are
// the 2-bit fields of o_sym_data (0 while o_sym_valid is low), trims the
// 6-bit fields of o_trim_* (kind 0 offset, 1 gain, 2 delay), as unsigned
// bit patterns.
int gbk_ref_sym_valid(void);
int gbk_ref_sym(int symbol);
int gbk_ref_pi_code(void);
int gbk_ref_trim(int kind, int interleave);
int gbk_ref_irq(void);

// Debug view of the word now on the output, valid only while
// gbk_ref_sym_valid() is 1: FFE output y (-128..127), DFE decision (0..3),
// SET_ID of the set the word used and the cycle in which it was offered.
int gbk_ref_y(int symbol);
int gbk_ref_dec(int symbol);
int gbk_ref_out_set_id(void);
unsigned long long gbk_ref_out_word_cycle(void);

// Number of cycles closed so far, which is the number of the current cycle.
unsigned long long gbk_ref_cycle(void);

// -----------------------------------------------------------------------------
// Main path arithmetic on arrays
// -----------------------------------------------------------------------------
// These functions hold no state and can be called on their own, before or
// without gbk_ref_init(). Samples, taps, levels and thresholds are signed
// ints in the formats of the datasheet (x, z and y in quarter LSB, taps with
// six fraction bits).

// Sample of ADC code c (0..63): x = 4c - 126.
int gbk_ref_align(int code);

// Corrected sample of x with fine offset ro and fine gain rg (-128..127).
int gbk_ref_correct(int x, int ro, int rg);

// FFE of one word of count samples. prev and next are the neighbouring words
// (count samples each), or NULL for a neighbour that is not valid. taps holds
// 12 taps, cursor is P (0..11). Samples that fall outside the three words
// (only possible for count < 11) count as zero.
void gbk_ref_ffe(int count, const int *prev, const int *cur, const int *next,
                 const int *taps, int cursor, int *y);

// The twelve speculative thresholds t[j][i], stored at thresh_out[3*j + i],
// from levels[4], programmed thresholds prog[3], DFE tap b and THRESH_PROG.
void gbk_ref_dfe_thresholds(const int *levels, const int *prog, int tap,
                            int thresh_prog, int *thresh_out);

// Serial DFE recursion over count samples y with thresholds t[3*j + i] and
// previous decision carry (0..3). Writes count decisions, returns the last.
int gbk_ref_dfe(int count, const int *y, const int *thresh, int carry, int *dec);

// Precoder inverse (if precode) and Gray decode of count decisions r with
// previous decision carry. Writes the 2-bit output symbols, returns the last
// decision r[count-1], which is the next word's carry.
int gbk_ref_decode(int count, const int *r, int precode, int carry, int *sym);

#ifdef __cplusplus
}
#endif

#endif
