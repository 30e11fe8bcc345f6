// =============================================================================
// gbk_test_reset_pkg.sv : top-level tests of register access and resets
// =============================================================================

package gbk_test_reset_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;
  import gbk_test_cdr_pkg::*;

  import "DPI-C" function int gbk_ref_adapt_in_flight();
  import "DPI-C" function longint unsigned gbk_ref_adapt_update_cycle();
  import "DPI-C" function int gbk_ref_cal_window_left();
  import "DPI-C" function int gbk_ref_cal_window_age();
  import "DPI-C" function int unsigned gbk_ref_reg_value(input int unsigned addr);

  // ---------------------------------------------------------------------------
  // Registers of the access tests
  // ---------------------------------------------------------------------------
  localparam int PLAIN_FLOOR = 0, PLAIN_STEP = 1, SHADOW_LEVELS = 2, SHADOW_DFE = 3;
  localparam int TARGETS = 4;
  localparam bit [15:0] TARGET_ADDR[TARGETS] = '{
      ADDR_CAL_FLOOR,
      ADDR_ADAPT_STEP,
      ADDR_LEVELS,
      ADDR_DFE_TAP
  };
  localparam bit [15:0] TARGET_ACT[TARGETS] = '{16'h0, 16'h0, ADDR_ACT_LEVELS, ADDR_ACT_DFE_TAP};
  localparam bit [31:0] TARGET_RESET[TARGETS] = '{
      32'h5000_6000,
      32'h0000_2222,
      32'h6020_E0A0,
      32'h0000_0009
  };
  localparam bit [31:0] TARGET_MASK[TARGETS] = '{
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF
  };
  localparam bit [4:0] TARGET_GROUP[TARGETS] = '{5'h00, 5'h00, 5'h04, 5'h02};

  // Where a hard reset meets a write, relative to its setup cycle
  localparam int RESET_SETUP = 0, RESET_ACCESS = 1, RESET_SETUP_AGAIN = 2, RESET_ACCESS_AGAIN = 3;
  localparam int RESET_PLACES = 4;

  // ===========================================================================
  // Register mirror from the datasheet rules
  // ===========================================================================
  class gbk_reg_mirror;
    bit     [31:0] value       [TARGETS];
    bit     [31:0] active      [TARGETS];
    bit     [31:0] active_old  [TARGETS];
    int            set_id;
    int            set_id_old;
    longint        commit_done;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (value[i]) begin
        value[i]      = TARGET_RESET[i];
        active[i]     = TARGET_RESET[i];
        active_old[i] = TARGET_RESET[i];
      end
      set_id      = 0;
      set_id_old  = 0;
      commit_done = -10;
    endfunction

    function void write(int target, bit [31:0] data, bit [3:0] strb);
      for (int b = 0; b < 4; b++) if (strb[b]) value[target][8*b+:8] = data[8*b+:8];
      value[target] &= TARGET_MASK[target];
    endfunction

    // Groups reach the active set and SET_ID two cycles after the commit
    function void commit(bit [31:0] data, bit [3:0] strb, longint done);
      bit [4:0] groups = strb[0] ? data[4:0] : 5'd0;
      if (groups == 0) return;
      active_old  = active;
      set_id_old  = set_id;
      commit_done = done;
      foreach (value[i]) if (groups & TARGET_GROUP[i]) active[i] = value[i];
      set_id = (set_id + 1) % 32;
    endfunction

    function bit [31:0] active_at(int target, longint setup);
      return setup >= commit_done + 2 ? active[target] : active_old[target];
    endfunction

    function int set_id_at(longint setup);
      return setup >= commit_done + 2 ? set_id : set_id_old;
    endfunction
  endclass

  // ===========================================================================
  // APB setup decode, held accesses and back-to-back transfers
  // ===========================================================================
  class gbk_reset_apb_test extends gbk_test;
    localparam int KIND_WRITE = 0, KIND_READ = 1, KIND_ACT = 2, KIND_COMMIT = 3, KIND_SET_ID = 4;
    localparam int KIND_ABANDON = 5;
    localparam int KINDS = 6;

    typedef struct {
      gbk_apb_item item;
      int          kind;
      int          target;
    } operation_t;

    gbk_reg_mirror mirror;
    int            place_count[RESET_PLACES][    3];
    int            pair_count [       KINDS][KINDS];

    function new(gbk_env env);
      super.new(env);
      mirror = new();
    endfunction

    static function string place_name(int place);
      case (place)
        RESET_SETUP:       return "reset from the setup cycle";
        RESET_ACCESS:      return "reset from the access phase";
        RESET_SETUP_AGAIN: return "reset from the setup cycle and again when due";
        default:           return "reset from the access phase and again when due";
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Operations and their checks against the mirror
    // -------------------------------------------------------------------------
    function operation_t post_op(int kind, int target, int idle);
      operation_t        op;
      bit         [31:0] data = $urandom;
      bit         [ 3:0] strb = $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
      op.kind   = kind;
      op.target = target;
      case (kind)
        KIND_WRITE: op.item = env.apb.post(1'b1, TARGET_ADDR[target], data, strb, idle);
        KIND_READ: op.item = env.apb.post(1'b0, TARGET_ADDR[target], 0, 4'h0, idle);
        KIND_ACT: op.item = env.apb.post(1'b0, TARGET_ACT[target], 0, 4'h0, idle);
        KIND_COMMIT:
        op.item = env.apb.post(1'b1, ADDR_COMMIT, 32'($urandom_range(1, 31)), 4'hF, idle);
        KIND_SET_ID: op.item = env.apb.post(1'b0, ADDR_SET_ID, 0, 4'h0, idle);
        default: begin
          op.item = env.apb.post(
              $urandom_range(
                  1
              ) == 1,
              $urandom_range(
                  1
              ) ? ADDR_COMMIT : TARGET_ADDR[target],
              data,
              strb,
              idle
          );
          op.item.abandon = 1'b1;
        end
      endcase
      return op;
    endfunction

    function void check_value(string what, operation_t op, bit [31:0] expected);
      env.log.checks++;
      if (op.item.rdata !== expected || op.item.slverr)
        env.log.error($sformatf(
                      "%s: read 0x%04h in cycle %0d = %h, PSLVERR %b, datasheet %h",
                      what,
                      op.item.addr,
                      op.item.done_cycle,
                      op.item.rdata,
                      op.item.slverr,
                      expected
                      ));
    endfunction

    // Completed operations in order, each against the mirror as it stood
    function void settle_op(string what, operation_t op);
      longint setup = op.item.done_cycle - 1;
      env.log.checks++;
      if (!op.item.done)
        env.log.error($sformatf("%s: access to 0x%04h never completed", what, op.item.addr));
      case (op.kind)
        KIND_WRITE: mirror.write(op.target, op.item.wdata, op.item.strb);
        KIND_READ: check_value(what, op, mirror.value[op.target]);
        KIND_ACT: check_value(what, op, mirror.active_at(op.target, setup));
        KIND_COMMIT: mirror.commit(op.item.wdata, op.item.strb, op.item.done_cycle);
        KIND_SET_ID: check_value(what, op, 32'(mirror.set_id_at(setup)));
        default: ;
      endcase
    endfunction

    task check_all(string what);
      operation_t ops[$];
      foreach (TARGET_ADDR[i]) begin
        ops.push_back(post_op(KIND_READ, i, 0));
        if (TARGET_GROUP[i] != 0) ops.push_back(post_op(KIND_ACT, i, 0));
      end
      ops.push_back(post_op(KIND_SET_ID, 0, 0));
      env.apb.wait_all();
      foreach (ops[i]) settle_op(what, ops[i]);
    endtask

    // Contents away from the reset values, then the active set from them
    task move_away();
      operation_t ops[$];
      foreach (TARGET_ADDR[i]) ops.push_back(post_op(KIND_WRITE, i, $urandom_range(1)));
      ops.push_back(post_op(KIND_COMMIT, 0, 0));
      env.apb.wait_all();
      foreach (ops[i]) settle_op("contents before the reset", ops[i]);
    endtask

    // -------------------------------------------------------------------------
    // Hard reset against one access, placed cycle by cycle
    // -------------------------------------------------------------------------
    // Reset pattern from the setup cycle on, one entry a cycle. A second
    // reset falls in the cycle in which the held access would complete.
    task reset_pattern(int place, int length, output bit low[$]);
      low.delete();
      if (place == RESET_ACCESS || place == RESET_ACCESS_AGAIN) low.push_back(1'b0);
      repeat (length) low.push_back(1'b1);
      if (place == RESET_SETUP_AGAIN || place == RESET_ACCESS_AGAIN) begin
        low.push_back(1'b0);
        repeat (1 + $urandom_range(2)) low.push_back(1'b1);
      end
    endtask

    task held_access(int place, int which);
      bit         low                                                                [$];
      int         length = 1 + $urandom_range(3);
      int         target = which == 0 ? PLAIN_FLOOR : which == 1 ? SHADOW_LEVELS : 0;
      int         kind = which == 2 ? KIND_COMMIT : KIND_WRITE;
      longint     setup;
      longint     last_low;
      operation_t op;
      string      what;

      move_away();
      reset_pattern(place, length, low);
      what = $sformatf(
          "%s, %s",
          place_name(
              place
          ),
          which == 2 ? "COMMIT" : which == 1 ? "shadow LEVELS" : "CAL_FLOOR"
      );

      @(posedge env.lane.clk);
      #1;
      op    = post_op(kind, target, 0);
      setup = env.cycle;
      foreach (low[i]) begin
        env.reset_left = int'(low[i]);
        if (low[i]) last_low = env.cycle;
        @(posedge env.lane.clk);
        #1;
      end
      env.apb.wait_done(op.item);

      // Completion in the second cycle after the last reset cycle
      env.log.checks++;
      if (op.item.done_cycle != last_low + 2)
        env.log.error($sformatf(
                      "%s: setup in cycle %0d, last reset cycle %0d, completed in %0d, expected %0d",
                      what,
                      setup,
                      last_low,
                      op.item.done_cycle,
                      last_low + 2
                      ));
      env.log.checks++;
      if (op.item.slverr) env.log.error($sformatf("%s: PSLVERR", what));

      // Applied to the reset contents
      mirror.reset();
      settle_op(what, op);
      check_all(what);
      place_count[place][which]++;
    endtask

    // -------------------------------------------------------------------------
    // Setup phases left without an access phase
    // -------------------------------------------------------------------------
    task abandoned(int round);
      operation_t ops                                  [$];
      int         target = $urandom_range(TARGETS - 1);
      ops.push_back(post_op(KIND_ABANDON, target, $urandom_range(1)));
      if (round % 2 == 0) ops.push_back(post_op(KIND_READ, target, 1));
      else ops.push_back(post_op(KIND_ABANDON, $urandom_range(TARGETS - 1), 1));
      env.apb.wait_all();
      foreach (ops[i]) settle_op("abandoned setup phase", ops[i]);
      check_all("after an abandoned setup phase");
    endtask

    // -------------------------------------------------------------------------
    // Transfers with no idle cycle between them
    // -------------------------------------------------------------------------
    task pair(int first, int second, int target);
      operation_t ops[2];
      ops[0] = post_op(first, target, $urandom_range(1));
      ops[1] = post_op(second, target, 0);
      env.apb.wait_all();
      foreach (ops[i]) settle_op($sformatf("transfers %0d then %0d", first, second), ops[i]);
      env.log.checks++;
      if (ops[1].item.done_cycle != ops[0].item.done_cycle + 2)
        env.log.error($sformatf(
                      "back-to-back transfers completed in cycles %0d and %0d",
                      ops[0].item.done_cycle,
                      ops[1].item.done_cycle
                      ));
      pair_count[first][second]++;
    endtask

    task random_mix(int count);
      operation_t ops[$];
      for (int i = 0; i < count; i++) begin
        int kind = $urandom_range(KINDS - 1);
        int target = $urandom_range(TARGETS - 1);
        int idle = $urandom_range(3) == 0 ? $urandom_range(1, 2) : 0;
        if (kind == KIND_ACT && TARGET_GROUP[target] == 0) target = SHADOW_LEVELS;
        if (ops.size() > 0 && ops[$].kind == KIND_ABANDON && idle == 0) idle = 1;
        ops.push_back(post_op(kind, target, idle));
      end
      env.apb.wait_all();
      foreach (ops[i]) settle_op("random mix", ops[i]);
    endtask

    task body();
      int rounds = cfg.words / 200;
      if (rounds < 2) rounds = 2;
      env.adc.gap_pct = 10;

      // Hard reset in each cycle of a write that it holds
      for (int round = 0; round < rounds; round++)
        for (int place = 0; place < RESET_PLACES; place++)
          for (int which = 0; which < 3; which++) held_access(place, which);

      // The first access in the first cycle after a hard reset
      env.apb.hold_in_reset = 1'b1;
      env.reset_left = 1 + $urandom_range(3);
      @(posedge env.lane.clk);
      mirror.reset();
      check_all("first access after a hard reset");
      env.apb.hold_in_reset = 1'b0;

      for (int round = 0; round < 4 * rounds; round++) abandoned(round);

      // Pairs on one register, the shadow commit and the ACT read after it
      for (int round = 0; round < rounds; round++) begin
        foreach (TARGET_ADDR[target]) begin
          pair(KIND_WRITE, KIND_WRITE, target);
          pair(KIND_WRITE, KIND_READ, target);
          pair(KIND_READ, KIND_WRITE, target);
          if (TARGET_GROUP[target] != 0) begin
            pair(KIND_WRITE, KIND_COMMIT, target);
            pair(KIND_COMMIT, KIND_ACT, target);
            pair(KIND_COMMIT, KIND_SET_ID, target);
          end
        end
      end

      for (int round = 0; round < rounds; round++) begin
        random_mix(40);
        if (round % 4 == 3) held_access($urandom_range(RESET_PLACES - 1), $urandom_range(2));
      end
      check_all("end of the random mix");

      foreach (place_count[place, which]) begin
        env.log.checks++;
        if (place_count[place][which] == 0)
          env.log.error($sformatf("%s, target %0d, ran zero times", place_name(place), which));
      end
      $display("reset_apb: %0d held accesses per place and target, %0d abandoned setups", rounds,
               4 * rounds);
    endtask
  endclass

  // ===========================================================================
  // Soft reset of a locked link
  // ===========================================================================
  class gbk_reset_link_test extends gbk_cdr_test;
    localparam int EVENT_COMMIT = 0, EVENT_UPDATE = 1, EVENT_CLOSE = 2, EVENT_TRIM = 3;
    localparam int EVENTS = 4;
    localparam int EARLY = 3;
    localparam int LATE = 3;
    localparam int RELOCK_BUDGET = 8000;
    localparam int TRIES = 20;
    localparam bit [31:0] IRQ_ALL = 32'h1FF;
    localparam bit [31:0] IRQ_LOL = 32'h040;
    localparam bit [31:0] CAL_WINDOW_SHORT = 32'h48;
    localparam bit [31:0] CAL_RUN = 32'h17;
    localparam bit [31:0] ADAPT_RUN = 32'h641;
    localparam bit [31:0] MON_RUN = 32'h0A01;
    localparam real LEVEL_SCALE = 0.8;

    // Window end from the model, measured on the first windows
    int     window_lag;
    bit     window_known;
    int     hits          [EVENTS][EARLY+LATE+1];

    // First unlocked cycle of the model's CDR from lock_from on
    bit     watching;
    longint lock_from;
    longint unlocked_from;
    int     lost_before;

    function new(gbk_env env);
      super.new(env);
    endfunction

    static function string event_name(int kind);
      case (kind)
        EVENT_COMMIT: return "commit";
        EVENT_UPDATE: return "adaptation update";
        EVENT_CLOSE:  return "calibration and skew window close";
        default:      return "calibration trim update";
      endcase
    endfunction

    task at_cycle(longint target);
      while (env.cycle < target) begin
        @(posedge env.lane.clk);
        #1;
      end
    endtask

    task sync();
      @(posedge env.lane.clk);
      #1;
    endtask

    task watch_lock();
      bit [31:0] status;
      forever begin
        sync();
        status = gbk_ref_reg_value(ADDR_CDR_STATUS);
        if (!watching || env.cycle < lock_from || unlocked_from >= 0) continue;
        if (!status[CDR_LOCKED_BIT]) unlocked_from = env.cycle;
      end
    endtask

    // -------------------------------------------------------------------------
    // What soft reset keeps
    // -------------------------------------------------------------------------
    // Ports sampled after the edge, with a trim written by a loop before the
    // reset given two cycles to land
    task watch_kept(string what, int cycles);
      logic [MAX_INTERLEAVES*TRIM_BITS-1:0] trim [3];
      logic [                          6:0] code;
      sync();
      trim[0] = env.lane.trim_offset;
      trim[1] = env.lane.trim_gain;
      trim[2] = env.lane.trim_delay;
      code    = env.lane.pi_code;
      repeat (cycles) begin
        sync();
        env.log.checks++;
        if (env.lane.trim_offset !== trim[0] || env.lane.trim_gain !== trim[1] ||
            env.lane.trim_delay !== trim[2])
          env.log.error($sformatf("%s: a trim code moved in cycle %0d", what, env.cycle));
        if (env.lane.pi_code !== code)
          env.log.error($sformatf(
                        "%s: o_pi_code moved from %0d to %0d in cycle %0d",
                        what,
                        code,
                        env.lane.pi_code,
                        env.cycle
                        ));
      end
    endtask

    // TRIM and RES of a few interleaves, then the active set with SET_ID
    task read_kept(output bit [31:0] trims[$], output bit [31:0] active[$]);
      bit [31:0] data;
      trims.delete();
      active.delete();
      for (int k = 0; k < cfg.interleaves; k += 1 + cfg.interleaves / 4) begin
        read(ADDR_TRIM + 16'(4 * k), data);
        trims.push_back(data);
        read(ADDR_RES + 16'(4 * k), data);
        trims.push_back(data);
      end
      for (int k = 0; k < FFE_TAPS; k++) begin
        read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
        active.push_back(data);
      end
      foreach (TARGET_ACT[i]) begin
        if (TARGET_ACT[i] == 0) continue;
        read(TARGET_ACT[i], data);
        active.push_back(data);
      end
      read(ADDR_SET_ID, data);
      active.push_back(data);
    endtask

    // Kept values against an earlier read. The active set is compared only
    // when SET_ID is unchanged, because an adaptation write can land in the
    // three cycles before the soft reset comes into force.
    function void compare_kept(string what, bit [31:0] trims[$], bit [31:0] active[$],
                               bit [31:0] trims_then[$], bit [31:0] active_then[$]);
      env.log.checks++;
      if (trims != trims_then) env.log.error($sformatf("%s: a TRIM or RES read changed", what));
      if (active[$] != active_then[$]) return;
      env.log.checks++;
      if (active != active_then) env.log.error($sformatf("%s: the active set changed", what));
    endfunction

    task check_irq(string what, bit [31:0] mask);
      bit [31:0] data;
      read(ADDR_IRQ_STATUS, data);
      env.log.checks++;
      if ((data & mask) != 0)
        env.log.error($sformatf("%s: IRQ_STATUS %h in cycle %0d", what, data, env.cycle));
    endtask

    task wait_relock(string what, bit [31:0] mask);
      bit [31:0] status;
      longint    start = env.cycle;
      do begin
        check_irq(what, mask);
        read(ADDR_CDR_STATUS, status);
        env.wait_cycles(STATUS_POLL);
      end while (!status[CDR_LOCKED_BIT] && env.cycle < start + RELOCK_BUDGET);
      env.log.checks++;
      if (!status[CDR_LOCKED_BIT])
        env.log.error($sformatf("%s: no relock within %0d cycles", what, RELOCK_BUDGET));
    endtask

    // Release with a read in the first cycle out of soft reset
    task release_soft();
      post_write(ADDR_CTRL, 32'h0, 4'hF, 0);
      post_read(ADDR_STATUS, 2);
      env.apb.wait_all();
    endtask

    // -------------------------------------------------------------------------
    // Entry and exit on a locked link, every cause enabled
    // -------------------------------------------------------------------------
    task entry_exit(int round);
      bit          [31:0] trims                                                        [$];
      bit          [31:0] active                                                       [$];
      bit          [31:0] trims_then                                                   [$];
      bit          [31:0] active_then                                                  [$];
      bit          [31:0] code;
      bit          [31:0] code_then;
      longint             done;
      string              what = $sformatf("soft reset %0d of the locked link", round);
      gbk_apb_item        item;

      // Kept values read early in a window, so that no trim update comes
      // before the window restarts in the soft reset
      do sync(); while (!counting() || gbk_ref_cal_window_left() < 200);
      read_kept(trims_then, active_then);
      write(ADDR_IRQ_STATUS, IRQ_ALL);
      check_irq({what, ", before"}, IRQ_ALL);

      // IRQ_STATUS polled back to back through the entry
      item = env.apb.post(1'b1, ADDR_CTRL, 32'h1, 4'hF, 0);
      repeat (6) post_read(ADDR_IRQ_STATUS, 0);
      post_read(ADDR_STATUS, 0);
      env.apb.wait_done(item);
      done = item.done_cycle;
      env.apb.wait_all();
      at_cycle(done + 3 + cfg.latency + 4);
      watch_kept(what, cfg.latency + 8);
      read_kept(trims, active);
      compare_kept({what, ", in force"}, trims, active, trims_then, active_then);
      read(ADDR_PI_CODE, code_then);
      check_irq({what, ", in force"}, IRQ_ALL);
      env.wait_cycles($urandom_range(40));
      read_kept(trims_then, active_then);
      compare_kept({what, ", later in force"}, trims_then, active_then, trims, active);
      read(ADDR_PI_CODE, code);
      env.log.checks++;
      if (code != code_then)
        env.log.error($sformatf("%s: PI_CODE %0d, earlier %0d", what, code, code_then));

      // Exit, then the relock
      release_soft();
      repeat (4) post_read(ADDR_IRQ_STATUS, 0);
      env.apb.wait_all();
      read_kept(trims, active);
      compare_kept({what, ", after"}, trims, active, trims_then, active_then);
      wait_relock(what, IRQ_ALL);

      // The relocked CDR can lose lock again while the frequency accumulator
      // still holds the detector's start-up kick, and LOL is then expected
      unlocked_from = -1;
      lock_from     = env.cycle;
      watching      = 1'b1;
      env.wait_cycles(4 * STATUS_POLL);
      watching = 1'b0;
      check_irq({what, ", after the relock"}, unlocked_from < 0 ? IRQ_ALL : IRQ_ALL & ~IRQ_LOL);
    endtask

    // -------------------------------------------------------------------------
    // Event cycles
    // -------------------------------------------------------------------------
    // Counting runs one word a cycle once the window is this old
    function bit counting();
      return gbk_ref_cal_window_age() >= 16 && gbk_ref_cal_window_left() >= 0;
    endfunction

    // Cycle in which the model reports the running window full, or -1
    task window_end(output longint last, input int margin);
      int left;
      last = -1;
      repeat (4 * (1 << 8) + 64) begin
        left = gbk_ref_cal_window_left();
        if (counting() && left >= margin) begin
          last = env.cycle + left + window_lag;
          return;
        end
        sync();
      end
    endtask

    // The offset from the model's count to the full window, taken twice
    task measure_window();
      int     seen  [2];
      int     left;
      longint start;
      for (int pass = 0; pass < 2; pass++) begin
        do sync(); while (!counting());
        left  = gbk_ref_cal_window_left();
        start = env.cycle;
        while (gbk_ref_cal_window_left() >= 0) sync();
        seen[pass] = int'(env.cycle - start) - left;
      end
      window_lag   = seen[1];
      window_known = seen[0] == seen[1];
      env.log.checks++;
      if (!window_known)
        env.log.error($sformatf(
                      "window end %0d and %0d cycles from the model's count", seen[0], seen[1]));
      $display("reset_link: window full %0d cycles after the model's count", window_lag);
    endtask

    task update_cycle(output longint update, input int margin);
      update = -1;
      repeat (RELOCK_BUDGET) begin
        if (gbk_ref_adapt_in_flight() &&
            longint'(gbk_ref_adapt_update_cycle()) > env.cycle + margin) begin
          update = longint'(gbk_ref_adapt_update_cycle());
          return;
        end
        sync();
      end
    endtask

    // -------------------------------------------------------------------------
    // Soft reset in force from cycle event + offset
    // -------------------------------------------------------------------------
    task place(int kind, int offset, output bit placed);
      longint      target;
      longint      first;
      gbk_apb_item item;
      gbk_apb_item commit_item;
      string       what = $sformatf("soft reset at %0d from a %s", offset, event_name(kind));

      placed = 1'b0;
      env.apb.wait_all();

      // A loss of lock of the running link before the entry voids the
      // placement, so LOL is cleared here and the model's lock is watched
      write(ADDR_IRQ_STATUS, IRQ_LOL);
      unlocked_from = -1;
      lock_from     = env.cycle - 2;
      watching      = 1'b1;

      case (kind)
        EVENT_COMMIT: begin
          // A commit can complete two cycles after the CTRL write at the
          // earliest, which leaves offsets +2 and +3 out of reach
          if (offset > 1) return;
          shadow_from_active();
          sync();
          item = env.apb.post(1'b1, ADDR_CTRL, 32'h1, 4'hF, 0);
          commit_item =
              env.apb.post(1'b1, ADDR_COMMIT, 32'($urandom_range(1, 31)), 4'hF, 1 - offset);
          env.apb.wait_all();
          first = item.done_cycle + 3;
          env.log.checks++;
          if (first - commit_item.done_cycle != offset)
            env.log.error(
                $sformatf(
                "%s: commit in cycle %0d, soft reset from %0d", what, commit_item.done_cycle, first
                ));
          placed = 1'b1;
        end
        default: begin
          longint event_cycle;
          if (kind == EVENT_UPDATE) update_cycle(event_cycle, 8);
          else begin
            window_end(event_cycle, 12);
            // Close two cycles after the full window, first trim five later
            if (event_cycle >= 0) event_cycle += kind == EVENT_CLOSE ? 1 : 6;
          end
          if (event_cycle < 0) begin
            env.log.error($sformatf("%s: no event found", what));
            return;
          end
          target = event_cycle + offset - 3;
          at_cycle(target - 1);
          item = env.apb.post(1'b1, ADDR_CTRL, 32'h1, 4'hF, 0);
          env.apb.wait_done(item);
          first  = item.done_cycle + 3;
          placed = item.done_cycle == target;
        end
      endcase

      post_read(ADDR_STATUS, 0);
      post_read(ADDR_IRQ_STATUS, 0);
      env.apb.wait_all();
      at_cycle(first + cfg.latency + 4);
      watching = 1'b0;
      watch_kept(what, 2 + $urandom_range(cfg.latency));
      release_soft();

      // Entry, exit and relock on a link locked up to the entry
      if (unlocked_from >= 0 && unlocked_from < first) begin
        placed = 1'b0;
        lost_before++;
        wait_relock(what, 0);
        return;
      end
      wait_relock(what, IRQ_LOL);
    endtask

    // Shadows loaded from the active set, so that a commit changes nothing
    // that adaptation has reached
    task shadow_from_active();
      bit [31:0] data;
      for (int k = 0; k < FFE_TAPS; k++) begin
        read(ADDR_ACT_FFE_TAP + 16'(4 * k), data);
        post_write(ADDR_FFE_TAP + 16'(4 * k), data);
      end
      for (int k = 0; k < 6; k++) begin
        read(ADDR_ACT_FFE_CURSOR + 16'(4 * k), data);
        post_write(ADDR_FFE_CURSOR + 16'(4 * k), data);
      end
      env.apb.wait_all();
    endtask

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------
    task body();
      bit locked;
      // The case's amplitude reaches full scale now and then, and CLIP would
      // hide a cause raised by the reset, so the channel runs 2 dB lower with
      // the levels and the DFE tap scaled to match
      setup_channel();
      amplitude = LEVEL_SCALE * amplitude;
      program_case(LEVEL_SCALE);
      lock_for_test(0.0, 1'b0, "locked link", locked);
      if (!locked) begin
        env.log.error("the link never locked");
        return;
      end

      // Adaptation and skew move the lock point away from the case's
      // optimum, so the channel phase is no longer held to the locked symbol
      slot_valid = 1'b0;

      // Monitor, adaptation and calibration running, every cause enabled
      write(ADDR_MON_CTRL, MON_RUN);
      write(ADDR_ADAPT_CTRL, ADAPT_RUN);
      write(ADDR_CAL_WINDOW, CAL_WINDOW_SHORT);
      write(ADDR_CAL_CTRL, CAL_RUN);
      write(ADDR_IRQ_ENABLE, IRQ_ALL);
      env.wait_cycles(2000);
      fork
        watch_lock();
      join_none
      for (int round = 0; round < 3; round++) entry_exit(round);

      measure_window();
      for (int kind = 0; kind < EVENTS; kind++)
        for (int offset = -EARLY; offset <= LATE; offset++) begin
          bit placed;
          int tries;
          if (kind == EVENT_COMMIT && offset > 1) continue;
          do begin
            place(kind, offset, placed);
            tries++;
          end while (!placed && tries < TRIES);
          env.log.checks++;
          if (!placed)
            env.log.error($sformatf(
                          "%s at %0d: not placed in %0d tries", event_name(kind), offset, TRIES));
          else hits[kind][offset+EARLY]++;
        end

      for (int kind = 0; kind < EVENTS; kind++) begin
        string line = "";
        for (int i = 0; i <= EARLY + LATE; i++)
        line = {line, $sformatf(" %0d:%0d", i - EARLY, hits[kind][i])};
        $display("reset_link: %s offsets%s", event_name(kind), line);
      end
      $display("reset_link: %0d placements tried again after a loss of lock before the entry",
               lost_before);
      report_symbols();
    endtask
  endclass

  // ===========================================================================
  // Factory
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_reset_apb_test  apb;
    gbk_reset_link_test link;
    case (name)
      "reset_apb": begin
        apb = new(env);
        return apb;
      end
      "reset_link": begin
        link = new(env);
        return link;
      end
      default: return null;
    endcase
  endfunction

endpackage
