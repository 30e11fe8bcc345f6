// =============================================================================
// gbk_test_cal_pkg.sv : top-level tests of the calibration
// =============================================================================

package gbk_test_cal_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  // Window position of the model, used to place stimulus only
  import "DPI-C" function int gbk_ref_cal_window_age();
  import "DPI-C" function int gbk_ref_cal_window_left();

  localparam int CAL_OFS = 0;
  localparam int CAL_GAIN = 1;
  localparam int CAL_SKEW = 2;
  localparam int CAL_RESERVED_BIT = 3;
  localparam int CAL_GEAR_BIT = 4;
  localparam bit [31:0] CAL_CTRL_RESET = 32'h10;
  localparam int CDR_LOCKED_BIT = 0;
  localparam bit [31:0] CDR_ENABLE = 32'h0000_A40F;
  localparam int CAL_SAT_OFS_BIT = 8;
  localparam real OFFSET_STEP_LSB = 0.25;
  localparam real GAIN_STEP = 0.005;
  localparam real DELAY_STEP_PS = 0.15;
  localparam real RES_OFFSET_LSB = 1.0 / 64.0;
  localparam real RES_GAIN_STEP = 1.0 / 4096.0;

  // Residual targets of the calibration, rms over the interleaves
  localparam real TARGET_OFFSET_LSB = 0.25;
  localparam real TARGET_GAIN_PCT = 0.5;
  localparam real TARGET_SKEW_PS = 0.2;

  // Residuals of one snapshot
  typedef struct {
    real offset_lsb;
    real gain_pct;
    real skew_ps;
  } residual_t;

  // ===========================================================================
  // Calibration base: channel with sub-ADC errors, snapshots and residuals
  // ===========================================================================
  class gbk_cal_test extends gbk_test;
    // Start errors given to the channel model
    string     pattern;
    int        saturating;
    real       offset_lsb     [MAX_INTERLEAVES];
    real       gain_frac      [MAX_INTERLEAVES];
    real       skew_ps        [MAX_INTERLEAVES];

    // Loop settings
    int        loops;
    int        gear;
    int        win_log2;
    int        sub_log2;
    int        cal_gain;
    longint    cal_cycles;

    // Snapshot: trims from the ports, residues read over APB
    int        trim           [              3] [MAX_INTERLEAVES];
    int        res            [              2] [MAX_INTERLEAVES];
    residual_t start_residual;

    function new(gbk_env env);
      super.new(env);
      pattern  = "random";
      loops    = 7;
      gear     = 1;
      win_log2 = -1;
      sub_log2 = -1;
      cal_gain = -1;
    endfunction

    virtual function void configure();
      void'($value$plusargs("PATTERN=%s", pattern));
      void'($value$plusargs("LOOPS=%d", loops));
      void'($value$plusargs("GEAR=%d", gear));
      void'($value$plusargs("WIN_LOG2=%d", win_log2));
      void'($value$plusargs("SUB_LOG2=%d", sub_log2));
      void'($value$plusargs("CAL_GAIN=%h", cal_gain));
      if (!$value$plusargs("CAL_CYCLES=%d", cal_cycles)) cal_cycles = 32768;
      if (!$value$plusargs("GAP_PCT=%d", env.adc.gap_pct)) env.adc.gap_pct = 2;
      env.adc.gap_max = 3;
    endfunction

    // -------------------------------------------------------------------------
    // Start errors
    // -------------------------------------------------------------------------
    static function real uniform(real limit);
      return limit * (2.0 * real'($urandom_range(1000000)) / 1000000.0 - 1.0);
    endfunction

    function void draw_errors();
      int other = 1 + $urandom_range(cfg.interleaves - 2);
      int low = $urandom_range(cfg.interleaves - 1);
      saturating = $urandom_range(cfg.interleaves - 1);
      for (int k = 0; k < cfg.interleaves; k++) begin
        offset_lsb[k] = uniform(6.0);
        gain_frac[k]  = uniform(0.06);
        skew_ps[k]    = uniform(2.0);
      end
      case (pattern)
        // Interleave 0 late and another early by the full start error
        "skew_extreme": begin
          skew_ps[0]     = 2.0;
          skew_ps[other] = -2.0;
        end
        // One interleave low among the rest high
        "gain_extreme": begin
          for (int k = 0; k < cfg.interleaves; k++) gain_frac[k] = k == low ? -0.06 : 0.06;
        end
        // One offset beyond the reach of its trim, in either direction
        "saturate": begin
          offset_lsb[saturating] = $urandom_range(1) ? 9.5 : -9.5;
        end
        // Offset and gain errors only
        "no_skew": begin
          for (int k = 0; k < cfg.interleaves; k++) skew_ps[k] = 0.0;
        end
        "none": begin
          for (int k = 0; k < cfg.interleaves; k++) begin
            offset_lsb[k] = 0.0;
            gain_frac[k]  = 0.0;
            skew_ps[k]    = 0.0;
          end
        end
        default: ;
      endcase
      if ($test$plusargs("NO_SKEW")) foreach (skew_ps[k]) skew_ps[k] = 0.0;
      for (int k = 0; k < cfg.interleaves; k++)
      gbk_chan_set_error(k, offset_lsb[k], gain_frac[k], skew_ps[k]);
      $display("cal: pattern %s, interleave 0 errors %.3f LSB %.3f %% %.3f ps", pattern,
               offset_lsb[0], 100.0 * gain_frac[0], skew_ps[0]);
    endfunction

    // -------------------------------------------------------------------------
    // Channel, receiver and loop setup
    // -------------------------------------------------------------------------
    task start_channel();
      gbk_channel_test reader = new(env);
      gbk_coef_set     set = new();
      if (!reader.load_case("dv/tests/cases/chan_20db_coef.txt")) return;

      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(reader.amplitude, reader.noise, reader.jitter, 0.0, 0, 0);
      draw_errors();
      env.adc.source = SRC_CHANNEL;

      write(ADDR_PI_CODE, 32'(reader.pi_code));
      set.cursor = reader.cursor;
      foreach (reader.taps[k]) set.tap[k] = reader.taps[k];
      set.dfe_tap     = reader.dfe_tap;
      set.level       = '{-96, -32, 32, 96};
      set.thresh      = '{-64, 0, 64};
      set.alpha       = 0;
      set.precode     = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en     = 1'b0;
      program_set(set, 5'h1F);
    endtask

    task write_loop_settings();
      if (win_log2 >= 0 || sub_log2 >= 0) begin
        int win = win_log2 >= 0 ? win_log2 : 12;
        int sub = sub_log2 >= 0 ? sub_log2 : 8;
        write(ADDR_CAL_WINDOW, 32'(win | sub << 4));
      end
      if (cal_gain >= 0) write(ADDR_CAL_GAIN, 32'(cal_gain));
    endtask

    function bit [31:0] ctrl_word(int enables);
      return 32'((enables & 15) | gear << CAL_GEAR_BIT);
    endfunction

    task enable_loops(int enables);
      write(ADDR_CAL_CTRL, ctrl_word(enables));
    endtask

    // -------------------------------------------------------------------------
    // Snapshots and residuals
    // -------------------------------------------------------------------------
    static function int signed6(logic [5:0] value);
      return int'($signed(value));
    endfunction

    function int port_trim(int kind, int k);
      cycle_sample_t s = env.last;
      case (kind)
        0:       return signed6(s.trim_offset[6*k+:6]);
        1:       return signed6(s.trim_gain[6*k+:6]);
        default: return signed6(s.trim_delay[6*k+:6]);
      endcase
    endfunction

    // Trims read over APB must match the trim ports, residues are stored
    task take_snapshot(string what);
      int port_before[3][MAX_INTERLEAVES];
      for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++) port_before[kind][k] = port_trim(kind, k);
      for (int k = 0; k < cfg.interleaves; k++) begin
        bit [31:0] data;
        read(ADDR_TRIM + 16'(4 * k), data);
        for (int kind = 0; kind < 3; kind++) begin
          int seen = signed6(data[8*kind+:6]);
          env.log.checks++;
          if (seen != port_before[kind][k] && seen != port_trim(kind, k))
            env.log.error($sformatf(
                          "%s: TRIM[%0d] field %0d reads %0d, trim port %0d then %0d",
                          what,
                          k,
                          kind,
                          seen,
                          port_before[kind][k],
                          port_trim(
                              kind, k
                          )
                          ));
          trim[kind][k] = seen;
        end
        read(ADDR_RES + 16'(4 * k), data);
        res[0][k] = int'($signed(data[7:0]));
        res[1][k] = int'($signed(data[23:16]));
      end
    endtask

    // Offset in LSB, gain against the all-interleave average in %, skew
    // against interleave 0 in ps, from the channel's errors and the snapshot
    // An interleave given as skip is left out of every figure
    function residual_t residual(int skip = -1);
      residual_t r;
      real       total_gain                                                [MAX_INTERLEAVES];
      real       delay                                                     [MAX_INTERLEAVES];
      real       average;
      real       sum_offset;
      real       sum_gain;
      real       sum_skew;
      int        count = skip >= 0 ? cfg.interleaves - 1 : cfg.interleaves;
      for (int k = 0; k < cfg.interleaves; k++) begin
        real digital_gain = 1.0 + RES_GAIN_STEP * res[1][k];
        real offset = (offset_lsb[k] + OFFSET_STEP_LSB * trim[0][k] +
                       RES_OFFSET_LSB * res[0][k]) * digital_gain;
        total_gain[k] = (1.0 + gain_frac[k]) * (1.0 + GAIN_STEP * trim[1][k]) * digital_gain;
        delay[k] = skew_ps[k] + DELAY_STEP_PS * trim[2][k];
        if (k == skip) continue;
        sum_offset += offset * offset;
        average += total_gain[k] / count;
      end
      for (int k = 0; k < cfg.interleaves; k++) begin
        real gain_error = 100.0 * (total_gain[k] / average - 1.0);
        real skew_error = delay[k] - delay[0];
        if (k == skip) continue;
        sum_gain += gain_error * gain_error;
        sum_skew += skew_error * skew_error;
      end
      r.offset_lsb = $sqrt(sum_offset / count);
      r.gain_pct   = $sqrt(sum_gain / count);
      r.skew_ps    = $sqrt(sum_skew / count);
      return r;
    endfunction

    function void report(string what, residual_t r);
      $display("residual %s: offset %.4f LSB rms, gain %.4f %% rms, skew %.4f ps rms", what,
               r.offset_lsb, r.gain_pct, r.skew_ps);
    endfunction

    // The offset loop must have moved the snapshot's residual, so that a
    // check of held values cannot pass on loops that never ran
    function void require_progress(string what);
      residual_t r = residual();
      report(what, r);
      check_below($sformatf("%s: offset residual against three quarters of its start", what),
                  r.offset_lsb, 0.75 * start_residual.offset_lsb);
    endfunction

    function void check_below(string what, real seen, real limit);
      env.log.checks++;
      if (!(seen < limit)) env.log.error($sformatf("%s: %.4f, limit %.4f", what, seen, limit));
    endfunction

    // -------------------------------------------------------------------------
    // Window placement
    // -------------------------------------------------------------------------
    // Cycles kept clear of a window's end on either side, so that no update
    // engine is running or pending
    function int guard();
      return 2 * cfg.interleaves + 48;
    endfunction

    // Waits for a stretch of span cycles that holds no window end
    task wait_quiet(int span);
      int tries;
      while (gbk_ref_cal_window_age() < guard() || gbk_ref_cal_window_left() < span + guard()) begin
        @(posedge env.lane.clk);
        tries++;
        if (tries > 200000) begin
          env.log.error("no quiet stretch between window ends was found");
          return;
        end
      end
    endtask

    // Waits until the running window is at fraction percent of its length
    task wait_window_fraction(int percent);
      int tries;
      forever begin
        int age = gbk_ref_cal_window_age();
        int left = gbk_ref_cal_window_left();
        if (age >= 0 && left >= 0 && 100 * age >= percent * (age + left)) begin
          if (100 * age < percent * (age + left) + 400) return;
        end
        @(posedge env.lane.clk);
        tries++;
        if (tries > 200000) begin
          env.log.error($sformatf("window never reached %0d %%", percent));
          return;
        end
      end
    endtask

    task run_cycles(longint count);
      repeat (count) @(posedge env.lane.clk);
    endtask

    task stop_loops();
      enable_loops(0);
      run_cycles(guard());
    endtask

    // -------------------------------------------------------------------------
    // CDR lock for the skew loop
    // -------------------------------------------------------------------------
    task wait_locked(string what, int limit, int poll, output bit locked);
      bit [31:0] status;
      longint    start = env.cycle;
      locked = 1'b0;
      while (env.cycle - start < limit) begin
        read(ADDR_CDR_STATUS, status);
        if (status[CDR_LOCKED_BIT]) begin
          locked = 1'b1;
          $display("cal: %s: CDR locked after %0d cycles", what, env.cycle - start);
          return;
        end
        run_cycles(poll);
      end
      env.log.error($sformatf("%s: CDR_STATUS.LOCKED not set within %0d cycles", what, limit));
    endtask

    task lock_cdr(real ppm, int limit, int poll, output bit locked);
      write(ADDR_CDR_CTRL, CDR_ENABLE);
      wait_locked($sformatf("%.0f ppm", ppm), limit, poll, locked);
    endtask
  endclass

  // ===========================================================================
  // Convergence from random or extreme start errors
  // ===========================================================================
  // Runs the loops for CAL_CYCLES from a start pattern and reports the
  // residuals. With +TARGETS the residual targets are checked, otherwise
  // each enabled loop must at least halve its residual and move every trim
  // with a large start error toward it.
  class gbk_cal_converge_test extends gbk_cal_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // The trim and residue together must oppose a start error above the limit
    function void check_direction(string what, int k, real error, real correction, real limit);
      if (error > -limit && error < limit) return;
      env.log.checks++;
      if (error * correction >= 0.0)
        env.log.error(
            $sformatf(
            "%s of interleave %0d: start error %.3f, correction %.3f", what, k, error, correction));
    endfunction

    // The trim at the end of its range, the sticky bit and the interrupt cause
    task check_saturation();
      int        rail = offset_lsb[saturating] > 0.0 ? -32 : 31;
      bit [31:0] status;
      env.log.checks++;
      if (trim[0][saturating] != rail)
        env.log.error($sformatf(
                      "interleave %0d, offset %.1f LSB: offset trim %0d, not %0d",
                      saturating,
                      offset_lsb[saturating],
                      trim[0][saturating],
                      rail
                      ));
      read(ADDR_CAL_STATUS, status);
      env.log.checks++;
      if (!status[CAL_SAT_OFS_BIT])
        env.log.error($sformatf("CAL_STATUS %h: offset saturation not set", status));
      read(ADDR_IRQ_STATUS, status);
      env.log.checks++;
      if (!status[IRQ_CAL_SAT]) env.log.error($sformatf("IRQ_STATUS %h: CAL_SAT not set", status));
      write(ADDR_CAL_STATUS, 32'h700);
      expect_read(ADDR_CAL_STATUS, 0, "CAL_STATUS after its clear");
    endtask

    task body();
      residual_t r;
      bit        targets = $test$plusargs("TARGETS");

      start_channel();
      write_loop_settings();
      run_words(64);
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);

      enable_loops(loops);
      expect_read(ADDR_CAL_CTRL, ctrl_word(loops) & ~(32'(1) << CAL_RESERVED_BIT),
                  "CAL_CTRL with its reserved bit written");
      run_cycles(cal_cycles);
      stop_loops();
      take_snapshot("end");
      r = residual();
      report($sformatf("after %0d cycles", cal_cycles), r);

      if (pattern == "saturate") check_saturation();
      if (targets) begin
        if (loops & 1 << CAL_OFS)
          check_below("offset residual, LSB rms", r.offset_lsb, TARGET_OFFSET_LSB);
        if (loops & 1 << CAL_GAIN) check_below("gain residual, % rms", r.gain_pct, TARGET_GAIN_PCT);
        if (loops & 1 << CAL_SKEW) check_below("skew residual, ps rms", r.skew_ps, TARGET_SKEW_PS);
        return;
      end

      if (loops & 1 << CAL_OFS) begin
        check_below("offset residual against half its start", r.offset_lsb,
                    0.5 * start_residual.offset_lsb);
        for (int k = 0; k < cfg.interleaves; k++)
        check_direction("offset", k, offset_lsb[k],
                        OFFSET_STEP_LSB * trim[0][k] + RES_OFFSET_LSB * res[0][k], 1.0);
      end
      if (loops & 1 << CAL_GAIN) begin
        real average;
        for (int k = 0; k < cfg.interleaves; k++) average += gain_frac[k] / cfg.interleaves;
        check_below("gain residual against half its start", r.gain_pct,
                    0.5 * start_residual.gain_pct);
        for (int k = 0; k < cfg.interleaves; k++)
        check_direction("gain", k, gain_frac[k] - average,
                        GAIN_STEP * trim[1][k] + RES_GAIN_STEP * res[1][k], 0.02);
      end
      // The CDR is never enabled here, so no skew window is accepted
      if (loops & 1 << CAL_SKEW) begin
        env.log.checks++;
        for (int k = 0; k < cfg.interleaves; k++)
        if (trim[2][k] != 0)
          env.log.error(
              $sformatf(
              "skew loop without CDR lock: delay code of interleave %0d moved to %0d", k, trim[2][k]
              ));
      end
    endtask
  endclass

  // ===========================================================================
  // Long runs of one level, not aligned to windows
  // ===========================================================================
  // Each run starts at a set fraction of a window and covers at least three
  // sub-windows. A window whose last sub-window is mostly ordinary data can
  // still be kept as the run begins, so the check starts one sub-window and
  // a guard after the start. From there to its end no trim port moves, and
  // every residue reads the same at both ends.
  class gbk_cal_long_run_test extends gbk_cal_test;
    localparam int FRACTIONS = 6;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int fractions[FRACTIONS] = '{70, 15, 40, 55, 85, 95};
      int runs;

      start_channel();
      write_loop_settings();
      take_snapshot("start");
      start_residual = residual();
      enable_loops(loops);
      run_cycles(4 << (win_log2 >= 0 ? win_log2 : 12));
      wait_quiet(guard());
      take_snapshot("before the runs");
      require_progress("before the runs");

      foreach (fractions[i]) begin
        int age, left, length, sub_length;
        int held[3][MAX_INTERLEAVES];
        int res_before[2][MAX_INTERLEAVES];

        wait_window_fraction(fractions[i]);
        age        = gbk_ref_cal_window_age();
        left       = gbk_ref_cal_window_left();
        sub_length = 1 << (sub_log2 >= 0 ? sub_log2 : 8);
        length     = 3 * sub_length + guard() + $urandom_range(2 * (age + left));
        $display("cal: run %0d of one level, %0d cycles from %0d %% of a window of %0d", i, length,
                 fractions[i], age + left);

        env.adc.hold_data = level_word($urandom_range(1));
        env.adc.hold      = 1'b1;
        run_cycles(guard() + sub_length);
        for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++) held[kind][k] = port_trim(kind, k);
        take_snapshot("run start");
        res_before = res;

        for (int c = guard() + sub_length; c < length; c++) begin
          @(posedge env.lane.clk);
          #1;
          env.log.checks++;
          for (int k = 0; k < cfg.interleaves; k++)
          for (int kind = 0; kind < 3; kind++)
          if (port_trim(kind, k) != held[kind][k]) begin
            env.log.error($sformatf(
                          "run %0d: trim %0d of interleave %0d moved from %0d to %0d in the run",
                          i,
                          kind,
                          k,
                          held[kind][k],
                          port_trim(
                              kind, k
                          )
                          ));
            held[kind][k] = port_trim(kind, k);
          end
        end
        post_read(ADDR_CAL_STATUS);
        take_snapshot("run end");
        env.adc.hold = 1'b0;
        for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 2; kind++) begin
          env.log.checks++;
          if (res[kind][k] != res_before[kind][k])
            env.log.error($sformatf(
                          "run %0d: residue %0d of interleave %0d moved from %0d to %0d in the run",
                          i,
                          kind,
                          k,
                          res_before[kind][k],
                          res[kind][k]
                          ));
        end
        runs++;
        run_cycles(2 << (win_log2 >= 0 ? win_log2 : 12));
      end
      env.log.checks++;
      if (runs != FRACTIONS) env.log.error($sformatf("%0d of %0d runs made", runs, FRACTIONS));
    endtask
  endclass

  // ===========================================================================
  // One interleave clipping at full scale
  // ===========================================================================
  // The channel holds one interleave at code 63 or 0, so it is heavily
  // clipped in every window. Its trims and residues must stay as they were,
  // no saturation bit may be set, and the other interleaves must still
  // converge in offset and gain with it left out of the gain reference.
  class gbk_cal_clip_test extends gbk_cal_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int               clipped = $urandom_range(cfg.interleaves - 1);
      bit               high = $urandom_range(1);
      int               held                                          [3];
      residual_t        r;
      bit        [31:0] status;

      real              own_offset;

      start_channel();
      own_offset = offset_lsb[clipped];
      offset_lsb[clipped] = high ? 100.0 : -100.0;
      gbk_chan_set_error(clipped, offset_lsb[clipped], gain_frac[clipped], skew_ps[clipped]);
      $display("cal: interleave %0d held at code %0d", clipped, high ? 63 : 0);
      write_loop_settings();
      take_snapshot("start");
      start_residual = residual(clipped);
      report("of the other interleaves at start", start_residual);
      for (int kind = 0; kind < 3; kind++) held[kind] = trim[kind][clipped];

      enable_loops(loops);
      for (longint c = 0; c < cal_cycles; c++) begin
        @(posedge env.lane.clk);
        #1;
        env.log.checks++;
        for (int kind = 0; kind < 2; kind++)
        if (port_trim(kind, clipped) != held[kind]) begin
          env.log.error($sformatf(
                        "clipped interleave %0d: trim %0d moved from %0d to %0d",
                        clipped,
                        kind,
                        held[kind],
                        port_trim(
                            kind, clipped
                        )
                        ));
          held[kind] = port_trim(kind, clipped);
        end
      end
      take_snapshot("end");

      env.log.checks++;
      if (res[0][clipped] != 0 || res[1][clipped] != 0)
        env.log.error($sformatf(
                      "clipped interleave %0d: residues moved to %0d and %0d",
                      clipped,
                      res[0][clipped],
                      res[1][clipped]
                      ));
      read(ADDR_CAL_STATUS, status);
      env.log.checks++;
      if (status[CAL_SAT_OFS_BIT+:2] != 0)
        env.log.error($sformatf("CAL_STATUS %h: a saturation bit is set", status));

      r = residual(clipped);
      report("of the other interleaves at end", r);
      if (loops & 1 << CAL_OFS)
        check_below("offset residual of the other interleaves against half its start", r.offset_lsb,
                    0.5 * start_residual.offset_lsb);
      if (loops & 1 << CAL_GAIN)
        check_below("gain residual of the other interleaves against its start", r.gain_pct,
                    start_residual.gain_pct);

      // The clipping ends while the loops keep running. Every window after
      // the release must be judged afresh, which the scoreboard checks
      // against the model in every cycle.
      offset_lsb[clipped] = own_offset;
      gbk_chan_set_error(clipped, offset_lsb[clipped], gain_frac[clipped], skew_ps[clipped]);
      $display("cal: interleave %0d released", clipped);
      run_cycles(cal_cycles / 2);
      stop_loops();
    endtask
  endclass

  // ===========================================================================
  // Soft reset during calibration
  // ===========================================================================
  // Trims and residues are kept through the soft reset, and the loops carry
  // on from them once it ends.
  class gbk_cal_reset_soft_test extends gbk_cal_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    function void compare(string what, int kept[3][MAX_INTERLEAVES],
                          int kept_res[2][MAX_INTERLEAVES]);
      for (int k = 0; k < cfg.interleaves; k++) begin
        env.log.checks++;
        for (int kind = 0; kind < 3; kind++)
        if (trim[kind][k] != kept[kind][k])
          env.log.error($sformatf(
                        "%s: trim %0d of interleave %0d is %0d, %0d before the soft reset",
                        what,
                        kind,
                        k,
                        trim[kind][k],
                        kept[kind][k]
                        ));
        for (int kind = 0; kind < 2; kind++)
        if (res[kind][k] != kept_res[kind][k])
          env.log.error($sformatf(
                        "%s: residue %0d of interleave %0d is %0d, %0d before the soft reset",
                        what,
                        kind,
                        k,
                        res[kind][k],
                        kept_res[kind][k]
                        ));
      end
    endfunction

    task body();
      int        rounds = 4;
      int        window = 1 << (win_log2 >= 0 ? win_log2 : 12);
      residual_t r;

      start_channel();
      write_loop_settings();
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);
      enable_loops(loops);

      for (int round = 0; round < rounds; round++) begin
        int kept[3][MAX_INTERLEAVES];
        int kept_res[2][MAX_INTERLEAVES];
        run_cycles(window + $urandom_range(2 * window));
        wait_quiet(4 * cfg.interleaves + 64);
        take_snapshot("before the soft reset");
        kept     = trim;
        kept_res = res;

        write(ADDR_CTRL, 32'h1);
        post_read(ADDR_STATUS);
        post_read(ADDR_CAL_STATUS);
        run_cycles(cfg.latency + $urandom_range(window / 2));
        take_snapshot("in the soft reset");
        compare("in the soft reset", kept, kept_res);

        void'(env.post_soft_release(ADDR_TRIM));
        env.apb.wait_all();
        take_snapshot("after the soft reset");
        compare("after the soft reset", kept, kept_res);
      end

      run_cycles(cal_cycles);
      stop_loops();
      take_snapshot("end");
      r = residual();
      report("at end", r);
      if (loops & 1 << CAL_OFS)
        check_below("offset residual against half its start", r.offset_lsb,
                    0.5 * start_residual.offset_lsb);
    endtask
  endclass

  // ===========================================================================
  // Hard reset in mid-calibration
  // ===========================================================================
  // Every calibration register, trim and residue returns to its reset value,
  // with an APB setup phase in the first cycle after the reset.
  class gbk_cal_reset_hard_test extends gbk_cal_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int rounds = 3;
      int window = 1 << (win_log2 >= 0 ? win_log2 : 12);
      int moved_total;
      start_channel();

      for (int round = 0; round < rounds; round++) begin
        int moved;
        write_loop_settings();
        enable_loops(loops);
        run_cycles(2 * window + $urandom_range(2 * window));

        for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++) if (port_trim(kind, k) != 0) moved++;
        $display("cal: round %0d, %0d trim codes away from zero at the reset", round, moved);
        moved_total += moved;

        env.apb.hold_in_reset = 1'b1;
        env.reset_left = 1 + $urandom_range(4);
        @(posedge env.lane.clk);
        post_read(ADDR_CAL_CTRL, 0);
        env.apb.wait_all();
        env.apb.hold_in_reset = 1'b0;

        expect_read(ADDR_CAL_CTRL, CAL_CTRL_RESET, "CAL_CTRL after hard reset");
        expect_read(ADDR_CAL_WINDOW, 32'h8C, "CAL_WINDOW after hard reset");
        expect_read(ADDR_CAL_STATUS, 32'h0, "CAL_STATUS after hard reset");
        for (int k = 0; k < cfg.interleaves; k++) begin
          expect_read(ADDR_TRIM + 16'(4 * k), 0, "TRIM after hard reset");
          expect_read(ADDR_RES + 16'(4 * k), 0, "RES after hard reset");
        end
        env.log.checks++;
        for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++)
        if (port_trim(kind, k) != 0)
          env.log.error(
              $sformatf(
              "trim %0d of interleave %0d is %0d after hard reset", kind, k, port_trim(kind, k)));
        write(ADDR_PI_CODE, 32'd116);
        run_words(50);
      end
      env.log.checks++;
      if (moved_total == 0) env.log.error("no trim code had moved at any of the hard resets");
    endtask
  endclass

  // ===========================================================================
  // Ownership while the estimators run
  // ===========================================================================
  // Writes to owned fields are ignored and reads return the live values.
  // Every write and its readback fall between two window ends, so an owned
  // field cannot move in between.
  class gbk_cal_ownership_test extends gbk_cal_test;
    int landed;
    int ignored;

    function new(gbk_env env);
      super.new(env);
    endfunction

    function void expect_field(string what, int k, int seen, int previous, int written, bit strobe,
                               bit owned);
      int expected = strobe && !owned ? written : previous;
      env.log.checks++;
      if (strobe && owned && written != previous) ignored++;
      if (strobe && !owned && written != previous) landed++;
      if (seen != expected)
        env.log.error($sformatf(
                      "%s of interleave %0d, %s: reads %0d, before %0d, written %0d",
                      what,
                      k,
                      owned ? "owned" : "not owned",
                      seen,
                      previous,
                      written
                      ));
    endfunction

    task body();
      int window = 1 << (win_log2 >= 0 ? win_log2 : 12);
      int subsets[4] = '{7, 1, 2, 4};

      start_channel();
      write_loop_settings();
      take_snapshot("start");
      start_residual = residual();
      enable_loops(7);
      run_cycles(4 * window);
      wait_quiet(guard());
      take_snapshot("loops running");
      require_progress("loops running");
      foreach (subsets[i]) begin
        enable_loops(subsets[i]);
        run_cycles(window + $urandom_range(window));
        repeat (6) begin
          int        k = $urandom_range(cfg.interleaves - 1);
          bit [31:0] data = $urandom;
          bit [ 3:0] strb = $urandom_range(3) == 0 ? 4'hF : 4'($urandom);
          int        trim_before                                         [3];
          int        res_before                                          [2];
          bit [31:0] seen;

          wait_quiet(40);
          read(ADDR_TRIM + 16'(4 * k), seen);
          for (int kind = 0; kind < 3; kind++) trim_before[kind] = signed6(seen[8*kind+:6]);
          write(ADDR_TRIM + 16'(4 * k), data, strb, 0);
          read(ADDR_TRIM + 16'(4 * k), seen);
          for (int kind = 0; kind < 3; kind++) begin
            expect_field($sformatf("TRIM field %0d", kind), k, signed6(seen[8*kind+:6]),
                         trim_before[kind], signed6(data[8*kind+:6]), strb[kind], subsets[i][kind]);
            env.log.checks++;
            if (signed6(seen[8*kind+:6]) != port_trim(kind, k))
              env.log.error($sformatf(
                            "TRIM[%0d] field %0d reads %0d, the port holds %0d",
                            k,
                            kind,
                            signed6(
                                seen[8*kind+:6]
                            ),
                            port_trim(
                                kind, k
                            )
                            ));
          end

          read(ADDR_RES + 16'(4 * k), seen);
          res_before[0] = int'($signed(seen[7:0]));
          res_before[1] = int'($signed(seen[23:16]));
          data = $urandom;
          write(ADDR_RES + 16'(4 * k), data, strb, 0);
          read(ADDR_RES + 16'(4 * k), seen);
          expect_field("RES offset", k, int'($signed(seen[7:0])), res_before[0], int'($signed(
                       data[7:0])), strb[0], subsets[i][CAL_OFS]);
          expect_field("RES gain", k, int'($signed(seen[23:16])), res_before[1], int'($signed(
                       data[23:16])), strb[2], subsets[i][CAL_GAIN]);
        end
      end
      stop_loops();
      $display("cal ownership: %0d field writes landed, %0d ignored", landed, ignored);
      env.log.checks++;
      if (ignored == 0) env.log.error("cal ownership: no write to an owned field was made");
    endtask
  endclass

  // ===========================================================================
  // Trim outputs held through enables, hand writes and soft reset
  // ===========================================================================
  // Each event is placed in a stretch with no window end, so no loop update
  // is due. From a few cycles before the event to HOLD_CYCLES after it no
  // trim output may change, except that a hand write puts the fields it
  // strobes, of its own interleave, on the outputs from the cycle after its
  // access phase. The loops run between events so that their codes move.
  class gbk_cal_trim_hold_test extends gbk_cal_test;
    localparam int HOLD_CYCLES = 48;
    localparam int LEAD_CYCLES = 4;
    localparam int LOCK_LIMIT = 20000;
    localparam int LOCK_POLL = 64;

    // Codes the outputs must hold while watching, and the hand write
    bit     watching;
    int     held           [3] [MAX_INTERLEAVES];
    int     write_k;
    int     write_kinds;
    int     write_value    [3];
    longint write_from;
    bit     event_failed;
    string  event_name;
    longint watched_cycles;
    int     events;
    int     written_fields;

    function new(gbk_env env);
      super.new(env);
      loops    = 7;
      gear     = 0;
      win_log2 = 10;
      sub_log2 = 6;
      write_k  = -1;
    endfunction

    task watch();
      longint last_cycle = -1;
      forever begin
        @(posedge env.lane.clk);
        #1;
        if (!watching || env.last.cycle == last_cycle) continue;
        last_cycle = env.last.cycle;
        watched_cycles++;
        for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++) begin
          int expected = held[kind][k];
          if (k == write_k && write_kinds[kind] && env.last.cycle >= write_from)
            expected = write_value[kind];
          if (port_trim(kind, k) != expected && !event_failed) begin
            event_failed = 1'b1;
            env.log.error($sformatf(
                          "%s: cycle %0d, trim %0d of interleave %0d is %0d, held %0d",
                          event_name,
                          env.last.cycle,
                          kind,
                          k,
                          port_trim(
                              kind, k
                          ),
                          expected
                          ));
          end
        end
      end
    endtask

    // Start watching with the codes now on the outputs. No window runs in a
    // soft reset or with every loop off, so no stretch is looked for then.
    task open_event(string name, bit windows = 1'b1);
      if (windows) wait_quiet(HOLD_CYCLES + 64);
      @(posedge env.lane.clk);
      #1;
      for (int k = 0; k < cfg.interleaves; k++)
        for (int kind = 0; kind < 3; kind++) held[kind][k] = port_trim(kind, k);
      write_k      = -1;
      event_failed = 1'b0;
      event_name   = name;
      watching     = 1'b1;
      run_cycles(LEAD_CYCLES);
    endtask

    task close_event();
      run_cycles(HOLD_CYCLES);
      watching = 1'b0;
      events++;
      env.log.checks++;
    endtask

    task control(string name, bit [15:0] addr, bit [31:0] data, bit windows = 1'b1);
      open_event(name, windows);
      write(addr, data);
      close_event();
    endtask

    // A hand write of TRIM[k] with every field moved; the fields of loops
    // that are on must hold
    task hand_write(int enables, bit windows = 1'b1);
      int        k = $urandom_range(cfg.interleaves - 1);
      bit [ 3:0] strb = 4'($urandom_range(7, 1));
      bit [31:0] data;
      open_event($sformatf("TRIM[%0d] written with strobes %b, enables %b", k, strb, enables[2:0]),
                 windows);
      for (int kind = 0; kind < 3; kind++) begin
        int value = held[kind][k] + ($urandom_range(1) ? 1 : -1) * (1 + $urandom_range(6));
        if (value > 31 || value < -32) value = held[kind][k] - (value - held[kind][k]);
        data[8*kind+:8]   = 8'(value);
        write_value[kind] = value;
      end
      write_kinds = strb[2:0] & ~enables[2:0];
      write_k     = k;
      write_from  = longint'(1) << 62;
      begin
        gbk_apb_item item = env.apb.post(1'b1, ADDR_TRIM + 16'(4 * k), data, strb, 0);
        env.apb.wait_done(item);
        write_from = item.done_cycle + 1;
      end
      for (int kind = 0; kind < 3; kind++) if (write_kinds[kind]) written_fields++;
      close_event();
    endtask

    task body();
      int        subsets                [4] = '{1 << CAL_OFS, 1 << CAL_GAIN, 1 << CAL_SKEW, 7};
      int        window = 1 << win_log2;
      bit        locked;
      bit [31:0] status;

      start_channel();
      write_loop_settings();
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);
      fork
        watch();
      join_none

      // Offset and gain first, then the CDR, so that skew windows are accepted
      enable_loops(loops);
      run_cycles(4 * window);
      lock_cdr(0.0, LOCK_LIMIT, LOCK_POLL, locked);
      run_cycles(4 * window);

      foreach (subsets[i]) begin
        int off = loops & ~subsets[i];
        string what = $sformatf("enables %b", subsets[i][2:0]);
        bit windows = off != 0;
        control({what, " cleared"}, ADDR_CAL_CTRL, ctrl_word(off));
        hand_write(off, windows);
        control("soft reset start", ADDR_CTRL, 32'h1, windows);
        hand_write(off, 1'b0);
        control("soft reset end", ADDR_CTRL, 32'h0, 1'b0);
        hand_write(off, windows);
        control({what, " set"}, ADDR_CAL_CTRL, ctrl_word(loops), windows);
        run_cycles(2 * window);
      end

      wait_quiet(guard());
      take_snapshot("end");
      require_progress("end");
      read(ADDR_CDR_STATUS, status);
      $display("cal: %0d events, %0d hand-written fields, %0d cycles watched, CDR_STATUS %h",
               events, written_fields, watched_cycles, status);
      env.log.checks++;
      if (events != 7 * 4 || written_fields == 0 || watched_cycles < events * HOLD_CYCLES)
        env.log.error($sformatf(
                      "%0d events, %0d written fields and %0d watched cycles are too few",
                      events,
                      written_fields,
                      watched_cycles
                      ));
    endtask
  endclass

  // ===========================================================================
  // Decision-directed skew with the CDR locked at a frequency offset
  // ===========================================================================
  // The sub-ADCs have no skew. The CDR locks at +PPM, adaptation runs with
  // the FFE taps free and all three loops run. The delay codes on the trim
  // port must not build a ramp across the interleaves, which they would if
  // the CDR's drift within a word were read as skew.
  class gbk_cal_skew_dd_ppm_test extends gbk_cal_test;
    localparam int LOCK_LIMIT = 20000;
    localparam int STATUS_POLL = 64;
    localparam int OFFSET_GAIN_CYCLES = 32768;
    localparam int SKEW_SETTLED_BIT = 2;
    localparam bit [31:0] ADAPT_ENABLE = 32'h0000_0641;
    localparam bit [31:0] ADAPT_STEPS = 32'h0000_2222;

    real ppm;

    function new(gbk_env env);
      super.new(env);
      pattern  = "no_skew";
      loops    = 7;
      win_log2 = 10;
      sub_log2 = 6;
    endfunction

    virtual function void configure();
      super.configure();
      if (!$value$plusargs("PPM=%f", ppm)) ppm = 300.0;
    endfunction

    // Rms of the delay codes on the trim port against interleave 0, in ps
    function real port_skew();
      real sum;
      for (int k = 1; k < cfg.interleaves; k++) begin
        real error = DELAY_STEP_PS * (port_trim(2, k) - port_trim(2, 0));
        sum += error * error;
      end
      return $sqrt(sum / cfg.interleaves);
    endfunction

    // Delay codes on the port, from the last call
    int delay_codes[MAX_INTERLEAVES];

    function bit delay_codes_moved();
      bit moved = 1'b0;
      for (int k = 0; k < cfg.interleaves; k++) begin
        if (port_trim(2, k) != delay_codes[k]) moved = 1'b1;
        delay_codes[k] = port_trim(2, k);
      end
      return moved;
    endfunction

    // 20 dB channel at the test's offset, loop settings, start residuals
    task open_channel(output bit loaded);
      gbk_channel_test reader = new(env);
      start_channel();
      loaded = reader.load_case("dv/tests/cases/chan_20db_coef.txt");
      if (!loaded) return;
      gbk_chan_config(reader.amplitude, reader.noise, reader.jitter, ppm, 0, 0);
      $display("cal: channel at %.0f ppm", ppm);
      write_loop_settings();
      run_words(64);
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);
    endtask

    // Offset and gain first, because the CDR does not lock on the raw
    // sub-ADC errors. Then lock, and adaptation with the FFE taps free.
    task lock_and_adapt(output bit locked);
      enable_loops(1 << CAL_OFS | 1 << CAL_GAIN);
      run_cycles(OFFSET_GAIN_CYCLES);
      lock_cdr(ppm, LOCK_LIMIT, STATUS_POLL, locked);
      if (!locked) return;
      write(ADDR_ADAPT_STEP, ADAPT_STEPS);
      write(ADDR_ADAPT_FLOOR, 32'((cfg.symbols - 1) / 2));
      write(ADDR_ADAPT_CTRL, ADAPT_ENABLE);
      run_words(2000);
    endtask

    task body();
      bit        loaded;
      bit        locked;
      bit        settled_seen;
      int        moves;
      real       worst;
      residual_t r;

      open_channel(loaded);
      if (!loaded) return;
      $display("cal: no skew on any interleave");
      lock_and_adapt(locked);
      if (!locked) return;

      // Delay codes move only in the update of a solved window, all in one
      // cycle, so each cycle with a move counts one solved window. Windows
      // whose update moved no code are not counted, but SKEW_SETTLED reads
      // 1 only after at least one solved window.
      enable_loops(loops);
      void'(delay_codes_moved());
      for (longint c = 0; c < cal_cycles; c++) begin
        @(posedge env.lane.clk);
        #1;
        if (delay_codes_moved()) begin
          real skew = port_skew();
          moves++;
          if (skew > worst) worst = skew;
        end
        if (c % 4096 == 4095) begin
          bit [31:0] status;
          read(ADDR_CAL_STATUS, status);
          if (status[SKEW_SETTLED_BIT]) settled_seen = 1'b1;
        end
      end
      stop_loops();
      take_snapshot("end");
      r = residual();
      report($sformatf("after %0d cycles at %.0f ppm", cal_cycles, ppm), r);
      $display("cal: %0d solved windows moved a delay code, SKEW_SETTLED %s", moves,
               settled_seen ? "seen set" : "never seen set");
      $display("cal: skew %.4f ps rms at the end, %.4f ps at worst after an update, target %.2f",
               r.skew_ps, worst, TARGET_SKEW_PS);

      env.log.checks++;
      if (moves == 0 && !settled_seen) env.log.error("no skew window was solved");
      check_below("skew residual at the end, ps rms", r.skew_ps, TARGET_SKEW_PS);
      check_below("worst skew after an update, ps rms", worst, TARGET_SKEW_PS);
    endtask
  endclass

  // ===========================================================================
  // Residuals with the skew loop started after lock
  // ===========================================================================
  // Starts from the errors of the pattern at +PPM. Offset and gain run first
  // until the CDR locks, and adaptation starts with the FFE taps free. The
  // switch sets SKEW_EN, and CAL_CYCLES are counted from the end of that
  // write. The residual targets are checked at the end.
  class gbk_cal_dd_residual_test extends gbk_cal_skew_dd_ppm_test;
    localparam int PROGRESS_CYCLES = 16384;
    localparam int LOCK_POLL_CYCLES = 4096;
    localparam int SKEW_SHIFT_LSB = 8;

    int skew_shift;

    function new(gbk_env env);
      super.new(env);
      pattern  = "random";
      win_log2 = -1;
      sub_log2 = -1;
    endfunction

    virtual function void configure();
      super.configure();
      if (!$value$plusargs("SKEW_SHIFT=%d", skew_shift)) skew_shift = -1;
    endfunction

    // SKEW_SHIFT alone, the way software would set it before the switch
    task write_skew_shift();
      bit [31:0] gain_word;
      read(ADDR_CAL_GAIN, gain_word);
      gain_word[SKEW_SHIFT_LSB+:4] = 4'(skew_shift);
      write(ADDR_CAL_GAIN, gain_word);
      $display("cal: CAL_GAIN %h before the switch", gain_word);
    endtask

    task report_progress(longint switch_cycle);
      wait_quiet(4 * cfg.interleaves + 64);
      take_snapshot("progress");
      report($sformatf("progress at %0d cycles from the switch", env.cycle - switch_cycle),
             residual());
    endtask

    task body();
      bit        loaded;
      bit        locked;
      int        moves;
      int        lock_lost;
      longint    switch_cycle;
      longint    first_move = -1;
      longint    next_progress;
      longint    next_poll;
      residual_t r;

      open_channel(loaded);
      if (!loaded) return;
      lock_and_adapt(locked);
      if (!locked) return;
      take_snapshot("switch");
      report("at the switch", residual());

      // Skew loop on
      if (skew_shift >= 0) write_skew_shift();
      enable_loops(loops);
      switch_cycle = env.cycle;
      $display("cal: switch at cycle %0d, CAL_CTRL %h", switch_cycle, ctrl_word(loops));
      void'(delay_codes_moved());
      next_progress = switch_cycle + PROGRESS_CYCLES;
      next_poll = switch_cycle + LOCK_POLL_CYCLES;
      while (env.cycle - switch_cycle < cal_cycles) begin
        @(posedge env.lane.clk);
        #1;
        if (delay_codes_moved()) begin
          moves++;
          if (first_move < 0) first_move = env.cycle - switch_cycle;
        end
        if (env.cycle >= next_poll) begin
          bit [31:0] status;
          read(ADDR_CDR_STATUS, status);
          if (!status[CDR_LOCKED_BIT]) lock_lost++;
          next_poll += LOCK_POLL_CYCLES;
        end
        if (env.cycle >= next_progress &&
            env.cycle - switch_cycle < cal_cycles - PROGRESS_CYCLES / 2) begin
          report_progress(switch_cycle);
          next_progress += PROGRESS_CYCLES;
        end
      end
      stop_loops();
      take_snapshot("end");
      r = residual();
      report($sformatf("after %0d cycles from the switch at %.0f ppm", cal_cycles, ppm), r);
      $display("cal: %0d solved windows moved a delay code, the first %0d cycles after the switch",
               moves, first_move);
      $display("cal: CDR_STATUS.LOCKED read clear at %0d of the polls", lock_lost);

      env.log.checks++;
      if (moves == 0) env.log.error("no delay code moved after the skew loop was enabled");
      check_below("offset residual, LSB rms", r.offset_lsb, TARGET_OFFSET_LSB);
      check_below("gain residual, % rms", r.gain_pct, TARGET_GAIN_PCT);
      check_below("skew residual, ps rms", r.skew_ps, TARGET_SKEW_PS);
    endtask
  endclass

  // ===========================================================================
  // Lock lost in the middle of a skew window
  // ===========================================================================
  // The skew loop runs with the CDR locked at +PPM. In the middle of a window
  // the lock is taken away, once by a PI code jump with the CDR off for a few
  // cycles and once by a soft reset. No delay code may move until the window
  // that lost the lock has closed, and with the soft reset until the first
  // window after it has closed too, because the lock must have held from
  // before its start. After the CDR locks again the loop must move codes.
  class gbk_cal_lock_loss_test extends gbk_cal_skew_dd_ppm_test;
    localparam int MOVE_LIMIT = 40000;
    localparam int RELOCK_LIMIT = 20000;
    localparam int WATCH_LIMIT = 200000;
    localparam int PI_JUMP = 40;
    localparam int RESTART_AGE = 16;

    int events;

    function new(gbk_env env);
      super.new(env);
      pattern = "random";
    endfunction

    // Skew against interleave 0 from the errors and the delay codes on the
    // trim port, ps rms
    function real skew_residual();
      real sum;
      for (int k = 1; k < cfg.interleaves; k++) begin
        real error = skew_ps[k] + DELAY_STEP_PS * port_trim(
            2, k
        ) - skew_ps[0] - DELAY_STEP_PS * port_trim(
            2, 0
        );
        sum += error * error;
      end
      return $sqrt(sum / cfg.interleaves);
    endfunction

    task wait_move(string what);
      longint start = env.cycle;
      void'(delay_codes_moved());
      while (env.cycle - start < MOVE_LIMIT) begin
        @(posedge env.lane.clk);
        #1;
        if (delay_codes_moved()) begin
          $display("cal: %s: delay codes moved %0d cycles on, skew residual %.4f ps rms", what,
                   env.cycle - start, skew_residual());
          return;
        end
      end
      env.log.error($sformatf("%s: no delay code moved within %0d cycles", what, MOVE_LIMIT));
    endtask

    // The window position comes from the model and only places the end of
    // the watch. A close shows as the window leaving its counting state.
    task watch_still(string what, int closes);
      int     seen;
      bit     was_open = gbk_ref_cal_window_age() >= 0;
      longint start = env.cycle;
      void'(delay_codes_moved());
      env.log.checks++;
      while (seen < closes || gbk_ref_cal_window_age() < RESTART_AGE) begin
        bit is_open;
        @(posedge env.lane.clk);
        #1;
        if (delay_codes_moved())
          env.log.error($sformatf(
                        "%s: delay codes moved %0d cycles after the lock was lost, %0d of %0d closes seen",
                        what,
                        env.cycle - start,
                        seen,
                        closes
                        ));
        is_open = gbk_ref_cal_window_age() >= 0;
        if (was_open && !is_open) seen++;
        was_open = is_open;
        if (env.cycle - start > WATCH_LIMIT) begin
          env.log.error($sformatf(
                        "%s: %0d of %0d closes seen in %0d cycles", what, seen, closes, WATCH_LIMIT
                        ));
          return;
        end
      end
      $display("cal: %s: no delay code moved in the %0d cycles to the restart after %0d closes",
               what, env.cycle - start, closes);
      events++;
    endtask

    task expect_unlocked(string what);
      bit [31:0] status;
      read(ADDR_CDR_STATUS, status);
      env.log.checks++;
      if (status[CDR_LOCKED_BIT])
        env.log.error($sformatf("%s: CDR_STATUS %h, LOCKED still set", what, status));
    endtask

    task body();
      bit        loaded;
      bit        locked;
      bit [31:0] code;
      longint    set_done;

      open_channel(loaded);
      if (!loaded) return;
      lock_and_adapt(locked);
      if (!locked) return;
      enable_loops(loops);
      wait_move("skew loop on");

      // PI code jump with the CDR off
      wait_window_fraction(50);
      read(ADDR_PI_CODE, code);
      write(ADDR_CDR_CTRL, CDR_ENABLE & ~32'h1);
      write(ADDR_PI_CODE, (code + PI_JUMP) & 32'h7F);
      write(ADDR_CDR_CTRL, CDR_ENABLE);
      expect_unlocked("PI code jump");
      watch_still("PI code jump", 1);
      wait_locked("relock after the PI code jump", RELOCK_LIMIT, STATUS_POLL, locked);
      wait_move("after the PI code jump");

      // Soft reset, which clears the lock and keeps the phase register
      wait_window_fraction(50);
      env.write_soft_reset(1'b1, set_done);
      env.wait_until(env.soft_reset_turn(set_done));
      expect_unlocked("soft reset");
      run_cycles($urandom_range(64, 16));
      write(ADDR_CTRL, 32'h0);
      watch_still("soft reset", 2);
      wait_locked("relock after the soft reset", RELOCK_LIMIT, STATUS_POLL, locked);
      wait_move("after the soft reset");

      stop_loops();
      take_snapshot("end");
      report($sformatf("at the end, %.0f ppm", ppm), residual());
      env.log.checks++;
      if (events != 2) env.log.error($sformatf("%0d of 2 lock losses watched to the end", events));
    endtask
  endclass

  // ===========================================================================
  // Settled bits in the first cycle without their enable
  // ===========================================================================
  // With all three loops settled, each enable in turn is cleared by a write
  // with a CAL_STATUS read set up in the next cycle, the first one with the
  // enable clear, and a soft reset is set with a read set up in its first
  // cycle. The settled bits clear only at the end of those cycles, so the
  // first read must find them set and the read after it clear. The
  // scoreboard holds every read against the model as well.
  class gbk_cal_settled_edge_test extends gbk_cal_skew_dd_ppm_test;
    localparam int SETTLE_LIMIT = 300000;
    localparam int SETTLE_POLL = 64;
    localparam int EDGE_SPAN = 32;
    localparam int ATTEMPTS = 8;
    localparam bit [2:0] ALL_SETTLED = 3'b111;

    int edges;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task wait_settled(string what, output bit settled);
      bit [31:0] status;
      longint    start = env.cycle;
      settled = 1'b0;
      while (env.cycle - start < SETTLE_LIMIT) begin
        read(ADDR_CAL_STATUS, status);
        if (status[2:0] == ALL_SETTLED) begin
          settled = 1'b1;
          return;
        end
        run_cycles(SETTLE_POLL);
      end
      env.log.error($sformatf("%s: CAL_STATUS %h, loops not all settled within %0d cycles", what,
                              status, SETTLE_LIMIT));
    endtask

    // Reads set up in consecutive access slots after a write, all queued at
    // once with no idle cycle between them
    task edge_accesses(bit [15:0] addr, bit [31:0] data, int first_idle,
                       output gbk_apb_item prior, output gbk_apb_item change,
                       output gbk_apb_item first, output gbk_apb_item next);
      prior  = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
      change = env.apb.post(1'b1, addr, data, 4'hF, 0);
      first  = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, first_idle);
      next   = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
      env.apb.wait_all();
    endtask

    // Placement of the first read's setup phase in the cycle `lag` after the
    // write's access phase, and the checks of the edge
    function bit placed(string what, gbk_apb_item prior, gbk_apb_item change,
                        gbk_apb_item first, gbk_apb_item next, int lag);
      env.log.checks++;
      if (change.done_cycle != prior.done_cycle + 2 ||
          first.done_cycle != change.done_cycle + lag + 1 ||
          next.done_cycle != first.done_cycle + 2) begin
        env.log.error($sformatf(
                      "%s: accesses done in cycles %0d %0d %0d %0d, first read not set up in cycle %0d",
                      what,
                      prior.done_cycle,
                      change.done_cycle,
                      first.done_cycle,
                      next.done_cycle,
                      change.done_cycle + lag
                      ));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void check_edge(string what, bit [2:0] mask, gbk_apb_item first,
                             gbk_apb_item next);
      env.log.checks += 2;
      if ((first.rdata[2:0] & mask) != mask)
        env.log.error($sformatf(
                      "%s: CAL_STATUS %h read in cycle %0d, settled bits %b, datasheet %b",
                      what,
                      first.rdata,
                      first.done_cycle - 1,
                      first.rdata[2:0] & mask,
                      mask
                      ));
      if ((next.rdata[2:0] & mask) != 0)
        env.log.error($sformatf(
                      "%s: CAL_STATUS %h read in cycle %0d, settled bits %b, datasheet 000",
                      what,
                      next.rdata,
                      next.done_cycle - 1,
                      next.rdata[2:0] & mask
                      ));
      $display("cal: %s: CAL_STATUS %h in cycle %0d, %h in cycle %0d", what, first.rdata,
               first.done_cycle - 1, next.rdata, next.done_cycle - 1);
    endfunction

    // The write completes in cycle t, so the enable is clear from t+1
    task clear_edge(int loop);
      string what = $sformatf("enable %0d cleared", loop);
      for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
        gbk_apb_item prior, change, first, next;
        bit          settled;
        wait_settled(what, settled);
        if (!settled) return;
        wait_quiet(EDGE_SPAN);
        edge_accesses(ADDR_CAL_CTRL, ctrl_word(loops & ~(1 << loop)), 0, prior, change, first,
                      next);
        enable_loops(loops);
        if (!placed(what, prior, change, first, next, 1)) return;
        if (!prior.rdata[loop]) continue;
        check_edge(what, 3'(1 << loop), first, next);
        edges++;
        return;
      end
      env.log.error($sformatf("%s: settled bit not set before the write in %0d attempts", what,
                              ATTEMPTS));
    endtask

    // The CTRL write completes in cycle t, so soft reset is in force from t+3
    task soft_edge();
      string what = "soft reset set";
      for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
        gbk_apb_item prior, change, first, next;
        bit          settled;
        wait_settled(what, settled);
        if (!settled) return;
        wait_quiet(EDGE_SPAN);
        edge_accesses(ADDR_CTRL, 32'h1, SOFT_RESET_STAGES, prior, change, first, next);
        write(ADDR_CTRL, 32'h0);
        if (!placed(what, prior, change, first, next, SOFT_RESET_STAGES + 1)) return;
        if (prior.rdata[2:0] != ALL_SETTLED) continue;
        check_edge(what, ALL_SETTLED, first, next);
        edges++;
        return;
      end
      env.log.error($sformatf("%s: loops not all settled before the write in %0d attempts", what,
                              ATTEMPTS));
    endtask

    task body();
      bit loaded;
      bit locked;

      open_channel(loaded);
      if (!loaded) return;
      lock_and_adapt(locked);
      if (!locked) return;
      enable_loops(loops);

      for (int loop = 0; loop < 3; loop++) clear_edge(loop);
      soft_edge();

      env.log.checks++;
      if (edges != 4) env.log.error($sformatf("%0d of 4 settled bit edges reached", edges));
    endtask
  endclass

  // ===========================================================================
  // Settle rule on block sums
  // ===========================================================================
  // Every word is valid and its symbols alternate between two codes, so every
  // window mean is zero. One interleave is moved one way in the second window
  // and back in the third, so the sum of its corrections after the block's
  // first window lies outside four times the bound and the block sum inside.
  // The expected trims, residues and settled bits are worked out here from
  // the datasheet's arithmetic for this case, and the scoreboard compares
  // every read and trim port with the model as well.
  class gbk_cal_settle_test extends gbk_cal_test;
    localparam int WINDOWS = 5;
    localparam int MOVED = 7;
    localparam int CODE_ODD = 49;
    localparam int CODE_EVEN = 14;
    localparam int WINDOW_LOG2 = 8;
    localparam longint WINDOW_WORDS = longint'(1) << WINDOW_LOG2;
    localparam bit [31:0] WINDOW_WORD = 32'h88;
    localparam int STAGE_WINDOWS = 4;
    localparam int BLOCK_WINDOWS = 4;
    localparam int CORRECTION_MAX = 8191;
    localparam longint ACC_MIN = -(longint'(1) << 17);
    localparam longint ACC_MAX = (longint'(1) << 17) - 1;

    // Settings of the loop under test
    int            loop;
    bit     [31:0] gain_word;
    bit     [31:0] bound_word;
    int            shift_field;
    int            bound;
    int            move_odd        [WINDOWS+1];
    int            move_even       [WINDOWS+1];

    // Window timing from the enable write
    longint        first_restart;
    int            period;

    // Datasheet expectation after each window, interleave MOVED in [0] and
    // every other interleave in [1]
    int            expect_trim     [WINDOWS+1] [2];
    int            expect_res      [WINDOWS+1] [2];
    int            expect_q        [WINDOWS+1] [2];
    int            expect_sum      [WINDOWS+1] [2];
    bit            expect_settled  [WINDOWS+1];
    bit            partial_outside;

    function new(gbk_env env);
      super.new(env);
      first_restart = -1;
    endfunction

    virtual function void configure();
      string name;
      super.configure();
      if (!$value$plusargs("LOOP=%s", name)) name = "offset";
      loop = name == "gain" ? CAL_GAIN : CAL_OFS;
      foreach (move_odd[j]) begin
        move_odd[j]  = 0;
        move_even[j] = 0;
      end

      // Offset: both codes up by 4, then down by 4, with OFS_SHIFT 15.
      // Gain: the swing widened by 2 codes each side, then narrowed.
      if (loop == CAL_OFS) begin
        gain_word    = 32'h33F;
        bound_word   = 32'h30A028;
        move_odd[2]  = 4;
        move_even[2] = 4;
        move_odd[3]  = -4;
        move_even[3] = -4;
      end else begin
        gain_word    = 32'h3F3;
        bound_word   = 32'h302828;
        move_odd[2]  = 2;
        move_even[2] = -2;
        move_odd[3]  = -2;
        move_even[3] = 2;
      end
      shift_field = int'(gain_word >> (4 * loop)) & 15;
      bound       = int'(bound_word >> (8 * loop)) & 255;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    function longint restart_of(int window);
      return first_restart + longint'(window - 1) * period;
    endfunction

    // With every word valid, e = r + 2^L + 8 and the next restart is e+I+6
    function longint close_of(int window);
      return restart_of(window) + (1 << WINDOW_LOG2) + 8;
    endfunction

    // Window whose codes a word offered in the cycle carries, 0 for none
    function int window_of(longint cycle);
      longint window;
      if (first_restart < 0 || cycle < first_restart) return 0;
      window = 1 + (cycle - first_restart) / period;
      return window > WINDOWS ? 0 : int'(window);
    endfunction

    function int code_of(bit moved, bit odd, int window);
      int code = odd ? CODE_ODD : CODE_EVEN;
      if (moved) code += odd ? move_odd[window] : move_even[window];
      return code;
    endfunction

    function bit [MAX_SYMBOLS*ADC_BITS-1:0] word_at(longint cycle);
      bit [MAX_SYMBOLS*ADC_BITS-1:0] word = '0;
      int window = window_of(cycle);
      for (int n = 0; n < cfg.symbols; n++) begin
        bit odd = (longint'(n) + cycle) % 2 == 1;
        word[6*field_of(n, cfg.interleaves)+:6] =
            6'(code_of(n % cfg.interleaves == MOVED, odd, window));
      end
      return word;
    endfunction

    // Sets the word of each cycle just after the edge before it
    task drive_codes();
      forever begin
        env.adc.hold_data = word_at(env.cycle);
        @(posedge env.lane.clk);
        #1;
      end
    endtask

    // -------------------------------------------------------------------------
    // Datasheet arithmetic of the case
    // -------------------------------------------------------------------------
    static function int corrected(int code, int ro, int rg);
      longint p = longint'(16 * (4 * code - 126) + ro) * (4096 + rg);
      longint z = (p + 32768) >>> 16;
      return z > 127 ? 127 : z < -128 ? -128 : int'(z);
    endfunction

    static function int lead(longint value);
      int position = -1;
      while (value > 0) begin
        position++;
        value = value >> 1;
      end
      return position;
    endfunction

    static function int clamp_correction(longint value);
      return value > CORRECTION_MAX ? CORRECTION_MAX :
          value < -CORRECTION_MAX ? -CORRECTION_MAX : int'(value);
    endfunction

    static function longint clamp_acc(longint value);
      return value > ACC_MAX ? ACC_MAX : value < ACC_MIN ? ACC_MIN : value;
    endfunction

    function int residue_of(longint acc);
      int low = int'(acc & 64'hFFF);
      return loop == CAL_OFS ? low >> 8 : (low * 41) >> 13;
    endfunction

    // Both samples of an interleave in a word carry the same code, and half
    // the words of a window carry each code. Only the loop under test moves
    // its accumulators, so the other loop's residues stay zero.
    function void predict();
      longint acc     [2];
      int     block   [2];
      int     judged;
      bit     settled;

      for (int j = 1; j <= WINDOWS; j++) begin
        longint total     [2];
        longint absolute  [2];
        longint reference;
        int     stage;
        int     shift;

        stage = (j - 1) / STAGE_WINDOWS > 3 ? 3 : (j - 1) / STAGE_WINDOWS;
        shift = shift_field - 3 + stage < 0 ? 0 : shift_field - 3 + stage;
        for (int c = 0; c < 2; c++) begin
          int ro = loop == CAL_OFS ? residue_of(acc[c]) : 0;
          int rg = loop == CAL_GAIN ? residue_of(acc[c]) : 0;
          int high = corrected(code_of(c == 0, 1'b1, j), ro, rg);
          int low = corrected(code_of(c == 0, 1'b0, j), ro, rg);
          total[c]    = WINDOW_WORDS * (high + low);
          absolute[c] = WINDOW_WORDS * ((high < 0 ? -high : high) + (low < 0 ? -low : low));
        end
        reference = absolute[0] + longint'(cfg.interleaves - 1) * absolute[1];

        for (int c = 0; c < 2; c++) begin
          longint scaled;
          longint step;
          if (loop == CAL_OFS) begin
            scaled = total[c] <<< 11;
            expect_q[j][c] = clamp_correction((scaled >>> WINDOW_LOG2) >>> 8);
            step = -(scaled >>> (WINDOW_LOG2 + shift));
          end else begin
            scaled = (longint'(cfg.interleaves) * absolute[c] - reference) <<< 20;
            expect_q[j][c] = clamp_correction((scaled >>> (lead(reference) + 1)) >>> 8);
            step = -(scaled >>> (lead(reference) + 1 + shift));
          end
          acc[c] = clamp_acc(acc[c] + step);
          expect_trim[j][c] = int'(acc[c] >>> 12);
          expect_res[j][c] = residue_of(acc[c]);
        end

        // The first judged window holds the start error and is left out
        if (j > 1) begin
          judged++;
          for (int c = 0; c < 2; c++) begin
            block[c] += expect_q[j][c];
            expect_sum[j][c] = block[c];
          end
          if (judged % BLOCK_WINDOWS == 0) begin
            settled = 1'b1;
            for (int c = 0; c < 2; c++) begin
              if (block[c] > BLOCK_WINDOWS * bound || -block[c] > BLOCK_WINDOWS * bound)
                settled = 1'b0;
              block[c] = 0;
            end
          end else begin
            for (int c = 0; c < 2; c++)
            if (block[c] > BLOCK_WINDOWS * bound || -block[c] > BLOCK_WINDOWS * bound)
              partial_outside = 1'b1;
          end
        end
        expect_settled[j] = settled;

        $display(
            "cal settle: window %0d, interleave %0d: q %0d, block sum %0d, trim %0d, residue %0d",
            j, MOVED, expect_q[j][0], expect_sum[j][0], expect_trim[j][0], expect_res[j][0]);
        $display("cal settle: window %0d, the others: q %0d, block sum %0d, trim %0d, residue %0d",
                 j, expect_q[j][1], expect_sum[j][1], expect_trim[j][1], expect_res[j][1]);
        $display("cal settle: window %0d, settled %0d", j, expect_settled[j]);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Reads
    // -------------------------------------------------------------------------
    // Read with its setup phase in cycle `from` or just after
    task read_from(longint from, bit [15:0] addr, output bit [31:0] data, output longint setup);
      gbk_apb_item item;
      env.apb.wait_all();
      env.wait_until(from);
      item = env.apb.post(1'b0, addr, 0, 4'h0, 0);
      env.apb.wait_done(item);
      data  = item.rdata;
      setup = item.done_cycle - 1;
    endtask

    function void expect_word(string what, bit [31:0] seen, bit [31:0] expected);
      env.log.checks++;
      if (seen !== expected)
        env.log.error($sformatf("%s: read %h, datasheet %h", what, seen, expected));
    endfunction

    function bit [31:0] trim_word(int window, int k);
      int c = k == MOVED ? 0 : 1;
      return (32'(expect_trim[window][c]) & 32'h3F) << (8 * loop);
    endfunction

    function bit [31:0] res_word(int window, int k);
      int c = k == MOVED ? 0 : 1;
      return (32'(expect_res[window][c]) & 32'hFF) << (16 * loop);
    endfunction

    function bit [31:0] status_word(int window);
      return 32'(expect_settled[window]) << loop;
    endfunction

    task check_interleave(int window, int k);
      bit [31:0] data;
      read(ADDR_TRIM + 16'(4 * k), data);
      expect_word($sformatf("window %0d: TRIM[%0d]", window, k), data, trim_word(window, k));
      read(ADDR_RES + 16'(4 * k), data);
      expect_word($sformatf("window %0d: RES[%0d]", window, k), data, res_word(window, k));
    endtask

    function void check_ports(int window);
      for (int k = 0; k < cfg.interleaves; k++)
      for (int kind = 0; kind < 3; kind++) begin
        int c = k == MOVED ? 0 : 1;
        int expected = kind == loop ? expect_trim[window][c] : 0;
        env.log.checks++;
        if (port_trim(kind, k) != expected)
          env.log.error($sformatf(
                        "window %0d: trim %0d of interleave %0d is %0d on its port, datasheet %0d",
                        window,
                        kind,
                        k,
                        port_trim(
                            kind, k
                        ),
                        expected
                        ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task body();
      gbk_apb_item        enable;
      bit          [31:0] data;
      longint             setup;
      bit          [31:0] ctrl = 32'(1 << loop | 1 << CAL_GEAR_BIT);

      period = (1 << WINDOW_LOG2) + cfg.interleaves + 14;
      predict();
      env.log.checks++;
      if (!partial_outside || !expect_settled[WINDOWS])
        env.log.error($sformatf(
                      "the case does not separate the rule: a partial sum outside %0d %s, block settled %0d",
                      BLOCK_WINDOWS * bound,
                      partial_outside ? "found" : "not found",
                      expect_settled[WINDOWS]
                      ));

      @(posedge env.lane.clk);
      #1;
      env.adc.force_valid = 1;
      env.adc.hold_data   = word_at(env.cycle);
      env.adc.hold        = 1'b1;
      fork
        drive_codes();
      join_none

      // Settings, each read back against the register table
      write(ADDR_CAL_WINDOW, WINDOW_WORD);
      write(ADDR_CAL_GAIN, gain_word);
      write(ADDR_CAL_BOUND, bound_word);
      expect_read(ADDR_CAL_WINDOW, WINDOW_WORD, "CAL_WINDOW");
      expect_read(ADDR_CAL_GAIN, gain_word, "CAL_GAIN");
      expect_read(ADDR_CAL_BOUND, bound_word, "CAL_BOUND");
      run_words(16);

      // The calibration turns active, and the first window restarts, in the
      // cycle after the enable's access phase
      enable = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl);
      env.apb.wait_done(enable);
      first_restart = enable.done_cycle + 1;
      $display("cal settle: %s loop, CAL_CTRL %h written in cycle %0d, windows of %0d cycles",
               loop == CAL_OFS ? "offset" : "gain", ctrl, enable.done_cycle, period);

      for (int j = 1; j <= WINDOWS; j++) begin
        longint close = close_of(j);

        // Settled bit not yet written
        if (j == WINDOWS) begin
          read_from(close + cfg.interleaves + 2, ADDR_CAL_STATUS, data, setup);
          env.log.checks++;
          if (setup > close + cfg.interleaves + 5)
            env.log.error($sformatf(
                          "window %0d: early status read set up in cycle e+%0d", j, setup - close));
          $display("cal settle: window %0d, CAL_STATUS %h read in cycle e+%0d", j, data,
                   setup - close);
          expect_word($sformatf("window %0d: CAL_STATUS read in cycle e+%0d", j, setup - close),
                      data, status_word(j - 1));
        end

        // Every residue of the pass has landed from e+I+10
        read_from(close + cfg.interleaves + 10, ADDR_CAL_STATUS, data, setup);
        $display("cal settle: window %0d closed in cycle %0d, CAL_STATUS %h read in cycle e+%0d",
                 j, close, data, setup - close);
        expect_word($sformatf("window %0d: CAL_STATUS read in cycle e+%0d", j, setup - close), data,
                    status_word(j));
        check_interleave(j, MOVED);
        check_interleave(j, 0);
        check_interleave(j, cfg.interleaves - 1);
      end
      check_ports(WINDOWS);

      // Loop off: the settled bit clears and the codes hold for a full read
      write(ADDR_CAL_CTRL, CAL_CTRL_RESET);
      run_cycles(4);
      expect_read(ADDR_CAL_STATUS, 0, "CAL_STATUS with the loop off");
      for (int k = 0; k < cfg.interleaves; k++) check_interleave(WINDOWS, k);
      check_ports(WINDOWS);
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_cal_converge_test    converge;
    gbk_cal_long_run_test    long_run;
    gbk_cal_clip_test        clip;
    gbk_cal_reset_soft_test  reset_soft;
    gbk_cal_reset_hard_test  reset_hard;
    gbk_cal_ownership_test   ownership;
    gbk_cal_skew_dd_ppm_test skew_dd_ppm;
    gbk_cal_dd_residual_test dd_residual;
    gbk_cal_trim_hold_test   trim_hold;
    gbk_cal_lock_loss_test   lock_loss;
    gbk_cal_settled_edge_test settled_edge;
    gbk_cal_settle_test      settle;
    case (name)
      "cal_converge": begin
        converge = new(env);
        return converge;
      end
      "cal_long_run": begin
        long_run = new(env);
        return long_run;
      end
      "cal_clip": begin
        clip = new(env);
        return clip;
      end
      "cal_reset_soft": begin
        reset_soft = new(env);
        return reset_soft;
      end
      "cal_reset_hard": begin
        reset_hard = new(env);
        return reset_hard;
      end
      "cal_ownership": begin
        ownership = new(env);
        return ownership;
      end
      "cal_skew_dd_ppm": begin
        skew_dd_ppm = new(env);
        return skew_dd_ppm;
      end
      "cal_dd_residual": begin
        dd_residual = new(env);
        return dd_residual;
      end
      "cal_trim_hold": begin
        trim_hold = new(env);
        return trim_hold;
      end
      "cal_lock_loss": begin
        lock_loss = new(env);
        return lock_loss;
      end
      "cal_settled_edge": begin
        settled_edge = new(env);
        return settled_edge;
      end
      "cal_settle": begin
        settle = new(env);
        return settle;
      end
      default: return null;
    endcase
  endfunction

endpackage
