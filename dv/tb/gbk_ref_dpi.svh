// =============================================================================
// gbk_ref_dpi.svh : DPI-C imports of the reference model
// =============================================================================

`ifndef GBK_REF_DPI_SVH
`define GBK_REF_DPI_SVH

// -----------------------------------------------------------------------------
// Cycle model
// -----------------------------------------------------------------------------
import "DPI-C" function void gbk_ref_init(
  input int symbols,
  input int has_mlse,
  input int has_monitor
);
import "DPI-C" function void gbk_ref_set_adc_field(
  input int field,
  input int code
);
import "DPI-C" function void gbk_ref_apb_setup(
  input int write,
  input int addr
);
import "DPI-C" function void gbk_ref_apb(
  input int write,
  input int addr,
  input int unsigned wdata,
  input int strb
);
import "DPI-C" function int unsigned gbk_ref_prdata();
import "DPI-C" function int gbk_ref_pslverr();
import "DPI-C" function void gbk_ref_clock(
  input int rst_n,
  input int adc_valid
);

// -----------------------------------------------------------------------------
// Outputs of the next cycle
// -----------------------------------------------------------------------------
import "DPI-C" function int gbk_ref_sym_valid();
import "DPI-C" function int gbk_ref_sym(input int symbol);
import "DPI-C" function int gbk_ref_pi_code();
import "DPI-C" function int gbk_ref_trim(
  input int kind,
  input int interleave
);
import "DPI-C" function int gbk_ref_irq();

// -----------------------------------------------------------------------------
// Debug view of the output word
// -----------------------------------------------------------------------------
import "DPI-C" function int gbk_ref_y(input int symbol);
import "DPI-C" function int gbk_ref_dec(input int symbol);
import "DPI-C" function int gbk_ref_out_set_id();
import "DPI-C" function longint unsigned gbk_ref_out_word_cycle();
import "DPI-C" function longint unsigned gbk_ref_cycle();

// -----------------------------------------------------------------------------
// Scalar arithmetic
// -----------------------------------------------------------------------------
import "DPI-C" function int gbk_ref_align(input int code);
import "DPI-C" function int gbk_ref_correct(
  input int x,
  input int ro,
  input int rg
);

`endif
