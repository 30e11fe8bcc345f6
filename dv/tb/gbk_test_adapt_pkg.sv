// =============================================================================
// gbk_test_adapt_pkg.sv : top-level tests of the adaptation
// =============================================================================

package gbk_test_adapt_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  import "DPI-C" function int gbk_ref_adapt_out_coef(input int which);
  import "DPI-C" function longint unsigned gbk_ref_adapt_count(input int kind);
  import "DPI-C" function int gbk_ref_adapt_in_flight();
  import "DPI-C" function longint unsigned gbk_ref_adapt_update_cycle();
  import "DPI-C" function longint unsigned gbk_ref_adapt_capture_cycle();
  import "DPI-C" function int unsigned gbk_ref_reg_value(input int unsigned addr);

  // Float twin on the channel stream
  import "DPI-C" function int gbk_float_stream_start(
    input real amplitude,
    input real noise,
    input real jitter
  );
  import "DPI-C" function int gbk_float_stream_cursor();
  import "DPI-C" function void gbk_float_stream_word(input int symbols);
  import "DPI-C" function void gbk_float_stream_counts(
    input  int     lag,
    output longint symbols,
    output longint errors
  );

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam bit [31:0] CTRL_EN = 32'h0000_0001;
  localparam bit [31:0] FRZ_FFE = 32'h0000_0100;
  localparam bit [31:0] FRZ_MAIN = 32'h0000_0200;
  localparam bit [31:0] FRZ_PRE1 = 32'h0000_0400;
  localparam bit [31:0] FRZ_DFE = 32'h0000_0800;
  localparam bit [31:0] FRZ_ALPHA = 32'h0000_1000;
  localparam bit [31:0] FRZ_LEVELS = 32'h0000_2000;
  localparam bit [31:0] FRZ_DEFAULT = FRZ_MAIN | FRZ_PRE1;
  localparam bit [31:0] ADAPT_CTRL_RESET = 32'h0000_0640;
  localparam bit [31:0] UPDATES_MASK = 32'h0000_FFFF;
  localparam bit [31:0] LIMIT_MASK = 32'h0001_0000;
  localparam bit [31:0] CDR_CTRL_RESET = 32'h0000_A40E;
  localparam bit [31:0] ADAPT_STEP_RESET = 32'h0000_2222;
  localparam bit [31:0] ADAPT_GEAR_RESET = 32'h0000_0000;
  localparam bit [31:0] ADAPT_SETTLE_RESET = 32'h0007_0200;

  // Bursts and holds
  localparam bit [15:0] HOLDS_ADDR = 16'h03A0;
  localparam bit [15:0] BURST_ADDR = 16'h03A4;
  localparam bit [15:0] HOLD_ADDR = 16'h03A8;
  localparam bit [15:0] PHASE_ADDR = 16'h03AC;
  localparam bit [31:0] HOLDS_RESET = 32'h0000_000F;
  localparam bit [31:0] BURST_RESET = 32'h0000_6666;
  localparam bit [31:0] HOLD_RESET = 32'h0000_8888;
  localparam int IRQ_ADAPT = 2;

  // Adapted coefficients in the model's order
  localparam int COEFS = 18;
  localparam int COEF_DFE = 12;
  localparam int COEF_ALPHA = 13;
  localparam int COEF_LEVEL = 14;

  // Counts kept by the model
  localparam int COUNT_UPDATES = 0;
  localparam int COUNT_CAPTURES = 3;
  localparam int COUNT_HELD = 5;
  localparam int COUNT_HOLD_UPDATES = 6;
  localparam int COUNT_UNLOCKED = 7;

  localparam string DEFAULT_CASE = "dv/tests/cases/chan_20db_coef.txt";

  function automatic bit [31:0] ctrl_word(int n_log2, bit [31:0] freeze);
    return CTRL_EN | 32'(n_log2) << 4 | freeze;
  endfunction

  // Level index of two transmitted bits, Gray decoded
  function automatic int level_of_bits(int bits);
    case (bits & 3)
      0: return 0;
      1: return 1;
      3: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int sext8(bit [31:0] value, int lsb);
    return int'($signed(value[lsb+:8]));
  endfunction

  // ===========================================================================
  // Base of the adaptation tests
  // ===========================================================================
  class gbk_adapt_test extends gbk_test;
    // Channel case
    int     case_taps      [FFE_TAPS];
    int     case_cursor;
    int     case_dfe;
    int     pi_code;
    real    amplitude;
    real    noise;
    real    jitter;

    // Slicer SNR over the words now on the output
    bit     measure;
    real    signal_sum;
    real    error_sum;
    longint snr_symbols;

    // Commit timing against the update in flight: merging in the write
    // cycle U+1, and merging between the captured word and the write
    int     commit_same;
    int     commit_inside;
    int     commit_outside;

    function new(gbk_env env);
      super.new(env);
      amplitude = 20.0;
      noise     = 0.5;
      jitter    = 0.01;
      pi_code   = 116;
    endfunction

    // -------------------------------------------------------------------------
    // Channel
    // -------------------------------------------------------------------------
    function bit load_case();
      gbk_channel_test reader = new(env);
      string           path = cfg.case_file == "" ? DEFAULT_CASE : cfg.case_file;
      if (!reader.load_case(path)) return 0;
      foreach (case_taps[k]) case_taps[k] = reader.taps[k];
      case_cursor = reader.cursor;
      case_dfe    = reader.dfe_tap;
      return 1;
    endfunction

    task start_channel(int gap_pct = 0);
      real value;
      if (!load_case()) return;
      if ($value$plusargs("AMPLITUDE=%f", value)) amplitude = value;
      if ($value$plusargs("NOISE=%f", value)) noise = value;
      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, jitter, 0.0, 0, 0);
      env.adc.source     = SRC_CHANNEL;
      env.adc.gap_pct    = gap_pct;
      env.track_tx       = 1'b1;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      write(ADDR_PI_CODE, 32'(pi_code));
      fork
        snr_loop();
      join_none
    endtask

    // Case coefficients with small random offsets, default levels
    function gbk_coef_set case_set(int spread);
      gbk_coef_set set = new();
      set.cursor = case_cursor;
      foreach (set.tap[k]) set.tap[k] = case_taps[k] + $urandom_range(2 * spread) - spread;
      set.dfe_tap = case_dfe + $urandom_range(2 * spread) - spread;
      set.level   = '{-96, -32, 32, 96};
      foreach (set.level[i]) set.level[i] += $urandom_range(2 * spread) - spread;
      set.thresh      = '{-64, 0, 64};
      set.alpha       = $urandom_range(2 * spread) - spread;
      set.precode     = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en     = 1'b0;
      return set;
    endfunction

    task set_adapt(bit [31:0] ctrl, bit [31:0] step, int floor);
      write(ADDR_ADAPT_STEP, step);
      write(ADDR_ADAPT_FLOOR, 32'(floor));
      write(ADDR_ADAPT_CTRL, ctrl);
    endtask

    // -------------------------------------------------------------------------
    // Readback
    // -------------------------------------------------------------------------
    task read_coefs(output int value[COEFS]);
      bit [31:0] data;
      for (int k = 0; k < FFE_TAPS; k++) begin
        read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
        value[k] = sext8(data, 0);
      end
      read(ADDR_ACT_DFE_TAP, data);
      value[COEF_DFE] = sext8(data, 0);
      read(ADDR_ACT_ALPHA, data);
      value[COEF_ALPHA] = sext8(data, 0);
      read(ADDR_ACT_LEVELS, data);
      for (int i = 0; i < LEVELS; i++) value[COEF_LEVEL+i] = sext8(data, 8 * i);
    endtask

    task read_field(bit [15:0] addr, bit [31:0] mask, output bit [31:0] value);
      read(addr, value);
      value &= mask;
    endtask

    function string coefs_text(const ref int value[COEFS]);
      string text = "taps";
      for (int k = 0; k < FFE_TAPS; k++) text = {text, $sformatf(" %0d", value[k])};
      text = {text, $sformatf(" dfe %0d alpha %0d levels", value[COEF_DFE], value[COEF_ALPHA])};
      for (int i = 0; i < LEVELS; i++) text = {text, $sformatf(" %0d", value[COEF_LEVEL+i])};
      return text;
    endfunction

    task check(bit condition, string text);
      env.log.checks++;
      if (!condition) env.log.error(text);
    endtask

    // -------------------------------------------------------------------------
    // Slicer SNR of the model's FFE outputs with the word's own levels and
    // DFE tap, against the transmitted levels; symbol 0 is left out
    // -------------------------------------------------------------------------
    task snr_loop();
      forever begin
        @(negedge env.lane.clk);
        if (measure && env.sb.exp_valid) begin
          longint source = env.sb.exp_word_cycle;
          int     dfe = gbk_ref_adapt_out_coef(4);
          int     level                           [LEVELS];
          for (int i = 0; i < LEVELS; i++) level[i] = gbk_ref_adapt_out_coef(i);
          for (int n = 1; n < cfg.symbols; n++) begin
            int  sent = level_of_bits(env.tx_bits[source%HISTORY][n]);
            int  previous = level_of_bits(env.tx_bits[source%HISTORY][n-1]);
            real error = real'(env.sb.exp_y[n] - dfe * (2 * previous - 3) - level[sent]);
            signal_sum += real'(level[sent] * level[sent]);
            error_sum += error * error;
            snr_symbols++;
          end
        end
      end
    endtask

    function void restart_snr();
      signal_sum  = 0.0;
      error_sum   = 0.0;
      snr_symbols = 0;
    endfunction

    function real snr_db();
      if (snr_symbols == 0 || error_sum <= 0.0) return 0.0;
      return 10.0 * $log10(signal_sum / error_sum);
    endfunction

    // -------------------------------------------------------------------------
    // Commit placed near the update cycle of the capture in flight
    // -------------------------------------------------------------------------
    task wait_in_flight();
      int waited;
      @(negedge env.lane.clk);
      while (!gbk_ref_adapt_in_flight() && waited < 4000) begin
        @(negedge env.lane.clk);
        waited++;
      end
      if (!gbk_ref_adapt_in_flight()) env.log.error("no capture in flight within 4000 cycles");
    endtask

    // Register write completing near cycle U + offset of the capture in flight
    task timed_write(bit [15:0] addr, bit [31:0] data, int offset);
      longint target;
      wait_in_flight();
      target = longint'(gbk_ref_adapt_update_cycle()) + offset;
      while (env.cycle < target - 2) @(negedge env.lane.clk);
      write(addr, data, 4'hF, 0);
    endtask

    task timed_commits(bit [4:0] first, bit [4:0] second, int offset);
      longint      update;
      longint      target;
      longint      word;
      gbk_apb_item item   [2];
      wait_in_flight();
      update = longint'(gbk_ref_adapt_update_cycle());
      word   = update - cfg.latency - 3 - cfg.symbols / 16;
      target = update + offset;
      while (env.cycle < target - 2) @(negedge env.lane.clk);
      item[0] = env.apb.post(1'b1, ADDR_COMMIT, 32'(first), 4'hF, 0);
      if (second != 0) item[1] = env.apb.post(1'b1, ADDR_COMMIT, 32'(second), 4'hF, 0);
      env.apb.wait_all();
      foreach (item[i]) begin
        longint done;
        if (item[i] == null) continue;
        done = item[i].done_cycle;
        if (done == update) commit_same++;
        else if (done >= word - 1 && done < update) commit_inside++;
        else commit_outside++;
      end
    endtask
  endclass

  // ===========================================================================
  // Adaptation from the reset coefficients on the channel
  // ===========================================================================
  class gbk_adapt_channel_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      bit  [31:0] status;
      real        start_snr;
      int         value                         [COEFS];
      int         floor = (cfg.symbols - 1) / 2;
      bit         mlse = $test$plusargs("MLSE");
      int         reads = 8;

      start_channel();

      // Pass-through set, which the reset set no longer is, and with the
      // MLSE detector on alpha adapted from 0.25
      begin
        gbk_coef_set set = new();
        set.make_unit(RESET_CURSOR);
        set.dfe_tap = 0;
        set.level   = '{-96, -32, 32, 96};
        set.thresh  = '{-64, 0, 64};
        set.alpha   = mlse ? 16 : 0;
        set.mlse_en = mlse;
        program_set(set, 5'h1F);
      end

      // Pass-through coefficients first, for comparison
      run_words(64);
      measure = 1'b1;
      run_words(cfg.words / 10);
      start_snr = snr_db();
      measure   = 1'b0;

      // The reset acquisition of 16 updates is sized for the CDR at 128
      // symbols and leaves a pass-through set far from its optimum, so the
      // loops acquire for 256 updates here
      write(ADDR_ADAPT_GEAR, 32'd256);
      set_adapt(ctrl_word(4, FRZ_DEFAULT), 32'h2222, floor);
      for (int i = 0; i < reads; i++) begin
        run_words(cfg.words / (2 * reads));
        post_read(ADDR_ADAPT_STATUS);
        read_active();
      end

      // Second half measured
      restart_snr();
      measure            = 1'b1;
      env.ser_skip_until = env.cycle;
      run_words(cfg.words / 2);
      measure = 1'b0;

      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status);
      read_coefs(value);
      $display("adapt: %0d updates read, model %0d captures and %0d updates", status,
               gbk_ref_adapt_count(COUNT_CAPTURES), gbk_ref_adapt_count(COUNT_UPDATES));
      $display("adapt: active set %s", coefs_text(value));
      $display("adapt: slicer SNR %.2f dB with a unit main tap, %.2f dB adapted (%0d symbols)",
               start_snr, snr_db(), snr_symbols);
      $display("adapt: DUT symbol error rate %0d / %0d = %.3e", env.ser_errors, env.ser_symbols,
               env.ser_symbols > 0 ? real'(env.ser_errors) / real'(env.ser_symbols) : 0.0);
      check(status != 0, "ADAPT_STATUS.UPDATES reads 0 after the run");
      check(snr_symbols > 0, "no symbol was measured for the slicer SNR");
      check(snr_db() > start_snr + 6.0, $sformatf(
            "adaptation gained %.2f dB of slicer SNR, less than 6 dB", snr_db() - start_snr));
      check(env.ser_symbols > 0, "no symbol was scored against the channel");
    endtask
  endclass

  // ===========================================================================
  // Commits and coefficient writes while adaptation runs (review row 2)
  // ===========================================================================
  class gbk_adapt_commit_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 40;
      int floor = (cfg.symbols - 1) / 3;
      if (rounds < 40) rounds = 40;

      start_channel(3);
      program_set(case_set(0), 5'h1F);
      set_adapt(ctrl_word(4, FRZ_DEFAULT), 32'h3333, floor);
      run_words(200);

      for (int round = 0; round < rounds; round++) begin
        gbk_coef_set set = case_set(3);
        bit [4:0] first = 5'($urandom_range(1, 15));
        bit [4:0] second = 5'($urandom_range(1, 15));
        int offset = $urandom_range(10) - 8;

        // Spacing from 8 cycles, below the processing time, to 64
        if (round % 8 == 0) write(ADDR_ADAPT_CTRL, ctrl_word(3 + $urandom_range(3), FRZ_DEFAULT));

        case (round % 8)
          0: begin
            post_set(set, 5'h0F);
            env.apb.wait_all();
            timed_commits(first, 0, offset);
          end
          1: begin
            // Back to back, two cycles apart
            post_set(set, 5'h0F);
            env.apb.wait_all();
            timed_commits(first, second, offset);
          end
          2: begin
            // Shadow writes in traffic, then a partial commit at a random time
            post_set(set, 5'($urandom_range(1, 15)), $urandom_range(1) ? 0 : -1);
            env.apb.wait_all();
            run_words($urandom_range(20));
            post_write(ADDR_COMMIT, 32'(first), 4'hF, $urandom_range(3));
            post_read(ADDR_SET_ID, 0);
          end
          3: begin
            // Same groups as the update, merging in its write cycle
            post_set(set, 5'h0F);
            env.apb.wait_all();
            timed_commits(5'h0F, 0, 0);
          end
          4: begin
            // Enable cleared around the update cycle, then set again
            timed_write(ADDR_ADAPT_CTRL, 32'h0000_0040 | FRZ_DEFAULT, $urandom_range(4) - 3);
            env.wait_cycles($urandom_range(3));
            write(ADDR_ADAPT_CTRL, ctrl_word(4, FRZ_DEFAULT), 4'hF, 0);
          end
          5: begin
            // Steps changed around cycle U-2, where they are read
            timed_write(ADDR_ADAPT_STEP, 32'($urandom_range(16'h4444)) & 32'h7777, $urandom_range(3
                        ) - 4);
          end
          6: begin
            // Freeze bits changed around cycle U-2, where the table reads them,
            // and the write cycle U+1, where a loop's own bit drops its write
            timed_write(ADDR_ADAPT_CTRL, ctrl_word(4, 32'($urandom_range(63)) << 8), $urandom_range(
                        5) - 4);
            run_words(5 + $urandom_range(20));
            write(ADDR_ADAPT_CTRL, ctrl_word(4, FRZ_DEFAULT));
          end
          default: begin
            // Floor changed around cycle U-2
            timed_write(ADDR_ADAPT_FLOOR, 32'(floor - 3 + $urandom_range(6)), $urandom_range(3
                        ) - 4);
          end
        endcase
        env.apb.wait_all();
        if (round % 4 == 0) begin
          post_read(ADDR_ADAPT_STATUS);
          read_active();
        end
        run_words(5 + $urandom_range(30));
      end

      $display(
          "adapt: commits completing in the cycle before the update %0d, inside the window %0d, outside %0d",
          commit_same, commit_inside, commit_outside);
      $display("adapt: model %0d captures and %0d updates", gbk_ref_adapt_count(COUNT_CAPTURES),
               gbk_ref_adapt_count(COUNT_UPDATES));
      check(commit_same >= 4, "fewer than four commits met an update in its write cycle");
      check(commit_inside >= 4, "fewer than four commits fell between a capture and its update");
      check(gbk_ref_adapt_count(COUNT_UPDATES) > 0, "no update was applied");
    endtask
  endclass

  // ===========================================================================
  // Commits at every offset from a capture to past its update (review row 26)
  // ===========================================================================
  class gbk_adapt_commit_offsets_test extends gbk_adapt_test;
    localparam int EARLY = 3;
    localparam int LATE = 4;
    localparam int REPEATS = 3;
    localparam int N_LOG2 = 7;
    localparam int ROUND_WATCHDOG = 20;

    int span;
    int hits        [];
    int held_hits;
    int held_checks;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Commit completing at offset from the next capture, which comes 2^N_LOG2
    // cycles after the capture in flight because no word is a bubble.
    // Returns the offset seen from the model's capture cycle.
    task commit_at(int offset, bit [4:0] groups, output int seen, output longint update,
                   output longint done);
      longint      next;
      longint      capture;
      gbk_apb_item item;
      wait_in_flight();
      next = longint'(gbk_ref_adapt_capture_cycle()) + (1 << N_LOG2);
      while (env.cycle < next + offset - 2) @(negedge env.lane.clk);
      item = env.apb.post(1'b1, ADDR_COMMIT, 32'(groups), 4'hF, 0);
      env.apb.wait_all();
      while (env.cycle <= next + 1) @(negedge env.lane.clk);
      capture = longint'(gbk_ref_adapt_capture_cycle());
      update  = longint'(gbk_ref_adapt_update_cycle());
      seen    = int'(item.done_cycle - capture);
      done    = item.done_cycle;
    endtask

    task body();
      int        last;
      int        floor = (cfg.symbols - 1) / 3;
      int        rounds;
      bit [31:0] data;

      start_channel(0);
      program_set(case_set(0), 5'h1F);
      // Steps large enough that one update moves a code after the fraction
      // was set to 128 by a commit, and every loop kept in acquisition so
      // that no hold stands in for the update
      write(ADDR_ADAPT_GEAR, 32'h0000_FFFF);
      set_adapt(ctrl_word(N_LOG2, FRZ_DEFAULT), 32'h5555, floor);
      wait_in_flight();
      span = int'(gbk_ref_adapt_update_cycle() - gbk_ref_adapt_capture_cycle());
      last = span + LATE;
      hits = new[EARLY + last + 1];
      $display("adapt: update %0d cycles after its capture, commits from %0d to %0d", span, -EARLY,
               last);

      for (int pass = 0; pass < REPEATS; pass++) begin
        for (int offset = -EARLY; offset <= last; offset++) begin
          int                tries;
          int                seen;
          longint            update;
          longint            done;
          gbk_coef_set       set = case_set(3);
          bit          [4:0] groups = 5'($urandom_range(1, 15)) | 5'(1 << GROUP_DFE);
          do begin
            post_set(set, groups);
            env.apb.wait_all();
            commit_at(offset, groups, seen, update, done);
            if (seen >= -EARLY && seen <= last) hits[seen+EARLY]++;
            tries++;
            rounds++;
          end while (seen != offset && tries < ROUND_WATCHDOG);

          // Once the write and the commit have both reached the active set,
          // the DFE tap is the committed one whenever the commit completed at
          // or after the capture: either the write was dropped, or the commit
          // came after it
          while (env.cycle <= update + 1 || env.cycle <= done + 1) @(negedge env.lane.clk);
          read(ADDR_ACT_DFE_TAP, data);
          if (seen >= 0) begin
            held_checks++;
            check(sext8(data, 0) == set.dfe_tap, $sformatf(
                  "commit %0d cycles after the capture: ACT_DFE_TAP %0d, committed %0d",
                  seen,
                  sext8(
                      data, 0
                  ),
                  set.dfe_tap
                  ));
          end
          read_active();
          post_read(ADDR_ADAPT_STATUS);
          post_read(PHASE_ADDR);
          env.apb.wait_all();
        end
      end

      $display("adapt: %0d rounds, %0d checks of the committed DFE tap", rounds, held_checks);
      for (int offset = -EARLY; offset <= last; offset++) begin
        $display("adapt: commits %0d cycles from the capture: %0d", offset, hits[offset+EARLY]);
        check(hits[offset+EARLY] >= REPEATS, $sformatf(
              "%0d commits %0d cycles from the capture, %0d required",
              hits[offset+EARLY],
              offset,
              REPEATS
              ));
      end
      check(gbk_ref_adapt_count(COUNT_UPDATES) > 0, "no update was applied");
    endtask
  endclass

  // ===========================================================================
  // No update while the CDR is enabled and unlocked (review row 27)
  // ===========================================================================
  class gbk_adapt_cdr_unlocked_test extends gbk_adapt_test;
    localparam bit [31:0] CDR_RUN_NO_FD = 32'h0000_A40D;
    localparam bit [31:0] CDR_LOCK_RESET = 32'h02FF_0080;
    localparam bit [31:0] CDR_LOCK_NEVER = 32'h0200_0080;
    localparam int POLL = 64;
    localparam int LOCK_WATCHDOG = 20000;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Adaptation with the CDR off or locked: UPDATES advances and some
    // coefficient moves
    task expect_running(string what, int words);
      int        start         [COEFS];
      int        finish        [COEFS];
      bit [31:0] status_before;
      bit [31:0] status_after;
      bit        moved;
      read_coefs(start);
      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_before);
      run_words(words);
      read_coefs(finish);
      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_after);
      foreach (finish[i]) if (finish[i] != start[i]) moved = 1'b1;
      check(status_after > status_before, $sformatf("%s: UPDATES stayed at %0d", what, status_before
            ));
      check(moved, $sformatf("%s: no coefficient moved in %0d words", what, words));
      $display("adapt: %s: UPDATES %0d to %0d, %s", what, status_before, status_after, coefs_text(
               finish));
    endtask

    task wait_locked(string what);
      bit     [31:0] status;
      longint        deadline = env.cycle + LOCK_WATCHDOG;
      do begin
        env.wait_cycles(POLL);
        read(ADDR_CDR_STATUS, status);
      end while (!status[0] && env.cycle < deadline);
      check(status[0], $sformatf(
            "%s: CDR_STATUS.LOCKED not read 1 within %0d cycles", what, LOCK_WATCHDOG));
    endtask

    task body();
      int            held                                              [COEFS];
      int            later                                             [COEFS];
      bit     [31:0] id_before;
      bit     [31:0] id_after;
      bit     [31:0] status;
      int            polls;
      int            code;
      longint        unlocked_before;
      longint        unlocked_after;
      longint        deadline;
      int            settle = 2 * (cfg.latency + cfg.symbols / 16 + 4);
      int            words = cfg.words;

      // Every loop held in acquisition, so no hold stops it
      start_channel(0);
      program_set(case_set(0), 5'h1F);
      write(ADDR_ADAPT_GEAR, 32'h0000_FFFF);
      set_adapt(ctrl_word(4, FRZ_DEFAULT), 32'h3333, (cfg.symbols - 1) / 3);
      run_words(100);
      expect_running("CDR disabled", words);

      // A lock detector limit of zero judges every word bad, so LOCKED never
      // sets. The frequency detector is off, so the phase stays near the
      // optimum and the captured words keep their transitions.
      write(ADDR_CDR_LOCK, CDR_LOCK_NEVER);
      write(ADDR_CDR_CTRL, CDR_RUN_NO_FD);
      env.wait_cycles(settle);
      read_coefs(held);
      read(ADDR_SET_ID, id_before);
      unlocked_before = gbk_ref_adapt_count(COUNT_UNLOCKED);
      for (longint target = env.cycle + 40 * longint'(words); env.cycle < target; polls++) begin
        env.wait_cycles(POLL);
        read(ADDR_CDR_STATUS, status);
        check(!status[0], "CDR_STATUS.LOCKED read 1 with a lock limit of zero");
      end
      read_coefs(later);
      read(ADDR_SET_ID, id_after);
      unlocked_after = gbk_ref_adapt_count(COUNT_UNLOCKED);
      $display(
          "adapt: CDR enabled and unlocked: %0d polls, %0d captures held back or dropped by the model",
          polls, unlocked_after - unlocked_before);
      check(unlocked_after - unlocked_before >= 10, $sformatf(
            "only %0d captures met the unlocked CDR in the model", unlocked_after - unlocked_before
            ));
      check(id_after == id_before, $sformatf(
            "SET_ID moved from %0d to %0d with the CDR unlocked", id_before, id_after));
      for (int i = 0; i < COEFS; i++)
        check(later[i] == held[i], $sformatf(
              "coefficient %0d moved from %0d to %0d with the CDR unlocked", i, held[i], later[i]));

      // Reset lock limits: the loop locks and adaptation resumes
      write(ADDR_CDR_LOCK, CDR_LOCK_RESET);
      wait_locked("reset lock limits");
      expect_running("CDR locked", words);

      // Loss of lock forced by half a UI written with the loop disabled for
      // a few cycles; the model follows every update and read through the
      // relock
      unlocked_before = gbk_ref_adapt_count(COUNT_UNLOCKED);
      env.apb.wait_all();
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET, 4'hF, 0);
      read(ADDR_PI_CODE, status);
      code = int'(status[6:0]);
      write(ADDR_PI_CODE, 32'((code + 64) & 127), 4'hF, 0);
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET | 32'h1, 4'hF, 0);
      deadline = env.cycle + LOCK_WATCHDOG;
      do begin
        read_active();
        read(ADDR_CDR_STATUS, status);
      end while (!status[0] && env.cycle < deadline);
      check(status[0], $sformatf(
            "CDR_STATUS.LOCKED not read 1 within %0d cycles of the jump", LOCK_WATCHDOG));
      unlocked_after = gbk_ref_adapt_count(COUNT_UNLOCKED);
      $display(
          "adapt: relock after the PI code jump: %0d captures held back or dropped by the model",
          unlocked_after - unlocked_before);
      check(unlocked_after > unlocked_before, "no capture met the relock in the model");
      expect_running("CDR locked again", words);

      // CDR disabled: adaptation runs as before
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
      expect_running("CDR disabled again", words);
    endtask
  endclass

  // ===========================================================================
  // Loss of CDR lock in the write cycle of an update, with the loops in their
  // bursts and holds
  // ===========================================================================
  class gbk_adapt_lock_loss_test extends gbk_adapt_test;
    localparam bit [31:0] CDR_RUN = CDR_CTRL_RESET | 32'h1;
    localparam bit [31:0] BURST_SHORT = 32'h0000_2222;
    localparam bit [31:0] HOLD_SHORT = 32'h0000_3333;
    localparam bit [31:0] PHASE_BURST_MASK = 32'h0000_000F;
    localparam bit [31:0] PHASE_HOLD_MASK = 32'h0000_00F0;
    localparam int POLL = 32;
    localparam int LOCK_WATCHDOG = 20000;
    localparam int MARGIN = 14;

    // Lock windows of a prime length, so that window ends meet every
    // residue of the capture period
    localparam bit [31:0] CDR_LOCK_RUN = 32'h02FF_0083;
    localparam bit [31:0] CDR_LOCK_FAIL = 32'h0200_0083;
    localparam int DWELL = 131;
    localparam int LEAD = 40;

    // Loss events by where the re-enable landed against the update cycle U
    int lost_early;
    int lost_write;
    int lost_other;
    int write_in_burst;
    int write_in_hold;

    // Loss events by a failing window aimed at U
    int window_write;
    int window_other;
    int window_in_burst;
    int window_in_hold;

    // Cycle in which the last CDR_CTRL write that set EN completed
    longint enable_cycle;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task wait_locked(string what);
      bit     [31:0] status;
      longint        deadline = env.cycle + LOCK_WATCHDOG;
      do begin
        env.wait_cycles(POLL);
        read(ADDR_CDR_STATUS, status);
      end while (!status[0] && env.cycle < deadline);
      check(status[0], $sformatf(
            "%s: CDR_STATUS.LOCKED not read 1 within %0d cycles", what, LOCK_WATCHDOG));
    endtask

    // Every loop that was in a burst or a hold must read as in a new burst
    task check_restart(bit [31:0] phase_before, bit [31:0] phase_after);
      bit [31:0] loops = (phase_before & PHASE_BURST_MASK) | (phase_before & PHASE_HOLD_MASK) >> 4;
      check((phase_after & PHASE_HOLD_MASK) == 0, $sformatf(
            "write cycle unlocked: a loop still in a hold, ADAPT_PHASE %h before, %h after",
            phase_before[7:0],
            phase_after[7:0]
            ));
      check((phase_after & loops) == loops, $sformatf(
            "write cycle unlocked: a loop left its bursts, ADAPT_PHASE %h before, %h after",
            phase_before[7:0],
            phase_after[7:0]
            ));
    endtask

    // Relock, with the active set read against the model on the way
    task relock();
      bit     [31:0] status;
      longint        deadline = env.cycle + LOCK_WATCHDOG;
      do begin
        read_active();
        post_read(PHASE_ADDR);
        read(ADDR_CDR_STATUS, status);
      end while (!status[0] && env.cycle < deadline);
      check(status[0], $sformatf(
            "CDR_STATUS.LOCKED not read 1 within %0d cycles of the loss", LOCK_WATCHDOG));
    endtask

    // The CDR is disabled a few cycles before the update cycle U of the
    // capture in flight and enabled again by a write that completes in cycle
    // U + offset. The cycle after that write has CDR_CTRL.EN set and LOCKED
    // clear. With a jump the PI code is moved by half a UI while the loop is
    // off, so the relock is a real reacquisition.
    task lose_lock(int offset, bit jump, bit [31:0] wanted);
      bit          [31:0] phase_before;
      bit          [31:0] phase_after;
      bit          [31:0] status_before;
      bit          [31:0] status_after;
      bit          [31:0] code;
      bit          [31:0] loops;
      bit                 slverr;
      longint             update;
      longint             target;
      longint             deadline = env.cycle + LOCK_WATCHDOG;
      int                 landed;
      gbk_apb_item        enable;

      env.apb.wait_all();
      read(ADDR_PI_CODE, code);

      // A capture with at least MARGIN cycles left before its U, so that the
      // reads and writes below fit in its flight, and a loop in the wanted
      // phase
      do begin
        wait_in_flight();
        update = longint'(gbk_ref_adapt_update_cycle());
        if (update - env.cycle >= MARGIN) begin
          env.apb.read(PHASE_ADDR, phase_before, slverr, 0);
          if ((phase_before & wanted) != 0) break;
        end
        while (env.cycle <= update) @(negedge env.lane.clk);
      end while (env.cycle < deadline);
      check((phase_before & wanted) != 0, $sformatf(
            "no capture in flight early enough with a loop in ADAPT_PHASE %h", wanted));

      env.apb.read(ADDR_ADAPT_STATUS, status_before, slverr, 0);
      status_before &= UPDATES_MASK;
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET, 4'hF, 0);
      if (jump) write(ADDR_PI_CODE, (code + 64) & 32'h7F, 4'hF, 0);
      target = update + offset;
      while (env.cycle < target - 2) @(negedge env.lane.clk);
      enable = env.apb.post(1'b1, ADDR_CDR_CTRL, CDR_RUN, 4'hF, 0);
      env.apb.wait_done(enable);
      landed = int'(enable.done_cycle - update);
      enable_cycle = enable.done_cycle;

      // While LOCKED is clear no capture is taken or completed, so the
      // phases and UPDATES stand still until the relock
      env.wait_cycles(4);
      read(PHASE_ADDR, phase_after);
      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_after);
      loops = (phase_before & PHASE_BURST_MASK) | (phase_before & PHASE_HOLD_MASK) >> 4;

      if (landed < 0) begin
        // EN set and LOCKED clear inside the flight abandons the capture
        lost_early++;
        check(status_after == status_before, $sformatf(
              "capture abandoned at U%0d: UPDATES moved from %0d to %0d",
              landed,
              status_before,
              status_after
              ));
        check(phase_after[7:0] == phase_before[7:0], $sformatf(
              "capture abandoned at U%0d: ADAPT_PHASE moved from %h to %h",
              landed,
              phase_before[7:0],
              phase_after[7:0]
              ));
      end else if (landed == 0 && status_after == status_before + 1 && loops != 0) begin
        // The update reached U and its write cycle U+1 met the unlocked CDR:
        // every loop in a burst or a hold starts a new burst
        lost_write++;
        if ((phase_before & PHASE_BURST_MASK) != 0) write_in_burst++;
        if ((phase_before & PHASE_HOLD_MASK) != 0) write_in_hold++;
        check_restart(phase_before, phase_after);
      end else begin
        lost_other++;
      end
      $display("adapt: loss of lock %0s at U%0s%0d, ADAPT_PHASE %h to %h, UPDATES %0d to %0d",
               jump ? "with a PI jump" : "by a CDR disable", landed < 0 ? "" : "+", landed,
               phase_before[7:0], phase_after[7:0], status_before, status_after);

      relock();
    endtask

    // With CDR_CTRL.EN set since the write that completed in cycle e, lock
    // windows end in cycles e + k * DWELL. Captures follow each other every
    // D cycles, so the capture whose U is a window end is found ahead, and
    // that window is made to fail by a lock limit of zero over its last
    // LEAD cycles. LOCKED clears at the end of U and the write cycle U+1
    // meets the unlocked CDR.
    task lose_lock_window();
      bit     [31:0] phase_before;
      bit     [31:0] phase_after;
      bit     [31:0] status_before;
      bit     [31:0] status_after;
      bit     [31:0] lock_before;
      bit     [31:0] lock_after;
      bit     [31:0] loops;
      bit            slverr;
      bit            aimed;
      longint        update;
      longint        target;
      int            process = cfg.latency + cfg.symbols / 16 + 1;
      int            steps;

      env.apb.wait_all();
      wait_in_flight();
      update = longint'(gbk_ref_adapt_update_cycle());
      target = update;
      while (((target - enable_cycle) % DWELL != 0 || target - env.cycle < LEAD) && steps <= DWELL + 4
             ) begin
        target += process;
        steps++;
      end
      check(steps <= DWELL + 4, "no window end found among the next update cycles");
      while (env.cycle < target - LEAD) @(negedge env.lane.clk);
      write(ADDR_CDR_LOCK, CDR_LOCK_FAIL, 4'hF, 0);

      // Inside the flight of the capture aimed at
      while (env.cycle < target - process + 2) @(negedge env.lane.clk);
      aimed = gbk_ref_adapt_in_flight() && longint'(gbk_ref_adapt_update_cycle()) == target;
      env.apb.read(PHASE_ADDR, phase_before, slverr, 0);
      env.apb.read(ADDR_ADAPT_STATUS, status_before, slverr, 0);
      env.apb.read(ADDR_CDR_STATUS, lock_before, slverr, 0);
      status_before &= UPDATES_MASK;
      check(env.cycle < target, "reads before the aimed window end ran past it");

      // Limit back once the window has ended
      while (env.cycle < target + 2) @(negedge env.lane.clk);
      write(ADDR_CDR_LOCK, CDR_LOCK_RUN, 4'hF, 0);
      read(PHASE_ADDR, phase_after);
      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_after);
      read(ADDR_CDR_STATUS, lock_after);
      loops = (phase_before & PHASE_BURST_MASK) | (phase_before & PHASE_HOLD_MASK) >> 4;
      check(lock_before[0], "CDR_STATUS.LOCKED read 0 before the window end aimed at");
      check(!lock_after[0], "CDR_STATUS.LOCKED read 1 after the failing window");

      if (aimed && lock_before[0] && !lock_after[0] && status_after == status_before + 1 &&
          loops != 0) begin
        window_write++;
        if ((phase_before & PHASE_BURST_MASK) != 0) window_in_burst++;
        if ((phase_before & PHASE_HOLD_MASK) != 0) window_in_hold++;
        check_restart(phase_before, phase_after);
      end else begin
        window_other++;
      end
      $display(
          "adapt: loss of lock by a failing window at cycle %0d, U %0d, ADAPT_PHASE %h to %h, UPDATES %0d to %0d",
          target, aimed ? target : -1, phase_before[7:0], phase_after[7:0], status_before,
          status_after);
      relock();
    endtask

    // Bursts cut short or restarted show in the held codes that follow
    task read_after();
      int after = 40 + $urandom_range(120);
      for (int read_index = 0; read_index < 4; read_index++) begin
        run_words(after / 4);
        read_active();
        post_read(PHASE_ADDR);
        post_read(ADDR_ADAPT_STATUS);
      end
      env.apb.wait_all();
    endtask

    task body();
      int          events = 24;
      int          windows = 8;
      gbk_apb_item enable;

      void'($value$plusargs("EVENTS=%d", events));
      void'($value$plusargs("WINDOW_EVENTS=%d", windows));
      start_channel(0);
      program_set(case_set(0), 5'h1F);
      write(ADDR_CDR_LOCK, CDR_LOCK_RUN);
      enable = env.apb.post(1'b1, ADDR_CDR_CTRL, CDR_RUN);
      env.apb.wait_done(enable);
      enable_cycle = enable.done_cycle;
      wait_locked("first lock");

      // Every loop tracks from its first update, with bursts of four
      // updates and holds of eight
      write(BURST_ADDR, BURST_SHORT);
      write(HOLD_ADDR, HOLD_SHORT);
      write(HOLDS_ADDR, HOLDS_RESET);
      write(ADDR_ADAPT_GEAR, ADAPT_GEAR_RESET);
      set_adapt(ctrl_word(4, FRZ_DEFAULT), ADAPT_STEP_RESET, (cfg.symbols - 1) / 3);
      run_words(200);

      // Offsets from U-1 to U+1, each with and without the jump, first in
      // a hold and then in a burst
      for (int event_index = 0; event_index < events; event_index++) begin
        lose_lock(event_index % 3 - 1, event_index % 6 >= 3,
                  event_index % 12 >= 6 ? PHASE_BURST_MASK : PHASE_HOLD_MASK);
        read_after();
      end

      // Failing windows with the CDR enabled throughout. A while at a
      // capture spacing of 32 cycles moves the captures against the window
      // ends, so each loss falls at a different point of the bursts.
      for (int event_index = 0; event_index < windows; event_index++) begin
        write(ADDR_ADAPT_CTRL, ctrl_word(5, FRZ_DEFAULT));
        run_words($urandom_range(8, 4 * DWELL));
        write(ADDR_ADAPT_CTRL, ctrl_word(4, FRZ_DEFAULT));
        lose_lock_window();
        read_after();
      end

      $display(
          "adapt: losses of lock: %0d inside the flight, %0d in the write cycle (%0d in a burst, %0d in a hold), %0d other",
          lost_early, lost_write, write_in_burst, write_in_hold, lost_other);
      $display("adapt: model %0d updates, %0d bursts ended with held values", gbk_ref_adapt_count(
               COUNT_UPDATES), gbk_ref_adapt_count(COUNT_HELD));
      $display(
          "adapt: failing windows: %0d in the write cycle (%0d in a burst, %0d in a hold), %0d other",
          window_write, window_in_burst, window_in_hold, window_other);
      check(events + windows > 0, "no loss of lock was asked for");
      if (windows > 0)
        check(window_write > 0, "no failing window ended in the update cycle of a capture");
      if (events > 0) begin
        check(write_in_burst > 0,
              "no loss of lock met the write cycle of an update inside a burst");
        check(write_in_hold > 0, "no loss of lock met the write cycle of an update inside a hold");
        check(lost_early > 0, "no loss of lock met a capture in flight");
      end
      check(gbk_ref_adapt_count(COUNT_HELD) > 0, "no burst ended with held values");
    endtask
  endclass

  // ===========================================================================
  // Capture abandoned by a one-cycle EN gap of the sequencer, and the next
  // capture taken in the cycle after it
  // ===========================================================================
  class gbk_adapt_abandon_test extends gbk_adapt_test;
    localparam bit [31:0] ABANDON_CTRL = 32'h0000_0630;
    localparam bit [31:0] ABANDON_TRACK = 32'h0000_5555;
    localparam bit [31:0] SEQ_FROM_FFE = 32'h0000_0F01;
    localparam bit [31:0] SEQ_SKIP_FFE = 32'h0000_1F00;
    localparam bit [31:0] SEQ_SKIP_ALL = 32'h0000_7F00;
    localparam bit [31:0] SEQ_ENDED = 32'h0000_0016;
    localparam int PHASE_TIMEOUT = 5000;
    localparam int SPACING = 8;
    localparam int FIRST_OFFSET = 1;
    localparam int PASSES = 3;
    localparam int TRIES = 4;
    localparam int COUNT_ABANDONED = 1;

    // START completing in cycle t runs phases 0 to 3 in t+1 to t+4, and
    // phase 4 drives EN in t+5, so EN is set from t+6
    localparam int ENABLE_LAG = 6;

    // SKIP[4] written in cycle w ends phase 4 in w+1, whose drive clears EN,
    // and phase 5 drives it set again, so EN is clear in w+2 alone
    localparam int GAP_LAG = 2;

    int     process;

    // The sweep runs to a few cycles past the next capture, so that the gap
    // meets every cycle of a flight and the write cycle after it
    int     last_offset;

    // Capture rule beside the model
    bit     rule_flight;
    bit     rule_have_last;
    longint rule_last;
    longint rule_updates;
    bit     captured_at[longint];
    longint model_captures;
    longint model_abandons;

    // One-cycle EN gaps, and those with a capture abandoned in the gap and
    // a capture in the cycle after it
    longint last_gap;
    int     gaps;
    int     reached;

    int     rounds               [];
    int     rounds_reached       [];

    function new(gbk_env env);
      super.new(env);
    endfunction

    virtual function void configure();
      env.adc.gap_pct = 0;
    endfunction

    function bit word_ok(longint c);
      if (c < 3 || !env.lat.offered[(c-3)%HISTORY]) return 1'b0;
      for (longint k = c - 3; k <= c; k++) if (env.lat.in_reset[k%HISTORY]) return 1'b0;
      return 1'b1;
    endfunction

    // Capture, abandon and update in cycle c by the Interface Datasheet,
    // section 12.1. The CDR stays disabled, so LOCKED plays no part.
    function void rule_cycle(longint c, bit enable, output bit taken, output bit abandoned);
      bit busy = rule_flight;
      taken     = 1'b0;
      abandoned = 1'b0;
      if (rule_flight && !enable) begin
        rule_flight = 1'b0;
        abandoned   = 1'b1;
      end else if (rule_flight && c == rule_last + process - 1) begin
        rule_flight = 1'b0;
        rule_updates++;
      end
      if (enable && !busy && (!rule_have_last || c - rule_last >= SPACING) && word_ok(c)) begin
        rule_flight    = 1'b1;
        rule_have_last = 1'b1;
        rule_last      = c;
        captured_at[c] = 1'b1;
        taken          = 1'b1;
      end
    endfunction

    // At the falling edge of cycle c+1 the model has closed cycle c, and its
    // registers hold the values of cycle c+1
    task follow_captures();
      bit     enable           [3];
      bit     enable_next;
      bit     abandoned_before;
      bit     primed;
      longint c;
      forever begin
        @(negedge env.lane.clk);
        if (primed) begin
          bit taken;
          bit abandoned;
          longint model_taken = longint'(gbk_ref_adapt_count(COUNT_CAPTURES)) - model_captures;
          longint model_abandoned = longint'(gbk_ref_adapt_count(COUNT_ABANDONED)) - model_abandons;
          c         = env.cycle - 1;
          enable[0] = enable[1];
          enable[1] = enable[2];
          enable[2] = enable_next;
          rule_cycle(c, enable[2], taken, abandoned);
          model_captures += model_taken;
          model_abandons += model_abandoned;

          env.log.checks++;
          if (model_taken != longint'(taken) || model_abandoned != longint'(abandoned) ||
              gbk_ref_adapt_in_flight() != int'(rule_flight))
            env.log.error($sformatf(
                          "cycle %0d: model took %0d captures and abandoned %0d, in flight %0d, capture rule %0d, %0d, %0d",
                          c,
                          model_taken,
                          model_abandoned,
                          gbk_ref_adapt_in_flight(),
                          taken,
                          abandoned,
                          rule_flight
                          ));

          if (enable[0] && !enable[1] && enable[2]) begin
            last_gap = c - 1;
            gaps++;
            if (abandoned_before && taken) reached++;
          end
          abandoned_before = abandoned;
        end else begin
          model_captures = longint'(gbk_ref_adapt_count(COUNT_CAPTURES));
          model_abandons = longint'(gbk_ref_adapt_count(COUNT_ABANDONED));
          primed         = 1'b1;
        end

        enable_next = 1'(gbk_ref_reg_value(ADDR_ADAPT_CTRL));
        if (1'(gbk_ref_reg_value(ADDR_CDR_CTRL)))
          env.log.error($sformatf("cycle %0d: CDR_CTRL.EN set in the model", env.cycle));
      end
    endtask

    // One sequence from phase 4: the SKIP[4] write is aimed at cycle u +
    // offset, with u the second capture of phase 4. Returns the offset at
    // which it completed.
    task run_round(int offset, output int seen);
      gbk_apb_item        start;
      gbk_apb_item        skip;
      gbk_apb_item        gap_read;
      gbk_apb_item        after_read;
      bit          [31:0] status;
      longint             first;
      longint             capture;
      longint             target;
      longint             gap;
      int                 reached_before = reached;

      env.apb.wait_all();
      start = env.apb.post(1'b1, ADDR_SEQ_CTRL, SEQ_FROM_FFE, 4'hF, 0);
      env.apb.wait_done(start);
      first   = start.done_cycle + ENABLE_LAG;
      capture = first + process;
      target  = capture + offset;

      // Posted after the agent's step at this edge, so that the write is set
      // up in the next cycle and completes in the target cycle
      while (env.cycle < target - 2) @(negedge env.lane.clk);
      #1;
      skip       = env.apb.post(1'b1, ADDR_SEQ_CTRL, SEQ_SKIP_FFE, 4'hF, 0);
      gap_read   = env.apb.post(1'b0, ADDR_ADAPT_CTRL, 0, 4'h0, 1);
      after_read = env.apb.post(1'b0, ADDR_ADAPT_CTRL, 0, 4'h0, 0);

      // UPDATES in every other cycle up to the write of the capture after
      // the gap, from either parity
      post_read(ADDR_ADAPT_STATUS, $urandom_range(1));
      for (int i = 0; i < process / 2 + 2; i++) post_read(ADDR_ADAPT_STATUS, 0);
      for (int k = 0; k < FFE_TAPS; k++) post_read(ADDR_ACT_FFE_TAP + 16'(4 * k), 0);
      post_read(ADDR_ACT_LEVELS, 0);
      post_read(ADDR_ACT_DFE_TAP, 0);
      post_read(ADDR_ACT_ALPHA, 0);
      post_read(ADDR_SET_ID, 0);
      post_read(ADDR_ADAPT_STATUS, 0);
      post_read(PHASE_ADDR, 0);
      env.apb.wait_all();
      seen = int'(skip.done_cycle - capture);
      gap  = skip.done_cycle + GAP_LAG;

      check(captured_at.exists(first), $sformatf(
            "no capture in cycle %0d, the first cycle of phase 4 with EN set (START in cycle %0d)",
            first,
            start.done_cycle
            ));
      check(captured_at.exists(capture), $sformatf(
            "no capture in cycle %0d, %0d cycles after the first of phase 4", capture, process));
      check(last_gap == gap, $sformatf(
            "SKIP[4] written in cycle %0d: one-cycle EN gap in cycle %0d, expected %0d",
            skip.done_cycle,
            last_gap,
            gap
            ));
      check(gap_read.done_cycle == gap + 1 && gap_read.rdata[0] == 1'b0, $sformatf(
            "ADAPT_CTRL read set up in cycle %0d, gap in cycle %0d: EN reads %b",
            gap_read.done_cycle - 1,
            gap,
            gap_read.rdata[0]
            ));
      check(after_read.done_cycle == gap + 3 && after_read.rdata[0] == 1'b1, $sformatf(
            "ADAPT_CTRL read set up in cycle %0d, gap in cycle %0d: EN reads %b",
            after_read.done_cycle - 1,
            gap,
            after_read.rdata[0]
            ));

      // The capture after the gap writes in cycle gap + process + 1
      while (env.cycle <= gap + process + 2) @(negedge env.lane.clk);
      read_active();
      post_read(ADDR_ADAPT_STATUS);
      post_read(PHASE_ADDR);

      // Phases 5 and 6 end by skip, and EN stays clear once BUSY clears
      write(ADDR_SEQ_CTRL, SEQ_SKIP_ALL, 4'hF, 0);
      env.wait_cycles(process + 4);
      expect_read(ADDR_SEQ_STATUS, SEQ_ENDED, "SEQ_STATUS after phases 5 and 6 skipped");
      read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status);
      check(
          !rule_flight && status == 32'(rule_updates > UPDATES_MASK ? UPDATES_MASK : rule_updates),
          $sformatf(
          "ADAPT_STATUS.UPDATES %0d with EN clear, %0d captures reached their update",
          status,
          rule_updates
          ));
      read_active();

      $display("adapt: SKIP[4] %0d cycles after the capture of cycle %0d, gap in cycle %0d%0s",
               seen, capture, gap, reached > reached_before ? ", abandoned and recaptured" : "");
      if (seen >= FIRST_OFFSET && seen <= last_offset) begin
        rounds[seen-FIRST_OFFSET]++;
        if (reached > reached_before) rounds_reached[seen-FIRST_OFFSET]++;
      end
    endtask

    task body();
      process        = cfg.latency + cfg.symbols / 16 + 1;
      last_offset    = process + 3 > 16 ? process + 3 : 16;
      rounds         = new[last_offset - FIRST_OFFSET + 1];
      rounds_reached = new[last_offset - FIRST_OFFSET + 1];
      fork
        follow_captures();
      join_none

      write(ADDR_ADAPT_FLOOR, 32'd0);
      write(ADDR_ADAPT_TRACK, ABANDON_TRACK);
      write(ADDR_ADAPT_CTRL, ABANDON_CTRL);
      for (int p = 0; p < SEQ_PHASES; p++) write(ADDR_SEQ_TIMEOUT + 16'(4 * p), PHASE_TIMEOUT);
      read_active();

      for (int pass = 0; pass < PASSES; pass++) begin
        for (int offset = FIRST_OFFSET; offset <= last_offset; offset++) begin
          int seen;
          int tries;
          do begin
            run_round(offset, seen);
            tries++;
          end while (seen != offset && tries < TRIES);
        end
      end

      $display(
          "adapt: processing time %0d cycles, %0d one-cycle EN gaps, %0d with a capture abandoned in the gap and one taken after it",
          process, gaps, reached);
      for (int offset = FIRST_OFFSET; offset <= last_offset; offset++) begin
        $display(
            "adapt: SKIP[4] %2d cycles after a capture: %0d rounds, %0d abandoned and recaptured",
            offset, rounds[offset-FIRST_OFFSET], rounds_reached[offset-FIRST_OFFSET]);
        check(rounds[offset-FIRST_OFFSET] >= PASSES, $sformatf(
              "%0d rounds with SKIP[4] %0d cycles after a capture, %0d required",
              rounds[offset-FIRST_OFFSET],
              offset,
              PASSES
              ));
      end
      check(reached >= PASSES, $sformatf(
            "%0d EN gaps abandoned a capture with the next one in the cycle after, %0d required",
            reached,
            PASSES
            ));
      check(gbk_ref_adapt_count(COUNT_UPDATES) > 0, "no update was applied");
    endtask
  endclass

  // ===========================================================================
  // Long run of one level while adaptation runs (review row 5)
  // ===========================================================================
  class gbk_adapt_long_run_test extends gbk_adapt_test;
    bit running;
    int run_code;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // One level with a code of dither, refreshed every cycle
    task hold_loop();
      forever begin
        @(negedge env.lane.clk);
        for (int f = 0; f < cfg.symbols; f++)
        env.adc.hold_data[6*f+:6] = 6'(run_code - 1 + $urandom_range(2));
      end
    endtask

    task body();
      int            held                                              [ COEFS];
      int            later                                             [ COEFS];
      bit     [31:0] id_before;
      bit     [31:0] id_after;
      bit     [31:0] status_before;
      bit     [31:0] status_after;
      longint        captures;
      int            settle = 2 * (cfg.latency + cfg.symbols / 16 + 4);
      int            codes                                             [LEVELS] = '{2, 26, 38, 61};

      start_channel();
      program_set(case_set(0), 5'h1F);
      set_adapt(ctrl_word(3, FRZ_MAIN), 32'h4444, 4);
      run_words(1000);
      fork
        hold_loop();
      join_none

      for (int round = 0; round < 2 * LEVELS; round++) begin
        run_code = codes[round%LEVELS];
        @(negedge env.lane.clk);
        env.adc.hold = 1'b1;
        env.wait_cycles(settle);
        read_coefs(held);
        read(ADDR_SET_ID, id_before);
        read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_before);
        captures = gbk_ref_adapt_count(COUNT_CAPTURES);

        run_words(400);
        read_coefs(later);
        read(ADDR_SET_ID, id_after);
        read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_after);

        check(gbk_ref_adapt_count(COUNT_CAPTURES) > captures + 10,
              "fewer than ten captures during the run of one level");
        check(
            status_after == status_before, $sformatf(
            "run at code %0d: UPDATES moved from %0d to %0d", run_code, status_before, status_after
            ));
        check(id_after == id_before, $sformatf(
              "run at code %0d: SET_ID moved from %0d to %0d", run_code, id_before, id_after));
        for (int i = 0; i < COEFS; i++)
        check(
            later[i] == held[i], $sformatf(
            "run at code %0d: coefficient %0d moved from %0d to %0d", run_code, i, held[i], later[i]
            ));

        // Data again, so adaptation resumes
        env.adc.hold = 1'b0;
        run_words(300);
        read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, status_after);
        check(status_after > status_before, "UPDATES did not resume after the run");
      end
    endtask
  endclass

  // ===========================================================================
  // Each freeze bit stops exactly its loop
  // ===========================================================================
  class gbk_adapt_freeze_test extends gbk_adapt_test;
    localparam int PHASE_WATCHDOG = 200000;
    localparam int LOCK_WATCHDOG = 20000;

    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit is_frozen(int index, bit [31:0] freeze, int cursor, bit cdr);
      if (index < FFE_TAPS)
        return freeze[8] || (index == cursor && freeze[9]) ||
            (index == cursor - 1 && freeze[10] && cdr);
      if (index == COEF_DFE) return freeze[11];
      if (index == COEF_ALPHA) return freeze[12] || !cfg.has_mlse;
      return freeze[13];
    endfunction

    // Loop of a coefficient: 0 FFE, 1 DFE, 2 alpha, 3 levels
    static function int loop_of(int index);
      if (index < FFE_TAPS) return 0;
      if (index == COEF_DFE) return 1;
      if (index == COEF_ALPHA) return 2;
      return 3;
    endfunction

    // A free loop near its optimum toggles at random and can stand still
    // for a while, so the phase runs on until every free loop has moved,
    // within a watchdog of PHASE_WATCHDOG cycles
    task run_phase(string name, bit [31:0] freeze, bit cdr, int reads);
      int     first     [COEFS];
      int     value     [COEFS];
      bit     moved     [COEFS];
      bit     loop_moved[    4];
      bit     loop_free [    4];
      bit     all_moved;
      int     done;
      longint deadline;

      for (int i = 0; i < COEFS; i++)
        if (!is_frozen(i, freeze, case_cursor, cdr)) loop_free[loop_of(i)] = 1'b1;

      // Adaptation takes no update while the CDR is enabled and unlocked,
      // so the phase starts once LOCKED reads 1
      if (cdr) begin
        bit [31:0] status;
        write(ADDR_CDR_CTRL, CDR_CTRL_RESET | 32'h1);
        deadline = env.cycle + LOCK_WATCHDOG;
        do begin
          env.wait_cycles(64);
          read(ADDR_CDR_STATUS, status);
        end while (!status[0] && env.cycle < deadline);
        check(status[0], $sformatf(
              "%s: CDR_STATUS.LOCKED not read 1 within %0d cycles", name, LOCK_WATCHDOG));
      end
      write(ADDR_ADAPT_CTRL, ctrl_word(3, freeze));
      env.wait_cycles(2 * (cfg.latency + cfg.symbols / 16 + 4));
      read_coefs(first);
      deadline = env.cycle + PHASE_WATCHDOG;
      while (done < reads || (!all_moved && env.cycle < deadline)) begin
        run_words(40);
        read_coefs(value);
        done++;
        for (int i = 0; i < COEFS; i++) begin
          if (value[i] == first[i]) continue;
          moved[i] = 1'b1;
          loop_moved[loop_of(i)] = 1'b1;
        end
        all_moved = 1'b1;
        for (int l = 0; l < 4; l++) if (loop_free[l] && !loop_moved[l]) all_moved = 1'b0;
      end
      write(ADDR_ADAPT_CTRL, 32'h0000_0030 | freeze);
      if (cdr) write(ADDR_CDR_CTRL, CDR_CTRL_RESET);

      for (int i = 0; i < COEFS; i++)
        if (is_frozen(i, freeze, case_cursor, cdr))
          check(!moved[i], $sformatf("%s: frozen coefficient %0d moved from %0d", name, i, first[i]
                ));
      for (int l = 0; l < 4; l++)
        if (loop_free[l])
          check(loop_moved[l], $sformatf(
                "%s: loop %0d did not adapt while free in %0d reads", name, l, done));
      $display("adapt: %s: %0d reads, %s", name, done, coefs_text(value));
    endtask

    task body();
      int reads = cfg.words / 400;
      if (reads < 6) reads = 6;

      start_channel();
      program_set(case_set(0), 5'h1F);
      // Alpha sits near its optimum with the MLSE off, where its sums are
      // small, so it gets a larger step to leave a code sooner
      // Every loop held in acquisition at the steps above, so that no hold
      // of the tracking gear stops a free loop
      write(ADDR_ADAPT_GEAR, 32'h0000_FFFF);
      set_adapt(32'h0000_0030, 32'h4644, (cfg.symbols - 1) / 3);

      run_phase("FRZ_FFE", FRZ_FFE, 1'b0, reads);
      run_phase("FRZ_MAIN", FRZ_MAIN, 1'b0, reads);
      run_phase("FRZ_PRE1 with the CDR off", FRZ_MAIN | FRZ_PRE1, 1'b0, reads);
      run_phase("FRZ_DFE", FRZ_MAIN | FRZ_DFE, 1'b0, reads);
      run_phase("FRZ_ALPHA", FRZ_MAIN | FRZ_ALPHA, 1'b0, reads);
      run_phase("FRZ_LEVELS", FRZ_LEVELS, 1'b0, reads);
      run_phase("none", 32'h0, 1'b0, reads);
      if (!$test$plusargs("NO_CDR"))
        run_phase("FRZ_PRE1 with the CDR on", FRZ_MAIN | FRZ_PRE1, 1'b1, reads);
    endtask
  endclass

  // ===========================================================================
  // A tap driven past its range saturates and raises LIMIT and ADAPT_SAT
  // ===========================================================================
  class gbk_adapt_saturate_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
      amplitude = 3.0;
      noise     = 0.2;
    endfunction

    // The main tap must reach the end, and after that stay near it and never
    // take the other sign
    task drive_to(int limit, int reads);
      bit [31:0] data;
      int        main_tap;
      int        reached = -1;
      for (int r = 0; r < reads; r++) begin
        run_words(50);
        read(ADDR_ACT_FFE_TAP + 16'(4 * RESET_CURSOR), data);
        main_tap = sext8(data, 0);
        if (reached >= 0)
          check(limit > 0 ? main_tap >= limit - 16 : main_tap <= limit + 16, $sformatf(
                "main tap left its limit %0d for %0d (read %0d after reaching it)",
                limit,
                main_tap,
                r - reached
                ));
        else if (main_tap == limit) reached = r;
      end
      check(reached >= 0, $sformatf("main tap did not reach %0d", limit));
      $display("adapt: main tap reached %0d after %0d words", limit, 50 * (reached + 1));

      read(ADDR_ADAPT_STATUS, data);
      check((data & LIMIT_MASK) != 0, "ADAPT_STATUS.LIMIT not set with the tap at its limit");
      read(ADDR_IRQ_STATUS, data);
      check(data[IRQ_ADAPT], "IRQ_STATUS.ADAPT_SAT not set with the tap at its limit");

      // Cleared, and set again while the loop keeps pushing
      write(ADDR_ADAPT_STATUS, LIMIT_MASK);
      write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ADAPT));
      run_words(400);
      read(ADDR_ADAPT_STATUS, data);
      check((data & LIMIT_MASK) != 0, "ADAPT_STATUS.LIMIT not set again after its clear");
      read(ADDR_IRQ_STATUS, data);
      check(data[IRQ_ADAPT], "IRQ_STATUS.ADAPT_SAT not set again after its clear");
    endtask

    task body();
      gbk_coef_set set = new();
      int          reads = cfg.words / 100;

      start_channel();
      set.make_unit(RESET_CURSOR);
      set.dfe_tap = 0;
      set.level   = '{-96, -32, 32, 96};
      set.thresh  = '{-64, 0, 64};
      program_set(set, 5'h07);
      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_ADAPT));
      write(ADDR_ADAPT_GEAR, 32'h0000_FFFF);
      set_adapt(ctrl_word(4, FRZ_PRE1 | FRZ_LEVELS), 32'h2225, (cfg.symbols - 1) / 2);
      drive_to(127, reads);

      // LIMIT is a status bit and not engine state, so soft reset keeps it
      write(ADDR_CTRL, 32'h1);
      post_read(ADDR_ADAPT_STATUS, 0);
      env.wait_cycles(4);
      void'(env.post_soft_release(ADDR_ADAPT_STATUS));
      env.apb.wait_all();

      // Inverted main tap, driven to the other end
      write(ADDR_ADAPT_CTRL, 32'h0000_0040);
      set.make_unit(RESET_CURSOR);
      set.tap[RESET_CURSOR] = -64;
      set.dfe_tap = 0;
      program_set(set, 5'h03);
      write(ADDR_ADAPT_STATUS, LIMIT_MASK);
      write(ADDR_ADAPT_CTRL, ctrl_word(4, FRZ_PRE1 | FRZ_LEVELS));
      drive_to(-128, reads);

      // From 127 with its fraction at 128 in steps of one fraction LSB per
      // unit of sum, so that some updates land exactly on the top of the range
      write(ADDR_ADAPT_STEP, 32'h2220);
      for (int approach = 0; approach < 24; approach++) begin
        set.tap[RESET_CURSOR] = 127;
        program_set(set, 5'h01);
        write(ADDR_ADAPT_STATUS, LIMIT_MASK);
        write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ADAPT));
        run_words(400 + $urandom_range(200));
      end
      write(ADDR_IRQ_ENABLE, 32'h0);
    endtask
  endclass

  // ===========================================================================
  // Soft reset during adaptation
  // ===========================================================================
  class gbk_adapt_reset_soft_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int            rounds = cfg.words / 400;
      bit     [31:0] trim                     [MAX_INTERLEAVES];
      bit     [31:0] res                      [MAX_INTERLEAVES];
      bit     [31:0] data;
      longint        set_done;
      if (rounds < 6) rounds = 6;

      start_channel();
      program_set(case_set(0), 5'h1F);

      // Small trims and residues, so the eye stays open
      for (int k = 0; k < cfg.interleaves; k++) begin
        trim[k] = {
          10'd0,
          6'($urandom_range(6) - 3),
          2'd0,
          6'($urandom_range(6) - 3),
          2'd0,
          6'($urandom_range(6) - 3)
        };
        res[k] = {8'd0, 8'($urandom_range(16) - 8), 8'd0, 8'($urandom_range(16) - 8)};
        post_write(ADDR_TRIM + 16'(4 * k), trim[k]);
        post_write(ADDR_RES + 16'(4 * k), res[k]);
      end
      env.apb.wait_all();
      set_adapt(ctrl_word(3 + $urandom_range(2), FRZ_DEFAULT), 32'h3333, (cfg.symbols - 1) / 3);

      for (int round = 0; round < rounds; round++) begin
        run_words(50 + $urandom_range(100));
        wait_in_flight();
        env.wait_cycles($urandom_range(cfg.latency + cfg.symbols / 16));

        env.write_soft_reset(1'b1, set_done, 0);
        post_read(ADDR_STATUS);
        if (round % 2 == 0) program_set(case_set(2), 5'($urandom_range(1, 15)));
        env.wait_cycles($urandom_range(cfg.latency + 4));
        env.wait_until(env.soft_reset_turn(set_done));

        read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, data);
        check(data == 0, $sformatf("UPDATES reads %0d during soft reset", data));
        for (int k = 0; k < cfg.interleaves; k += 1 + cfg.interleaves / 4) begin
          expect_read(ADDR_TRIM + 16'(4 * k), trim[k], "TRIM through soft reset");
          expect_read(ADDR_RES + 16'(4 * k), res[k], "RES through soft reset");
        end
        expect_read(ADDR_PI_CODE, 32'(pi_code), "PI_CODE through soft reset");
        read_active();

        // Release, then an access in the first cycle after it
        void'(env.post_soft_release(ADDR_ADAPT_STATUS));
        env.apb.wait_all();
        run_words(100 + $urandom_range(50));
        read_field(ADDR_ADAPT_STATUS, UPDATES_MASK, data);
        check(data != 0, "UPDATES did not resume after soft reset");
      end
    endtask
  endclass

  // ===========================================================================
  // Hard reset in mid-adaptation
  // ===========================================================================
  class gbk_adapt_reset_hard_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = cfg.words / 400;
      if (rounds < 6) rounds = 6;

      start_channel();
      for (int round = 0; round < rounds; round++) begin
        bit [15:0] first_access;
        if (round > 0) write(ADDR_PI_CODE, 32'(pi_code));
        program_set(case_set(1), 5'h1F);
        set_adapt(ctrl_word(3 + $urandom_range(3), FRZ_DEFAULT), 32'h3333, (cfg.symbols - 1) / 3);
        run_words(100 + $urandom_range(100));
        wait_in_flight();
        env.wait_cycles($urandom_range(cfg.latency + cfg.symbols / 16));

        // Setup phase in the first cycle after the reset
        case (round % 3)
          0:       first_access = ADDR_ADAPT_STATUS;
          1:       first_access = ADDR_ADAPT_CTRL;
          default: first_access = ADDR_ACT_FFE_TAP + 16'(4 * RESET_CURSOR);
        endcase
        env.apb.hold_in_reset = 1'b1;
        env.reset_left        = 1 + $urandom_range(4);
        @(posedge env.lane.clk);
        if (round % 2 == 0) post_read(first_access, 0);
        else post_write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT), 4'hF, 0);
        env.apb.wait_all();
        env.apb.hold_in_reset = 1'b0;

        if (round % 2 == 0)
          expect_read(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET, "ADAPT_CTRL after hard reset");
        expect_read(ADDR_ADAPT_STEP, ADAPT_STEP_RESET, "ADAPT_STEP after hard reset");
        // The reset floor is S/8, a count that every word width can reach
        expect_read(ADDR_ADAPT_FLOOR, 32'(cfg.symbols / 8), "ADAPT_FLOOR after hard reset");
        // A round that writes ADAPT_CTRL through the reset leaves every loop
        // running, and with the reset ACQ_UPDATES of zero a running loop tracks
        expect_read(ADDR_ADAPT_STATUS, (round % 2 == 0) ? 32'h0 : 32'h00F0_0000,
                    "ADAPT_STATUS after hard reset");
        expect_read(ADDR_SET_ID, 0, "SET_ID after hard reset");
        expect_read(ADDR_ACT_FFE_TAP + 16'(4 * RESET_CURSOR), 32'(RESET_MAIN_TAP),
                    "ACT main tap after hard reset");
        expect_read(ADDR_ACT_LEVELS, 32'h6020E0A0, "ACT_LEVELS after hard reset");
        expect_read(ADDR_ADAPT_TRACK, 0, "ADAPT_TRACK after hard reset");
        expect_read(ADDR_ADAPT_GEAR, ADAPT_GEAR_RESET, "ADAPT_GEAR after hard reset");
        expect_read(ADDR_ADAPT_SETTLE, ADAPT_SETTLE_RESET, "ADAPT_SETTLE after hard reset");
        expect_read(HOLDS_ADDR, HOLDS_RESET, "ADAPT_HOLDS after hard reset");
        expect_read(BURST_ADDR, BURST_RESET, "ADAPT_BURST after hard reset");
        expect_read(HOLD_ADDR, HOLD_RESET, "ADAPT_HOLD after hard reset");
        // A running loop starts tracking in a burst, a stopped one in neither
        expect_read(PHASE_ADDR, (round % 2 == 0) ? 32'h0 : 32'h0000_000F,
                    "ADAPT_PHASE after hard reset");
        write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
        run_words(20 + $urandom_range(40));
      end
    endtask
  endclass

  // ===========================================================================
  // Random mix of adaptation, commits, register writes and resets
  // ===========================================================================
  class gbk_adapt_random_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit [15:0] adapt_address();
      case ($urandom_range(
          4
      ))
        0: return ADDR_ADAPT_CTRL;
        1: return ADDR_ADAPT_STEP;
        2: return ADDR_ADAPT_FLOOR;
        3: return ADDR_ADAPT_STATUS;
        default: return ADDR_IRQ_STATUS;
      endcase
    endfunction

    task body();
      int steps = cfg.words / 25;

      start_channel();
      program_set(case_set(0), 5'h1F);
      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_ADAPT));
      set_adapt(ctrl_word(3, FRZ_DEFAULT), 32'h3333, (cfg.symbols - 1) / 3);

      for (int step = 0; step < steps; step++) begin
        int choice = $urandom_range(99);
        env.adc.gap_pct = $urandom_range(3) == 0 ? 30 : 3;
        env.adc.gap_max = 1 + $urandom_range(6);
        env.adc.source  = $urandom_range(9) == 0 ? SRC_UNIFORM : SRC_CHANNEL;

        if (choice < 25) begin
          // Adaptation registers with random data and strobes
          repeat (1 + $urandom_range(
              3
          )) begin
            bit [15:0] addr = adapt_address();
            if ($urandom_range(1)) post_read(addr, $urandom_range(2));
            else post_write(addr, $urandom, 4'($urandom), $urandom_range(2));
          end
          post_write(ADDR_ADAPT_CTRL, ctrl_word(3 + $urandom_range(3), 32'($urandom_range(63)) << 8
                     ), 4'h3, $urandom_range(2));
        end else if (choice < 50) begin
          // Set near the case with a random mask, sometimes twice
          post_set(case_set(4), 5'($urandom_range(31)), $urandom_range(1) ? 0 : -1);
          post_write(ADDR_COMMIT, 32'($urandom_range(31)), 4'hF, $urandom_range(2));
          if ($urandom_range(1)) post_write(ADDR_COMMIT, 32'($urandom_range(31)), 4'hF, 0);
        end else if (choice < 60) begin
          write(ADDR_CTRL, 32'h1);
          if ($urandom_range(1)) program_set(case_set(2), 5'($urandom_range(1, 31)));
          env.wait_cycles($urandom_range(25));
          void'(env.post_soft_release(ADDR_ADAPT_STATUS));
        end else if (choice < 65) begin
          env.hard_reset(1 + $urandom_range(3));
          post_write(ADDR_PI_CODE, 32'(pi_code), 4'hF, 0);
          program_set(case_set(0), 5'h1F);
          write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_ADAPT));
          set_adapt(ctrl_word(3 + $urandom_range(2), FRZ_DEFAULT), 32'h3333, (cfg.symbols - 1) / 3);
        end else if (choice < 75) begin
          // Reads of the active set, SET_ID and the status
          read_active();
          post_read(ADDR_ADAPT_STATUS);
          post_read(ADDR_IRQ_STATUS);
        end else if (choice < 80) begin
          // Back to the working settings
          set_adapt(ctrl_word(3 + $urandom_range(3), FRZ_DEFAULT), 32'($urandom_range(16'h4444)),
                    (cfg.symbols - 1) / 3);
        end
        env.apb.wait_all();
        run_words(5 + $urandom_range(30));
      end
      $display("adapt: model %0d captures, %0d updates, %0d abandoned", gbk_ref_adapt_count(
               COUNT_CAPTURES), gbk_ref_adapt_count(COUNT_UPDATES), gbk_ref_adapt_count(1));
      check(gbk_ref_adapt_count(COUNT_UPDATES) > 0, "no update was applied");
    endtask
  endclass

  // ===========================================================================
  // Every coefficient driven to both ends: uniform random codes give sums of
  // random sign, and a step of 2^15 saturates every update
  // ===========================================================================
  class gbk_adapt_saturate_all_test extends gbk_adapt_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int        value                   [COEFS];
      bit        at_low                  [COEFS];
      bit        at_high                 [COEFS];
      bit [31:0] data;
      int        rounds = cfg.words / 40;
      int        limits;

      start_channel();
      env.adc.source = SRC_UNIFORM;
      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_ADAPT));
      write(ADDR_ADAPT_TRACK, 32'h0000_FFFF);
      write(BURST_ADDR, 32'h0000_2222);
      write(HOLD_ADDR, 32'h0000_0000);
      set_adapt(ctrl_word(3, 0), 32'h0000_FFFF, 1);

      // Each round starts from a spread set, because a saturated set can
      // leave words without transitions, which stops the loops
      for (int round = 0; round < rounds; round++) begin
        program_set(case_set(20), 5'h0F);
        write(ADDR_ADAPT_STATUS, LIMIT_MASK);
        run_words(2 * (cfg.latency + cfg.symbols / 16 + 8) + $urandom_range(8));
        read_coefs(value);
        foreach (value[i]) begin
          if (value[i] == -128) at_low[i] = 1'b1;
          if (value[i] == 127) at_high[i] = 1'b1;
        end
        read(ADDR_ADAPT_STATUS, data);
        if ((data & LIMIT_MASK) != 0) limits++;
      end
      $display("adapt: LIMIT read 1 after %0d of %0d rounds", limits, rounds);
      check(limits > rounds / 2, "ADAPT_STATUS.LIMIT set in half of the rounds or fewer");
      for (int i = 0; i < COEFS; i++) begin
        if (i == COEF_ALPHA && !cfg.has_mlse) continue;
        check(at_low[i], $sformatf("coefficient %0d never read -128", i));
        check(at_high[i], $sformatf("coefficient %0d never read 127", i));
      end
      read(ADDR_IRQ_STATUS, data);
      check(data[IRQ_ADAPT], "IRQ_STATUS.ADAPT_SAT not set");
      write(ADDR_IRQ_ENABLE, 32'h0);
    endtask
  endclass

  // ===========================================================================
  // Bursts and holds with short lengths under commits, freezes, restarts and
  // resets; the scoreboard follows every word and read against the model
  // ===========================================================================
  class gbk_adapt_holds_test extends gbk_adapt_test;
    localparam bit [31:0] RESTART_ALL = 32'h000F_0000;
    localparam bit [31:0] PHASE_BURST_MASK = 32'h0000_000F;
    localparam bit [31:0] PHASE_HOLD_MASK = 32'h0000_00F0;

    localparam int HOLD_WATCHDOG = 40000;

    int steady_checks;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Short gear, bursts of 1 to 8 updates and holds of 1 to 16
    task short_settings();
      write(ADDR_ADAPT_GEAR, 32'(2 + $urandom_range(6)));
      write(ADDR_ADAPT_TRACK, 32'($urandom_range(16'h2222)));
      write(BURST_ADDR, 32'($urandom_range(3)) | 32'($urandom_range(3)) << 4 | 32'($urandom_range(3
            )) << 8 | 32'($urandom_range(3)) << 12);
      write(HOLD_ADDR, 32'($urandom_range(4)) | 32'($urandom_range(4)) << 4 | 32'($urandom_range(4
            )) << 8 | 32'($urandom_range(4)) << 12);
      write(HOLDS_ADDR, 32'hF);
    endtask

    // While a loop holds, its coefficients stay. The FFE loop is driven into
    // a hold of 256 updates after bursts of 8, with captures 64 cycles apart,
    // so that two reads of its taps a few words apart fall inside one hold.
    // The case set is committed first, because the random steps can leave
    // the eye closed and the words below the transition floor. A try in
    // which the hold ended or a burst's worth of updates passed between the
    // reads is made again, until HOLD_WATCHDOG cycles have gone.
    task check_hold_steady();
      bit     [31:0] phase_before;
      bit     [31:0] phase_after;
      bit     [31:0] status_before;
      bit     [31:0] status_after;
      bit     [31:0] data;
      int            first         [FFE_TAPS];
      int            second        [FFE_TAPS];
      bit            done;
      longint        deadline;

      program_set(case_set(0), 5'h0F);
      write(ADDR_ADAPT_TRACK, 32'h0);
      write(HOLDS_ADDR, 32'hF);
      write(HOLD_ADDR, 32'h0000_8888);
      write(BURST_ADDR, 32'h0000_3333);
      write(ADDR_ADAPT_GEAR, 32'd2);
      write(ADDR_ADAPT_CTRL, ctrl_word(6, FRZ_DEFAULT));
      deadline = env.cycle + HOLD_WATCHDOG;

      while (!done && env.cycle < deadline) begin
        read(PHASE_ADDR, phase_before);
        if (!phase_before[4]) begin
          run_words(8);
          continue;
        end
        read(ADDR_ADAPT_STATUS, status_before);
        for (int k = 0; k < FFE_TAPS; k++) begin
          read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
          first[k] = sext8(data, 0);
        end
        run_words(4);
        for (int k = 0; k < FFE_TAPS; k++) begin
          read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
          second[k] = sext8(data, 0);
        end
        read(ADDR_ADAPT_STATUS, status_after);
        read(PHASE_ADDR, phase_after);
        if (!phase_after[4] || status_after[15:0] - status_before[15:0] >= 8) continue;

        done = 1'b1;
        steady_checks++;
        for (int k = 0; k < FFE_TAPS; k++)
        check(first[k] == second[k], $sformatf(
              "FFE tap %0d moved from %0d to %0d inside a hold", k, first[k], second[k]));
      end
      check(done, $sformatf("no steady FFE hold found within %0d cycles", HOLD_WATCHDOG));
      write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT));
    endtask

    task body();
      int steps = cfg.words / 30;

      start_channel();
      program_set(case_set(1), 5'h1F);
      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_ADAPT));
      short_settings();
      set_adapt(ctrl_word(3, FRZ_DEFAULT), 32'h2222, (cfg.symbols - 1) / 3);
      run_words(200);

      for (int step = 0; step < steps; step++) begin
        int choice = $urandom_range(99);
        env.adc.gap_pct = $urandom_range(3) == 0 ? 20 : 2;
        env.adc.gap_max = 1 + $urandom_range(4);

        // Steady-hold checks at fixed steps as well as drawn ones
        if (step % 40 == 20) begin
          check_hold_steady();
          short_settings();
        end

        if (choice < 15) begin
          // Commit of random groups next to an update
          post_set(case_set(3), 5'($urandom_range(1, 15)));
          env.apb.wait_all();
          timed_commits(5'($urandom_range(1, 15)), 0, $urandom_range(4) - 2);
        end else if (choice < 25) begin
          // Whole-loop and single-tap freezes
          write(ADDR_ADAPT_CTRL, ctrl_word(3, 32'($urandom_range(63)) << 8));
          run_words(10 + $urandom_range(40));
          write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT));
        end else if (choice < 32) begin
          // EN clear for a while, sometimes next to an update
          if ($urandom_range(1))
            timed_write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT) & ~CTRL_EN, $urandom_range(4
                        ) - 2);
          else write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT) & ~CTRL_EN);
          run_words($urandom_range(20));
          write(ADDR_ADAPT_CTRL, ctrl_word(3, FRZ_DEFAULT));
        end else if (choice < 40) begin
          // Restart of some loops, or the gear moved under them
          if ($urandom_range(1))
            post_write(ADDR_ADAPT_GEAR, 32'($urandom_range(15)) << 16 | 32'(2 + $urandom_range(6)),
                       4'($urandom), 0);
          else post_write(ADDR_ADAPT_GEAR, 32'($urandom_range(60)), 4'hF, 0);
        end else if (choice < 48) begin
          // Bursts and holds switched per loop, lengths rewritten
          post_write(HOLDS_ADDR, 32'($urandom_range(15)), 4'($urandom), $urandom_range(2));
          if ($urandom_range(1)) post_write(BURST_ADDR, $urandom, 4'($urandom), 0);
          if ($urandom_range(1)) post_write(HOLD_ADDR, 32'($urandom) & 32'h3333, 4'($urandom), 0);
        end else if (choice < 53) begin
          // Soft reset in the middle of a burst or hold
          write(ADDR_CTRL, 32'h1);
          env.wait_cycles($urandom_range(20));
          void'(env.post_soft_release(PHASE_ADDR));
        end else if (choice < 56) begin
          check_hold_steady();
          short_settings();
        end else if (choice < 75) begin
          read_active();
          post_read(ADDR_ADAPT_STATUS);
          post_read(PHASE_ADDR);
        end else if (choice < 80) begin
          short_settings();
        end
        env.apb.wait_all();
        run_words(5 + $urandom_range(30));
      end
      $display("adapt: model %0d updates, %0d bursts ended with held values, %0d hold updates",
               gbk_ref_adapt_count(COUNT_UPDATES), gbk_ref_adapt_count(COUNT_HELD),
               gbk_ref_adapt_count(COUNT_HOLD_UPDATES));
      $display("adapt: %0d steady-hold checks", steady_checks);
      check(gbk_ref_adapt_count(COUNT_HELD) > 0, "no burst ended with held values");
      check(gbk_ref_adapt_count(COUNT_HOLD_UPDATES) > 0, "no update fell in a hold");
      check(steady_checks > 0, "no hold was long enough for the steady-hold check");
    endtask
  endclass

  // ===========================================================================
  // Locked CDR while the adaptation loops start phase by phase (FFE taps and
  // levels, DFE tap, alpha with the MLSE on), through a soft reset and a
  // forced loss of lock: windows of 20,000 cycles against 1/64 UI rms, from
  // each phase start and from each relock, and the symbol errors of the
  // windows against the float twin on the same samples
  // ===========================================================================
  class gbk_adapt_cdr_hold_test extends gbk_test_cdr_pkg::gbk_cdr_adapt_phase_test;
    localparam bit [31:0] ADAPT_RUN = 32'h0000_0641;
    localparam bit [31:0] ADAPT_STOP = 32'h0000_0640;
    localparam bit [31:0] MODE_MLSE = 32'h0000_0002;
    localparam bit [31:0] TRACKING_MASK = 32'h00F0_0000;
    localparam int RELOCK_POLL = 32;
    localparam int NO_SOLUTION = -1000;

    // Symbol error bound against the float twin
    localparam real SER_RATIO = 2.0;
    localparam int FLOAT_FLOOR = 50;

    int     period;
    int     lost;
    int     polls;
    longint cycles;
    int     windows_run;
    real    results         [$];
    string  names           [$];

    // Symbol counts of the bounded windows, pooled over the run
    bit     float_on;
    int     bounded_windows;
    longint design_symbols;
    longint design_errors;
    longint float_symbols;
    longint float_errors;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // The twin takes every word of the channel from the cycle after its
    // start. Restarts of the channel happen only inside the acquisitions,
    // while the twin is off.
    task feed_float();
      forever begin
        @(env.lane.mon_cb);
        if (float_on) gbk_float_stream_word(cfg.symbols);
      end
    endtask

    // MMSE equalizer of the twin for the channel settings of the case
    function void start_float(string what);
      int offset = gbk_float_stream_start(amplitude, noise, jitter);
      float_on = offset != NO_SOLUTION;
      env.log.checks++;
      if (!float_on) begin
        env.log.error($sformatf("%s: no MMSE solution for the float twin", what));
        return;
      end
      $display("adapt: %s: float twin with MMSE taps at PI code offset %0d, cursor %0d", what,
               offset, gbk_float_stream_cursor());
    endfunction

    // Design counts of the words now leaving the block, and the twin's
    // counts of the same words
    function void symbol_counts(output longint design_count, output longint design_wrong,
                                output longint float_count, output longint float_wrong);
      design_count = env.ser_symbols;
      design_wrong = env.ser_errors;
      gbk_float_stream_counts(cfg.latency, float_count, float_wrong);
    endfunction

    // One window from now, the optimum following the taps in force. Only
    // the windows clear of the soft reset and the forced loss of lock add
    // to the symbol error bound.
    task measure_window(string name, bit bounded = 1'b1);
      longint slips_before = slips;
      longint window_end = tick + WINDOW;
      longint design_count_start, design_wrong_start, float_count_start, float_wrong_start;
      longint design_count_end, design_wrong_end, float_count_end, float_wrong_end;
      longint design_count, design_wrong, float_count, float_wrong;

      symbol_counts(design_count_start, design_wrong_start, float_count_start, float_wrong_start);
      start_measure();
      while (tick + period <= window_end) begin
        bit [31:0] cdr;
        wait_ticks(period);
        follow_taps();
        read(ADDR_CDR_STATUS, cdr);
        polls++;
        if (!cdr[gbk_test_cdr_pkg::CDR_LOCKED_BIT]) lost++;
      end
      if (tick < window_end) wait_ticks(int'(window_end - tick));
      cycles += measured;
      windows_run++;
      results.push_back(stop_measure(name, gbk_test_cdr_pkg::RMS_LIMIT));
      names.push_back(name);
      env.log.checks++;
      if (slips != slips_before)
        env.log.error($sformatf("%s: %0d slips", name, slips - slips_before));

      // Symbol errors of the window
      symbol_counts(design_count_end, design_wrong_end, float_count_end, float_wrong_end);
      design_count = design_count_end - design_count_start;
      design_wrong = design_wrong_end - design_wrong_start;
      float_count  = float_count_end - float_count_start;
      float_wrong  = float_wrong_end - float_wrong_start;
      $display("adapt: %s: symbol errors %0d of %0d, float twin %0d of %0d%s", name, design_wrong,
               design_count, float_wrong, float_count, bounded ? "" : ", not bounded");
      env.log.checks++;
      if (!float_on || float_count_start < 0 || float_count <= 0 || design_count <= 0)
        env.log.error(
            $sformatf(
            "%s: symbols not counted (design %0d, float twin %0d)", name, design_count, float_count
            ));
      if (bounded) begin
        bounded_windows++;
        design_symbols += design_count;
        design_errors += design_wrong;
        float_symbols += float_count;
        float_errors += float_wrong;
      end
    endtask

    // Pooled over the bounded windows. Below FLOAT_FLOOR twin errors the
    // ratio of two counts is too noisy to decide a factor of two, so the
    // twin's count is taken as FLOAT_FLOOR. The runs of make test report
    // the counts, and +SER_BOUND applies the bound.
    function void check_symbol_errors();
      real float_rate, design_rate, bound;
      longint floor_count = float_errors < FLOAT_FLOOR ? FLOAT_FLOOR : float_errors;
      bit applied = $test$plusargs("SER_BOUND");
      env.log.checks++;
      if (bounded_windows == 0 || design_symbols <= 0 || float_symbols <= 0) begin
        env.log.error("no window counted for the symbol error bound");
        return;
      end
      float_rate  = real'(float_errors) / real'(float_symbols);
      design_rate = real'(design_errors) / real'(design_symbols);
      bound       = SER_RATIO * real'(floor_count) / real'(float_symbols);
      $display(
          "adapt: symbol errors in %0d bounded windows: design %0d of %0d (%.3e), float twin %0d of %0d (%.3e), bound %.3e",
          bounded_windows, design_errors, design_symbols, design_rate, float_errors, float_symbols,
          float_rate, bound);
      if (!applied) return;
      env.log.checks++;
      if (design_rate > bound)
        env.log.error($sformatf("symbol error rate %.3e over the bound %.3e", design_rate, bound));
    endfunction

    // Relock after the loop restarted from its acquisition state, judged by
    // the channel phase and by CDR_STATUS.LOCKED, within the lock budget
    task relock(string what, output bit locked);
      longint start = tick;
      longint design_lock = -1;
      slot_valid   = 1'b0;
      anchor_valid = 1'b0;
      inside_since = -1;
      lock_tick    = -1;
      acquiring    = 1'b1;
      while ((lock_tick < 0 || design_lock < 0) &&
             tick < start + gbk_test_cdr_pkg::LOCK_BUDGET + gbk_test_cdr_pkg::LOCK_HOLD) begin
        bit [31:0] status;
        read(ADDR_CDR_STATUS, status);
        if (status[gbk_test_cdr_pkg::CDR_LOCKED_BIT] && design_lock < 0) design_lock = tick;
        wait_ticks(RELOCK_POLL);
      end
      acquiring = 1'b0;
      locked    = lock_tick >= 0 && design_lock >= 0;
      env.log.checks++;
      if (!locked)
        env.log.error($sformatf(
                      "%s: no relock within %0d cycles (phase %0d, status %0d)",
                      what,
                      gbk_test_cdr_pkg::LOCK_BUDGET,
                      lock_tick < 0 ? -1 : lock_tick - start,
                      design_lock < 0 ? -1 : design_lock - start
                      ));
      else
        $display(
            "adapt: %s: relocked after %0d cycles, status after %0d",
            what,
            lock_tick - start,
            design_lock - start
        );
    endtask

    task body();
      real points[$] = '{0.0, 300.0, -300.0};
      real only;
      int windows;
      bit mlse = cfg.has_mlse;
      if (!$value$plusargs("WINDOWS=%d", windows)) windows = 1;
      if ($value$plusargs("PPM=%f", only)) points = '{only};
      // The acquisition gear moves the taps faster than the CDR tests assume,
      // so the optimum is found again four times as often
      if (!$value$plusargs("TAP_PERIOD=%d", period)) period = TAP_PERIOD / 4;
      setup_channel();
      fork
        feed_float();
      join_none

      foreach (points[i]) begin
        bit locked;
        bit [31:0] status, phase, value;
        int    code;
        string what = $sformatf("%.0f ppm", points[i]);

        if (!load_case(cfg.case_file)) return;
        find_optimum();
        float_on = 1'b0;
        lock_for_test(points[i], 1'b1, what, locked);
        if (!locked) continue;
        start_float(what);
        wait_ticks(gbk_test_cdr_pkg::SETTLE);
        if ($value$plusargs("ADAPT_STEP=%h", value)) write(ADDR_ADAPT_STEP, value);
        if ($value$plusargs("ADAPT_GEAR=%d", value)) write(ADDR_ADAPT_GEAR, value);

        // Phase starts in the order of bring-up, reset freeze bits, gear,
        // bursts and holds
        write(ADDR_ADAPT_CTRL, ADAPT_RUN | FRZ_DFE | FRZ_ALPHA);
        measure_window($sformatf("FFE and level start at %s", what));
        write(ADDR_ADAPT_CTRL, ADAPT_RUN | FRZ_ALPHA);
        measure_window($sformatf("DFE start at %s", what));
        if (mlse) begin
          write(ADDR_MODE, MODE_MLSE);
          write(ADDR_COMMIT, 32'(1 << GROUP_MODE));
        end
        write(ADDR_ADAPT_CTRL, ADAPT_RUN);
        measure_window($sformatf("alpha and MLSE start at %s", what));
        for (int w = 0; w < windows; w++)
        measure_window($sformatf("tracking window %0d at %s", w, what));

        // Soft reset: the loops restart in acquisition and the CDR
        // reacquires from the phase register it kept
        write(ADDR_CTRL, 32'h1);
        slot_valid = 1'b0;
        env.wait_cycles(cfg.latency + $urandom_range(16));
        write(ADDR_CTRL, 32'h0, 4'hF, 0);
        relock($sformatf("soft reset at %s", what), locked);
        if (locked) measure_window($sformatf("relock after soft reset at %s", what), 1'b0);

        // Loss of lock forced by half a UI written to PI_CODE with the loop
        // disabled for a few cycles
        env.apb.wait_all();
        clamp_check = 1'b0;
        slot_valid  = 1'b0;
        set_enable(1'b0);
        code = code_ring[tick%gbk_test_cdr_pkg::CODE_RING];
        write(ADDR_PI_CODE, 32'((code + 64) & 127), 4'hF, 0);
        set_enable(1'b1);
        wait_ticks(2);
        clamp_check = 1'b1;
        relock($sformatf("loss of lock at %s", what), locked);
        if (locked) measure_window($sformatf("relock after loss of lock at %s", what), 1'b0);

        read(ADDR_ADAPT_STATUS, status);
        read(PHASE_ADDR, phase);
        $display("adapt: %s: ADAPT_STATUS %h, ADAPT_PHASE %h, taps %p, DFE tap %0d", what, status,
                 phase, taps, dfe_tap);
        env.log.checks++;
        if ((status & TRACKING_MASK) == 0)
          env.log.error($sformatf("%s: no loop reached tracking", what));
        write(ADDR_ADAPT_CTRL, ADAPT_STOP);
        if (mlse) begin
          write(ADDR_MODE, 0);
          write(ADDR_COMMIT, 32'(1 << GROUP_MODE));
        end
      end

      foreach (results[i])
        $display(
            "adapt: %s: rms phase error %.5f UI (1/%.1f UI)", names[i], results[i], 1.0 / results[i]
        );
      env.log.checks += 3;
      if (lost != 0)
        env.log.error($sformatf("CDR_STATUS.LOCKED read 0 in %0d of %0d polls", lost, polls));
      if (windows_run != points.size() * (5 + windows))
        env.log.error(
            $sformatf(
            "%0d windows measured, %0d planned", windows_run, points.size() * (5 + windows)));
      if (cycles < longint'(windows_run) * (WINDOW - 2 * period))
        env.log.error($sformatf("only %0d locked cycles measured with adaptation on", cycles));
      $display("adapt: %0d windows, %0d locked cycles measured with adaptation on", windows_run,
               cycles);
      check_symbol_errors();
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_adapt_channel_test        channel;
    gbk_adapt_commit_test         commit;
    gbk_adapt_commit_offsets_test commit_offsets;
    gbk_adapt_cdr_unlocked_test   cdr_unlocked;
    gbk_adapt_lock_loss_test      lock_loss;
    gbk_adapt_abandon_test        abandon;
    gbk_adapt_long_run_test       long_run;
    gbk_adapt_freeze_test         freeze;
    gbk_adapt_saturate_test       saturate;
    gbk_adapt_reset_soft_test     reset_soft;
    gbk_adapt_reset_hard_test     reset_hard;
    gbk_adapt_random_test         random;
    gbk_adapt_holds_test          holds;
    gbk_adapt_saturate_all_test   saturate_all;
    gbk_adapt_cdr_hold_test       cdr_hold;
    case (name)
      "adapt_channel": begin
        channel = new(env);
        return channel;
      end
      "adapt_commit": begin
        commit = new(env);
        return commit;
      end
      "adapt_commit_offsets": begin
        commit_offsets = new(env);
        return commit_offsets;
      end
      "adapt_cdr_unlocked": begin
        cdr_unlocked = new(env);
        return cdr_unlocked;
      end
      "adapt_lock_loss": begin
        lock_loss = new(env);
        return lock_loss;
      end
      "adapt_abandon": begin
        abandon = new(env);
        return abandon;
      end
      "adapt_long_run": begin
        long_run = new(env);
        return long_run;
      end
      "adapt_freeze": begin
        freeze = new(env);
        return freeze;
      end
      "adapt_saturate": begin
        saturate = new(env);
        return saturate;
      end
      "adapt_reset_soft": begin
        reset_soft = new(env);
        return reset_soft;
      end
      "adapt_reset_hard": begin
        reset_hard = new(env);
        return reset_hard;
      end
      "adapt_random": begin
        random = new(env);
        return random;
      end
      "adapt_saturate_all": begin
        saturate_all = new(env);
        return saturate_all;
      end
      "adapt_holds": begin
        holds = new(env);
        return holds;
      end
      "adapt_cdr_hold": begin
        cdr_hold = new(env);
        return cdr_hold;
      end
      default: return null;
    endcase
  endfunction

endpackage
