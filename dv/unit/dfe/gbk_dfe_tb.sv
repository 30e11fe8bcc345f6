// =============================================================================
// gbk_dfe_tb.sv : constrained-random testbench of the look-ahead DFE
// =============================================================================

module gbk_dfe_tb
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 16
);

  localparam int LATENCY = 4;
  localparam int WATCHDOG_SLACK = 1000;
  localparam int REPORT_LIMIT = 8;
  localparam string NAME = $sformatf("gbk_dfe_s%0d", SYMBOLS);

  typedef sample_t y_word_t[SYMBOLS];
  typedef dec_t dec_word_t[SYMBOLS];
  typedef thresh_t thresh_table_t[LEVELS][THRESHOLDS];

  // ===========================================================================
  // Traffic profile, randomized once per phase
  // ===========================================================================
  typedef enum int {
    THRESH_ORDERED,
    THRESH_PROGRAMMED,
    THRESH_RANDOM,
    THRESH_EXTREME
  } thresh_kind_e;

  typedef enum int {
    Y_UNIFORM,
    Y_NEAR,
    Y_EXTREME
  } y_kind_e;

  class dfe_profile;
    rand int unsigned  cycles;
    rand int unsigned  valid_pct;
    rand int unsigned  soft_pct;
    rand int unsigned  hard_pct;
    rand int unsigned  set_change_pct;
    rand thresh_kind_e thresh_kind;
    rand y_kind_e      y_kind;

    constraint c_cycles {cycles inside {[50 : 400]};}
    constraint c_valid {
      valid_pct dist {
        100 := 3,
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
        0 := 2,
        [1 : 20] := 3,
        100 := 3
      };
    }
    constraint c_kind {
      thresh_kind dist {
        THRESH_ORDERED    := 4,
        THRESH_PROGRAMMED := 2,
        THRESH_RANDOM     := 3,
        THRESH_EXTREME    := 1
      };
      y_kind dist {
        Y_UNIFORM := 3,
        Y_NEAR := 4,
        Y_EXTREME := 1
      };
    }
  endclass

  // ===========================================================================
  // One cycle of stimulus
  // ===========================================================================
  class dfe_cycle;
    bit            rst_n;
    bit            soft_rst;
    bit            valid;
    y_word_t       y;
    set_id_t       set_id;
    thresh_table_t thresh;
  endclass

  // ===========================================================================
  // Stimulus generator, per-cycle values from $urandom
  // ===========================================================================
  class dfe_generator;
    dfe_profile    profile;
    thresh_table_t thresh;
    set_id_t       set_id;
    int unsigned   left;
    int unsigned   phases;
    int unsigned   non_monotone_sets;

    function new();
      profile = new();
      set_id  = '0;
      left    = 0;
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

    // Thresholds as the coefficient unit forms them, or arbitrary ones
    function void new_set();
      int level[LEVELS];
      int mid[THRESHOLDS];
      int tap;
      bit ordered;

      set_id = set_id + 1'b1;
      case (profile.thresh_kind)
        THRESH_ORDERED, THRESH_PROGRAMMED: begin
          for (int l = 0; l < LEVELS; l++) level[l] = pick(-128, 127);
          level.sort();
          for (int i = 0; i < THRESHOLDS; i++)
          mid[i] = profile.thresh_kind == THRESH_ORDERED ? (level[i] + level[i+1]) >>> 1 : level[i];
          tap = (pick(-1, 1) == 0) ? pick(-128, 127) : pick(-24, 24);
          for (int j = 0; j < LEVELS; j++)
          for (int i = 0; i < THRESHOLDS; i++) thresh[j][i] = thresh_t'(mid[i] + tap * (2 * j - 3));
        end
        THRESH_RANDOM: begin
          for (int j = 0; j < LEVELS; j++)
          for (int i = 0; i < THRESHOLDS; i++)
          thresh[j][i] = thresh_t'(pick(0, 3) == 0 ? pick(-512, 511) : pick(-140, 140));
        end
        default: begin
          for (int j = 0; j < LEVELS; j++)
          for (int i = 0; i < THRESHOLDS; i++)
          case ($urandom_range(
              0, 5
          ))
            0: thresh[j][i] = thresh_t'(-512);
            1: thresh[j][i] = thresh_t'(511);
            2: thresh[j][i] = thresh_t'(-128);
            3: thresh[j][i] = thresh_t'(127);
            4: thresh[j][i] = thresh_t'(128);
            default: thresh[j][i] = thresh_t'(-129);
          endcase
        end
      endcase

      ordered = 1'b1;
      for (int j = 0; j < LEVELS; j++)
      if (thresh[j][0] > thresh[j][1] || thresh[j][1] > thresh[j][2]) ordered = 1'b0;
      if (!ordered) non_monotone_sets++;
    endfunction

    function sample_t new_sample();
      case (profile.y_kind)
        Y_UNIFORM: return sample_t'(pick(-128, 127));
        Y_NEAR:
        return sample_t'(clip(
            int'(thresh[$urandom_range(
                0, LEVELS-1
            )][$urandom_range(
                0, THRESHOLDS-1
            )]) + pick(
                -1, 1
            ),
            -128,
            127
        ));
        default: return (pick(0, 1) != 0) ? sample_t'(127) : sample_t'(-128);
      endcase
    endfunction

    function dfe_cycle next();
      dfe_cycle c = new();
      if (left == 0) new_phase();
      left--;
      if ($urandom_range(1, 100) <= profile.set_change_pct) new_set();
      c.rst_n    = !($urandom_range(1, 1000) <= profile.hard_pct);
      c.soft_rst = $urandom_range(1, 100) <= profile.soft_pct;
      c.valid    = $urandom_range(1, 100) <= profile.valid_pct;
      c.set_id   = set_id;
      c.thresh   = thresh;
      foreach (c.y[n]) c.y[n] = new_sample();
      return c;
    endfunction
  endclass

  // ===========================================================================
  // Serial recursion reference
  // ===========================================================================
  class dfe_word;
    longint unsigned cycle;
    y_word_t         y;
    thresh_table_t   thresh;
    dec_t            carry;
    dec_word_t       dec;
  endclass

  class dfe_reference;
    dfe_word     in_flight       [$];
    dec_t        carry;
    dfe_word     out;
    int unsigned carries_nonzero;

    function new();
      carry = '0;
    endfunction

    static function dec_t decide(sample_t y, thresh_table_t t, dec_t previous);
      dec_t d = '0;
      for (int i = 0; i < THRESHOLDS; i++) if (int'(y) >= int'(t[previous][i])) d++;
      return d;
    endfunction

    // Edge at the end of cycle; out is the word expected in the next cycle
    function void step(longint unsigned cycle, dfe_cycle c);
      bit clear = !c.rst_n || c.soft_rst;
      out = null;

      if (clear) begin
        in_flight.delete();
        carry = '0;
      end else if (c.valid) begin
        dfe_word w = new();
        w.cycle  = cycle;
        w.y      = c.y;
        w.thresh = c.thresh;
        in_flight.push_back(w);
      end

      if (in_flight.size() > 0 && in_flight[0].cycle + longint'(LATENCY) == cycle + 1) begin
        dec_t previous;
        out       = in_flight.pop_front();
        out.carry = carry;
        if (carry != 0) carries_nonzero++;
        previous = carry;
        foreach (out.dec[n]) begin
          out.dec[n] = decide(out.y[n], out.thresh, previous);
          previous   = out.dec[n];
        end
        carry = previous;
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  class dfe_scoreboard;
    int unsigned checks;
    int unsigned errors;

    function void report(string what, dfe_word w, string seen);
      string s;
      errors++;
      if (errors > REPORT_LIMIT) return;
      $display("%s mismatch at cycle %0d", NAME, w == null ? -1 : longint'(w.cycle));
      if (w != null) begin
        s = "";
        foreach (w.y[n]) s = {s, $sformatf(" %0d", w.y[n])};
        $display("  stimulus: word offered in cycle %0d, carry %0d, y =%s", w.cycle, w.carry, s);
        s = "";
        for (int j = 0; j < LEVELS; j++)
        s = {s, $sformatf(" [%0d %0d %0d]", w.thresh[j][0], w.thresh[j][1], w.thresh[j][2])};
        $display("  thresholds t[j][i] =%s", s);
        s = "";
        foreach (w.dec[n]) s = {s, $sformatf("%0d", w.dec[n])};
        $display("  expected: o_valid 1, o_dec (symbol 0 first) %s", s);
      end else begin
        $display("  expected: o_valid 0");
      end
      $display("  seen: %s (%s)", seen, what);
    endfunction

    function void compare(dfe_word expected, logic valid, dec_t dec[SYMBOLS],
                          longint unsigned cycle);
      string s;
      if (expected == null) begin
        if (valid !== 1'b0)
          report("o_valid", null, $sformatf("o_valid %b in cycle %0d", valid, cycle));
        return;
      end
      checks++;
      s = "";
      foreach (dec[n]) s = {s, $sformatf("%0d", dec[n])};
      if (valid !== 1'b1) begin
        report("o_valid", expected, $sformatf("o_valid %b in cycle %0d", valid, cycle));
        return;
      end
      foreach (dec[n])
      if (dec[n] !== expected.dec[n]) begin
        report($sformatf("first at symbol %0d", n), expected, $sformatf(
               "o_dec %s in cycle %0d", s, cycle));
        return;
      end
    endfunction
  endclass

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                   clk;
  logic                   rst_n;
  logic                   soft_rst;
  logic                   valid;
  sample_t  [SYMBOLS-1:0] y;
  dfe_set_t               set;
  logic                   out_valid;
  dec_t     [SYMBOLS-1:0] out_dec;

  gbk_dfe #(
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
  dfe_generator    generator;
  dfe_reference    reference;
  dfe_scoreboard   scoreboard;
  dfe_cycle        current;
  dfe_word         expected;
  longint unsigned cycle;
  int unsigned     cycles;
  int unsigned     hard_resets;
  int unsigned     soft_resets;

  task automatic drive(dfe_cycle c);
    sample_t  [SYMBOLS-1:0] y_word;
    dfe_set_t               set_word;
    for (int n = 0; n < SYMBOLS; n++) y_word[n] = c.y[n];
    set_word.set_id = c.set_id;
    for (int j = 0; j < LEVELS; j++)
      for (int i = 0; i < THRESHOLDS; i++) set_word.spec_thresh[j][i] = c.thresh[j][i];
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
    cycle         = 0;

    // Hard reset to start
    current       = generator.next();
    current.rst_n = 1'b0;
    drive(current);
    repeat (3) begin
      @(posedge clk);
      reference.step(cycle, current);
      cycle++;
    end
    expected = reference.out;

    while (cycle < longint'(cycles)) begin
      current = generator.next();
      drive(current);
      @(posedge clk);
      foreach (seen[n]) seen[n] = out_dec[n];
      scoreboard.compare(expected, out_valid, seen, cycle);
      reference.step(cycle, current);
      expected = reference.out;
      if (!current.rst_n) hard_resets++;
      if (current.soft_rst) soft_resets++;
      cycle++;
    end

    $display("%s: %0d cycles, %0d phases, %0d words, %0d hard and %0d soft reset cycles", NAME,
             cycle, generator.phases, scoreboard.checks, hard_resets, soft_resets);
    $display("%s: %0d non-monotone sets, %0d words with a non-zero carry", NAME,
             generator.non_monotone_sets, reference.carries_nonzero);
    if (scoreboard.errors == 0 && scoreboard.checks > 0) begin
      $display("TEST PASSED: %s checks=%0d", NAME, scoreboard.checks);
      $finish;
    end else begin
      $display("TEST FAILED: %s errors=%0d", NAME, scoreboard.errors == 0 ? 1 : scoreboard.errors);
      $fatal(1, "%s: %0d mismatches in %0d words", NAME, scoreboard.errors, scoreboard.checks);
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
