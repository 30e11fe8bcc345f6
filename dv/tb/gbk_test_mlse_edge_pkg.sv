// =============================================================================
// gbk_test_mlse_edge_pkg.sv : MLSE word ends, switching and set swaps
// =============================================================================

package gbk_test_mlse_edge_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;
  import gbk_test_mlse_pkg::*;

  // ---------------------------------------------------------------------------
  // Detector geometry and published latencies
  // ---------------------------------------------------------------------------
  localparam int BLOCK = 16;
  localparam int SPAN = 16;
  localparam int STATES = 4;
  localparam int ERROR_MAX = 127;
  localparam int EXTENDED = MAX_SYMBOLS + 2 * SPAN;
  localparam int RING = 8;

  localparam int LATENCY_WITH_MLSE = 18;
  localparam int LATENCY_WITHOUT_MLSE = 11;

  // ===========================================================================
  // One output word as the checker sees it
  // ===========================================================================
  class gbk_edge_word;
    longint            cycle;
    longint            source;
    bit                valid;
    int                y      [  MAX_SYMBOLS];
    int                dfe    [  MAX_SYMBOLS];
    logic        [1:0] sym    [  MAX_SYMBOLS];
    gbk_coef_set       set;
    int                target [STATES*STATES];
  endclass

  // Commit as posted, with the shadow it copies
  class gbk_edge_commit;
    gbk_apb_item item;
    bit [4:0]    groups;
    gbk_coef_set shadow;
  endclass

  // ===========================================================================
  // Base: shadow tracking, word sets and the checker of every output word
  // ===========================================================================
  class gbk_mlse_edge_test extends gbk_mlse_test;
    gbk_coef_set    shadow;
    gbk_coef_set    active;
    gbk_edge_commit commits             [            $];
    int             applied;

    gbk_edge_word   ring                [         RING];
    gbk_edge_word   pending;

    // Window of the detector recomputed from the datasheet
    int             ext                 [     EXTENDED];
    int             target_own          [STATES*STATES];
    int             target_before       [STATES*STATES];
    int             target_after        [STATES*STATES];
    bit             has_before;
    bit             has_after;
    int             block_dec           [        BLOCK];

    // Selected decision carried into the next word (Interface Datasheet,
    // section 4.5)
    bit             carry_known;
    int             carry;

    // Counts of the checker
    longint         judged;
    longint         mlse_words;
    longint         dfe_words;
    longint         distinct;
    longint         end_differ;
    longint         start_differ;
    longint         tail_matters;
    longint         head_matters;
    longint         prev_absent;
    longint         next_absent;
    longint         isolated;
    longint         zero_prev_matters;
    longint         zero_next_matters;
    longint         stale_prev_matters;
    longint         stale_next_matters;
    longint         other_set;
    longint         prev_target_matters;
    longint         next_target_matters;
    longint         switch_on;
    longint         switch_off;
    longint         switch_on_distinct;
    longint         switch_off_distinct;
    longint         written_on;
    longint         written_on_distinct;

    function new(gbk_env env);
      super.new(env);
      shadow = new();
    endfunction

    // -------------------------------------------------------------------------
    // Sets
    // -------------------------------------------------------------------------
    static function gbk_coef_set copy_set(gbk_coef_set from);
      gbk_coef_set set = new();
      set.cursor      = from.cursor;
      set.tap         = from.tap;
      set.dfe_tap     = from.dfe_tap;
      set.level       = from.level;
      set.thresh      = from.thresh;
      set.alpha       = from.alpha;
      set.precode     = from.precode;
      set.mlse_en     = from.mlse_en;
      set.thresh_prog = from.thresh_prog;
      return set;
    endfunction

    // The shadow keeps MLSE_EN as written, so that a build without the MLSE
    // can count the words that asked for the detector
    function void write_shadow(gbk_coef_set set, bit [4:0] groups, int idle = -1);
      post_set(set, groups, idle);
      shadow.take_groups(set, groups);
    endfunction

    function void post_commit(bit [4:0] groups, int idle = -1);
      gbk_edge_commit commit = new();
      commit.item   = env.apb.post(1'b1, ADDR_COMMIT, 32'(groups), 4'hF, idle);
      commit.groups = groups;
      commit.shadow = copy_set(shadow);
      commits.push_back(commit);
    endfunction

    task commit_set(gbk_coef_set set, bit [4:0] groups);
      write_shadow(set, groups);
      post_commit(groups);
      env.apb.wait_all();
    endtask

    // A commit completing in cycle t reaches the words offered from t+2
    // (Interface Datasheet, section 5.2). The first commit of a test names
    // every group, and words offered before it are not checked.
    function gbk_coef_set set_of(longint source);
      while (applied < commits.size() && commits[applied].item.done &&
             commits[applied].item.done_cycle >= 0 &&
             commits[applied].item.done_cycle + 2 <= source) begin
        if (active == null) begin
          if (commits[applied].groups != 5'h1F)
            env.log.error("edge: the first commit of the test must name every group");
          active = copy_set(commits[applied].shadow);
        end else begin
          active = copy_set(active);
          active.take_groups(commits[applied].shadow, commits[applied].groups);
        end
        applied++;
      end
      return active;
    endfunction

    static function void targets(gbk_coef_set set, output int target[STATES*STATES]);
      for (int cur = 0; cur < STATES; cur++)
      for (int prev = 0; prev < STATES; prev++)
      target[STATES*cur+prev] = set.level[cur] + ((set.alpha * set.level[prev] + 32) >>> 6);
    endfunction

    function bit enabled(gbk_coef_set set);
      return set.mlse_en && cfg.has_mlse;
    endfunction

    // -------------------------------------------------------------------------
    // Windowed detector of the Interface Datasheet, sections 13.1 to 13.3
    // -------------------------------------------------------------------------
    function int branch(int m, int cur, int prev);
      int index = STATES * cur + prev;
      int error;
      if (m < 0) error = ext[m+SPAN] - target_before[index];
      else if (m >= cfg.symbols) error = ext[m+SPAN] - target_after[index];
      else error = ext[m+SPAN] - target_own[index];
      if (error < 0) error = -error;
      if (error > ERROR_MAX) error = ERROR_MAX;
      return error * error;
    endfunction

    function void decide_block(int k);
      int forward[BLOCK][STATES];
      int metric [STATES];
      int next   [STATES];
      int first = BLOCK * k;
      int lo = first - SPAN;
      int hi = first + BLOCK + SPAN - 1;
      if (k == 0 && !has_before) lo = 0;
      if (k == cfg.symbols / BLOCK - 1 && !has_after) hi = cfg.symbols - 1;

      metric = '{0, 0, 0, 0};
      for (int m = lo; m < first + BLOCK; m++) begin
        for (int cur = 0; cur < STATES; cur++) begin
          int best = metric[0] + branch(m, cur, 0);
          for (int prev = 1; prev < STATES; prev++) begin
            int value = metric[prev] + branch(m, cur, prev);
            if (value < best) best = value;
          end
          next[cur] = best;
        end
        metric = next;
        if (m >= first) forward[m-first] = metric;
      end

      metric = '{0, 0, 0, 0};
      for (int m = hi; m >= first; m--) begin
        if (m < first + BLOCK) begin
          int n = m - first;
          int best = 0;
          for (int s = 1; s < STATES; s++)
          if (forward[n][s] + metric[s] < forward[n][best] + metric[best]) best = s;
          block_dec[n] = best;
        end
        if (m > first) begin
          for (int prev = 0; prev < STATES; prev++) begin
            int best = branch(m, 0, prev) + metric[0];
            for (int cur = 1; cur < STATES; cur++) begin
              int value = branch(m, cur, prev) + metric[cur];
              if (value < best) best = value;
            end
            next[prev] = best;
          end
          metric = next;
        end
      end
    endfunction

    // Window of word w with the given neighbours, or none where null
    function void load_window(gbk_edge_word preceding, gbk_edge_word w, gbk_edge_word following);
      has_before = preceding != null;
      has_after  = following != null;
      for (int m = 0; m < EXTENDED; m++) ext[m] = 0;
      for (int n = 0; n < cfg.symbols; n++) ext[n+SPAN] = w.y[n];
      for (int m = 0; m < SPAN; m++) begin
        if (has_before) ext[m] = preceding.y[cfg.symbols-SPAN+m];
        if (has_after) ext[cfg.symbols+SPAN+m] = following.y[m];
      end
      target_own    = w.target;
      target_before = w.target;
      target_after  = w.target;
    endfunction

    // Block k under the window as loaded differs from reference decisions
    function bit block_differs(int k, input int dec[MAX_SYMBOLS]);
      decide_block(k);
      for (int n = 0; n < BLOCK; n++) if (block_dec[n] != dec[BLOCK*k+n]) return 1'b1;
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Collection of the output words
    // -------------------------------------------------------------------------
    // At a falling edge env.last holds the outputs of the cycle just sampled
    // and the model already stands at the next cycle, so the model's part of
    // a word is taken one falling edge ahead of the design's.
    task collect();
      forever begin
        @(negedge env.lane.clk);
        if (pending != null && pending.cycle == env.last.cycle) begin
          pending.valid = pending.valid && env.last.sym_valid === 1'b1;
          for (int n = 0; n < cfg.symbols; n++) pending.sym[n] = env.last.sym_data[2*n+:2];
          if (pending.valid) begin
            pending.set = set_of(pending.source);
            if (pending.set != null) targets(pending.set, pending.target);
          end
          ring[pending.cycle%RING] = pending;
          judge(pending.cycle - 2);
        end
        pending        = new();
        pending.cycle  = env.last.cycle + 1;
        pending.source = pending.cycle - cfg.latency;
        pending.valid  = env.sb.exp_valid;
        if (pending.valid) begin
          for (int n = 0; n < cfg.symbols; n++) begin
            pending.y[n]   = env.sb.exp_y[n];
            pending.dfe[n] = gbk_ref_dec(n);
          end
        end
      end
    endtask

    function gbk_edge_word word_at(longint cycle);
      gbk_edge_word w;
      if (cycle < 0) return null;
      w = ring[cycle%RING];
      if (w == null || w.cycle != cycle || !w.valid) return null;
      return w;
    endfunction

    // Neighbour of a known set whose references differ from the word's
    static function bit other_target(gbk_edge_word neighbour, gbk_edge_word w);
      if (neighbour == null || neighbour.set == null) return 1'b0;
      foreach (w.target[i]) if (neighbour.target[i] != w.target[i]) return 1'b1;
      return 1'b0;
    endfunction

    // Neighbour of a known set decided by the other detector
    function bit other_source(gbk_edge_word neighbour, gbk_edge_word w);
      return neighbour != null && neighbour.set != null && enabled(neighbour.set) != enabled(w.set);
    endfunction

    // -------------------------------------------------------------------------
    // Checks of one word
    // -------------------------------------------------------------------------
    function void judge(longint cycle);
      gbk_edge_word w = word_at(cycle);
      gbk_edge_word preceding;
      gbk_edge_word following;
      int           mlse               [MAX_SYMBOLS];
      int           selected           [MAX_SYMBOLS];
      int           last_block;
      bit           differs = 1'b0;
      bit           use_mlse;
      int           previous;

      if (w == null) return;
      if (w.set == null) begin
        carry_known = 1'b0;
        return;
      end
      preceding  = word_at(cycle - 1);
      following  = word_at(cycle + 1);
      last_block = cfg.symbols / BLOCK - 1;

      load_window(preceding, w, following);
      for (int k = 0; k <= last_block; k++) begin
        decide_block(k);
        for (int n = 0; n < BLOCK; n++) mlse[BLOCK*k+n] = block_dec[n];
      end

      // Source of every symbol, and the precoder inverse over the carry
      use_mlse = enabled(w.set);
      for (int n = 0; n < cfg.symbols; n++) begin
        selected[n] = use_mlse ? mlse[n] : w.dfe[n];
        if (mlse[n] != w.dfe[n]) differs = 1'b1;
      end
      previous = carry;
      judged++;
      env.log.checks++;
      for (int n = 0; n < cfg.symbols; n++) begin
        int g = w.set.precode ? (selected[n] + previous) % 4 : selected[n];
        previous = selected[n];
        if (w.set.precode && !carry_known && n == 0) continue;
        if (w.sym[n] !== gray_of(g)) begin
          env.log.error($sformatf(
                        "edge: word of cycle %0d symbol %0d is %b, expected %b from the %s (MLSE %0d, DFE %0d, precoder %0d)",
                        w.source,
                        n,
                        w.sym[n],
                        gray_of(
                            g
                        ),
                        use_mlse ? "MLSE" : "DFE",
                        mlse[n],
                        w.dfe[n],
                        w.set.precode
                        ));
          break;
        end
      end
      carry       = selected[cfg.symbols-1];
      carry_known = 1'b1;

      if (differs) distinct++;
      if (w.set.mlse_en) begin
        written_on++;
        if (differs) written_on_distinct++;
      end
      if (!use_mlse) begin
        dfe_words++;
        if (other_source(preceding, w)) begin
          switch_off++;
          if (differs) switch_off_distinct++;
        end
        return;
      end
      mlse_words++;
      if (other_source(preceding, w)) begin
        switch_on++;
        if (differs) switch_on_distinct++;
      end

      // Word ends: the last symbol and the first two against the DFE
      if (following != null && mlse[cfg.symbols-1] != w.dfe[cfg.symbols-1]) end_differ++;
      if (preceding != null && (mlse[0] != w.dfe[0] || mlse[1] != w.dfe[1])) start_differ++;

      // Spans that the decisions depend on
      if (following != null) begin
        load_window(preceding, w, null);
        if (block_differs(last_block, mlse)) tail_matters++;
      end
      if (preceding != null) begin
        load_window(null, w, following);
        if (block_differs(0, mlse)) head_matters++;
      end

      // Bubble beside the word: a span of zeros, as a bubble's own FFE
      // outputs are with a unit tap, or the word beyond the bubble
      if (preceding == null) prev_absent++;
      if (following == null) next_absent++;
      if (preceding == null && following == null) isolated++;
      if (preceding == null) begin
        load_window(null, w, following);
        has_before = 1'b1;
        if (block_differs(0, mlse)) zero_prev_matters++;
        if (word_at(cycle - 2) != null) begin
          load_window(word_at(cycle - 2), w, following);
          if (block_differs(0, mlse)) stale_prev_matters++;
        end
      end
      if (following == null) begin
        load_window(preceding, w, null);
        has_after = 1'b1;
        if (block_differs(last_block, mlse)) zero_next_matters++;
        if (word_at(cycle + 2) != null) begin
          load_window(preceding, w, word_at(cycle + 2));
          if (block_differs(last_block, mlse)) stale_next_matters++;
        end
      end

      // Neighbour of another set: its spans taken with its own references
      if (other_target(preceding, w) || other_target(following, w)) other_set++;
      if (other_target(preceding, w)) begin
        load_window(preceding, w, following);
        target_before = preceding.target;
        if (block_differs(0, mlse)) prev_target_matters++;
      end
      if (other_target(following, w)) begin
        load_window(preceding, w, following);
        target_after = following.target;
        if (block_differs(last_block, mlse)) next_target_matters++;
      end
    endfunction

    function void report();
      $display("edge: %0d words checked, %0d by the MLSE, %0d by the DFE, %0d where they differ",
               judged, mlse_words, dfe_words, distinct);
      $display("edge: MLSE and DFE differ at the last symbol of %0d words, at the first two of %0d",
               end_differ, start_differ);
      $display("edge: decisions change without the next span in %0d words, the previous in %0d",
               tail_matters, head_matters);
      $display(
          "edge: %0d words without a previous word, %0d without a next, %0d alone, a zero span changes %0d / %0d, the word beyond the bubble %0d / %0d",
          prev_absent, next_absent, isolated, zero_prev_matters, zero_next_matters,
          stale_prev_matters, stale_next_matters);
      $display(
          "edge: %0d words beside another set, whose references change the decisions of %0d / %0d",
          other_set, prev_target_matters, next_target_matters);
      $display(
          "edge: %0d words switched on, %0d off, where MLSE and DFE differ %0d / %0d; %0d words with MLSE_EN written, %0d of them differ",
          switch_on, switch_off, switch_on_distinct, switch_off_distinct, written_on,
          written_on_distinct);
    endfunction

    function void expect_at_least(string what, longint count, longint minimum);
      env.log.checks++;
      if (count < minimum)
        env.log.error($sformatf("edge: %s %0d times, fewer than %0d", what, count, minimum));
    endfunction

    // Published latency of the build (Interface Datasheet, section 16), the
    // one the latency checker and the word identity check work to
    function void expect_latency();
      int published = cfg.has_mlse ? LATENCY_WITH_MLSE : LATENCY_WITHOUT_MLSE;
      env.log.checks++;
      if (cfg.latency != published)
        env.log.error($sformatf(
                      "edge: the testbench works to a latency of %0d, the datasheet gives %0d",
                      cfg.latency,
                      published
                      ));
    endfunction

    task start_checker();
      expect_latency();
      fork
        collect();
      join_none
    endtask

    task finish_checker();
      env.drain();
      report();
      expect_at_least("a word was checked", judged, cfg.words / 2);
    endtask
  endclass

  // ===========================================================================
  // Last symbols of a word and first symbols of the next, MLSE on
  // ===========================================================================
  class gbk_mlse_word_end_test extends gbk_mlse_edge_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    task body();
      int minimum = cfg.words / 50;
      env.adc.gap_pct = 0;
      start_channel();
      start_checker();
      commit_set(channel_set(1'b1), 5'h1F);
      score_from_now();
      run_words(cfg.words);
      finish_checker();
      report_ser("word end");
      expect_at_least("MLSE and DFE differ at the last symbol", end_differ, minimum);
      expect_at_least("MLSE and DFE differ at the first symbols", start_differ, minimum);
      expect_at_least("the next span changes a decision", tail_matters, minimum);
      expect_at_least("the previous span changes a decision", head_matters, minimum);
      expect_words(1'b0, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // Bubbles just before and just after MLSE words
  // ===========================================================================
  class gbk_mlse_edge_bubble_test extends gbk_mlse_edge_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // Runs of valid words of one to eight, between gaps of one to three
    // bubbles, so that the previous word, the next word or both are missing
    task offer_runs(int words);
      longint target = env.adc.words_offered + words;
      while (env.adc.words_offered < target) begin
        int run = $urandom_range(3) == 0 ? 1 : 1 + $urandom_range(7);
        int gap = $urandom_range(2) == 0 ? 1 + $urandom_range(2) : 1;
        env.adc.force_valid = 1;
        env.wait_cycles(run);
        env.adc.force_valid = 0;
        env.wait_cycles(gap);
      end
      env.adc.force_valid = -1;
    endtask

    task body();
      int minimum = cfg.words / 100;
      env.adc.gap_pct = 0;
      start_channel();
      start_checker();
      commit_set(channel_set(1'b1), 5'h1F);
      offer_runs(cfg.words);
      finish_checker();
      expect_at_least("a word without a previous word", prev_absent, minimum);
      expect_at_least("a word without a next word", next_absent, minimum);
      expect_at_least("a word alone between bubbles", isolated, minimum / 4);
      expect_at_least("a zero span before the word changes a decision", zero_prev_matters,
                      minimum / 4);
      expect_at_least("a zero span after the word changes a decision", zero_next_matters,
                      minimum / 4);
      expect_at_least("the word before the bubble changes a decision", stale_prev_matters,
                      minimum / 4);
      expect_at_least("the word after the bubble changes a decision", stale_next_matters,
                      minimum / 4);
      expect_words(1'b1, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // MODE.MLSE_EN switched at run time, in either build
  // ===========================================================================
  class gbk_mlse_switch_test extends gbk_mlse_edge_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // MODE as the datasheet reads it back: MLSE_EN is read-only zero
    // without the MLSE (section 8.3, note 2)
    function bit [31:0] mode_read(gbk_coef_set set);
      bit [31:0] word = set.mode_word();
      if (!cfg.has_mlse) word[1] = 1'b0;
      return word;
    endfunction

    // One MODE write and its commit, with no idle cycle when fast is set
    function void toggle(gbk_coef_set mode, bit enable, bit fast);
      mode.mlse_en = enable;
      write_shadow(mode, 5'(1 << GROUP_MODE), fast ? 0 : -1);
      post_commit(5'(1 << GROUP_MODE), fast ? 0 : -1);
    endfunction

    task body();
      int          rounds = cfg.words / 40;
      int          minimum;
      gbk_coef_set mode;
      if (rounds < 16) rounds = 16;
      minimum = rounds / 2;
      env.adc.gap_pct = 0;
      start_channel();
      start_checker();
      expect_read(ADDR_CAP, {16'(cfg.symbols), 14'd0, 1'(cfg.has_monitor), 1'(cfg.has_mlse)},
                  "CAP");
      mode = channel_set(1'b0);
      commit_set(mode, 5'h1F);

      for (int round = 0; round < rounds; round++) begin
        mode.precode = round % 4 >= 2;
        case (round % 4)
          // Back-to-back switches, so that each setting lasts four words
          0, 2: begin
            int switches = 2 + $urandom_range(5);
            for (int s = 0; s < switches; s++) toggle(mode, !mode.mlse_en, 1'b1);
          end
          // A single switch with idle cycles
          1: toggle(mode, !mode.mlse_en, 1'b0);
          // A new alpha committed with MODE, as the sequencer would
          default: begin
            gbk_coef_set set = random_mlse_set(!mode.mlse_en);
            mode.mlse_en = set.mlse_en;
            mode.alpha   = round % 8 == 3 ? alpha : set.alpha;
            write_shadow(mode, 5'(1 << GROUP_MODE | 1 << GROUP_MLSE));
            post_commit(5'(1 << GROUP_MODE | 1 << GROUP_MLSE));
          end
        endcase
        env.apb.wait_all();
        expect_read(ADDR_MODE, mode_read(mode), "MODE after the switch");
        expect_read(ADDR_ACT_MODE, mode_read(mode), "ACT_MODE after the switch");
        expect_read(ADDR_ACT_ALPHA, {24'd0, 8'(mode.alpha)}, "ACT_ALPHA after the switch");
        run_words(1 + $urandom_range(12));
      end
      finish_checker();

      if (cfg.has_mlse) begin
        expect_at_least("a word switched on where MLSE and DFE differ", switch_on_distinct,
                        minimum);
        expect_at_least("a word switched off where MLSE and DFE differ", switch_off_distinct,
                        minimum);
      end else begin
        expect_at_least("a word with MLSE_EN written where an MLSE would differ",
                        written_on_distinct, minimum);
      end
    endtask
  endclass

  // ===========================================================================
  // Coefficient swaps with the MLSE on
  // ===========================================================================
  class gbk_mlse_swap_test extends gbk_mlse_edge_test;
    function new(gbk_env env);
      super.new(env);
    endfunction

    // The channel's set with other references: alpha moved a little or
    // anywhere in its range, levels scaled, or the main FFE tap and the
    // levels scaled together
    function gbk_coef_set moved_set(int kind);
      gbk_coef_set set = channel_set(1'b1);
      int          scale = 52 + $urandom_range(24);
      case (kind)
        0: set.alpha = clamp8(alpha + ($urandom_range(1) ? 1 : -1) * (8 + $urandom_range(16)));
        1: set.alpha = $urandom_range(255) - 128;
        2: foreach (set.level[l]) set.level[l] = clamp8((level[l] * scale + 32) >>> 6);
        default: begin
          set.tap[set.cursor] = scale;
          foreach (set.level[l]) set.level[l] = clamp8((level[l] * scale + 32) >>> 6);
        end
      endcase
      for (int i = 0; i < THRESHOLDS; i++) set.thresh[i] = (set.level[i] + set.level[i+1]) >>> 1;
      return set;
    endfunction

    static function bit [4:0] groups_of(int kind);
      case (kind)
        0, 1:    return 5'(1 << GROUP_MLSE);
        2:       return 5'(1 << GROUP_SLICER);
        default: return 5'(1 << GROUP_FFE | 1 << GROUP_SLICER);
      endcase
    endfunction

    // Shadow writes of the groups that a moved set changes. Of the FFE
    // group only the main tap differs from the channel's set.
    function void write_moved(gbk_coef_set set, bit [4:0] groups, int idle);
      if (groups[GROUP_FFE]) begin
        post_write(ADDR_FFE_TAP + 16'(4 * set.cursor), 32'(8'(set.tap[set.cursor])), 4'hF, idle);
        shadow.take_groups(set, 5'(1 << GROUP_FFE));
      end
      write_shadow(set, groups & ~5'(1 << GROUP_FFE), idle);
    endfunction

    function void swap(gbk_coef_set set, bit [4:0] groups, int idle = -1);
      write_moved(set, groups, idle);
      post_commit(groups, idle);
    endfunction

    task body();
      longint      target = env.adc.words_offered + cfg.words;
      int          minimum = cfg.words / 1000;
      gbk_coef_set home;
      env.adc.gap_pct = 2;
      start_channel();
      start_checker();
      home = channel_set(1'b1);
      commit_set(home, 5'h1F);

      for (int round = 0; env.adc.words_offered < target; round++) begin
        int                kind = (round / 4) % 4;
        bit          [4:0] groups = groups_of(kind);
        gbk_coef_set       set = moved_set(kind);
        case (round % 4)
          // Moved for one to three words, then back
          0: begin
            swap(set, groups);
            env.apb.wait_all();
            run_words(1 + $urandom_range(2));
            swap(home, groups);
          end
          // ALPHA then LEVELS two cycles apart, so a mixed set lasts two words
          1: begin
            set = moved_set(0);
            set.level = moved_set(2).level;
            for (int i = 0; i < THRESHOLDS; i++)
            set.thresh[i] = (set.level[i] + set.level[i+1]) >>> 1;
            write_shadow(set, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));
            post_commit(5'(1 << GROUP_MLSE));
            post_commit(5'(1 << GROUP_SLICER), 0);
            env.apb.wait_all();
            run_words(1 + $urandom_range(4));
            swap(home, 5'(1 << GROUP_MLSE | 1 << GROUP_SLICER));
          end
          // Moved and back four times with no idle cycle
          2:
          repeat (4) begin
            swap(set, groups, 0);
            swap(home, groups, 0);
          end
          // Moved for up to twelve words
          default: begin
            swap(set, groups);
            env.apb.wait_all();
            run_words(2 + $urandom_range(10));
            swap(home, groups);
          end
        endcase
        env.apb.wait_all();
        run_words(1 + $urandom_range(6));
      end
      finish_checker();
      expect_at_least("a word beside another set", other_set, 50 * minimum);
      expect_at_least("the previous word's references change a decision", prev_target_matters,
                      minimum);
      expect_at_least("the next word's references change a decision", next_target_matters, minimum);
      expect_words(1'b0, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_mlse_word_end_test    word_end;
    gbk_mlse_edge_bubble_test bubble;
    gbk_mlse_switch_test      switching;
    gbk_mlse_swap_test        swap;
    case (name)
      "mlse_word_end": begin
        word_end = new(env);
        return word_end;
      end
      "mlse_edge_bubble": begin
        bubble = new(env);
        return bubble;
      end
      "mlse_switch": begin
        switching = new(env);
        return switching;
      end
      "mlse_swap": begin
        swap = new(env);
        return swap;
      end
      default: return null;
    endcase
  endfunction

endpackage
