// =============================================================================
// gbk_regs_apb.sv : APB4 slave front end and address decode
// =============================================================================

module gbk_regs_apb
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter int SYMBOLS = 128,

    localparam int INTERLEAVES = SYMBOLS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic [  APB_ADDR_BITS-1:0] i_paddr,
    input  logic [  APB_DATA_BITS-1:0] i_pwdata,
    input  logic [APB_DATA_BITS/8-1:0] i_pstrb,
    input  logic [                2:0] i_pprot,
    output logic [  APB_DATA_BITS-1:0] o_prdata,
    output logic                       o_pready,
    output logic                       o_pslverr,

    // Register file side
    output reg_sel_t o_sel,
    output logic     o_write,
    output word_t    o_wdata,
    output word_t    o_wmask,
    input  word_t    i_rdata
);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam int WORD_LSB = 2;
  localparam int CLIP_WORDS_BUILT = (INTERLEAVES + CLIP_WORD_BITS - 1) / CLIP_WORD_BITS;

  typedef logic [APB_ADDR_BITS-1:WORD_LSB] word_addr_t;

  // Entry of the array of count words at start, or -1 outside it
  function automatic int array_entry(word_addr_t addr, word_addr_t start, int count);
    int offset;
    offset = int'(addr) - int'(start);
    return (offset >= 0 && offset < count) ? offset : -1;
  endfunction

  // Returns REG_NONE for an unmapped address
  function automatic reg_sel_t decode(word_addr_t addr);
    int ffe_tap;
    int act_ffe_tap;
    int hist;
    int timeout;
    int trim;
    int res;
    int clip;
    ffe_tap     = array_entry(addr, ADDR_FFE_TAP[APB_ADDR_BITS-1:WORD_LSB], FFE_TAPS);
    act_ffe_tap = array_entry(addr, ADDR_ACT_FFE_TAP[APB_ADDR_BITS-1:WORD_LSB], FFE_TAPS);
    hist        = array_entry(addr, ADDR_MON_HIST[APB_ADDR_BITS-1:WORD_LSB], HIST_ENTRIES);
    timeout     = array_entry(addr, ADDR_SEQ_TIMEOUT[APB_ADDR_BITS-1:WORD_LSB], SEQ_PHASES);
    trim        = array_entry(addr, ADDR_TRIM[APB_ADDR_BITS-1:WORD_LSB], INTERLEAVES);
    res         = array_entry(addr, ADDR_RES[APB_ADDR_BITS-1:WORD_LSB], INTERLEAVES);
    clip        = array_entry(addr, ADDR_CLIP[APB_ADDR_BITS-1:WORD_LSB], CLIP_WORDS_BUILT);

    // Arrays
    if (ffe_tap >= 0) return '{REG_FFE_TAP, REG_INDEX_BITS'(ffe_tap)};
    if (act_ffe_tap >= 0) return '{REG_ACT_FFE_TAP, REG_INDEX_BITS'(act_ffe_tap)};
    if (hist >= 0) return '{REG_MON_HIST, REG_INDEX_BITS'(hist)};
    if (timeout >= 0) return '{REG_CFG, REG_INDEX_BITS'(CFG_SEQ_TIMEOUT + timeout)};
    if (trim >= 0) return '{REG_TRIM, REG_INDEX_BITS'(trim)};
    if (res >= 0) return '{REG_RES, REG_INDEX_BITS'(res)};
    if (clip >= 0) return '{REG_CLIP, REG_INDEX_BITS'(clip)};

    // Single registers
    case ({
      addr, WORD_LSB'(0)
    })
      ADDR_ID:             return '{REG_ID, '0};
      ADDR_CAP:            return '{REG_CAP, '0};
      ADDR_CTRL:           return '{REG_CFG, REG_INDEX_BITS'(CFG_CTRL)};
      ADDR_COMMIT:         return '{REG_COMMIT, '0};
      ADDR_SET_ID:         return '{REG_SET_ID, '0};
      ADDR_STATUS:         return '{REG_STATUS, '0};
      ADDR_IRQ_STATUS:     return '{REG_IRQ_STATUS, '0};
      ADDR_IRQ_ENABLE:     return '{REG_CFG, REG_INDEX_BITS'(CFG_IRQ_ENABLE)};
      ADDR_FFE_CURSOR:     return '{REG_FFE_CURSOR, '0};
      ADDR_DFE_TAP:        return '{REG_DFE_TAP, '0};
      ADDR_LEVELS:         return '{REG_LEVELS, '0};
      ADDR_THRESH:         return '{REG_THRESH, '0};
      ADDR_ALPHA:          return '{REG_ALPHA, '0};
      ADDR_MODE:           return '{REG_MODE, '0};
      ADDR_ACT_FFE_CURSOR: return '{REG_ACT_FFE_CURSOR, '0};
      ADDR_ACT_DFE_TAP:    return '{REG_ACT_DFE_TAP, '0};
      ADDR_ACT_LEVELS:     return '{REG_ACT_LEVELS, '0};
      ADDR_ACT_THRESH:     return '{REG_ACT_THRESH, '0};
      ADDR_ACT_ALPHA:      return '{REG_ACT_ALPHA, '0};
      ADDR_ACT_MODE:       return '{REG_ACT_MODE, '0};
      ADDR_CAL_CTRL:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CAL_CTRL)};
      ADDR_CAL_WINDOW:     return '{REG_CFG, REG_INDEX_BITS'(CFG_CAL_WINDOW)};
      ADDR_CAL_GAIN:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CAL_GAIN)};
      ADDR_CAL_FLOOR:      return '{REG_CFG, REG_INDEX_BITS'(CFG_CAL_FLOOR)};
      ADDR_CAL_STATUS:     return '{REG_CAL_STATUS, '0};
      ADDR_CDR_CTRL:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_CTRL)};
      ADDR_PI_CODE:        return '{REG_CFG, REG_INDEX_BITS'(CFG_PI_CODE)};
      ADDR_CDR_PHASE:      return '{REG_CDR_PHASE, '0};
      ADDR_CDR_FREQ:       return '{REG_CDR_FREQ, '0};
      ADDR_CDR_STATUS:     return '{REG_CDR_STATUS, '0};
      ADDR_CDR_LOCK:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_LOCK)};
      ADDR_ADAPT_CTRL:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_CTRL)};
      ADDR_ADAPT_STEP:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_STEP)};
      ADDR_ADAPT_FLOOR:    return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_FLOOR)};
      ADDR_ADAPT_STATUS:   return '{REG_ADAPT_STATUS, '0};
      ADDR_MON_CTRL:       return '{REG_CFG, REG_INDEX_BITS'(CFG_MON_CTRL)};
      ADDR_MON_MSE:        return '{REG_MON_MSE, '0};
      ADDR_MON_STATUS:     return '{REG_MON_STATUS, '0};
      ADDR_MON_LOL:        return '{REG_CFG, REG_INDEX_BITS'(CFG_MON_LOL)};
      ADDR_MON_BITS_LO:    return '{REG_MON_BITS_LO, '0};
      ADDR_MON_BITS_HI:    return '{REG_MON_BITS_HI, '0};
      ADDR_MON_BERR_LO:    return '{REG_MON_BERR_LO, '0};
      ADDR_MON_BERR_HI:    return '{REG_MON_BERR_HI, '0};
      ADDR_MON_SERR_LO:    return '{REG_MON_SERR_LO, '0};
      ADDR_MON_SERR_HI:    return '{REG_MON_SERR_HI, '0};
      ADDR_SEQ_CTRL:       return '{REG_CFG, REG_INDEX_BITS'(CFG_SEQ_CTRL)};
      ADDR_SEQ_STATUS:     return '{REG_SEQ_STATUS, '0};
      default:             return '{REG_NONE, '0};
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Decode register
  // ---------------------------------------------------------------------------
  // The address is decoded in the setup phase and held for the access phase,
  // so the read mux, the response and the write enables start from registers
  // and no APB input reaches an APB output within the cycle. The decode is
  // also loaded in every selected cycle of hard reset, because a transfer held
  // by PREADY through the reset completes in the first cycle after it and must
  // see its own address.
  logic     setup;
  reg_sel_t decoded;
  reg_sel_t sel_r;
  logic     read_r;
  logic     error_r;

  assign setup   = i_psel && !i_penable;
  assign decoded = decode(i_paddr[APB_ADDR_BITS-1:WORD_LSB]);

  always_ff @(posedge i_clk) begin
    if (setup || (i_psel && !i_rst_n)) begin
      sel_r   <= decoded;
      read_r  <= !i_pwrite;
      error_r <= decoded.id == REG_NONE;
    end else begin
      read_r  <= 1'b0;
      error_r <= 1'b0;
      if (!i_rst_n) begin
        sel_r <= '{REG_NONE, '0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  logic access;

  assign access = i_rst_n && i_psel && i_penable;

  always_comb begin
    for (int lane = 0; lane < APB_DATA_BITS / 8; lane++) begin
      o_wmask[8*lane+:8] = {8{i_pstrb[lane]}};
    end
  end

  assign o_sel     = sel_r;
  assign o_write   = access && i_pwrite;
  assign o_wdata   = i_pwdata;

  assign o_pready  = i_rst_n;
  assign o_pslverr = i_rst_n && error_r;
  assign o_prdata  = (i_rst_n && read_r) ? i_rdata : '0;

  // i_pprot and the byte offset in i_paddr play no part in the decode
  logic unused;
  assign unused = ^{i_pprot, i_paddr[WORD_LSB-1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic access_phase;
  logic write_phase;

  assign access_phase = i_psel && i_penable;
  assign write_phase  = access_phase && i_pwrite;

  // Every access phase follows a setup phase and lasts one cycle
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access_phase |-> $past(setup || (access_phase && !o_pready)));

  a_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access_phase);

  a_one_access_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |=> !i_penable);

  // Request held from setup through access
  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $stable(i_paddr));

  a_direction_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $stable(i_pwrite));

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_phase |-> $stable(i_pwdata));

  a_strobe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_phase |-> $stable(i_pstrb));

  // Response
  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_error_in_access_only :
  assert property (@(posedge i_clk) o_pslverr |-> i_rst_n && access_phase);

  a_read_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> access_phase && !i_pwrite);

  a_decode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> sel_r == decoded);
`endif

endmodule
