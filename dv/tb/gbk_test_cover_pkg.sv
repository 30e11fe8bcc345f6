// =============================================================================
// gbk_test_cover_pkg.sv : cover points of the loops' corner cases
// =============================================================================

package gbk_test_cover_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;

  // Drift of the PI code measured over this many cycles before a wrap
  localparam int DRIFT_CYCLES = 1024;

  // Reset values of the registers followed from the bus
  localparam logic [31:0] RESET_CAL_CTRL   = 32'h0000_0010;
  localparam logic [31:0] RESET_CAL_WINDOW = 32'h0000_008C;
  localparam logic [31:0] RESET_CAL_FLOOR  = 32'h5000_6000;
  localparam logic [31:0] RESET_ADAPT_CTRL = 32'h0000_0640;

  typedef enum int {
    TARGET_FFE,
    TARGET_DFE,
    TARGET_SLICER,
    TARGET_ALPHA,
    TARGET_MODE,
    TARGET_COMMIT
  } target_e;

  // ===========================================================================
  // Corner cases of the loops, from the ports and the bus
  // ===========================================================================
  class gbk_corner_coverage;
    virtual gbk_lane_if lane;
    virtual gbk_apb_if  bus;
    int                 symbols;
    int                 interleaves;

    // Registers followed from the bus
    logic        [31:0] cal_ctrl;
    logic        [31:0] cal_window;
    logic        [31:0] cal_floor;
    logic        [31:0] adapt_ctrl;
    logic        [31:0] adapt_floor;
    bit                 soft_bit;

    // PI code, unwrapped, over the last DRIFT_CYCLES cycles
    longint             unwrapped           [DRIFT_CYCLES];
    int                 history;
    int                 last_code;
    bit                 code_known;

    // Runs of words under the transition floors
    int                 cal_run;
    int                 adapt_run;
    bit                 cal_hit;
    bit                 adapt_hit;

    // Sampled values
    int                 drift_ppm;
    int                 wrap_up;
    int                 frozen_loop;
    int                 target;
    bit                 adapting;
    int                 clip_side;
    int                 clip_position;
    bit                 ffe_active;

    covergroup cg_pi_wrap;
      cp_drift: coverpoint drift_ppm {
        bins minus_300 = {[-350 : -250]}; bins plus_300 = {[250 : 350]};
      }
      cp_direction: coverpoint wrap_up {bins down = {0}; bins up = {1};}
    endgroup

    covergroup cg_level_run;
      cp_loop: coverpoint frozen_loop {bins calibration = {0}; bins adaptation = {1};}
    endgroup

    covergroup cg_coef_traffic;
      cp_target: coverpoint target {
        bins ffe = {TARGET_FFE};
        bins dfe = {TARGET_DFE};
        bins slicer = {TARGET_SLICER};
        bins alpha = {TARGET_ALPHA};
        bins mode = {TARGET_MODE};
        bins commit = {TARGET_COMMIT};
      }
      cp_adapting: coverpoint adapting {bins adapting = {1};}
    endgroup

    covergroup cg_clip_one;
      cp_side: coverpoint clip_side {bins low = {0}; bins high = {1}; bins both = {2};}
      cp_position: coverpoint clip_position {bins first = {0}; bins middle = {1}; bins last = {2};}
    endgroup

    covergroup cg_soft_adapt;
      cp_ffe: coverpoint ffe_active {bins ffe_frozen = {0}; bins ffe_adapting = {1};}
    endgroup

    function new(virtual gbk_lane_if lane, virtual gbk_apb_if bus, int symbols);
      this.lane       = lane;
      this.bus        = bus;
      this.symbols    = symbols;
      interleaves     = symbols / 2;
      cg_pi_wrap      = new();
      cg_level_run    = new();
      cg_coef_traffic = new();
      cg_clip_one     = new();
      cg_soft_adapt   = new();
      hard_reset();
    endfunction

    function void hard_reset();
      cal_ctrl    = RESET_CAL_CTRL;
      cal_window  = RESET_CAL_WINDOW;
      cal_floor   = RESET_CAL_FLOOR;
      adapt_ctrl  = RESET_ADAPT_CTRL;
      adapt_floor = 32'(symbols / 8);
      soft_bit    = 1'b0;
      history     = 0;
      code_known  = 1'b0;
      cal_run     = 0;
      adapt_run   = 0;
      cal_hit     = 1'b0;
      adapt_hit   = 1'b0;
    endfunction

    task run();
      forever begin
        @(lane.mon_cb);
        if (lane.mon_cb.rst_n !== 1'b1) begin
          hard_reset();
          continue;
        end
        on_bus();
        on_pi_code();
        if (lane.mon_cb.adc_valid === 1'b1) on_word();
      end
    endtask

    // -------------------------------------------------------------------------
    // Bus
    // -------------------------------------------------------------------------
    static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      for (int byte_lane = 0; byte_lane < 4; byte_lane++)
      if (strb[byte_lane]) old[8*byte_lane+:8] = data[8*byte_lane+:8];
      return old;
    endfunction

    function void on_bus();
      logic [15:0] addr;
      logic [31:0] data;
      bit          write;
      if (!(bus.mon_cb.psel && bus.mon_cb.penable && bus.mon_cb.pready === 1'b1)) return;
      if (bus.mon_cb.pslverr === 1'b1) return;
      addr  = bus.mon_cb.paddr;
      write = bus.mon_cb.pwrite;
      data  = write ? bus.mon_cb.pwdata : bus.mon_cb.prdata;
      if (write) begin
        case (addr)
          ADDR_CAL_CTRL:    cal_ctrl = merge(cal_ctrl, data, bus.mon_cb.pstrb);
          ADDR_CAL_WINDOW:  cal_window = merge(cal_window, data, bus.mon_cb.pstrb);
          ADDR_CAL_FLOOR:   cal_floor = merge(cal_floor, data, bus.mon_cb.pstrb);
          ADDR_ADAPT_CTRL:  adapt_ctrl = merge(adapt_ctrl, data, bus.mon_cb.pstrb);
          ADDR_ADAPT_FLOOR: adapt_floor = merge(adapt_floor, data, bus.mon_cb.pstrb);
          ADDR_PI_CODE, ADDR_CDR_CTRL: history = 0;
          ADDR_CTRL: begin
            if (bus.mon_cb.pstrb[0]) begin
              if (data[0] && !soft_bit) on_soft_reset();
              soft_bit = data[0];
            end
          end
          default: ;
        endcase
        on_coef_write(addr);
      end else begin
        // Reads show what the sequencer set
        case (addr)
          ADDR_CAL_CTRL:   cal_ctrl = data;
          ADDR_ADAPT_CTRL: adapt_ctrl = data;
          ADDR_CTRL:       soft_bit = data[0];
          default:         ;
        endcase
      end
    endfunction

    function bit adapt_enabled();
      return adapt_ctrl[0];
    endfunction

    // Shadow and commit writes while words come out
    function void on_coef_write(logic [15:0] addr);
      if (lane.mon_cb.adc_valid !== 1'b1 || lane.mon_cb.sym_valid !== 1'b1) return;
      if (addr >= ADDR_FFE_TAP && addr <= ADDR_FFE_CURSOR) target = TARGET_FFE;
      else if (addr == ADDR_DFE_TAP) target = TARGET_DFE;
      else if (addr == ADDR_LEVELS || addr == ADDR_THRESH) target = TARGET_SLICER;
      else if (addr == ADDR_ALPHA) target = TARGET_ALPHA;
      else if (addr == ADDR_MODE) target = TARGET_MODE;
      else if (addr == ADDR_COMMIT) target = TARGET_COMMIT;
      else return;
      adapting = adapt_enabled();
      cg_coef_traffic.sample();
    endfunction

    function void on_soft_reset();
      if (!adapt_enabled()) return;
      ffe_active = !adapt_ctrl[8];
      cg_soft_adapt.sample();
    endfunction

    // -------------------------------------------------------------------------
    // PI code wrap and its drift
    // -------------------------------------------------------------------------
    function void on_pi_code();
      int  code;
      int  step;
      int  now;
      real rate;
      if ($isunknown(lane.mon_cb.pi_code)) return;
      code = int'(lane.mon_cb.pi_code);
      if (!code_known) begin
        code_known = 1'b1;
        last_code  = code;
        history    = 0;
      end

      // Shortest signed difference, so the wrap shows as a small step
      step = ((code - last_code + 64) & 127) - 64;
      now  = history % DRIFT_CYCLES;
      if (history == 0) unwrapped[now] = longint'(code);
      else unwrapped[now] = unwrapped[(history-1)%DRIFT_CYCLES] + longint'(step);

      // Wrap, with the drift from the oldest code kept
      if (history >= DRIFT_CYCLES && (last_code + step < 0 || last_code + step > 127)) begin
        rate      = real'(unwrapped[now] - unwrapped[(history+1)%DRIFT_CYCLES]);
        rate      = rate / real'(DRIFT_CYCLES - 1);
        drift_ppm = int'(-rate / (real'(symbols) * 128.0e-6));
        wrap_up   = int'(last_code + step > 127);
        cg_pi_wrap.sample();
      end
      last_code = code;
      history++;
    endfunction

    // -------------------------------------------------------------------------
    // Words: runs under the floors, and clipping on one interleave
    // -------------------------------------------------------------------------
    function int transitions();
      int count = 0;
      int previous = -1;
      for (int n = 0; n < symbols; n++) begin
        int level = int'(lane.mon_cb.adc_data[6*field_of(n, interleaves)+4+:2]);
        if (previous >= 0 && level != previous) count++;
        previous = level;
      end
      return count;
    endfunction

    function void on_word();
      int     count = transitions();
      int     win_log2 = int'(cal_window[3:0]);
      int     sub_log2 = int'(cal_window[7:4]);
      int     n_log2 = int'(adapt_ctrl[7:4]);
      longint sub_floor;

      // Clamped fields as the datasheet stores them
      win_log2  = win_log2 < 8 ? 8 : win_log2;
      sub_log2  = sub_log2 < 4 ? 4 : sub_log2 > win_log2 ? win_log2 : sub_log2;
      n_log2    = n_log2 < 3 ? 3 : n_log2;
      sub_floor = longint'(cal_floor[31:16]) * (longint'(symbols) - 1);

      // Sub-window floor as a density, so the run is judged word by word
      if ((longint'(count) << 16) < sub_floor) begin
        cal_run++;
        if (cal_run >= (1 << sub_log2) && cal_ctrl[2:0] != 0 && !cal_hit) begin
          cal_hit     = 1'b1;
          frozen_loop = 0;
          cg_level_run.sample();
        end
      end else begin
        cal_run = 0;
        cal_hit = 1'b0;
      end

      if (count < int'(adapt_floor[7:0])) begin
        adapt_run++;
        if (adapt_run >= (1 << n_log2) && adapt_enabled() && !adapt_hit) begin
          adapt_hit   = 1'b1;
          frozen_loop = 1;
          cg_level_run.sample();
        end
      end else begin
        adapt_run = 0;
        adapt_hit = 1'b0;
      end

      on_clip();
    endfunction

    function void on_clip();
      int clipped = 0;
      bit low = 1'b0;
      bit high = 1'b0;
      int where = 0;
      for (int k = 0; k < interleaves; k++) begin
        bit k_low = 1'b0;
        bit k_high = 1'b0;
        for (int half = 0; half < 2; half++) begin
          logic [5:0] code = lane.mon_cb.adc_data[6*(2*k+half)+:6];
          if (code == 6'd0) k_low = 1'b1;
          if (code == 6'd63) k_high = 1'b1;
        end
        if (k_low || k_high) begin
          clipped++;
          low   = k_low;
          high  = k_high;
          where = k;
        end
      end
      if (clipped != 1) return;
      clip_side     = low && high ? 2 : int'(high);
      clip_position = where == 0 ? 0 : where == interleaves - 1 ? 2 : 1;
      cg_clip_one.sample();
    endfunction
  endclass

  // Runs from its own initial block of the testbench top, so that it draws
  // nothing from the random state of the test.
  task automatic watch_corners(virtual gbk_lane_if lane, virtual gbk_apb_if bus, int symbols);
    gbk_corner_coverage corners = new(lane, bus, symbols);
    corners.run();
  endtask

endpackage
