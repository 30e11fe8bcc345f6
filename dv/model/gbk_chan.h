// =============================================================================
// gbk_chan.h : channel and time-interleaved ADC model
// =============================================================================

#ifndef GBK_CHAN_H
#define GBK_CHAN_H

// -----------------------------------------------------------------------------
// Conventions
// -----------------------------------------------------------------------------
//
// One model instance serves the whole program, so the calls take no handle.
// Every argument is an int, a double or a string, so the same calls work
// through DPI-C. A testbench calls the model once per clock cycle, bubble
// and reset cycles included, because the model's time advances one word per
// gbk_chan_cycle():
//
//   gbk_chan_set_trim(k, ...)   for every interleave, with this cycle's trims
//   gbk_chan_cycle(pi_code)     with this cycle's o_pi_code
//   gbk_chan_code(i)            to build the word offered this cycle
//
// Sample n of the stream (n = cycle * SYMBOLS + i) is taken at time
// n + phase UI. The phase is the unwrapped PI code / 128, plus the
// frequency ramp ppm * 1e-6 * n, plus the interleave's skew and delay trim,
// plus random jitter. Symbol m's pulse peaks at time m, so PI code 0 with no
// skew samples every symbol at its pulse peak. The PI code and the trims
// given in cycle u reach the word of cycle u + 4. The first PI code given is
// taken as the code of every earlier cycle.
//
// gbk_chan_tx_level() and gbk_chan_tx_bits() return the symbol whose main
// cursor lands on sample i, which is symbol n + floor(phase + 0.5) with the
// skew and jitter left out. An ideal receiver's decisions line up with them
// sample for sample. A phase that moves across half a UI slips the
// alignment by one symbol, as a real CDR slip would.
//
// PRBS31 (x^31 + x^28 + 1, not inverted) gives two bits per symbol, the
// first as bit 1. Bits 00, 01, 11, 10 map to Gray index 0, 1, 2, 3. With
// the precoder on, the level index is p[n] = (g[n] - p[n-1]) mod 4, and
// level index l is sent with amplitude (2l - 3) / 3.
//
// Interleave k = i mod (SYMBOLS / 2) converts
//
//   v = (1 + gain_frac) * (1 + 0.005 g) * amplitude_lsb * r
//       + offset_lsb + 0.25 o + noise
//
// to code clamp(floor(v + 32), 0, 63), where r is the received signal in
// units of the pulse peak and o, g are the applied trim codes. An
// offset_lsb of +100 or -100 holds that interleave at code 63 or 0, which is
// how a clip test forces clipping.

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define GBK_CHAN_MAX_SYMBOLS   128
#define GBK_CHAN_TRIM_LATENCY  4
#define GBK_CHAN_PI_LATENCY    4
#define GBK_CHAN_PI_STEPS      128
#define GBK_CHAN_UI_PS         (1e12 / 53.125e9)

#define GBK_CHAN_DEFAULT_AMPLITUDE  20.0
#define GBK_CHAN_DEFAULT_NOISE      0.5
#define GBK_CHAN_DEFAULT_JITTER     0.01

#define GBK_CHAN_DATA_PRBS31Q  0
#define GBK_CHAN_DATA_RANDOM   1

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------

// Loads the pulse file and resets all state. The defaults are the values
// above, PRBS31Q without precoding, no frequency offset and no ADC errors.
// A file that cannot be read ends the program with exit status 1.
void gbk_chan_init(int symbols, const char *pulse_file, unsigned seed);

// amplitude_lsb is the main cursor of the outer level (pulse peak) in LSB,
// noise_lsb the rms of the additive noise, jitter_ui the rms random jitter.
// A positive ppm makes the sampling instants drift later.
void gbk_chan_config(double amplitude_lsb, double noise_lsb, double jitter_ui,
                     double ppm, int data_mode, int precode);

// Static error of one sub-ADC. A positive skew samples later.
void gbk_chan_set_error(int interleave, double offset_lsb, double gain_frac,
                        double skew_ps);

// Trim codes on the block outputs this cycle. Only the low six bits are
// used, as two's complement, so raw field values and signed values both
// work. Codes hold until changed.
void gbk_chan_set_trim(int interleave, int offset_code, int gain_code,
                       int delay_code);

// -----------------------------------------------------------------------------
// Per cycle
// -----------------------------------------------------------------------------

// Advances one cycle and forms the word offered in it. pi_code is the code
// on o_pi_code this cycle (low seven bits used).
void gbk_chan_cycle(int pi_code);

// ADC code of symbol i of the current word, 0..63.
int gbk_chan_code(int symbol);

// Bits [12k+11:12k] of i_adc_data for interleave k.
int gbk_chan_adc_field(int interleave);

// Level index on the line, 0..3, after the precoder.
int gbk_chan_tx_level(int symbol);

// The two data bits, first bit in bit 1, as the block's output carries them.
int gbk_chan_tx_bits(int symbol);

// Sample before quantization and clipping, in LSB, 0 at mid-scale.
double gbk_chan_sample(int symbol);

// Common sampling phase of symbol 0 of the current word against the main
// cursor of its aligned symbol, in UI, within -0.5..0.5.
double gbk_chan_phase(void);

// -----------------------------------------------------------------------------
// Pulse access
// -----------------------------------------------------------------------------

// Pulse value at tau UI from its peak, interpolated, 0 outside the file.
double gbk_chan_pulse(double tau_ui);

// Extent of the pulse file before and after the peak, in UI.
double gbk_chan_pulse_pre(void);
double gbk_chan_pulse_post(void);

#ifdef __cplusplus
}
#endif

#endif
