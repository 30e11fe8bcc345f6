// =============================================================================
// gbk_test_mlse_pkg.sv : top-level tests of the MLSE detector
// =============================================================================

package gbk_test_mlse_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  // Full-length Viterbi of the model
  import "DPI-C" function void gbk_mlse_full_start(
    input int levels0,
    input int levels1,
    input int levels2,
    input int levels3,
    input int alpha
  );
  import "DPI-C" function void gbk_mlse_full_push(input int y);
  import "DPI-C" function void gbk_mlse_full_finish();
  import "DPI-C" function int gbk_mlse_full_dec(input int index);
  import "DPI-C" function int gbk_mlse_full_path(input int index);
  import "DPI-C" function int gbk_mlse_full_tied(input int index);
  import "DPI-C" function int gbk_mlse_full_off_best();

  // Words the model decided with the detector, by kind
  import "DPI-C" function longint unsigned gbk_ref_mlse_count(input int kind);
  localparam int COUNT_WORDS = 0;
  localparam int COUNT_PREV_ABSENT = 1;
  localparam int COUNT_NEXT_ABSENT = 2;
  localparam int COUNT_OTHER_SET = 3;

  localparam int MODE_MLSE_EN = 2;
  localparam int CHANNEL_DATA_RANDOM = 1;

  // Level index of a Gray-coded output symbol, precoder off
  function automatic int level_of(logic [1:0] bits);
    case (bits)
      2'b00:   return 0;
      2'b01:   return 1;
      2'b11:   return 2;
      default: return 3;
    endcase
  endfunction

  // ===========================================================================
  // Base of the MLSE tests
  // ===========================================================================
  class gbk_mlse_test extends gbk_test;
    real    amplitude;
    real    noise;
    real    alpha_real;
    int     alpha;
    int     level         [     LEVELS];

    // Windowed decisions of the design against the full-length Viterbi
    bit     window_on;
    bit     saved_valid;
    int     saved_y       [MAX_SYMBOLS];
    byte    window_dec    [          $];
    byte    tx_dec        [          $];
    longint window_breaks;
    bit     gap_pending;

    function new(gbk_env env);
      super.new(env);
      amplitude  = 18.0;
      noise      = 2.0;
      alpha_real = 0.5;
      void'($value$plusargs("AMPLITUDE=%f", amplitude));
      void'($value$plusargs("NOISE=%f", noise));
      void'($value$plusargs("ALPHA=%f", alpha_real));
      alpha = clamp8($rtoi(alpha_real * 64.0 + (alpha_real < 0 ? -0.5 : 0.5)));
      for (int l = 0; l < LEVELS; l++)
        level[l] = clamp8(round_real(4.0 * amplitude * (2 * l - 3) / 3.0));
    endfunction

    static function int clamp8(int value);
      return value > 127 ? 127 : value < -128 ? -128 : value;
    endfunction

    static function int round_real(real value);
      return value < 0 ? -$rtoi(-value + 0.5) : $rtoi(value + 0.5);
    endfunction

    // Unit main tap, the levels and alpha of the channel
    function gbk_coef_set channel_set(bit enable, bit precode = 1'b0);
      gbk_coef_set set = new();
      set.make_unit(int'(RESET_CURSOR));
      set.dfe_tap = round_real(alpha_real * level[3] / 3.0);
      foreach (level[l]) set.level[l] = level[l];
      for (int i = 0; i < THRESHOLDS; i++) set.thresh[i] = (level[i] + level[i+1]) >>> 1;
      set.alpha       = alpha;
      set.precode     = precode;
      set.mlse_en     = enable;
      set.thresh_prog = 1'b0;
      return set;
    endfunction

    // Random levels and alpha with the unit tap kept
    function gbk_coef_set random_mlse_set(bit enable);
      gbk_coef_set set = random_set();
      set.make_unit(int'(RESET_CURSOR));
      set.mlse_en = enable;
      case ($urandom_range(
          3
      ))
        0: set.alpha = alpha + $urandom_range(16) - 8;
        1: set.alpha = $urandom_range(1) ? 127 : -128;
        default: set.alpha = $urandom_range(255) - 128;
      endcase
      set.alpha = clamp8(set.alpha);
      return set;
    endfunction

    // Channel of the pulse file, no jitter, PI code 0
    task start_channel(int data_mode = CHANNEL_DATA_RANDOM);
      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, 0.0, 0.0, data_mode, 0);
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;
      env.adc.source     = SRC_CHANNEL;
      write(ADDR_PI_CODE, 32'h0);
    endtask

    // The cases a test is for must have occurred, or it proves nothing
    function void expect_words(bit want_edges, bit want_other_set);
      longint unsigned words = gbk_ref_mlse_count(COUNT_WORDS);
      longint unsigned prev_absent = gbk_ref_mlse_count(COUNT_PREV_ABSENT);
      longint unsigned next_absent = gbk_ref_mlse_count(COUNT_NEXT_ABSENT);
      longint unsigned other_set = gbk_ref_mlse_count(COUNT_OTHER_SET);
      $display(
          "mlse: %0d words decided by the detector, %0d without a previous word, %0d without a next word, %0d beside a word of another set",
          words, prev_absent, next_absent, other_set);
      env.log.checks++;
      if (cfg.has_mlse && words == 0) env.log.error("mlse: no word was decided by the detector");
      if (cfg.has_mlse && want_edges && (prev_absent == 0 || next_absent == 0))
        env.log.error("mlse: no detector word next to a bubble or a reset");
      if (cfg.has_mlse && want_other_set && other_set == 0)
        env.log.error("mlse: no detector word beside a word of another set");
    endfunction

    function void score_from_now();
      env.ser_skip_until = env.cycle + 2;
      env.ser_errors     = 0;
      env.ser_symbols    = 0;
    endfunction

    function void report_ser(string what);
      $display("%s: symbol error rate against the channel %0d / %0d = %.3e", what, env.ser_errors,
               env.ser_symbols,
               env.ser_symbols > 0 ? real'(env.ser_errors) / real'(env.ser_symbols) : 0.0);
    endfunction

    // -------------------------------------------------------------------------
    // Full-length Viterbi over the output words
    // -------------------------------------------------------------------------
    // At each falling edge env.last holds the cycle just sampled and the
    // scoreboard already holds the model's view of the next one, so the y of
    // a word is saved one falling edge ahead of its output.
    task window_collect();
      forever begin
        @(negedge env.lane.clk);
        if (window_on && saved_valid && env.last.sym_valid === 1'b1) begin
          longint src = env.last.cycle - cfg.latency;
          if (gap_pending) window_breaks++;
          gap_pending = 1'b0;
          for (int n = 0; n < cfg.symbols; n++) begin
            gbk_mlse_full_push(saved_y[n]);
            window_dec.push_back(byte'(level_of(env.last.sym_data[2*n+:2])));
            tx_dec.push_back(byte'(level_of(2'(env.tx_bits[src%HISTORY][n]))));
          end
        end else if (window_on && window_dec.size() > 0) begin
          gap_pending = 1'b1;
        end
        saved_valid = env.sb.exp_valid;
        for (int n = 0; n < cfg.symbols; n++) saved_y[n] = env.sb.exp_y[n];
      end
    endtask

    function void window_start();
      gbk_mlse_full_start(level[0], level[1], level[2], level[3], alpha);
      window_dec.delete();
      tx_dec.delete();
      window_breaks = 0;
      gap_pending   = 1'b0;
      window_on     = 1'b1;
    endfunction

    // The design's decisions must differ from the full-length Viterbi on
    // fewer than limit of the symbols, with the Viterbi itself in error.
    // Ties and the traceback path are printed for the record only.
    function void window_report(real limit, longint min_symbols);
      longint differ;
      longint differ_path;
      longint ties;
      longint full_errors;
      longint design_errors;
      longint count = window_dec.size();
      int     off_best;
      window_on = 1'b0;
      gbk_mlse_full_finish();
      off_best = gbk_mlse_full_off_best();
      for (int i = 0; i < count; i++) begin
        int full = gbk_mlse_full_dec(i);
        differ += full != window_dec[i];
        differ_path += gbk_mlse_full_path(i) != window_dec[i];
        ties += gbk_mlse_full_tied(i) != 0;
        full_errors += full != tx_dec[i];
        design_errors += window_dec[i] != tx_dec[i];
      end
      $display("window: %0d symbols, %0d differ from the full-length Viterbi (%.3e), limit %.1e",
               count, differ, count > 0 ? real'(differ) / real'(count) : 0.0, limit);
      $display("window: full-length Viterbi %0d symbol errors (%.3e), design %0d (%.3e)",
               full_errors, count > 0 ? real'(full_errors) / real'(count) : 0.0, design_errors,
               count > 0 ? real'(design_errors) / real'(count) : 0.0);
      $display("window: %0d symbols decided by a tie, %0d differ from the traceback path", ties,
               differ_path);
      env.log.checks++;
      if (off_best != 0)
        env.log.error($sformatf(
                      "window: the traceback misses the least metric at %0d symbols", off_best));
      if (window_breaks != 0)
        env.log.error($sformatf("window: %0d gaps in the output stream", window_breaks));
      if (count < min_symbols)
        env.log.error($sformatf("window: %0d symbols, fewer than %0d", count, min_symbols));
      if (full_errors == 0)
        env.log.error(
            "window: the full-length Viterbi made no error, so windowing is not exercised");
      if (real'(differ) >= limit * real'(count))
        env.log.error($sformatf(
                      "window: %0d of %0d symbols differ, limit %.1e", differ, count, limit));
    endfunction
  endclass

  // ===========================================================================
  // Bit-exact on a 1 + alpha D channel, and windowing against full length
  // ===========================================================================
  class gbk_mlse_channel_test extends gbk_mlse_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      real    max_ser = -1.0;
      real    limit = 1e-4;
      longint min_symbols = 0;
      bit     measure = $test$plusargs("WINDOW");
      void'($value$plusargs("MAX_SER=%f", max_ser));
      void'($value$plusargs("WINDOW_LIMIT=%f", limit));
      void'($value$plusargs("WINDOW_MIN=%d", min_symbols));

      env.adc.gap_pct = 0;
      start_channel();
      program_set(channel_set(1'b1), 5'h1F);
      env.wait_cycles(cfg.latency + 2);
      score_from_now();
      if (measure) begin
        fork
          window_collect();
        join_none
        window_start();
      end
      run_words(cfg.words);
      env.drain();
      report_ser("mlse");
      env.log.checks++;
      if (env.ser_symbols == 0) env.log.error("no symbol was scored against the channel");
      if (max_ser >= 0.0 && real'(env.ser_errors) > max_ser * real'(env.ser_symbols))
        env.log.error($sformatf("symbol error rate above %.1e", max_ser));
      if (measure) window_report(limit, min_symbols);
      expect_words(1'b0, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // The 20 dB channel with the case file's taps and the MLSE on
  // ===========================================================================
  class gbk_mlse_chan20_test extends gbk_channel_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      gbk_coef_set set = new();
      if (!load_case(cfg.case_file)) return;

      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, jitter, 0.0, 0, 0);
      env.adc.source     = SRC_CHANNEL;
      env.adc.gap_pct    = 0;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;

      // The DFE tap b stands for alpha = b / 32 with levels of 32 (2j - 3)
      write(ADDR_PI_CODE, 32'(pi_code));
      set.cursor = cursor;
      foreach (taps[k]) set.tap[k] = taps[k];
      set.dfe_tap     = dfe_tap;
      set.level       = '{-96, -32, 32, 96};
      set.thresh      = '{-64, 0, 64};
      set.alpha       = 2 * dfe_tap;
      set.precode     = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en     = 1'b1;
      program_set(set, 5'h1F);

      env.ser_skip_until = env.cycle + 16;
      run_words(cfg.words);
      $display("channel: MLSE symbol error rate %0d / %0d = %.3e", env.ser_errors, env.ser_symbols,
               env.ser_symbols > 0 ? real'(env.ser_errors) / real'(env.ser_symbols) : 0.0);
      if (env.ser_symbols == 0) env.log.error("channel: no symbol was scored against the channel");
      env.log.checks++;
      if (gbk_ref_mlse_count(COUNT_WORDS) == 0)
        env.log.error("mlse: no word was decided by the detector");
    endtask
  endclass

  // ===========================================================================
  // Alpha and level commits during MLSE traffic
  // ===========================================================================
  class gbk_mlse_commit_test extends gbk_mlse_test;
    bit     falling;
    int     counted_id;
    longint counted_words;

    function new(gbk_env env, bit falling = 1'b0);
      super.new(env);
      this.falling = falling;
      counted_id   = -1;
    endfunction

    static function bit has_falling_pair(int levels[LEVELS]);
      for (int l = 0; l + 1 < LEVELS; l++) if (levels[l+1] < levels[l]) return 1'b1;
      return 1'b0;
    endfunction

    // Output words of the model that carry set counted_id. At a falling edge
    // the scoreboard holds the word of the next cycle, so each is seen once.
    task count_set_words();
      forever begin
        @(negedge env.lane.clk);
        if (env.sb.exp_valid && env.sb.exp_set_id == counted_id) counted_words++;
      end
    endtask

    static function void shuffle_levels(gbk_coef_set set);
      for (int l = LEVELS - 1; l > 0; l--) begin
        int pick = $urandom_range(l);
        int held = set.level[l];
        set.level[l]    = set.level[pick];
        set.level[pick] = held;
      end
    endfunction

    static function void random_levels(gbk_coef_set set);
      foreach (set.level[l]) set.level[l] = $urandom_range(255) - 128;
    endfunction

    // Channel levels reordered in three rounds of six, random levels in the
    // other three, always with a falling pair
    function gbk_coef_set falling_set(int round);
      gbk_coef_set set = channel_set(1'b1);
      int swap;
      case (round % 6)
        0: foreach (level[l]) set.level[l] = level[LEVELS-1-l];
        1: begin
          swap = $urandom_range(LEVELS - 2);
          set.level[swap] = level[swap+1];
          set.level[swap+1] = level[swap];
        end
        2: begin
          shuffle_levels(set);
          while (!has_falling_pair(set.level)) shuffle_levels(set);
        end
        default: begin
          random_levels(set);
          while (!has_falling_pair(set.level)) random_levels(set);
        end
      endcase
      if ($urandom_range(1)) begin
        gbk_coef_set other = random_mlse_set(1'b1);
        set.alpha = other.alpha;
      end
      for (int i = 0; i < THRESHOLDS; i++) set.thresh[i] = (set.level[i] + set.level[i+1]) >>> 1;
      return set;
    endfunction

    // Each set is committed, read back from the active set and must then
    // carry at least min_words output words before the next commit
    task falling_body();
      int        rounds = cfg.words / 100;
      int        min_words = 40;
      int        falling_sets;
      bit [31:0] data;
      if (rounds < 8) rounds = 8;
      env.adc.gap_pct = 3;
      start_channel();
      program_set(channel_set(1'b1), 5'h1F);
      fork
        count_set_words();
      join_none

      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = falling_set(round);
        int          active                   [LEVELS];
        env.adc.source = $urandom_range(3) == 0 ? SRC_UNIFORM : SRC_CHANNEL;
        program_set(set, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));

        read(ADDR_SET_ID, data);
        counted_id    = int'(data[4:0]);
        counted_words = 0;
        read(ADDR_ACT_LEVELS, data);
        foreach (active[l]) active[l] = int'($signed(data[8*l+:8]));
        env.log.checks++;
        if (!has_falling_pair(active))
          env.log.error($sformatf("falling: ACT_LEVELS %h has no falling pair", data));
        read(ADDR_ACT_MODE, data);
        env.log.checks++;
        if (cfg.has_mlse && !data[1]) env.log.error("falling: ACT_MODE has MLSE_EN clear");

        run_words(min_words + $urandom_range(40));
        env.wait_cycles(cfg.latency + 2);
        $display("falling: set %0d, levels %0d %0d %0d %0d, alpha %0d, %s data, %0d words",
                 counted_id, active[0], active[1], active[2], active[3], set.alpha,
                 env.adc.source == SRC_UNIFORM ? "uniform" : "channel", counted_words);
        env.log.checks++;
        if (counted_words < min_words)
          env.log.error($sformatf(
                        "falling: set %0d carried %0d words, fewer than %0d",
                        counted_id,
                        counted_words,
                        min_words
                        ));
        else falling_sets++;
      end
      counted_id = -1;
      env.adc.source = SRC_CHANNEL;
      $display("falling: %0d of %0d sets with a falling pair ran at least %0d words", falling_sets,
               rounds, min_words);
      expect_words(1'b0, 1'b0);
    endtask

    task body();
      int rounds = cfg.words / 30;
      if (falling) begin
        falling_body();
        return;
      end
      if (rounds < 12) rounds = 12;
      env.adc.gap_pct = 3;
      start_channel();
      program_set(channel_set(1'b1), 5'h1F);

      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = random_mlse_set(1'b1);
        gbk_coef_set back = channel_set(1'b1);
        case (round % 6)
          // Alpha alone, then the levels alone
          0: program_set(set, 5'(1 << GROUP_MLSE));
          1: program_set(set, 5'(1 << GROUP_SLICER));
          2: begin
            // Two commits two cycles apart, so a set lasts two words
            post_set(set, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MLSE));
            post_write(ADDR_COMMIT, 32'(1 << GROUP_SLICER), 4'hF, 0);
            env.apb.wait_all();
          end
          3: begin
            // Alternate two sets, with the shadows rewritten between commits
            repeat (4) begin
              post_set(set, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER), 0);
              post_write(ADDR_COMMIT, 32'(1 << GROUP_MLSE | 1 << GROUP_SLICER), 4'hF, 0);
              post_set(back, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER), 0);
              post_write(ADDR_COMMIT, 32'(1 << GROUP_MLSE | 1 << GROUP_SLICER), 4'hF, 0);
            end
            env.apb.wait_all();
          end
          4: begin
            // Commit with the whole set, then back to the channel's own
            program_set(set, 5'h1F);
            run_words(1 + $urandom_range(2));
            program_set(back, 5'h1F);
          end
          default: begin
            post_set(back, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MLSE | 1 << GROUP_SLICER), 4'hF, 0);
            post_read(ADDR_ACT_ALPHA, 0);
            post_read(ADDR_ACT_LEVELS, 0);
            env.apb.wait_all();
          end
        endcase
        run_words(1 + $urandom_range(20));
      end
      expect_words(1'b0, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // Reordered channel levels at alpha 1.0 on a noise-free channel
  // ===========================================================================
  class gbk_mlse_reorder_test extends gbk_mlse_test;
    localparam int ALPHA_ONE = 64;
    localparam int SET_WORDS = 100;

    int     counted_id;
    longint counted_words;

    function new(gbk_env env);
      super.new(env);
      counted_id = -1;
      if (!$test$plusargs("NOISE=")) noise = 0.0;
    endfunction

    task count_set_words();
      forever begin
        @(negedge env.lane.clk);
        if (env.sb.exp_valid && env.sb.exp_set_id == counted_id) counted_words++;
      end
    endtask

    // The channel's own levels in an order with at least one falling pair.
    // Alpha 1.0 makes every reference the sum of two levels, so that
    // ref[j][i] equals ref[i][j] and competing paths often differ by one
    // branch metric step or tie outright.
    function gbk_coef_set reorder_set();
      gbk_coef_set set = channel_set(1'b1);
      int order[$] = '{0, 1, 2, 3};
      do order.shuffle(); while (order[0] < order[1] && order[1] < order[2] && order[2] < order[3]);
      foreach (set.level[l]) set.level[l] = level[order[l]];
      for (int i = 0; i < THRESHOLDS; i++) set.thresh[i] = (set.level[i] + set.level[i+1]) >>> 1;
      set.alpha = ALPHA_ONE;
      return set;
    endfunction

    task body();
      int        rounds = cfg.words / SET_WORDS;
      int        sets_run;
      bit [31:0] data;
      if (rounds < 8) rounds = 8;
      env.adc.gap_pct = 0;
      start_channel();
      program_set(channel_set(1'b1), 5'h1F);
      fork
        count_set_words();
      join_none

      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = reorder_set();
        int          active              [LEVELS];
        program_set(set, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));

        // The set in force must be the one written, with the detector on
        read(ADDR_SET_ID, data);
        counted_id    = int'(data[4:0]);
        counted_words = 0;
        read(ADDR_ACT_LEVELS, data);
        foreach (active[l]) active[l] = int'($signed(data[8*l+:8]));
        env.log.checks++;
        if (active != set.level || !gbk_mlse_commit_test::has_falling_pair(active))
          env.log.error($sformatf("reorder: ACT_LEVELS %h, levels %p written", data, set.level));
        expect_read(ADDR_ACT_ALPHA, ALPHA_ONE, "reorder: ACT_ALPHA");
        read(ADDR_ACT_MODE, data);
        env.log.checks++;
        if (cfg.has_mlse && !data[1]) env.log.error("reorder: ACT_MODE has MLSE_EN clear");

        run_words(SET_WORDS);
        env.wait_cycles(cfg.latency + 2);
        env.log.checks++;
        if (counted_words < SET_WORDS)
          env.log.error($sformatf(
                        "reorder: set %0d carried %0d words, fewer than %0d",
                        counted_id,
                        counted_words,
                        SET_WORDS
                        ));
        else sets_run++;
      end
      counted_id = -1;
      $display("reorder: %0d of %0d reordered level sets at alpha 1.0 ran at least %0d words",
               sets_run, rounds, SET_WORDS);
      expect_words(1'b0, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // MLSE_EN switched by commits in traffic
  // ===========================================================================
  class gbk_mlse_enable_test extends gbk_mlse_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 30;
      bit [31:0] mode_on;
      bit [31:0] mode_off;
      if (rounds < 12) rounds = 12;
      env.adc.gap_pct = 5;
      start_channel();
      program_set(channel_set(1'b0), 5'h1F);

      for (int round = 0; round < rounds; round++) begin
        bit precode = round % 4 >= 2;
        mode_on  = {29'd0, 1'b0, 1'b1, precode};
        mode_off = {29'd0, 1'b0, 1'b0, precode};
        case (round % 3)
          0: begin
            post_write(ADDR_MODE, mode_on);
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MODE));
          end
          1: begin
            // On for four words, then off, with no idle cycle
            post_write(ADDR_MODE, mode_on);
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MODE), 4'hF, 0);
            post_write(ADDR_MODE, mode_off, 4'hF, 0);
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MODE), 4'hF, 0);
          end
          default: begin
            gbk_coef_set set = random_mlse_set(1'b1);
            post_write(ADDR_MODE, $urandom_range(1) ? mode_on : mode_off);
            post_write(ADDR_ALPHA, 32'(8'(set.alpha)));
            post_write(ADDR_COMMIT, 32'(1 << GROUP_MODE | 1 << GROUP_MLSE));
          end
        endcase
        post_read(ADDR_MODE);
        post_read(ADDR_ACT_MODE);
        env.apb.wait_all();
        run_words(1 + $urandom_range(25));
      end

      // MODE.MLSE_EN is read and write in a build with the MLSE
      write(ADDR_MODE, 32'h2);
      expect_read(ADDR_MODE, cfg.has_mlse ? 32'h2 : 32'h0, "MODE after writing MLSE_EN");
      write(ADDR_COMMIT, 32'(1 << GROUP_MODE));
      expect_read(ADDR_ACT_MODE, cfg.has_mlse ? 32'h2 : 32'h0, "ACT_MODE after the commit");
      run_words(20);
      expect_words(1'b0, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // MLSE build with MLSE_EN off: DFE decisions, checked as slices too
  // ===========================================================================
  class gbk_mlse_off_test extends gbk_mlse_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int per_step = cfg.words / 8;
      gbk_coef_set set;

      // Unit tap, default levels, no DFE tap or precoder, so each symbol is a
      // slice. The reset set is an equalizer, so the check starts once the
      // first such set has reached the output.
      env.adc.gap_pct = 20;
      env.adc.gap_max = 6;
      for (int step = 0; step < 4; step++) begin
        set = new();
        set.make_unit(int'(RESET_CURSOR));
        set.level   = '{-96, -32, 32, 96};
        set.thresh  = '{-64, 0, 64};
        set.alpha   = step == 0 ? 127 : step == 1 ? -128 : $urandom_range(255) - 128;
        set.mlse_en = 1'b0;
        program_set(set, 5'h1F);
        if (step == 3) begin
          write(ADDR_MODE, 32'h2);
          expect_read(ADDR_MODE, cfg.has_mlse ? 32'h2 : 32'h0, "MODE with MLSE_EN written");
          write(ADDR_MODE, 32'h0);
        end
        if (step == 0) begin
          run_words(32);
          env.lat.passthrough = 1'b1;
        end
        run_words(per_step);
      end
      env.lat.passthrough = 1'b0;

      // Channel traffic, MLSE_EN off with random alpha, against the model
      start_channel();
      for (int step = 0; step < 4; step++) begin
        set = random_mlse_set(1'b0);
        program_set(set, 5'h1F);
        run_words(per_step);
      end
    endtask
  endclass

  // ===========================================================================
  // Bubbles next to MLSE words
  // ===========================================================================
  class gbk_mlse_bubble_test extends gbk_mlse_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int per_phase = cfg.words / 6;
      start_channel();
      program_set(channel_set(1'b1), 5'h1F);

      // Single bubbles, short and long gaps
      env.adc.gap_pct = 30;
      env.adc.gap_max = 1;
      run_words(per_phase);
      env.adc.gap_max = 3;
      run_words(per_phase);
      env.adc.gap_pct = 40;
      env.adc.gap_max = 12;
      run_words(per_phase);

      // One valid word between bubbles
      for (int i = 0; i < per_phase / 4; i++) begin
        env.adc.force_valid = 0;
        env.wait_cycles(1 + $urandom_range(2));
        env.adc.force_valid = 1;
        env.wait_cycles(1 + $urandom_range(1));
      end
      env.adc.force_valid = -1;

      // Random codes and full scale with random sets
      env.adc.gap_pct = 25;
      env.adc.gap_max = 4;
      env.adc.source = SRC_UNIFORM;
      program_set(random_mlse_set(1'b1), 5'h1F);
      run_words(per_phase);
      env.adc.source = SRC_FULLSCALE;
      program_set(random_mlse_set(1'b1), 5'h1F);
      run_words(per_phase);
      expect_words(1'b1, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // Hard and soft reset in MLSE traffic
  // ===========================================================================
  class gbk_mlse_reset_test extends gbk_mlse_test;
    bit use_soft;

    function new(gbk_env env, bit use_soft);
      super.new(env);
      this.use_soft = use_soft;
    endfunction

    task hard_round();
      // Setup phase in the first cycle after the reset
      env.apb.hold_in_reset = 1'b1;
      env.reset_left = 1 + $urandom_range(4);
      @(posedge env.lane.clk);
      post_read(ADDR_ACT_MODE, 0);
      env.apb.wait_all();
      env.apb.hold_in_reset = 1'b0;
      expect_read(ADDR_ACT_ALPHA, 0, "ACT_ALPHA after hard reset");
      expect_read(ADDR_ACT_MODE, 0, "ACT_MODE after hard reset");
    endtask

    task soft_round(int round);
      write(ADDR_CTRL, 32'h1);
      if (round % 2 == 0) program_set(random_mlse_set(1'b1), 5'($urandom_range(1, 31)));
      env.wait_cycles($urandom_range(cfg.latency + 4));
      read_active();

      // Release, then an access in the first cycle after it
      void'(env.post_soft_release(ADDR_ACT_MODE));
      env.apb.wait_all();
    endtask

    task body();
      int rounds = cfg.words / 120;
      if (rounds < 6) rounds = 6;
      env.adc.gap_pct = 10;
      start_channel();
      for (int round = 0; round < rounds; round++) begin
        program_set(round % 3 == 2 ? random_mlse_set(1'b1) : channel_set(1'b1), 5'h1F);
        run_words(20 + $urandom_range(60));
        if (use_soft) soft_round(round);
        else hard_round();
        run_words(20 + $urandom_range(40));
      end
      expect_words(1'b1, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_mlse_channel_test channel;
    gbk_mlse_chan20_test  chan20;
    gbk_mlse_commit_test  commit;
    gbk_mlse_enable_test  enable;
    gbk_mlse_off_test     off;
    gbk_mlse_bubble_test  bubble;
    gbk_mlse_reset_test   reset;
    gbk_mlse_reorder_test reorder;
    case (name)
      "mlse_channel": begin
        channel = new(env);
        return channel;
      end
      "mlse_chan20": begin
        chan20 = new(env);
        return chan20;
      end
      "mlse_commit": begin
        commit = new(env);
        return commit;
      end
      "mlse_commit_falling": begin
        commit = new(env, 1'b1);
        return commit;
      end
      "mlse_reorder": begin
        reorder = new(env);
        return reorder;
      end
      "mlse_enable": begin
        enable = new(env);
        return enable;
      end
      "mlse_off": begin
        off = new(env);
        return off;
      end
      "mlse_bubble": begin
        bubble = new(env);
        return bubble;
      end
      "mlse_reset_hard": begin
        reset = new(env, 1'b0);
        return reset;
      end
      "mlse_reset_soft": begin
        reset = new(env, 1'b1);
        return reset;
      end
      default: return null;
    endcase
  endfunction

endpackage
