// =============================================================================
// gbk_test_mon_pkg.sv : top-level tests of the link monitor and sequencer
// =============================================================================

package gbk_test_mon_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;

  // ===========================================================================
  // Monitor settings
  // ===========================================================================
  localparam bit [31:0] MON_SNAPSHOT = 32'h4;
  localparam bit [31:0] MON_CLEAR = 32'h8;
  localparam bit [31:0] MON_CTRL_RESET = 32'h0000_0A00;
  localparam int MON_HIST_ENTRIES = LEVELS * MON_HIST_BINS;
  localparam int CHAN_PRBS31Q = 0;

  import gbk_test_cal_pkg::gbk_ref_cal_window_left;

  function automatic bit [31:0] mon_ctrl(bit en, bit prbs_en, int mse_log2, int hist_shift);
    return {16'd0, 4'(hist_shift), 4'(mse_log2), 6'd0, prbs_en, en};
  endfunction

  // ===========================================================================
  // Base of the monitor tests: channel traffic and an independent bit count
  // ===========================================================================
  class gbk_mon_base extends gbk_channel_test;
    // Bits, bit errors and symbol errors of each output word against the
    // channel's transmitted bits, by the cycle of the output word
    longint scored_bits[longint];
    longint scored_bit_errors[longint];
    longint scored_symbol_errors[longint];
    bit     counting;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task start_channel(real noise_lsb, int gap_pct);
      gbk_coef_set set = new();
      if (!load_case(cfg.case_file)) return;
      gbk_chan_init(cfg.symbols, cfg.pulse_file, cfg.seed);
      gbk_chan_config(amplitude, noise_lsb, jitter, 0.0, CHAN_PRBS31Q, 0);
      env.adc.source     = SRC_CHANNEL;
      env.adc.gap_pct    = gap_pct;
      env.ser_skip_until = 64'h7FFF_FFFF_FFFF_FFFF;
      env.track_tx       = 1'b1;

      write(ADDR_PI_CODE, 32'(pi_code));
      set.cursor = cursor;
      foreach (taps[k]) set.tap[k] = taps[k];
      set.dfe_tap     = dfe_tap;
      set.level       = '{-96, -32, 32, 96};
      set.thresh      = '{-64, 0, 64};
      set.alpha       = 0;
      set.precode     = 1'b0;
      set.thresh_prog = 1'b0;
      set.mlse_en     = 1'b0;
      program_set(set, 5'h1F);
      if (!counting) begin
        counting = 1'b1;
        fork
          count_loop();
        join_none
      end
    endtask

    // Output word of the cycle now running against the word sent for it
    task count_loop();
      forever begin
        @(negedge env.lane.clk);
        if (env.lane.sym_valid === 1'b1 && env.cycle >= cfg.latency) begin
          longint source = env.cycle - cfg.latency;
          int     berr = 0;
          int     serr = 0;
          for (int n = 0; n < cfg.symbols; n++) begin
            logic [1:0] seen = env.lane.sym_data[2*n+:2];
            logic [1:0] sent = 2'(env.tx_bits[source%HISTORY][n]);
            berr += int'(seen[0] != sent[0]) + int'(seen[1] != sent[1]);
            serr += int'(seen != sent);
          end
          scored_bits[env.cycle] = 2 * cfg.symbols;
          scored_bit_errors[env.cycle] = berr;
          scored_symbol_errors[env.cycle] = serr;
        end
      end
    endtask

    function void sum_range(longint first, longint last, output longint bits, output longint berr,
                            output longint serr);
      bits = 0;
      berr = 0;
      serr = 0;
      for (longint c = first; c <= last; c++)
      if (scored_bits.exists(c)) begin
        bits += scored_bits[c];
        berr += scored_bit_errors[c];
        serr += scored_symbol_errors[c];
      end
    endfunction

    // MON_CTRL write; returns the cycle its access phase completed
    task ctrl_write(bit [31:0] value, output longint done_cycle, input int idle = -1);
      gbk_apb_item item = env.apb.post(1'b1, ADDR_MON_CTRL, value, 4'hF, idle);
      env.apb.wait_done(item);
      done_cycle = item.done_cycle;
    endtask

    task read_counter(bit [15:0] low_addr, output longint value);
      bit [31:0] low, high;
      read(low_addr, low);
      read(low_addr + 16'h4, high);
      value = {16'd0, high[15:0], low};
      env.log.checks++;
      if (high[31:16] != 0)
        env.log.error($sformatf("read 0x%04h = %h, bits 31:16 not zero", low_addr + 16'h4, high));
    endtask

    task read_snapshot(output longint bits, output longint berr, output longint serr);
      read_counter(ADDR_MON_BITS_LO, bits);
      read_counter(ADDR_MON_BERR_LO, berr);
      read_counter(ADDR_MON_SERR_LO, serr);
    endtask

    // Waits for MON_STATUS.0, reading it every few cycles
    task wait_sync(int limit);
      bit [31:0] status;
      for (int i = 0; i < limit; i++) begin
        read(ADDR_MON_STATUS, status);
        if (status[0]) return;
        env.wait_cycles(4);
      end
      env.log.error($sformatf("PRBS checker not synchronized after %0d reads", limit));
    endtask

    task check_irq_bit(int cause, bit expected, string what);
      bit [31:0] status;
      read(ADDR_IRQ_STATUS, status);
      env.log.checks++;
      if (status[cause] !== expected)
        env.log.error(
            $sformatf(
            "%s: IRQ_STATUS bit %0d is %b, expected %b", what, cause, status[cause], expected));
    endtask

    // Every bin, checked against the model by the scoreboard
    task read_histograms();
      for (int i = 0; i < MON_HIST_ENTRIES; i++) post_read(ADDR_MON_HIST + 16'(4 * i));
      post_read(ADDR_MON_MSE);
      post_read(ADDR_MON_STATUS);
      env.apb.wait_all();
    endtask
  endclass

  // ===========================================================================
  // PRBS checker against an independent count, snapshots while counting
  // ===========================================================================
  class gbk_mon_prbs_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      real noise = 2.0;
      int  gaps = 0;
      int  rounds = 6;
      longint start_cycle, snap_cycle, done;
      longint bits, berr, serr, exp_bits, exp_berr, exp_serr;
      longint again_bits, again_berr, again_serr;
      bit [31:0] status;
      bit clear_each;
      longint total_berr;
      void'($value$plusargs("NOISE=%f", noise));
      void'($value$plusargs("GAP_PCT=%d", gaps));
      void'($value$plusargs("ROUNDS=%d", rounds));
      clear_each = $test$plusargs("CLEAR_EACH");
      start_channel(noise, gaps);
      run_words(40);

      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2), done);
      wait_sync(100);

      // Counting starts with the words of start_cycle - 2
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, start_cycle, 6);

      for (int round = 0; round < rounds; round++) begin
        run_words(cfg.words / rounds);
        ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | (clear_each ? MON_CLEAR : 0),
                   snap_cycle);
        read_snapshot(bits, berr, serr);
        sum_range(start_cycle - 2, snap_cycle - 3, exp_bits, exp_berr, exp_serr);
        env.log.checks += 3;
        if (bits != exp_bits || berr != exp_berr || serr != exp_serr)
          env.log.error($sformatf(
                        "snapshot at cycle %0d: bits %0d berr %0d serr %0d, channel count %0d %0d %0d",
                        snap_cycle,
                        bits,
                        berr,
                        serr,
                        exp_bits,
                        exp_berr,
                        exp_serr
                        ));
        $display("mon: snapshot at cycle %0d: %0d bits, %0d bit errors, %0d symbol errors",
                 snap_cycle, bits, berr, serr);

        // The snapshot holds still while the counters go on
        run_words(10);
        read_snapshot(again_bits, again_berr, again_serr);
        env.log.checks++;
        if (again_bits != bits || again_berr != berr || again_serr != serr)
          env.log.error("snapshot changed without a SNAPSHOT write");
        env.log.checks++;
        if (serr > berr || berr > 2 * serr)
          env.log.error($sformatf("%0d bit errors for %0d symbol errors", berr, serr));

        // With a clear in every snapshot, the next range starts where this one ended
        if (clear_each) begin
          start_cycle = snap_cycle;
          total_berr += berr;
        end else begin
          total_berr = berr;
        end
      end
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[0]) env.log.error("PRBS checker lost synchronization");
      check_irq_bit(IRQ_PRBS_ERR, total_berr > 0, "PRBS_ERR");
      read_histograms();
      if (total_berr == 0) env.log.error("no bit error in the run, raise NOISE");
    endtask
  endclass

  // ===========================================================================
  // PRBS loss of synchronization and resynchronization
  // ===========================================================================
  class gbk_mon_resync_test extends gbk_mon_base;
    localparam int LOSS_RUN = 4;
    localparam int CHAN_RANDOM = 1;
    localparam real MODERATE_LSB = 5.0;

    // The checker as the channel's bits predict it, one output cycle at a
    // time. While it is synchronized its sequence is the transmitted one, so
    // the errors of a word against the channel are the checker's.
    longint next_cycle;
    bit     synced;
    int     run;
    longint loss_cycle;
    bit     flag_at[longint];
    bit     checked_at[longint];
    int     losses;
    int     bad_words;
    int     broken_runs;

    function new(gbk_env env);
      super.new(env);
    endfunction

    function void predict_from(longint first);
      next_cycle = first;
      synced     = 1'b1;
      run        = 0;
      loss_cycle = -1;
    endfunction

    // Valid words without an error in cycles c-1 and c
    function bit clean_pair(longint c);
      if (!scored_bits.exists(c - 1)) return 1'b0;
      return scored_bit_errors[c] == 0 && scored_bit_errors[c-1] == 0;
    endfunction

    function void predict_to(longint last);
      for (; next_cycle <= last; next_cycle++) begin
        longint c = next_cycle;
        bit valid = scored_bits.exists(c);
        flag_at[c] = synced;
        if (synced) begin
          if (valid) begin
            checked_at[c] = 1'b1;
            if (loss_cycle < 0) begin
              bit bad = scored_symbol_errors[c] >= cfg.symbols / 4;
              bad_words += int'(bad);
              if (bad && run == LOSS_RUN - 1) begin
                loss_cycle = c;
                losses++;
                $display("mon: predicted loss of synchronization, fourth bad word at cycle %0d", c);
              end else begin
                if (!bad && run == LOSS_RUN - 1) broken_runs++;
                run = bad ? run + 1 : 0;
              end
            end
          end
          if (loss_cycle >= 0 && c == loss_cycle + 3) begin
            synced     = 1'b0;
            run        = 0;
            loss_cycle = -1;
          end
        end else if (valid && clean_pair(c)) begin
          synced = 1'b1;
          $display("mon: predicted synchronization on the word of cycle %0d", c);
        end
      end
    endfunction

    // Counts of the words the prediction checked in cycles first to last
    function void predicted_counts(longint first, longint last, output longint bits,
                                   output longint berr, output longint serr);
      bits = 0;
      berr = 0;
      serr = 0;
      for (longint c = first; c <= last; c++)
      if (checked_at.exists(c)) begin
        bits += scored_bits[c];
        berr += scored_bit_errors[c];
        serr += scored_symbol_errors[c];
      end
    endfunction

    task compare_snapshot(longint first, longint snap_cycle, string what);
      longint bits, berr, serr, exp_bits, exp_berr, exp_serr;
      predict_to(snap_cycle);
      read_snapshot(bits, berr, serr);
      predicted_counts(first, snap_cycle - 3, exp_bits, exp_berr, exp_serr);
      env.log.checks += 3;
      if (bits != exp_bits || berr != exp_berr || serr != exp_serr)
        env.log.error($sformatf(
                      "%s: snapshot at cycle %0d: bits %0d berr %0d serr %0d, predicted %0d %0d %0d",
                      what,
                      snap_cycle,
                      bits,
                      berr,
                      serr,
                      exp_bits,
                      exp_berr,
                      exp_serr
                      ));
      $display("mon: %s: snapshot at cycle %0d: %0d bits, %0d bit errors, %0d symbol errors", what,
               snap_cycle, bits, berr, serr);
    endtask

    // MON_STATUS.0 against the prediction for the read's setup cycle
    task check_flag(string what);
      gbk_apb_item item = env.apb.post(1'b0, ADDR_MON_STATUS);
      env.apb.wait_done(item);
      predict_to(item.done_cycle);
      env.log.checks++;
      if (item.rdata[0] !== flag_at[item.done_cycle-1])
        env.log.error($sformatf(
                      "%s: MON_STATUS.0 %b at cycle %0d, predicted %b",
                      what,
                      item.rdata[0],
                      item.done_cycle,
                      flag_at[item.done_cycle-1]
                      ));
    endtask

    task noise(real lsb, int words, string what);
      gbk_chan_config(amplitude, lsb, jitter, 0.0, CHAN_PRBS31Q, 0);
      for (int i = 0; i < words / 20; i++) begin
        run_words(20);
        check_flag(what);
      end
    endtask

    task body();
      longint done, first, snap;
      bit [31:0] status;
      longint bits, berr, serr;
      int gaps = 10;
      void'($value$plusargs("GAP_PCT=%d", gaps));
      start_channel(0.5, gaps);
      write(ADDR_IRQ_ENABLE, 32'h80);
      run_words(40);
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2), done);
      wait_sync(100);

      // Quiet, so the run is zero where the prediction starts
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, first, 2);
      predict_from(first - 2);
      run_words(200);

      // Bad words now and then, runs held by bubbles and broken by good words,
      // some of them after three bad words
      for (int stretch = 0; stretch < 8 && broken_runs == 0; stretch++) begin
        noise(MODERATE_LSB, 400, "moderate noise");
        noise(0.5, 40, "quiet after moderate noise");
      end
      $display("mon: moderate noise: %0d bad words, %0d runs of three broken, %0d losses",
               bad_words, broken_runs, losses);
      env.log.checks++;
      if (broken_runs == 0) env.log.error("moderate noise: no run of three bad words was broken");

      // Errors that trip the rule from a synchronized checker, then quiet
      // traffic and a new synchronization
      noise(0.5, 100, "quiet after moderate noise");
      losses = 0;
      noise(10.0, 200, "heavy noise");
      env.log.checks++;
      if (losses == 0) env.log.error("heavy noise: no loss of synchronization");
      noise(0.5, 200, "quiet after heavy noise");
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT, snap, 2);
      compare_snapshot(first - 2, snap, "loss and resynchronization");
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[0]) env.log.error("no resynchronization after the heavy noise");

      // The transmitter stops sending PRBS31 for a while, and its sequence
      // then resumes out of step with the checker's
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, first, 2);
      write(ADDR_IRQ_STATUS, 32'h80);
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_RANDOM, 0);
      run_words(40);
      for (int i = 0; i < 5; i++) begin
        run_words(10);
        expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS on data that is not PRBS31");
      end
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT, snap, 2);
      read_snapshot(bits, berr, serr);
      env.log.checks++;
      if (serr < cfg.symbols)
        env.log.error($sformatf("%0d symbol errors counted up to the loss, fewer than S", serr));
      check_irq_bit(IRQ_PRBS_ERR, 1'b1, "PRBS_ERR of the bad words");
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_PRBS31Q, 0);
      wait_sync(100);
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT | MON_CLEAR, first, 2);
      predict_from(first - 2);
      run_words(1000);
      ctrl_write(mon_ctrl(1'b1, 1'b1, 6, 2) | MON_SNAPSHOT, snap, 2);
      compare_snapshot(first - 2, snap, "after the sequence resumed");
      read_histograms();
    endtask
  endclass

  // ===========================================================================
  // Histogram and window saturation on a held word
  // ===========================================================================
  class gbk_mon_sat_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      env.adc.gap_pct   = 0;

      // Code 63 everywhere, top level at -128: every symbol decides 3 with an
      // error of 254, so q is 16129 and bin 15 of level 3 takes 16 a word
      env.adc.hold_data = '0;
      for (int f = 0; f < cfg.symbols; f++) env.adc.hold_data[6*f+:6] = 6'd63;
      env.adc.hold = 1'b1;
      write(ADDR_LEVELS, 32'h8020_E0A0);
      write(ADDR_COMMIT, 32'h4);
      write(ADDR_IRQ_ENABLE, 32'h100);
      run_words(20);
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 15, 0) | MON_CLEAR);
      check_irq_bit(IRQ_MON_SAT, 1'b0, "MON_SAT before saturation");

      // Bins saturate after 4096 words
      run_words(65535 / cfg.symbols + 50);
      expect_read(ADDR_MON_HIST + 16'(4 * (16 * 3 + 15)), 32'd65535, "level 3 bin 15");
      check_irq_bit(IRQ_MON_SAT, 1'b1, "MON_SAT after bin saturation");
      read_histograms();
      write(ADDR_IRQ_STATUS, 32'h100);
      check_irq_bit(IRQ_MON_SAT, 1'b1, "MON_SAT while bins stay saturated");

      // A CLEAR restarts the bins, the window sum saturates near word 16644
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 15, 0) | MON_CLEAR);
      write(ADDR_IRQ_STATUS, 32'h100);
      check_irq_bit(IRQ_MON_SAT, 1'b0, "MON_SAT after CLEAR");
      run_words(32'hFFFF_FFFF / (16129 * cfg.symbols) - 4096 + 100);
      read_histograms();

      // One word closes the shrunk window with the clamped sum
      env.adc.force_valid = 0;
      env.wait_cycles(cfg.latency + 20);
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 0, 0));
      env.adc.force_valid = 1;
      @(posedge env.lane.clk);
      env.adc.force_valid = 0;
      env.wait_cycles(cfg.latency + 20);
      expect_read(ADDR_MON_MSE, 32'hFFFF_FFFF, "MON_MSE of the saturated window");
      env.adc.force_valid = -1;
      run_words(20);
      expect_read(ADDR_MON_MSE, 32'd16129 * cfg.symbols, "MON_MSE of a one-word window");
      check_irq_bit(IRQ_MON_SAT, 1'b1, "MON_SAT after window saturation");
      env.adc.hold = 1'b0;
    endtask
  endclass

  // ===========================================================================
  // Loss of lock on a noise burst
  // ===========================================================================
  class gbk_mon_lol_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      bit [31:0] mse, status, limit;
      start_channel(0.5, 0);
      write(ADDR_IRQ_ENABLE, 32'h40);
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 6, 1));
      run_words(300);
      read(ADDR_MON_MSE, mse);
      limit = 4 * mse + 64 * cfg.symbols * 4;
      $display("mon: quiet MSE window sum %0d, MON_LOL %0d", mse, limit);
      write(ADDR_MON_LOL, limit);
      run_words(200);
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS before the burst");
      check_irq_bit(IRQ_LOL, 1'b0, "LOL before the burst");

      // Burst
      gbk_chan_config(amplitude, 6.0, jitter, 0.0, CHAN_PRBS31Q, 0);
      run_words(300);
      read(ADDR_MON_MSE, mse);
      $display("mon: MSE window sum in the burst %0d", mse);
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[1]) env.log.error("MON_STATUS.LOL clear in the noise burst");
      read(ADDR_STATUS, status);
      env.log.checks++;
      if (!status[4]) env.log.error("STATUS.4 clear in the noise burst");
      check_irq_bit(IRQ_LOL, 1'b1, "LOL in the burst");
      write(ADDR_IRQ_STATUS, 32'h40);

      // Quiet again: cleared by the next window below the limit
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_PRBS31Q, 0);
      run_words(300);
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS after the burst");
      check_irq_bit(IRQ_LOL, 1'b0, "LOL after the burst");

      // Frequency step of 300 ppm, then back to zero
      write(ADDR_IRQ_STATUS, 32'h40);
      gbk_chan_config(amplitude, 0.5, jitter, 300.0, CHAN_PRBS31Q, 0);
      run_words(300);
      read(ADDR_MON_STATUS, status);
      env.log.checks++;
      if (!status[1]) env.log.error("MON_STATUS.LOL clear after the frequency step");
      check_irq_bit(IRQ_LOL, 1'b1, "LOL after the frequency step");
      write(ADDR_IRQ_STATUS, 32'h40);
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_PRBS31Q, 0);
      run_words(300);
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS after the frequency step");

      // A second burst, then EN cleared while LOL is set
      gbk_chan_config(amplitude, 6.0, jitter, 0.0, CHAN_PRBS31Q, 0);
      run_words(300);
      check_irq_bit(IRQ_LOL, 1'b1, "LOL in the second burst");
      write(ADDR_MON_CTRL, mon_ctrl(1'b0, 1'b0, 6, 1));
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS with EN clear");
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_PRBS31Q, 0);
      run_words(50);
    endtask
  endclass

  // ===========================================================================
  // Loss of lock from the CDR's LOCKED flag
  // ===========================================================================
  class gbk_mon_lol_cdr_test extends gbk_mon_base;
    localparam bit [31:0] CDR_ENABLE = 32'h0000_A40F;
    localparam int LOCK_CYCLES = 12000;
    localparam int POLL = 16;
    localparam real OUT_OF_RANGE_PPM = 2000.0;

    function new(gbk_env env);
      super.new(env);
    endfunction

    // Polls CDR_STATUS.LOCKED until it reads the wanted value
    task wait_locked(bit wanted, int limit, string what);
      bit [31:0] status;
      for (int i = 0; i < limit / POLL; i++) begin
        read(ADDR_CDR_STATUS, status);
        if (status[0] == wanted) begin
          $display("mon: %s: LOCKED read %b at cycle %0d", what, wanted, env.cycle);
          return;
        end
        env.wait_cycles(POLL);
      end
      env.log.error($sformatf("%s: LOCKED not %b after %0d cycles", what, wanted, limit));
    endtask

    // MON_STATUS.LOL against LOCKED, read between two CDR_STATUS reads that
    // agree. A lock window is far longer than the three reads.
    task check_lol(bit expected, string what);
      bit [31:0] first, status, second, top;
      for (int attempt = 0; attempt < 4; attempt++) begin
        read(ADDR_CDR_STATUS, first);
        read(ADDR_MON_STATUS, status);
        read(ADDR_STATUS, top);
        read(ADDR_CDR_STATUS, second);
        if (first[0] != second[0]) continue;
        env.log.checks += 2;
        if (status[1] !== expected || first[0] === expected)
          env.log.error($sformatf(
                        "%s: MON_STATUS.LOL %b with LOCKED %b, expected LOL %b",
                        what,
                        status[1],
                        first[0],
                        expected
                        ));
        if (top[4] !== status[1])
          env.log.error($sformatf("%s: STATUS.4 %b, MON_STATUS.LOL %b", what, top[4], status[1]));
        return;
      end
      env.log.error($sformatf("%s: LOCKED changed in every attempt", what));
    endtask

    task quiet();
      gbk_chan_config(amplitude, 0.5, jitter, 0.0, CHAN_PRBS31Q, 0);
    endtask

    task body();
      bit [31:0] status;
      start_channel(0.5, 0);
      write(ADDR_IRQ_ENABLE, 32'h40);
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 6, 1));

      // Acquisition from a quarter UI away; no lock seen yet, so no LOL
      write(ADDR_PI_CODE, 32'((pi_code + 32) % 128));
      write(ADDR_CDR_CTRL, CDR_ENABLE);
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS before the first lock");
      wait_locked(1'b1, LOCK_CYCLES, "first acquisition");
      run_words(500);
      check_lol(1'b0, "locked");
      check_irq_bit(IRQ_LOL, 1'b0, "LOL while locked");

      // Noise burst breaks the lock
      gbk_chan_config(amplitude, 6.0, jitter, 0.0, CHAN_PRBS31Q, 0);
      wait_locked(1'b0, LOCK_CYCLES, "noise burst");
      check_lol(1'b1, "noise burst");
      check_irq_bit(IRQ_LOL, 1'b1, "LOL in the noise burst");
      env.log.checks++;
      if (env.lane.irq !== 1'b1) env.log.error("o_irq low with IRQ_STATUS.LOL set and enabled");

      // Relock clears LOL, a cleared cause stays clear while locked
      quiet();
      wait_locked(1'b1, LOCK_CYCLES, "relock after the burst");
      run_words(500);
      check_lol(1'b0, "relocked after the burst");
      write(ADDR_IRQ_STATUS, 32'h40);
      run_words(500);
      check_irq_bit(IRQ_LOL, 1'b0, "LOL cleared while locked");

      // Frequency step beyond the loop's range, then back
      gbk_chan_config(amplitude, 0.5, jitter, OUT_OF_RANGE_PPM, CHAN_PRBS31Q, 0);
      wait_locked(1'b0, LOCK_CYCLES, "frequency step");
      check_lol(1'b1, "frequency step");
      check_irq_bit(IRQ_LOL, 1'b1, "LOL after the frequency step");
      run_words(3000);
      check_lol(1'b1, "frequency step held");
      quiet();
      write(ADDR_IRQ_STATUS, 32'h40);
      wait_locked(1'b1, LOCK_CYCLES, "relock after the frequency step");
      run_words(500);
      check_lol(1'b0, "relocked after the frequency step");

      // EN clear clears LOL and forgets the lock, so LOL stays clear until
      // the CDR has locked again
      gbk_chan_config(amplitude, 0.5, jitter, OUT_OF_RANGE_PPM, CHAN_PRBS31Q, 0);
      wait_locked(1'b0, LOCK_CYCLES, "second frequency step");
      check_lol(1'b1, "second frequency step");
      write(ADDR_MON_CTRL, mon_ctrl(1'b0, 1'b0, 6, 1));
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS with EN clear");
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b0, 6, 1));
      run_words(200);
      read(ADDR_CDR_STATUS, status);
      expect_read(ADDR_MON_STATUS, 32'h0, "MON_STATUS unlocked with no lock seen since EN");
      env.log.checks++;
      if (status[0]) env.log.error("CDR locked at the out-of-range frequency");
      quiet();
      wait_locked(1'b1, LOCK_CYCLES, "relock with EN set again");
      run_words(200);
      check_lol(1'b0, "relocked with EN set again");
      gbk_chan_config(amplitude, 6.0, jitter, 0.0, CHAN_PRBS31Q, 0);
      wait_locked(1'b0, LOCK_CYCLES, "last burst");
      check_lol(1'b1, "last burst");
      quiet();
      write(ADDR_CDR_CTRL, CDR_ENABLE & ~32'h1);
      run_words(50);
    endtask
  endclass

  // ===========================================================================
  // Hard and soft reset in traffic
  // ===========================================================================
  class gbk_mon_reset_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task expect_cleared(bit [31:0] ctrl, string what);
      expect_read(ADDR_MON_CTRL, ctrl, {what, ": MON_CTRL"});
      expect_read(ADDR_MON_MSE, 0, {what, ": MON_MSE"});
      for (int a = 0; a < 6; a++)
        expect_read(ADDR_MON_BITS_LO + 16'(4 * a), 0, {what, ": counter snapshot"});
      for (int i = 0; i < MON_HIST_ENTRIES; i += 5)
        expect_read(ADDR_MON_HIST + 16'(4 * i), 0, {what, ": histogram bin"});
    endtask

    task fill();
      longint done;
      ctrl_write(mon_ctrl(1'b1, 1'b1, 4, 3), done);
      wait_sync(100);
      run_words(200 + $urandom_range(100));
      ctrl_write(mon_ctrl(1'b1, 1'b1, 4, 3) | MON_SNAPSHOT, done);
      run_words($urandom_range(20));
    endtask

    task body();
      int rounds = 3;
      start_channel(1.5, 0);
      for (int round = 0; round < rounds; round++) begin
        // Hard reset with a read held through it
        fill();
        void'(env.apb.post(1'b0, ADDR_MON_STATUS, 0, 4'h0, 0));
        while (env.apb.phase != gbk_apb_agent::PHASE_SETUP) @(posedge env.lane.clk);
        env.reset_left = 1 + $urandom_range(4);
        env.apb.wait_all();
        expect_cleared(MON_CTRL_RESET, "after hard reset");
        start_channel(1.5, 0);

        // Hard reset with a setup phase in the first cycle after it
        fill();
        env.apb.hold_in_reset = 1'b1;
        env.reset_left = 1 + $urandom_range(4);
        @(posedge env.lane.clk);
        post_read(ADDR_MON_BITS_LO, 0);
        env.apb.wait_all();
        env.apb.hold_in_reset = 1'b0;
        expect_cleared(MON_CTRL_RESET, "after hard reset");
        start_channel(1.5, 0);

        // Soft reset keeps MON_CTRL and clears the rest
        fill();
        write(ADDR_CTRL, 32'h1);
        post_read(ADDR_MON_STATUS);
        env.wait_cycles($urandom_range(cfg.latency + 4));
        env.adc.force_valid = 0;
        void'(env.post_soft_release(ADDR_MON_STATUS));
        env.apb.wait_all();
        env.wait_cycles(cfg.latency + 4);
        expect_cleared(mon_ctrl(1'b1, 1'b1, 4, 3), "after soft reset");
        env.adc.force_valid = -1;
        run_words(50);
        read_histograms();
      end
    endtask
  endclass

  // ===========================================================================
  // Random settings, sets, strobes and resets against the model
  // ===========================================================================
  class gbk_mon_random_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit [31:0] random_ctrl();
      bit [31:0] value = mon_ctrl(
          $urandom_range(
              4
          ) != 0,
          $urandom_range(
              4
          ) != 0,
          $urandom_range(
              7
          ) == 0 ? $urandom_range(
              15
          ) : $urandom_range(
              5
          ),
          $urandom_range(
              7
          ) == 0 ? $urandom_range(
              15
          ) : $urandom_range(
              6)
      );
      if ($urandom_range(3) == 0) value |= MON_SNAPSHOT;
      if ($urandom_range(5) == 0) value |= MON_CLEAR;
      return value;
    endfunction

    function bit [15:0] random_mon_address();
      case ($urandom_range(
          4
      ))
        0:       return ADDR_MON_HIST + 16'(4 * $urandom_range(MON_HIST_ENTRIES - 1));
        1:       return ADDR_MON_CTRL + 16'(4 * $urandom_range(9));
        2:       return ADDR_IRQ_STATUS;
        3:       return ADDR_STATUS;
        default: return ADDR_MON_MSE + 16'(4 * $urandom_range(1));
      endcase
    endfunction

    task body();
      int        steps = cfg.words / 25;
      bit [31:0] quiet_mse;
      start_channel(1.5, 0);
      write(ADDR_IRQ_ENABLE, 32'h1C0);
      write(ADDR_MON_CTRL, mon_ctrl(1'b1, 1'b1, 4, 2));
      run_words(200);
      read(ADDR_MON_MSE, quiet_mse);

      for (int step = 0; step < steps; step++) begin
        int choice = $urandom_range(99);
        env.adc.gap_pct = $urandom_range(3) == 0 ? 20 : 2;
        env.adc.gap_max = 1 + $urandom_range(6);
        if ($urandom_range(5) == 0) env.adc.source = SRC_UNIFORM;
        else env.adc.source = SRC_CHANNEL;

        if (choice < 25) begin
          // Another set, or back to the channel's own
          if ($urandom_range(1)) begin
            gbk_coef_set set = random_set();
            post_set(set, 5'($urandom_range(31)), $urandom_range(1) ? 0 : -1);
            post_write(ADDR_COMMIT, 32'($urandom_range(31)), 4'hF, $urandom_range(2));
          end else begin
            start_channel(0.5 + 0.5 * $urandom_range(4), env.adc.gap_pct);
          end
        end else if (choice < 60) begin
          post_write(ADDR_MON_CTRL, random_ctrl(), 4'($urandom | 1), $urandom_range(2));
          if ($urandom_range(3) == 0)
            post_write(ADDR_MON_LOL, quiet_mse * (1 + $urandom_range(6)), 4'hF, $urandom_range(2));
        end else if (choice < 85) begin
          repeat (1 + $urandom_range(8)) post_read(random_mon_address(), $urandom_range(2));
          if ($urandom_range(3) == 0) post_write(ADDR_IRQ_STATUS, 32'h1C0, 4'hF, 0);
        end else if (choice < 92) begin
          longint set_done;
          env.write_soft_reset(1'b1, set_done);
          env.wait_until(env.soft_reset_turn(set_done));
          post_read(random_mon_address(), 0);
          env.wait_cycles($urandom_range(20));
          void'(env.post_soft_release(random_mon_address()));
        end else if (choice < 95) begin
          env.apb.hold_in_reset = 1'b1;
          env.reset_left = 1 + $urandom_range(3);
          @(posedge env.lane.clk);
          post_read(random_mon_address(), 0);
          env.apb.wait_all();
          env.apb.hold_in_reset = 1'b0;
          write(ADDR_IRQ_ENABLE, 32'h1C0);
          start_channel(1.5, env.adc.gap_pct);
          write(ADDR_MON_CTRL, random_ctrl());
        end
        env.apb.wait_all();
        run_words(5 + $urandom_range(40));
      end
      read_histograms();
      for (int a = 0; a < 10; a++) post_read(ADDR_MON_CTRL + 16'(4 * a));
      env.apb.wait_all();
    endtask
  endclass

  // ===========================================================================
  // Build without the monitor
  // ===========================================================================
  class gbk_mon_absent_test extends gbk_mon_base;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      longint done;
      start_channel(1.5, 5);
      write(ADDR_MON_LOL, 32'h0);
      ctrl_write(32'hFFFF_FFFF, done);
      run_words(cfg.words);
      ctrl_write(32'hFFFF_FFFF, done);
      for (int a = 0; a <= 9; a++)
        expect_read(ADDR_MON_CTRL + 16'(4 * a), 0, "monitor register of the build without it");
      for (int i = 0; i < MON_HIST_ENTRIES; i++)
        expect_read(ADDR_MON_HIST + 16'(4 * i), 0, "histogram bin of the build without it");
      expect_read(ADDR_STATUS, 0, "STATUS of the build without the monitor");
      check_irq_bit(IRQ_LOL, 1'b0, "LOL without the monitor");
      check_irq_bit(IRQ_PRBS_ERR, 1'b0, "PRBS_ERR without the monitor");
      check_irq_bit(IRQ_MON_SAT, 1'b0, "MON_SAT without the monitor");
    endtask
  endclass

  // ===========================================================================
  // EN cleared inside an MSE window and set again, against an independent
  // count of the words that reach the statistics
  // ===========================================================================
  // Words flow in every cycle, so a window opened by an EN write completing
  // in cycle r closes at the end of cycles r + k 2^MSE_LOG2. Each round clears
  // EN so that it first reads clear in cycle `offset` of a window (1 is the
  // cycle of its first word, 2^MSE_LOG2 the cycle of its close), keeps it
  // clear for `span` cycles and sets it again.
  class gbk_mon_en_window_test extends gbk_mon_base;
    localparam int STAT_DELAY = 14;
    localparam int MARGIN = 3;
    localparam int LOG2_SIZES[4] = '{0, 2, 4, 6};
    localparam int SPANS[4] = '{2, 3, 8, 0};
    localparam int SPAN_WITH_READS = 6;
    localparam real NOISE_LSB = 2.0;

    // Statistics as the bus writes and the offered words predict them
    bit     [31:0] ctrl;
    bit            en_before;
    longint        clear_cycle;
    longint        binned_words;
    int            window_words;
    int            closes;
    bit            lol;
    bit            offered_at[longint];
    int            closes_at[longint];
    bit            lol_at[longint];
    int            abandoned_at[longint];

    // MON_MSE by the number of closes before it, and what was compared
    bit     [31:0] mse_of_epoch[int];
    int            epoch_matches;
    int            lol_set_checked;
    int            lol_clear_checked;
    longint        total_berr;
    int            rounds_in_window;

    function new(gbk_env env);
      super.new(env);
      ctrl        = MON_CTRL_RESET;
      clear_cycle = -1;
    endfunction

    // -------------------------------------------------------------------------
    // Prediction, one cycle at a time
    // -------------------------------------------------------------------------
    task track_loop();
      forever begin
        @(negedge env.lane.clk);
        if (env.cycle > 0) track(env.last);
      end
    endtask

    // MON_LOL is zero, so every close with a nonzero sum sets LOL. The CDR
    // is never enabled, so LOCKED adds nothing.
    function void track(cycle_sample_t s);
      longint c = s.cycle;
      bit     en = ctrl[0];
      bit     arrives;
      offered_at[c] = s.rst_n === 1'b1 && s.adc_valid === 1'b1;
      arrives = en && offered_at.exists(c - STAT_DELAY) && offered_at[c-STAT_DELAY];
      if (c == clear_cycle) binned_words = 0;
      if (arrives) binned_words++;
      if (en && arrives) begin
        window_words++;
        if (window_words >= 1 << ctrl[11:8]) begin
          closes++;
          window_words = 0;
          lol          = 1'b1;
        end
      end else if (!en) begin
        if (en_before) abandoned_at[c] = window_words;
        window_words = 0;
        lol          = 1'b0;
      end
      en_before    = en;
      closes_at[c] = closes;
      lol_at[c]    = lol;

      // A MON_CTRL write of this cycle is in force from the next
      if (s.rst_n === 1'b1 && s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 &&
          s.pwrite === 1'b1 && s.paddr == ADDR_MON_CTRL) begin
        for (int b = 0; b < 4; b++) if (s.pstrb[b]) ctrl[8*b+:8] = s.pwdata[8*b+:8];
        if (s.pstrb[0] && s.pwdata[3]) clear_cycle = c + 1;
      end
    endfunction

    // Number of closes, or -1 when one falls near the read
    function int steady_closes(longint done);
      for (longint c = done - MARGIN; c <= done; c++)
      if (!closes_at.exists(c) || closes_at[c] != closes_at[done-MARGIN]) return -1;
      return closes_at[done-MARGIN];
    endfunction

    function int steady_lol(longint done);
      for (longint c = done - MARGIN; c <= done; c++)
      if (!lol_at.exists(c) || lol_at[c] != lol_at[done-MARGIN]) return -1;
      return int'(lol_at[done-MARGIN]);
    endfunction

    // -------------------------------------------------------------------------
    // Checks without the model
    // -------------------------------------------------------------------------
    // MON_MSE changes only at a close, so two reads between the same closes
    // must agree, and it is nonzero once a window has closed
    function void check_mse(gbk_apb_item item, string what);
      int epoch = steady_closes(item.done_cycle);
      env.log.checks++;
      if (!cfg.has_monitor) begin
        if (item.rdata != 0)
          env.log.error($sformatf("%s: MON_MSE %h without the monitor", what, item.rdata));
        return;
      end
      if (epoch < 0) return;
      if (epoch > 0 && item.rdata == 0)
        env.log.error($sformatf("%s: MON_MSE zero after %0d closed windows", what, epoch));
      if (mse_of_epoch.exists(epoch)) begin
        epoch_matches++;
        if (item.rdata != mse_of_epoch[epoch])
          env.log.error($sformatf(
                        "%s: MON_MSE %h at cycle %0d, %h earlier with no window closed between",
                        what,
                        item.rdata,
                        item.done_cycle,
                        mse_of_epoch[epoch]
                        ));
      end else begin
        mse_of_epoch[epoch] = item.rdata;
      end
    endfunction

    // The checker stays synchronized, and LOL follows the closes and EN
    function void check_status(gbk_apb_item item, string what);
      int lol_expected = steady_lol(item.done_cycle);
      bit [31:0] expected;
      env.log.checks++;
      if (!cfg.has_monitor) begin
        if (item.rdata != 0)
          env.log.error($sformatf("%s: MON_STATUS %h without the monitor", what, item.rdata));
        return;
      end
      if (item.rdata[0] !== 1'b1)
        env.log.error($sformatf(
                      "%s: PRBS checker not synchronized at cycle %0d", what, item.done_cycle));
      if (lol_expected < 0) return;
      if (lol_expected) lol_set_checked++;
      else lol_clear_checked++;
      expected = {30'd0, 1'(lol_expected), 1'b1};
      if (item.rdata !== expected)
        env.log.error($sformatf(
                      "%s: MON_STATUS %h at cycle %0d, predicted %h",
                      what,
                      item.rdata,
                      item.done_cycle,
                      expected
                      ));
    endfunction

    task read_mse(string what, int idle = -1);
      gbk_apb_item item = env.apb.post(1'b0, ADDR_MON_MSE, 0, 4'h0, idle);
      env.apb.wait_done(item);
      check_mse(item, what);
    endtask

    task read_status(string what, int idle = -1);
      gbk_apb_item item = env.apb.post(1'b0, ADDR_MON_STATUS, 0, 4'h0, idle);
      env.apb.wait_done(item);
      check_status(item, what);
    endtask

    // Every bin with EN clear: S symbols for every word binned since CLEAR
    task check_bins(string what);
      gbk_apb_item entries[MON_HIST_ENTRIES];
      longint total = 0;
      longint level_total[LEVELS];
      for (int i = 0; i < MON_HIST_ENTRIES; i++)
        entries[i] = env.apb.post(1'b0, ADDR_MON_HIST + 16'(4 * i));
      env.apb.wait_all();
      foreach (level_total[l]) level_total[l] = 0;
      for (int i = 0; i < MON_HIST_ENTRIES; i++) begin
        total += entries[i].rdata;
        level_total[i/MON_HIST_BINS] += entries[i].rdata;
      end
      env.log.checks++;
      if (total != (cfg.has_monitor ? cfg.symbols * binned_words : 0))
        env.log.error(
            $sformatf(
            "%s: %0d symbols in the bins, %0d words binned since CLEAR", what, total, binned_words
            ));
      if (!cfg.has_monitor) return;
      env.log.checks++;
      if (binned_words == 0) env.log.error($sformatf("%s: no word binned", what));
      foreach (level_total[l]) begin
        env.log.checks++;
        if (level_total[l] == 0)
          env.log.error($sformatf("%s: every bin of level %0d empty", what, l));
      end
    endtask

    // Counter snapshot against the channel's own count
    task check_counters(longint first, longint snap_cycle, string what);
      longint bits, berr, serr, exp_bits, exp_berr, exp_serr;
      read_snapshot(bits, berr, serr);
      sum_range(first - 2, snap_cycle - 3, exp_bits, exp_berr, exp_serr);
      if (!cfg.has_monitor) begin
        exp_bits = 0;
        exp_berr = 0;
        exp_serr = 0;
      end
      total_berr += exp_berr;
      env.log.checks += 4;
      if (bits != exp_bits || berr != exp_berr || serr != exp_serr)
        env.log.error($sformatf(
                      "%s: snapshot bits %0d berr %0d serr %0d, channel count %0d %0d %0d",
                      what,
                      bits,
                      berr,
                      serr,
                      exp_bits,
                      exp_berr,
                      exp_serr
                      ));
      if (cfg.has_monitor && bits == 0) env.log.error($sformatf("%s: no bit counted", what));
    endtask

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    task next_cycle();
      @(posedge env.lane.clk);
      #1;
    endtask

    // Posts a write set up in cycle `setup`, so that it completes in the next
    function gbk_apb_item post_at(longint setup, bit [31:0] value);
      if (env.cycle != setup)
        env.log.error($sformatf("MON_CTRL write due in cycle %0d set up at %0d", setup, env.cycle));
      return env.apb.post(1'b1, ADDR_MON_CTRL, value, 4'hF, 0);
    endfunction

    task round(int index, int mse_log2, int offset, int span);
      int           size = 1 << mse_log2;
      bit    [31:0] on = mon_ctrl(1'b1, 1'b1, mse_log2, index % 4);
      bit    [31:0] off = mon_ctrl(1'b0, 1'b1, mse_log2, index % 4);
      int           in_window = (offset - 1) % size;
      string        what;
      longint start, base, setup, enabled, snap;
      gbk_apb_item clear, set, mse, status;

      what = $sformatf("window of %0d, EN clear from cycle %0d for %0d", size, offset, span);

      // A window opens with the bins and counters cleared, and runs for two
      // windows at least
      ctrl_write(on | MON_CLEAR, start, 0);
      while (env.cycle < start + 2 * size + 4) next_cycle();
      read_mse({what, ", before"}, 0);
      read_status({what, ", before"}, 0);

      // EN clear, the reads while it is clear, EN set again
      env.apb.wait_all();
      base  = start + size * ((env.cycle + 4 - start + size - 1) / size);
      setup = base + offset - 2;
      while (env.cycle < setup) next_cycle();
      clear = post_at(setup, off);
      if (span >= SPAN_WITH_READS) begin
        mse    = env.apb.post(1'b0, ADDR_MON_MSE, 0, 4'h0, 0);
        status = env.apb.post(1'b0, ADDR_MON_STATUS, 0, 4'h0, 0);
        set    = env.apb.post(1'b1, ADDR_MON_CTRL, on, 4'hF, span - SPAN_WITH_READS);
      end else begin
        set = env.apb.post(1'b1, ADDR_MON_CTRL, on, 4'hF, span - 2);
      end
      env.apb.wait_all();
      enabled = set.done_cycle;
      env.log.checks += 2;
      if (clear.done_cycle != base + offset - 1 || enabled != clear.done_cycle + span)
        env.log.error($sformatf(
                      "%s: EN written clear in cycle %0d and set in %0d, window closed in %0d",
                      what,
                      clear.done_cycle,
                      enabled,
                      base
                      ));
      if (!abandoned_at.exists(base + offset) || abandoned_at[base+offset] != in_window)
        env.log.error($sformatf(
                      "%s: predicted window not at %0d words when EN cleared", what, in_window));
      if (in_window > 0) rounds_in_window++;
      if (span >= SPAN_WITH_READS) begin
        check_mse(mse, {what, ", EN clear"});
        check_status(status, {what, ", EN clear"});
      end
      $display("mon: %s: EN clear in cycles %0d to %0d with %0d words of the window in", what,
               clear.done_cycle + 1, enabled, in_window);

      // Before and after the first close of the new window, then later
      read_status({what, ", EN set again"}, 0);
      read_mse({what, ", EN set again"}, 0);
      while (env.cycle < enabled + size + MARGIN - 1) next_cycle();
      read_mse({what, ", first window after EN"}, 0);
      read_status({what, ", first window after EN"}, 0);
      env.wait_cycles(3 * size + 20);
      read_mse({what, ", later windows"});
      read_status({what, ", later windows"});
      check_irq_bit(IRQ_LOL, cfg.has_monitor != 0, {what, ", LOL"});
      write(ADDR_IRQ_STATUS, 32'h1C0);

      // EN clear holds the bins, then every read against the prediction
      ctrl_write(off | MON_SNAPSHOT, snap, 0);
      env.wait_cycles(MARGIN + 1);
      check_bins(what);
      read_mse({what, ", end"});
      read_status({what, ", end"});
      check_counters(start, snap, what);
    endtask

    task body();
      longint done;
      int     index = 0;
      start_channel(NOISE_LSB, 0);
      fork
        track_loop();
      join_none
      write(ADDR_MON_LOL, 32'h0);
      write(ADDR_IRQ_ENABLE, 32'h40);
      ctrl_write(mon_ctrl(1'b0, 1'b1, 0, 0), done);
      run_words(40);
      if (cfg.has_monitor) wait_sync(100);

      for (int s = 0; s < 4; s++) begin
        int size = 1 << LOG2_SIZES[s];
        int offsets[6] = '{1, 2, size / 2 + 1, size - 1, size, size + 1};
        bit taken[int];
        foreach (offsets[k]) begin
          int span = SPANS[index%4] > 0 ? SPANS[index%4] : 2 * size + 3;
          if (offsets[k] < 1 || taken.exists(offsets[k])) continue;
          taken[offsets[k]] = 1'b1;
          round(index, LOG2_SIZES[s], offsets[k], span);
          index++;
        end
      end

      // The comparisons above must have met each case
      if (!cfg.has_monitor) return;
      env.log.checks += 5;
      if (epoch_matches == 0) env.log.error("no two MON_MSE reads between the same closes");
      if (lol_set_checked == 0) env.log.error("MON_STATUS.LOL never checked while set");
      if (lol_clear_checked == 0) env.log.error("MON_STATUS.LOL never checked while clear");
      if (rounds_in_window == 0) env.log.error("EN never cleared with words in the window");
      if (total_berr == 0) env.log.error("no bit error in the run, raise the noise");
      $display("mon: %0d rounds, %0d with words in the window, %0d MON_MSE reads matched",
               index, rounds_in_window, epoch_matches);
      $display("mon: LOL read %0d times set and %0d times clear, %0d bit errors",
               lol_set_checked, lol_clear_checked, total_berr);
    endtask
  endclass

  // ===========================================================================
  // Sequencer: timeouts, skip bits, settled phases and resets in a sequence
  // ===========================================================================
  class gbk_seq_test extends gbk_mon_base;
    localparam bit [31:0] SEQ_START = 32'h1;
    localparam bit [31:0] SEQ_STOP = 32'h2;
    localparam int SEQ_BUSY_BIT = 3;
    localparam int SEQ_DONE_BIT = 4;
    localparam bit [31:0] HOLD_FLOOR = 32'hFF;

    // Reset values, and ADAPT_CTRL as the FFE phase alone drives it: EN set,
    // FFE and level loops free, DFE and alpha frozen
    localparam bit [31:0] CAL_CTRL_RESET = 32'h10;
    localparam bit [31:0] CDR_CTRL_RESET = 32'hA40E;
    localparam bit [31:0] ADAPT_CTRL_RESET = 32'h640;
    localparam bit [31:0] ADAPT_CTRL_FFE = 32'h1E41;
    localparam bit [31:0] ADAPT_CTRL_NONE = 32'h3F40;

    function new(gbk_env env);
      super.new(env);
    endfunction

    function bit [31:0] seq_ctrl(bit [6:0] skip, bit stop, bit start);
      return {17'd0, skip, 6'd0, stop, start};
    endfunction

    // Polls SEQ_STATUS until BUSY clears
    task wait_idle(int limit, output bit [31:0] status);
      for (int i = 0; i < limit; i++) begin
        read(ADDR_SEQ_STATUS, status);
        if (!status[SEQ_BUSY_BIT]) return;
        env.wait_cycles(20);
      end
      env.log.error($sformatf("sequencer still busy after %0d reads", limit));
    endtask

    task expect_status(bit [31:0] expected, string what);
      expect_read(ADDR_SEQ_STATUS, expected, what);
    endtask

    function bit [31:0] seq_status(int phase, bit busy, bit done, bit [6:0] completed,
                                   bit [6:0] timed_out);
      return {9'd0, timed_out, 1'b0, completed, 3'd0, done, busy, 3'(phase)};
    endfunction

    task set_timeouts(int cycles);
      for (int p = 0; p < SEQ_PHASES; p++) post_write(ADDR_SEQ_TIMEOUT + 16'(4 * p), cycles);
      env.apb.wait_all();
    endtask

    task body();
      bit [31:0] status, value;
      bit [6:0] skip_last = cfg.has_mlse ? 7'h00 : 7'h40;
      start_channel(0.5, 0);
      write(ADDR_IRQ_ENABLE, 32'h30);
      set_timeouts(300);

      // Only the FFE phase runs, and a floor above S-1 holds back every update
      write(ADDR_ADAPT_FLOOR, HOLD_FLOOR);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b1, 1'b1));
      read(ADDR_SEQ_STATUS, status);
      env.log.checks++;
      if (!status[SEQ_BUSY_BIT]) env.log.error("SEQ_STATUS.BUSY clear after START");
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b1, 1'b1));
      write(ADDR_ADAPT_CTRL, 32'h640);
      wait_idle(100, status);
      expect_status(seq_status(4, 0, 0, 0, 7'h10), "stop on timeout");
      check_irq_bit(IRQ_SEQ_TIMEOUT, 1'b1, "SEQ_TIMEOUT after stop");
      check_irq_bit(IRQ_SEQ_DONE, 1'b0, "SEQ_DONE after stop");
      expect_read(ADDR_ADAPT_CTRL, ADAPT_CTRL_FFE,
                  "ADAPT_CTRL left as the stopped FFE phase drove it");
      expect_read(ADDR_CAL_CTRL, CAL_CTRL_RESET, "CAL_CTRL with the calibration phases skipped");
      expect_read(ADDR_CDR_CTRL, CDR_CTRL_RESET, "CDR_CTRL with the skew and CDR phases skipped");
      expect_read(ADDR_STATUS, 32'h0, "STATUS after stop");

      // The same with the sequence going on
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
      write(ADDR_IRQ_STATUS, 32'h30);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b0, 1'b1));
      wait_idle(100, status);
      expect_status(seq_status(6, 0, 1, 0, 7'h10), "go on after timeout");
      check_irq_bit(IRQ_SEQ_TIMEOUT, 1'b1, "SEQ_TIMEOUT going on");
      check_irq_bit(IRQ_SEQ_DONE, 1'b1, "SEQ_DONE going on");
      expect_read(ADDR_STATUS, 32'h4, "STATUS.DONE");

      // Calibration phases with short timeouts, then every phase skipped
      write(ADDR_IRQ_STATUS, 32'h30);
      set_timeouts(200);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h78 | skip_last, 1'b0, 1'b1));
      wait_idle(100, status);
      env.log.checks++;
      if (status[SEQ_DONE_BIT] !== 1'b1 || status[22:16] & 7'h78)
        env.log.error($sformatf("calibration phases: SEQ_STATUS %h", status));
      read(ADDR_CAL_CTRL, value);
      env.log.checks++;
      if (value[2:0] !== 3'b111) env.log.error($sformatf("CAL_CTRL %h after the sequence", value));
      expect_read(ADDR_CDR_CTRL, CDR_CTRL_RESET | 1, "CDR_CTRL.EN left set by the skew phase");
      write(ADDR_CAL_CTRL, CAL_CTRL_RESET);
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h7F, 1'b0, 1'b1));
      env.wait_cycles(12);
      expect_status(seq_status(6, 0, 1, 0, 0), "every phase skipped");

      // The FFE phase settles once the floor lets updates through
      write(ADDR_ADAPT_FLOOR, 32'h2);
      set_timeouts(24'h00FFFF);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b1, 1'b1));
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
      wait_idle(4000, status);
      expect_status(seq_status(6, 0, 1, 7'h10, 0), "FFE phase settled");
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
      write(ADDR_ADAPT_FLOOR, HOLD_FLOOR);

      // The MLSE phase alone: its first cycle switches the MLSE decisions on
      // with a commit of the MODE group, which a build without the MLSE
      // never makes
      read(ADDR_SET_ID, value);
      set_timeouts(300);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h3F, 1'b0, 1'b1));
      wait_idle(100, status);
      expect_read(ADDR_MODE, cfg.has_mlse ? 32'h2 : 32'h0, "MODE after the MLSE phase");
      expect_read(ADDR_ACT_MODE, cfg.has_mlse ? 32'h2 : 32'h0, "ACT_MODE after the MLSE phase");
      expect_read(ADDR_SET_ID, cfg.has_mlse ? (value + 1) % 32 : value,
                  "SET_ID after the MLSE phase");
      expect_read(ADDR_ADAPT_CTRL, cfg.has_mlse ? 32'h2F41 : ADAPT_CTRL_NONE,
                  "ADAPT_CTRL after the MLSE phase");
      write(ADDR_MODE, 32'h0);
      write(ADDR_COMMIT, 32'h10);
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);

      // SKIP and SEQ_TIMEOUT are read in every cycle: a SKIP bit set for the
      // phase in force ends it with no status and drives ADAPT_CTRL.EN clear,
      // and a timeout lowered below the cycles spent ends it at once
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b0, 1'b1));
      env.wait_cycles(200 + $urandom_range(100));
      expect_read(ADDR_ADAPT_CTRL, ADAPT_CTRL_FFE, "ADAPT_CTRL driven in the FFE phase");
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h7F, 1'b0, 1'b0));
      env.wait_cycles(8);
      expect_status(seq_status(6, 0, 1, 0, 0), "FFE phase skipped while in force");
      expect_read(ADDR_ADAPT_CTRL, ADAPT_CTRL_NONE,
                  "ADAPT_CTRL with every adaptation phase skipped");
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h6F, 1'b1, 1'b1));
      env.wait_cycles(200 + $urandom_range(100));
      write(ADDR_SEQ_TIMEOUT + 16'(4 * 4), 32'd100);
      env.wait_cycles(4);
      expect_status(seq_status(4, 0, 0, 0, 7'h10), "FFE timeout lowered in the phase");
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);

      // CDR lock phase from a quarter UI away: settles once the CDR reports
      // SETTLED, then the FFE phase times out and the sequence goes on
      write(ADDR_IRQ_STATUS, 32'h30);
      set_timeouts(300);
      write(ADDR_SEQ_TIMEOUT + 16'(4 * 3), 32'd12000);
      write(ADDR_PI_CODE, 32'((pi_code + 32) % 128));
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h67, 1'b0, 1'b1));
      env.wait_cycles(6);
      expect_read(ADDR_CDR_CTRL, 32'hA40F, "CDR_CTRL.EN driven in the CDR phase");
      wait_idle(1000, status);
      expect_status(seq_status(6, 0, 1, 7'h08, 7'h10), "CDR phase settled");
      expect_read(ADDR_CDR_CTRL, 32'hA40F, "CDR_CTRL.EN left set by the sequence");
      read(ADDR_CDR_STATUS, value);
      env.log.checks++;
      if (!value[0]) env.log.error("CDR_STATUS.LOCKED clear after the CDR phase settled");
      check_irq_bit(IRQ_SEQ_DONE, 1'b1, "SEQ_DONE after the CDR phase");

      // A CDR phase shorter than one lock window times out and stops
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
      write(ADDR_IRQ_STATUS, 32'h30);
      write(ADDR_PI_CODE, 32'((pi_code + 32) % 128));
      write(ADDR_SEQ_TIMEOUT + 16'(4 * 3), 32'd40);
      write(ADDR_SEQ_CTRL, seq_ctrl(7'h07, 1'b1, 1'b1));
      wait_idle(100, status);
      expect_status(seq_status(3, 0, 0, 0, 7'h08), "CDR phase timed out");
      check_irq_bit(IRQ_SEQ_TIMEOUT, 1'b1, "SEQ_TIMEOUT of the CDR phase");
      check_irq_bit(IRQ_SEQ_DONE, 1'b0, "SEQ_DONE of the stopped CDR phase");
      expect_read(ADDR_CDR_CTRL, 32'hA40F, "CDR_CTRL.EN left set by the stopped sequence");
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
      write(ADDR_PI_CODE, 32'(pi_code));

      // Soft reset in mid-sequence, the CDR phase included, a read in the
      // first cycle after it, and a START during the soft reset that has no
      // effect
      for (int round = 0; round < 4; round++) begin
        set_timeouts(50 + $urandom_range(150));
        write(ADDR_PI_CODE, 32'((pi_code + 32) % 128));
        write(ADDR_SEQ_CTRL, seq_ctrl(skip_last, 1'b0, 1'b1));
        env.wait_cycles($urandom_range(600));
        read(ADDR_SEQ_STATUS, status);
        $display("seq: soft reset in phase %0d, SEQ_STATUS %h", status[2:0], status);
        write(ADDR_CTRL, 32'h1);
        post_read(ADDR_SEQ_STATUS);
        post_write(ADDR_SEQ_CTRL, seq_ctrl(7'h08, 1'b0, 1'b1));
        env.wait_cycles($urandom_range(10));
        void'(env.post_soft_release(ADDR_SEQ_STATUS));
        env.apb.wait_all();
        expect_status(0, "after soft reset in a sequence");
        post_read(ADDR_CAL_CTRL);
        post_read(ADDR_CDR_CTRL);
        post_read(ADDR_ADAPT_CTRL);
        write(ADDR_CAL_CTRL, CAL_CTRL_RESET);
        write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
        write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
        write(ADDR_MODE, 32'h0);
        write(ADDR_COMMIT, 32'h10);
        run_words(100);
      end

      // Hard reset in mid-sequence, with a read held through it in even
      // rounds and a START setup phase in the first cycle after it in odd
      // ones
      for (int round = 0; round < 4; round++) begin
        set_timeouts(50 + $urandom_range(150));
        write(ADDR_PI_CODE, 32'((pi_code + 32) % 128));
        write(ADDR_SEQ_CTRL, seq_ctrl(skip_last, 1'b0, 1'b1));
        env.wait_cycles($urandom_range(600));
        read(ADDR_SEQ_STATUS, status);
        $display("seq: hard reset in phase %0d, SEQ_STATUS %h", status[2:0], status);
        if (round % 2 == 0) begin
          void'(env.apb.post(1'b0, ADDR_SEQ_STATUS, 0, 4'h0, 0));
          while (env.apb.phase != gbk_apb_agent::PHASE_SETUP) @(posedge env.lane.clk);
          env.reset_left = 1 + $urandom_range(3);
          env.apb.wait_all();
        end else begin
          env.apb.hold_in_reset = 1'b1;
          env.reset_left = 1 + $urandom_range(3);
          @(posedge env.lane.clk);
          post_write(ADDR_SEQ_CTRL, seq_ctrl(7'h7F, 1'b0, 1'b1), 4'hF, 0);
          env.apb.wait_all();
          env.apb.hold_in_reset = 1'b0;
          env.wait_cycles(10);
          expect_status(seq_status(6, 0, 1, 0, 0), "START in the first cycle after hard reset");
          expect_read(ADDR_CDR_CTRL, CDR_CTRL_RESET, "CDR_CTRL after hard reset");
          write(ADDR_SEQ_CTRL, 32'h0);
        end
        expect_status(round % 2 ? seq_status(6, 0, 1, 0, 0) : 0, "after hard reset in a sequence");
        expect_read(ADDR_SEQ_CTRL, 0, "SEQ_CTRL after hard reset");
        expect_read(ADDR_CAL_CTRL, CAL_CTRL_RESET, "CAL_CTRL after hard reset");
        expect_read(ADDR_SEQ_TIMEOUT, 32'h001E00, "SEQ_TIMEOUT[0] after hard reset");
        expect_read(ADDR_ACT_MODE, 32'h0, "ACT_MODE after hard reset");
        start_channel(0.5, 0);
        write(ADDR_IRQ_ENABLE, 32'h30);
      end
    endtask
  endclass

  // ===========================================================================
  // Gain enable clear for one cycle by a START
  // ===========================================================================
  class gbk_seq_gain_gap_test extends gbk_seq_test;
    localparam bit [31:0] CAL_OFS_GAIN = 32'h13;
    localparam bit [31:0] CAL_OFS = 32'h11;
    localparam int GAIN_EN_BIT = 1;
    localparam int COMPLETED_0_BIT = 8;
    localparam int TIMED_OUT_0_BIT = 16;
    localparam bit [6:0] SKIP_AFTER_GAIN = 7'h7C;
    localparam int GAIN_PHASE_CYCLES = 4000;
    localparam int UPDATE_DELAY = 7;
    localparam int ROUNDS = 4;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task sync();
      @(posedge env.lane.clk);
      #1;
    endtask

    // Cycle in which the model's running window became full
    task window_full(output longint full);
      int left = gbk_ref_cal_window_left();
      full = -1;
      repeat (1 << 14) begin
        sync();
        if (left >= 0 && gbk_ref_cal_window_left() < 0) begin
          full = env.cycle - 1;
          return;
        end
        left = gbk_ref_cal_window_left();
      end
      env.log.error("no calibration window became full");
    endtask

    task body();
      bit          [31:0] status;
      longint             full;
      int                 target;
      gbk_apb_item        clear;
      gbk_apb_item        set;
      gbk_apb_item        start;
      gbk_apb_item        in_gap;
      gbk_apb_item        after_gap;

      // Gain errors large enough that one update moves a gain trim
      start_channel(0.5, 0);
      for (int k = 0; k < cfg.interleaves; k++)
        gbk_chan_set_error(k, 0.0, k % 2 ? 0.05 : -0.05, 0.0);

      // Phase 0 ends in its first cycle, settled or timed out, so the
      // sequence clears GAIN_EN for exactly one cycle
      write(ADDR_SEQ_TIMEOUT, 32'h0);
      write(ADDR_SEQ_TIMEOUT + 16'd4, 32'(GAIN_PHASE_CYCLES));
      write(ADDR_CAL_CTRL, CAL_OFS_GAIN);

      // The pass updates one interleave a cycle. A target away from both ends
      // keeps cycle t+3 inside the pass if `full` is a cycle or two off.
      for (int round = 0; round < ROUNDS; round++) begin
        target = 2 + $urandom_range(cfg.interleaves - 5);
        window_full(full);
        if (full < 0) return;

        // CAL_CTRL clear in cycle t-4 and set in t-2, START in t, with the
        // gain update of interleave `target` in cycle t+3
        while (env.cycle < full + target - 1) sync();
        clear = env.apb.post(1'b1, ADDR_CAL_CTRL, CAL_OFS, 4'hF, 0);
        set = env.apb.post(1'b1, ADDR_CAL_CTRL, CAL_OFS_GAIN, 4'hF, 0);
        start = env.apb.post(1'b1, ADDR_SEQ_CTRL, seq_ctrl(SKIP_AFTER_GAIN, 1'b0, 1'b1), 4'hF, 0);
        in_gap = env.apb.post(1'b0, ADDR_CAL_CTRL, 0, 4'h0, 1);
        after_gap = env.apb.post(1'b0, ADDR_CAL_CTRL, 0, 4'h0, 0);
        env.apb.wait_all();

        // Placement and the gap as read back
        env.log.checks++;
        if (clear.done_cycle != full + target || set.done_cycle != clear.done_cycle + 2 ||
            start.done_cycle != set.done_cycle + 2 || in_gap.done_cycle != start.done_cycle + 3 ||
            after_gap.done_cycle != in_gap.done_cycle + 2)
          env.log.error($sformatf(
                        "round %0d: writes in cycles %0d %0d %0d and reads in %0d %0d, window full in %0d",
                        round,
                        clear.done_cycle,
                        set.done_cycle,
                        start.done_cycle,
                        in_gap.done_cycle,
                        after_gap.done_cycle,
                        full
                        ));
        env.log.checks++;
        if (in_gap.rdata[GAIN_EN_BIT] || !after_gap.rdata[GAIN_EN_BIT])
          env.log.error($sformatf(
                        "round %0d: CAL_CTRL %h in the gap and %h after it",
                        round,
                        in_gap.rdata,
                        after_gap.rdata
                        ));
        $display(
            "seq_gain_gap: round %0d, window full in cycle %0d, START in %0d, update of interleave %0d in %0d",
            round, full, start.done_cycle, target, full + UPDATE_DELAY + target);

        // Trims and residues once the residue delay has emptied
        env.wait_cycles(12);
        for (int k = 0; k < cfg.interleaves; k++) begin
          post_read(ADDR_TRIM + 16'(4 * k));
          post_read(ADDR_RES + 16'(4 * k));
        end
        wait_idle(GAIN_PHASE_CYCLES / 10, status);
        env.log.checks++;
        if (!status[SEQ_DONE_BIT] || !(status[COMPLETED_0_BIT] || status[TIMED_OUT_0_BIT]))
          env.log.error($sformatf("round %0d: SEQ_STATUS %h after the sequence", round, status));
      end
    endtask
  endclass

  // ===========================================================================
  // Timeout and end of sequence due in the first soft reset cycle
  // ===========================================================================
  // The CTRL write that sets soft reset is placed so that a phase 0 timeout,
  // or the end of a sequence with every phase skipped, falls due in the first
  // cycle of the soft reset, or one cycle before it. SEQ_STATUS is read in
  // that first cycle and again once the soft reset is over, with IRQ_STATUS.
  // An event due in the first soft reset cycle must leave no trace, and one
  // due in the cycle before must raise its interrupt cause.
  class gbk_seq_soft_edge_test extends gbk_seq_test;
    localparam int ROUNDS = 3;
    localparam int TIMEOUT_MIN = 100;
    localparam int TIMEOUT_SPREAD = 300;
    localparam bit [6:0] SKIP_ALL = 7'h7F;
    localparam int WRITE_TO_FORCE = SOFT_RESET_STAGES + 1;

    int edges;

    function new(gbk_env env);
      super.new(env);
    endfunction

    task restore();
      write(ADDR_CAL_CTRL, CAL_CTRL_RESET);
      write(ADDR_CDR_CTRL, CDR_CTRL_RESET);
      write(ADDR_ADAPT_CTRL, ADAPT_CTRL_RESET);
      write(ADDR_IRQ_STATUS, 32'h30);
    endtask

    // START completes in cycle t0. A phase 0 timeout falls due in cycle
    // t0+1+SEQ_TIMEOUT[0], and with every phase skipped the sequence ends in
    // cycle t0+7. Soft reset is in force from the CTRL write's cycle plus 3.
    task edge_round(bit sequence_end, int early);
      int          timeout = TIMEOUT_MIN + $urandom_range(TIMEOUT_SPREAD);
      int          due = sequence_end ? SEQ_PHASES : timeout + 1;
      string       what;
      bit [31:0]   expected;
      gbk_apb_item start;
      gbk_apb_item soft_write;
      gbk_apb_item first;

      what = $sformatf("%s due in %s", sequence_end ? "end of sequence" : "phase 0 timeout",
                       early ? "the cycle before soft reset" : "the first soft reset cycle");
      write(ADDR_SEQ_TIMEOUT, 32'(timeout));
      start      = env.apb.post(1'b1, ADDR_SEQ_CTRL, seq_ctrl(sequence_end ? SKIP_ALL : 7'h00, 1'b0,
                                                          1'b1), 4'hF, 0);
      soft_write = env.apb.post(1'b1, ADDR_CTRL, 32'h1, 4'hF, due + early - WRITE_TO_FORCE - 2);
      first      = env.apb.post(1'b0, ADDR_SEQ_STATUS, 0, 4'h0, SOFT_RESET_STAGES);
      env.apb.wait_all();

      // The cycle relation of the edge, from the completion cycles
      env.log.checks++;
      if (soft_write.done_cycle + WRITE_TO_FORCE != start.done_cycle + due + early ||
          first.done_cycle != soft_write.done_cycle + WRITE_TO_FORCE + 1) begin
        env.log.error($sformatf(
                      "%s: START in cycle %0d, CTRL in %0d, SEQ_STATUS set up in %0d, event due in %0d",
                      what,
                      start.done_cycle,
                      soft_write.done_cycle,
                      first.done_cycle - 1,
                      start.done_cycle + due
                      ));
        write(ADDR_CTRL, 32'h0);
        restore();
        return;
      end

      // SEQ_STATUS in the first soft reset cycle
      if (sequence_end)
        expected = early ? seq_status(6, 0, 1, 0, 0) : seq_status(6, 1, 0, 0, 0);
      else expected = early ? seq_status(1, 1, 0, 0, 7'h01) : seq_status(0, 1, 0, 0, 0);
      env.log.checks++;
      if (first.rdata !== expected)
        env.log.error($sformatf(
                      "%s: SEQ_STATUS %h in the first soft reset cycle %0d, datasheet %h",
                      what,
                      first.rdata,
                      first.done_cycle - 1,
                      expected
                      ));

      // After the soft reset
      write(ADDR_CTRL, 32'h0);
      env.wait_cycles(WRITE_TO_FORCE + 1);
      expect_status(0, {what, ", after the soft reset"});
      check_irq_bit(IRQ_SEQ_TIMEOUT, !sequence_end && early == 1, {what, ", SEQ_TIMEOUT"});
      check_irq_bit(IRQ_SEQ_DONE, sequence_end && early == 1, {what, ", SEQ_DONE"});
      $display("seq: %s, START in cycle %0d, soft reset from %0d, SEQ_STATUS %h", what,
               start.done_cycle, soft_write.done_cycle + WRITE_TO_FORCE, first.rdata);
      if (early == 0) edges++;
      restore();
    endtask

    task body();
      start_channel(0.5, 0);
      write(ADDR_IRQ_ENABLE, 32'h30);
      for (int round = 0; round < ROUNDS; round++)
        for (int kind = 0; kind < 2; kind++)
          for (int early = 0; early < 2; early++) edge_round(kind == 1, early);
      env.log.checks++;
      if (edges != 2 * ROUNDS)
        env.log.error($sformatf("%0d of %0d edges in the first soft reset cycle reached", edges,
                                2 * ROUNDS));
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_mon_prbs_test     prbs;
    gbk_mon_sat_test      sat;
    gbk_mon_lol_test      lol;
    gbk_mon_lol_cdr_test  lol_cdr;
    gbk_mon_resync_test   resync;
    gbk_mon_reset_test    reset;
    gbk_mon_absent_test   absent;
    gbk_mon_random_test   random;
    gbk_seq_test          sequencer;
    gbk_seq_gain_gap_test gain_gap;
    gbk_seq_soft_edge_test soft_edge;
    gbk_mon_en_window_test en_window;
    case (name)
      "mon_prbs": begin
        prbs = new(env);
        return prbs;
      end
      "mon_sat": begin
        sat = new(env);
        return sat;
      end
      "mon_lol": begin
        lol = new(env);
        return lol;
      end
      "mon_resync": begin
        resync = new(env);
        return resync;
      end
      "mon_lol_cdr": begin
        lol_cdr = new(env);
        return lol_cdr;
      end
      "mon_reset": begin
        reset = new(env);
        return reset;
      end
      "mon_random": begin
        random = new(env);
        return random;
      end
      "seq": begin
        sequencer = new(env);
        return sequencer;
      end
      "seq_gain_gap": begin
        gain_gap = new(env);
        return gain_gap;
      end
      "seq_soft_edge": begin
        soft_edge = new(env);
        return soft_edge;
      end
      "mon_absent": begin
        absent = new(env);
        return absent;
      end
      "mon_en_window": begin
        en_window = new(env);
        return en_window;
      end
      default: return null;
    endcase
  endfunction

endpackage
