// =============================================================================
// gbk_chan_dpi.svh : DPI-C imports of the channel model
// =============================================================================

`ifndef GBK_CHAN_DPI_SVH
`define GBK_CHAN_DPI_SVH

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
import "DPI-C" function void gbk_chan_init(
  input int          symbols,
  input string       pulse_file,
  input int unsigned seed
);

import "DPI-C" function void gbk_chan_config(
  input real amplitude_lsb,
  input real noise_lsb,
  input real jitter_ui,
  input real ppm,
  input int  data_mode,
  input int  precode
);

import "DPI-C" function void gbk_chan_set_error(
  input int  interleave,
  input real offset_lsb,
  input real gain_frac,
  input real skew_ps
);

import "DPI-C" function void gbk_chan_set_trim(
  input int interleave,
  input int offset_code,
  input int gain_code,
  input int delay_code
);

// -----------------------------------------------------------------------------
// Per cycle
// -----------------------------------------------------------------------------
import "DPI-C" function void gbk_chan_cycle(input int pi_code);

import "DPI-C" function int gbk_chan_code(input int symbol);

import "DPI-C" function int gbk_chan_adc_field(input int interleave);

import "DPI-C" function int gbk_chan_tx_level(input int symbol);

import "DPI-C" function int gbk_chan_tx_bits(input int symbol);

import "DPI-C" function real gbk_chan_sample(input int symbol);

import "DPI-C" function real gbk_chan_phase();

// -----------------------------------------------------------------------------
// Pulse access
// -----------------------------------------------------------------------------
import "DPI-C" function real gbk_chan_pulse(input real tau_ui);

import "DPI-C" function real gbk_chan_pulse_pre();

import "DPI-C" function real gbk_chan_pulse_post();

`endif
