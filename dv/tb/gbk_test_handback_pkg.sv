// =============================================================================
// gbk_test_handback_pkg.sv : calibration enables cleared around updates
// =============================================================================

package gbk_test_handback_pkg;

  import gbk_pkg::*;
  import gbk_tb_pkg::*;
  import gbk_test_pkg::*;
  import gbk_test_cal_pkg::*;

  // Window and settle block reports of the model, used to place stimulus
  import "DPI-C" function longint gbk_ref_cal_close_cycle();
  import "DPI-C" function int gbk_ref_cal_window_kept();
  import "DPI-C" function int gbk_ref_cal_block_position(input int loop);
  import "DPI-C" function int gbk_ref_cal_settle_due(input int loop);
  import "DPI-C" function longint gbk_ref_cal_skew_update_cycle();

  localparam int ENABLE_ALL = 7;
  localparam int PORT_HISTORY = 256;

  // Field index of the exercise counts
  localparam int FIELD_OFFSET_TRIM = 0;
  localparam int FIELD_GAIN_TRIM = 1;
  localparam int FIELD_DELAY_TRIM = 2;
  localparam int FIELD_OFFSET_RES = 3;
  localparam int FIELD_GAIN_RES = 4;
  localparam int FIELDS = 5;

  typedef enum int {
    UPDATE_TRIM,
    UPDATE_RES,
    UPDATE_DELAY
  } update_e;

  // ===========================================================================
  // Window timing of the calibration, from the offered words and CAL_CTRL
  // ===========================================================================
  // Follows the window rules of the datasheet from the port samples alone.
  // When a window is close to full, every following word is offered valid,
  // so that its close cycle is known some forty cycles ahead. A test sets
  // blind over a soft reset, which the tracker takes as an inactive
  // calibration, and clears it only with CAL_CTRL zero, so that the next
  // restart is the CAL_CTRL write that follows.
  class gbk_window_tracker;
    localparam int LOOKAHEAD = 40;

    gbk_env       env;
    int           interleaves;
    int           win_log2;
    event         stepped;

    bit     [7:0] cal_ctrl;
    bit           blind;
    bit           active_before;
    longint       restart;
    longint       next_restart;
    bit           counting;
    int           count;
    longint       last_close;
    longint       predicted_close;
    longint       predicted_restart;
    longint       forced_from;
    longint       processed;

    bit           offered           [        HISTORY];
    bit           in_reset          [        HISTORY];
    int           port              [   PORT_HISTORY] [3][MAX_INTERLEAVES];
    longint       trim_written      [MAX_INTERLEAVES];

    int           windows;
    int           aligned_moves;
    int           stray_moves;

    function new(gbk_env env, int win_log2);
      this.env         = env;
      this.interleaves = env.cfg.interleaves;
      this.win_log2    = win_log2;
      cal_ctrl         = 8'h10;
      restart          = -1;
      next_restart     = -1;
      last_close       = -1000;
      predicted_close  = -1;
      forced_from      = -1;
      processed        = -1;
      foreach (trim_written[k]) trim_written[k] = -1000;
    endfunction

    task run();
      forever begin
        @(posedge env.lane.clk);
        #1;
        if (env.last.cycle != processed) step(env.last);
        ->stepped;
      end
    endtask

    function int field(const ref cycle_sample_t s, int kind, int k);
      case (kind)
        0:       return int'($signed(s.trim_offset[6*k+:6]));
        1:       return int'($signed(s.trim_gain[6*k+:6]));
        default: return int'($signed(s.trim_delay[6*k+:6]));
      endcase
    endfunction

    function int port_at(longint cycle, int kind, int k);
      return port[cycle%PORT_HISTORY][kind][k];
    endfunction

    // A word offered in cycle t reaches the estimators in t+3
    function bit reaches(longint offer);
      if (offer < 0) return 1'b0;
      for (longint c = offer; c <= offer + 2; c++) if (in_reset[c%HISTORY]) return 1'b0;
      return offered[offer%HISTORY];
    endfunction

    function void release_force();
      if (forced_from >= 0) env.adc.force_valid = -1;
      forced_from = -1;
    endfunction

    // Offset and gain codes move only in cycle e+7+k of a pass, delay codes
    // in e+9, and any field in the cycle after a TRIM write
    function void check_moves(const ref cycle_sample_t s);
      longint c = s.cycle;
      for (int k = 0; k < interleaves; k++)
      for (int kind = 0; kind < 3; kind++) begin
        int now = field(s, kind, k);
        bit expected;
        port[c%PORT_HISTORY][kind][k] = now;
        if (c == 0 || now == port[(c-1)%PORT_HISTORY][kind][k]) continue;
        expected = kind == 2 ? c == last_close + 9 : c == last_close + 7 + k;
        if (expected) aligned_moves++;
        if (expected || c == trim_written[k] + 1) continue;
        stray_moves++;
        env.log.error($sformatf(
                      "cycle %0d: trim port %0d of interleave %0d moved %0d to %0d, last close %0d",
                      c,
                      kind,
                      k,
                      port[(c-1)%PORT_HISTORY][kind][k],
                      now,
                      last_close
                      ));
      end
    endfunction

    function void step(const ref cycle_sample_t s);
      longint c = s.cycle;
      bit     active;
      if (processed >= 0 && c != processed + 1)
        env.log.error($sformatf("window tracker: cycle %0d follows %0d", c, processed));
      processed           = c;

      offered[c%HISTORY]  = s.adc_valid === 1'b1;
      in_reset[c%HISTORY] = s.rst_n !== 1'b1;
      active              = cal_ctrl[2:0] != 0 && s.rst_n === 1'b1 && !blind;
      check_moves(s);
      if (c >= env.cfg.trace_from && c <= env.cfg.trace_to) begin
        string line = $sformatf("track %0d: CAL_CTRL %h, delay codes", c, cal_ctrl);
        for (int k = 0; k < interleaves; k++) line = {line, $sformatf(" %0d", port_at(c, 2, k))};
        $display("%s", line);
      end

      // Restart, abandon and count
      if (!active) begin
        counting          = 1'b0;
        next_restart      = -1;
        predicted_close   = -1;
        predicted_restart = -1;
        release_force();
      end else if (!active_before || c == next_restart) begin
        restart         = c;
        counting        = 1'b1;
        count           = 0;
        predicted_close = -1;
      end
      if (counting && c >= restart + 7 && reaches(c - 3)) begin
        count++;
        if (count == 1 << win_log2) begin
          if (predicted_close >= 0 && predicted_close != c + 2)
            env.log.error(
                $sformatf(
                "window tracker: close in cycle %0d, predicted %0d", c + 2, predicted_close));
          last_close   = c + 2;
          next_restart = last_close + interleaves + 6;
          counting     = 1'b0;
          windows++;
          release_force();
        end
      end

      // Close cycle ahead, once the last words are all offered valid
      if (counting) begin
        int left = (1 << win_log2) - count;
        if (left <= LOOKAHEAD && forced_from < 0) begin
          env.adc.force_valid = 1;
          forced_from         = c + 1;
        end
        if (forced_from >= 0 && c >= forced_from + 2 && predicted_close < 0) begin
          predicted_close   = c + left + 2;
          predicted_restart = restart;
        end
      end

      // Writes take effect from the next cycle
      if (s.rst_n !== 1'b1) begin
        cal_ctrl = 8'h10;
      end else if (s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 && s.pwrite) begin
        if (s.paddr[15:2] == ADDR_CAL_CTRL[15:2] && s.pstrb[0]) cal_ctrl = s.pwdata[7:0];
        if (s.paddr >= ADDR_TRIM && s.paddr < ADDR_TRIM + 16'(4 * interleaves))
          trim_written[(s.paddr-ADDR_TRIM)/4] = c;
      end
      active_before = active;
    endfunction
  endclass

  // ===========================================================================
  // Enables cleared in the cycles around an update
  // ===========================================================================
  // Every case clears one enable, or every enable of +LOOPS at once, with the
  // access phase of the CAL_CTRL write one cycle before, in, or one cycle
  // after the cycle in which an update of interleave k is made: e+5+k for
  // trims, e+10+k for residues, e+7 for delay codes. A trim update reaches
  // its output two cycles after it is made. Reads of TRIM[k] and
  // RES[k] follow, and half of the cases write TRIM[k] or RES[k] as the next
  // transfer. The loops are then enabled again and must start from the held
  // values.
  class gbk_handback_test extends gbk_cal_test;
    localparam int WINDOW_TRIES = 64;
    localparam int LOCK_LIMIT = 20000;
    localparam int LOCK_POLL = 64;

    gbk_window_tracker tracker;
    longint            last_used_close;
    longint            enabled_at      [     3];
    int                cases;
    int                exercised       [FIELDS] [3];
    int                tried           [FIELDS] [3];
    int                software_writes;

    function new(gbk_env env);
      super.new(env);
      last_used_close = -1;
      enabled_at      = '{-1, -1, -1};
    endfunction

    virtual function void configure();
      super.configure();
      if (win_log2 < 0) win_log2 = 8;
      if (sub_log2 < 0) sub_log2 = 4;
      gear = 0;
    endfunction

    // Interleaves of the offset and gain cases: all of them, or with
    // +INTERLEAVES=n the two ends of the word and n-2 others drawn at random
    function void pick_interleaves(ref int picked[$]);
      int count;
      picked.delete();
      if (!$value$plusargs("INTERLEAVES=%d", count) || count >= cfg.interleaves) begin
        for (int k = 0; k < cfg.interleaves; k++) picked.push_back(k);
        return;
      end
      picked.push_back(0);
      picked.push_back(cfg.interleaves - 1);
      while (picked.size() < count) begin
        int k = $urandom_range(cfg.interleaves - 2, 1);
        bit seen = 1'b0;
        foreach (picked[i]) if (picked[i] == k) seen = 1'b1;
        if (!seen) picked.push_back(k);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Cycle placement
    // -------------------------------------------------------------------------
    // Returns with env.cycle equal to the cycle now running, whose inputs the
    // agents drive at the coming falling edge
    task next_cycle();
      @(tracker.stepped);
    endtask

    task wait_cycle(longint cycle);
      while (env.cycle < cycle) next_cycle();
    endtask

    function bit agent_idle();
      return env.apb.queue.size() == 0 && env.apb.current == null;
    endfunction

    task settle_agent();
      env.apb.wait_all();
      next_cycle();
      next_cycle();
    endtask

    // Close cycle of the next usable window, or -1. A skew case needs SKEW_EN
    // set before the window's restart and OFS_SETTLED read set in the window.
    task wait_close(update_e kind, int mask, output longint close);
      int tries;
      close = -1;
      while (tries < WINDOW_TRIES) begin
        longint candidate;
        longint skew_on;
        bit     usable;
        next_cycle();
        candidate = tracker.predicted_close;
        if (candidate < 0 || candidate <= last_used_close || candidate - env.cycle < 12) continue;
        last_used_close = candidate;
        tries++;
        usable = 1'b1;
        for (int loop = 0; loop < 3; loop++)
        if (mask[loop] && enabled_at[loop] + 8 > candidate - 30) usable = 1'b0;
        skew_on = enabled_at[CAL_SKEW];
        if (usable && kind == UPDATE_DELAY) begin
          if (tracker.predicted_restart <= skew_on) usable = 1'b0;
          if (usable) begin
            gbk_apb_item poll = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
            env.apb.wait_done(poll);
            if (!poll.rdata[CAL_OFS]) usable = 1'b0;
          end
        end
        if (!usable) continue;
        close = candidate;
        return;
      end
      env.log.error($sformatf(
                    "no usable window in %0d tries for an update of kind %s", tries, kind.name()));
    endtask

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------
    // TRIM reads the values on the trim ports in its setup cycle
    function void check_trim_read(gbk_apb_item item, int k, string what);
      for (int kind = 0; kind < 3; kind++) begin
        int seen = signed6(item.rdata[8*kind+:6]);
        int held = tracker.port_at(item.done_cycle - 1, kind, k);
        env.log.checks++;
        if (seen != held)
          env.log.error($sformatf(
                        "%s: TRIM[%0d] field %0d reads %0d in cycle %0d, the port held %0d",
                        what,
                        k,
                        kind,
                        seen,
                        item.done_cycle - 1,
                        held
                        ));
      end
    endfunction

    function void expect_value(string what, int seen, int expected);
      env.log.checks++;
      if (seen != expected)
        env.log.error($sformatf("%s: reads %0d, expected %0d", what, seen, expected));
    endfunction

    static function int res_field(bit [31:0] data, int loop);
      return loop == CAL_OFS ? int'($signed(data[7:0])) : int'($signed(data[23:16]));
    endfunction

    static function int clamp_trim(int value);
      return value > 31 ? 31 : value < -32 ? -32 : value;
    endfunction

    // -------------------------------------------------------------------------
    // One case
    // -------------------------------------------------------------------------
    task run_case(update_e kind, int mask, int offset, int k, bit software);
      string              what;
      longint             close;
      longint             update;
      longint             clear_at;
      gbk_apb_item        trim_before;
      gbk_apb_item        res_before;
      gbk_apb_item        clear;
      gbk_apb_item        trim_after;
      gbk_apb_item        res_after;
      gbk_apb_item        status_after;
      bit          [31:0] data;
      bit          [31:0] kept;
      int                 held_trim    [3];
      int                 held_res     [2];
      int                 pause;

      what = $sformatf(
          "case %0d (%s, enables %0d cleared, offset %0d, interleave %0d%s)",
          cases,
          kind.name(),
          mask,
          offset,
          k,
          software ? ", write after" : ""
      );
      settle_agent();
      wait_close(kind, mask, close);
      if (close < 0) return;
      update   = close + (kind == UPDATE_TRIM ? 5 + k : kind == UPDATE_RES ? 10 + k : 7);
      clear_at = update + offset;
      wait_cycle(clear_at - 5);
      if (env.cycle != clear_at - 5 || !agent_idle()) begin
        env.log.error($sformatf("%s: the agent is not free in cycle %0d", what, clear_at - 5));
        return;
      end

      // Reads before, the clear, the software write and the reads after
      trim_before = env.apb.post(1'b0, ADDR_TRIM + 16'(4 * k), 0, 4'h0, 0);
      res_before = env.apb.post(1'b0, ADDR_RES + 16'(4 * k), 0, 4'h0, 0);
      clear = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops & ENABLE_ALL & ~mask), 4'hF, 0);
      if (software) begin
        if (kind == UPDATE_RES) begin
          data = {8'd0, 8'($urandom_range(20)), 8'd0, 8'($urandom_range(15))};
          void'(env.apb.post(1'b1, ADDR_RES + 16'(4 * k), data, 4'hF, 0));
        end else begin
          data = '0;
          for (int field = 0; field < 3; field++)
          data[8*field+:6] = 6'(clamp_trim(port_trim(field, k) + $urandom_range(4) - 2));
          void'(env.apb.post(1'b1, ADDR_TRIM + 16'(4 * k), data, 4'hF, 0));
        end
        software_writes++;
      end
      // One idle cycle, so that a trim update made in the cycle of the clear
      // is on its output by the setup phase
      trim_after   = env.apb.post(1'b0, ADDR_TRIM + 16'(4 * k), 0, 4'h0, 1);
      res_after    = env.apb.post(1'b0, ADDR_RES + 16'(4 * k), 0, 4'h0, 0);
      status_after = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
      env.apb.wait_all();
      cases++;
      env.log.checks++;
      if (clear.done_cycle != clear_at) begin
        env.log.error(
            $sformatf(
            "%s: clear completed in cycle %0d, planned %0d", what, clear.done_cycle, clear_at));
        return;
      end
      for (int loop = 0; loop < 3; loop++) if (mask[loop]) enabled_at[loop] = longint'(1) << 62;
      $display("handback: %s, close %0d, clear %0d", what, close, clear_at);

      check_trim_read(trim_before, k, {what, ", before"});
      check_trim_read(trim_after, k, {what, ", after"});

      // Settled bits of the cleared loops
      for (int loop = 0; loop < 3; loop++)
        if (mask[loop]) begin
          env.log.checks++;
          if (status_after.rdata[loop])
            env.log.error($sformatf(
                          "%s: CAL_STATUS %h, settled bit %0d set with its enable clear",
                          what,
                          status_after.rdata,
                          loop
                          ));
        end

      // Did the update of this case move its field
      for (int loop = 0; loop < 3; loop++) begin
        int index;
        bit moved;
        if (!mask[loop]) continue;
        if (kind == UPDATE_RES) begin
          if (loop == CAL_SKEW) continue;
          index = loop == CAL_OFS ? FIELD_OFFSET_RES : FIELD_GAIN_RES;
          if (software) continue;
          moved = res_field(res_after.rdata, loop) != res_field(res_before.rdata, loop);
        end else begin
          if ((kind == UPDATE_DELAY) != (loop == CAL_SKEW)) continue;
          index = loop;
          // The earliest hand write lands in the cycle the update would
          if (software) continue;
          moved = tracker.port_at(update + 2, loop, k) != tracker.port_at(update + 1, loop, k);
          if (kind == UPDATE_DELAY)
            for (int j = 0; j < cfg.interleaves; j++)
            if (tracker.port_at(update + 2, loop, j) != tracker.port_at(update + 1, loop, j))
              moved = 1'b1;
        end
        tried[index][offset+1]++;
        if (moved) exercised[index][offset+1]++;
        // A residue change made while the loop was live lands even after the
        // clear, so only trim and delay codes must hold
        if (kind == UPDATE_RES) continue;
        env.log.checks++;
        if (moved && offset < 0)
          env.log.error(
              $sformatf(
              "%s: field %0d moved with its loop not live in the update cycle", what, index));
      end

      // Held values, the software write landing on the fields now free
      for (int field = 0; field < 3; field++) begin
        held_trim[field] = signed6(trim_after.rdata[8*field+:6]);
        if (software && kind != UPDATE_RES && mask[field])
          expect_value($sformatf("%s: TRIM field %0d after the write", what, field),
                       held_trim[field], signed6(data[8*field+:6]));
      end
      for (int loop = 0; loop < 2; loop++) begin
        held_res[loop] = res_field(res_after.rdata, loop);
        if (software && kind == UPDATE_RES && mask[loop])
          expect_value($sformatf("%s: RES field %0d after the write", what, loop), held_res[loop],
                       res_field(data, loop));
      end

      // The kept residues, once every change still waiting at the clear has
      // landed. A RES write cancels the change of the fields it writes.
      wait_cycle((update > clear_at ? update : clear_at) + 6);
      read(ADDR_RES + 16'(4 * k), kept);
      for (int loop = 0; loop < 2; loop++) begin
        if (software && kind == UPDATE_RES && mask[loop])
          expect_value($sformatf("%s: RES field %0d kept after the write", what, loop), res_field(
                       kept, loop), held_res[loop]);
        held_res[loop] = res_field(kept, loop);
      end

      // Enabled again, the loops start from the held values
      pause = $urandom_range(16);
      repeat (pause) next_cycle();
      begin
        gbk_apb_item on = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops & ENABLE_ALL), 4'hF, 0);
        env.apb.wait_done(on);
        for (int loop = 0; loop < 3; loop++) if (mask[loop]) enabled_at[loop] = on.done_cycle;
      end
      begin
        bit [31:0] seen;
        gbk_apb_item trim_again = env.apb.post(1'b0, ADDR_TRIM + 16'(4 * k), 0, 4'h0, 0);
        read(ADDR_RES + 16'(4 * k), seen);
        check_trim_read(trim_again, k, {what, ", enabled again"});
        for (int field = 0; field < 3; field++)
        if (mask[field])
          expect_value($sformatf("%s: TRIM field %0d enabled again", what, field), signed6(
                       trim_again.rdata[8*field+:6]), held_trim[field]);
        for (int loop = 0; loop < 2; loop++)
        if (mask[loop])
          expect_value($sformatf("%s: RES field %0d enabled again", what, loop), res_field(
                       seen, loop), held_res[loop]);
      end
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task body();
      bit locked;
      int picked[$];
      int enables = loops & ENABLE_ALL;
      int masks[3] = '{1 << CAL_OFS, 1 << CAL_GAIN, enables};
      int skew_masks[2] = '{1 << CAL_SKEW, enables};
      string names[FIELDS] = '{
          "offset trim",
          "gain trim",
          "delay trim",
          "offset residue",
          "gain residue"
      };

      start_channel();
      tracker = new(env, win_log2);
      fork
        tracker.run();
      join_none
      write_loop_settings();
      write(ADDR_CAL_GAIN, 32'h344);
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);

      enable_loops(enables);
      enabled_at = '{env.cycle, env.cycle, env.cycle};
      run_cycles(8 << win_log2);

      // Delay codes first, with offset loop gains low enough for OFS_SETTLED.
      // The skew loop accepts a window only while the CDR is locked.
      if (enables[CAL_SKEW]) lock_cdr(0.0, LOCK_LIMIT, LOCK_POLL, locked);
      if (enables[CAL_SKEW] && locked)
        for (int round = 0; round < 2; round++)
          for (int offset = -1; offset <= 1; offset++)
            foreach (skew_masks[m])
              run_case(UPDATE_DELAY, skew_masks[m], offset, 1 + $urandom_range(cfg.interleaves - 2),
                       (cases / 2) % 2 == 1);

      // Offset and gain updates, both update kinds
      write(ADDR_CAL_GAIN, 32'h311);
      pick_interleaves(picked);
      foreach (picked[i])
        for (int offset = -1; offset <= 1; offset++)
          foreach (masks[m])
            for (int kind = 0; kind < 2; kind++)
              run_case(update_e'(kind), masks[m], offset, picked[i], (cases / 2) % 2 == 1);

      stop_loops();
      take_snapshot("end");
      require_progress("end");

      $display("handback: %0d cases, %0d software writes, %0d windows", cases, software_writes,
               tracker.windows);
      $display("handback: %0d trim moves at their update cycle, %0d elsewhere",
               tracker.aligned_moves, tracker.stray_moves);
      env.log.checks++;
      if (tracker.aligned_moves == 0)
        env.log.error("no trim port moved in an update cycle of the tracked windows");
      for (int index = 0; index < FIELDS; index++) begin
        $display("handback: %s moved in the update at offsets -1/0/+1: %0d/%0d %0d/%0d %0d/%0d",
                 names[index], exercised[index][0], tried[index][0], exercised[index][1],
                 tried[index][1], exercised[index][2], tried[index][2]);
        if (!enables[index%3]) continue;
        env.log.checks++;
        if (exercised[index][1] == 0)
          env.log.error($sformatf("no clear in an update cycle found the %s moving", names[index]));
      end
    endtask
  endclass

  // ===========================================================================
  // Residue changes in flight at a clear, a toggle or a soft reset
  // ===========================================================================
  // Offset and gain loops with loop gains of 2^-1, so that most updates carry
  // into the trim code. Each case puts the access phase of one event in cycle
  // e+p of a tracked window, for every p from the first cycle of the update
  // pass to the cycle after the last residue lands. The events are a clear of
  // OFS_EN, GAIN_EN or both, the same clear with the set 2 to 6 cycles later,
  // and a soft reset of 2 to 6 cycles. Every other clear is followed by TRIM
  // and RES writes, back to back, to interleaves whose residue change is
  // still waiting. RES of those interleaves is read as the changes land and
  // again after them, and the scoreboard compares every trim port, read and
  // symbol with the model.
  class gbk_handover_test extends gbk_handback_test;
    localparam int FIRST_POSITION = 3;
    localparam int LAND_DELAY = 5;
    localparam int PASS_OFFSET = 5;

    typedef enum int {
      EVENT_CLEAR,
      EVENT_TOGGLE,
      EVENT_SOFT
    } event_e;
    localparam int EVENTS = 3;

    bit all_masks;
    int planned     [EVENTS];
    int watched     [EVENTS];
    int carried     [EVENTS];
    int hand_writes;
    int clears;

    function new(gbk_env env);
      super.new(env);
    endfunction

    virtual function void configure();
      super.configure();
      all_masks = $test$plusargs("ALL_MASKS");
    endfunction

    // Interleave whose update is made in cycle c of the pass after close, or
    // -1 outside the pass
    function int updated_in(longint close, longint c);
      longint k = c - close - PASS_OFFSET;
      return k >= 0 && k < cfg.interleaves ? int'(k) : -1;
    endfunction

    // Interleaves whose change still waits at the end of cycle c, updated in
    // cycle at_most or earlier
    function void waiting(longint close, longint c, longint at_most, ref int found[$]);
      found.delete();
      for (longint u = c - LAND_DELAY; u <= at_most; u++) begin
        int k = updated_in(close, u);
        if (k >= 0) found.push_back(k);
      end
    endfunction

    function int pick(ref int found[$]);
      if (found.size() == 0) return $urandom_range(cfg.interleaves - 1);
      return found[$urandom_range(found.size()-1)];
    endfunction

    // TRIM or RES write of interleave k with random strobes over the offset
    // and gain fields, values near the trim port or within the residue range
    function gbk_apb_item hand_write(bit to_res, int k);
      bit [31:0] data;
      bit [ 3:0] strobes;
      if (to_res) begin
        data    = {8'd0, 8'($urandom_range(20)), 8'd0, 8'($urandom_range(15))};
        strobes = 4'($urandom) | ($urandom_range(1) ? 4'b0001 : 4'b0100);
      end else begin
        for (int field = 0; field < 3; field++)
        data[8*field+:6] = 6'(clamp_trim(port_trim(field, k) + $urandom_range(4) - 2));
        strobes = 4'($urandom) | ($urandom_range(1) ? 4'b0001 : 4'b0010);
      end
      hand_writes++;
      return env.apb.post(1'b1, (to_res ? ADDR_RES : ADDR_TRIM) + 16'(4 * k), data, strobes, 0);
    endfunction

    // -------------------------------------------------------------------------
    // One event
    // -------------------------------------------------------------------------
    task run_event(event_e kind, int mask, int position);
      string       what;
      longint      close;
      longint      event_at;
      longint      landed;
      int          gap;
      bit          software;
      int          found    [$];
      int          watch    [$];
      gbk_apb_item first;
      gbk_apb_item second;

      gap = 2 + $urandom_range(4);
      software = kind == EVENT_CLEAR && clears++ % 2 == 1;
      what = $sformatf(
          "event %0d (%s, enables %0d, e+%0d, gap %0d%s)",
          cases,
          kind.name(),
          mask,
          position,
          gap,
          software ? ", hand writes" : ""
      );
      settle_agent();
      wait_close(UPDATE_TRIM, mask, close);
      if (close < 0) return;
      event_at = close + position;
      wait_cycle(event_at - 1);
      if (env.cycle != event_at - 1 || !agent_idle()) begin
        env.log.error($sformatf("%s: the agent is not free in cycle %0d", what, event_at - 1));
        return;
      end

      // The event and its second edge
      case (kind)
        EVENT_CLEAR: first = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops & ~mask), 4'hF, 0);
        EVENT_TOGGLE: begin
          first  = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops & ~mask), 4'hF, 0);
          second = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops), 4'hF, gap - 2);
        end
        default: begin
          tracker.blind = 1'b1;
          first         = env.apb.post(1'b1, ADDR_CTRL, 32'h1, 4'hF, 0);
          second        = env.apb.post(1'b1, ADDR_CTRL, 32'h0, 4'hF, gap - 2);
        end
      endcase

      // Hand writes to interleaves still in the residue delay, the earliest
      // that APB allows after the clear
      if (software) begin
        bit res_first = $urandom_range(1);
        waiting(close, event_at + 2, event_at, found);
        watch = found;
        void'(hand_write(res_first, pick(found)));
        waiting(close, event_at + 4, event_at, found);
        void'(hand_write(!res_first, pick(found)));
      end

      // RES of the interleaves in the delay as their changes land
      waiting(close, event_at, event_at, found);
      foreach (found[i]) begin
        bit seen = 1'b0;
        foreach (watch[j]) if (watch[j] == found[i]) seen = 1'b1;
        if (!seen) watch.push_back(found[i]);
      end
      foreach (watch[i]) void'(env.apb.post(1'b0, ADDR_RES + 16'(4 * watch[i]), 0, 4'h0, 0));
      env.apb.wait_all();
      cases++;
      watched[kind]++;
      env.log.checks++;
      if (first.done_cycle != event_at || (second != null && second.done_cycle != event_at + gap)) begin
        env.log.error($sformatf(
                      "%s: event completed in cycles %0d and %0d, planned %0d and %0d",
                      what,
                      first.done_cycle,
                      second == null ? -1 : second.done_cycle,
                      event_at,
                      event_at + gap
                      ));
        return;
      end
      $display("handover: %s, close %0d, event %0d, %0d interleaves in the delay", what, close,
               event_at, watch.size());

      // Did a trim code carry in an update whose residue was still waiting
      begin
        bit carry = 1'b0;
        foreach (watch[i]) begin
          longint update = close + PASS_OFFSET + watch[i];
          if (update > event_at || update + LAND_DELAY < event_at) continue;
          for (int loop = 0; loop < 2; loop++)
          if ((kind == EVENT_SOFT || mask[loop]) && tracker.port_at(
                  update + 2, loop, watch[i]
              ) != tracker.port_at(
                  update + 1, loop, watch[i]
              ))
            carry = 1'b1;
        end
        if (carry) carried[kind]++;
      end

      // Trims and residues once every change has landed
      landed = close + PASS_OFFSET + cfg.interleaves + LAND_DELAY;
      if (landed < event_at + gap + LAND_DELAY) landed = event_at + gap + LAND_DELAY;
      wait_cycle(landed + 1);
      foreach (watch[i]) begin
        bit [31:0] seen;
        gbk_apb_item trim_read = env.apb.post(1'b0, ADDR_TRIM + 16'(4 * watch[i]), 0, 4'h0, 0);
        read(ADDR_RES + 16'(4 * watch[i]), seen);
        check_trim_read(trim_read, watch[i], {what, ", after the changes landed"});
      end

      // Back to the loops of the run. A soft reset ends with CAL_CTRL at zero
      // for the tracker.
      case (kind)
        EVENT_CLEAR: begin
          gbk_apb_item on;
          repeat ($urandom_range(16)) next_cycle();
          on = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops), 4'hF, 0);
          env.apb.wait_done(on);
          for (int loop = 0; loop < 2; loop++) if (mask[loop]) enabled_at[loop] = on.done_cycle;
        end
        EVENT_TOGGLE:
        for (int loop = 0; loop < 2; loop++) if (mask[loop]) enabled_at[loop] = second.done_cycle;
        default: begin
          write(ADDR_CAL_CTRL, ctrl_word(0));
          next_cycle();
          next_cycle();
          tracker.blind = 1'b0;
          write(ADDR_CAL_CTRL, ctrl_word(loops));
          enabled_at = '{env.cycle, env.cycle, -1};
        end
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task body();
      int masks[3] = '{1 << CAL_OFS, 1 << CAL_GAIN, 3};
      int last = PASS_OFFSET + cfg.interleaves + LAND_DELAY;
      string names[EVENTS] = '{"clear", "clear and set", "soft reset"};

      loops = loops & 3;
      start_channel();
      tracker = new(env, win_log2);
      fork
        tracker.run();
      join_none
      write_loop_settings();
      write(ADDR_CAL_GAIN, 32'h311);
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);

      enable_loops(loops);
      enabled_at = '{env.cycle, env.cycle, -1};
      run_cycles(8 << win_log2);

      for (int position = FIRST_POSITION; position <= last; position++)
        for (int kind = 0; kind < EVENTS; kind++)
          if (all_masks && kind != EVENT_SOFT)
            foreach (masks[m]) begin
              planned[kind]++;
              run_event(event_e'(kind), masks[m], position);
            end
          else begin
            planned[kind]++;
            run_event(event_e'(kind), masks[(position+kind)%3], position);
          end

      stop_loops();
      take_snapshot("end");
      require_progress("end");

      $display("handover: %0d events, %0d hand writes, %0d windows", cases, hand_writes,
               tracker.windows);
      $display("handover: %0d trim moves at their update cycle, %0d elsewhere",
               tracker.aligned_moves, tracker.stray_moves);
      for (int kind = 0; kind < EVENTS; kind++) begin
        $display("handover: %s, %0d of %0d events watched, %0d with a trim carry in the delay",
                 names[kind], watched[kind], planned[kind], carried[kind]);
        env.log.checks += 2;
        if (watched[kind] != planned[kind])
          env.log.error($sformatf(
                        "%s: %0d of %0d events watched", names[kind], watched[kind], planned[kind]
                        ));
        if (carried[kind] == 0)
          env.log.error($sformatf("%s: no event met a trim carry in the residue delay", names[kind]
                        ));
      end
    endtask
  endclass

  // ===========================================================================
  // Enables cleared at a window close and at a settle block's end
  // ===========================================================================
  // A case clears OFS_EN, GAIN_EN, SKEW_EN or every enable so that f, the
  // first cycle with the enable clear, is x-1, x, x+1 or x+2. The edge x is
  // a window close e, or the settle cycle of a block, e+I+5 for the offset
  // and gain loops and e+8 for the skew loop. The tracker gives e, and the
  // block count of the datasheet's rules, held against the model's in every
  // cycle, picks the window that ends a block. CAL_STATUS is
  // read with its setup in f, or in f+1 when f is the settle cycle, and
  // again later with the enable still clear or just set again. The enables
  // are set again four cycles after f, or once the window's residue changes
  // have landed. RES of the watched interleaves is read before the window,
  // and TRIM and RES once its changes have landed.
  class gbk_block_edge_test extends gbk_handback_test;
    localparam int FIRST_OFFSET = -1;
    localparam int LAST_OFFSET = 2;
    localparam int PROBES = 1024;
    localparam int SEARCH_WINDOWS = 200;
    localparam int PASS_OFFSET = 5;
    localparam int LAND_DELAY = 5;
    localparam int SKEW_UPDATE = 7;
    localparam int SKEW_SETTLE = 8;
    localparam int RELIVE = 6;

    typedef enum int {
      EDGE_CLOSE,
      EDGE_BLOCK
    } edge_e;

    // Model reports, by the cycle in which they hold
    longint       probe_cycle  [PROBES];
    int           probe_due    [PROBES] [3];
    longint       probe_close  [PROBES];
    int           probe_kept   [PROBES];
    longint       probe_skew   [PROBES];

    // Block positions by the datasheet's rules
    bit     [7:0] ctrl_before;
    bit           pass_ok      [     2];
    int           judged       [     2];
    bit           skew_due;
    longint       skew_close;
    int           skew_updates;
    int           skew_block;

    int           watch        [     $];
    int           cal_bound;
    int           planned;
    int           placed;
    int           read_set     [     3];
    int           rises        [     3];
    int           overridden   [     3];
    int           kept_updates [     2];
    int           held_fields  [     2];
    int           dropped;
    int           delay_moves;

    function new(gbk_env env);
      super.new(env);
      cal_bound   = -1;
      ctrl_before = 8'h10;
    endfunction

    virtual function void configure();
      super.configure();
      if (!$value$plusargs("GEAR=%d", gear)) gear = 1;
      void'($value$plusargs("CAL_BOUND=%h", cal_bound));
    endfunction

    // Interleaves 0 to 3 and I-1 always, the others all or drawn at random
    // with +INTERLEAVES=n
    function void pick_watch();
      int count;
      watch.delete();
      if (!$value$plusargs("INTERLEAVES=%d", count) || count >= cfg.interleaves) begin
        for (int k = 0; k < cfg.interleaves; k++) watch.push_back(k);
        return;
      end
      for (int k = 0; k < 4; k++) watch.push_back(k);
      watch.push_back(cfg.interleaves - 1);
      while (watch.size() < count) begin
        int k = $urandom_range(cfg.interleaves - 2, 4);
        bit seen = 1'b0;
        foreach (watch[i]) if (watch[i] == k) seen = 1'b1;
        if (!seen) watch.push_back(k);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Model reports
    // -------------------------------------------------------------------------
    // The model has taken every cycle before env.cycle
    task probe();
      forever begin
        int slot;
        @(tracker.stepped);
        slot              = int'(env.cycle % PROBES);
        probe_cycle[slot] = env.cycle;
        for (int loop = 0; loop < 3; loop++) probe_due[slot][loop] = gbk_ref_cal_settle_due(loop);
        probe_close[slot] = gbk_ref_cal_close_cycle();
        probe_kept[slot]  = gbk_ref_cal_window_kept();
        probe_skew[slot]  = gbk_ref_cal_skew_update_cycle();
        count_blocks();
      end
    endtask

    // Block position of each loop after the cycle that the tracker has just
    // taken, counted from the enables on the bus and the tracked closes, with
    // the keep of a window and the skew loop's acceptance from the model, and
    // held against the model's own position. -1 while the next judged window
    // or update is left out.
    function int position(int loop);
      if (loop == CAL_SKEW) return skew_updates == 0 ? -1 : skew_block;
      return judged[loop] == 0 ? -1 : (judged[loop] - 1) % 4;
    endfunction

    function void count_blocks();
      longint       c = env.cycle - 1;
      longint       close = tracker.last_close;
      longint       pass_end = close + PASS_OFFSET + cfg.interleaves - 1;
      bit     [7:0] ctrl = ctrl_before;
      bit           active = tracker.active_before;
      ctrl_before = tracker.cal_ctrl;
      if (c < 0) return;

      // Offset and gain: a kept window whose pass ran with the enable set
      for (int loop = 0; loop < 2; loop++) begin
        if (c == close) pass_ok[loop] = active;
        else if (c > close && c <= pass_end)
          pass_ok[loop] &= active && (c < close + PASS_OFFSET || ctrl[loop]);
        if (c == pass_end && pass_ok[loop] && probe_kept[slot_of(close+1)] == 1) judged[loop]++;
        if (!ctrl[loop]) judged[loop] = 0;
      end

      // Skew: an accepted close, and its update unless SKEW_EN clears first
      if (c == close && active && ctrl[CAL_SKEW]) begin
        if (probe_skew[slot_of(close+1)] == close + SKEW_UPDATE) begin
          skew_due   = 1'b1;
          skew_close = close;
        end else begin
          skew_block = 0;
        end
      end
      if (!ctrl[CAL_SKEW]) skew_due = 1'b0;
      if (skew_due && c == skew_close + SKEW_UPDATE) begin
        skew_due = 1'b0;
        if (skew_updates > 0) skew_block = (skew_block + 1) % 4;
        if (skew_updates < 255) skew_updates++;
      end
      if (!ctrl[CAL_SKEW]) begin
        skew_updates = 0;
        skew_block   = 0;
      end

      for (int loop = 0; loop < 3; loop++) begin
        int model = gbk_ref_cal_block_position(loop);
        int rules = position(loop);
        env.log.checks++;
        if (model != rules)
          env.log.error($sformatf(
                        "cycle %0d: block position of loop %0d, model %0d, datasheet %0d",
                        c,
                        loop,
                        model,
                        rules
                        ));
      end
    endfunction

    function int slot_of(longint cycle);
      int slot = int'(cycle % PROBES);
      if (probe_cycle[slot] != cycle)
        env.log.error($sformatf("no model report of cycle %0d is kept", cycle));
      return slot;
    endfunction

    // -------------------------------------------------------------------------
    // Case helpers
    // -------------------------------------------------------------------------
    static function int loop_of(int mask);
      case (mask)
        1:       return CAL_OFS;
        2:       return CAL_GAIN;
        4:       return CAL_SKEW;
        default: return -1;
      endcase
    endfunction

    // Settled bits that a close case needs set before its clear
    static function bit [2:0] needed(int mask);
      return mask == ENABLE_ALL ? 3'b011 : 3'(mask);
    endfunction

    function int lead();
      return 2 * (watch.size() + 1) + 12;
    endfunction

    // Cycle in which the settled bit of a block's last window is written
    function longint edge_cycle(edge_e kind, int mask, longint close);
      if (kind == EDGE_CLOSE) return close;
      return mask == 4 ? close + SKEW_SETTLE : close + cfg.interleaves + PASS_OFFSET;
    endfunction

    // Whether the pass of the window closing in `close` updates interleave k
    // of a cleared offset or gain loop. The loop was live up to f-1, so once
    // set again in cycle `restart` it is live from max(restart+2, f+6).
    function bit updates(edge_e kind, int mask, longint close, longint f, longint restart,
                         bit quick, int k);
      longint update = close + PASS_OFFSET + k;
      longint live = restart + 2 > f + RELIVE ? restart + 2 : f + RELIVE;
      if (kind == EDGE_CLOSE && mask == ENABLE_ALL) return 1'b0;
      if (update < f) return 1'b1;
      return quick && update >= live;
    endfunction

    function bit port_held(int kind, int k, longint from, longint to);
      for (longint c = from + 1; c <= to; c++)
      if (tracker.port_at(c, kind, k) != tracker.port_at(from, kind, k)) return 1'b0;
      return 1'b1;
    endfunction

    // Close cycle of a usable window, the settled bits and the residues read
    // before it. A close case needs the settled bits of its enables set. A
    // block case needs the loop's block at its fourth window, a kept window
    // for the offset and gain loops and an accepted one for the skew loop.
    task find_window(edge_e kind, int mask, output longint close, output bit [31:0] status,
                     output longint read_at, ref int res_before[2][MAX_INTERLEAVES]);
      int loop = loop_of(mask);
      close = -1;
      for (int tries = 0; tries < SEARCH_WINDOWS; tries++) begin
        longint      candidate = -1;
        gbk_apb_item poll;
        gbk_apb_item res_items      [$];
        while (candidate < 0) begin
          next_cycle();
          candidate = tracker.predicted_close;
          if (candidate <= last_used_close || candidate - env.cycle < lead()) candidate = -1;
        end
        last_used_close = candidate;
        if (kind == EDGE_BLOCK && position(loop) != 3) continue;

        read_at = env.cycle;
        poll = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
        foreach (watch[i])
        res_items.push_back(env.apb.post(1'b0, ADDR_RES + 16'(4 * watch[i]), 0, 4'h0, 0));
        env.apb.wait_all();
        status = poll.rdata;
        if (kind == EDGE_CLOSE && (status[2:0] & needed(mask)) != needed(mask)) continue;
        foreach (watch[i]) begin
          res_before[CAL_OFS][watch[i]]  = res_field(res_items[i].rdata, CAL_OFS);
          res_before[CAL_GAIN][watch[i]] = res_field(res_items[i].rdata, CAL_GAIN);
        end

        if (kind == EDGE_BLOCK) begin
          int slot;
          wait_cycle(candidate + 2);
          slot = slot_of(candidate + 1);
          if (probe_close[slot] != candidate) begin
            env.log.error($sformatf(
                          "window closing in cycle %0d by the tracker closes in %0d in the model",
                          candidate,
                          probe_close[slot]
                          ));
            continue;
          end
          if (loop != CAL_SKEW && probe_kept[slot] != 1) continue;
          if (loop == CAL_SKEW && probe_skew[slot] != candidate + SKEW_UPDATE) continue;
        end
        close = candidate;
        return;
      end
      env.log.error(
          $sformatf(
          "no usable window in %0d for a %s case of enables %0d", SEARCH_WINDOWS, kind.name(), mask
          ));
    endtask

    // -------------------------------------------------------------------------
    // One case
    // -------------------------------------------------------------------------
    task run_case(edge_e kind, int mask, int offset, bit quick);
      string              what;
      int                 loop = loop_of(mask);
      longint             close;
      longint             read_at;
      longint             x;
      longint             f;
      longint             first_setup;
      longint             second_setup;
      longint             restart;
      longint             landed;
      int                 first_idle;
      int                 due;
      bit          [31:0] status;
      int                 res_before           [2] [MAX_INTERLEAVES];
      gbk_apb_item        clear;
      gbk_apb_item        first;
      gbk_apb_item        set;
      gbk_apb_item        second;
      gbk_apb_item        trim_items           [$];
      gbk_apb_item        res_items            [$];

      planned++;
      what = $sformatf(
          "case %0d (%s, enables %0d cleared, f = x%s%0d, set again %s)",
          planned,
          kind == EDGE_CLOSE ? "window close" : "block end",
          mask,
          offset < 0 ? "" : "+",
          offset,
          quick ? "in f+4" : "after the pass"
      );
      settle_agent();
      find_window(kind, mask, close, status, read_at, res_before);
      if (close < 0) return;
      x            = edge_cycle(kind, mask, close);
      f            = x + offset;
      first_idle   = kind == EDGE_BLOCK && offset == 0 ? 1 : 0;
      first_setup  = f + first_idle;
      restart      = quick ? first_setup + 4 : longint'(1) << 62;
      second_setup = first_setup + (quick ? 4 : 2);

      // The clear, the reads and the set, back to back
      wait_cycle(f - 2);
      if (env.cycle != f - 2 || !agent_idle()) begin
        env.log.error($sformatf("%s: the agent is not free in cycle %0d", what, f - 2));
        return;
      end
      clear = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops & ~mask), 4'hF, 0);
      first = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, first_idle);
      if (quick) set = env.apb.post(1'b1, ADDR_CAL_CTRL, ctrl_word(loops), 4'hF, 0);
      second = env.apb.post(1'b0, ADDR_CAL_STATUS, 0, 4'h0, 0);
      env.apb.wait_all();
      env.log.checks++;
      if (clear.done_cycle != f - 1 || first.done_cycle != first_setup + 1 ||
          second.done_cycle != second_setup + 1 || (quick && set.done_cycle != restart - 1)) begin
        env.log.error($sformatf(
                      "%s: transfers done in cycles %0d %0d %0d %0d, planned %0d %0d %0d %0d",
                      what,
                      clear.done_cycle,
                      first.done_cycle,
                      quick ? set.done_cycle : -1,
                      second.done_cycle,
                      f - 1,
                      first_setup + 1,
                      quick ? restart - 1 : -1,
                      second_setup + 1
                      ));
        return;
      end
      $display("block_edge: %s, close %0d, edge %0d, clear done %0d", what, close, x, f - 1);

      // The model's window and block against the datasheet's rules
      if (kind == EDGE_CLOSE) begin
        longint model_close = probe_close[slot_of(close-1)];
        env.log.checks++;
        if (model_close != close)
          env.log.error($sformatf(
                        "%s: the model closes the window in cycle %0d, the tracker in %0d",
                        what,
                        model_close,
                        close
                        ));
      end
      due = loop < 0 ? -1 : probe_due[slot_of(x)][loop];
      if (kind == EDGE_BLOCK) begin
        env.log.checks++;
        if ((offset < 0) != (due < 0))
          env.log.error($sformatf(
                        "%s: the model %s a settled bit in cycle %0d",
                        what,
                        due < 0 ? "writes no" : "writes",
                        x
                        ));
        if (offset == 0 && due == 1) overridden[loop]++;
      end
      if (kind == EDGE_CLOSE && mask[CAL_SKEW]) begin
        longint update = probe_skew[slot_of(close+1)];
        env.log.checks++;
        if (offset <= 0 && update >= 0)
          env.log.error($sformatf("%s: the model accepts a window closing with SKEW_EN clear", what
                        ));
        if (offset > 0 && update == close + SKEW_UPDATE) dropped++;
      end

      // Settled bits in f, or f+1 in the settle cycle, and later
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        int expected;
        if (!mask[bit_index]) continue;
        if (kind == EDGE_CLOSE || offset < 0) expected = status[bit_index];
        else if (offset == 0) expected = 0;
        else expected = due;
        expect_value($sformatf(
                     "%s: settled bit %0d set up in cycle %0d", what, bit_index, first_setup),
                     first.rdata[bit_index], expected);
        expect_value($sformatf(
                     "%s: settled bit %0d set up in cycle %0d", what, bit_index, second_setup),
                     second.rdata[bit_index], 0);
        if (kind == EDGE_CLOSE && first.rdata[bit_index]) read_set[bit_index]++;
        if (kind == EDGE_BLOCK && offset > 0 && first.rdata[bit_index] && !status[bit_index])
          rises[bit_index]++;
      end

      // TRIM and RES once every change of the pass has landed
      landed = close + PASS_OFFSET + cfg.interleaves + LAND_DELAY;
      if (landed < f + 2) landed = f + 2;
      wait_cycle(landed);
      foreach (watch[i]) begin
        trim_items.push_back(env.apb.post(1'b0, ADDR_TRIM + 16'(4 * watch[i]), 0, 4'h0, 0));
        res_items.push_back(env.apb.post(1'b0, ADDR_RES + 16'(4 * watch[i]), 0, 4'h0, 0));
      end
      env.apb.wait_all();
      foreach (watch[i]) begin
        int k = watch[i];
        check_trim_read(trim_items[i], k, what);
        for (int field = 0; field < 2; field++) begin
          int now = res_field(res_items[i].rdata, field);
          if (!mask[field]) continue;
          if (updates(kind, mask, close, f, restart, quick, k)) begin
            if (now != res_before[field][k]) kept_updates[field]++;
            continue;
          end
          held_fields[field]++;
          expect_value($sformatf("%s: RES[%0d] field %0d, not updated", what, k, field), now,
                       res_before[field][k]);
          env.log.checks++;
          if (!port_held(field, k, read_at, res_items[i].done_cycle))
            env.log.error($sformatf(
                          "%s: trim port %0d of interleave %0d moved, not updated", what, field, k
                          ));
        end
      end

      // Delay codes hold unless the block's last update was made
      if (mask[CAL_SKEW]) begin
        bit moved = 1'b0;
        for (int k = 0; k < cfg.interleaves; k++)
        if (!port_held(2, k, read_at, landed)) moved = 1'b1;
        if (kind == EDGE_BLOCK && offset >= 0) begin
          if (moved) delay_moves++;
        end else begin
          env.log.checks++;
          if (moved) env.log.error($sformatf("%s: a delay code moved", what));
        end
      end

      // Set again after the pass
      if (!quick) begin
        repeat ($urandom_range(16)) next_cycle();
        enable_loops(loops);
      end
      placed++;
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task body();
      bit    locked;
      int    enables = loops & ENABLE_ALL;
      string names  [3] = '{"offset", "gain", "skew"};

      start_channel();
      tracker = new(env, win_log2);
      fork
        tracker.run();
        probe();
      join_none
      pick_watch();
      write_loop_settings();
      if (cal_bound >= 0) write(ADDR_CAL_BOUND, 32'(cal_bound));
      take_snapshot("start");
      start_residual = residual();
      report("at start", start_residual);

      enable_loops(enables);
      run_cycles(8 << win_log2);
      if (enables[CAL_SKEW]) lock_cdr(0.0, LOCK_LIMIT, LOCK_POLL, locked);

      for (int round = 0; round < 2; round++)
        for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
          for (int loop = 0; loop < 3; loop++)
          if (enables[loop]) begin
            run_case(EDGE_CLOSE, 1 << loop, offset, round == 0);
            run_case(EDGE_BLOCK, 1 << loop, offset, round == 0);
          end
          run_case(EDGE_CLOSE, enables, offset, round == 0);
        end

      stop_loops();
      take_snapshot("end");
      require_progress("end");

      $display("block_edge: %0d of %0d cases placed, %0d windows", placed, planned,
               tracker.windows);
      env.log.checks++;
      if (placed != planned) env.log.error($sformatf("%0d of %0d cases placed", placed, planned));
      for (int loop = 0; loop < 3; loop++) begin
        if (!enables[loop]) continue;
        $display(
            "block_edge: %s loop, %0d close reads set, %0d block values read set, %0d settle writes overridden",
            names[loop], read_set[loop], rises[loop], overridden[loop]);
        env.log.checks += 3;
        if (read_set[loop] == 0)
          env.log.error($sformatf(
                        "%s loop: no settled bit read set in its first clear cycle", names[loop]));
        if (rises[loop] == 0)
          env.log.error($sformatf("%s loop: no block end read setting the settled bit", names[loop]
                        ));
        if (overridden[loop] == 0)
          env.log.error($sformatf(
                        "%s loop: no clear met a block that would set the bit", names[loop]));
      end
      for (int field = 0; field < 2; field++) begin
        if (!enables[field]) continue;
        $display("block_edge: %s residues, %0d held, %0d updated and moved", names[field],
                 held_fields[field], kept_updates[field]);
        env.log.checks += 2;
        if (held_fields[field] == 0)
          env.log.error($sformatf("%s loop: no interleave was left without its update", names[field]
                        ));
        if (kept_updates[field] == 0)
          env.log.error($sformatf(
                        "%s loop: no residue moved in a pass with the enable cleared", names[field]
                        ));
      end
      if (enables[CAL_SKEW]) begin
        $display("block_edge: %0d skew updates dropped, %0d block ends moved a delay code",
                 dropped, delay_moves);
        env.log.checks++;
        if (dropped == 0) env.log.error("no accepted skew window had its update dropped");
      end
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================
  function automatic gbk_test create_test(string name, gbk_env env);
    gbk_handback_test   handback;
    gbk_handover_test   handover;
    gbk_block_edge_test block_edge;
    case (name)
      "cal_handback": begin
        handback = new(env);
        return handback;
      end
      "cal_handover": begin
        handover = new(env);
        return handover;
      end
      "cal_block_edge": begin
        block_edge = new(env);
        return block_edge;
      end
      default: return null;
    endcase
  endfunction

endpackage
