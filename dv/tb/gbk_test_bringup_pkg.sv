// =============================================================================
// gbk_test_bringup_pkg.sv : link bring-up from reset by the sequencer
// =============================================================================

package gbk_test_bringup_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;
  import gbk_test_cal_pkg::*;
  import gbk_test_mon_pkg::*;

  typedef gbk_test_cdr_pkg::gbk_cdr_adapt_phase_test phase_meter_t;

  import "DPI-C" function int unsigned gbk_ref_reg_value(input int unsigned addr);

  // ---------------------------------------------------------------------------
  // Settings and limits
  // ---------------------------------------------------------------------------
  localparam int LOCK_BUDGET = 4000;
  localparam int STATUS_POLL = 6;
  localparam int SYNC_READS = 200;
  localparam int CAL_TARGET_CYCLES = 65536;
  localparam real UI_PS = 1e12 / 53.125e9;

  // Phase error windows from the testbench's own lock detection to the end
  // of the run, with the optimum found again from the taps in force
  localparam int PHASE_WINDOW = 20000;
  localparam int TAP_PERIOD = 250;
  localparam int TB_LOCK_LIMIT = 20000;

  // A CLEAR write completing in cycle t keeps the checked words of cycles t-2
  // on, and a SNAPSHOT write completing in cycle t holds those up to t-3
  localparam int CLEAR_LAG = 2;
  localparam int SNAPSHOT_LAG = 3;

  // START completing in cycle t begins phase 0 at the end of t, its enable is
  // driven in t+1 and stored at the end of that cycle
  localparam int OFFSET_ENABLE_LAG = 2;

  // The common sampling phase stays inside +-0.35 UI, so that the CDR's
  // optimum near -0.1 UI is reached without the testbench's symbol alignment
  // moving by one
  localparam real PHASE_SPAN_UI = 0.35;

  localparam int SEQ_SKEW = 2;
  localparam int SEQ_CDR = 3;
  localparam int SEQ_MLSE = 6;
  localparam int MODE_MLSE_BIT = 1;
  localparam bit [31:0] ADAPT_FREEZES = 32'h0000_3900;
  localparam int SEQ_TIMEOUT_RESET[SEQ_PHASES] = '{
      32'h1E00,
      32'h2200,
      32'hC000,
      32'h1100,
      32'h10000,
      32'h10000,
      32'h10000
  };
  localparam int SEQ_BUSY_BIT = 3;
  localparam int SEQ_DONE_BIT = 4;
  localparam int STATUS_SOFT_BIT = 0;
  localparam int STATUS_BUSY_BIT = 1;
  localparam int STATUS_DONE_BIT = 2;
  localparam int STATUS_LOCKED_BIT = 3;
  localparam int CAL_OFS_SAT_BIT = 8;
  localparam bit [31:0] SEQ_START = 32'h1;

  localparam string PHASE_NAMES[SEQ_PHASES] = '{
      "offset  ",
      "gain    ",
      "skew    ",
      "CDR lock",
      "FFE     ",
      "DFE     ",
      "MLSE    "
  };

  // ===========================================================================
  // Bring-up: the block from reset, with only START written
  // ===========================================================================
  // The testbench sets up the channel: the 20 dB pulse, PRBS31Q, the
  // frequency offset, the sub-ADC errors and a common sampling phase. Every
  // register keeps its reset value, software writes SEQ_CTRL.START and from
  // then on only reads until the sequence ends.
  class gbk_bringup_test extends gbk_mon_base;
    real                 ppm;
    real                 phase_ui;
    int                  count_words;
    gbk_cal_test         errors;

    // Sequence as seen by the status polls
    longint              start_cycle;
    longint              end_cycle;
    longint              first_seen      [SEQ_PHASES];
    longint              last_before     [SEQ_PHASES];
    bit           [31:0] final_status;
    longint              lock_cycle;
    int                  phase_seen;

    // Cycles whose word was a bubble
    bit                  bubble[longint];

    // Phase error against the optimum of the taps in force
    phase_meter_t        meter;
    bit                  meter_stop;
    bit                  meter_done;
    int                  phase_windows;
    real                 phase_worst;

    function new(gbk_env env);
      super.new(env);
      errors = new(env);
    endfunction

    // At the falling edge the clocking block holds the inputs of the cycle
    // before env.cycle, and neither changes until the next rising edge
    task watch_bubbles();
      forever begin
        @(negedge env.lane.clk);
        if (env.lane.mon_cb.rst_n === 1'b1 && env.lane.mon_cb.adc_valid !== 1'b1)
          bubble[env.cycle-1] = 1'b1;
      end
    endtask

    function bit next_to_bubble(longint source);
      return bubble.exists(source - 1) || bubble.exists(source + 1);
    endfunction

    virtual function void configure();
      string pattern;
      if (!$value$plusargs("PPM=%f", ppm)) ppm = 0.0;
      if (!$value$plusargs("COUNT_WORDS=%d", count_words)) count_words = 2000;
      if (!$value$plusargs("GAP_PCT=%d", env.adc.gap_pct)) env.adc.gap_pct = 2;
      if (!$value$plusargs("PATTERN=%s", pattern)) pattern = "random";
      env.adc.gap_max = 3;
      errors.pattern  = pattern;
      lock_cycle      = -1;
      phase_seen      = -1;
      foreach (first_seen[p]) first_seen[p] = -1;
      foreach (last_before[p]) last_before[p] = -1;
    endfunction

    // -------------------------------------------------------------------------
    // Channel with sub-ADC errors, a frequency offset and a random phase
    // -------------------------------------------------------------------------
    // The phase between the far end and the sampling clock is given to every
    // sub-ADC as a common delay. The residuals take skew against interleave
    // 0, so the common part drops out of them.
    task start_link();
      if (!load_case(cfg.case_file)) return;
      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, jitter, ppm, CHAN_PRBS31Q, 0);
      errors.draw_errors();
      phase_ui = gbk_cal_test::uniform(PHASE_SPAN_UI);
      apply_errors();
      env.adc.source     = SRC_CHANNEL;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;
      counting           = 1'b1;
      fork
        count_loop();
        watch_bubbles();
      join_none
      $display("bringup: channel at %.0f ppm, common sampling phase %.3f UI", ppm, phase_ui);
    endtask

    function void apply_errors();
      for (int k = 0; k < cfg.interleaves; k++)
      gbk_chan_set_error(k, errors.offset_lsb[k], errors.gain_frac[k],
                         errors.skew_ps[k] + phase_ui * UI_PS);
    endfunction

    // -------------------------------------------------------------------------
    // Sequence
    // -------------------------------------------------------------------------
    // Read with no idle cycles; returns the cycle of its access phase
    task poll(bit [15:0] addr, output bit [31:0] data, output longint cycle);
      gbk_apb_item item = env.apb.post(1'b0, addr, 0, 4'h0, 0);
      env.apb.wait_done(item);
      data  = item.rdata;
      cycle = item.done_cycle;
    endtask

    function longint sequence_limit();
      longint total = 1000;
      foreach (SEQ_TIMEOUT_RESET[p]) total += SEQ_TIMEOUT_RESET[p];
      return total;
    endfunction

    task write_start();
      gbk_apb_item item = env.apb.post(1'b1, ADDR_SEQ_CTRL, SEQ_START, 4'hF, 0);
      env.apb.wait_done(item);
      start_cycle = item.done_cycle;
      $display("bringup: START at cycle %0d, channel phase %.3f UI", start_cycle, gbk_chan_phase());
    endtask

    // One read of SEQ_STATUS, and of STATUS from the skew phase on, which
    // enables the CDR; returns
    // the status and whether the sequencer is still busy
    // Phases and last status as a SEQ_STATUS read of cycle shows them
    function void note_sequence(bit [31:0] status, longint cycle);
      for (int p = phase_seen + 1; p <= int'(status[2:0]); p++) first_seen[p] = cycle;
      for (int p = int'(status[2:0]) + 1; p < SEQ_PHASES; p++) last_before[p] = cycle;
      if (int'(status[2:0]) > phase_seen) phase_seen = int'(status[2:0]);
      end_cycle    = cycle;
      final_status = status;
    endfunction

    task poll_sequence(output bit [31:0] status, output bit busy);
      longint cycle;
      poll(ADDR_SEQ_STATUS, status, cycle);
      note_sequence(status, cycle);
      if (phase_seen >= SEQ_SKEW && lock_cycle < 0) begin
        bit [31:0] top_status;
        longint    top_cycle;
        poll(ADDR_STATUS, top_status, top_cycle);
        if (top_status[STATUS_LOCKED_BIT]) lock_cycle = top_cycle;
      end
      busy = status[SEQ_BUSY_BIT];
    endtask

    task run_sequence();
      bit [31:0] status;
      bit        busy;
      write_start();
      forever begin
        poll_sequence(status, busy);
        if (!busy) break;
        if (end_cycle - start_cycle > sequence_limit()) begin
          env.log.error($sformatf(
                        "sequencer busy %0d cycles after START, in phase %0d",
                        end_cycle - start_cycle,
                        status[2:0]
                        ));
          break;
        end
        env.wait_cycles(STATUS_POLL);
      end
    endtask

    // Each phase from the first read that showed it to the first read of the
    // next, so every figure is within one poll period and a read
    function void report_phases();
      for (int p = 0; p < SEQ_PHASES; p++) begin
        longint from = p == 0 ? start_cycle : first_seen[p];
        longint to = p == SEQ_PHASES - 1 ? end_cycle : first_seen[p+1];
        string  result;
        if (from < 0 || to < 0) begin
          $display("bringup: phase %0d %s never seen in force", p, PHASE_NAMES[p]);
          continue;
        end
        result = final_status[8+p] ? "completed" : final_status[16+p] ? "timed out" : "no status";
        $display("bringup: phase %0d %s %6d cycles, %s", p, PHASE_NAMES[p], to - from, result);
      end
      if (lock_cycle >= 0)
        $display(
            "bringup: STATUS.3 (CDR locked) first read 1 at most %0d cycles after the CDR enable",
            lock_wait()
        );
      else $display("bringup: STATUS.3 (CDR locked) never read 1 during the sequence");
      $display("bringup: START to DONE %0d cycles, phases to within %0d cycles",
               end_cycle - start_cycle, STATUS_POLL + 6);
    endfunction

    // From the last read before the skew phase, so the figure is an upper
    // bound on the cycles from the CDR's enable to its lock
    function longint lock_wait();
      longint from = last_before[SEQ_SKEW] >= 0 ? last_before[SEQ_SKEW] : start_cycle;
      return lock_cycle - from;
    endfunction

    // Datasheet values at the end of a completed sequence
    task check_sequence();
      bit [ 6:0] expected = cfg.has_mlse ? 7'h7F : 7'h3F;
      bit [31:0] value;

      env.log.checks += 4;
      if (final_status[SEQ_BUSY_BIT] || !final_status[SEQ_DONE_BIT])
        env.log.error($sformatf("SEQ_STATUS %h: sequence not done", final_status));
      if (final_status[2:0] != 3'(SEQ_MLSE))
        env.log.error($sformatf("SEQ_STATUS %h: last phase is not the MLSE phase", final_status));
      if (final_status[14:8] != expected)
        env.log.error($sformatf(
                      "SEQ_STATUS %h: phases completed %b, expected %b",
                      final_status,
                      final_status[14:8],
                      expected
                      ));

      env.log.checks++;
      if (lock_cycle < 0 || lock_wait() > LOCK_BUDGET)
        env.log.error($sformatf(
                      "CDR not locked within %0d cycles of its enable (%0d)",
                      LOCK_BUDGET,
                      lock_cycle < 0 ? -1 : lock_wait()
                      ));

      read(ADDR_STATUS, value);
      env.log.checks++;
      if (value[STATUS_BUSY_BIT] || !value[STATUS_DONE_BIT] || !value[STATUS_LOCKED_BIT])
        env.log.error($sformatf("STATUS %h: not done and locked", value));
      read(ADDR_CAL_CTRL, value);
      env.log.checks++;
      if (value[2:0] != 3'b111) env.log.error($sformatf("CAL_CTRL %h: loops not left on", value));
      read(ADDR_CDR_CTRL, value);
      env.log.checks++;
      if (!value[0]) env.log.error($sformatf("CDR_CTRL %h: loop not left on", value));
      read(ADDR_ADAPT_CTRL, value);
      env.log.checks++;
      if (!value[0] || (value & ADAPT_FREEZES) != (cfg.has_mlse ? 0 : 32'h1000))
        env.log.error($sformatf("ADAPT_CTRL %h: adaptation not left on and unfrozen", value));
      read(ADDR_ACT_MODE, value);
      env.log.checks++;
      if (value[MODE_MLSE_BIT] != cfg.has_mlse)
        env.log.error($sformatf("ACT_MODE %h: MLSE_EN not switched on by the sequence", value));
      check_irq_bit(IRQ_SEQ_DONE, final_status[SEQ_DONE_BIT], "SEQ_DONE");
      check_no_timeout("end of the sequence");
    endtask

    // A phase that ended on its timeout fails the run, as SEQ_STATUS and
    // IRQ_STATUS read now show it
    task check_no_timeout(string where);
      bit [31:0] status;
      bit [31:0] irq;
      read(ADDR_SEQ_STATUS, status);
      read(ADDR_IRQ_STATUS, irq);
      env.log.checks += 2;
      if (status[22:16] != 0)
        env.log.error($sformatf(
                      "%s: SEQ_STATUS %h, phases timed out %b", where, status, status[22:16]));
      if (irq[IRQ_SEQ_TIMEOUT])
        env.log.error($sformatf("%s: IRQ_STATUS %h, SEQ_TIMEOUT set", where, irq));
    endtask

    // -------------------------------------------------------------------------
    // Traffic after the sequence
    // -------------------------------------------------------------------------
    // The PRBS checker against the testbench's own count, or the testbench's
    // count alone in a build without the monitor
    task check_traffic();
      longint        from;
      longint        to;
      longint        bits;
      longint        berr;
      longint        serr;
      longint        exp_bits;
      longint        exp_berr;
      longint        exp_serr;
      longint        clear_symbols;
      longint        clear_errors;
      bit     [31:0] status;

      if (cfg.has_monitor) begin
        ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2), from);
        wait_sync(SYNC_READS);
        ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, from, 0);
        run_words(count_words);
        ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT, to, 0);
        read_snapshot(bits, berr, serr);
      end else begin
        from = env.cycle;
        run_words(count_words);
        to = env.cycle;
      end
      sum_range(from - CLEAR_LAG, to - SNAPSHOT_LAG, exp_bits, exp_berr, exp_serr);
      clear_range(from - CLEAR_LAG, to - SNAPSHOT_LAG, clear_symbols, clear_errors);
      $display("bringup: counted from cycle %0d to cycle %0d", from, to);
      if (cfg.has_monitor)
        $display(
            "bringup: PRBS checker %0d bits, %0d bit errors, %0d symbol errors", bits, berr, serr
        );
      $display("bringup: testbench count %0d bits, %0d bit errors, %0d symbol errors", exp_bits,
               exp_berr, exp_serr);
      $display("bringup: words clear of bubbles %0d symbol errors in %0d symbols", clear_errors,
               clear_symbols);

      env.log.checks += 2;
      if (exp_bits < longint'(count_words) * cfg.symbols)
        env.log.error($sformatf("only %0d bits counted over %0d words", exp_bits, count_words));
      if (clear_errors != 0)
        env.log.error($sformatf(
                      "%0d symbol errors in %0d symbols of words clear of bubbles",
                      clear_errors,
                      clear_symbols
                      ));
      report_error_words(from - CLEAR_LAG, to - SNAPSHOT_LAG);
      if (!cfg.has_monitor) return;

      env.log.checks++;
      if (bits != exp_bits || berr != exp_berr || serr != exp_serr)
        env.log.error($sformatf(
                      "MON_BITS %0d, MON_BERR %0d, MON_SERR %0d against the testbench's %0d %0d %0d",
                      bits,
                      berr,
                      serr,
                      exp_bits,
                      exp_berr,
                      exp_serr
                      ));
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[0]) env.log.error("PRBS checker lost synchronization");
      if (berr > 0) check_irq_bit(IRQ_PRBS_ERR, 1'b1, "PRBS_ERR");
    endtask

    // A word next to a bubble is equalized with zeros in place of its
    // neighbour, so its edge symbols can fail on a clean channel. The error
    // count of the link is taken over the other words.
    function void clear_range(longint first, longint last, output longint symbols,
                              output longint symbol_errors);
      symbols       = 0;
      symbol_errors = 0;
      for (longint c = first; c <= last; c++)
      if (scored_bits.exists(c) && !next_to_bubble(c - cfg.latency)) begin
        symbols += cfg.symbols;
        symbol_errors += scored_symbol_errors[c];
      end
    endfunction

    // Output cycles of the first words with symbol errors
    function void report_error_words(longint first, longint last);
      int shown;
      for (longint c = first; c <= last && shown < 10; c++)
      if (scored_symbol_errors.exists(c) && scored_symbol_errors[c] > 0) begin
        $display("bringup: %0d symbol errors in the output word of cycle %0d%s",
                 scored_symbol_errors[c], c, next_to_bubble(c - cfg.latency
                 ) ? ", next to a bubble" : "");
        shown++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Phase error windows
    // -------------------------------------------------------------------------
    // The phase common to every sub-ADC: the channel's common phase and the
    // mean of the sub-ADC delays with their delay codes applied
    function real common_phase_ui();
      real sum;
      for (int k = 0; k < cfg.interleaves; k++)
      sum += errors.skew_ps[k] + DELAY_STEP_PS * errors.port_trim(2, k);
      return phase_ui + sum / real'(cfg.interleaves) / UI_PS;
    endfunction

    task follow_link();
      meter.follow_taps();
      meter.skew = common_phase_ui();
    endtask

    function string phase_span(int from, int to, bit done);
      if (done) return "after the sequence";
      if (from == to) return $sformatf("phase %0d", from);
      return $sformatf("phases %0d to %0d", from, to);
    endfunction

    // Starts with the skew phase, which enables the CDR. Every window runs
    // its full length, so the end of the run waits for the last one.
    task measure_phase();
      bit [31:0] cursor;
      longint    enable_tick;

      meter            = new(env);
      meter.chan_start = -1;
      meter.ppm        = ppm;
      if (!meter.load_case(cfg.case_file)) begin
        meter_done = 1'b1;
        return;
      end
      fork
        meter.track();
      join_none
      meter.chan_start = meter.tick + 1;

      while (phase_seen < SEQ_SKEW && !meter_stop) @(posedge env.lane.clk);
      if (meter_stop) begin
        env.log.error("phase error: the skew phase, which enables the CDR, was never seen");
        meter_done = 1'b1;
        return;
      end
      read(ADDR_ACT_FFE_CURSOR, cursor);
      meter.cursor = int'(cursor[3:0]);
      follow_link();
      meter.find_optimum();
      meter.inside_since = -1;
      meter.lock_tick    = -1;
      meter.acquiring    = 1'b1;
      enable_tick        = meter.tick;
      while (meter.lock_tick < 0 && meter.tick - enable_tick < TB_LOCK_LIMIT && !meter_stop) begin
        meter.wait_ticks(TAP_PERIOD);
        follow_link();
      end
      meter.acquiring = 1'b0;
      env.log.checks++;
      if (meter.lock_tick < 0) begin
        env.log.error($sformatf(
                      "phase error: the sampling phase never held within %.4f UI of the optimum for %0d cycles",
                      gbk_test_cdr_pkg::LOCK_WINDOW,
                      gbk_test_cdr_pkg::LOCK_HOLD
                      ));
        meter_done = 1'b1;
        return;
      end
      $display("bringup: sampling phase locked %0d cycles after the skew phase was seen",
               meter.lock_tick - enable_tick);

      while (!meter_stop) begin
        longint window_end = meter.tick + PHASE_WINDOW;
        longint slips_before = meter.slips;
        int     first_phase = phase_seen;
        bit     done_before = !final_status[SEQ_BUSY_BIT] && final_status[SEQ_DONE_BIT];
        string  name;
        real    rms;
        meter.start_measure();
        while (meter.tick + TAP_PERIOD <= window_end) begin
          meter.wait_ticks(TAP_PERIOD);
          follow_link();
        end
        if (meter.tick < window_end) meter.wait_ticks(int'(window_end - meter.tick));
        name = $sformatf("phase window %0d (%s)", phase_windows,
                         phase_span(first_phase, phase_seen, done_before));
        rms = meter.stop_measure(name, gbk_test_cdr_pkg::RMS_LIMIT);
        if (rms > phase_worst) phase_worst = rms;
        phase_windows++;
        env.log.checks++;
        if (meter.slips != slips_before)
          env.log.error($sformatf("%s: %0d slips", name, meter.slips - slips_before));
      end
      meter_done = 1'b1;
    endtask

    task finish_phase();
      meter_stop = 1'b1;
      while (!meter_done) @(posedge env.lane.clk);
      $display("bringup: %0d phase windows of %0d cycles, worst %.5f UI rms (1/%.1f UI)",
               phase_windows, PHASE_WINDOW, phase_worst,
               phase_worst > 0.0 ? 1.0 / phase_worst : 0.0);
      env.log.checks++;
      if (phase_windows == 0) env.log.error("phase error: no window was measured");
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task begin_run();
      start_link();
      run_words(64);
      errors.take_snapshot("start");
      errors.start_residual = errors.residual();
      errors.report("at START", errors.start_residual);
    endtask

    task body();
      residual_t final_residual;

      begin_run();
      fork
        measure_phase();
      join_none
      run_sequence();
      report_phases();
      check_sequence();

      errors.take_snapshot("end");
      final_residual = errors.residual();
      errors.report("after bring-up", final_residual);

      check_traffic();
      finish_phase();
      $display("bringup: scoreboard %0d symbol mismatches against the model over %0d words",
               env.sb.symbol_errors, env.sb.words_compared);
    endtask
  endclass

  // ===========================================================================
  // Calibration residuals counted from the offset loop's enable
  // ===========================================================================
  // Bring-up from reset as above. The residuals are taken 65,536 cycles
  // after the first cycle in which CAL_CTRL.OFS_EN is set, whatever phase the
  // sequencer is in by then, and checked against the calibration targets.
  // With +SPANS=n they are taken at the end of each of n spans of CAL_CYCLES,
  // and every span must meet the targets. A timed-out phase, read at the end
  // of the sequence or at a residual point, fails the run.
  // +CORNER=long_run holds the ADC at one level for RUN_CYCLES from the
  // first read of STATUS that shows the CDR locked in the skew phase, so
  // that every window in the run is discarded. +CORNER=late_lock moves the
  // far end to LATE_PPM, beyond the CDR's slew limit, for RUN_CYCLES from
  // the first read that shows the skew phase, so that the CDR cannot lock
  // before the end of the run. Either way the skew phase may end only after
  // two windows of at least 2^8 words have closed after the run and after
  // the lock, and no delay code may move within one window of the lock.
  class gbk_cal_reset_residual_test extends gbk_bringup_test;
    localparam int PROGRESS_CYCLES = 8192;
    localparam int POLL_CYCLES = 64;
    localparam int MIN_WINDOW = 256;
    localparam int LOCK_READ_LAG = POLL_CYCLES + 32;
    localparam real LATE_PPM = 1500.0;

    longint cal_cycles;
    int     spans;
    string  corner;
    int     run_cycles;
    longint run_start;
    longint run_end;
    longint skew_start;
    longint first_delay_move;
    int     delay_codes      [MAX_INTERLEAVES];

    function new(gbk_env env);
      super.new(env);
      run_start        = -1;
      run_end          = -1;
      skew_start       = -1;
      first_delay_move = -1;
    endfunction

    virtual function void configure();
      super.configure();
      if (!$value$plusargs("CAL_CYCLES=%d", cal_cycles)) cal_cycles = CAL_TARGET_CYCLES;
      if (!$value$plusargs("SPANS=%d", spans)) spans = 1;
      if (!$value$plusargs("CORNER=%s", corner)) corner = "none";
      if (!$value$plusargs("RUN_CYCLES=%d", run_cycles)) run_cycles = 3000;
    endfunction

    // First cycle in which a delay code on the port differs from the cycle
    // before
    task watch_delay_codes();
      for (int k = 0; k < cfg.interleaves; k++) delay_codes[k] = errors.port_trim(2, k);
      forever begin
        @(posedge env.lane.clk);
        #1;
        for (int k = 0; k < cfg.interleaves; k++) begin
          if (errors.port_trim(2, k) != delay_codes[k] && first_delay_move < 0)
            first_delay_move = env.last.cycle;
          delay_codes[k] = errors.port_trim(2, k);
        end
      end
    endtask

    task drive_corner();
      case (corner)
        "long_run": begin
          while (lock_cycle < 0) @(posedge env.lane.clk);
          run_start         = env.cycle;
          env.adc.hold_data = level_word($urandom_range(1));
          env.adc.hold      = 1'b1;
          $display("cal: long_run: one level from cycle %0d for %0d cycles", run_start, run_cycles);
          env.wait_cycles(run_cycles);
          env.adc.hold = 1'b0;
          run_end      = env.cycle;
        end
        "late_lock": begin
          while (phase_seen < SEQ_SKEW) @(posedge env.lane.clk);
          run_start = env.cycle;
          gbk_chan_config(amplitude, noise, jitter, ppm < 0.0 ? -LATE_PPM : LATE_PPM, CHAN_PRBS31Q,
                          0);
          $display("cal: late_lock: far end at %.0f ppm from cycle %0d for %0d cycles",
                   ppm < 0.0 ? -LATE_PPM : LATE_PPM, run_start, run_cycles);
          env.wait_cycles(run_cycles);
          gbk_chan_config(amplitude, noise, jitter, ppm, CHAN_PRBS31Q, 0);
          run_end = env.cycle;
        end
        default: ;
      endcase
    endtask

    task check_corner();
      longint skew_end = first_seen[SEQ_CDR];
      longint lock_earliest = lock_cycle - LOCK_READ_LAG;
      longint after = run_end > lock_earliest ? run_end : lock_earliest;
      $display(
          "cal: %s: skew phase from cycle %0d to %0d, lock read at %0d, run %0d to %0d, first delay code move %0d",
          corner, first_seen[SEQ_SKEW], skew_end, lock_cycle, run_start, run_end, first_delay_move);
      env.log.checks += 3;
      if (run_start < 0 || run_end < 0 || lock_cycle < 0) begin
        env.log.error($sformatf("%s: the run or the lock was not seen before the snapshot", corner
                      ));
        return;
      end
      if (corner == "late_lock" && lock_cycle < run_end)
        env.log.error($sformatf(
                      "late_lock: CDR lock read at cycle %0d, inside the run that ends at %0d",
                      lock_cycle,
                      run_end
                      ));
      if (skew_end >= 0 && skew_end < after + 2 * MIN_WINDOW)
        env.log.error($sformatf(
                      "%s: skew phase ended at cycle %0d, under two windows after cycle %0d",
                      corner,
                      skew_end,
                      after
                      ));
      if (first_delay_move >= 0 && first_delay_move < lock_earliest + MIN_WINDOW)
        env.log.error($sformatf(
                      "%s: a delay code moved at cycle %0d, under one window after the lock",
                      corner,
                      first_delay_move
                      ));
    endtask

    // Skew against interleave 0 from the delay codes on the trim port, ps rms
    function real port_skew();
      real sum;
      for (int k = 0; k < cfg.interleaves; k++) begin
        real error = errors.skew_ps[k] + DELAY_STEP_PS * errors.port_trim(
            2, k
        ) - errors.skew_ps[0] - DELAY_STEP_PS * errors.port_trim(
            2, 0
        );
        sum += error * error;
      end
      return $sqrt(sum / cfg.interleaves);
    endfunction

    task body();
      bit     [31:0] status;
      bit     [31:0] value;
      bit            busy;
      bit            ended;
      longint        enable_cycle;
      longint        next_progress;

      begin_run();
      fork
        watch_delay_codes();
        drive_corner();
      join_none
      write_start();
      enable_cycle  = start_cycle + OFFSET_ENABLE_LAG;
      next_progress = enable_cycle + PROGRESS_CYCLES;
      $display("cal: offset loop enabled from cycle %0d, residuals every %0d cycles to cycle %0d",
               enable_cycle, cal_cycles, enable_cycle + spans * cal_cycles);

      // The enable must read set from the datasheet's cycle on
      read(ADDR_CAL_CTRL, value);
      env.log.checks++;
      if (!value[0]) env.log.error($sformatf("CAL_CTRL %h after START: OFS_EN clear", value));

      for (int span = 1; span <= spans; span++) begin
        longint    measure_cycle = enable_cycle + span * cal_cycles;
        string     when = $sformatf("after %0d cycles from the offset enable", span * cal_cycles);
        residual_t r;

        while (env.cycle < measure_cycle - POLL_CYCLES) begin
          poll_sequence(status, busy);
          if (!busy && !ended) begin
            ended = 1'b1;
            $display("cal: sequence ended at cycle %0d, SEQ_STATUS %h", end_cycle, status);
            check_no_timeout("end of the sequence");
          end
          if (env.cycle >= next_progress) begin
            $display("cal: %6d cycles from the enable, phase %0d%s, skew %.4f ps rms on the port",
                     env.cycle - enable_cycle, status[2:0], busy ? "" : " (sequence ended)",
                     port_skew());
            next_progress += PROGRESS_CYCLES;
          end
          env.wait_cycles(POLL_CYCLES);
        end
        while (env.cycle < measure_cycle) @(posedge env.lane.clk);

        errors.take_snapshot($sformatf("span %0d", span));
        r = errors.residual();
        $display("cal: snapshot from cycle %0d to %0d", measure_cycle, env.cycle);
        errors.report($sformatf("%s at %.0f ppm", when, ppm), r);
        poll_sequence(status, busy);
        $display("cal: SEQ_STATUS %h at the snapshot (phase %0d, completed %b, timed out %b)",
                 status, status[2:0], status[14:8], status[22:16]);
        read(ADDR_CAL_CTRL, value);
        $display("cal: CAL_CTRL %h, CAL_GAIN read next", value);
        post_read(ADDR_CAL_GAIN);
        post_read(ADDR_CAL_STATUS);
        env.apb.wait_all();
        check_no_timeout($sformatf("residuals %s", when));

        if (span == 1 && corner != "none") check_corner();
        errors.check_below($sformatf("offset residual %s, LSB rms", when), r.offset_lsb,
                           TARGET_OFFSET_LSB);
        errors.check_below($sformatf("gain residual %s, %% rms", when), r.gain_pct,
                           TARGET_GAIN_PCT);
        errors.check_below($sformatf("skew residual %s, ps rms", when), r.skew_ps, TARGET_SKEW_PS);
      end
    endtask
  endclass

  // ===========================================================================
  // Corner cases with the settings the sequencer leaves
  // ===========================================================================
  // +CORNER=long_run: after the sequence, runs of one level that start at
  // several points of a window leave every trim, delay code and residue
  // where it was. +CORNER=soft_reset: a soft reset during an adaptation
  // phase keeps the trims, and a new START from them locks again.
  // +CORNER=clip: one interleave held at full scale from the start keeps its
  // offset and gain trims, and the others still meet their targets. The
  // skew and CDR lock phases then end on their timeouts, which the
  // SEQ_STATUS and IRQ_STATUS reads must place where the sequencer's timing
  // rules put them.
  class gbk_seq_corner_test extends gbk_bringup_test;
    localparam int FRACTIONS = 5;
    localparam int KEEP_WINDOWS = 3;
    localparam int SETTLE_POLL = 64;
    localparam int CAL_SKEW_SETTLED_BIT = 2;

    // Phases that end on their timeouts with one interleave clipped, at 16
    // and at 128 symbols, and the short timeouts of the adaptation phases,
    // which end the sequence before the residuals are taken
    localparam bit [6:0] CLIP_TIMED_OUT_S16 = 7'b0001100;
    localparam bit [6:0] CLIP_TIMED_OUT_S128 = 7'b0000100;
    localparam int CLIP_ADAPT_TIMEOUT = 1500;
    localparam bit [31:0] SEQ_IRQS = 32'h30;
    localparam int CDR_LOCKED_BIT = 0;
    localparam int CDR_SETTLED_BIT = 2;
    localparam int LOOP_FFE = 0;
    localparam int LOOP_LEVELS = 3;

    typedef struct {
      longint    cycle;
      bit [31:0] value;
      bit [31:0] mask;
      string     what;
    } due_t;

    int                 settle_checks;

    string              corner;
    int                 clipped;

    // Sequencer as the cycle rule places it, and checks of later cycles
    longint             phase_end      [SEQ_PHASES];
    bit          [ 6:0] rule_completed;
    bit          [ 6:0] rule_timed_out;
    int                 placed_ends;
    int                 unlocked_reads [         2];
    due_t               prdata_due     [         $];
    due_t               irq_due        [         $];
    gbk_apb_item        end_read;
    bit          [31:0] end_word;
    int                 raised_pending;
    string              end_what;

    function new(gbk_env env);
      super.new(env);
    endfunction

    virtual function void configure();
      super.configure();
      if (!$value$plusargs("CORNER=%s", corner)) corner = "long_run";
    endfunction

    function void hold_ports(ref int held[3][MAX_INTERLEAVES]);
      for (int k = 0; k < cfg.interleaves; k++)
      for (int kind = 0; kind < 3; kind++) held[kind][k] = errors.port_trim(kind, k);
    endfunction

    // Trim ports against the held codes; reports each move once
    function void compare_ports(string what, ref int held[3][MAX_INTERLEAVES], input int kinds,
                                input int only = -1);
      env.log.checks++;
      for (int k = 0; k < cfg.interleaves; k++) begin
        if (only >= 0 && k != only) continue;
        for (int kind = 0; kind < kinds; kind++)
        if (errors.port_trim(kind, k) != held[kind][k]) begin
          env.log.error($sformatf(
                        "%s: trim %0d of interleave %0d moved from %0d to %0d",
                        what,
                        kind,
                        k,
                        held[kind][k],
                        errors.port_trim(
                            kind, k
                        )
                        ));
          held[kind][k] = errors.port_trim(kind, k);
        end
      end
    endfunction

    function void compare_residues(string what, int kept_res[2][MAX_INTERLEAVES]);
      for (int k = 0; k < cfg.interleaves; k++)
      for (int kind = 0; kind < 2; kind++) begin
        env.log.checks++;
        if (errors.res[kind][k] != kept_res[kind][k])
          env.log.error($sformatf(
                        "%s: residue %0d of interleave %0d moved from %0d to %0d",
                        what,
                        kind,
                        k,
                        kept_res[kind][k],
                        errors.res[kind][k]
                        ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Runs of one level after the sequence
    // -------------------------------------------------------------------------
    // A discarded window keeps SKEW_SETTLED and restarts the block of four
    // updates, so the bit must read set from the end of the run until three
    // windows later
    task settle_after_run(int run, int window);
      bit     [31:0] status;
      bit            held = 1'b1;
      int            reads;
      longint        start = env.cycle;
      while (env.cycle - start < KEEP_WINDOWS * window) begin
        read(ADDR_CAL_STATUS, status);
        reads++;
        if (!status[CAL_SKEW_SETTLED_BIT]) held = 1'b0;
        env.wait_cycles(SETTLE_POLL);
      end
      $display("bringup: run %0d: SKEW_SETTLED %s in %0d reads over %0d cycles after the run", run,
               held ? "held" : "read clear", reads, env.cycle - start);
      settle_checks++;
      env.log.checks++;
      if (!held)
        env.log.error(
            $sformatf(
            "run %0d: SKEW_SETTLED read clear within %0d windows after the run", run, KEEP_WINDOWS
            ));
    endtask

    task long_runs();
      int        fractions[FRACTIONS] = '{70, 15, 45, 85, 95};
      bit [31:0] value;
      int        runs;

      read(ADDR_CAL_CTRL, value);
      $display("bringup: CAL_CTRL %h during the runs", value);
      run_words(2000);
      foreach (fractions[i]) begin
        int age, left, length, sub_length;
        int held[3][MAX_INTERLEAVES];
        int res_before[2][MAX_INTERLEAVES];
        bit settled_before;

        errors.wait_window_fraction(fractions[i]);
        age = gbk_ref_cal_window_age();
        left = gbk_ref_cal_window_left();
        sub_length = 256;
        length = 3 * sub_length + errors.guard() + $urandom_range(2 * (age + left));
        $display("bringup: run %0d of one level, %0d cycles from %0d %% of a window of %0d", i,
                 length, fractions[i], age + left);

        read(ADDR_CAL_STATUS, value);
        settled_before    = value[CAL_SKEW_SETTLED_BIT];
        env.adc.hold_data = level_word($urandom_range(1));
        env.adc.hold      = 1'b1;
        env.wait_cycles(errors.guard() + sub_length);
        hold_ports(held);
        errors.take_snapshot("run start");
        res_before = errors.res;
        for (int c = errors.guard() + sub_length; c < length; c++) begin
          @(posedge env.lane.clk);
          #1;
          compare_ports($sformatf("run %0d", i), held, 3);
        end
        errors.take_snapshot("run end");
        env.adc.hold = 1'b0;
        compare_residues($sformatf("run %0d", i), res_before);
        runs++;
        if (settled_before) settle_after_run(i, age + left);
        else env.wait_cycles(2 * (age + left));
      end
      env.log.checks += 2;
      if (runs != FRACTIONS) env.log.error($sformatf("%0d of %0d runs made", runs, FRACTIONS));
      if (settle_checks == 0)
        env.log.error("SKEW_SETTLED was never read set at the start of a run");
    endtask

    // -------------------------------------------------------------------------
    // Soft reset in an adaptation phase, then a new START
    // -------------------------------------------------------------------------
    task soft_reset_restart();
      bit [31:0] status;
      bit        busy;
      int        held      [3][MAX_INTERLEAVES];
      int        res_before[2][MAX_INTERLEAVES];
      int        kept      [3][MAX_INTERLEAVES];

      write_start();
      forever begin
        poll_sequence(status, busy);
        if (!busy || int'(status[2:0]) >= SEQ_CDR + 1) break;
        if (end_cycle - start_cycle > sequence_limit()) break;
        env.wait_cycles(STATUS_POLL);
      end
      env.log.checks++;
      if (!busy) begin
        env.log.error($sformatf("SEQ_STATUS %h: sequence ended before an adaptation phase", status
                      ));
        return;
      end
      env.wait_cycles(50 + $urandom_range(400));

      write(ADDR_CTRL, 32'h1);
      env.wait_cycles(16);
      hold_ports(held);
      kept = held;
      errors.take_snapshot("in the soft reset");
      res_before = errors.res;
      expect_read(ADDR_SEQ_STATUS, 0, "SEQ_STATUS in the soft reset");
      repeat (20 + $urandom_range(
          200
      )) begin
        @(posedge env.lane.clk);
        #1;
        compare_ports("soft reset", held, 3);
      end
      write(ADDR_CTRL, 32'h0);
      errors.take_snapshot("after the soft reset");
      compare_residues("after the soft reset", res_before);
      compare_ports("after the soft reset", kept, 3);
      $display("bringup: soft reset in phase %0d, trims kept", status[2:0]);

      phase_seen = -1;
      lock_cycle = -1;
      foreach (first_seen[p]) first_seen[p] = -1;
      foreach (last_before[p]) last_before[p] = -1;
      run_sequence();
      report_phases();
      check_sequence();
    endtask

    // -------------------------------------------------------------------------
    // One interleave at full scale through the sequence
    // -------------------------------------------------------------------------
    function bit [31:0] seq_word(int phase, bit busy, bit done, bit [6:0] completed,
                                 bit [6:0] timed_out);
      return {9'd0, timed_out, 1'b0, completed, 3'd0, done, busy, 3'(phase)};
    endfunction

    // Checks on samples of later cycles, made as those cycles are sampled
    function void check_due(longint cycle);
      foreach (prdata_due[i])
      if (prdata_due[i].cycle == cycle - 1) begin
        env.log.checks++;
        if ((env.last.prdata & prdata_due[i].mask) !== prdata_due[i].value)
          env.log.error($sformatf(
                        "%s: o_prdata %h in cycle %0d, datasheet %h under mask %h",
                        prdata_due[i].what,
                        env.last.prdata,
                        cycle - 1,
                        prdata_due[i].value,
                        prdata_due[i].mask
                        ));
      end
      prdata_due = prdata_due.find() with (item.cycle >= cycle);
      foreach (irq_due[i])
      if (irq_due[i].cycle == cycle - 1) begin
        env.log.checks++;
        if (env.last.irq !== irq_due[i].value[0])
          env.log.error($sformatf(
                        "%s: o_irq %b in cycle %0d, datasheet %b",
                        irq_due[i].what,
                        env.last.irq,
                        cycle - 1,
                        irq_due[i].value[0]
                        ));
      end
      irq_due = irq_due.find() with (item.cycle >= cycle);
    endfunction

    // STATUS shows BUSY and DONE of the sequencer word
    static function void expect_for(bit [15:0] addr, bit [31:0] word, output bit [31:0] value,
                                    output bit [31:0] mask);
      value = word;
      mask  = 32'hFFFF_FFFF;
      if (addr != ADDR_STATUS) return;
      value = 32'(word[SEQ_DONE_BIT]) << STATUS_DONE_BIT | 32'(word[SEQ_BUSY_BIT]) << STATUS_BUSY_BIT;
      mask = 32'(1) << STATUS_DONE_BIT | 32'(1) << STATUS_BUSY_BIT;
    endfunction

    // A setup phase of STATUS or SEQ_STATUS in the end cycle c, left without
    // its access phase so that a full read can follow in cycle c+1. The block
    // drives the response of cycle c in cycle c+1 all the same. When the
    // previous phase ended in cycle c-1, its full read is the one set up in
    // cycle c, and it is left without its access phase instead.
    function void place_end(int phase, longint cycle, bit [31:0] in_force, bit [31:0] after,
                            bit last, bit raised);
      gbk_apb_item probe;
      due_t        check;
      string       what = $sformatf("end of phase %0d in cycle %0d", phase, cycle);
      if (end_read != null && !end_read.done && env.apb.queue.size() == 1 &&
          env.apb.queue[0] == end_read) begin
        probe = end_read;
      end else if (env.apb.queue.size() == 0 && env.apb.current == null) begin
        probe = env.apb.post(1'b0, last ? ADDR_STATUS : ADDR_SEQ_STATUS, 0, 4'h0, 0);
      end else begin
        return;
      end
      probe.abandon = 1'b1;
      end_read      = env.apb.post(1'b0, last ? ADDR_STATUS : ADDR_SEQ_STATUS, 0, 4'h0, 0);
      end_word      = after;
      end_what      = what;
      check.cycle   = cycle + 1;
      check.what    = {what, ", setup phase in it"};
      expect_for(probe.addr, in_force, check.value, check.mask);
      prdata_due.push_back(check);

      // IRQ_STATUS is set at the end of c+1, and o_irq follows a cycle later
      check.mask = 1;
      if (raised_pending == 0) begin
        check.cycle = cycle + 2;
        check.value = 0;
        check.what  = {what, ", o_irq before the cause"};
        irq_due.push_back(check);
      end
      if (raised || raised_pending == 0) begin
        check.cycle = cycle + 3;
        check.value = 32'(raised);
        check.what  = {what, ", o_irq"};
        irq_due.push_back(check);
      end
      if (raised) raised_pending++;
      placed_ends++;
    endfunction

    // The full read of cycle c+1, then the sequencer's causes cleared, which
    // o_irq shows two cycles after the write
    task finish_end();
      bit [31:0] value;
      bit [31:0] mask;
      if (end_read == null) return;
      env.apb.wait_done(end_read);
      expect_for(end_read.addr, end_word, value, mask);
      env.log.checks++;
      if ((end_read.rdata & mask) !== value)
        env.log.error($sformatf(
                      "%s: read of 0x%04h in the next cycle %h, datasheet %h",
                      end_what,
                      end_read.addr,
                      end_read.rdata,
                      value
                      ));
      end_read = null;
      while (irq_due.size() != 0) @(posedge env.lane.clk);
      write(ADDR_IRQ_STATUS, SEQ_IRQS, 4'hF, 0);
      env.wait_cycles(2);
      raised_pending = 0;
    endtask

    task check_unlocked(int phase);
      bit [31:0] status;
      read(ADDR_CDR_STATUS, status);
      unlocked_reads[phase==SEQ_CDR]++;
      env.log.checks++;
      if (status[CDR_LOCKED_BIT] || status[CDR_SETTLED_BIT])
        env.log.error($sformatf("phase %0d: CDR_STATUS %h with an interleave clipped", phase, status
                      ));
    endtask

    // The sequencer by the cycle rule of the datasheet, with the settle
    // conditions taken from the model's status registers as reads of the
    // cycle would return them
    task follow_rule();
      int           phase = 0;
      longint       begin_cycle = start_cycle;
      bit     [3:0] cleared;
      bit     [6:0] completed;
      bit     [6:0] timed_out;
      bit           busy = 1'b1;

      while (busy || prdata_due.size() != 0 || irq_due.size() != 0 || end_read != null) begin
        longint        cycle;
        longint        count;
        bit     [31:0] in_force;
        bit     [31:0] adapt;
        bit            settled;
        bit            skipped;
        bit            expired;

        @(posedge env.lane.clk);
        #1;
        cycle = env.cycle;
        check_due(cycle);
        if (end_read != null && end_read.done)
          fork
            finish_end();
          join_none
        if (!busy) continue;

        count = cycle - begin_cycle - 1;
        adapt = gbk_ref_reg_value(ADDR_ADAPT_STATUS);
        skipped = gbk_ref_reg_value(ADDR_SEQ_CTRL) >> (8 + phase) & 1 ||
            phase == SEQ_MLSE && !cfg.has_mlse;
        expired = count >= (gbk_ref_reg_value(ADDR_SEQ_TIMEOUT + 16'(4 * phase)) & 32'hFF_FFFF);
        case (phase)
          0, 1, 2: settled = gbk_ref_reg_value(ADDR_CAL_STATUS) >> phase & 1;
          3: settled = gbk_ref_reg_value(ADDR_CDR_STATUS) >> CDR_SETTLED_BIT & 1;
          4:
          settled = adapt[24+LOOP_FFE] && adapt[24+LOOP_LEVELS] && cleared[LOOP_FFE] &&
              cleared[LOOP_LEVELS];
          default: settled = adapt[24+phase-4] && cleared[phase-4];
        endcase
        for (int loop = 0; loop < 4; loop++) if (!adapt[20+loop]) cleared[loop] = 1'b1;

        // At 16 symbols the CDR never locks through the skew and lock
        // phases, read every 64 cycles away from the timeout
        if (cfg.symbols == 16 && (phase == SEQ_SKEW || phase == SEQ_CDR) && cycle % 64 == 0 &&
            count + 16 < (gbk_ref_reg_value(
                ADDR_SEQ_TIMEOUT + 16'(4 * phase)
            ) & 32'hFF_FFFF) && env.apb.queue.size() == 0 && env.apb.current == null) begin
          fork
            check_unlocked(phase);
          join_none
        end

        if (!skipped && !settled && !expired) continue;
        in_force = seq_word(phase, 1'b1, 1'b0, completed, timed_out);
        if (!skipped && settled) completed[phase] = 1'b1;
        else if (!skipped) timed_out[phase] = 1'b1;
        phase_end[phase] = cycle;
        $display("bringup: phase %0d %s %s in cycle %0d, %0d cycles after it began", phase,
                 PHASE_NAMES[phase], skipped ? "skipped" : settled ? "completed" : "timed out",
                 cycle, count + 1);
        if (phase == SEQ_MLSE) begin
          busy = 1'b0;
          place_end(phase, cycle, in_force, seq_word(phase, 1'b0, 1'b1, completed, timed_out), 1'b1,
                    1'b1);
        end else begin
          place_end(phase, cycle, in_force, seq_word(phase + 1, 1'b1, 1'b0, completed, timed_out),
                    1'b0, !skipped && !settled);
          phase++;
          begin_cycle = cycle;
          cleared     = 0;
        end
        rule_completed = completed;
        rule_timed_out = timed_out;
      end
    endtask

    task clip_sequence();
      int               held              [3][MAX_INTERLEAVES];
      bit        [31:0] status;
      bit        [ 6:0] expected_timeouts;
      longint           measure_cycle;
      residual_t        r;

      // Timeouts, short ones for the adaptation phases, and the sequencer's
      // causes alone on o_irq
      for (int p = 0; p < SEQ_PHASES; p++)
        expect_read(ADDR_SEQ_TIMEOUT + 16'(4 * p), SEQ_TIMEOUT_RESET[p], $sformatf(
                    "SEQ_TIMEOUT[%0d]", p));
      for (int p = SEQ_CDR + 1; p < SEQ_PHASES; p++)
        write(ADDR_SEQ_TIMEOUT + 16'(4 * p), CLIP_ADAPT_TIMEOUT);
      write(ADDR_IRQ_STATUS, 32'h1FF);
      write(ADDR_IRQ_ENABLE, SEQ_IRQS);

      hold_ports(held);
      foreach (phase_end[p]) phase_end[p] = -1;
      write_start();
      measure_cycle = start_cycle + OFFSET_ENABLE_LAG + CAL_TARGET_CYCLES;
      fork
        while (env.cycle < measure_cycle) begin
          @(posedge env.lane.clk);
          #1;
          compare_ports("clipped interleave", held, 2, clipped);
        end
        follow_rule();
      join

      // Residuals of the other interleaves
      errors.take_snapshot("target");
      r = errors.residual(clipped);
      errors.report("of the other interleaves after 65,536 cycles", r);
      env.log.checks++;
      if (errors.res[0][clipped] != 0 || errors.res[1][clipped] != 0)
        env.log.error($sformatf(
                      "clipped interleave %0d: residues moved to %0d and %0d",
                      clipped,
                      errors.res[0][clipped],
                      errors.res[1][clipped]
                      ));
      read(ADDR_CAL_STATUS, status);
      env.log.checks++;
      if (status[CAL_OFS_SAT_BIT+:2] != 0)
        env.log.error($sformatf("CAL_STATUS %h: a saturation bit is set", status));
      errors.check_below("offset residual of the other interleaves, LSB rms", r.offset_lsb,
                         TARGET_OFFSET_LSB);
      errors.check_below("gain residual of the other interleaves, % rms", r.gain_pct,
                         TARGET_GAIN_PCT);

      // Every phase ended where the rule puts it, the sequence with DONE
      expected_timeouts = cfg.symbols == 16 ? CLIP_TIMED_OUT_S16 : CLIP_TIMED_OUT_S128;
      env.log.checks += 4;
      if (cfg.symbols != 16 && cfg.symbols != 128)
        env.log.error($sformatf("no clip outcome is given at %0d symbols", cfg.symbols));
      if (cfg.symbols == 16 && (unlocked_reads[0] == 0 || unlocked_reads[1] == 0))
        env.log.error($sformatf(
                      "CDR_STATUS read %0d times in the skew phase and %0d in the lock phase",
                      unlocked_reads[0],
                      unlocked_reads[1]
                      ));
      if (placed_ends != SEQ_PHASES)
        env.log.error($sformatf("%0d of %0d phase ends placed", placed_ends, SEQ_PHASES));
      if (rule_timed_out[SEQ_CDR:0] != expected_timeouts[SEQ_CDR:0] ||
          rule_completed[SEQ_CDR:0] != ~expected_timeouts[SEQ_CDR:0])
        env.log.error($sformatf(
                      "phases 0 to 3: completed %b, timed out %b, expected timeouts %b",
                      rule_completed[SEQ_CDR:0],
                      rule_timed_out[SEQ_CDR:0],
                      expected_timeouts[SEQ_CDR:0]
                      ));
      read(ADDR_STATUS, status);
      if (!status[STATUS_DONE_BIT] || status[STATUS_BUSY_BIT])
        env.log.error($sformatf("STATUS %h: sequence not done", status));
      expect_read(ADDR_SEQ_STATUS, seq_word(SEQ_MLSE, 1'b0, 1'b1, rule_completed, rule_timed_out),
                  "SEQ_STATUS after the sequence");
    endtask

    task body();
      begin_run();
      case (corner)
        "long_run": begin
          run_sequence();
          report_phases();
          check_sequence();
          long_runs();
        end
        "soft_reset": soft_reset_restart();
        "clip": begin
          clipped = $urandom_range(cfg.interleaves - 1);
          errors.offset_lsb[clipped] = $urandom_range(1) ? 100.0 : -100.0;
          apply_errors();
          $display("bringup: interleave %0d held at full scale", clipped);
          clip_sequence();
        end
        default: env.log.error($sformatf("unknown corner %s", corner));
      endcase
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_bringup_test            bringup;
    gbk_cal_reset_residual_test residual;
    gbk_seq_corner_test         corner;
    case (name)
      "bringup": begin
        bringup = new(env);
        return bringup;
      end
      "cal_reset_residual": begin
        residual = new(env);
        return residual;
      end
      "seq_corner": begin
        corner = new(env);
        return corner;
      end
      default: return null;
    endcase
  endfunction

endpackage
