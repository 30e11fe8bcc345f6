// =============================================================================
// gbk_tb_pkg.sv : testbench classes, agents, checkers and coverage
// =============================================================================

package gbk_tb_pkg;
  import gbk_pkg::*;

  `include "gbk_ref_dpi.svh"
  `include "gbk_chan_dpi.svh"

  // ---------------------------------------------------------------------------
  // Widths and kinds
  // ---------------------------------------------------------------------------
  localparam int MAX_SYMBOLS = 128;
  localparam int MAX_INTERLEAVES = MAX_SYMBOLS / 2;
  localparam int HISTORY = 64;

  // Register stages between CTRL.SOFT_RESET and the units
  localparam int SOFT_RESET_STAGES = 2;

  typedef enum int {
    SRC_UNIFORM,
    SRC_FULLSCALE,
    SRC_CLIP,
    SRC_CHANNEL
  } source_e;

  // Everything sampled at the rising edge that ends one cycle
  typedef struct {
    longint                               cycle;
    logic                                 rst_n;
    logic                                 adc_valid;
    logic [MAX_SYMBOLS*ADC_BITS-1:0]      adc_data;
    logic                                 psel;
    logic                                 penable;
    logic                                 pwrite;
    logic [APB_ADDR_BITS-1:0]             paddr;
    logic [APB_DATA_BITS-1:0]             pwdata;
    logic [APB_DATA_BITS/8-1:0]           pstrb;
    logic [APB_DATA_BITS-1:0]             prdata;
    logic                                 pready;
    logic                                 pslverr;
    logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_offset;
    logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_gain;
    logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim_delay;
    logic [PI_BITS-1:0]                   pi_code;
    logic                                 sym_valid;
    logic [MAX_SYMBOLS*DEC_BITS-1:0]      sym_data;
    logic                                 irq;
  } cycle_sample_t;

  // Field of i_adc_data that carries symbol n of the word
  function automatic int field_of(int symbol, int interleaves);
    return 2 * (symbol % interleaves) + symbol / interleaves;
  endfunction

  // Gray code of a level index, bit 1 first
  function automatic logic [1:0] gray_of(int level);
    case (level & 3)
      0:       return 2'b00;
      1:       return 2'b01;
      2:       return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  // ===========================================================================
  // Run settings
  // ===========================================================================
  class gbk_cfg;
    int     symbols;
    int     interleaves;
    int     has_mlse;
    int     has_monitor;
    int     latency;
    string  test_name;
    string  run_name;
    int     words;
    longint max_cycles;
    int     max_report;
    int     gap_pct;
    int     seed;
    string  pulse_file;
    string  case_file;
    bit     verbose;
    longint trace_from;
    longint trace_to;

    function new(int symbols, int has_mlse, int has_monitor);
      this.symbols     = symbols;
      this.interleaves = symbols / 2;
      this.has_mlse    = has_mlse;
      this.has_monitor = has_monitor;
      this.latency     = has_mlse ? LATENCY_MLSE : LATENCY_BASE;

      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("NAME=%s", run_name)) run_name = test_name;
      if (!$value$plusargs("WORDS=%d", words)) words = 2000;
      if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 40 * longint'(words) + 50000;
      if (!$value$plusargs("MAX_REPORT=%d", max_report)) max_report = 20;
      if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 10;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("PULSE=%s", pulse_file)) pulse_file = "dv/tests/cases/pulse_20db.txt";
      if (!$value$plusargs("CASE=%s", case_file)) case_file = "";
      verbose = $test$plusargs("VERBOSE");
      if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
      if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    endfunction
  endclass

  // ===========================================================================
  // APB4 agent
  // ===========================================================================
  class gbk_apb_item;
    bit                           write;
    bit     [  APB_ADDR_BITS-1:0] addr;
    bit     [  APB_DATA_BITS-1:0] wdata;
    bit     [APB_DATA_BITS/8-1:0] strb;
    int                           idle;
    bit                           abandon;
    bit                           first_out;
    bit     [  APB_DATA_BITS-1:0] rdata;
    bit                           slverr;
    bit                           done;
    longint                       done_cycle;
  endclass

  class gbk_apb_agent;
    virtual gbk_apb_if                     vif;

    gbk_apb_item                           queue         [$];
    gbk_apb_item                           current;
    int                                    phase;
    int                                    idle_left;
    int                                    max_idle;
    bit                                    hold_in_reset;
    longint                                completed;

    // Set by the cycle monitor when an access phase completes
    bit                                    access_done;
    bit                [APB_DATA_BITS-1:0] done_rdata;
    bit                                    done_slverr;
    longint                                done_cycle;

    localparam int PHASE_NONE = 0, PHASE_IDLE = 1, PHASE_SETUP = 2, PHASE_ACCESS = 3;

    function new(virtual gbk_apb_if vif);
      this.vif      = vif;
      this.max_idle = 3;
    endfunction

    function void drive_idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'($urandom);
      vif.paddr   = 16'($urandom);
      vif.pwdata  = $urandom;
      vif.pstrb   = 4'($urandom);
      vif.pprot   = 3'($urandom);
    endfunction

    // One falling edge of the clock
    function void step();
      if (phase == PHASE_ACCESS) begin
        if (!access_done) return;
        access_done        = 1'b0;
        current.rdata      = done_rdata;
        current.slverr     = done_slverr;
        current.done_cycle = done_cycle;
        current.done       = 1'b1;
        current            = null;
        phase              = PHASE_NONE;
      end

      // A setup phase left without its access phase ends here
      if (phase == PHASE_SETUP && current.abandon) begin
        current.done_cycle = -1;
        current.done       = 1'b1;
        current            = null;
        phase              = PHASE_NONE;
      end

      if (phase == PHASE_SETUP) begin
        vif.penable = 1'b1;
        phase       = PHASE_ACCESS;
        return;
      end

      if (phase == PHASE_NONE) begin
        if (queue.size() == 0) begin
          drive_idle();
          return;
        end
        current   = queue.pop_front();
        idle_left = current.idle < 0 ? $urandom_range(max_idle) : current.idle;
        phase     = PHASE_IDLE;
      end

      if (idle_left > 0 || (hold_in_reset && !vif.rst_n)) begin
        if (idle_left > 0) idle_left--;
        drive_idle();
        return;
      end
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = current.write;
      vif.paddr   = current.addr;
      vif.pwdata  = current.write ? current.wdata : $urandom;
      vif.pstrb   = current.write ? current.strb : 4'($urandom);
      vif.pprot   = 3'($urandom);
      phase       = PHASE_SETUP;
    endfunction

    function void complete(bit [31:0] rdata, bit slverr, longint cycle);
      access_done = 1'b1;
      done_rdata  = rdata;
      done_slverr = slverr;
      done_cycle  = cycle;
      completed++;
    endfunction

    function bit in_access();
      return phase == PHASE_ACCESS;
    endfunction

    function gbk_apb_item post(bit write, bit [15:0] addr, bit [31:0] wdata = 0,
                               bit [3:0] strb = 4'hF, int idle = -1);
      gbk_apb_item item = new();
      item.write = write;
      item.addr  = addr;
      item.wdata = wdata;
      item.strb  = strb;
      item.idle  = idle;
      queue.push_back(item);
      return item;
    endfunction

    task wait_done(gbk_apb_item item);
      while (!item.done) @(posedge vif.clk);
    endtask

    task wait_all();
      while (queue.size() != 0 || current != null) @(posedge vif.clk);
    endtask

    task write(bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hF, int idle = -1);
      gbk_apb_item item = post(1'b1, addr, wdata, strb, idle);
      wait_done(item);
    endtask

    task read(bit [15:0] addr, output bit [31:0] rdata, output bit slverr, input int idle = -1);
      gbk_apb_item item = post(1'b0, addr, 0, 4'h0, idle);
      wait_done(item);
      rdata  = item.rdata;
      slverr = item.slverr;
    endtask
  endclass

  // ===========================================================================
  // ADC word driver
  // ===========================================================================
  class gbk_adc_driver;
    virtual gbk_lane_if                            vif;
    gbk_cfg                                        cfg;

    source_e                                       source;
    int                                            gap_pct;
    int                                            gap_max;
    int                                            gap_left;
    int                                            force_valid;
    int                                            clip_interleave;
    int                                            clip_pct;
    bit                                            valid_after_reset;
    bit                                            last_reset;
    bit                                            chan_ready;
    longint                                        words_offered;

    // Word offered in place of the source's while hold is set
    bit                                            hold;
    bit                 [MAX_SYMBOLS*ADC_BITS-1:0] hold_data;

    function new(virtual gbk_lane_if vif, gbk_cfg cfg);
      this.vif               = vif;
      this.cfg               = cfg;
      this.source            = SRC_UNIFORM;
      this.gap_pct           = cfg.gap_pct;
      this.gap_max           = 4;
      this.force_valid       = -1;
      this.clip_pct          = 50;
      this.valid_after_reset = 1'b1;
    endfunction

    function int pick_code(int symbol);
      int r;
      case (source)
        SRC_FULLSCALE: begin
          r = $urandom_range(99);
          if (r < 25) return 0;
          if (r < 50) return 63;
          if (r < 75) return r[0] ? $urandom_range(3) : 60 + $urandom_range(3);
          return $urandom_range(63);
        end
        SRC_CLIP: begin
          if (symbol % cfg.interleaves == clip_interleave && $urandom_range(99) < clip_pct)
            return $urandom_range(1) ? 63 : 0;
          return 1 + $urandom_range(61);
        end
        default: return $urandom_range(63);
      endcase
    endfunction

    // One falling edge: the trims and PI code of this cycle are stable
    function void step(bit reset_now);
      bit valid;
      if (gap_left > 0) begin
        gap_left--;
        valid = 1'b0;
      end else if (gap_pct > 0 && $urandom_range(99) < gap_pct) begin
        gap_left = $urandom_range(gap_max) - 1;
        valid    = 1'b0;
        if (gap_left < 0) gap_left = 0;
      end else begin
        valid = 1'b1;
      end
      if (valid_after_reset && last_reset && !reset_now) valid = 1'b1;
      if (force_valid >= 0) valid = force_valid[0];
      last_reset = reset_now;

      if (source == SRC_CHANNEL) begin
        for (int k = 0; k < cfg.interleaves; k++)
        gbk_chan_set_trim(k, known(vif.trim_offset[6*k+:6]), known(vif.trim_gain[6*k+:6]), known(
                          vif.trim_delay[6*k+:6]));
        gbk_chan_cycle(known(vif.pi_code));
        for (int k = 0; k < cfg.interleaves; k++)
        vif.adc_data[12*k+:12] = 12'(gbk_chan_adc_field(k));
      end else begin
        for (int n = 0; n < cfg.symbols; n++)
        vif.adc_data[6*field_of(n, cfg.interleaves)+:6] = 6'(pick_code(n));
      end
      if (hold) vif.adc_data = hold_data;
      vif.adc_valid = valid;
      if (valid) words_offered++;
    endfunction

    // Loop outputs are unknown before the first reset edge
    static function int known(logic [6:0] value);
      return $isunknown(value) ? 0 : int'(value);
    endfunction
  endclass

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  class gbk_out_monitor;
    virtual gbk_lane_if lane;
    virtual gbk_apb_if  bus;

    function new(virtual gbk_lane_if lane, virtual gbk_apb_if bus);
      this.lane = lane;
      this.bus  = bus;
    endfunction

    // Called right after a rising edge, returns the cycle that edge ended
    function cycle_sample_t capture(longint cycle);
      cycle_sample_t s;
      s.cycle       = cycle;
      s.rst_n       = lane.mon_cb.rst_n;
      s.adc_valid   = lane.mon_cb.adc_valid;
      s.adc_data    = lane.mon_cb.adc_data;
      s.trim_offset = lane.mon_cb.trim_offset;
      s.trim_gain   = lane.mon_cb.trim_gain;
      s.trim_delay  = lane.mon_cb.trim_delay;
      s.pi_code     = lane.mon_cb.pi_code;
      s.sym_valid   = lane.mon_cb.sym_valid;
      s.sym_data    = lane.mon_cb.sym_data;
      s.irq         = lane.mon_cb.irq;
      s.psel        = bus.mon_cb.psel;
      s.penable     = bus.mon_cb.penable;
      s.pwrite      = bus.mon_cb.pwrite;
      s.paddr       = bus.mon_cb.paddr;
      s.pwdata      = bus.mon_cb.pwdata;
      s.pstrb       = bus.mon_cb.pstrb;
      s.prdata      = bus.mon_cb.prdata;
      s.pready      = bus.mon_cb.pready;
      s.pslverr     = bus.mon_cb.pslverr;
      return s;
    endfunction
  endclass

  // ===========================================================================
  // Error log shared by the checkers
  // ===========================================================================
  class gbk_log;
    int     errors;
    longint checks;
    int     max_report;

    function new(int max_report);
      this.max_report = max_report;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= max_report) $display("ERROR: %s", text);
      else if (errors == max_report + 1) $display("ERROR: further errors are counted, not shown");
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard against the reference model
  // ===========================================================================
  class gbk_scoreboard;
    gbk_cfg cfg;
    gbk_log log;

    bit     started;
    bit     exp_valid;
    int     exp_sym        [MAX_SYMBOLS];
    int     exp_y          [MAX_SYMBOLS];
    int     exp_pi;
    int     exp_trim       [          3] [MAX_INTERLEAVES];
    bit     exp_irq;
    int     exp_prdata;
    bit     exp_pslverr;
    longint exp_word_cycle;
    int     exp_set_id;

    longint words_compared;
    longint symbol_errors;
    longint apb_reads;
    int     last_set_id;

    function new(gbk_cfg cfg, gbk_log log);
      this.cfg = cfg;
      this.log = log;
      gbk_ref_init(cfg.symbols, cfg.has_mlse, cfg.has_monitor);
    endfunction

    // Outputs of the sampled cycle against what the model gave for it
    function void check_outputs(const ref cycle_sample_t s);
      logic [MAX_INTERLEAVES*TRIM_BITS-1:0] exp_vector [3];
      logic [MAX_INTERLEAVES*TRIM_BITS-1:0] seen_vector[3];
      bit                                   word_bad;
      if (!started) return;

      log.checks += 4;
      if (s.sym_valid !== exp_valid)
        log.error($sformatf("cycle %0d: o_sym_valid %b, model %0d", s.cycle, s.sym_valid, exp_valid
                  ));
      if (s.pi_code !== 7'(exp_pi))
        log.error($sformatf("cycle %0d: o_pi_code %0d, model %0d", s.cycle, s.pi_code, exp_pi));
      if (s.irq !== exp_irq)
        log.error($sformatf("cycle %0d: o_irq %b, model %0d", s.cycle, s.irq, exp_irq));

      // Registered read response, zero after a cycle without a setup phase
      if (s.rst_n === 1'b1) begin
        log.checks += 2;
        if (s.pslverr !== exp_pslverr)
          log.error($sformatf(
                    "cycle %0d: %s 0x%04h PSLVERR %b, model %0d",
                    s.cycle,
                    s.pwrite ? "write" : "read",
                    s.paddr,
                    s.pslverr,
                    exp_pslverr
                    ));
        if (s.prdata !== exp_prdata)
          log.error($sformatf(
                    "cycle %0d: %s 0x%04h PRDATA %h, model %h",
                    s.cycle,
                    s.psel && s.penable ? (s.pwrite ? "write" : "read") : "no access, last",
                    s.paddr,
                    s.prdata,
                    exp_prdata
                    ));
      end

      if (exp_valid && s.sym_valid === 1'b1) begin
        words_compared++;
        for (int n = 0; n < cfg.symbols; n++) begin
          logic [1:0] seen = s.sym_data[2*n+:2];
          log.checks++;
          if (seen !== 2'(exp_sym[n])) begin
            symbol_errors++;
            if (!word_bad)
              log.error($sformatf(
                        "cycle %0d: o_sym_data symbol %0d = %b, model %b (word of cycle %0d, y %0d, set %0d)",
                        s.cycle,
                        n,
                        seen,
                        2'(exp_sym[n]),
                        exp_word_cycle,
                        exp_y[n],
                        exp_set_id
                        ));
            word_bad = 1'b1;
          end
        end
      end else if (!exp_valid && s.sym_data !== '0) begin
        log.error($sformatf("cycle %0d: o_sym_data not zero while o_sym_valid is low", s.cycle));
      end

      exp_vector[0]  = '0;
      exp_vector[1]  = '0;
      exp_vector[2]  = '0;
      seen_vector[0] = s.trim_offset;
      seen_vector[1] = s.trim_gain;
      seen_vector[2] = s.trim_delay;
      for (int k = 0; k < cfg.interleaves; k++)
      for (int kind = 0; kind < 3; kind++) exp_vector[kind][6*k+:6] = 6'(exp_trim[kind][k]);
      for (int kind = 0; kind < 3; kind++) begin
        if (seen_vector[kind] === exp_vector[kind]) continue;
        for (int k = 0; k < cfg.interleaves; k++)
        if (seen_vector[kind][6*k+:6] !== exp_vector[kind][6*k+:6]) begin
          log.error($sformatf(
                    "cycle %0d: o_trim_%s[%0d] %h, model %h",
                    s.cycle,
                    kind == 0 ? "offset" : kind == 1 ? "gain" : "delay",
                    k,
                    seen_vector[kind][6*k+:6],
                    exp_vector[kind][6*k+:6]
                    ));
          break;
        end
      end
    endfunction

    // Feed the cycle to the model and fetch the outputs of the next one. The
    // response of this cycle was compared by check_outputs.
    function void advance(const ref cycle_sample_t s);
      bit apb_done = s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1;

      for (int f = 0; f < cfg.symbols; f++) gbk_ref_set_adc_field(f, int'(s.adc_data[6*f+:6]));

      if (apb_done) begin
        gbk_ref_apb(int'(s.pwrite), int'(s.paddr), s.pwdata, int'(s.pstrb));
        if (!s.pwrite) apb_reads++;
      end else if (s.psel === 1'b1) begin
        gbk_ref_apb_setup(int'(s.pwrite), int'(s.paddr));
      end

      gbk_ref_clock(int'(s.rst_n), int'(s.adc_valid === 1'b1));
      started   = 1'b1;

      exp_valid = gbk_ref_sym_valid() != 0;
      if (exp_valid) begin
        for (int n = 0; n < cfg.symbols; n++) begin
          exp_sym[n] = gbk_ref_sym(n);
          exp_y[n]   = gbk_ref_y(n);
        end
        exp_word_cycle = longint'(gbk_ref_out_word_cycle());
        exp_set_id     = gbk_ref_out_set_id();
      end
      exp_pi      = gbk_ref_pi_code();
      exp_irq     = gbk_ref_irq() != 0;
      exp_prdata  = gbk_ref_prdata();
      exp_pslverr = gbk_ref_pslverr() != 0;
      for (int k = 0; k < cfg.interleaves; k++)
      for (int kind = 0; kind < 3; kind++) exp_trim[kind][k] = gbk_ref_trim(kind, k);
    endfunction

    // FFE outputs at the rails in the word now expected on the output
    function bit expected_saturation();
      if (!exp_valid) return 1'b0;
      for (int n = 0; n < cfg.symbols; n++) if (exp_y[n] == 127 || exp_y[n] == -128) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // ===========================================================================
  // Latency checker, independent of the model
  // ===========================================================================
  class gbk_latency_checker;
    gbk_cfg                            cfg;
    gbk_log                            log;

    // Per-cycle history, indexed by cycle modulo HISTORY
    bit                                offered         [HISTORY];
    bit                                in_reset        [HISTORY];
    logic   [MAX_SYMBOLS*ADC_BITS-1:0] data            [HISTORY];

    bit                                soft_bit;
    bit                                soft_copy;
    bit                                soft_force;
    bit                                passthrough;
    int                                carry;
    longint                            expected_words;
    longint                            delivered_words;
    longint                            checked_words;

    function new(gbk_cfg cfg, gbk_log log);
      this.cfg = cfg;
      this.log = log;
    endfunction

    function bit reset_now(bit rst_n);
      return !rst_n || soft_force;
    endfunction

    function int in_flight(longint cycle);
      int count;
      for (int d = 0; d < cfg.latency; d++)
      if (cycle - d >= 0 && offered[(cycle-d)%HISTORY]) count++;
      return count;
    endfunction

    function void on_cycle(const ref cycle_sample_t s, input longint model_word_cycle,
                           input bit model_valid);
      int     slot = int'(s.cycle % HISTORY);
      longint src = s.cycle - cfg.latency;
      bit     expect_valid;
      bit     reset_seen;

      in_reset[slot] = reset_now(s.rst_n === 1'b1);
      offered[slot]  = s.adc_valid === 1'b1 && !in_reset[slot];
      data[slot]     = s.adc_data;

      if (src >= 0) begin
        for (longint c = src; c < s.cycle; c++) reset_seen |= in_reset[c%HISTORY];
        expect_valid = offered[src%HISTORY] && !reset_seen;
      end
      if (expect_valid) expected_words++;

      // Cycle 0 is sampled before the first edge, when the outputs are still undefined
      if (s.cycle > 0 && s.sym_valid === 1'b1) delivered_words++;

      if (s.cycle >= cfg.latency) begin
        log.checks++;
        if (s.sym_valid !== expect_valid)
          log.error($sformatf(
                    "cycle %0d: o_sym_valid %b, but the word of cycle %0d was %s",
                    s.cycle,
                    s.sym_valid,
                    src,
                    expect_valid ? "valid and not discarded" :
                              offered[src%HISTORY] ? "discarded by a reset" : "not valid"
                    ));
        if (expect_valid && model_valid) begin
          log.checks++;
          if (model_word_cycle != src)
            log.error($sformatf(
                      "cycle %0d: model outputs the word of cycle %0d, expected %0d",
                      s.cycle,
                      model_word_cycle,
                      src
                      ));
        end
      end

      // Unit main tap, no DFE tap, level midpoints, no precoder, zero residues
      if (passthrough && expect_valid && s.sym_valid === 1'b1) begin
        checked_words++;
        for (int n = 0; n < cfg.symbols; n++) begin
          int x = 4 * int'(data[src%HISTORY][6*field_of(n, cfg.interleaves)+:6]) - 126;
          int d = int'(x >= -64) + int'(x >= 0) + int'(x >= 64);
          if (s.sym_data[2*n+:2] !== gray_of(d)) begin
            log.error($sformatf(
                      "cycle %0d: symbol %0d %b is not the slice %b of the word of cycle %0d",
                      s.cycle,
                      n,
                      s.sym_data[2*n+:2],
                      gray_of(
                          d
                      ),
                      src
                      ));
            break;
          end
        end
        log.checks++;
      end

      // CTRL.SOFT_RESET as written, in force three cycles after its write
      soft_force = soft_copy;
      soft_copy  = soft_bit;
      if (s.rst_n !== 1'b1) begin
        soft_bit   = 1'b0;
        soft_copy  = 1'b0;
        soft_force = 1'b0;
      end else if (s.psel && s.penable && s.pready && s.pwrite &&
                   s.paddr[15:2] == ADDR_CTRL[15:2] && s.pstrb[0]) begin
        soft_bit = s.pwdata[0];
      end
    endfunction
  endclass

  // ===========================================================================
  // Coverage
  // ===========================================================================
  class gbk_coverage;
    int     cursor;
    bit     precode;
    bit     thresh_prog;
    int     mask;
    int     mask_kind;
    int     cursor_precode;
    bit     back_to_back;
    int     gap_length;
    int     reset_kind;
    bit     clip;
    bit     saturated;

    // Shadow values as written, for sampling at the commit
    int     shadow_cursor;
    bit     shadow_precode;
    bit     shadow_thresh_prog;
    longint last_commit_cycle;
    int     gap_run;

    covergroup cg_commit;
      cp_cursor: coverpoint cursor {bins position[] = {[0 : 11]};}
      cp_precode: coverpoint precode;
      cp_thresh_prog: coverpoint thresh_prog;
      cp_group: coverpoint mask {bins group[] = {1, 2, 4, 8, 16};}
      cp_mask_kind: coverpoint mask_kind {
        bins none = {0}; bins single = {1}; bins partial = {2}; bins all = {3};
      }
      cp_back_to_back: coverpoint back_to_back;
      cp_cursor_precode: coverpoint cursor_precode {bins pair[] = {[0 : 23]};}
    endgroup

    covergroup cg_gap;
      cp_gap: coverpoint gap_length {
        bins single = {1}; bins short_run = {[2 : 4]}; bins long_run = {[5 : $]};
      }
    endgroup

    covergroup cg_reset;
      cp_kind: coverpoint reset_kind {bins hard_reset = {0}; bins soft_reset = {1};}
    endgroup

    covergroup cg_event;
      cp_clip: coverpoint clip {bins seen = {1};}
      cp_saturated: coverpoint saturated {bins seen = {1};}
    endgroup

    function new();
      cg_commit         = new();
      cg_gap            = new();
      cg_reset          = new();
      cg_event          = new();
      shadow_cursor     = RESET_CURSOR;
      last_commit_cycle = -100;
    endfunction

    function void on_cycle(const ref cycle_sample_t s, input gbk_cfg cfg, input bit sat,
                           input int flight, input bit soft_bit);
      bit apb_write = s.psel && s.penable && s.pready && s.pwrite;

      if (s.rst_n === 1'b1 && s.adc_valid === 1'b1) begin
        if (gap_run > 0) begin
          gap_length = gap_run;
          cg_gap.sample();
        end
        gap_run = 0;
        clip    = 1'b0;
        for (int f = 0; f < cfg.symbols; f++)
        if (s.adc_data[6*f+:6] == 6'd0 || s.adc_data[6*f+:6] == 6'd63) clip = 1'b1;
        if (clip) cg_event.sample();
      end else if (s.rst_n === 1'b1) begin
        gap_run++;
      end

      if (sat) begin
        clip      = 1'b0;
        saturated = 1'b1;
        cg_event.sample();
        saturated = 1'b0;
      end

      if (s.rst_n === 1'b0 && flight > 0) begin
        reset_kind = 0;
        cg_reset.sample();
      end

      if (!apb_write) return;
      case (s.paddr[15:2])
        ADDR_FFE_CURSOR[15:2]:
        if (s.pstrb[0]) shadow_cursor = s.pwdata[3:0] > 11 ? 11 : int'(s.pwdata[3:0]);
        ADDR_MODE[15:2]:
        if (s.pstrb[0]) begin
          shadow_precode     = s.pwdata[0];
          shadow_thresh_prog = s.pwdata[2];
        end
        ADDR_CTRL[15:2]:
        if (s.pstrb[0] && s.pwdata[0] && !soft_bit && flight > 0) begin
          reset_kind = 1;
          cg_reset.sample();
        end
        ADDR_COMMIT[15:2]:
        if (s.pstrb[0]) begin
          mask              = int'(s.pwdata[4:0]);
          mask_kind         = mask == 0 ? 0 : mask == 31 ? 3 : $onehot(mask) ? 1 : 2;
          cursor            = shadow_cursor;
          cursor_precode    = 2 * shadow_cursor + int'(shadow_precode);
          precode           = shadow_precode;
          thresh_prog       = shadow_thresh_prog;
          back_to_back      = s.cycle - last_commit_cycle <= 2;
          last_commit_cycle = s.cycle;
          cg_commit.sample();
        end
        default: ;
      endcase
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================
  class gbk_env;
    gbk_cfg             cfg;
    gbk_log             log;
    virtual gbk_lane_if lane;
    virtual gbk_apb_if  bus;

    gbk_apb_agent       apb;
    gbk_adc_driver      adc;
    gbk_out_monitor     mon;
    gbk_scoreboard      sb;
    gbk_latency_checker lat;
    gbk_coverage        cov;

    longint             cycle;
    int                 reset_left;
    cycle_sample_t      last;
    bit                 reset_before;
    longint             reset_last_cycle;

    // Transmitted bits of each offered word, for the symbol error rate
    bit                 track_tx;
    int                 tx_bits          [HISTORY][MAX_SYMBOLS];
    longint             ser_symbols;
    longint             ser_errors;
    longint             ser_skip_until;

    function new(gbk_cfg cfg, virtual gbk_lane_if lane, virtual gbk_apb_if bus);
      this.cfg   = cfg;
      this.lane  = lane;
      this.bus   = bus;
      log        = new(cfg.max_report);
      apb        = new(bus);
      adc        = new(lane, cfg);
      mon        = new(lane, bus);
      sb         = new(cfg, log);
      lat        = new(cfg, log);
      cov        = new();
      reset_left = 1 + $urandom_range(3);
    endfunction

    // Known inputs from time zero, with the block in reset
    function void init_signals();
      lane.rst_n     = 1'b0;
      lane.adc_valid = 1'b0;
      lane.adc_data  = '0;
      apb.drive_idle();
    endfunction

    // Drive a falling reset edge 1 ps after time zero. PREADY is cleared at
    // once by the reset, and a design started two-state from a random state
    // sees no edge in a reset that is low from time zero.
    task start();
      init_signals();
      lane.rst_n = 1'b1;
      #1 lane.rst_n = 1'b0;
      fork
        drive_loop();
        monitor_loop();
      join_none
    endtask

    // Falling edge: reset first, so the agents see this cycle's reset
    task drive_loop();
      forever begin
        @(negedge lane.clk);
        if (reset_left > 0) begin
          lane.rst_n = 1'b0;
          reset_left--;
        end else begin
          lane.rst_n = 1'b1;
        end
        apb.step();
        adc.step(!lane.rst_n || lat.soft_force);
        if (track_tx) begin
          for (int n = 0; n < cfg.symbols; n++) tx_bits[cycle%HISTORY][n] = gbk_chan_tx_bits(n);
        end
      end
    endtask

    // Rising edge: check the cycle that ended, then step the model
    task monitor_loop();
      bit soft_before;
      int flight;
      forever begin
        @(lane.mon_cb);
        last = mon.capture(cycle);
        check_bus(last);
        reset_before = last.rst_n !== 1'b1;
        if (reset_before) reset_last_cycle = cycle;
        if (cycle >= cfg.trace_from && cycle <= cfg.trace_to) trace(last);
        sb.check_outputs(last);
        soft_before = lat.soft_bit;
        flight      = lat.in_flight(cycle - 1);
        lat.on_cycle(last, sb.exp_word_cycle, sb.exp_valid);
        if (track_tx) count_symbol_errors(last);
        cov.on_cycle(last, cfg, sb.expected_saturation(), flight, soft_before);
        if (last.psel && last.penable && last.pready === 1'b1) begin
          if (!apb.in_access())
            log.error($sformatf("cycle %0d: access completed outside the agent", cycle));
          if (apb.in_access() && apb.current.first_out) check_first_out(cycle - 1);
          apb.complete(last.prdata, last.pslverr === 1'b1, cycle);
          if (cfg.verbose)
            $display(
                "cycle %0d: %s 0x%04h wdata %h strb %b rdata %h pslverr %b",
                cycle,
                last.pwrite ? "write" : "read ",
                last.paddr,
                last.pwdata,
                last.pstrb,
                last.prdata,
                last.pslverr
            );
        end
        sb.advance(last);
        cycle++;
        if (cycle > cfg.max_cycles) begin
          log.error($sformatf("watchdog: %0d cycles without the end of the test", cycle));
          finish();
        end
      end
    endtask

    function void trace(const ref cycle_sample_t s);
      bit [MAX_INTERLEAVES-1:0] clipped;
      for (int f = 0; f < cfg.symbols; f++)
      if (s.adc_data[6*f+:6] == 0 || s.adc_data[6*f+:6] == 63) clipped[f/2] = 1'b1;
      $display("trace %0d: rst_n %b valid %b clip %h | sym_valid %b/%0d irq %b/%0d pi %0d/%0d",
               s.cycle, s.rst_n, s.adc_valid, clipped, s.sym_valid, sb.exp_valid, s.irq,
               sb.exp_irq, s.pi_code, sb.exp_pi);
    endfunction

    // PREADY is low in every reset cycle and in the first cycle after the
    // reset, and high in every other cycle
    function void check_bus(const ref cycle_sample_t s);
      log.checks++;
      if (s.rst_n !== 1'b1) begin
        if (s.pready !== 1'b0)
          log.error($sformatf("cycle %0d: o_pready %b during hard reset", s.cycle, s.pready));
      end else if (reset_before) begin
        if (s.pready !== 1'b0)
          log.error($sformatf(
                    "cycle %0d: o_pready %b in the first cycle after hard reset", s.cycle, s.pready
                    ));
      end else if (s.pready !== 1'b1) begin
        log.error($sformatf("cycle %0d: o_pready %b outside reset", s.cycle, s.pready));
      end else if (s.psel && s.penable) begin
        if ($isunknown(s.pslverr) || (!s.pwrite && $isunknown(s.prdata)))
          log.error($sformatf("cycle %0d: unknown PRDATA or PSLVERR", s.cycle));
      end
    endfunction

    // An access queued by post_soft_release must have its setup phase in the
    // first cycle out of soft reset, or it checks nothing of that cycle
    function void check_first_out(longint setup);
      log.checks++;
      if (lat.in_reset[setup%HISTORY] || !lat.in_reset[(setup-1)%HISTORY])
        log.error($sformatf(
                  "cycle %0d: access after the soft reset release set up in cycle %0d, %s",
                  cycle,
                  setup,
                  lat.in_reset[setup%HISTORY] ? "with soft reset still in force" :
                      "not the first cycle out of soft reset"
                  ));
    endfunction

    function void count_symbol_errors(const ref cycle_sample_t s);
      longint src = s.cycle - cfg.latency;
      if (s.sym_valid !== 1'b1 || src < ser_skip_until) return;
      for (int n = 0; n < cfg.symbols; n++) begin
        ser_symbols++;
        if (s.sym_data[2*n+:2] !== 2'(tx_bits[src%HISTORY][n])) begin
          ser_errors++;
          if (cfg.verbose && ser_errors <= 40)
            $display(
                "channel: word of cycle %0d symbol %0d: %0d, sent %0d",
                src,
                n,
                s.sym_data[2*n+:2],
                tx_bits[src%HISTORY][n]
            );
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Controls for the tests
    // -------------------------------------------------------------------------
    task wait_cycles(int count);
      repeat (count) @(posedge lane.clk);
    endtask

    task hard_reset(int cycles);
      reset_left = cycles;
      @(posedge lane.clk);
      while (reset_left > 0) @(posedge lane.clk);
    endtask

    task wait_reset_done();
      while (reset_left > 0 || lane.rst_n !== 1'b1) @(posedge lane.clk);
    endtask

    // First cycle in which a CTRL.SOFT_RESET write completed in cycle `done`
    // has come into force, or has ended soft reset
    function longint soft_reset_turn(longint done);
      return done + SOFT_RESET_STAGES + 1;
    endfunction

    // CTRL write of the soft reset bit, returning its completion cycle
    task write_soft_reset(bit value, output longint done, input int idle = -1);
      gbk_apb_item item = apb.post(1'b1, ADDR_CTRL, 32'(value), 4'hF, idle);
      apb.wait_done(item);
      done = item.done_cycle;
    endtask

    // Returns once a read posted now is set up in cycle `target` or later
    task wait_until(longint target);
      while (cycle < target) @(posedge lane.clk);
    endtask

    // Soft reset release with an access set up in the first cycle out of it
    function gbk_apb_item post_soft_release(bit [15:0] addr, int idle = -1);
      gbk_apb_item item;
      void'(apb.post(1'b1, ADDR_CTRL, 32'h0, 4'hF, idle));
      item           = apb.post(1'b0, addr, 0, 4'h0, SOFT_RESET_STAGES);
      item.first_out = 1'b1;
      return item;
    endfunction

    // Stop traffic and let every word in flight come out
    task drain();
      apb.wait_all();
      adc.force_valid = 0;
      wait_cycles(cfg.latency + 4);
      adc.force_valid = -1;
    endtask

    function void finish();
      if (lat.delivered_words != lat.expected_words)
        log.error($sformatf(
                  "%0d words delivered, %0d expected", lat.delivered_words, lat.expected_words));
      if (sb.words_compared == 0) log.error("no output word was compared");
      $display(
          "summary: %0d cycles, %0d words offered, %0d compared, %0d symbol errors, %0d APB reads",
          cycle, adc.words_offered, sb.words_compared, sb.symbol_errors, sb.apb_reads);
      $display("coverage: commit %.1f%%, gap %.1f%%, reset %.1f%%, event %.1f%%",
               cov.cg_commit.get_coverage(), cov.cg_gap.get_coverage(),
               cov.cg_reset.get_coverage(), cov.cg_event.get_coverage());
      if (lat.checked_words > 0)
        $display("summary: %0d words checked as slices of their input", lat.checked_words);
      if (log.errors == 0) begin
        $display("TEST PASSED: %s checks=%0d", cfg.run_name, log.checks);
        $finish;
      end else begin
        $display("TEST FAILED: %s errors=%0d", cfg.run_name, log.errors);
        $fatal(1, "%s failed", cfg.run_name);
      end
    endfunction
  endclass

endpackage
