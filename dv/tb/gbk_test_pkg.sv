// =============================================================================
// gbk_test_pkg.sv : directed and random tests of the main path
// =============================================================================

package gbk_test_pkg;
  import gbk_pkg::*;
  import gbk_tb_pkg::*;

  // ===========================================================================
  // Coefficient set
  // ===========================================================================
  class gbk_coef_set;
    typedef enum int {
      TAPS_SMALL,
      TAPS_WIDE,
      TAPS_SATURATING,
      TAPS_UNIT
    } taps_e;

    rand int    cursor;
    rand taps_e taps_style;
    rand int    dfe_tap;
    rand bit    precode;
    rand bit    thresh_prog;
    rand bit    mlse_en;
    rand bit    ordered_levels;

    int         tap            [  FFE_TAPS];
    int         level          [    LEVELS];
    int         thresh         [THRESHOLDS];
    int         alpha;

    constraint c_cursor {cursor inside {[0 : 11]};}
    constraint c_style {
      taps_style dist {
        TAPS_SMALL      := 4,
        TAPS_WIDE       := 3,
        TAPS_SATURATING := 2,
        TAPS_UNIT       := 1
      };
    }
    constraint c_dfe {
      dfe_tap dist {
        [ -16 :  16] := 6,
        [ -64 :  63] := 3,
        [-128 : 127] := 1
      };
    }
    constraint c_levels {
      ordered_levels dist {
        1 := 4,
        0 := 1
      };
    }

    // Payloads filled here, not by constraints, to suit Verilator
    function void post_randomize();
      int main_tap;
      for (int k = 0; k < FFE_TAPS; k++) begin
        case (taps_style)
          TAPS_SMALL: tap[k] = $urandom_range(24) - 12;
          TAPS_WIDE: tap[k] = $urandom_range(127) - 64;
          TAPS_SATURATING:
          tap[k] = $urandom_range(1) ? 60 + $urandom_range(67) : -128 + $urandom_range(68);
          default: tap[k] = 0;
        endcase
      end
      case (taps_style)
        TAPS_SMALL:      main_tap = 40 + $urandom_range(50);
        TAPS_SATURATING: main_tap = $urandom_range(1) ? 127 : -128;
        TAPS_UNIT:       main_tap = 64;
        default:         main_tap = tap[cursor];
      endcase
      tap[cursor] = main_tap;

      if (ordered_levels) begin
        int step = 20 + $urandom_range(50);
        level[0] = -((3 * step) / 2) - 2 + $urandom_range(4);
        for (int i = 1; i < LEVELS; i++) level[i] = level[i-1] + step - 4 + $urandom_range(8);
        for (int i = 0; i < LEVELS; i++) level[i] = clamp8(level[i]);
      end else begin
        for (int i = 0; i < LEVELS; i++) level[i] = $urandom_range(255) - 128;
      end
      for (int i = 0; i < THRESHOLDS; i++) thresh[i] = $urandom_range(255) - 128;
      if (ordered_levels) thresh.sort();
      alpha = $urandom_range(255) - 128;
    endfunction

    static function int clamp8(int value);
      return value > 127 ? 127 : value < -128 ? -128 : value;
    endfunction

    // Set whose FFE output equals its input sample, at any cursor
    function void make_unit(int position);
      cursor = position;
      foreach (tap[k]) tap[k] = 0;
      tap[position] = 64;
    endfunction

    function bit [31:0] levels_word();
      return {8'(level[3]), 8'(level[2]), 8'(level[1]), 8'(level[0])};
    endfunction

    function bit [31:0] thresh_word();
      return {8'h00, 8'(thresh[2]), 8'(thresh[1]), 8'(thresh[0])};
    endfunction

    function bit [31:0] mode_word();
      return {29'd0, thresh_prog, mlse_en, precode};
    endfunction

    // The groups of a commit taken from another set
    function void take_groups(gbk_coef_set from, bit [4:0] groups);
      if (groups[GROUP_FFE]) begin
        tap    = from.tap;
        cursor = from.cursor;
      end
      if (groups[GROUP_DFE]) dfe_tap = from.dfe_tap;
      if (groups[GROUP_SLICER]) begin
        level  = from.level;
        thresh = from.thresh;
      end
      if (groups[GROUP_MLSE]) alpha = from.alpha;
      if (groups[GROUP_MODE]) begin
        precode     = from.precode;
        mlse_en     = from.mlse_en;
        thresh_prog = from.thresh_prog;
      end
    endfunction
  endclass

  // ===========================================================================
  // Base test
  // ===========================================================================
  class gbk_test;
    gbk_env env;
    gbk_cfg cfg;

    function new(gbk_env env);
      this.env = env;
      this.cfg = env.cfg;
    endfunction

    virtual function void configure();
    endfunction

    virtual task body();
    endtask

    task run();
      configure();
      env.start();
      env.wait_reset_done();
      body();
      env.drain();
      env.finish();
    endtask

    // ADC word of one level near the top or the bottom of the range, for runs
    // of one level
    function bit [MAX_SYMBOLS*ADC_BITS-1:0] level_word(bit high);
      bit [MAX_SYMBOLS*ADC_BITS-1:0] word;
      int code = high ? 56 + $urandom_range(4) : 3 + $urandom_range(4);
      for (int f = 0; f < cfg.symbols; f++) word[6*f+:6] = 6'(code);
      return word;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, int idle = -1);
      env.apb.write(addr, data, strb, idle);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      bit slverr;
      env.apb.read(addr, data, slverr);
    endtask

    // Read whose value is checked by the scoreboard only
    function void post_read(bit [15:0] addr, int idle = -1);
      void'(env.apb.post(1'b0, addr, 0, 4'h0, idle));
    endfunction

    function void post_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                             int idle = -1);
      void'(env.apb.post(1'b1, addr, data, strb, idle));
    endfunction

    // Independent check of a value given by the datasheet
    task expect_read(bit [15:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      read(addr, data);
      env.log.checks++;
      if (data !== expected)
        env.log.error($sformatf("%s: read 0x%04h = %h, datasheet %h", what, addr, data, expected));
    endtask

    // Shadow writes of the named groups, queued without waiting
    function void post_set(gbk_coef_set set, bit [4:0] groups, int idle = -1);
      if (groups[GROUP_FFE]) begin
        for (int k = 0; k < FFE_TAPS; k++)
        post_write(ADDR_FFE_TAP + 16'(4 * k), 32'(8'(set.tap[k])), 4'hF, idle);
        post_write(ADDR_FFE_CURSOR, 32'(set.cursor), 4'hF, idle);
      end
      if (groups[GROUP_DFE]) post_write(ADDR_DFE_TAP, 32'(8'(set.dfe_tap)), 4'hF, idle);
      if (groups[GROUP_SLICER]) begin
        post_write(ADDR_LEVELS, set.levels_word(), 4'hF, idle);
        post_write(ADDR_THRESH, set.thresh_word(), 4'hF, idle);
      end
      if (groups[GROUP_MLSE]) post_write(ADDR_ALPHA, 32'(8'(set.alpha)), 4'hF, idle);
      if (groups[GROUP_MODE]) post_write(ADDR_MODE, set.mode_word(), 4'hF, idle);
    endfunction

    task program_set(gbk_coef_set set, bit [4:0] groups, bit do_commit = 1'b1);
      post_set(set, groups);
      if (do_commit) post_write(ADDR_COMMIT, 32'(groups));
      env.apb.wait_all();
    endtask

    function gbk_coef_set random_set();
      gbk_coef_set set = new();
      if (!set.randomize()) env.log.error("coefficient set did not randomize");
      return set;
    endfunction

    task read_active();
      for (int k = 0; k < FFE_TAPS; k++) post_read(ADDR_ACT_FFE_TAP + 16'(4 * k));
      post_read(ADDR_ACT_FFE_CURSOR);
      post_read(ADDR_ACT_DFE_TAP);
      post_read(ADDR_ACT_LEVELS);
      post_read(ADDR_ACT_THRESH);
      post_read(ADDR_ACT_ALPHA);
      post_read(ADDR_ACT_MODE);
      post_read(ADDR_SET_ID);
      env.apb.wait_all();
    endtask

    task write_residues(int style);
      for (int k = 0; k < cfg.interleaves; k++) begin
        int ro, rg;
        case (style)
          0: begin
            ro = 0;
            rg = 0;
          end
          1: begin
            ro = $urandom_range(255) - 128;
            rg = $urandom_range(255) - 128;
          end
          default: begin
            ro = $urandom_range(1) ? 127 : -128;
            rg = $urandom_range(1) ? 127 : -128;
          end
        endcase
        post_write(ADDR_RES + 16'(4 * k), {8'd0, 8'(rg), 8'd0, 8'(ro)});
      end
      env.apb.wait_all();
    endtask

    task write_trims();
      for (int k = 0; k < cfg.interleaves; k++)
        post_write(ADDR_TRIM + 16'(4 * k), {
                   10'd0, 6'($urandom), 2'd0, 6'($urandom), 2'd0, 6'($urandom)});
      env.apb.wait_all();
    endtask

    task run_words(int count);
      longint target = env.adc.words_offered + count;
      while (env.adc.words_offered < target) @(posedge env.lane.clk);
    endtask
  endclass

  // ===========================================================================
  // Smoke
  // ===========================================================================
  class gbk_smoke_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      gbk_coef_set set;
      expect_read(ADDR_ID, ID_VALUE, "ID");
      expect_read(ADDR_CAP, {16'(cfg.symbols), 14'd0, 1'(cfg.has_monitor), 1'(cfg.has_mlse)},
                  "CAP");
      run_words(cfg.words / 4);
      set = random_set();
      program_set(set, 5'h1F);
      read_active();
      run_words(cfg.words / 4);
      set = random_set();
      program_set(set, 5'h1F);
      run_words(cfg.words / 2);
    endtask
  endclass

  // ===========================================================================
  // Bit-exact main path over cursors, taps, precoder and thresholds
  // ===========================================================================
  class gbk_datapath_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int segments = 2 * FFE_TAPS;
      for (int seg = 0; seg < segments; seg++) begin
        gbk_coef_set set = random_set();
        set.cursor = seg % FFE_TAPS;
        set.post_randomize();
        set.precode     = seg / FFE_TAPS;
        set.thresh_prog = seg % 2;
        env.adc.source  = seg % 3 == 2 ? SRC_FULLSCALE : SRC_UNIFORM;
        if (seg % 4 == 3) write_residues(1);
        if (seg % 8 == 7) write_residues(0);
        program_set(set, 5'h1F);
        run_words(cfg.words / segments);
      end
    endtask
  endclass

  // ===========================================================================
  // Fixed latency across sets and valid gaps
  // ===========================================================================
  class gbk_latency_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int per_step = cfg.words / (2 * FFE_TAPS);
      if (per_step < 8) per_step = 8;

      // Unit main tap at every cursor, checked as slices of the input. The
      // reset set is an equalizer, so the check starts once the first unit
      // set, with no DFE tap, has reached the output.
      env.adc.gap_pct = 25;
      env.adc.gap_max = 6;
      for (int p = 0; p < FFE_TAPS; p++) begin
        gbk_coef_set set = new();
        set.make_unit(p);
        program_set(set, 5'b00011);
        if (p == 0) begin
          run_words(32);
          env.lat.passthrough = 1'b1;
        end
        run_words(per_step);
      end
      env.lat.passthrough = 1'b0;

      // Random sets, precoder and longer gaps
      env.adc.gap_max = 12;
      for (int p = 0; p < FFE_TAPS; p++) begin
        gbk_coef_set set = random_set();
        set.cursor = FFE_TAPS - 1 - p;
        set.post_randomize();
        set.precode    = p[0];
        env.adc.source = p % 3 == 0 ? SRC_FULLSCALE : SRC_UNIFORM;
        program_set(set, 5'h1F);
        run_words(per_step);
      end
    endtask
  endclass

  // ===========================================================================
  // Commits during traffic
  // ===========================================================================
  class gbk_commit_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 40;
      if (rounds < 10) rounds = 10;
      env.adc.gap_pct = 5;
      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = random_set();
        bit [4:0] first = 5'($urandom_range(1, 31));
        bit [4:0] second = ~first;
        post_set(set, 5'h1F);
        env.apb.wait_all();
        case (round % 5)
          0: post_write(ADDR_COMMIT, 32'(first));
          1: begin
            // Two commits two cycles apart
            post_write(ADDR_COMMIT, 32'(first));
            post_write(ADDR_COMMIT, 32'(second), 4'hF, 0);
          end
          2: begin
            // Commit, shadow write, commit, with no idle cycle
            post_write(ADDR_COMMIT, 32'(first));
            post_write(ADDR_FFE_TAP + 16'(4 * set.cursor), 32'($urandom_range(255)), 4'hF, 0);
            post_write(ADDR_DFE_TAP, 32'($urandom_range(255)), 4'hF, 0);
            post_write(ADDR_MODE, 32'($urandom_range(7)), 4'hF, 0);
            post_write(ADDR_COMMIT, 32'h1F, 4'hF, 0);
          end
          3: begin
            // Three back to back, one empty, then the read of SET_ID
            post_write(ADDR_COMMIT, 32'(first), 4'hF, 0);
            post_write(ADDR_COMMIT, 32'h0, 4'hF, 0);
            post_write(ADDR_COMMIT, 32'(second), 4'hF, 0);
            post_read(ADDR_SET_ID, 0);
          end
          default: begin
            // Strobe without byte 0 commits nothing
            post_write(ADDR_COMMIT, 32'h1F, 4'b1110);
            post_write(ADDR_COMMIT, 32'(first), 4'hF, 0);
          end
        endcase
        env.apb.wait_all();
        if (round % 3 == 0) read_active();
        run_words(1 + $urandom_range(30));
      end
    endtask
  endclass

  // ===========================================================================
  // Hard reset in traffic
  // ===========================================================================
  class gbk_reset_hard_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 150;
      bit held = $test$plusargs("HELD_ACCESS");
      if (rounds < 6) rounds = 6;
      env.adc.gap_pct = 10;
      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = random_set();
        program_set(set, 5'h1F);
        write_trims();
        write_residues(1);
        run_words(20 + $urandom_range(60));

        if (held) begin
          // Access phase held through the reset
          void'(env.apb.post(1'b0, ADDR_ACT_LEVELS, 0, 4'h0, 0));
          while (env.apb.phase != gbk_apb_agent::PHASE_SETUP) @(posedge env.lane.clk);
          env.reset_left = 1 + $urandom_range(4);
          env.apb.wait_all();
        end else begin
          // Setup phase in the first cycle after the reset
          env.apb.hold_in_reset = 1'b1;
          env.reset_left = 1 + $urandom_range(4);
          @(posedge env.lane.clk);
          post_read(ADDR_SET_ID, 0);
          env.apb.wait_all();
          env.apb.hold_in_reset = 1'b0;
        end

        expect_read(ADDR_SET_ID, 0, "SET_ID after hard reset");
        expect_read(ADDR_ACT_FFE_CURSOR, 32'(RESET_CURSOR), "ACT_FFE_CURSOR after hard reset");
        expect_read(ADDR_ACT_LEVELS, 32'h6020E0A0, "ACT_LEVELS after hard reset");
        expect_read(ADDR_TRIM, 0, "TRIM[0] after hard reset");
        expect_read(ADDR_RES + 16'(4 * (cfg.interleaves - 1)), 0, "RES[I-1] after hard reset");
        run_words(20 + $urandom_range(40));
      end
    endtask
  endclass

  // ===========================================================================
  // Soft reset in traffic
  // ===========================================================================
  class gbk_reset_soft_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 150;
      if (rounds < 6) rounds = 6;
      env.adc.gap_pct = 10;
      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = random_set();
        program_set(set, 5'h1F);
        write_trims();
        write_residues(1);
        run_words(20 + $urandom_range(60));

        write(ADDR_CTRL, 32'h1);
        post_read(ADDR_STATUS);
        if (round % 2 == 0) begin
          // Commit while the soft reset is in force
          set = random_set();
          program_set(set, 5'($urandom_range(1, 31)));
        end
        env.wait_cycles($urandom_range(cfg.latency + 4));
        for (int k = 0; k < cfg.interleaves; k += 1 + cfg.interleaves / 4) begin
          post_read(ADDR_TRIM + 16'(4 * k));
          post_read(ADDR_RES + 16'(4 * k));
        end
        read_active();

        // Release, then an access in the first cycle out of soft reset
        post_write(ADDR_CTRL, 32'h0);
        post_read(ADDR_STATUS, 2);
        env.apb.wait_all();
        run_words(20 + $urandom_range(40));
      end
    endtask
  endclass

  // ===========================================================================
  // Bubbles, clipping, saturation and residue extremes
  // ===========================================================================
  class gbk_bubble_clip_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int per_phase = cfg.words / 4;
      gbk_coef_set set;

      // Gaps of every length next to valid words
      env.adc.gap_pct = 40;
      env.adc.gap_max = 12;
      set = random_set();
      program_set(set, 5'h1F);
      run_words(per_phase);

      // One interleave at full scale, interrupt enabled
      env.adc.gap_pct         = 15;
      env.adc.gap_max         = 3;
      env.adc.source          = SRC_CLIP;
      env.adc.clip_interleave = $urandom_range(cfg.interleaves - 1);
      write(ADDR_IRQ_ENABLE, 32'h1FF);
      for (int round = 0; round < 6; round++) begin
        run_words(per_phase / 6);
        post_read(ADDR_CLIP);
        if (cfg.interleaves > 32) post_read(ADDR_CLIP + 16'd4);
        post_read(ADDR_IRQ_STATUS);

        // Clear with a strobe pattern, then with all strobes
        post_write(ADDR_CLIP, 32'hFFFF_FFFF, 4'($urandom));
        post_write(ADDR_IRQ_STATUS, 32'h1FF, 4'($urandom));
        post_read(ADDR_CLIP, 0);
        post_read(ADDR_IRQ_STATUS, 0);
        env.adc.clip_pct = round < 3 ? 50 : 0;
        post_write(ADDR_CLIP, 32'hFFFF_FFFF);
        if (cfg.interleaves > 32) post_write(ADDR_CLIP + 16'd4, 32'hFFFF_FFFF);
        post_write(ADDR_IRQ_STATUS, 32'h1FF);
        post_read(ADDR_IRQ_STATUS);
        env.apb.wait_all();
        if (round == 4) write(ADDR_IRQ_ENABLE, 32'h0);
      end
      env.adc.clip_pct = 50;

      // FFE output at the rails
      env.adc.source = SRC_FULLSCALE;
      set = random_set();
      set.taps_style = gbk_coef_set::TAPS_SATURATING;
      set.post_randomize();
      program_set(set, 5'h1F);
      run_words(per_phase / 2);

      // Residues at the ends of their range
      write_residues(2);
      set.taps_style = gbk_coef_set::TAPS_SMALL;
      set.post_randomize();
      program_set(set, 5'h1F);
      run_words(per_phase / 2);
      for (int k = 0; k < cfg.interleaves; k++) post_read(ADDR_RES + 16'(4 * k));
      env.apb.wait_all();
    endtask
  endclass

  // ===========================================================================
  // Register map
  // ===========================================================================
  class gbk_regs_test extends gbk_test;
    bit [15:0] mapped[$];

    localparam int ACCESS_FIRST = 0, SETUP_IN_RESET = 1, ACCESS_AFTER = 2, SOFT_AFTER = 3;
    localparam int RESET_CASES = 4;
    int case_count[RESET_CASES][2];

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Reset value and mapping as the datasheet gives them
    function bit datasheet_reset(bit [15:0] addr, output bit [31:0] value);
      bit mon = cfg.has_monitor != 0;
      value = 0;
      if (addr >= ADDR_FFE_TAP && addr < ADDR_FFE_TAP + 48 && addr[1:0] == 0) begin
        value = addr == ADDR_FFE_TAP + 8 ? 32'h50 :
                addr == ADDR_FFE_TAP + 4 || addr == ADDR_FFE_TAP + 12 ? 32'hF8 : 0;
        return 1;
      end
      if (addr >= ADDR_ACT_FFE_TAP && addr < ADDR_ACT_FFE_TAP + 48 && addr[1:0] == 0) begin
        value = addr == ADDR_ACT_FFE_TAP + 8 ? 32'h50 :
                addr == ADDR_ACT_FFE_TAP + 4 || addr == ADDR_ACT_FFE_TAP + 12 ? 32'hF8 : 0;
        return 1;
      end
      if (addr >= ADDR_TRIM && addr < ADDR_TRIM + 16'(4 * cfg.interleaves)) return 1;
      if (addr >= ADDR_RES && addr < ADDR_RES + 16'(4 * cfg.interleaves)) return 1;
      if (addr >= ADDR_MON_HIST && addr < ADDR_MON_HIST + 16'(4 * 16 * LEVELS)) return 1;
      if (addr >= ADDR_SEQ_TIMEOUT && addr < ADDR_SEQ_TIMEOUT + 16'(4 * SEQ_PHASES)) begin
        int phase = (addr - ADDR_SEQ_TIMEOUT) / 4;
        value = phase == 0 ? 32'h1E00 : phase == 1 ? 32'h2200 : phase == 2 ? 32'hC000 :
            phase == 3 ? 32'h1100 : 32'h1_0000;
        return 1;
      end
      case (addr)
        ADDR_ID: value = ID_VALUE;
        ADDR_CAP: value = {16'(cfg.symbols), 14'd0, 1'(cfg.has_monitor), 1'(cfg.has_mlse)};
        ADDR_FFE_CURSOR: value = 2;
        ADDR_LEVELS: value = 32'h6020_E0A0;
        ADDR_THRESH: value = 32'h0040_00C0;
        ADDR_ACT_FFE_CURSOR: value = 2;
        ADDR_ACT_LEVELS: value = 32'h6020_E0A0;
        ADDR_ACT_THRESH: value = 32'h0040_00C0;
        ADDR_DFE_TAP, ADDR_ACT_DFE_TAP: value = 32'h09;
        ADDR_CAL_CTRL: value = 32'h10;
        ADDR_CAL_WINDOW: value = 32'h8C;
        ADDR_CAL_GAIN: value = 32'h233;
        ADDR_CAL_FLOOR: value = 32'h5000_6000;
        ADDR_CAL_STATUS + 16'h04: value = 32'h0401;
        ADDR_CAL_STATUS + 16'h08: value = 32'h0030_A080;
        ADDR_CDR_CTRL: value = 32'hA40E;
        ADDR_CDR_LOCK: value = 32'h02FF_0080;
        16'h0318: value = 32'h0000_0C45;
        16'h031C: value = 32'h0080_0040;
        ADDR_CDR_FD: value = 32'h0C45;
        ADDR_CDR_SETTLE: value = 32'h0080_0040;
        ADDR_ADAPT_CTRL: value = 32'h640;
        ADDR_ADAPT_STEP: value = 32'h2222;
        ADDR_ADAPT_FLOOR: value = 32'(cfg.symbols / 8);
        ADDR_ADAPT_GEAR: value = 32'h0;
        ADDR_ADAPT_SETTLE: value = 32'h0007_0200;
        ADDR_ADAPT_HOLDS: value = 32'hF;
        ADDR_ADAPT_BURST: value = 32'h6666;
        ADDR_ADAPT_HOLD: value = 32'h8888;
        ADDR_MON_CTRL: value = mon ? 32'hA00 : 0;
        ADDR_MON_LOL: value = mon ? 32'hFFFF_FFFF : 0;
        ADDR_CLIP: value = 0;
        ADDR_CLIP + 16'd4: return cfg.interleaves > 32;
        ADDR_CTRL, ADDR_COMMIT, ADDR_SET_ID, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
        ADDR_ALPHA, ADDR_MODE, ADDR_ACT_ALPHA, ADDR_ACT_MODE,
        ADDR_CAL_STATUS, ADDR_PI_CODE, ADDR_CDR_PHASE, ADDR_CDR_FREQ, ADDR_CDR_STATUS,
        ADDR_ADAPT_STATUS, ADDR_ADAPT_TRACK, ADDR_ADAPT_PHASE, ADDR_MON_MSE, ADDR_MON_STATUS, ADDR_MON_BITS_LO,
        ADDR_MON_BITS_HI, ADDR_MON_BERR_LO, ADDR_MON_BERR_HI, ADDR_MON_SERR_LO,
        ADDR_MON_SERR_HI, ADDR_SEQ_CTRL, ADDR_SEQ_STATUS:
        value = 0;
        default: return 0;
      endcase
      return 1;
    endfunction

    function void build_map();
      bit [31:0] value;
      mapped.delete();
      for (int a = 0; a < 16'h1300; a += 4)
      if (datasheet_reset(16'(a), value)) mapped.push_back(16'(a));
    endfunction

    task check_reset_values(string when);
      foreach (mapped[i]) begin
        bit [31:0] value;
        void'(datasheet_reset(mapped[i], value));
        expect_read(mapped[i], value, when);
      end
    endtask

    // Registers that software may change without starting a loop
    function bit safe_to_write(bit [15:0] addr);
      if (addr == ADDR_CTRL || addr == ADDR_CAL_CTRL || addr == ADDR_CDR_CTRL ||
          addr == ADDR_ADAPT_CTRL || addr == ADDR_MON_CTRL || addr == ADDR_SEQ_CTRL)
        return 0;
      return 1;
    endfunction

    function void configure();
      env.adc.force_valid = 0;
    endfunction

    static function string case_name(int kind);
      case (kind)
        ACCESS_FIRST:   return "access phase in the first reset cycle";
        SETUP_IN_RESET: return "setup phase in a reset cycle";
        ACCESS_AFTER:   return "access phase in the first cycle after reset";
        default:        return "access after a soft reset";
      endcase
    endfunction

    static function bit [31:0] merge(bit [31:0] base, bit [31:0] data, bit [3:0] strb);
      merge = base;
      for (int b = 0; b < 4; b++) if (strb[b]) merge[8*b+:8] = data[8*b+:8];
    endfunction

    // One access against a hard or soft reset, completion cycle and result
    task reset_access(int kind, bit write_access, int pick);
      bit          [15:0] addr;
      bit          [31:0] reset_value;
      bit          [31:0] kept;
      bit          [31:0] base;
      bit          [31:0] wdata = $urandom;
      bit          [ 3:0] strb = 4'($urandom);
      int                 length = 1 + $urandom_range(3);
      longint             due;
      gbk_apb_item        item;
      gbk_apb_item        release_item;

      if (write_access) addr = ADDR_LEVELS;
      else begin
        case (pick % 4)
          0: addr = ADDR_ADAPT_FLOOR;
          1: addr = ADDR_LEVELS;
          2: addr = ADDR_CDR_LOCK;
          default: addr = ADDR_SEQ_TIMEOUT;
        endcase
      end
      void'(datasheet_reset(addr, reset_value));

      // Contents away from the reset value
      write(addr, ~reset_value & 32'h00FF_FF7F);
      read(addr, kept);
      env.log.checks++;
      if (kept === reset_value)
        env.log.error($sformatf("0x%04h still at its reset value %h before the reset", addr, kept));

      case (kind)
        ACCESS_FIRST: begin
          item = env.apb.post(write_access, addr, wdata, strb, 0);
          while (env.apb.phase != gbk_apb_agent::PHASE_SETUP) @(posedge env.lane.clk);
          env.reset_left = length;
        end
        SETUP_IN_RESET: begin
          length = 2 + $urandom_range(2);
          env.reset_left = length;
          item = env.apb.post(write_access, addr, wdata, strb, $urandom_range(length - 2));
        end
        ACCESS_AFTER: begin
          env.reset_left = length;
          item = env.apb.post(write_access, addr, wdata, strb, length - 1);
        end
        default: begin
          write(ADDR_CTRL, 32'h1);
          env.wait_cycles(length);
          release_item = env.apb.post(1'b1, ADDR_CTRL, 32'h0, 4'hF, -1);
          item = env.apb.post(write_access, addr, wdata, strb, 2);
        end
      endcase
      env.apb.wait_done(item);

      // Completion cycle, soft reset over three cycles after its release
      if (kind == SOFT_AFTER) due = release_item.done_cycle + 4;
      else due = env.reset_last_cycle + 2;
      env.log.checks++;
      if (item.done_cycle != due)
        env.log.error($sformatf(
                      "%s %s of 0x%04h: completed in cycle %0d, expected %0d",
                      case_name(
                          kind
                      ),
                      write_access ? "write" : "read",
                      addr,
                      item.done_cycle,
                      due
                      ));

      // Response and contents
      base = kind == SOFT_AFTER ? kept : reset_value;
      env.log.checks++;
      if (write_access) begin
        if (item.slverr)
          env.log.error($sformatf("%s write of 0x%04h: PSLVERR", case_name(kind), addr));
        expect_read(addr, merge(base, wdata, strb), {case_name(kind), " write"});
      end else if (item.rdata !== base || item.slverr) begin
        env.log.error($sformatf(
                      "%s read of 0x%04h: %h, PSLVERR %b, datasheet %h",
                      case_name(
                          kind
                      ),
                      addr,
                      item.rdata,
                      item.slverr,
                      base
                      ));
      end
      case_count[kind][write_access]++;
      env.wait_reset_done();
    endtask

    task body();
      bit [31:0] saved    [$];
      bit [31:0] readback;
      bit [31:0] value;
      bit [15:0] probes   [$];
      bit        slverr;

      build_map();
      check_reset_values("reset value");

      // Unmapped addresses: error, zero data, no side effect
      probes = '{
          16'h0020,
          16'h003C,
          16'h0088,
          16'h00BC,
          16'h0108,
          16'h01FC,
          16'h0214,
          16'h02FC,
          16'h0320,
          16'h037C,
          16'h0390,
          16'h03FC,
          16'h0428,
          16'h04FC,
          16'h0608,
          16'h061C,
          16'h063C,
          16'h0700,
          16'h0FFC,
          16'h10FC,
          16'h11FC,
          16'h1208,
          16'h2000,
          16'h8000,
          16'hFFFC
      };
      probes.push_back(ADDR_TRIM + 16'(4 * cfg.interleaves));
      probes.push_back(ADDR_RES + 16'(4 * cfg.interleaves));
      probes.push_back(ADDR_RES + 16'(4 * cfg.interleaves) + 16'd3);
      if (cfg.interleaves <= 32) probes.push_back(ADDR_CLIP + 16'd4);
      foreach (mapped[i]) begin
        read(mapped[i], value);
        saved.push_back(value);
      end
      foreach (probes[i]) begin
        bit [31:0] data;
        if (datasheet_reset(probes[i] & 16'hFFFC, value)) continue;
        env.apb.read(probes[i], data, slverr);
        env.log.checks++;
        if (!slverr || data != 0)
          env.log.error($sformatf(
                        "read of unmapped 0x%04h: PSLVERR %b, data %h", probes[i], slverr, data));
        write(probes[i], $urandom, 4'hF);
        write(probes[i], 32'hFFFF_FFFF, 4'($urandom));
      end
      foreach (mapped[i]) begin
        read(mapped[i], readback);
        env.log.checks++;
        if (readback !== saved[i])
          env.log.error(
              $sformatf(
              "0x%04h changed from %h to %h after unmapped writes", mapped[i], saved[i], readback));
      end

      // Byte addresses with bits 1:0 set reach the same register
      expect_read(ADDR_ID + 16'd3, ID_VALUE, "ID at byte offset 3");
      expect_read(ADDR_LEVELS + 16'd1, 32'h6020_E0A0, "LEVELS at byte offset 1");

      // Read-only registers ignore writes
      foreach (mapped[i]) begin
        bit [31:0] pattern = $urandom;
        if (!safe_to_write(mapped[i])) continue;
        case (mapped[i])
          ADDR_ID, ADDR_CAP, ADDR_SET_ID, ADDR_STATUS, ADDR_ACT_FFE_CURSOR, ADDR_ACT_DFE_TAP,
          ADDR_ACT_LEVELS, ADDR_ACT_THRESH, ADDR_ACT_ALPHA, ADDR_ACT_MODE, ADDR_CDR_PHASE,
          ADDR_CDR_FREQ, ADDR_MON_MSE, ADDR_MON_STATUS, ADDR_SEQ_STATUS: begin
            write(mapped[i], pattern);
            read(mapped[i], readback);
            env.log.checks++;
            if (readback !== saved[i])
              env.log.error($sformatf(
                            "read-only 0x%04h changed to %h by a write", mapped[i], readback));
          end
          default: ;
        endcase
      end

      // Every writable register with random data and strobes, read back
      for (int pass = 0; pass < 3; pass++) begin
        foreach (mapped[i]) begin
          if (!safe_to_write(mapped[i])) continue;
          post_write(mapped[i], pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : $urandom,
                     pass == 2 ? 4'($urandom) : 4'hF);
          post_read(mapped[i]);
        end
        env.apb.wait_all();
      end

      // Enables, written and cleared again
      foreach (mapped[i]) begin
        if (safe_to_write(mapped[i]) || mapped[i] == ADDR_CTRL) continue;
        read(mapped[i], value);
        post_write(mapped[i], $urandom & 32'hFFFF_FFFE, 4'($urandom));
        post_read(mapped[i]);
        post_write(mapped[i], value);
        post_read(mapped[i]);
      end
      env.apb.wait_all();

      // Ranged fields keep to their range
      write(ADDR_FFE_CURSOR, 32'hF);
      expect_read(ADDR_FFE_CURSOR, 32'd11, "FFE_CURSOR written 15");
      write(ADDR_FFE_CURSOR, 32'hC);
      expect_read(ADDR_FFE_CURSOR, 32'd11, "FFE_CURSOR written 12");
      write(ADDR_CAL_WINDOW, 32'h00);
      expect_read(ADDR_CAL_WINDOW, 32'h48, "CAL_WINDOW written 0");
      write(ADDR_CAL_WINDOW, 32'hF9);
      expect_read(ADDR_CAL_WINDOW, 32'h99, "CAL_WINDOW written 0xF9");
      read(ADDR_ADAPT_CTRL, value);
      write(ADDR_ADAPT_CTRL, value & ~32'hF1);
      expect_read(ADDR_ADAPT_CTRL, (value & ~32'hF1) | 32'h30, "ADAPT_CTRL N_LOG2 written 0");
      write(ADDR_ADAPT_CTRL, value & ~32'h1);

      // Write-one-to-clear and single-cycle fields read zero
      write(ADDR_COMMIT, 32'h0);
      expect_read(ADDR_COMMIT, 0, "COMMIT reads zero");
      write(ADDR_IRQ_STATUS, 32'h1FF);
      expect_read(ADDR_IRQ_STATUS, 0, "IRQ_STATUS after clear");

      // A hard reset restores every reset value
      env.hard_reset(2);
      env.wait_reset_done();
      check_reset_values("reset value after hard reset");

      // Accesses around hard and soft resets, each case counted
      for (int round = 0; round < 8 * RESET_CASES; round++)
        reset_access(round % RESET_CASES, (round / RESET_CASES) % 2, round / (2 * RESET_CASES));
      foreach (case_count[kind, write_access]) begin
        $display("regs: %s %s around a reset, %0d runs", case_name(kind),
                 write_access ? "write" : "read", case_count[kind][write_access]);
        env.log.checks++;
        if (case_count[kind][write_access] == 0)
          env.log.error($sformatf(
                        "%s %s around a reset ran zero times",
                        case_name(
                            kind
                        ),
                        write_access ? "write" : "read"
                        ));
      end

      env.adc.force_valid = -1;
      run_words(50);
    endtask
  endclass

  // ===========================================================================
  // Channel-driven run with the twin's quantized coefficients
  // ===========================================================================
  class gbk_channel_test extends gbk_test;
    int    pi_code;
    int    precode;
    int    cursor;
    int    taps[FFE_TAPS];
    int    dfe_tap;
    real   amplitude;
    real   noise;
    real   jitter;

    function new(gbk_env env);
      super.new(env);
      amplitude = 20.0;
      noise     = 0.5;
      jitter    = 0.01;
      cursor    = -1;
    endfunction

    // Lines of "key value..." with # comments
    function bit load_case(string path);
      int    fd;
      string line;
      string key;
      int    seen;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        env.log.error($sformatf("case file %s cannot be read", path));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        int  value;
        int  index;
        real real_value;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "tap %d %d", index, value) == 2) begin
          if (index >= 0 && index < FFE_TAPS) taps[index] = value;
          seen++;
        end else if ($sscanf(line, "cursor %d", value) == 1) cursor = value;
        else if ($sscanf(line, "dfe %d", value) == 1) dfe_tap = value;
        else if ($sscanf(line, "pi_code %d", value) == 1) pi_code = value;
        else if ($sscanf(line, "precode %d", value) == 1) precode = value;
        else if ($sscanf(line, "amplitude %f", real_value) == 1) amplitude = real_value;
        else if ($sscanf(line, "noise %f", real_value) == 1) noise = real_value;
        else if ($sscanf(line, "jitter %f", real_value) == 1) jitter = real_value;
      end
      $fclose(fd);
      if (seen != FFE_TAPS || cursor < 0) begin
        env.log.error($sformatf("case file %s: %0d taps and cursor %0d", path, seen, cursor));
        return 0;
      end
      return 1;
    endfunction

    task body();
      gbk_coef_set set = new();
      if (!load_case(cfg.case_file)) return;
      void'($value$plusargs("PRECODE=%d", precode));

      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, jitter, 0.0, 0, precode);
      env.adc.source     = SRC_CHANNEL;
      env.adc.gap_pct    = 0;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;

      write(ADDR_PI_CODE, 32'(pi_code));
      set.cursor = cursor;
      foreach (taps[k]) set.tap[k] = taps[k];
      set.dfe_tap = dfe_tap;
      set.level = '{-96, -32, 32, 96};
      set.thresh = '{-64, 0, 64};
      set.alpha = 0;
      set.precode = precode[0];
      set.thresh_prog = 1'b0;
      set.mlse_en = 1'b0;
      program_set(set, 5'h1F);

      // Words offered before the set and the PI code settle are not scored
      env.ser_skip_until = env.cycle + 16;
      run_words(cfg.words);
      $display("channel: DUT symbol error rate %0d / %0d = %.3e", env.ser_errors, env.ser_symbols,
               env.ser_symbols > 0 ? real'(env.ser_errors) / real'(env.ser_symbols) : 0.0);
      if (env.ser_symbols == 0) env.log.error("channel: no symbol was scored against the channel");
    endtask
  endclass

  // ===========================================================================
  // Random mix
  // ===========================================================================
  class gbk_random_test extends gbk_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit [15:0] random_address();
      case ($urandom_range(
          9
      ))
        0:       return ADDR_FFE_TAP + 16'(4 * $urandom_range(FFE_TAPS - 1));
        1:       return ADDR_ACT_FFE_TAP + 16'(4 * $urandom_range(FFE_TAPS - 1));
        2:       return ADDR_TRIM + 16'(4 * $urandom_range(cfg.interleaves - 1));
        3:       return ADDR_RES + 16'(4 * $urandom_range(cfg.interleaves - 1));
        4:       return ADDR_CLIP;
        5:       return 16'($urandom_range(16'h0110)) & 16'hFFFC;
        6:       return ADDR_IRQ_STATUS;
        7:       return ADDR_IRQ_ENABLE;
        8:       return ADDR_PI_CODE;
        default: return 16'($urandom);
      endcase
    endfunction

    task body();
      int steps = cfg.words / 25;
      for (int step = 0; step < steps; step++) begin
        int choice = $urandom_range(99);
        env.adc.gap_pct = $urandom_range(3) == 0 ? 40 : 8;
        env.adc.gap_max = 1 + $urandom_range(10);
        case ($urandom_range(
            5
        ))
          0:       env.adc.source = SRC_FULLSCALE;
          1: begin
            env.adc.source          = SRC_CLIP;
            env.adc.clip_interleave = $urandom_range(cfg.interleaves - 1);
          end
          default: env.adc.source = SRC_UNIFORM;
        endcase

        if (choice < 30) begin
          gbk_coef_set set = random_set();
          post_set(set, 5'($urandom_range(31)), $urandom_range(1) ? 0 : -1);
          post_write(ADDR_COMMIT, 32'($urandom_range(31)), 4'($urandom | 1), $urandom_range(2));
          if ($urandom_range(1)) post_write(ADDR_COMMIT, 32'($urandom_range(31)), 4'hF, 0);
        end else if (choice < 55) begin
          repeat (1 + $urandom_range(
              8
          )) begin
            bit [15:0] addr = random_address();
            if (addr == ADDR_CTRL || addr[15:8] >= 8'h02 && addr[15:12] != 4'h1) addr = ADDR_SET_ID;
            if ($urandom_range(1)) post_read(addr, $urandom_range(2));
            else post_write(addr, $urandom, 4'($urandom), $urandom_range(2));
          end
        end else if (choice < 62) begin
          write(ADDR_CTRL, 32'h1);
          if ($urandom_range(1)) begin
            gbk_coef_set set = random_set();
            program_set(set, 5'($urandom_range(1, 31)));
          end
          env.wait_cycles($urandom_range(25));
          void'(env.post_soft_release(ADDR_SET_ID));
        end else if (choice < 67) begin
          env.hard_reset(1 + $urandom_range(3));
        end else if (choice < 75) begin
          write_residues($urandom_range(2));
        end else if (choice < 80) begin
          read_active();
        end
        env.apb.wait_all();
        run_words(5 + $urandom_range(30));
      end
    endtask
  endclass

  // ===========================================================================
  // Byte strobes on write-one-to-clear and command fields
  // ===========================================================================
  class gbk_strobe_w1c_test extends gbk_test;
    bit          [31:0] clip_expected   [2];
    bit          [ 8:0] irq_expected;
    int                 set_id_expected;
    gbk_coef_set        active;
    gbk_coef_set        shadow;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Codes 1 to 62 everywhere until a test step asks for a clip
    function void configure();
      env.adc.source      = SRC_CLIP;
      env.adc.clip_pct    = 0;
      env.adc.force_valid = 1;
    endfunction

    static function bit [31:0] lane_mask(bit [3:0] strb);
      bit [31:0] mask;
      for (int b = 0; b < 4; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
      return mask;
    endfunction

    function int clip_registers();
      return cfg.interleaves > 32 ? 2 : 1;
    endfunction

    // -------------------------------------------------------------------------
    // Sticky bits
    // -------------------------------------------------------------------------
    // One valid word per entry, clipped on that interleave only
    task offer_clips(int interleaves[$]);
      foreach (interleaves[i]) begin
        env.adc.clip_interleave = interleaves[i];
        env.adc.clip_pct        = 100;
        @(posedge env.lane.clk);
        clip_expected[interleaves[i]/32][interleaves[i]%32] = 1'b1;
        irq_expected[IRQ_CLIP] = 1'b1;
      end
      env.adc.clip_pct = 0;

      // Reads see the last bit from a setup phase two cycles after its word
      @(posedge env.lane.clk);
    endtask

    // An interleave in every byte lane of CLIP[index], and a few at random
    function void pick_interleaves(int index, int round, output int picked[$]);
      int first = 32 * index;
      int last = (cfg.interleaves < first + 32 ? cfg.interleaves : first + 32) - 1;
      picked.delete();
      for (int b = 0; b < 4; b++) begin
        int k = first + 8 * b + (round + b) % 8;
        if (k <= last) picked.push_back(k);
      end
      repeat (1 + $urandom_range(2)) picked.push_back($urandom_range(last, first));
    endfunction

    task clear(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, int idle = -1);
      bit [31:0] cleared = data & lane_mask(strb);
      write(addr, data, strb, idle);
      case (addr)
        ADDR_CLIP:         clip_expected[0] &= ~cleared;
        ADDR_CLIP + 16'd4: clip_expected[1] &= ~cleared;
        ADDR_IRQ_STATUS:   irq_expected &= ~cleared[8:0];
        default:           ;
      endcase
    endtask

    task clear_all();
      for (int index = 0; index < clip_registers(); index++)
        clear(ADDR_CLIP + 16'(4 * index), 32'hFFFF_FFFF, 4'hF);
      clear(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF);
    endtask

    task check_sticky(string when);
      expect_read(ADDR_CLIP, clip_expected[0], {"CLIP[0] ", when});
      if (cfg.interleaves > 32)
        expect_read(ADDR_CLIP + 16'd4, clip_expected[1], {"CLIP[1] ", when});
      expect_read(ADDR_IRQ_STATUS, 32'(irq_expected), {"IRQ_STATUS ", when});
    endtask

    // Full clear with its access phase in loop cycle 4, against a word clipped
    // in cycle 4 - lead. An idle agent drives the setup phase in the cycle
    // after the post, which is checked so that a shift cannot go unseen.
    task clear_against_clip(bit [15:0] addr, int interleave, int lead);
      int setup = 3;
      int access = setup + 1;
      int clipped = access - lead;
      env.apb.wait_all();
      for (int c = 0; c <= access + 1; c++) begin
        env.adc.clip_interleave = interleave;
        env.adc.clip_pct        = c == clipped ? 100 : 0;
        if (c == setup) post_write(addr, 32'hFFFF_FFFF, 4'hF, 0);
        if (c == access && env.apb.phase != gbk_apb_agent::PHASE_SETUP)
          env.log.error($sformatf("clear of 0x%04h: no setup phase in the cycle planned", addr));
        if (c == access + 1 && !env.apb.in_access())
          env.log.error($sformatf("clear of 0x%04h: no access phase in the cycle planned", addr));
        @(posedge env.lane.clk);
      end
      env.adc.clip_pct = 0;
      env.apb.wait_all();

      // The bit is set at the end of the cycle after the clipped word
      clip_expected[interleave/32][interleave%32] = 1'b1;
      irq_expected[IRQ_CLIP] = 1'b1;
      if (lead >= 2) begin
        if (addr == ADDR_IRQ_STATUS) irq_expected = '0;
        else clip_expected[interleave/32] = '0;
      end else if (addr == ADDR_IRQ_STATUS) begin
        irq_expected = 9'(1 << IRQ_CLIP);
      end else begin
        clip_expected[interleave/32] = 32'(1) << (interleave % 32);
      end
      check_sticky($sformatf("after a clear %0d cycles after the clipped word", lead));
    endtask

    // -------------------------------------------------------------------------
    // Commit
    // -------------------------------------------------------------------------
    // Reset set of the datasheet, section 8.3
    function gbk_coef_set reset_set();
      gbk_coef_set set = new();
      set.cursor  = 2;
      set.tap     = '{0, -8, 80, -8, 0, 0, 0, 0, 0, 0, 0, 0};
      set.dfe_tap = 9;
      set.level   = '{-96, -32, 32, 96};
      set.thresh  = '{-64, 0, 64};
      return set;
    endfunction

    // MLSE_EN stays low, its readback depends on the build
    function gbk_coef_set shadow_set();
      gbk_coef_set set = random_set();
      set.mlse_en = 1'b0;
      return set;
    endfunction

    task commit(bit [31:0] data, bit [3:0] strb);
      bit [4:0] groups = strb[0] ? data[4:0] : 5'd0;
      write(ADDR_COMMIT, data, strb);
      if (groups != 0) begin
        active.take_groups(shadow, groups);
        set_id_expected = (set_id_expected + 1) % (1 << SET_ID_BITS);
      end
    endtask

    task check_active(string when);
      for (int k = 0; k < FFE_TAPS; k++)
        expect_read(ADDR_ACT_FFE_TAP + 16'(4 * k), {24'd0, 8'(active.tap[k])}, when);
      expect_read(ADDR_ACT_FFE_CURSOR, 32'(active.cursor), when);
      expect_read(ADDR_ACT_DFE_TAP, {24'd0, 8'(active.dfe_tap)}, when);
      expect_read(ADDR_ACT_LEVELS, active.levels_word(), when);
      expect_read(ADDR_ACT_THRESH, active.thresh_word(), when);
      expect_read(ADDR_ACT_ALPHA, {24'd0, 8'(active.alpha)}, when);
      expect_read(ADDR_ACT_MODE, active.mode_word(), when);
      expect_read(ADDR_SET_ID, 32'(set_id_expected), when);
    endtask

    task new_shadow();
      shadow = shadow_set();
      program_set(shadow, 5'h1F, 1'b0);
    endtask

    // -------------------------------------------------------------------------
    // Random mix, every read checked by the scoreboard
    // -------------------------------------------------------------------------
    function void post_random_access();
      int        idle = $urandom_range(2);
      bit [15:0] clip_addr = ADDR_CLIP + 16'(4 * $urandom_range(clip_registers() - 1));
      case ($urandom_range(
          6
      ))
        0, 1:    post_write(clip_addr, $urandom, 4'($urandom), idle);
        2:       post_write(ADDR_IRQ_STATUS, $urandom, 4'($urandom), idle);
        3:       post_write(ADDR_COMMIT, $urandom, 4'($urandom), idle);
        4:       post_write(ADDR_IRQ_ENABLE, $urandom, 4'($urandom), idle);
        5:       post_read($urandom_range(1) ? clip_addr : ADDR_IRQ_STATUS, idle);
        default: post_read($urandom_range(1) ? ADDR_SET_ID : ADDR_ACT_LEVELS, idle);
      endcase
    endfunction

    task body();
      int rounds = cfg.words / 40;
      int picked[$];

      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_CLIP));
      check_sticky("after reset");

      // Every strobe pattern on each sticky register
      for (int index = 0; index <= clip_registers(); index++) begin
        bit is_irq = index == clip_registers();
        bit [15:0] addr = is_irq ? ADDR_IRQ_STATUS : ADDR_CLIP + 16'(4 * index);
        for (int strb = 0; strb < 16; strb++) begin
          pick_interleaves(is_irq ? $urandom_range(clip_registers() - 1) : index, strb, picked);
          offer_clips(picked);
          check_sticky("after clipped words");
          clear(addr, 32'hFFFF_FFFF, 4'(strb));
          check_sticky($sformatf("after a clear of 0x%04h with strobes %b", addr, 4'(strb)));
        end
        clear_all();
        check_sticky("after a full clear");
      end

      // Clear and a new event near the same cycle
      for (int index = 0; index <= clip_registers(); index++) begin
        bit is_irq = index == clip_registers();
        bit [15:0] addr = is_irq ? ADDR_IRQ_STATUS : ADDR_CLIP + 16'(4 * index);
        for (int lead = 0; lead <= 3; lead++) begin
          int first = is_irq ? 0 : 32 * index;
          int last = is_irq || cfg.interleaves <= first + 32 ? cfg.interleaves - 1 : first + 31;
          clear_all();
          clear_against_clip(addr, $urandom_range(last, first), lead);
        end
      end
      clear_all();
      check_sticky("after a full clear");

      // COMMIT without lane 0, and with an empty mask, commits nothing
      active          = reset_set();
      shadow          = reset_set();
      set_id_expected = 0;
      check_active("active set after reset");
      new_shadow();
      commit(32'h1F, 4'hF);
      check_active("active set after a full commit");
      new_shadow();
      for (int strb = 0; strb < 16; strb += 2) begin
        commit({27'($urandom), 5'($urandom_range(31, 1))}, 4'(strb));
        check_active($sformatf("active set after COMMIT with strobes %b", 4'(strb)));
      end
      for (int strb = 0; strb < 16; strb++) begin
        commit({27'($urandom), 5'd0}, 4'(strb));
        check_active($sformatf("active set after an empty COMMIT with strobes %b", 4'(strb)));
      end
      commit({27'($urandom), 5'($urandom_range(31, 1))}, 4'b0001 | 4'($urandom));
      check_active("active set after a COMMIT with lane 0");
      commit(32'h1F, 4'h1);
      check_active("active set after a full commit with lane 0 only");

      // Random accesses against clipped words in random cycles
      env.adc.force_valid = -1;
      env.adc.gap_pct     = 20;
      for (int round = 0; round < rounds; round++) begin
        if ($urandom_range(3) == 0) post_set(shadow_set(), 5'($urandom_range(31)), 0);
        repeat (1 + $urandom_range(7)) post_random_access();
        while (env.apb.queue.size() != 0 || env.apb.current != null) begin
          env.adc.clip_interleave = $urandom_range(cfg.interleaves - 1);
          env.adc.clip_pct        = $urandom_range(2) == 0 ? 100 : 0;
          @(posedge env.lane.clk);
        end
        env.adc.clip_pct = 0;
        env.wait_cycles(2);
        for (int index = 0; index < clip_registers(); index++)
        post_read(ADDR_CLIP + 16'(4 * index));
        post_read(ADDR_IRQ_STATUS);
        post_read(ADDR_SET_ID);
        env.apb.wait_all();
      end
    endtask
  endclass

  // ===========================================================================
  // Writes to trim, residue and PI fields owned by an enabled loop
  // ===========================================================================
  class gbk_ownership_test extends gbk_test;
    localparam int CDR_BIT = 3;

    // The loops must hold still while they own their fields, so that the
    // values written before an enable stay the expected ones. Valid words of
    // one level give the estimators no transitions, an FFE with every tap at
    // zero gives the phase detector no error whatever residues are written,
    // and the CDR runs without the frequency search.
    localparam bit [2:0] CDR_HOLD_BITS = 3'b110;
    localparam bit [31:0] CDR_CTRL_HELD = 32'hA40C;
    localparam bit [5:0] HELD_CODE = 6'd40;

    // Expected fields, offset first
    int       trim_expected[3][MAX_INTERLEAVES];
    int       res_expected [2][MAX_INTERLEAVES];
    int       pi_expected;

    // CAL_CTRL bits 2:0 and CDR_CTRL.EN in bit 3
    bit [3:0] enables;
    int       landed;
    int       ignored;

    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit [31:0] trim_word(int k);
      return {
        10'd0, 6'(trim_expected[2][k]), 2'd0, 6'(trim_expected[1][k]), 2'd0, 6'(trim_expected[0][k])
      };
    endfunction

    function bit [31:0] res_word(int k);
      return {8'd0, 8'(res_expected[1][k]), 8'd0, 8'(res_expected[0][k])};
    endfunction

    function int pick_interleave();
      case ($urandom_range(
          3
      ))
        0:       return 0;
        1:       return cfg.interleaves - 1;
        default: return $urandom_range(cfg.interleaves - 1);
      endcase
    endfunction

    static function bit [3:0] random_strobes();
      return $urandom_range(3) == 0 ? 4'hF : 4'($urandom);
    endfunction

    // -------------------------------------------------------------------------
    // Checks against the values written
    // -------------------------------------------------------------------------
    task check_read(bit [15:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      bit        slverr;
      env.apb.read(addr, data, slverr, $urandom_range(2));
      env.log.checks++;
      if (slverr || data !== expected)
        env.log.error($sformatf(
                      "%s, enables %b: read 0x%04h = %h, PSLVERR %b, expected %h",
                      what,
                      enables,
                      addr,
                      data,
                      slverr,
                      expected
                      ));
    endtask

    // The last sampled cycle is at least one cycle after the write
    function void check_outputs(string what);
      cycle_sample_t s = env.last;
      env.log.checks++;
      for (int k = 0; k < cfg.interleaves; k++) begin
        logic [5:0] seen[3];
        seen[0] = s.trim_offset[6*k+:6];
        seen[1] = s.trim_gain[6*k+:6];
        seen[2] = s.trim_delay[6*k+:6];
        for (int kind = 0; kind < 3; kind++)
        if (seen[kind] !== 6'(trim_expected[kind][k])) begin
          env.log.error($sformatf(
                        "%s, cycle %0d: o_trim_%s[%0d] %h, expected %h",
                        what,
                        s.cycle,
                        kind == 0 ? "offset" : kind == 1 ? "gain" : "delay",
                        k,
                        seen[kind],
                        6'(trim_expected[kind][k])
                        ));
          return;
        end
      end
      if (s.pi_code !== 7'(pi_expected))
        env.log.error(
            $sformatf(
            "%s, cycle %0d: o_pi_code %0d, expected %0d", what, s.cycle, s.pi_code, pi_expected));
    endfunction

    // Owned field kept, other fields take the byte lanes written
    function int updated(int field, int value, bit strobe, bit owned);
      if (!strobe || value == field) return field;
      if (owned) begin
        ignored++;
        return field;
      end
      landed++;
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Writes
    // -------------------------------------------------------------------------
    task write_trim(int k, bit [31:0] data, bit [3:0] strb);
      string what = $sformatf("TRIM[%0d] written %h with strobes %b", k, data, strb);
      write(ADDR_TRIM + 16'(4 * k), data, strb, $urandom_range(2));
      for (int kind = 0; kind < 3; kind++)
        trim_expected[kind][k] =
            updated(trim_expected[kind][k], int'(data[8*kind+:6]), strb[kind], enables[kind]);
      check_read(ADDR_TRIM + 16'(4 * k), trim_word(k), what);
      check_outputs(what);
    endtask

    task write_res(int k, bit [31:0] data, bit [3:0] strb);
      string what = $sformatf("RES[%0d] written %h with strobes %b", k, data, strb);
      write(ADDR_RES + 16'(4 * k), data, strb, $urandom_range(2));
      res_expected[0][k] = updated(res_expected[0][k], int'(data[7:0]), strb[0], enables[0]);
      res_expected[1][k] = updated(res_expected[1][k], int'(data[23:16]), strb[2], enables[1]);
      check_read(ADDR_RES + 16'(4 * k), res_word(k), what);
      check_outputs(what);
    endtask

    task write_pi(bit [31:0] data, bit [3:0] strb);
      string what = $sformatf("PI_CODE written %h with strobes %b", data, strb);
      write(ADDR_PI_CODE, data, strb, $urandom_range(2));
      pi_expected = updated(pi_expected, int'(data[6:0]), strb[0], enables[CDR_BIT]);
      check_read(ADDR_PI_CODE, 32'(pi_expected), what);
      check_outputs(what);
    endtask

    task random_write();
      case ($urandom_range(
          2
      ))
        0:       write_trim(pick_interleave(), $urandom, random_strobes());
        1:       write_res(pick_interleave(), $urandom, random_strobes());
        default: write_pi($urandom, random_strobes());
      endcase
    endtask

    // Every field of both end interleaves and one more, all strobes set
    task write_all_fields();
      int picked[3] = '{0, cfg.interleaves - 1, $urandom_range(cfg.interleaves - 1)};
      foreach (picked[i]) begin
        write_trim(picked[i], ~trim_word(picked[i]), 4'hF);
        write_res(picked[i], ~res_word(picked[i]), 4'hF);
      end
      write_pi(~32'(pi_expected), 4'hF);
    endtask

    // -------------------------------------------------------------------------
    // Enables
    // -------------------------------------------------------------------------
    // Other control fields keep the values set at the start, so no loop
    // setting changes along with the enable.
    task write_enable(int index, bit value, bit [3:0] strb);
      bit [3:0] next = enables;
      next[index] = value;
      if (index == CDR_BIT) begin
        write(ADDR_CDR_CTRL, {16'($urandom), 8'hA4, 4'($urandom), CDR_HOLD_BITS, next[CDR_BIT]},
              strb, $urandom_range(2));
      end else begin
        write(ADDR_CAL_CTRL, {24'($urandom), 3'($urandom), 2'b11, next[2:0]}, strb, $urandom_range(2
              ));
      end
      if (strb[0]) enables = next;
      check_read(ADDR_CAL_CTRL, {27'd0, 2'b10, enables[2:0]}, "CAL_CTRL");
      check_read(ADDR_CDR_CTRL, CDR_CTRL_HELD | 32'(enables[CDR_BIT]), "CDR_CTRL");
    endtask

    // One enable at a time in random order, each retried until its lane lands
    task move_to(bit [3:0] target, bit random_lanes);
      int order[$];
      for (int index = 0; index < 4; index++)
        if (enables[index] != target[index]) order.push_back(index);
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        int held = order[i];
        order[i] = order[j];
        order[j] = held;
      end
      foreach (order[i]) begin
        while (enables[order[i]] != target[order[i]]) begin
          write_enable(order[i], target[order[i]], random_lanes ? random_strobes() : 4'hF);
          if (random_lanes) random_write();
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Body
    // -------------------------------------------------------------------------
    task body();
      int per_state = cfg.words / 160;
      int states[16];
      int ends[2] = '{0, cfg.interleaves - 1};
      if (per_state < 8) per_state = 8;

      foreach (states[i]) states[i] = i;
      for (int i = 15; i > 0; i--) begin
        int j = $urandom_range(i);
        int held = states[i];
        states[i] = states[j];
        states[j] = held;
      end

      env.adc.hold_data = '0;
      for (int n = 0; n < cfg.symbols; n++) env.adc.hold_data[6*n+:6] = HELD_CODE;
      env.adc.hold = 1'b1;
      env.adc.force_valid = 1;
      write(ADDR_CDR_CTRL, CDR_CTRL_HELD, 4'hF, 0);
      for (int k = 0; k < FFE_TAPS; k++) write(ADDR_FFE_TAP + 16'(4 * k), 0, 4'hF, 0);
      write(ADDR_DFE_TAP, 0, 4'hF, 0);
      write(ADDR_COMMIT, 32'((1 << GROUP_FFE) | (1 << GROUP_DFE)), 4'hF, 0);
      check_read(ADDR_CDR_CTRL, CDR_CTRL_HELD, "CDR_CTRL");

      // Reset values
      foreach (ends[i]) begin
        check_read(ADDR_TRIM + 16'(4 * ends[i]), 0, "TRIM after reset");
        check_read(ADDR_RES + 16'(4 * ends[i]), 0, "RES after reset");
      end
      check_read(ADDR_PI_CODE, 0, "PI_CODE after reset");
      run_words(50);

      // Every combination of the four enables
      foreach (states[i]) begin
        move_to(4'(states[i]), 1'b1);
        write_all_fields();
        repeat (per_state) begin
          random_write();
          run_words($urandom_range(6));
        end
      end

      // Enables off, then every field lands again
      move_to(4'h0, 1'b1);
      write_all_fields();
      run_words(20);
      move_to(4'hF, 1'b0);
      move_to(4'h0, 1'b0);
      write_all_fields();
      check_read(ADDR_CAL_CTRL, 32'h10, "CAL_CTRL at the end");
      check_read(ADDR_CDR_CTRL, CDR_CTRL_HELD, "CDR_CTRL at the end");

      $display("ownership: %0d field writes landed, %0d ignored", landed, ignored);
      env.log.checks++;
      if (landed == 0 || ignored == 0)
        env.log.error($sformatf("ownership: %0d writes landed and %0d were ignored", landed, ignored
                      ));
      run_words(50);
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_smoke_test       smoke;
    gbk_datapath_test    datapath;
    gbk_latency_test     latency;
    gbk_commit_test      commit;
    gbk_reset_hard_test  reset_hard;
    gbk_reset_soft_test  reset_soft;
    gbk_bubble_clip_test bubble_clip;
    gbk_regs_test        regs;
    gbk_channel_test     channel;
    gbk_random_test      random;
    gbk_strobe_w1c_test  strobe_w1c;
    gbk_ownership_test   ownership;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "datapath": begin
        datapath = new(env);
        return datapath;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "commit": begin
        commit = new(env);
        return commit;
      end
      "reset_hard": begin
        reset_hard = new(env);
        return reset_hard;
      end
      "reset_soft": begin
        reset_soft = new(env);
        return reset_soft;
      end
      "bubble_clip": begin
        bubble_clip = new(env);
        return bubble_clip;
      end
      "regs": begin
        regs = new(env);
        return regs;
      end
      "channel": begin
        channel = new(env);
        return channel;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "strobe_w1c": begin
        strobe_w1c = new(env);
        return strobe_w1c;
      end
      "ownership": begin
        ownership = new(env);
        return ownership;
      end
      default: return null;
    endcase
  endfunction

endpackage
