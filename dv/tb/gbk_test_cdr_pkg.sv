// =============================================================================
// gbk_test_cdr_pkg.sv : top-level tests of the clock recovery
// =============================================================================

package gbk_test_cdr_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  // Model CDR views
  import "DPI-C" function int unsigned gbk_cdr_read(input int unsigned addr);
  import "DPI-C" function void gbk_cdr_probe(
    output longint sum,
    output int     ambiguous,
    output int     used
  );

  // ---------------------------------------------------------------------------
  // Targets and test settings
  // ---------------------------------------------------------------------------
  localparam int LOCK_BUDGET = 4000;
  localparam int SETUP_BUDGET = 6000;
  localparam real RMS_LIMIT = 1.0 / 64.0;
  localparam int LATENCY_LIMIT = 10;
  localparam real UI_PS = 1e12 / 53.125e9;
  localparam int LEVEL_MIDPOINT[4] = '{-96, -32, 32, 96};
  localparam int THRESH_MIDPOINT[3] = '{-64, 0, 64};

  // An acquisition counts as locked from the first cycle of a run of
  // LOCK_HOLD cycles whose word-centre phase error stays within LOCK_WINDOW
  localparam real LOCK_WINDOW = 4.0 / 64.0;
  localparam int LOCK_HOLD = 256;
  localparam int SETTLE = 400;
  localparam int STATUS_POLL = 32;

  localparam int CODE_RING = 64;
  localparam int RESPONSE_SPAN = 16;
  localparam int CDR_CTRL_RESET = 32'h0000_A40E;
  localparam int CDR_LOCKED_BIT = 0;
  localparam int CDR_SETTLED_BIT = 2;
  localparam int CDR_SLIP_BIT = 9;
  localparam int CDR_SUM_SAT_BIT = 10;
  localparam int CDR_STEPS_SAT_BIT = 11;

  // The last point is drawn from the seed
  localparam int PPM_POINTS = 10;
  localparam int PHASE_POINTS = 8;
  localparam real PPM_LIST[PPM_POINTS-1] = '{
      0.0,
      75.0,
      -75.0,
      150.0,
      -150.0,
      210.0,
      -210.0,
      300.0,
      -300.0
  };
  localparam real PHASE_LIST[PHASE_POINTS] = '{
      0.5,
      -0.4921875,
      -0.375,
      0.375,
      -0.125,
      0.25,
      0.0,
      -0.25
  };

  // Shortest signed difference of two PI codes
  function automatic int code_step(int from, int to);
    return ((to - from + 64) & 127) - 64;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Phase folded into -0.5..0.5 UI
  function automatic real fold(real phase);
    return phase - $floor(phase + 0.5);
  endfunction

  // ===========================================================================
  // Base of the clock recovery tests
  // ===========================================================================
  class gbk_cdr_test extends gbk_test;
    // Channel case
    int     taps            [ FFE_TAPS];
    int     cursor;
    int     dfe_tap;
    int     case_pi;
    real    amplitude;
    real    noise;
    real    jitter;
    real    ppm;
    int     chan_seed;
    longint trace_from;
    longint trace_to;
    real    optimum;
    int     clamp;

    // Cycle tracker, one tick per sampled cycle
    longint tick;
    int     code_ring       [CODE_RING];
    int     code_last;
    bit     clamp_check;
    longint wraps;
    longint clamp_errors;

    // Sampling phase of the channel, unwrapped since the last restart
    bit     restart_pending;
    real    restart_ppm;
    longint chan_start;
    real    phase_raw;
    real    unwrapped;
    real    center_error;

    // Lock detection of the current acquisition
    bit     acquiring;
    longint enable_tick;
    longint inside_since;
    longint lock_tick;
    longint slot;
    bit     slot_valid;
    longint anchor;
    bit     anchor_valid;
    longint slips;

    // Phase error statistics
    bit     measuring;
    real    sum_error;
    real    sum_square;
    longint measured;
    real    worst;
    longint longest_lock;
    int     enable_delay;

    // Phase step of the channel
    bit     step_pending;
    real    step_size;
    real    skew;
    int     ramp_left;
    real    ramp_rate;
    longint step_tick;

    function new(gbk_env env);
      super.new(env);
      amplitude    = 20.0;
      noise        = 0.5;
      jitter       = 0.01;
      cursor       = -1;
      code_last    = -1;
      enable_delay = 3;
      clamp        = cfg.symbols / 16 > 1 ? cfg.symbols / 16 : 1;
      if (!$value$plusargs("CHAN_SEED=%d", chan_seed)) chan_seed = cfg.seed;
      if (!$value$plusargs("CDR_TRACE_FROM=%d", trace_from)) trace_from = -1;
      if (!$value$plusargs("CDR_TRACE_TO=%d", trace_to)) trace_to = -1;
    endfunction

    // -------------------------------------------------------------------------
    // Channel case and optimum phase
    // -------------------------------------------------------------------------
    function bit load_case(string path);
      gbk_channel_test reader = new(env);
      if (!reader.load_case(path)) return 0;
      foreach (taps[k]) taps[k] = reader.taps[k];
      cursor    = reader.cursor;
      dfe_tap   = reader.dfe_tap;
      case_pi   = reader.pi_code;
      amplitude = reader.amplitude;
      noise     = reader.noise;
      jitter    = reader.jitter;
      return 1;
    endfunction

    // Equalized response j symbols after the main cursor, in y units per unit
    // of (2d - 3), from the pulse file and the taps in floating point
    function real response(int j, real phase);
      real sum = 0.0;
      for (int k = 0; k < FFE_TAPS; k++)
      sum += real'(taps[k]) / 64.0 * gbk_chan_pulse(real'(j + cursor - k) + phase);
      return 4.0 * amplitude / 3.0 * sum;
    endfunction

    // Mean Mueller-Muller detector output per unit symbol power, with the
    // DFE tap taken off the first post-cursor
    function real balance(real phase);
      return response(1, phase) - real'(dfe_tap) - response(-1, phase);
    endfunction

    // Zero of the balance that falls with a later phase, nearest the peak
    function void find_optimum();
      real best = 2.0;
      real step = 1.0 / 512.0;
      for (int point = -256; point < 256; point++) begin
        real low = real'(point) * step;
        real high = low + step;
        if (balance(low) > 0.0 && balance(high) <= 0.0) begin
          repeat (40) begin
            real middle = (low + high) / 2.0;
            if (balance(middle) > 0.0) low = middle;
            else high = middle;
          end
          if (magnitude(low) < magnitude(best)) best = low;
        end
      end
      if (best > 1.0) begin
        env.log.error("no stable zero of the Mueller-Muller balance within half a UI");
        best = 0.0;
      end
      optimum = best;
      $display(
          "cdr: optimum sampling phase %.4f UI (%.2f PI codes), h(-1) %.2f, h(0) %.2f, h(1) %.2f",
          optimum, optimum * 128.0, response(-1, optimum), response(0, optimum), response(
          1, optimum));
      $display("cdr: phase of the case file's MMSE choice %.4f UI (PI code %0d)", fold(
               real'(case_pi) / 128.0), case_pi);
    endfunction

    // Case coefficients, level midpoints, no precoder. A scale below 1
    // matches a channel run below the case's amplitude.
    task program_case(real scale = 1.0);
      gbk_coef_set set = new();
      set.cursor = cursor;
      foreach (taps[k]) set.tap[k] = taps[k];
      set.dfe_tap = int'(scale * real'(dfe_tap));
      foreach (set.level[i]) set.level[i] = int'(scale * real'(LEVEL_MIDPOINT[i]));
      foreach (set.thresh[i]) set.thresh[i] = int'(scale * real'(THRESH_MIDPOINT[i]));
      set.alpha = 0;
      set.precode = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en = 1'b0;
      program_set(set, 5'h1F);
    endtask

    // -------------------------------------------------------------------------
    // Cycle tracker
    // -------------------------------------------------------------------------
    task track();
      forever begin
        @(env.lane.mon_cb);
        on_tick();
      end
    endtask

    function void on_tick();
      logic [PI_BITS-1:0] seen = env.lane.mon_cb.pi_code;
      int code = $isunknown(seen) ? -1 : int'(seen);
      tick++;
      code_ring[tick%CODE_RING] = code;

      // PI code steps and wraps
      if (code >= 0 && code_last >= 0) begin
        int delta = code_step(code_last, code);
        if (code_last + delta > 127 || code_last + delta < 0) wraps++;
        if (clamp_check) begin
          env.log.checks++;
          if (delta > clamp || delta < -clamp) begin
            clamp_errors++;
            env.log.error($sformatf(
                          "cdr tick %0d: o_pi_code moved %0d codes from %0d to %0d",
                          tick,
                          delta,
                          code_last,
                          code
                          ));
          end
        end
      end
      code_last = code;

      if (chan_start >= 0 && tick >= chan_start) track_phase();
      if (tick >= trace_from && tick <= trace_to)
        $display(
            "cdr trace %0d: code %0d phase %.4f unwrapped %.4f centre error %.4f",
            tick,
            code,
            phase_raw,
            unwrapped,
            center_error
        );

      // Requests take effect on the word offered in the next cycle
      if (restart_pending) begin
        restart_pending = 1'b0;
        ppm             = restart_ppm;
        gbk_chan_init(cfg.symbols, cfg.pulse_file, chan_seed);
        gbk_chan_config(amplitude, noise, jitter, ppm, 0, 0);
        chan_seed++;
        skew           = 0.0;
        env.adc.source = SRC_CHANNEL;
        chan_start     = tick + 1;
        slot_valid     = 1'b0;
      end
      if (step_pending) apply_step();
      if (ramp_left > 0) begin
        set_skew(skew + ramp_rate);
        ramp_left--;
      end
    endfunction

    // The channel phase of the word offered in the cycle just ended
    function void track_phase();
      real phase = gbk_chan_phase();
      real error;
      if (tick == chan_start) unwrapped = phase;
      else unwrapped += fold(phase - phase_raw);
      phase_raw    = phase;

      // Error of symbol 0 and of the word centre, against the optimum
      error        = unwrapped + skew - optimum;
      center_error = error + ppm * 1e-6 * real'(cfg.symbols - 1) / 2.0;

      // Until the acquisition ends, leaving the window takes back the lock
      if (acquiring) begin
        if (magnitude(fold(center_error)) > LOCK_WINDOW) begin
          inside_since = -1;
          lock_tick    = -1;
          slot_valid   = 1'b0;
        end else if (inside_since < 0) begin
          inside_since = tick;
        end
        if (lock_tick < 0 && inside_since >= 0 && tick - inside_since + 1 >= LOCK_HOLD) begin
          longint found = longint'($floor(center_error + 0.5));
          if (anchor_valid && found != anchor) begin
            slips++;
            env.log.error($sformatf("cdr tick %0d: relocked %0d symbols away", tick, found - anchor
                          ));
          end
          lock_tick  = inside_since;
          slot       = found;
          slot_valid = 1'b1;
        end
      end

      if (slot_valid) begin
        real locked_error = error - real'(slot);
        real ramp = ppm * 1e-6;
        int  last = cfg.symbols - 1;
        if (magnitude(center_error - real'(slot)) > 0.5) begin
          slips++;
          env.log.error($sformatf(
                        "cdr tick %0d: sampling phase %.3f UI from the locked symbol",
                        tick,
                        center_error - real'(slot)
                        ));
          slot = longint'($floor(center_error + 0.5));
        end
        if (measuring) begin
          // Mean square over the word's symbols, which drift by the ramp
          sum_square += locked_error * locked_error + locked_error * ramp * real'(last) +
              ramp * ramp * real'(last) * real'(2 * last + 1) / 6.0;
          sum_error += locked_error + ramp * real'(last) / 2.0;
          measured++;
          if (magnitude(center_error - real'(slot)) > worst)
            worst = magnitude(center_error - real'(slot));
        end
      end
    endfunction

    // A step of the channel phase, made by a common skew of every sub-ADC,
    // which the channel applies to the next word without latency
    function void apply_step();
      step_pending = 1'b0;
      set_skew(skew + step_size);
      step_tick = tick + 1;
    endfunction

    function void set_skew(real value);
      skew = value;
      for (int k = 0; k < cfg.interleaves; k++) gbk_chan_set_error(k, 0.0, 0.0, skew * UI_PS);
    endfunction

    // -------------------------------------------------------------------------
    // Actions
    // -------------------------------------------------------------------------
    task wait_ticks(int count);
      longint target = tick + count;
      while (tick < target) @(env.lane.mon_cb);
    endtask

    task set_enable(bit enable);
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET | 32'(enable), 4'hF, 0);
    endtask

    // Restart the channel in the next cycle, at the given frequency offset
    task restart_channel(real ppm_value);
      restart_ppm     = ppm_value;
      restart_pending = 1'b1;
      while (restart_pending || tick < chan_start) @(env.lane.mon_cb);
    endtask

    function void start_measure();
      measuring  = 1'b1;
      sum_error  = 0.0;
      sum_square = 0.0;
      measured   = 0;
      worst      = 0.0;
    endfunction

    function real stop_measure(string what, real limit);
      real rms;
      real mean;
      measuring = 1'b0;
      if (measured == 0) begin
        env.log.error($sformatf("%s: no locked cycle was measured", what));
        return 1.0;
      end
      rms  = $sqrt(sum_square / real'(measured));
      mean = sum_error / real'(measured);
      $display(
          "cdr: %s: rms phase error %.5f UI (1/%.1f UI), mean %.5f UI, worst word %.4f UI, %0d cycles",
          what, rms, 1.0 / rms, mean, worst, measured);
      if (limit > 0.0) begin
        env.log.checks++;
        if (rms >= limit)
          env.log.error($sformatf("%s: rms phase error %.5f UI, limit %.5f UI", what, rms, limit));
      end
      return rms;
    endfunction

    task setup_channel();
      if (!load_case(cfg.case_file)) return;
      env.adc.gap_pct    = 0;
      env.track_tx       = 1'b1;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      chan_start         = -1;
      tick               = -1;
      fork
        track();
      join_none
      restart_channel(0.0);
      find_optimum();
      program_case();
    endtask

    // PI code that puts the channel phase at the given offset from the
    // optimum after a number of cycles of drift
    function int start_code(real offset, real ppm_value, int drift_cycles);
      real phase = optimum + offset - ppm_value * 1e-6 * real'(cfg.symbols * drift_cycles);
      return int'($floor(phase * 128.0 + 0.5)) & 127;
    endfunction

    // One acquisition from a reset; returns 1 when locked
    // The acquisition tests hold each lock to the budget. The other tests
    // only need a locked loop, so they wait longer and leave the lock time
    // to the acquisition tests.
    task acquire(real ppm_value, real offset, bit hard, string what, output bit locked,
                 output real start_error, input int budget = LOCK_BUDGET, input bit quiet = 1'b0);
      longint design_lock = -1;
      longint deadline;
      int     code;
      locked             = 1'b0;
      clamp_check        = 1'b0;
      acquiring          = 1'b0;
      measuring          = 1'b0;
      slot_valid         = 1'b0;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.apb.wait_all();

      // Reset with the loop off
      set_enable(1'b0);
      if (hard) begin
        env.hard_reset(1 + $urandom_range(3));
        env.wait_reset_done();
        program_case();
      end else begin
        write(ADDR_CTRL, 32'h1);
        env.wait_cycles(cfg.latency + $urandom_range(8));
      end

      // Start code, then the channel, then the loop with a fixed number of
      // cycles between them
      code = start_code(offset, ppm_value, enable_delay);
      write(ADDR_PI_CODE, 32'(code));
      if (!hard) write(ADDR_CTRL, 32'h0);
      env.wait_cycles(2);
      restart_channel(ppm_value);
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      set_enable(1'b1);
      enable_tick  = tick;
      enable_delay = int'(enable_tick - chan_start);
      start_error  = fold(center_error);
      $display("cdr: %s: loop enabled at tick %0d", what, tick);
      inside_since = -1;
      lock_tick    = -1;
      acquiring    = 1'b1;
      clamp_check  = 1'b1;

      // Run until both the phase and the lock status say locked
      deadline     = enable_tick + budget + LOCK_HOLD;
      while (tick < deadline && (lock_tick < 0 || design_lock < 0)) begin
        bit [31:0] status;
        read(ADDR_CDR_STATUS, status);
        if (status[CDR_LOCKED_BIT] && design_lock < 0) design_lock = tick;
        wait_ticks(STATUS_POLL);
      end
      acquiring = 1'b0;

      env.log.checks++;
      if (lock_tick < 0) begin
        string text = $sformatf(
            "%s: no lock within %0d cycles (start %.3f UI, %.0f ppm, status after %0d)",
            what,
            budget,
            start_error,
            ppm_value,
            design_lock < 0 ? -1 : design_lock - enable_tick
        );
        if (quiet) $display("cdr: %s", text);
        else env.log.error(text);
        return;
      end
      $display(
          "cdr: %s: %.0f ppm, start %.3f UI (code %0d), locked after %0d cycles, status after %0d",
          what, ppm_value, start_error, code, lock_tick - enable_tick,
          design_lock < 0 ? -1 : design_lock - enable_tick);
      if (lock_tick - enable_tick > longest_lock) longest_lock = lock_tick - enable_tick;
      if (budget == LOCK_BUDGET && lock_tick - enable_tick > LOCK_BUDGET)
        env.log.error(
            $sformatf(
            "%s: lock took %0d cycles, budget %0d", what, lock_tick - enable_tick, LOCK_BUDGET));
      env.log.checks++;
      if (design_lock < 0)
        env.log.error(
            $sformatf(
            "%s: CDR_STATUS.LOCKED never read 1 within %0d cycles", what, budget + LOCK_HOLD));
      env.ser_skip_until = env.cycle + 4;
      locked = 1'b1;
    endtask

    // A locked loop for the tests that need one. Starts that fail are
    // reported and tried again from another phase, because lock from every
    // start is the acquisition tests' check.
    task lock_for_test(real ppm_value, bit hard, string what, output bit locked);
      real offsets[3] = '{0.25, 0.375, 0.125};
      real start_error;
      foreach (offsets[i]) begin
        acquire(ppm_value, offsets[i], hard, what, locked, start_error, SETUP_BUDGET, i < 2);
        if (locked) return;
      end
    endtask

    // Locked run with the error measured, no slip allowed
    task hold(int cycles, string what, real limit);
      longint slips_before = slips;
      start_measure();
      wait_ticks(cycles);
      void'(stop_measure(what, limit));
      env.log.checks++;
      if (slips != slips_before)
        env.log.error($sformatf("%s: %0d slips", what, slips - slips_before));
    endtask

    task report_symbols();
      $display("cdr: output against the channel's symbols: %0d errors in %0d symbols",
               env.ser_errors, env.ser_symbols);
      $display("cdr: %0d PI code wraps, %0d clamp violations, %0d slips", wraps, clamp_errors,
               slips);
    endtask
  endclass

  // ===========================================================================
  // Acquisition from eight phases at five frequency offsets
  // ===========================================================================
  class gbk_cdr_acquire_test extends gbk_cdr_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // POINT_MASK selects frequency points by bit, so that the acquisitions
    // can be split between runs with all eight phases at each point
    task body();
      int mask;
      int count;
      real worst_start;
      int only;
      real points[PPM_POINTS];
      if (!$value$plusargs("POINT_MASK=%h", mask)) mask = (1 << PPM_POINTS) - 1;
      if (!$value$plusargs("ONLY=%d", only)) only = -1;
      foreach (PPM_LIST[p]) points[p] = PPM_LIST[p];
      points[PPM_POINTS-1] = real'($urandom_range(600)) - 300.0;
      $display("cdr: offset drawn from the seed %.0f ppm", points[PPM_POINTS-1]);
      setup_channel();
      for (int p = 0; p < PPM_POINTS; p++) begin
        for (int q = 0; q < PHASE_POINTS; q++) begin
          int  index = p * PHASE_POINTS + q;
          bit  locked;
          real start_error;
          if (!mask[p]) continue;
          if (only >= 0 && index != only) continue;
          acquire(points[p], PHASE_LIST[q], index % 3 != 1, $sformatf("acquisition %0d", index),
                  locked, start_error);
          if (magnitude(start_error) > worst_start) worst_start = magnitude(start_error);
          if (locked) hold(SETTLE, $sformatf("acquisition %0d after lock", index), 0.0);
          count++;
        end
      end
      $display("cdr: %0d acquisitions, largest start error %.3f UI, longest lock %0d cycles",
               count, worst_start, longest_lock);
      env.log.checks++;
      if (only < 0 && worst_start < 0.45)
        env.log.error($sformatf(
                      "no acquisition started near half a UI off (largest %.3f UI)", worst_start));
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Locked runs with the phase error measured, and PI code wraps
  // ===========================================================================
  class gbk_cdr_track_test extends gbk_cdr_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      real points [3] = '{0.0, 300.0, -300.0};
      int  length;
      int  first;
      if (!$value$plusargs("HOLD=%d", length)) length = 20000;
      if (!$value$plusargs("FIRST_POINT=%d", first)) first = 0;
      setup_channel();
      foreach (points[i]) begin
        bit     locked;
        longint wraps_before;
        if (i < first) continue;
        lock_for_test(points[i], 1'b1, $sformatf("%.0f ppm", points[i]), locked);
        if (!locked) continue;
        wait_ticks(SETTLE);
        wraps_before = wraps;
        hold(length, $sformatf("locked at %.0f ppm", points[i]), RMS_LIMIT);
        $display("cdr: %.0f ppm: %0d PI code wraps in %0d cycles", points[i], wraps - wraps_before,
                 length);
        if (points[i] != 0.0) begin
          env.log.checks++;
          if (wraps - wraps_before < 10)
            env.log.error($sformatf(
                          "%.0f ppm: only %0d PI code wraps", points[i], wraps - wraps_before));
        end
      end
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Bubbles, soft reset and hard reset while locked
  // ===========================================================================
  class gbk_cdr_events_test extends gbk_cdr_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // 20 cycles without a valid word, no slip
    task bubbles(string what);
      longint slips_before = slips;
      start_measure();
      env.adc.force_valid = 0;
      wait_ticks(20);
      env.adc.force_valid = -1;
      wait_ticks(SETTLE);
      void'(stop_measure(what, 0.0));
      env.log.checks++;
      if (slips != slips_before) env.log.error($sformatf("%s: the loop slipped", what));
    endtask

    // Soft reset while locked: the PI code stays where it was
    task soft_reset(real ppm_value, string what);
      int            code_before;
      int            code_during;
      bit     [31:0] status;
      longint        release_tick;
      longint        design_lock;

      write(ADDR_CTRL, 32'h1);
      anchor       = slot;
      anchor_valid = ppm_value == 0.0 && slot_valid;
      slot_valid   = 1'b0;
      code_before  = code_ring[tick%CODE_RING];
      wait_ticks(cfg.latency + 4);
      code_during = code_ring[tick%CODE_RING];
      repeat (8 + $urandom_range(
          16
      )) begin
        wait_ticks(1);
        env.log.checks++;
        if (code_ring[tick%CODE_RING] != code_during)
          env.log.error($sformatf(
                        "%s: o_pi_code moved from %0d to %0d during soft reset",
                        what,
                        code_during,
                        code_ring[tick%CODE_RING]
                        ));
      end
      read(ADDR_CDR_FREQ, status);
      env.log.checks++;
      if (status != 0)
        env.log.error($sformatf("%s: CDR_FREQ %h during soft reset, datasheet 0", what, status));
      $display("cdr: %s: PI code %0d at the soft reset, %0d in it", what, code_before, code_during);
      env.log.checks++;
      if (code_step(
              code_before, code_during
          ) > cfg.latency * clamp || code_step(
              code_before, code_during
          ) < -cfg.latency * clamp)
        env.log.error($sformatf("%s: PI code jumped from %0d to %0d", what, code_before, code_during
                      ));

      // Release with an access in the first cycle after it, then relock
      void'(env.post_soft_release(ADDR_CDR_STATUS));
      env.apb.wait_all();
      release_tick = tick;
      inside_since = -1;
      lock_tick    = -1;
      enable_tick  = release_tick;
      acquiring    = 1'b1;
      design_lock  = -1;
      while ((lock_tick < 0 || design_lock < 0) && tick < release_tick + LOCK_BUDGET + LOCK_HOLD)
      begin
        read(ADDR_CDR_STATUS, status);
        if (status[CDR_LOCKED_BIT] && design_lock < 0) design_lock = tick;
        wait_ticks(STATUS_POLL);
      end
      acquiring    = 1'b0;
      anchor_valid = 1'b0;
      env.log.checks += 2;
      if (lock_tick < 0 || lock_tick - release_tick > LOCK_BUDGET)
        env.log.error($sformatf(
                      "%s: no relock within %0d cycles of the soft reset", what, LOCK_BUDGET));
      else if (design_lock < 0)
        env.log.error($sformatf("%s: CDR_STATUS.LOCKED never read 1 after the soft reset", what));
      else
        $display(
            "cdr: %s: relocked %0d cycles after the soft reset, status after %0d",
            what,
            lock_tick - release_tick,
            design_lock - release_tick
        );
    endtask

    // Hard reset while locked, with an APB access in the first cycle after it
    task hard_reset(string what);
      clamp_check = 1'b0;
      slot_valid = 1'b0;
      env.apb.hold_in_reset = 1'b1;
      env.reset_left = 1 + $urandom_range(4);
      @(posedge env.lane.clk);
      post_read(ADDR_CDR_CTRL, 0);
      env.apb.wait_all();
      env.apb.hold_in_reset = 1'b0;
      expect_read(ADDR_CDR_CTRL, CDR_CTRL_RESET, $sformatf("%s: CDR_CTRL", what));
      expect_read(ADDR_PI_CODE, 0, $sformatf("%s: PI_CODE", what));
      expect_read(ADDR_CDR_FREQ, 0, $sformatf("%s: CDR_FREQ", what));
      expect_read(ADDR_CDR_STATUS, 0, $sformatf("%s: CDR_STATUS", what));
      env.log.checks++;
      if (code_ring[tick%CODE_RING] != 0)
        env.log.error($sformatf(
                      "%s: o_pi_code %0d after hard reset", what, code_ring[tick%CODE_RING]));
    endtask

    task body();
      bit locked;
      setup_channel();

      // Bubbles at both ends of the frequency range
      lock_for_test(300.0, 1'b1, "+300 ppm", locked);
      if (locked) begin
        wait_ticks(SETTLE);
        repeat (3) bubbles("20 invalid words at +300 ppm");
      end
      lock_for_test(-300.0, 1'b0, "-300 ppm", locked);
      if (locked) begin
        wait_ticks(SETTLE);
        repeat (3) bubbles("20 invalid words at -300 ppm");
      end

      // Soft reset at a PI code far from 0
      lock_for_test(300.0, 1'b1, "+300 ppm, soft reset", locked);
      if (locked) begin
        while (code_ring[tick%CODE_RING] < 48 || code_ring[tick%CODE_RING] > 80) wait_ticks(1);
        soft_reset(300.0, "soft reset at +300 ppm");
      end
      lock_for_test(0.0, 1'b0, "0 ppm, soft reset", locked);
      if (locked) begin
        wait_ticks(SETTLE);
        soft_reset(0.0, "soft reset at 0 ppm");
        hold(SETTLE, "after the soft reset at 0 ppm", 0.0);
      end

      // Hard reset in mid-lock, then a fresh acquisition
      lock_for_test(-150.0, 1'b1, "-150 ppm, hard reset", locked);
      if (locked) begin
        wait_ticks(SETTLE);
        hard_reset("hard reset while locked");
        program_case();
        lock_for_test(-150.0, 1'b0, "-150 ppm, after the hard reset", locked);
        if (locked) begin
          hold(SETTLE, "after the hard reset", 0.0);
          soft_reset(-150.0, "soft reset at -150 ppm");
          hold(SETTLE, "after the soft reset at -150 ppm", 0.0);
        end
      end
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Sample-to-PI-code latency from phase steps of the channel
  // ===========================================================================
  class gbk_cdr_latency_test extends gbk_cdr_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      real response[RESPONSE_SPAN];
      real baseline[RESPONSE_SPAN];
      real noise_sum;
      real noise_square;
      real spread;
      real threshold;
      int steps;
      int latency = -1;
      bit locked;
      if (!$value$plusargs("STEPS=%d", steps)) steps = 64;
      setup_channel();
      lock_for_test(0.0, 1'b1, "0 ppm", locked);
      if (!locked) return;

      // The highest limits and no frequency search, so that a step neither
      // drops the lock nor reloads the frequency accumulator
      write(ADDR_CDR_LOCK, 32'hFFFF_0080);
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET & ~32'h2 | 32'h1);
      wait_ticks(SETTLE);

      // Steps of 3/16 UI later, each taken back by a slow ramp that the
      // loop follows. An early step of that size leaves the detector's
      // linear range. The code moves are signed so that a move against the
      // step counts as positive, and the moves before each step give the
      // spread of a locked loop.
      for (int s = 0; s < steps; s++) begin
        real sign = 1.0;
        step_size    = 0.1875 * sign;
        step_pending = 1'b1;
        wait_ticks(1);
        wait_ticks(RESPONSE_SPAN + 1);
        for (int d = 0; d < RESPONSE_SPAN; d++) begin
          longint at = step_tick + d;
          int move = code_step(code_ring[(at-1)%CODE_RING], code_ring[at%CODE_RING]);
          response[d] += -sign * real'(move);
        end
        for (int d = 1; d < RESPONSE_SPAN; d++) begin
          longint at = step_tick - 24 + d;
          int move = code_step(code_ring[(at-1)%CODE_RING], code_ring[at%CODE_RING]);
          baseline[d] += -sign * real'(move);
          noise_sum += real'(move);
          noise_square += real'(move) * real'(move);
        end
        wait_ticks(150);
        ramp_rate = -step_size / 512.0;
        ramp_left = 512;
        wait_ticks(512 + 150 + $urandom_range(50));
      end

      spread = $sqrt(noise_square / real'(steps * (RESPONSE_SPAN - 1)));
      threshold = 5.0 * spread / $sqrt(real'(steps));
      if (threshold < 0.25) threshold = 0.25;
      for (int d = 0; d < RESPONSE_SPAN; d++) begin
        response[d] /= real'(steps);
        $display("cdr: %0d cycles after the step word: mean corrective move %.3f codes", d,
                 response[d]);
        if (latency < 0 && response[d] > threshold) latency = d;
      end
      $display("cdr: locked move spread %.3f codes, detection threshold %.3f codes", spread,
               threshold);
      env.log.checks++;
      if (latency < 0)
        env.log.error(
            $sformatf(
            "no PI code response within %0d cycles of %0d phase steps", RESPONSE_SPAN, steps));
      else if (latency > LATENCY_LIMIT)
        env.log.error($sformatf(
                      "sample-to-PI-code latency %0d cycles, limit %0d", latency, LATENCY_LIMIT));
      else if (latency < STAGE_DFE)
        env.log.error(
            $sformatf(
            "PI code responded %0d cycles after the step word, before the FFE output", latency));
      else
        $display("cdr: sample-to-PI-code latency %0d cycles (limit %0d)", latency, LATENCY_LIMIT);
      for (int d = 1; d < RESPONSE_SPAN; d++) begin
        env.log.checks++;
        if (baseline[d] / real'(steps) > threshold)
          env.log.error($sformatf(
                        "locked loop moves correlate with the step sign (%.3f codes)",
                        baseline[d] / real'(steps)
                        ));
      end
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Lock held at +300 and -300 ppm, CDR_STATUS.LOCKED polled over APB
  // ===========================================================================
  class gbk_cdr_lock_hold_test extends gbk_cdr_test;
    localparam int LOCK_HOLD_CYCLES = 200000;
    localparam int LOCK_POLL = 256;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      real points      [$] = '{300.0, -300.0};
      real only;
      int  length;
      int  polls_total;
      int  clear_total;
      if (!$value$plusargs("HOLD=%d", length)) length = LOCK_HOLD_CYCLES;
      if ($value$plusargs("PPM=%f", only)) points = '{only};
      setup_channel();

      foreach (points[i]) begin
        bit     locked;
        int     polls;
        int     clear;
        longint first_clear = -1;
        longint start;
        longint slips_before;
        string  what = $sformatf("%.0f ppm", points[i]);

        lock_for_test(points[i], 1'b1, what, locked);
        if (!locked) continue;

        // From the lock on, with no settling time
        start        = tick;
        slips_before = slips;
        start_measure();
        while (tick < start + length) begin
          bit [31:0] status;
          read(ADDR_CDR_STATUS, status);
          polls++;
          if (!status[CDR_LOCKED_BIT]) begin
            clear++;
            if (first_clear < 0) first_clear = tick - start;
          end
          wait_ticks(LOCK_POLL);
        end
        void'(stop_measure($sformatf("lock held at %s", what), RMS_LIMIT));
        $display("cdr: %s: CDR_STATUS.LOCKED read 0 in %0d of %0d polls over %0d cycles%s", what,
                 clear, polls, tick - start, first_clear < 0 ? "" : $sformatf
                 (", first %0d cycles after lock", first_clear));

        env.log.checks += 3;
        if (clear != 0)
          env.log.error($sformatf(
                        "%s: CDR_STATUS.LOCKED read 0 in %0d of %0d polls, first %0d cycles after lock",
                        what,
                        clear,
                        polls,
                        first_clear
                        ));
        if (slips != slips_before)
          env.log.error($sformatf("%s: %0d slips", what, slips - slips_before));
        if (polls < length / (2 * LOCK_POLL))
          env.log.error($sformatf("%s: only %0d polls of CDR_STATUS", what, polls));
        polls_total += polls;
        clear_total += clear;
      end

      env.log.checks++;
      if (polls_total == 0) env.log.error("CDR_STATUS was never polled in a locked run");
      $display("cdr: %0d polls of CDR_STATUS, %0d with LOCKED clear", polls_total, clear_total);
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Long locked run with FFE and DFE adaptation
  // ===========================================================================
  class gbk_cdr_adapt_phase_test extends gbk_cdr_test;
    localparam int WINDOW = 20000;
    localparam int TAP_PERIOD = 1000;
    localparam int LONG_RUN = 200000;
    localparam bit [31:0] ADAPT_ON = 32'h0000_0641;
    localparam bit [31:0] ADAPT_OFF = 32'h0000_0640;
    localparam bit [31:0] ADAPT_STEP_SET = 32'h0000_2222;
    localparam bit [31:0] UPDATES_MASK = 32'h0000_FFFF;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // The optimum moves with the adapted taps, so it is found again from the
    // active set as read back over APB whenever a tap has changed
    task follow_taps();
      bit [31:0] data;
      bit        changed;
      for (int k = 0; k < FFE_TAPS; k++) begin
        read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
        if (taps[k] != int'($signed(data[7:0]))) changed = 1'b1;
        taps[k] = int'($signed(data[7:0]));
      end
      read(ADDR_ACT_DFE_TAP, data);
      if (dfe_tap != int'($signed(data[7:0]))) changed = 1'b1;
      dfe_tap = int'($signed(data[7:0]));
      if (changed) find_optimum();
    endtask

    task body();
      real    points  [3] = '{0.0, 300.0, -300.0};
      real    results [$];
      string  names   [$];
      int     windows;
      longint cycles;
      if (!$value$plusargs("WINDOWS=%d", windows)) windows = 4;
      setup_channel();

      foreach (points[i]) begin
        bit           locked;
        bit    [31:0] status;
        string        what = $sformatf("%.0f ppm", points[i]);

        // Case taps again for each acquisition
        if (!load_case(cfg.case_file)) return;
        find_optimum();
        lock_for_test(points[i], 1'b1, what, locked);
        if (!locked) continue;
        wait_ticks(SETTLE);

        // Adaptation on with the reset freeze bits
        write(ADDR_ADAPT_STEP, ADAPT_STEP_SET);
        write(ADDR_ADAPT_FLOOR, 32'((cfg.symbols - 1) / 2));
        write(ADDR_ADAPT_CTRL, ADAPT_ON);

        for (int w = 0; w < windows; w++) begin
          longint slips_before = slips;
          longint window_end = tick + WINDOW;
          string  name = $sformatf("window %0d at %s", w, what);
          start_measure();
          while (tick + TAP_PERIOD <= window_end) begin
            wait_ticks(TAP_PERIOD);
            follow_taps();
          end
          if (tick < window_end) wait_ticks(int'(window_end - tick));
          cycles += measured;
          results.push_back(stop_measure(name, RMS_LIMIT));
          names.push_back(name);
          env.log.checks++;
          if (slips != slips_before)
            env.log.error($sformatf("%s: %0d slips", name, slips - slips_before));
        end

        read(ADDR_ADAPT_STATUS, status);
        env.log.checks++;
        if ((status & UPDATES_MASK) == 0)
          env.log.error($sformatf("%s: ADAPT_STATUS.UPDATES reads 0 after the run", what));
        $display("cdr: %s: ADAPT_STATUS %h, taps %p, DFE tap %0d", what, status, taps, dfe_tap);
        write(ADDR_ADAPT_CTRL, ADAPT_OFF);
      end

      // Window summary
      foreach (results[i])
        $display(
            "cdr: %s: rms phase error %.5f UI (1/%.1f UI)", names[i], results[i], 1.0 / results[i]
        );
      $display("cdr: %0d locked cycles measured with adaptation on", cycles);
      env.log.checks++;
      if (cycles < LONG_RUN)
        env.log.error($sformatf(
                      "only %0d locked cycles with adaptation on, %0d required", cycles, LONG_RUN));
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Lock detector limits written within a window
  // ===========================================================================
  class gbk_cdr_limit_write_test extends gbk_cdr_test;
    localparam int DWELL = 16;
    localparam int TRIALS = 32;
    localparam bit [31:0] LOCK_OPEN = 32'hFFFF_0000 | 32'(DWELL);
    localparam bit [31:0] SETTLE_HELD = 32'h00FF_0000;
    localparam bit [31:0] SETTLE_OPEN = 32'h00FF_FFFF;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Loop restarted from its own code, locked again with SETTLED held clear
    task relock();
      set_enable(1'b0);
      set_enable(1'b1);
      wait_ticks(4 * DWELL);
      post_read(ADDR_CDR_STATUS, 0);
    endtask

    task body();
      bit        locked;
      bit [31:0] status;
      int        settled_seen = 0;
      int        slews = 0;
      setup_channel();
      lock_for_test(0.0, 1'b1, "0 ppm", locked);
      if (!locked) return;

      // Short windows, every word passing, settle test closed
      write(ADDR_CDR_LOCK, LOCK_OPEN);
      write(ADDR_CDR_SETTLE, SETTLE_HELD);

      // MEAN_LIMIT opened for a stretch shorter than a window, at every
      // offset from the window end
      for (int trial = 0; trial < TRIALS; trial++) begin
        relock();
        env.wait_cycles(trial % DWELL);
        post_write(ADDR_CDR_SETTLE, SETTLE_OPEN, 4'hF, 0);
        post_write(ADDR_CDR_SETTLE, SETTLE_HELD, 4'hF, trial / DWELL);
        env.apb.wait_all();
        for (int poll = 0; poll < 2 * DWELL; poll += 4) post_read(ADDR_CDR_STATUS, 2);
        env.apb.wait_all();
        read(ADDR_CDR_STATUS, status);
        if (status[CDR_SETTLED_BIT]) settled_seen++;
      end

      // LIMIT opened for a short stretch while the detector is armed and
      // every other word fails, so only the false-lock test can move the phase.
      // Each false-lock slew moves the phase by half a UI on purpose, and the
      // loop can then settle on the next symbol, so the slip check of the
      // phase tracker stops here. The model comparison checks every slew.
      slot_valid = 1'b0;
      for (int trial = 0; trial < TRIALS; trial++) begin
        write(ADDR_CDR_LOCK, 32'(DWELL));
        relock();
        env.wait_cycles(trial % DWELL);
        post_write(ADDR_CDR_LOCK, 32'h00FF_0000 | 32'(DWELL), 4'hF, 0);
        post_write(ADDR_CDR_LOCK, 32'(DWELL), 4'hF, trial / DWELL);
        env.apb.wait_all();
        for (int poll = 0; poll < 2 * DWELL; poll += 4) post_read(ADDR_CDR_PHASE, 2);
        env.apb.wait_all();
      end
      write(ADDR_CDR_LOCK, LOCK_OPEN);

      // The stimulus must have reached the settle test at least once
      $display("cdr: SETTLED read set after %0d of %0d settle trials", settled_seen, TRIALS);
      env.log.checks++;
      if (settled_seen == 0)
        env.log.error("SETTLED never read set, so no settle trial reached a window end");
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // PI_CODE write in the cycle before the sequencer sets CDR_CTRL.EN
  // ===========================================================================
  class gbk_cdr_pi_enable_test extends gbk_cdr_test;
    localparam int TRIALS = 8;
    localparam int CDR_TIMEOUT = 40;
    localparam int ENABLE_DELAY = 4;
    localparam bit [31:0] SEQ_CDR_ONLY = 32'h0000_7700;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      gbk_apb_item start;
      gbk_apb_item codes    [3];
      int          hits = 0;
      setup_channel();
      write(ADDR_SEQ_TIMEOUT + 16'(4 * 3), CDR_TIMEOUT);

      // Phases 0 to 2 skipped, so the sequencer drives EN from the fifth
      // cycle after START and the write that completes just before is taken
      for (int trial = 0; trial < TRIALS; trial++) begin
        set_enable(1'b0);
        env.wait_cycles(4);
        start = env.apb.post(1'b1, ADDR_SEQ_CTRL, SEQ_CDR_ONLY | 32'h1, 4'hF, 0);
        foreach (codes[i])
        codes[i] = env.apb.post(1'b1, ADDR_PI_CODE, 32'($urandom_range(127)), 4'hF,
                                i == 0 ? trial % 3 : 0);
        env.apb.wait_all();
        $display(
            "cdr: trial %0d: START done in cycle %0d, PI_CODE %0d, %0d, %0d done in %0d, %0d, %0d",
            trial, start.done_cycle, codes[0].wdata, codes[1].wdata, codes[2].wdata,
            codes[0].done_cycle, codes[1].done_cycle, codes[2].done_cycle);
        foreach (codes[i]) if (codes[i].done_cycle == start.done_cycle + ENABLE_DELAY) hits++;
        post_read(ADDR_PI_CODE, 0);
        post_read(ADDR_CDR_PHASE, 0);
        wait_ticks(CDR_TIMEOUT + 32);
        post_read(ADDR_SEQ_STATUS);
        env.apb.wait_all();
      end

      $display("cdr: %0d of %0d trials wrote PI_CODE in the last cycle before the enable", hits,
               TRIALS);
      env.log.checks++;
      if (hits == 0) env.log.error("no PI_CODE write completed in the cycle before the enable");
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Lock detector window sums driven to saturation
  // ===========================================================================
  class gbk_cdr_sum_saturate_test extends gbk_cdr_test;
    localparam int POLL = 16;
    localparam int SETTLE_WORDS = 64;
    localparam int SLIP_DWELL = 18432;
    localparam int TAIL = 256;
    localparam int BAND = 4;
    localparam bit [31:0] LOCK_WIDEST = 32'hFFFF_FFFF;
    localparam bit [31:0] SETTLE_WIDEST = 32'h00FF_FFFF;
    localparam bit [31:0] STICKY = 32'h0000_0F00;
    localparam int LIMIT = 255;
    localparam longint SUM_HIGH = 64'sd2147483647;
    localparam longint SUM_LOW = -64'sd2147483648;

    // ADC codes of the held period
    typedef int codes_t[4];

    // Expected CDR_STATUS bit from cycle at on. Every change is given as a
    // sticky event of cycle at would be, which reads done from at + 3 show.
    typedef struct {
      longint at;
      bit     value;
    } change_t;

    change_t changes[16][$];
    longint confirmed[16];
    longint first_set[16];
    longint probes;
    longint expected_d;
    longint enable_cycle;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // -------------------------------------------------------------------------
    // Expected sums
    // -------------------------------------------------------------------------
    function int word_scale();
      int scale = 0;
      while (cfg.symbols << (scale + 1) <= MAX_SYMBOLS) scale++;
      return scale;
    endfunction

    static function int slice(int value, int middle[3], int shift);
      return int'(value >= middle[0] + shift) + int'(value >= middle[1] + shift) +
          int'(value >= middle[2] + shift);
    endfunction

    // Word sum E, unit FFE, outputs carried from the same word
    function longint word_sum(codes_t codes, int middle[3], int dfe_tap);
      int     count = cfg.symbols + 3;
      int     value                   [MAX_SYMBOLS+3];
      int     plain                   [MAX_SYMBOLS+3];
      int     amp                     [MAX_SYMBOLS+3];
      longint u                       [MAX_SYMBOLS+3];
      longint total = 0;
      for (int k = 0; k < count; k++) begin
        value[k] = 4 * codes[(k+cfg.symbols-3)%4] - 126;
        plain[k] = slice(value[k], middle, 0);
      end
      for (int k = 1; k < count; k++)
      amp[k] = 2 * slice(value[k], middle, dfe_tap * (2 * plain[k-1] - 3)) - 3;
      for (int k = 2; k < count; k++) u[k] = longint'(value[k]) - longint'(dfe_tap * amp[k-1]);
      for (int k = 3; k < count; k++) total += u[k] * amp[k-1] - u[k-1] * amp[k];
      return total;
    endfunction

    // Clamped proportional term, unlocked
    function longint clamped_step(longint d, int kp_shift);
      longint limit = longint'(clamp) << 17;
      longint p = (d * 256) >>> (kp_shift > 0 ? kp_shift - 1 : 0);
      return p > limit ? limit : p < -limit ? -limit : p;
    endfunction

    // Adds until a 32-bit sum leaves its range
    static function longint adds_to_leave(longint step);
      return step > 0 ? SUM_HIGH / step + 1 : SUM_LOW / step + 1;
    endfunction

    // -------------------------------------------------------------------------
    // Expected status
    // -------------------------------------------------------------------------
    function void expect_bit(int index, longint at, bit value);
      change_t change;
      change.at = at;
      change.value = value;
      changes[index].push_back(change);
    endfunction

    function void forget_bit(int index);
      changes[index].delete();
      confirmed[index] = 0;
      first_set[index] = -1;
    endfunction

    function void forget();
      foreach (changes[i]) forget_bit(i);
    endfunction

    // Reads done within BAND cycles of a change are not judged
    function void check_status(string what, bit [31:0] status, longint done);
      foreach (changes[i]) begin
        int known = -1;
        for (int c = 0; c < changes[i].size(); c++) begin
          longint at = changes[i][c].at;
          if (done > at + 3 + BAND) known = changes[i][c].value;
          else if (done >= at + 3 - BAND) known = -2;
        end
        if (status[i] && first_set[i] < 0) first_set[i] = done;
        if (known < 0) continue;
        env.log.checks++;
        if (status[i] !== known[0])
          env.log.error($sformatf(
                        "%s: cycle %0d: CDR_STATUS bit %0d reads %0d, datasheet %0d",
                        what,
                        done,
                        i,
                        status[i],
                        known
                        ));
        else if (known == 1) confirmed[i]++;
      end
    endfunction

    // Status polls and model detector sums
    task poll_until(string what, longint last);
      while (env.cycle < last) begin
        gbk_apb_item item = env.apb.post(1'b0, ADDR_CDR_STATUS);
        longint      sum;
        int          ambiguous;
        int          used;
        env.apb.wait_done(item);
        check_status(what, item.rdata, item.done_cycle);
        gbk_cdr_probe(sum, ambiguous, used);
        if (used != 0 && env.cycle > enable_cycle + SETTLE_WORDS) begin
          probes++;
          env.log.checks++;
          if (sum != expected_d)
            env.log.error($sformatf(
                          "%s: cycle %0d: model detector sum %0d, datasheet %0d",
                          what,
                          env.cycle,
                          sum,
                          expected_d
                          ));
        end
        env.wait_cycles(POLL);
      end
    endtask

    // Saturation seen in reads and model
    function void require_set(string what, int index, string name, longint event_cycle);
      bit [31:0] model = gbk_cdr_read(32'(ADDR_CDR_STATUS));
      env.log.checks += 2;
      if (confirmed[index] == 0)
        env.log.error($sformatf("%s: no read showed %s set after it was due", what, name));
      if (!model[index])
        env.log.error($sformatf("%s: the model's CDR_STATUS has %s clear", what, name));
      $display("cdr: %s: %s due in cycle %0d, first read set in cycle %0d, %0d reads set", what,
               name, event_cycle, first_set[index], confirmed[index]);
    endfunction

    // -------------------------------------------------------------------------
    // Phases
    // -------------------------------------------------------------------------
    task hold_word(codes_t codes);
      bit [MAX_SYMBOLS*ADC_BITS-1:0] word = '0;
      for (int n = 0; n < cfg.symbols; n++)
        word[6*field_of(n, cfg.interleaves)+:6] = 6'(codes[n%4]);
      env.adc.hold_data = word;
      env.adc.hold      = 1'b1;
    endtask

    // New set, word and limits, loop restarted
    task start_phase(string what, int dfe_tap, bit thresh_prog, codes_t codes, int kp_shift,
                     int dwell);
      gbk_coef_set set = new();
      gbk_apb_item enable;
      int          middle      [3];
      set_enable(1'b0);
      set.make_unit(2);
      set.dfe_tap     = dfe_tap;
      set.level       = '{-96, -32, 32, 96};
      set.thresh      = '{-64, 0, 0};
      set.alpha       = 0;
      set.precode     = 1'b0;
      set.thresh_prog = thresh_prog;
      set.mlse_en     = 1'b0;
      program_set(set, 5'h1F);
      write(ADDR_CDR_LOCK, LOCK_WIDEST & 32'hFFFF_0000 | 32'(dwell));
      write(ADDR_CDR_SETTLE, SETTLE_WIDEST);
      hold_word(codes);
      env.wait_cycles(SETTLE_WORDS);

      for (int i = 0; i < 3; i++)
        middle[i] = thresh_prog ? set.thresh[i] : (set.level[i] + set.level[i+1]) >>> 1;
      expected_d = word_sum(codes, middle, dfe_tap) << word_scale();
      $display("cdr: %s: held word of codes %p, DFE tap %0d, detector sum D %0d per word", what,
               codes, dfe_tap, expected_d);

      write(ADDR_CDR_STATUS, STICKY);
      enable_cycle = env.cycle;
      forget();
      expect_bit(CDR_SLIP_BIT, env.cycle, 1'b0);
      expect_bit(CDR_SUM_SAT_BIT, env.cycle, 1'b0);
      expect_bit(CDR_STEPS_SAT_BIT, env.cycle, 1'b0);
      expect_bit(CDR_LOCKED_BIT, env.cycle, 1'b0);
      expect_bit(CDR_SETTLED_BIT, env.cycle, 1'b0);
      poll_until(what, env.cycle + 2 * POLL);

      enable = env.apb.post(1'b1, ADDR_CDR_CTRL,
                            CDR_CTRL_RESET & ~32'h0F00 | 32'(kp_shift) << 8 | 32'h1);
      env.apb.wait_done(enable);
      enable_cycle = enable.done_cycle;
    endtask

    // Every judged word is bad, so the detector stays armed and the window
    // fails. Its false-lock test must then see |SUM| at the limit, far above
    // the limit sum.
    task sum_phase(string what, int dfe_tap, codes_t codes);
      int     window = 65535;
      longint step;
      longint steps_event;
      longint sum_event;
      start_phase(what, dfe_tap, 1'b1, codes, 4, window);
      step = clamped_step(expected_d, 4);
      env.log.checks++;
      if (expected_d < 8 * LIMIT && expected_d > -8 * LIMIT)
        env.log.error($sformatf("%s: detector sum %0d would pass the LIMIT test", what, expected_d
                      ));

      // The first update takes the zero terms of the cycle before the enable
      steps_event = enable_cycle + 1 + adds_to_leave(step);
      sum_event   = enable_cycle + 1 + (window >> 1) + adds_to_leave(expected_d) - 1;
      env.log.checks++;
      if (sum_event >= enable_cycle + window)
        env.log.error($sformatf("%s: SUM cannot leave its range within one window", what));
      expect_bit(CDR_STEPS_SAT_BIT, steps_event, 1'b1);
      expect_bit(CDR_SUM_SAT_BIT, sum_event, 1'b1);
      poll_until(what, enable_cycle + window + TAIL);
      require_set(what, CDR_STEPS_SAT_BIT, "STEPS saturation", steps_event);
      require_set(what, CDR_SUM_SAT_BIT, "SUM saturation", sum_event);
    endtask

    // Every word is good, so the first window locks and the second is judged
    // whole. KP_SHIFT 1 clamps every step of the small sums, so STEPS reaches
    // its limit in the locked window and that window must end in a slip.
    task slip_phase(string what, codes_t codes);
      longint step;
      longint lock_cycle;
      longint slip_cycle;
      longint steps_event;
      gbk_apb_item clear;
      start_phase(what, 0, 1'b0, codes, 1, SLIP_DWELL);
      step = clamped_step(expected_d, 1);
      env.log.checks++;
      if (expected_d >= 8 * LIMIT || expected_d <= -8 * LIMIT || adds_to_leave(step) >= SLIP_DWELL)
        env.log.error($sformatf(
                      "%s: detector sum %0d would not lock and saturate STEPS", what, expected_d));

      lock_cycle = enable_cycle + SLIP_DWELL;
      slip_cycle = enable_cycle + 2 * SLIP_DWELL;
      expect_bit(CDR_STEPS_SAT_BIT, enable_cycle + 1 + adds_to_leave(step), 1'b1);
      expect_bit(CDR_LOCKED_BIT, lock_cycle - 1, 1'b1);
      poll_until(what, lock_cycle + 4 * POLL);

      // Clear STEPS early in the locked window, so that only this window's
      // saturation can set it again.
      clear = env.apb.post(1'b1, ADDR_CDR_STATUS, 32'(1 << CDR_STEPS_SAT_BIT));
      env.apb.wait_done(clear);
      forget_bit(CDR_STEPS_SAT_BIT);
      expect_bit(CDR_STEPS_SAT_BIT, clear.done_cycle - 1, 1'b0);
      steps_event = lock_cycle + adds_to_leave(step);
      expect_bit(CDR_STEPS_SAT_BIT, steps_event, 1'b1);
      expect_bit(CDR_SLIP_BIT, slip_cycle, 1'b1);
      expect_bit(CDR_LOCKED_BIT, slip_cycle - 1, 1'b0);
      poll_until(what, slip_cycle + TAIL);
      require_set(what, CDR_STEPS_SAT_BIT, "STEPS saturation while locked", steps_event);
      require_set(what, CDR_SLIP_BIT, "the slip", slip_cycle);
      env.log.checks++;
      if (confirmed[CDR_LOCKED_BIT] == 0)
        env.log.error($sformatf("%s: LOCKED never read set in the locked window", what));
    endtask

    task body();
      codes_t peak = '{31, 31, 32, 32};
      codes_t small_rising = '{1, 1, 20, 24};
      codes_t small_falling = '{1, 1, 3, 36};
      chan_start      = -1;
      tick            = -1;
      clamp_check     = 1'b1;
      env.adc.gap_pct = 0;
      fork
        track();
      join_none

      sum_phase("positive sums", -128, peak);
      sum_phase("negative sums", 127, peak);
      slip_phase("slip at positive STEPS", small_rising);
      slip_phase("slip at negative STEPS", small_falling);

      set_enable(1'b0);
      env.adc.hold = 1'b0;
      $display("cdr: %0d model detector sums checked, %0d PI code wraps, %0d clamp violations",
               probes, wraps, clamp_errors);
      env.log.checks++;
      if (probes == 0) env.log.error("no detector sum of the model was checked");
    endtask
  endclass

  // ===========================================================================
  // Window step sum held at its limit beyond the loop's reach
  // ===========================================================================
  class gbk_cdr_steps_saturate_test extends gbk_cdr_test;
    localparam real PPM_BEYOND = 600.0;
    localparam int DWELL = 65535;
    localparam int REREADS = 16;
    localparam bit [31:0] LOCK_LONG = 32'h02FF_0000 | 32'(DWELL);
    localparam bit [31:0] CTRL_PROPORTIONAL = 32'h0000_A009;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      bit     [31:0] status;
      int            held = 0;
      longint        deadline;
      setup_channel();

      // Loop off, long window, channel past the slew limit
      set_enable(1'b0);
      write(ADDR_CDR_LOCK, LOCK_LONG);
      restart_channel(PPM_BEYOND);

      // With the frequency detector and the gear off and kp at zero, the
      // proportional term is at the step clamp in most cycles. The phase
      // slips, and it lingers where that term has the drift's sign, so the
      // step sum reaches its limit well inside one window.
      write(ADDR_CDR_CTRL, CTRL_PROPORTIONAL);
      clamp_check = 1'b1;

      // First saturation of STEPS
      deadline = tick + 2 * DWELL;
      status = '0;
      while (tick < deadline && !status[CDR_STEPS_SAT_BIT]) begin
        read(ADDR_CDR_STATUS, status);
        wait_ticks(STATUS_POLL);
      end
      env.log.checks++;
      if (!status[CDR_STEPS_SAT_BIT]) begin
        env.log.error($sformatf(
                      "CDR_STATUS.%0d never read set within %0d cycles at %.0f ppm",
                      CDR_STEPS_SAT_BIT,
                      2 * DWELL,
                      PPM_BEYOND
                      ));
        return;
      end
      $display("cdr: window step sum saturated by tick %0d", tick);

      // Cleared, then read while the sum stays at its limit
      write(ADDR_CDR_STATUS, 32'(1) << CDR_STEPS_SAT_BIT);
      repeat (REREADS) begin
        wait_ticks(STATUS_POLL);
        read(ADDR_CDR_STATUS, status);
        if (status[CDR_STEPS_SAT_BIT]) held++;
      end
      $display("cdr: CDR_STATUS.%0d set again in %0d of %0d reads after the clear",
               CDR_STEPS_SAT_BIT, held, REREADS);
      env.log.checks++;
      if (held == 0)
        env.log.error("the step sum never saturated again after the clear, so no read saw it held");
      set_enable(1'b0);
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_cdr_acquire_test acquire;
    gbk_cdr_track_test track;
    gbk_cdr_events_test events;
    gbk_cdr_latency_test latency;
    gbk_cdr_adapt_phase_test adapt_phase;
    gbk_cdr_lock_hold_test lock_hold;
    gbk_cdr_limit_write_test limit_write;
    gbk_cdr_pi_enable_test pi_enable;
    gbk_cdr_sum_saturate_test sum_saturate;
    gbk_cdr_steps_saturate_test steps_saturate;
    case (name)
      "cdr_acquire": begin
        acquire = new(env);
        return acquire;
      end
      "cdr_track": begin
        track = new(env);
        return track;
      end
      "cdr_events": begin
        events = new(env);
        return events;
      end
      "cdr_latency": begin
        latency = new(env);
        return latency;
      end
      "cdr_lock_hold": begin
        lock_hold = new(env);
        return lock_hold;
      end
      "cdr_limit_write": begin
        limit_write = new(env);
        return limit_write;
      end
      "cdr_pi_enable": begin
        pi_enable = new(env);
        return pi_enable;
      end
      "cdr_adapt_phase": begin
        adapt_phase = new(env);
        return adapt_phase;
      end
      "cdr_sum_saturate": begin
        sum_saturate = new(env);
        return sum_saturate;
      end
      "cdr_steps_saturate": begin
        steps_saturate = new(env);
        return steps_saturate;
      end
      default: return null;
    endcase
  endfunction

endpackage
