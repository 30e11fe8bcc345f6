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
    output reg_sel_t                        o_sel,
    output read_hits_t                      o_strobe,
    output logic                            o_write,
    output word_t                           o_wdata,
    output word_t                           o_wmask,
    output read_hits_t                      o_read_hits,
    output logic       [REG_INDEX_BITS-1:0] o_read_index,
    input  word_t                           i_rdata,
    input  word_t                           i_reset_rdata
);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam int WORD_LSB = 2;
  localparam int TAP_BITS = $clog2(FFE_TAPS);
  localparam int CLIP_WORDS_BUILT = (INTERLEAVES + CLIP_WORD_BITS - 1) / CLIP_WORD_BITS;
  localparam int STRB_BITS = APB_DATA_BITS / 8;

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
      ADDR_CAL_SKEW_GEAR:  return '{REG_CFG, REG_INDEX_BITS'(CFG_SKEW_GEAR)};
      ADDR_CAL_BOUND:      return '{REG_CFG, REG_INDEX_BITS'(CFG_CAL_BOUND)};
      ADDR_CDR_CTRL:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_CTRL)};
      ADDR_PI_CODE:        return '{REG_CFG, REG_INDEX_BITS'(CFG_PI_CODE)};
      ADDR_CDR_PHASE:      return '{REG_CDR_PHASE, '0};
      ADDR_CDR_FREQ:       return '{REG_CDR_FREQ, '0};
      ADDR_CDR_STATUS:     return '{REG_CDR_STATUS, '0};
      ADDR_CDR_LOCK:       return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_LOCK)};
      ADDR_CDR_FD:         return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_FD)};
      ADDR_CDR_SETTLE:     return '{REG_CFG, REG_INDEX_BITS'(CFG_CDR_SETTLE)};
      ADDR_ADAPT_CTRL:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_CTRL)};
      ADDR_ADAPT_STEP:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_STEP)};
      ADDR_ADAPT_FLOOR:    return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_FLOOR)};
      ADDR_ADAPT_STATUS:   return '{REG_ADAPT_STATUS, '0};
      ADDR_ADAPT_TRACK:    return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_TRACK)};
      ADDR_ADAPT_GEAR:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_GEAR)};
      ADDR_ADAPT_SETTLE:   return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_SETTLE)};
      ADDR_ADAPT_HOLDS:    return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_HOLDS)};
      ADDR_ADAPT_BURST:    return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_BURST)};
      ADDR_ADAPT_HOLD:     return '{REG_CFG, REG_INDEX_BITS'(CFG_ADAPT_HOLD)};
      ADDR_ADAPT_PHASE:    return '{REG_ADAPT_PHASE, '0};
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
  // Read decode
  // ---------------------------------------------------------------------------
  // Reads compare the address with every register and array in parallel,
  // because the priority chain of the decode above is too deep to follow the
  // input delay of the APB port. Every array starts on a boundary of its own
  // size, so its hit comes from the high address bits and the read mux takes
  // the entry from the low bits.
  function automatic logic at(word_addr_t addr, logic [APB_ADDR_BITS-1:0] location);
    return addr == word_addr_t'(location >> WORD_LSB);
  endfunction

  // Inside the array of count words at start
  function automatic logic in_array(word_addr_t addr, logic [APB_ADDR_BITS-1:0] start, int count);
    word_addr_t entry_bits;
    entry_bits = word_addr_t'((1 << $clog2(count)) - 1);
    return (addr & ~entry_bits) == (word_addr_t'(start >> WORD_LSB) & ~entry_bits)
        && (addr & entry_bits) < word_addr_t'(count);
  endfunction

  function automatic read_hits_t read_decode(word_addr_t addr);
    read_hits_t hits;
    hits                       = '0;

    // Plain registers
    hits.cfg[CFG_CTRL]         = at(addr, ADDR_CTRL);
    hits.cfg[CFG_IRQ_ENABLE]   = at(addr, ADDR_IRQ_ENABLE);
    hits.cfg[CFG_PI_CODE]      = at(addr, ADDR_PI_CODE);
    hits.cfg[CFG_CAL_CTRL]     = at(addr, ADDR_CAL_CTRL);
    hits.cfg[CFG_CAL_WINDOW]   = at(addr, ADDR_CAL_WINDOW);
    hits.cfg[CFG_CAL_GAIN]     = at(addr, ADDR_CAL_GAIN);
    hits.cfg[CFG_CAL_FLOOR]    = at(addr, ADDR_CAL_FLOOR);
    hits.cfg[CFG_SKEW_GEAR]    = at(addr, ADDR_CAL_SKEW_GEAR);
    hits.cfg[CFG_CAL_BOUND]    = at(addr, ADDR_CAL_BOUND);
    hits.cfg[CFG_CDR_CTRL]     = at(addr, ADDR_CDR_CTRL);
    hits.cfg[CFG_CDR_LOCK]     = at(addr, ADDR_CDR_LOCK);
    hits.cfg[CFG_CDR_FD]       = at(addr, ADDR_CDR_FD);
    hits.cfg[CFG_CDR_SETTLE]   = at(addr, ADDR_CDR_SETTLE);
    hits.cfg[CFG_ADAPT_CTRL]   = at(addr, ADDR_ADAPT_CTRL);
    hits.cfg[CFG_ADAPT_STEP]   = at(addr, ADDR_ADAPT_STEP);
    hits.cfg[CFG_ADAPT_FLOOR]  = at(addr, ADDR_ADAPT_FLOOR);
    hits.cfg[CFG_ADAPT_TRACK]  = at(addr, ADDR_ADAPT_TRACK);
    hits.cfg[CFG_ADAPT_GEAR]   = at(addr, ADDR_ADAPT_GEAR);
    hits.cfg[CFG_ADAPT_SETTLE] = at(addr, ADDR_ADAPT_SETTLE);
    hits.cfg[CFG_ADAPT_HOLDS]  = at(addr, ADDR_ADAPT_HOLDS);
    hits.cfg[CFG_ADAPT_BURST]  = at(addr, ADDR_ADAPT_BURST);
    hits.cfg[CFG_ADAPT_HOLD]   = at(addr, ADDR_ADAPT_HOLD);
    hits.cfg[CFG_MON_CTRL]     = at(addr, ADDR_MON_CTRL);
    hits.cfg[CFG_MON_LOL]      = at(addr, ADDR_MON_LOL);
    hits.cfg[CFG_SEQ_CTRL]     = at(addr, ADDR_SEQ_CTRL);
    for (int phase = 0; phase < SEQ_PHASES; phase++) begin
      hits.cfg[CFG_SEQ_TIMEOUT+phase] =
          at(addr, ADDR_SEQ_TIMEOUT + APB_ADDR_BITS'(phase << WORD_LSB));
    end
    hits.id[REG_CFG]            = |hits.cfg;

    // Other single registers
    hits.id[REG_ID]             = at(addr, ADDR_ID);
    hits.id[REG_CAP]            = at(addr, ADDR_CAP);
    hits.id[REG_COMMIT]         = at(addr, ADDR_COMMIT);
    hits.id[REG_SET_ID]         = at(addr, ADDR_SET_ID);
    hits.id[REG_STATUS]         = at(addr, ADDR_STATUS);
    hits.id[REG_IRQ_STATUS]     = at(addr, ADDR_IRQ_STATUS);
    hits.id[REG_FFE_CURSOR]     = at(addr, ADDR_FFE_CURSOR);
    hits.id[REG_DFE_TAP]        = at(addr, ADDR_DFE_TAP);
    hits.id[REG_LEVELS]         = at(addr, ADDR_LEVELS);
    hits.id[REG_THRESH]         = at(addr, ADDR_THRESH);
    hits.id[REG_ALPHA]          = at(addr, ADDR_ALPHA);
    hits.id[REG_MODE]           = at(addr, ADDR_MODE);
    hits.id[REG_ACT_FFE_CURSOR] = at(addr, ADDR_ACT_FFE_CURSOR);
    hits.id[REG_ACT_DFE_TAP]    = at(addr, ADDR_ACT_DFE_TAP);
    hits.id[REG_ACT_LEVELS]     = at(addr, ADDR_ACT_LEVELS);
    hits.id[REG_ACT_THRESH]     = at(addr, ADDR_ACT_THRESH);
    hits.id[REG_ACT_ALPHA]      = at(addr, ADDR_ACT_ALPHA);
    hits.id[REG_ACT_MODE]       = at(addr, ADDR_ACT_MODE);
    hits.id[REG_CAL_STATUS]     = at(addr, ADDR_CAL_STATUS);
    hits.id[REG_CDR_PHASE]      = at(addr, ADDR_CDR_PHASE);
    hits.id[REG_CDR_FREQ]       = at(addr, ADDR_CDR_FREQ);
    hits.id[REG_CDR_STATUS]     = at(addr, ADDR_CDR_STATUS);
    hits.id[REG_ADAPT_STATUS]   = at(addr, ADDR_ADAPT_STATUS);
    hits.id[REG_ADAPT_PHASE]    = at(addr, ADDR_ADAPT_PHASE);
    hits.id[REG_MON_MSE]        = at(addr, ADDR_MON_MSE);
    hits.id[REG_MON_STATUS]     = at(addr, ADDR_MON_STATUS);
    hits.id[REG_MON_BITS_LO]    = at(addr, ADDR_MON_BITS_LO);
    hits.id[REG_MON_BITS_HI]    = at(addr, ADDR_MON_BITS_HI);
    hits.id[REG_MON_BERR_LO]    = at(addr, ADDR_MON_BERR_LO);
    hits.id[REG_MON_BERR_HI]    = at(addr, ADDR_MON_BERR_HI);
    hits.id[REG_MON_SERR_LO]    = at(addr, ADDR_MON_SERR_LO);
    hits.id[REG_MON_SERR_HI]    = at(addr, ADDR_MON_SERR_HI);
    hits.id[REG_SEQ_STATUS]     = at(addr, ADDR_SEQ_STATUS);

    // Arrays
    hits.id[REG_FFE_TAP]        = in_array(addr, ADDR_FFE_TAP, FFE_TAPS);
    hits.id[REG_ACT_FFE_TAP]    = in_array(addr, ADDR_ACT_FFE_TAP, FFE_TAPS);
    hits.id[REG_MON_HIST]       = in_array(addr, ADDR_MON_HIST, HIST_ENTRIES);
    hits.id[REG_TRIM]           = in_array(addr, ADDR_TRIM, INTERLEAVES);
    hits.id[REG_RES]            = in_array(addr, ADDR_RES, INTERLEAVES);
    hits.id[REG_CLIP]           = in_array(addr, ADDR_CLIP, CLIP_WORDS_BUILT);
    return hits;
  endfunction

  read_hits_t read_hits;
  logic       mapped;

  assign read_hits    = read_decode(i_paddr[APB_ADDR_BITS-1:WORD_LSB]);
  assign mapped       = |read_hits.id;
  assign o_read_hits  = read_hits;
  assign o_read_index = i_paddr[WORD_LSB+:REG_INDEX_BITS];

  // ---------------------------------------------------------------------------
  // Write request registers
  // ---------------------------------------------------------------------------
  // The select is encoded from the parallel hits, because the priority chain
  // of decode() is too deep to follow the APB input delay. decode() stays as
  // the reference of the assertions.
  typedef logic [REG_INDEX_BITS-1:0] index_t;

  function automatic index_t entry_of(index_t low, int count);
    return low & index_t'((1 << $clog2(count)) - 1);
  endfunction

  function automatic reg_sel_t encode(read_hits_t hits, index_t low);
    logic [  $bits(reg_e)-1:0] id;
    logic [REG_INDEX_BITS-1:0] index;
    id    = '0;
    index = '0;
    for (int reg_id = 1; reg_id < REG_IDS; reg_id++) begin
      id |= {$bits(reg_e) {hits.id[reg_id]}} & $bits(reg_e)'(reg_id);
    end
    for (int cfg = 0; cfg < CFG_REGS; cfg++) begin
      index |= {REG_INDEX_BITS{hits.cfg[cfg]}} & REG_INDEX_BITS'(cfg);
    end
    index |= {REG_INDEX_BITS{hits.id[REG_FFE_TAP]}} & entry_of(low, FFE_TAPS);
    index |= {REG_INDEX_BITS{hits.id[REG_ACT_FFE_TAP]}} & entry_of(low, FFE_TAPS);
    index |= {REG_INDEX_BITS{hits.id[REG_MON_HIST]}} & entry_of(low, HIST_ENTRIES);
    index |= {REG_INDEX_BITS{hits.id[REG_TRIM]}} & entry_of(low, INTERLEAVES);
    index |= {REG_INDEX_BITS{hits.id[REG_RES]}} & entry_of(low, INTERLEAVES);
    index |= {REG_INDEX_BITS{hits.id[REG_CLIP]}} & entry_of(low, CLIP_WORDS_BUILT);
    return '{reg_e'(id), index};
  endfunction

  // The select, the write strobe of each register and the write data are
  // loaded in every cycle in which PSEL is high and no access phase
  // completes, so a write never takes an APB input through the decode in its
  // access cycle. The request is stable from the setup phase on. The load goes
  // on in the cycles of a hard reset, so that a transfer held by PREADY
  // through the reset completes after it with its own request.
  logic                       setup;
  logic                       pending;
  reg_sel_t                   decoded;
  reg_sel_t                   sel_r;
  read_hits_t                 strobe_r;
  logic                       write_r;
  word_t                      wdata_r;
  logic       [STRB_BITS-1:0] pstrb_r;

  assign setup   = i_psel && !i_penable;
  assign decoded = encode(read_hits, i_paddr[WORD_LSB+:REG_INDEX_BITS]);

  always_ff @(posedge i_clk) begin
    if (pending) begin
      sel_r    <= decoded;
      strobe_r <= i_pwrite ? read_hits : '0;
      write_r  <= i_pwrite;
      wdata_r  <= i_pwdata;
      pstrb_r  <= i_pstrb;
    end else if (!i_rst_n) begin
      sel_r    <= '{REG_NONE, '0};
      strobe_r <= '0;
      write_r  <= 1'b0;
      wdata_r  <= '0;
      pstrb_r  <= '0;
    end
  end

  // Array fits the index and starts on a boundary of its size
  function automatic bit aligned(logic [APB_ADDR_BITS-1:0] start, int count);
    int span;
    span = 1 << $clog2(count);
    return span <= (1 << REG_INDEX_BITS) && ((int'(start) >> WORD_LSB) % span) == 0;
  endfunction

  function automatic bit map_aligned();
    bit result;
    result = aligned(ADDR_FFE_TAP, FFE_TAPS);
    result &= aligned(ADDR_ACT_FFE_TAP, FFE_TAPS);
    result &= aligned(ADDR_MON_HIST, HIST_ENTRIES);
    result &= aligned(ADDR_TRIM, INTERLEAVES);
    result &= aligned(ADDR_RES, INTERLEAVES);
    result &= aligned(ADDR_CLIP, CLIP_WORDS_BUILT);
    return result;
  endfunction

  if (!map_aligned()) begin : g_misaligned
    $error("an array of the register map is not aligned to its size");
  end

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  // PREADY is the one flop of the block that the reset clears at once, not at
  // the clock edge. A port must come from a flip-flop and must not complete a
  // transfer in any cycle of a reset, and a synchronous clear would leave it
  // high in the first reset cycle. It is set again at the first edge with the
  // reset released, so it is low from the first reset cycle to the first
  // cycle after the reset.
  logic ready_r;
  logic waiting;

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign waiting = i_psel && i_penable && !ready_r;
  assign pending = i_psel && !(i_penable && ready_r);

  // ---------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------
  // The read mux runs on the setup-phase decode and its result is registered
  // at the end of the setup cycle, so PRDATA and PSLVERR leave flip-flops in
  // the access phase. In a selected reset cycle the response is the reset
  // contents of the register, and it is held while the access phase waits,
  // so a transfer held through the reset returns it whatever the length of
  // the reset. Both read data inputs are zero for an unmapped address, so
  // mapped gates only the error and stays off the data path.
  word_t prdata_r;
  logic  error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= (pending && !i_pwrite) ? i_reset_rdata : '0;
      error_r  <= pending && !mapped;
    end else if (setup) begin
      prdata_r <= !i_pwrite ? i_rdata : '0;
      error_r  <= !mapped;
    end else if (!waiting) begin
      prdata_r <= '0;
      error_r  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  logic access;

  assign access = i_rst_n && i_psel && i_penable && ready_r;

  always_comb begin
    for (int lane = 0; lane < STRB_BITS; lane++) begin
      o_wmask[8*lane+:8] = {8{pstrb_r[lane]}};
    end
  end

  assign o_sel     = sel_r;
  assign o_strobe  = strobe_r;
  assign o_write   = access && write_r;
  assign o_wdata   = wdata_r;

  assign o_pready  = ready_r;
  assign o_pslverr = error_r;
  assign o_prdata  = prdata_r;

  // i_pprot and the byte offset in i_paddr play no part in the decode
  logic unused;
  assign unused = ^{i_pprot, i_paddr[WORD_LSB-1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic access_phase;
  logic write_phase;
  logic held;
  logic tap_read;
  logic array_read;

  assign access_phase = i_psel && i_penable;
  assign write_phase  = access_phase && i_pwrite;
  assign held         = access_phase && !o_pready;
  assign tap_read     = decoded.id inside {REG_FFE_TAP, REG_ACT_FFE_TAP};
  assign array_read   = decoded.id inside {REG_MON_HIST, REG_TRIM, REG_RES, REG_CLIP};

  // Every access phase follows a setup phase and lasts one cycle
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $past(setup || held));

  // A setup phase left without its access phase is tolerated (no write)
  c_setup_alone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) setup ##1 !i_psel);

  a_one_access_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase && o_pready |=> !i_penable);

  // Request held from setup through access
  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $stable(i_paddr));

  a_direction_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> $stable(i_pwrite));

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_phase |-> $stable(i_pwdata));

  a_strobe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_phase |-> $stable(i_pstrb));

  // Registered request against the bus in the access phase
  a_decode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> sel_r == decoded);

  a_strobe_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access_phase |-> strobe_r == (i_pwrite ? read_hits : '0));

  a_direction_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_phase |-> write_r == i_pwrite);

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_phase |-> wdata_r == i_pwdata && pstrb_r == i_pstrb);

  // At most one register strobed
  a_strobe_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(strobe_r.id));

  a_strobe_of_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access_phase && i_pwrite |-> strobe_r.id[sel_r.id] == (sel_r.id != REG_NONE));

  // Array index from the address bits
  a_read_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   array_read |-> o_read_index == decoded.index);

  a_read_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tap_read |-> o_read_index[TAP_BITS-1:0] == decoded.index[TAP_BITS-1:0]);

  // Read decode against the write decode, over every word address
  function automatic bit decodes_agree(word_addr_t addr);
    reg_sel_t   sel;
    read_hits_t expected;
    sel      = decode(addr);
    expected = '0;
    if (sel.id != REG_NONE) expected.id[sel.id] = 1'b1;
    for (int index = 0; index < CFG_REGS; index++) begin
      expected.cfg[index] = sel.id == REG_CFG && sel.index == REG_INDEX_BITS'(index);
    end
    return read_decode(addr) == expected && encode(read_decode(addr), index_t'(addr)) == sel;
  endfunction

  initial begin : p_decodes_agree
    for (int word = 0; word < 2 ** (APB_ADDR_BITS - WORD_LSB); word++) begin
      a_decodes_agree :
      assert (decodes_agree(word_addr_t'(word)))
      else $error("read and write decode differ at address %h", word << WORD_LSB);
    end
  end

  // The response relies on the mux reading zero for an unmapped address
  a_unmapped_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && !mapped |-> i_rdata == '0 && i_reset_rdata == '0);

  // Response of the cycle before
  logic  responded;
  logic  read_setup;
  logic  read_held;
  logic  was_unmapped;
  word_t setup_rdata;
  word_t held_rdata;

  always_ff @(posedge i_clk) begin
    responded    <= i_psel && !(i_penable && o_pready);
    read_setup   <= setup && i_rst_n && !i_pwrite && mapped;
    read_held    <= held && !i_pwrite && mapped;
    was_unmapped <= !mapped;
    setup_rdata  <= i_rdata;
    held_rdata   <= i_reset_rdata;
  end

  // PREADY follows the reset of the cycle before
  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_not_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_ready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |=> !i_rst_n || o_pready);

  a_write_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_phase |-> o_prdata == '0);

  a_error_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  a_idle_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !responded |-> !o_pslverr && o_prdata == '0);

  a_error_unmapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) responded |-> o_pslverr == was_unmapped);

  a_read_of_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_setup |-> o_prdata == setup_rdata);

  a_read_held_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_held |-> o_prdata == held_rdata);
`endif

endmodule
