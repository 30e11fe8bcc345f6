// =============================================================================
// gbk_mlse_tb.sv : constrained-random testbench of the windowed MLSE
// =============================================================================

module gbk_mlse_tb
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 16
);

  localparam int LATENCY = 11;
  localparam int HISTORY = 64;
  localparam int WARMUP = 16;
  localparam int EDGE = 16;
  localparam int STATES = 4;
  localparam int WATCHDOG_SLACK = 1000;
  localparam int REPORT_LIMIT = 8;
  localparam string NAME = $sformatf("gbk_mlse_s%0d", SYMBOLS);

  typedef int y_word_t[SYMBOLS];
  typedef int ref_table_t[STATES][STATES];

  // Windowed detector and full-length Viterbi of the model
  import "DPI-C" function void gbk_mlse_dpi_set_y(
    input int m,
    input int y
  );
  import "DPI-C" function void gbk_mlse_dpi_set_ref(
    input int cur,
    input int prev,
    input int ref_value
  );
  import "DPI-C" function void gbk_mlse_dpi_run(
    input int count,
    input int prev_valid,
    input int next_valid
  );
  import "DPI-C" function int gbk_mlse_dpi_dec(input int symbol);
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
  import "DPI-C" function int gbk_mlse_full_tied(input int index);
  import "DPI-C" function int gbk_mlse_full_off_best();

  // ===========================================================================
  // Traffic profile, randomized once per phase
  // ===========================================================================
  typedef enum int {
    REF_LEVELS,
    REF_RANDOM,
    REF_EXTREME,
    REF_EDGE
  } ref_kind_e;

  typedef enum int {
    Y_CHANNEL,
    Y_UNIFORM,
    Y_EXTREME,
    Y_EDGE
  } y_kind_e;

  // Window edge references: only levels 1 and 2 are cheap, and a change of
  // level costs more than any window of samples can win back. Every block
  // then decides one level, by the sign of the sum of its window's samples,
  // so a window one symbol too long or short shows at once.
  localparam int EDGE_FAR = 383;
  localparam int EDGE_NEAR = 20;

  class mlse_profile;
    rand int unsigned cycles;
    rand int unsigned valid_pct;
    rand int unsigned soft_pct;
    rand int unsigned hard_pct;
    rand int unsigned set_change_pct;
    rand int unsigned noise;
    rand ref_kind_e   ref_kind;
    rand int unsigned y_pick;
    y_kind_e          y_kind;

    constraint c_cycles {cycles inside {[50 : 400]};}
    constraint c_valid {
      valid_pct dist {
        100 := 4,
        [60 : 99] := 4,
        [5 : 59] := 2,
        0 := 1
      };
    }
    constraint c_reset {
      soft_pct dist {
        0 := 5,
        [1 : 3] := 3,
        [4 : 10] := 1
      };
      hard_pct dist {
        0 := 4,
        [1 : 10] := 3
      };
    }
    constraint c_set {
      set_change_pct dist {
        0 := 4,
        [1 : 20] := 3,
        100 := 2
      };
    }
    constraint c_noise {noise inside {[0 : 12]};}
    constraint c_kind {
      ref_kind dist {
        REF_LEVELS  := 6,
        REF_RANDOM  := 3,
        REF_EXTREME := 1,
        REF_EDGE    := 2
      };
      y_pick inside {[0 : 9]};
    }

    // Samples follow the references: channel samples need levels, and the
    // edge references their own samples. Chosen here, because a dist joined
    // to an equivalence defeats Verilator's solver.
    function void post_randomize();
      if (ref_kind == REF_EDGE) y_kind = Y_EDGE;
      else if (ref_kind == REF_LEVELS && y_pick < 6) y_kind = Y_CHANNEL;
      else if (y_pick < 9) y_kind = Y_UNIFORM;
      else y_kind = Y_EXTREME;
    endfunction
  endclass

  // ===========================================================================
  // One cycle of stimulus
  // ===========================================================================
  class mlse_cycle;
    bit         rst_n;
    bit         soft_rst;
    bit         valid;
    y_word_t    y;
    set_id_t    set_id;
    bit         mlse_en;
    ref_table_t reference;
    bit         channel;
    int         level     [STATES];
    int         alpha;
  endclass

  // ===========================================================================
  // Stimulus generator, per-cycle values from $urandom
  // ===========================================================================
  class mlse_generator;
    mlse_profile profile;
    ref_table_t  reference;
    set_id_t     set_id;
    bit          mlse_en;
    int          level      [STATES];
    int          alpha;
    int          last_level;
    int unsigned left;
    int unsigned phases;

    function new();
      profile = new();
      set_id  = '0;
      left    = 0;
      if (profile.randomize() == 0) $fatal(1, "profile randomization failed");
      new_set();
    endfunction

    static function int clip(int v, int lo, int hi);
      return v < lo ? lo : (v > hi ? hi : v);
    endfunction

    static function int pick(int lo, int hi);
      return lo + int'($urandom_range(0, hi - lo));
    endfunction

    function void new_phase();
      if (profile.randomize() == 0) $fatal(1, "profile randomization failed");
      left = profile.cycles;
      phases++;
      new_set();
    endfunction

    // References as the coefficient bank forms them, or arbitrary ones
    function void new_set();
      set_id  = set_id + 1'b1;
      mlse_en = $urandom_range(1);
      case (profile.ref_kind)
        REF_LEVELS: begin
          if ($urandom_range(3) == 0) begin
            foreach (level[l]) level[l] = pick(-128, 127);
            alpha = pick(-128, 127);
          end else begin
            int step = pick(24, 64);
            for (int l = 0; l < STATES; l++) level[l] = clip(step * (2 * l - 3) / 2, -128, 127);
            alpha = pick(0, 48);
          end
          for (int j = 0; j < STATES; j++)
          for (int i = 0; i < STATES; i++)
          reference[j][i] = level[j] + ((alpha * level[i] + 32) >>> 6);
        end
        REF_RANDOM: begin
          for (int j = 0; j < STATES; j++)
          for (int i = 0; i < STATES; i++) reference[j][i] = pick(-200, 200);
        end
        REF_EDGE: begin
          for (int j = 0; j < STATES; j++)
          for (int i = 0; i < STATES; i++) reference[j][i] = EDGE_FAR;
          reference[0][0] = -EDGE_FAR + 1;
          reference[1][1] = -EDGE_NEAR;
          reference[2][2] = EDGE_NEAR;
          reference[3][3] = EDGE_FAR - 3;
        end
        default: begin
          for (int j = 0; j < STATES; j++)
          for (int i = 0; i < STATES; i++)
          case ($urandom_range(
              3
          ))
            0: reference[j][i] = -382;
            1: reference[j][i] = 383;
            2: reference[j][i] = -128;
            default: reference[j][i] = 127;
          endcase
        end
      endcase
    endfunction

    // Sum of three uniforms, close enough to Gaussian for error events
    function int noise();
      int k = int'(profile.noise);
      return pick(-k, k) + pick(-k, k) + pick(-k, k);
    endfunction

    function int new_sample();
      case (profile.y_kind)
        Y_CHANNEL: begin
          int a = $urandom_range(STATES - 1);
          int v = reference[a][last_level] + noise();
          last_level = a;
          return clip(v, -128, 127);
        end
        Y_UNIFORM: return pick(-128, 127);
        Y_EDGE:    return pick(-1, 1);
        default:   return (pick(0, 1) != 0) ? 127 : -128;
      endcase
    endfunction

    function mlse_cycle next();
      mlse_cycle c = new();
      if (left == 0) new_phase();
      left--;
      if ($urandom_range(1, 100) <= profile.set_change_pct) new_set();
      c.rst_n     = !($urandom_range(1, 1000) <= profile.hard_pct);
      c.soft_rst  = $urandom_range(1, 100) <= profile.soft_pct;
      c.valid     = $urandom_range(1, 100) <= profile.valid_pct;
      c.set_id    = set_id;
      c.mlse_en   = mlse_en;
      c.reference = reference;
      c.channel   = profile.y_kind == Y_CHANNEL && profile.ref_kind == REF_LEVELS;
      c.level     = level;
      c.alpha     = alpha;
      foreach (c.y[n]) c.y[n] = new_sample();
      return c;
    endfunction
  endclass

  // ===========================================================================
  // Reference: windowed detector of the model, neighbours by the datasheet
  // ===========================================================================
  class mlse_word;
    longint unsigned cycle;
    bit              prev_counts;
    bit              next_counts;
    mlse_cycle       stimulus;
    y_word_t         dec;
  endclass

  class mlse_reference;
    mlse_cycle   history    [HISTORY];
    bit          counts     [HISTORY];
    bit          in_reset   [HISTORY];
    mlse_word    out;
    int unsigned edge_words;

    function bit counted(longint cycle);
      return cycle >= 0 && counts[cycle%HISTORY];
    endfunction

    // Edge at the end of cycle; out is the word expected in the next cycle
    function void step(longint cycle, mlse_cycle c);
      longint src = cycle + 1 - LATENCY;
      bit     clear = 1'b0;
      int     slot = int'(cycle % HISTORY);
      history[slot]  = c;
      in_reset[slot] = !c.rst_n || c.soft_rst;
      counts[slot]   = c.valid && !in_reset[slot];
      out            = null;
      if (src < 0 || !counted(src)) return;
      for (longint t = src; t <= cycle; t++) clear |= in_reset[t%HISTORY];
      if (clear) return;

      out             = new();
      out.cycle       = longint'(src);
      out.stimulus    = history[src%HISTORY];
      out.prev_counts = counted(src - 1);
      out.next_counts = counted(src + 1);
      if (!out.prev_counts || !out.next_counts) edge_words++;
      for (int m = 0; m < WARMUP; m++) begin
        gbk_mlse_dpi_set_y(m - WARMUP,
                           out.prev_counts ? history[(src-1)%HISTORY].y[SYMBOLS-WARMUP+m] : 0);
        gbk_mlse_dpi_set_y(SYMBOLS + m, out.next_counts ? history[(src+1)%HISTORY].y[m] : 0);
      end
      for (int n = 0; n < SYMBOLS; n++) gbk_mlse_dpi_set_y(n, out.stimulus.y[n]);
      for (int j = 0; j < STATES; j++)
      for (int i = 0; i < STATES; i++) gbk_mlse_dpi_set_ref(j, i, out.stimulus.reference[j][i]);
      gbk_mlse_dpi_run(SYMBOLS, out.prev_counts, out.next_counts);
      foreach (out.dec[n]) out.dec[n] = gbk_mlse_dpi_dec(n);
    endfunction
  endclass

  // ===========================================================================
  // Windowed decisions of the design against the full-length Viterbi
  // ===========================================================================
  // A run is a stretch of delivered channel words in consecutive cycles with
  // one set. Each run gets its own full-length Viterbi.
  class mlse_window_stats;
    longint          run_last;
    set_id_t         run_set;
    bit              run_open;
    byte             run_dec  [$];
    longint unsigned symbols;
    longint unsigned differ;
    longint unsigned ties;
    longint unsigned off_best;
    int unsigned     runs;

    // The first and last block of a run are left out, because the windowed
    // detector saw neighbours there that the run's Viterbi did not
    function void close();
      if (!run_open) return;
      gbk_mlse_full_finish();
      off_best += gbk_mlse_full_off_best();
      for (int i = EDGE; i < run_dec.size() - EDGE; i++) begin
        differ += gbk_mlse_full_dec(i) != run_dec[i];
        ties += gbk_mlse_full_tied(i) != 0;
        symbols++;
      end
      runs++;
      run_dec.delete();
      run_open = 1'b0;
    endfunction

    function void add(mlse_word w, dec_t dec[SYMBOLS]);
      if (w == null || !w.stimulus.channel) begin
        close();
        return;
      end
      if (run_open && (w.cycle != run_last + 1 || w.stimulus.set_id != run_set)) close();
      if (!run_open) begin
        gbk_mlse_full_start(w.stimulus.level[0], w.stimulus.level[1], w.stimulus.level[2],
                            w.stimulus.level[3], w.stimulus.alpha);
        run_open = 1'b1;
        run_set  = w.stimulus.set_id;
      end
      run_last = longint'(w.cycle);
      foreach (dec[n]) begin
        gbk_mlse_full_push(w.stimulus.y[n]);
        run_dec.push_back(byte'(dec[n]));
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  class mlse_scoreboard;
    int unsigned checks;
    int unsigned errors;
    int unsigned words;

    function void report(string what, mlse_word w, string seen);
      string s;
      errors++;
      if (errors > REPORT_LIMIT) return;
      $display("%s mismatch at word of cycle %0d", NAME, w == null ? -1 : longint'(w.cycle));
      if (w != null) begin
        $display("  stimulus: previous word %s, next word %s, mlse_en %0d",
                 w.prev_counts ? "counts" : "absent", w.next_counts ? "counts" : "absent",
                 w.stimulus.mlse_en);
        s = "";
        foreach (w.stimulus.y[n]) s = {s, $sformatf(" %0d", w.stimulus.y[n])};
        $display("  y =%s", s);
        s = "";
        for (int j = 0; j < STATES; j++)
        s = {
          s,
          $sformatf(
              " [%0d %0d %0d %0d]",
              w.stimulus.reference[j][0],
              w.stimulus.reference[j][1],
              w.stimulus.reference[j][2],
              w.stimulus.reference[j][3]
          )
        };
        $display("  ref[j][i] =%s", s);
        s = "";
        foreach (w.dec[n]) s = {s, $sformatf("%0d", w.dec[n])};
        $display("  expected: o_valid 1, o_dec (symbol 0 first) %s", s);
      end else begin
        $display("  expected: o_valid 0");
      end
      $display("  seen: %s (%s)", seen, what);
    endfunction

    function void compare(mlse_word expected, logic valid, dec_t dec[SYMBOLS],
                          longint unsigned cycle);
      string s;
      checks++;
      if (expected == null) begin
        if (valid !== 1'b0)
          report("o_valid", null, $sformatf("o_valid %b in cycle %0d", valid, cycle));
        return;
      end
      words++;
      s = "";
      foreach (dec[n]) s = {s, $sformatf("%0d", dec[n])};
      if (valid !== 1'b1) begin
        report("o_valid", expected, $sformatf("o_valid %b in cycle %0d", valid, cycle));
        return;
      end
      foreach (dec[n])
      if (dec[n] !== 2'(expected.dec[n])) begin
        report($sformatf("first at symbol %0d", n), expected, $sformatf(
               "o_dec %s in cycle %0d", s, cycle));
        return;
      end
    endfunction
  endclass

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    soft_rst;
  logic                    valid;
  sample_t   [SYMBOLS-1:0] y;
  mlse_set_t               set;
  logic                    out_valid;
  dec_t      [SYMBOLS-1:0] out_dec;

  gbk_mlse #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (valid),
      .i_y       (y),
      .i_set     (set),
      .o_valid   (out_valid),
      .o_dec     (out_dec)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  mlse_generator    generator;
  mlse_reference    reference;
  mlse_scoreboard   scoreboard;
  mlse_window_stats window;
  mlse_cycle        current;
  mlse_cycle        upcoming;
  mlse_word         expected;
  longint unsigned  cycle;
  int unsigned      cycles;
  int unsigned      hard_resets;
  int unsigned      soft_resets;

  // The set goes in one cycle ahead of the samples that it serves
  task automatic drive(mlse_cycle c, mlse_cycle following);
    sample_t   [SYMBOLS-1:0] y_word;
    mlse_set_t               set_word;
    for (int n = 0; n < SYMBOLS; n++) y_word[n] = sample_t'(c.y[n]);
    set_word         = '0;
    set_word.set_id  = following.set_id;
    set_word.mlse_en = following.mlse_en;
    for (int j = 0; j < STATES; j++)
      for (int i = 0; i < STATES; i++) set_word.target[j][i] = 10'(following.reference[j][i]);
    rst_n    <= c.rst_n;
    soft_rst <= c.soft_rst;
    valid    <= c.valid;
    y        <= y_word;
    set      <= set_word;
  endtask

  initial begin
    dec_t seen[SYMBOLS];

    if (!$value$plusargs("cycles=%d", cycles)) cycles = SYMBOLS > 32 ? 6000 : 20000;
    generator     = new();
    reference     = new();
    scoreboard    = new();
    window        = new();
    cycle         = 0;

    // Hard reset to start
    current       = generator.next();
    current.rst_n = 1'b0;
    upcoming      = generator.next();
    drive(current, upcoming);
    repeat (3) begin
      @(posedge clk);
      reference.step(longint'(cycle), current);
      cycle++;
    end
    expected = reference.out;

    while (cycle < longint'(cycles)) begin
      current  = upcoming;
      upcoming = generator.next();
      drive(current, upcoming);
      @(posedge clk);
      foreach (seen[n]) seen[n] = out_dec[n];
      scoreboard.compare(expected, out_valid, seen, cycle);
      if (out_valid === 1'b1) window.add(expected, seen);
      else window.add(null, seen);
      reference.step(longint'(cycle), current);
      expected = reference.out;
      if (!current.rst_n) hard_resets++;
      if (current.soft_rst) soft_resets++;
      cycle++;
    end
    window.close();

    $display("%s: %0d cycles, %0d phases, %0d checks, %0d hard and %0d soft reset cycles", NAME,
             cycle, generator.phases, scoreboard.checks, hard_resets, soft_resets);
    $display("%s: %0d words compared, %0d of them with a neighbour absent", NAME, scoreboard.words,
             reference.edge_words);
    $display("%s: windowed against full length, %0d of %0d symbols differ (%.3e) in %0d runs",
             NAME, window.differ, window.symbols,
             window.symbols > 0 ? real'(window.differ) / real'(window.symbols) : 0.0, window.runs);
    $display("%s: full length, %0d symbols decided by a tie", NAME, window.ties);

    // The traceback path of the full-length Viterbi must reach the least
    // metric at every symbol, or the model's decisions cannot be trusted
    if (window.off_best != 0) begin
      $display("%s: the full-length traceback misses the least metric at %0d symbols", NAME,
               window.off_best);
      scoreboard.errors++;
    end
    if (scoreboard.errors == 0 && scoreboard.words > 0) begin
      $display("TEST PASSED: %s checks=%0d", NAME, scoreboard.checks);
      $finish;
    end else begin
      $display("TEST FAILED: %s errors=%0d", NAME, scoreboard.errors == 0 ? 1 : scoreboard.errors);
      $fatal(1, "%s: %0d mismatches in %0d checks", NAME, scoreboard.errors, scoreboard.checks);
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    @(posedge clk);
    repeat (cycles + WATCHDOG_SLACK) @(posedge clk);
    $display("TEST FAILED: %s errors=1", NAME);
    $fatal(1, "%s: watchdog expired after %0d cycles", NAME, cycles + WATCHDOG_SLACK);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_valid_known :
  assert property (@(posedge clk) cycle > 3 |-> !$isunknown(out_valid));

endmodule
