// =============================================================================
// gbk_test_bringup_pkg.sv : link bring-up from reset by the sequencer
// =============================================================================

package gbk_test_bringup_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;
  import gbk_test_cal_pkg::*;
  import gbk_test_mon_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings and limits
  // ---------------------------------------------------------------------------
  localparam int LOCK_BUDGET = 4000;
  localparam int STATUS_POLL = 6;
  localparam int SYNC_READS = 200;

  // A CLEAR write completing in cycle t keeps the checked words of cycles t-2
  // on, and a SNAPSHOT write completing in cycle t holds those up to t-3
  localparam int CLEAR_LAG = 2;
  localparam int SNAPSHOT_LAG = 3;
  localparam real SER_LIMIT = 1e-4;
  localparam int SEQ_TIMEOUT_RESET = 32'h0001_0000;
  localparam bit [31:0] CDR_LOCK_RESET = 32'h07FF_0080;

  // With the reset AMBIG of 7 a single ambiguous symbol makes a bad word at
  // 16 symbols, and the sub-ADC skew left after the skew phase can then hold
  // the lock detector off past the budget. AMBIG is compared with A * 2^W, so
  // 15 allows the same share of a word at every width.
  localparam int AMBIG_SETTING = 15;

  localparam int SEQ_CDR = 3;
  localparam int SEQ_MLSE = 6;
  localparam int SEQ_BUSY_BIT = 3;
  localparam int SEQ_DONE_BIT = 4;
  localparam int STATUS_BUSY_BIT = 1;
  localparam int STATUS_DONE_BIT = 2;
  localparam int STATUS_LOCKED_BIT = 3;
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
  // Bring-up: software configures, starts the sequencer and polls
  // ===========================================================================
  // The random phase between the far end and the sampling clock is set by a
  // random PI_CODE written before START. The channel model's phase is the PI
  // code plus the frequency ramp, so this is the same as a random channel
  // phase, and the transmitted symbols stay aligned for the error count.
  class gbk_bringup_test extends gbk_mon_base;
    real                ppm;
    bit                 mlse;
    int                 count_words;
    int                 start_code;
    int                 ambig;
    gbk_cal_test        errors;

    // Sequence as seen by the status polls
    longint             start_cycle;
    longint             end_cycle;
    longint             first_seen      [SEQ_PHASES];
    bit          [31:0] final_status;
    longint             lock_cycle;

    // Cycles whose word was a bubble
    bit                 bubble[longint];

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
      if (!$value$plusargs("PPM=%f", ppm)) ppm = 0.0;
      if (!$value$plusargs("COUNT_WORDS=%d", count_words)) count_words = 2000;
      if (!$value$plusargs("AMBIG=%d", ambig)) ambig = AMBIG_SETTING;
      if (!$value$plusargs("GAP_PCT=%d", env.adc.gap_pct)) env.adc.gap_pct = 2;
      mlse            = $test$plusargs("MLSE");
      env.adc.gap_max = 3;
      errors.pattern  = "random";
      lock_cycle      = -1;
      foreach (first_seen[p]) first_seen[p] = -1;
    endfunction

    // -------------------------------------------------------------------------
    // Channel with sub-ADC errors and a frequency offset
    // -------------------------------------------------------------------------
    task start_link();
      if (!load_case(cfg.case_file)) return;
      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise, jitter, ppm, CHAN_PRBS31Q, 0);
      errors.draw_errors();
      env.adc.source     = SRC_CHANNEL;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;
      counting           = 1'b1;
      fork
        count_loop();
        watch_bubbles();
      join_none
    endtask

    // -------------------------------------------------------------------------
    // Software configuration ahead of START
    // -------------------------------------------------------------------------
    task configure_block();
      gbk_coef_set set = new();

      // Starting set of the receiver, from the channel case
      set.cursor = cursor;
      foreach (taps[k]) set.tap[k] = taps[k];
      set.dfe_tap     = dfe_tap;
      set.level       = '{-96, -32, 32, 96};
      set.thresh      = '{-64, 0, 64};
      set.alpha       = mlse ? 2 * dfe_tap : 0;
      set.precode     = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en     = mlse;
      program_set(set, 5'h1F);

      start_code = $urandom_range(127);
      write(ADDR_PI_CODE, 32'(start_code));

      // A word of S symbols has at most S-1 transitions, so the floor is
      // lowered to half of that at every width
      write(ADDR_ADAPT_FLOOR, 32'((cfg.symbols - 1) / 2));
      write(ADDR_SEQ_TIMEOUT + 16'(4 * SEQ_CDR), LOCK_BUDGET);
      write(ADDR_CDR_LOCK, {8'(ambig), CDR_LOCK_RESET[23:0]});
      write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_SEQ_TIMEOUT | 1 << IRQ_SEQ_DONE));
    endtask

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
      longint total = LOCK_BUDGET;
      for (int p = 0; p < SEQ_PHASES; p++) if (p != SEQ_CDR) total += SEQ_TIMEOUT_RESET;
      return total + 1000;
    endfunction

    task run_sequence();
      gbk_apb_item        item;
      bit          [31:0] status;
      longint             cycle;
      int                 phase = -1;

      item = env.apb.post(1'b1, ADDR_SEQ_CTRL, SEQ_START, 4'hF, 0);
      env.apb.wait_done(item);
      start_cycle = item.done_cycle;
      $display("bringup: START at cycle %0d, PI code %0d, channel phase %.3f UI", start_cycle,
               start_code, gbk_chan_phase());

      forever begin
        poll(ADDR_SEQ_STATUS, status, cycle);
        for (int p = phase + 1; p <= int'(status[2:0]); p++) first_seen[p] = cycle;
        if (int'(status[2:0]) > phase) phase = int'(status[2:0]);
        if (phase >= SEQ_CDR && lock_cycle < 0) begin
          bit [31:0] top_status;
          longint    top_cycle;
          poll(ADDR_STATUS, top_status, top_cycle);
          if (top_status[STATUS_LOCKED_BIT]) lock_cycle = top_cycle;
        end
        if (!status[SEQ_BUSY_BIT]) break;
        if (cycle - start_cycle > sequence_limit()) begin
          env.log.error($sformatf(
                        "sequencer busy %0d cycles after START, in phase %0d",
                        cycle - start_cycle,
                        status[2:0]
                        ));
          break;
        end
        env.wait_cycles(STATUS_POLL);
      end
      end_cycle    = cycle;
      final_status = status;
    endtask

    // Each phase from the first read that showed it to the first read of the
    // next, so every figure is within one poll period and a read
    function void report_phases();
      longint total;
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
            "bringup: STATUS.3 (CDR locked) first read 1 %0d cycles after the CDR phase began",
            lock_cycle - first_seen[SEQ_CDR]
        );
      else $display("bringup: STATUS.3 (CDR locked) never read 1 during the sequence");
      total = end_cycle - start_cycle;
      $display("bringup: START to DONE %0d cycles, phases to within %0d cycles", total,
               STATUS_POLL + 6);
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
      if (final_status[22:16] != 0)
        env.log.error($sformatf(
                      "SEQ_STATUS %h: phases timed out %b", final_status, final_status[22:16]));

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
      if (!value[0]) env.log.error($sformatf("ADAPT_CTRL %h: adaptation not left on", value));
      check_irq_bit(IRQ_SEQ_DONE, final_status[SEQ_DONE_BIT], "SEQ_DONE");
      check_irq_bit(IRQ_SEQ_TIMEOUT, final_status[22:16] != 0, "SEQ_TIMEOUT");
    endtask

    // -------------------------------------------------------------------------
    // PRBS checker against the testbench's own count
    // -------------------------------------------------------------------------
    task check_prbs();
      longint        done;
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
      real           ratio;
      bit     [31:0] status;

      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2), done);
      wait_sync(SYNC_READS);
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, from, 0);
      run_words(count_words);
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT, to, 0);
      read_snapshot(bits, berr, serr);
      sum_range(from - CLEAR_LAG, to - SNAPSHOT_LAG, exp_bits, exp_berr, exp_serr);
      clear_range(from - CLEAR_LAG, to - SNAPSHOT_LAG, clear_symbols, clear_errors);
      ratio = clear_symbols > 0 ? real'(clear_errors) / real'(clear_symbols) : 1.0;
      $display("bringup: counted from CLEAR in cycle %0d to SNAPSHOT in cycle %0d", from, to);
      $display("bringup: PRBS checker %0d bits, %0d bit errors, %0d symbol errors", bits, berr,
               serr);
      $display("bringup: testbench count %0d bits, %0d bit errors, %0d symbol errors", exp_bits,
               exp_berr, exp_serr);
      $display("bringup: words clear of bubbles %0d symbol errors in %0d symbols, SER %.2e",
               clear_errors, clear_symbols, ratio);

      env.log.checks += 4;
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
      if (exp_bits < longint'(count_words) * cfg.symbols)
        env.log.error($sformatf("only %0d bits counted over %0d words", exp_bits, count_words));
      if (!(ratio < SER_LIMIT))
        env.log.error(
            $sformatf(
            "symbol error ratio %.2e in words clear of bubbles, limit %.0e", ratio, SER_LIMIT));
      report_error_words(from - CLEAR_LAG, to - SNAPSHOT_LAG);
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[0]) env.log.error("PRBS checker lost synchronization");
      if (berr > 0) check_irq_bit(IRQ_PRBS_ERR, 1'b1, "PRBS_ERR");
    endtask

    // A word next to a bubble is equalized with zeros in place of its
    // neighbour, so its edge symbols can fail on a clean channel. The error
    // ratio of the link is taken over the other words.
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
    // Test
    // -------------------------------------------------------------------------
    task body();
      residual_t start_residual;
      residual_t final_residual;

      start_link();
      configure_block();
      run_words(64);
      errors.take_snapshot("start");
      start_residual = errors.residual();
      errors.report("at START", start_residual);
      $display("bringup: %.0f ppm, MLSE_EN %0d, ADAPT_FLOOR %0d, CDR phase timeout %0d, AMBIG %0d",
               ppm, mlse, (cfg.symbols - 1) / 2, LOCK_BUDGET, ambig);

      run_sequence();
      report_phases();
      check_sequence();

      errors.take_snapshot("end");
      final_residual = errors.residual();
      errors.report("after bring-up", final_residual);
      errors.check_below("offset residual against half its start", final_residual.offset_lsb,
                         0.5 * start_residual.offset_lsb);
      errors.check_below("gain residual against half its start", final_residual.gain_pct,
                         0.5 * start_residual.gain_pct);

      check_prbs();
      $display("bringup: scoreboard %0d symbol mismatches against the model over %0d words",
               env.sb.symbol_errors, env.sb.words_compared);
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_bringup_test bringup;
    case (name)
      "bringup": begin
        bringup = new(env);
        return bringup;
      end
      default: return null;
    endcase
  endfunction

endpackage
