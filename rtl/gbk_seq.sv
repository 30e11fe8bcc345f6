// =============================================================================
// gbk_seq.sv : startup sequencer
// =============================================================================

module gbk_seq
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
#(
    parameter bit HAS_MLSE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input seq_cfg_t i_cfg,

    input cal_status_t   i_cal_status,
    input cdr_status_t   i_cdr_status,
    input adapt_status_t i_adapt_status,

    output seq_drive_t  o_drive,
    output seq_status_t o_status
);

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PHASE_OFFSET = 3'd0,
    PHASE_GAIN   = 3'd1,
    PHASE_SKEW   = 3'd2,
    PHASE_CDR    = 3'd3,
    PHASE_FFE    = 3'd4,
    PHASE_DFE    = 3'd5,
    PHASE_MLSE   = 3'd6
  } phase_e;

  // Phase-indexed vectors get an entry for every code of the phase register
  localparam int PHASE_SLOTS = 2 ** $bits(phase_e);

  typedef logic [SEQ_TIMEOUT_BITS-1:0] timer_t;
  typedef logic [ADAPT_LOOPS-1:0] loops_t;

  // Adaptation loops started by each adaptation phase
  localparam loops_t FFE_LOOPS = loops_t'((1 << ADAPT_LOOP_FFE) | (1 << ADAPT_LOOP_LEVELS));
  localparam loops_t DFE_LOOPS = loops_t'(1 << ADAPT_LOOP_DFE);
  localparam loops_t MLSE_LOOPS = loops_t'(1 << ADAPT_LOOP_ALPHA);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                     busy_r;
  logic                     done_r;
  phase_e                   phase_r;
  logic   [ SEQ_PHASES-1:0] completed_r;
  logic   [ SEQ_PHASES-1:0] timed_out_r;
  timer_t                   timer_r;
  loops_t                   acquired_r;
  logic                     timeout_event_r;
  logic                     done_event_r;

  // ---------------------------------------------------------------------------
  // Phases run
  // ---------------------------------------------------------------------------
  logic   [PHASE_SLOTS-1:0] skipped;
  logic   [ SEQ_PHASES-1:0] run;

  // The code past the last phase is never reached, and counts as skipped
  always_comb begin
    skipped                 = '1;
    skipped[SEQ_PHASES-1:0] = i_cfg.skip;
    if (!HAS_MLSE) begin
      skipped[PHASE_MLSE] = 1'b1;
    end
  end

  always_comb begin
    for (int phase = 0; phase < SEQ_PHASES; phase++) begin
      run[phase] = busy_r && phase_r >= phase_e'(phase) && !skipped[phase];
    end
  end

  // ---------------------------------------------------------------------------
  // Phase outcome
  // ---------------------------------------------------------------------------
  loops_t phase_loops;
  logic   loops_settled;
  logic   settled;
  logic   timeout;
  logic   phase_end;
  logic   last_phase;

  always_comb begin
    case (phase_r)
      PHASE_FFE:  phase_loops = FFE_LOOPS;
      PHASE_DFE:  phase_loops = DFE_LOOPS;
      PHASE_MLSE: phase_loops = MLSE_LOOPS;
      default:    phase_loops = '0;
    endcase
  end

  // A loop counts as settled only after it has been seen in acquisition in
  // this phase, so a settled bit left from a run by hand cannot end the phase
  assign loops_settled = (phase_loops & ~(i_adapt_status.settled & acquired_r)) == '0;

  always_comb begin
    case (phase_r)
      PHASE_OFFSET: settled = i_cal_status.settled[0];
      PHASE_GAIN:   settled = i_cal_status.settled[1];
      PHASE_SKEW:   settled = i_cal_status.settled[2];
      PHASE_CDR:    settled = i_cdr_status.settled;
      default:      settled = loops_settled;
    endcase
  end

  assign timeout    = !skipped[phase_r] && !settled && timer_r >= i_cfg.timeout[phase_r];
  assign phase_end  = busy_r && (skipped[phase_r] || settled || timeout);
  assign last_phase = phase_r == PHASE_MLSE;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic                    busy_nxt;
  logic                    done_nxt;
  phase_e                  phase_nxt;
  logic   [SEQ_PHASES-1:0] completed_nxt;
  logic   [SEQ_PHASES-1:0] timed_out_nxt;
  timer_t                  timer_nxt;
  loops_t                  acquired_nxt;
  logic                    timeout_event_nxt;
  logic                    done_event_nxt;

  always_comb begin
    busy_nxt          = busy_r;
    done_nxt          = done_r;
    phase_nxt         = phase_r;
    completed_nxt     = completed_r;
    timed_out_nxt     = timed_out_r;
    timer_nxt         = timer_r;
    acquired_nxt      = acquired_r;
    timeout_event_nxt = 1'b0;
    done_event_nxt    = 1'b0;

    if (!busy_r) begin
      if (i_cfg.start) begin
        busy_nxt      = 1'b1;
        done_nxt      = 1'b0;
        phase_nxt     = PHASE_OFFSET;
        completed_nxt = '0;
        timed_out_nxt = '0;
        timer_nxt     = '0;
        acquired_nxt  = '0;
      end
    end else if (phase_end) begin
      if (!skipped[phase_r] && settled) begin
        completed_nxt[phase_r] = 1'b1;
      end
      if (timeout) begin
        timed_out_nxt[phase_r] = 1'b1;
        timeout_event_nxt      = 1'b1;
      end
      timer_nxt    = '0;
      acquired_nxt = '0;
      if (timeout && i_cfg.stop_on_timeout) begin
        busy_nxt = 1'b0;
      end else if (last_phase) begin
        busy_nxt       = 1'b0;
        done_nxt       = 1'b1;
        done_event_nxt = 1'b1;
      end else begin
        phase_nxt = phase_e'(phase_r + 3'd1);
      end
    end else begin
      if (timer_r != '1) begin
        timer_nxt = timer_r + 1'b1;
      end
      acquired_nxt = acquired_r | ~i_adapt_status.tracking;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      busy_r          <= 1'b0;
      done_r          <= 1'b0;
      phase_r         <= PHASE_OFFSET;
      completed_r     <= '0;
      timed_out_r     <= '0;
      timer_r         <= '0;
      acquired_r      <= '0;
      timeout_event_r <= 1'b0;
      done_event_r    <= 1'b0;
    end else begin
      busy_r          <= busy_nxt;
      done_r          <= done_nxt;
      phase_r         <= phase_nxt;
      completed_r     <= completed_nxt;
      timed_out_r     <= timed_out_nxt;
      timer_r         <= timer_nxt;
      acquired_r      <= acquired_nxt;
      timeout_event_r <= timeout_event_nxt;
      done_event_r    <= done_event_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop drives
  // ---------------------------------------------------------------------------
  // The timer is zero only in the first cycle of a phase, which is the cycle
  // of the MLSE switch-on
  always_comb begin
    o_drive = '0;
    o_drive.busy = busy_r;
    o_drive.cal_en = run[CAL_LOOPS-1:0];
    o_drive.cdr_en = run[PHASE_SKEW] || run[PHASE_CDR];
    o_drive.adapt_run[ADAPT_LOOP_FFE] = run[PHASE_FFE];
    o_drive.adapt_run[ADAPT_LOOP_LEVELS] = run[PHASE_FFE];
    o_drive.adapt_run[ADAPT_LOOP_DFE] = run[PHASE_DFE];
    o_drive.adapt_run[ADAPT_LOOP_ALPHA] = run[PHASE_MLSE];
    o_drive.adapt_en = run[PHASE_FFE] || run[PHASE_DFE] || run[PHASE_MLSE];
    o_drive.mlse_on = run[PHASE_MLSE] && phase_r == PHASE_MLSE && timer_r == '0;
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    o_status               = '0;
    o_status.phase         = phase_r;
    o_status.busy          = busy_r;
    o_status.done          = done_r;
    o_status.completed     = completed_r;
    o_status.timed_out     = timed_out_r;
    o_status.timeout_event = timeout_event_r;
    o_status.done_event    = done_event_r;
  end

  // Lock, counts, discards and saturation are not settle conditions
  logic unused;
  assign unused = ^{
    i_cal_status.discarded,
    i_cal_status.saturated,
    i_cdr_status.phase,
    i_cdr_status.freq,
    i_cdr_status.locked,
    i_cdr_status.searching,
    i_cdr_status.freq_saturated,
    i_adapt_status.updates,
    i_adapt_status.limit_reached,
    i_adapt_status.in_burst,
    i_adapt_status.in_hold
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_phase_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r <= PHASE_MLSE);

  a_done_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && done_r));

  a_no_mlse_phase_without_mlse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_MLSE && !HAS_MLSE |-> phase_end && !settled && !timeout);

  a_switch_on_first_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drive.mlse_on |-> busy_r && phase_r == PHASE_MLSE && !$past(
      busy_r && phase_r == PHASE_MLSE && !phase_end
  ));

  if (!HAS_MLSE) begin : g_no_switch_on
    a_no_switch_on :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_drive.mlse_on);
  end

  a_no_drive_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r |-> o_drive == '0);
`endif

endmodule
