.. =============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. =============================================================================

=============================
Grosbeak-RXDSP Design Review
=============================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through the plan and recomputed its budgets, and reported only
faults that they could show with a failing case. A second reading of the plan
and the requirements added the cases in section 3. Every fault below changed
the plan, and the fix is part of the specification (Grosbeak-RXDSP Interface
Datasheet).

A row whose case has not yet run at the top level says so. The test plan
(Grosbeak-RXDSP Top-Level Test Plan, section 7) carries those cases.

2. First review
===============

The faults of the first review are listed in the table below.

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run
====  ==============================================  ========  =================================================  ===================================================
1     The CDR chose each symbol's slicer by the       Serious   The previous symbol's plain slice selects the      Synthesis timing of the CDR at full width (make
      previous tentative decision, a 128-deep ripple            slicer, so no decision depends on another.         synth, figures in the README, section 4).
      of over 3 ns. Using the DFE look-ahead instead                                                               gbk_tb_cdr_latency_s16 and _s128 check the 10-cycle
      put the PI code at cycle 12, over the limit of                                                               sample-to-PI-code latency.
      10.
2     Units loaded the active set when a swap tag     Serious   The active set reaches each unit through a delay   Back-to-back and partial commits in traffic,
      reached them, so a second commit or an                    line matched to its stage, so a set travels with   bit-exact against the model;
      adaptation update within the 11 to 18 cycles              its word. A set identifier travels alongside.      gbk_tb_adapt_commit_s16 puts commits in the cycles
      of a tag's flight mixed two sets in one word.                                                                around adaptation updates; SET_ID and set
                                                                                                                   identifier assertions; the swap proof.
3     Soft reset flushed a tagged word between the    Serious   No tags exist. The delay lines are reset only by   Soft reset around a commit and a commit during soft
      FFE's switch and symbol output's, a commit                hard reset. The CDR phase register is kept         reset, bit-exact against the model;
      made during soft reset was never applied, and             through soft reset and only the frequency          gbk_tb_cdr_events_s16 keeps the PI code through a
      clearing the loop filter moved the PI code                accumulator is cleared.                            soft reset while locked, with the PI step assertion
      from 100 to 0 in one update.                                                                                 on.
4     Interleave 0 at +2 ps and another at -2 ps      Serious   Delay step 0.15 ps (+-4.8 ps) and gain step 0.5 %  gbk_tb_cal_gain_extreme_s16 at 16 symbols; make
      need 4.0 ps of correction against a 3.1 ps                (+-16 %).                                          cal-residual runs both patterns from reset at 128
      range, and one interleave at -6 % gain among                                                                 symbols and 0 and +-300 ppm with the
      others at +6 % needs 12.6 % against +-8 %.                                                                   decision-directed skew form, which is the only form
                                                                                                                   shipped (section 5).
5     A long run of one level inside an estimator     Serious   Adaptation checks the transition count of its own  gbk_tb_adapt_long_run_s16: eight runs of one level
      window let adaptation apply about 256 updates             captured word against a per-word floor.            during adaptation, every coefficient holds.
      before the window's count was known, so taps
      drifted into saturation.
6     At +300 ppm the PI steps about 0.7 ps at each   Serious   The pair of the last interleave and interleave 0   gbk_tb_cal_skew_dd_ppm_p300_s16 and _m300_s16 (make
      word boundary. The pair of the last interleave            is taken only inside a word.                       cal-residual): zero true skew, CDR locked at +-300
      and interleave 0 taken across it read short,                                                                 ppm, adaptation running, below 0.2 ps rms after
      giving a 0.2 ps rms skew ramp.                                                                               every update. make cal-residual from +-2 ps at
                                                                                                                   +-300 ppm and 128 symbols must meet the target in
                                                                                                                   every run (see README section 4).
7     An MLSE swap at word W made W-1's traceback     Moderate  The warm-up and traceback spans are formed again   gbk_tb_mlse_commit_s16 and _s128: alpha and level
      use W's branch metrics and W's warm-up use                with the word's own references.                    commits during MLSE traffic, bit-exact against a
      W-1's, mixing sets within a word.                                                                            model that applies one set per word.
8     Blind sign correlation of random PAM4 leaves a  Serious   The decision-directed form, on CDR lock, with a    The blind form was removed from the product
      skew floor of 0.22 to 0.32 ps rms even after              fast gear stage of four updates at a shift of 1    (section 5). make skew-floor gives the floor of the
      65,536 cycles.                                            before tracking at a shift of 2. The blind form    decision-directed form; make cal-residual gives its
                                                                is not shipped (section 5).                        residual 65,536 cycles after the sequencer enables
                                                                                                                   the offset loop, from reset at 128 symbols.
9     An MLSE min-plus level was estimated at 1.8 to  Moderate  Four-way minimum by six parallel comparisons, and  Synthesis timing of the MLSE at full width (make
      2.5 ns, and the start-vector cycle chained two            start vectors built up the tree one level per      synth, README, section 4) and the layouts of the
      levels.                                                   cycle.                                             MLSE's front, trees and block, each a unit of its
                                                                                                                   own (make pnr, README, section 4.4).
10    The correction chained an offset subtract and   Moderate  Offset folded into the product as a constant row,  Synthesis timing of the correction at full width
      a gain multiply in one cycle (about 2.0 ns).              final add in the next cycle.                       (make synth).
11    The CDR loop filter chained an add, a clamp     Moderate  Phase sum and clamped alternatives formed in       Synthesis timing of the CDR at full width (make
      and a second add in one cycle (about 2.2 ns).             parallel, then selected.                           synth, README, section 4). The PI step proof (make
                                                                                                                   formal) and its assertion in every simulation.
====  ==============================================  ========  =================================================  ===================================================

The review also recomputed and found sound: the latency of 11 cycles without
the MLSE and 18 with it, the FFE stages at about 0.8 ns and 1.2 ns, the DFE
look-ahead in two cycles, the CDR clamp of ``S/16`` codes giving 488 ppm of
slew, the offset and gain trim quantization, and MLSE windowing of 16 and 16
symbols against a full-length Viterbi.

3. Second reading
=================

The cases below were found by reading the plan, and all six held. Each fix
is a rule of the specification.

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run
====  ==============================================  ========  =================================================  ===================================================
12    With the CDR locked and adaptation running,     Serious   Tap P-1 is frozen by default while the CDR is      gbk_tb_adapt_freeze_s16 checks the FRZ_PRE1 rule.
      LMS retunes the taps to cancel the ISI that               enabled (ADAPT_CTRL.FRZ_PRE1), and the detector    With bursts and holds (Interface Datasheet, section
      the Mueller-Muller detector steers by, so a               subtracts the DFE tap's contribution               12.5), gbk_tb_cdr_adapt_phase_hold (FFE and DFE
      noise-driven phase shift is never restored.               (CDR_CTRL.DFE_SUB).                                adapting, 16 symbols) must keep all 12 windows
                                                                                                                   below 1/64 UI rms. gbk_tb_adapt_cdr_hold_s16 adds
                                                                                                                   level and alpha adaptation with the MLSE on, with
                                                                                                                   the same limit and LOCKED read set at every poll
                                                                                                                   inside the windows. make adapt-cdr-hold applies it
                                                                                                                   at 128 symbols with the reset settings (row 27, see
                                                                                                                   README section 4).
13    From 300 ppm with the frequency accumulator at  Serious   A frequency search with a lock detector and a      make cdr-sweep (model in closed loop, every 10 ppm,
      zero, the 13-cycle loop delay and the 1 UI                dwell. The first build stepped through presets     eight phases, +-2 ps skew): every start must lock
      detector range make a proportional loop slip              and left gaps at 128 symbols; the rotational       within 4,000 cycles at 16 and at 128 symbols, with
      cycles and never lock.                                    frequency detector of row 21 replaces them.        the reset and with the case's coefficients. On the
                                                                                                                   RTL gbk_tb_cdr_acquire_s16 (80 starts),
                                                                                                                   gbk_tb_cdr_acquire_s128_1 (24) and make cdr-acquire
                                                                                                                   (56) apply the same limit (see README section 4).
14    A long run beginning 70 % into a window passes  Serious   A window is also discarded when any sub-window     gbk_tb_cal_long_run_s16: runs of one level that
      a half-count floor, and its 6 LSB mean moves              falls below the sub-window floor (CAL_WINDOW,      start at several points inside a window leave every
      every offset by 0.75 LSB.                                 CAL_FLOOR).                                        trim and residue unchanged.
15    Decision-directed skew at 300 ppm reads the     Serious   The estimate of interleave k has k/S of the CDR's  gbk_tb_cal_skew_dd_ppm_p300_s16 and _m300_s16 (zero
      CDR's phase drift inside a word as a skew ramp            average phase step per word removed before it      true skew, no ramp, below 0.2 ps rms after every
      of 0.206 ps rms.                                          steers the delay code.                             update at 16 symbols); make cal-residual from +-2
                                                                                                                   ps at +-300 ppm and 128 symbols must meet the
                                                                                                                   target in every run (see README section 4); make
                                                                                                                   skew-floor compares the floor with and without the
                                                                                                                   drift removal at +-300 ppm.
16    Absolute-error branch metrics raise the MLSE    Serious   Squared-error branch metrics, sized before the     gbk_tb_mlse_window_a03_s128, _a05_s128 and
      error rate about fourfold over squared error,             tree is synthesized, and squared error in the      _a05_n2_s128 against the full-length detector with
      and the full-length check with the same metric            floating-point MLSE reference.                     the same tie rule: fewer than 1e-4 of the symbols
      hides it.                                                                                                    may differ; make mlse-ber (10^7 symbols a run, see
                                                                                                                   README section 4).
17    With 20 invalid words at 300 ppm, a held phase  Serious   For a bubble the detector term is zero and the     gbk_tb_cdr_events_s16: 20 invalid words while
      register lets the sampling phase move 0.77 UI,            frequency accumulator holds, but its value is      locked at 300 ppm, six times, no symbol slip.
      and the loop relocks one symbol away.                     still added to the phase register.
====  ==============================================  ========  =================================================  ===================================================

4. Review after the first full build
====================================

The first build with every unit in place missed several targets at 128
symbols per word. The plan's calibration, CDR, adaptation, sequencer and
physical sections were changed, and a reading of the changed plan against
the requirements found the faults below. Each fix is a rule of the
specification.

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run
====  ==============================================  ========  =================================================  ===================================================
18    Bring-up from reset: the FFE, DFE and MLSE      Serious   Each loop drops to its tracking step after a       Bring-up from reset values with START only (make
      phases ran at the acquisition step and ended              programmable count of updates and reports settled  test, make bringup): every phase must complete
      when few updates changed a code. Sign-sign LMS            from a measure of the loop after the drop, never   within its timeout and no symbol error may fall in
      keeps changing codes at any step, so every                from codes standing still.                         a word clear of bubbles, in nine runs at 16
      phase timed out and the loops stayed at their                                                                symbols, the no-MLSE and no-monitor builds
      acquisition steps.                                                                                           included, and in seven at 128 symbols (see README
                                                                                                                   section 4).
19    A coefficient whose optimum lies between two    Serious   A tracking mode chosen on the fixed-point model:   make adapt-snr with the reset gear, bursts and
      codes toggles between them with a duty cycle              see the Grosbeak-RXDSP Microarchitecture, section  holds, and the CDR loop closed through the scored
      that encodes the optimum, at any step and with            7.                                                 10^7 symbols must meet both bounds (see README
      any hysteresis, which cost about 0.7 dB of                                                                   section 4). The tracking study of the
      slicer SNR and moves the CDR's lock point.                                                                   Grosbeak-RXDSP Microarchitecture, section 7.5,
                                                                                                                   gives tracking without bursts and holds.
                                                                                                                   gbk_tb_adapt_holds_s16 and _s128 check the bursts
                                                                                                                   and holds word by word against the model.
20    Decision-directed skew started after CDR lock   Serious   The skew phase enables the CDR with the reset      make cal-residual: residuals 65,536 cycles after
      and FFE adaptation reached 0.2 ps 30,000 to               taps and runs the decision-directed loop, which    the sequencer enables the offset loop, from reset
      45,000 cycles later, so counted from                      needs CDR lock only. The reset gain is the fast    at 128 symbols and 0 and +-300 ppm. Every run must
      calibration start it missed at 65,536 cycles,             starting gain, and the calibration phases are      meet all three targets (see README section 4).
      and at the reset gain it missed even then.                budgeted in cycles.
      With the FFE phase skipped it never started.
21    A rotational frequency detector at -210 ppm     Serious   The product is normalized by running means of the  make cdr-sweep over +-300 ppm every 10 ppm from
      and 128 symbols: the size of the D-E cross                magnitudes of D and E, acquisition gains are kept  eight phases at 128 and 16 symbols: every start
      product depends on taps, levels and channel,              until the windowed mean of D is near zero, and     must lock within 4,000 cycles with the case's
      falls to zero once the phase loop stops                   the detector re-arms on any slip after lock.       coefficients, with and without +-2 ps skew, and
      slipping, and stepping the gains down at that                                                                with the reset coefficients (see README section 4).
      moment returns the loop to the failing pull-in                                                               gbk_tb_cdr_acquire_s128_1 and make cdr-acquire at
      case.                                                                                                        the top level.
22    A reduced build that closes with 40 ps of       Moderate  Each of the three shipped builds must show at      make synth of the three builds at 128 symbols.
      slack fails on the next run of the same RTL,              least 100 ps of slack at the slow corner with an
      since runs differ by about 100 ps.                        ideal clock.
====  ==============================================  ========  =================================================  ===================================================

5. Review of the release plan
=============================

For the release the blind skew form leaves the product, every output port is
driven by a flip-flop, the adaptation update takes one more cycle, and the CDR
must hold 1/64 UI in every window with adaptation running. A reading of those
changes at limits, errors and mode changes found the faults below. Each fix is
a rule of the specification. The Result column gives the pass criterion of
each test or run and the make target that runs it. On release 1.0 every test
named in the table passes in ``make test`` and ``make formal`` proves
coef_swap and cdr_step (``.ci/run`` on commit ``8a47b57``), and every long
measurement named passes on commit ``05e3304``, whose RTL the release
keeps: in ``make adapt-cdr-hold`` the worst window is 1/71.3 UI at 128
symbols, in ``make bringup`` 1/69.7 UI, ``make cdr-lock-hold`` reads LOCKED
clear in 0 of 771 polls at each offset, and ``make cal-residual`` meets all
three residual targets in 15 of 15 runs from reset. The figures are given in
the README, section 4.

====  ==================================  ========  ====================================  ========================================  ========================================
No.   Failing case                        Severity  Fix                                   Test or run                               Result
====  ==================================  ========  ====================================  ========================================  ========================================
23    In the skew phase from reset, the   Serious   A window discarded for lock or for    gbk_tb_cal_reset_long_run_s16 (a run of   The skew phase does not end before two
      windows of the fast gear before               transition density counts toward      one level after lock) and                 windows of at least 256 words have
      CDR lock are discarded, and over a            neither the settle test, nor the      gbk_tb_cal_reset_late_lock_s16 (lock      passed after the run and after the lock,
      run of one level the                          gear schedule, nor the mean CDR       held off past the run by a frequency      no delay code moves within one window of
      decision-directed sums are exactly            phase step. Settling needs two        offset beyond the CDR's reach),           the lock, and the residuals 65,536
      zero. A settle rule of the largest            accepted windows in a row. The phase  gbk_tb_seq_long_run_s16 (runs of one      cycles after the offset enable are below
      estimate below the bound in two               timeout still counts cycles.          level after the sequence); the same       0.25 LSB, 0.5 % and 0.2 ps rms.
      windows then settles the loop with                                                  corners at 128 symbols in                 SKEW_SETTLED, where set before a run of
      +-2 ps of skew left, and a gear                                                     gbk_tb_cal_reset_long_run_m300_s128,      one level, reads clear after it. make
      counted in windows is used up on                                                    gbk_tb_cal_reset_late_lock_p300_s128 and  test; at 128 symbols make cal-residual,
      discarded windows.                                                                  gbk_tb_cal_reset_late_lock_m300_s128.     see README section 4.
24    The CDR loses lock in the middle    Serious   The CDR has one lock qualifier        gbk_tb_cal_skew_lock_loss_s128 (-300      LOCKED reads clear right after each
      of a skew window, by a soft reset             (CDR_STATUS.LOCKED), present in       ppm) and gbk_tb_cal_skew_lock_loss_s16    loss, and no delay code moves until the
      that keeps the phase register at              every build and cleared by hard       (+300 ppm): the lock is taken away at     window that lost the lock has closed, or
      300 ppm or by a slip, while a lock            reset, soft reset, CDR disable and    half a skew window by a PI code jump      after a soft reset the first window
      flag still reads set. The window              any slip. A decision-directed window  with the CDR disabled and by a soft       after it; the loop moves codes again
      is accepted on wrong decisions and            is accepted only if the qualifier     reset. gbk_tb_cal_skew_dd_unlocked_s16:   after the relock. With the CDR off no
      moves the delay codes by 63.                  held from three cycles before its     skew loop enabled with the CDR off. make  window is accepted. make test. LOCKED
                                                    start to its close.                   cdr-lock-hold: lock held at +-300 ppm.    reads set at every poll over 200,000
                                                                                                                                    cycles with no slip: make cdr-lock-hold,
                                                                                                                                    see README section 4.
25    Trim outputs registered behind a    Serious   The trim register always holds the    gbk_tb_cal_trim_hold_s16 and _s128 (loop  No trim port moves from four cycles
      source multiplexer: a loop                    code in force and drives the port.    enables, disables, hand writes and soft   before to 48 cycles after any of the 28
      disable, a hand write or a soft               The value is handed over unchanged    reset); gbk_tb_cal_handback_s16, _og_s16  events of a run, and a hand write lands
      reset changes the selected source,            at every enable, disable, hand write  and _s128 (enables cleared at an          only on the fields that its strobes
      so all 192 trims jump while the               and soft reset, and the residue       update); gbk_tb_cdr_latency_s16 and       select and no enabled loop owns. The
      kept residues still hold the                  delay is one cycle longer (five).     _s128; the PI step proof cdr_step.        sample-to-PI-code latency is within 10
      loop's values. A multiplexer and              o_pi_code is the CDR's phase                                                    cycles. o_pi_code moves by at most
      flop on the PI code would raise               register itself.                                                                max(1, S/16) codes per update. make
      the CDR latency to 11 cycles and                                                                                              test, make formal. Every output bit
      let the code jump by more than a                                                                                              driven by a flip-flop: make synth, see
      step.                                                                                                                         README section 4.
26    With the adaptation update one      Serious   An update formed in cycle U is        gbk_tb_adapt_commit_offsets_s16 and       Every offset is hit at least three
      cycle longer, an update formed                written at the end of U+1. The write  _s128: commits at every offset from       times, ACT_DFE_TAP reads the committed
      from the old set lands in the                 of a group is dropped, and its        three cycles before a capture to four     value for every commit that completed at
      cycle after a software commit to              loop's burst restarted from the       after its update, against the model.      or after the capture, and the active set
      its group and overwrites the                  committed value, when a commit to     gbk_tb_adapt_commit_s16 (commits, EN      equals the model after every commit.
      committed taps.                               that group has landed since the       cleared and freeze bits changed around    make test. The active set after a cycle
                                                    capture. Freeze, disable, both        the update cycle),                        is the previous one with the update's
                                                    resets and loss of CDR lock drop      gbk_tb_adapt_reset_soft_s16 and           groups and then the commit's groups
                                                    writes in flight.                     gbk_tb_adapt_reset_hard_s16; the swap     applied: make formal.
                                                                                          proof coef_swap.
27    Adaptation goes on updating while   Serious   The decision-directed loops take no   gbk_tb_adapt_cdr_unlocked_s16 and the     While the CDR is enabled and unlocked no
      the CDR reacquires after a soft               update while the CDR is enabled and   skew lock-loss tests                      coefficient and no SET_ID moves, and the
      reset or a slip, so the levels and            LOCKED is clear. Adaptation takes no  gbk_tb_cal_skew_lock_loss_s16 and _s128   model holds captures back for the lock;
      taps drift on wrong decisions and             capture and drops a pending write,    (the lock qualifier);                     a loss of lock abandons the capture in
      the phase-error windows after                 and skew windows are discarded.       gbk_tb_adapt_lock_loss_s16 and _s128      flight or drops its write and restarts
      relock start from a worse set.                Every phase-error window from lock    (losses of lock placed against the        the bursts, as in the model; no delay
                                                    on is measured, across each phase     update cycle of a capture in flight).     code moves in a window that lost the
                                                    start, a soft reset and a forced      make bringup and make adapt-cdr-hold at   lock. make test. Every window of 20,000
                                                    loss of lock. ADAPT_GEAR.ACQ_UPDATES  +-300 ppm and 128 symbols, with windows   cycles from lock below 1/64 UI rms with
                                                    resets to 0, because at 128 symbols   across each phase start, a soft reset     no slip: make bringup and make
                                                    the acquisition step moves the DFE    and a forced loss of lock.                adapt-cdr-hold, see README section 4.
                                                    tap and tap P+1 faster than the CDR
                                                    follows.
====  ==================================  ========  ====================================  ========================================  ========================================

6. Review of the plan for release 1.1
=====================================

For release 1.1 a waiting residue change lands when its loop is disabled, a
healthy bring-up never times out a sequencer phase, the register file decodes
in the APB setup phase, the soft reset reaches the units as registered
copies, and every unit closes with 100 ps in all three builds. A reading of
those changes found the five faults below. Each fix is a rule of the
specification. The Result column gives the pass criterion of each test or
run and the make target that runs it. The figures of the release commit are
given in the README, section 4.

====  ==================================  ========  ====================================  ========================================  ========================================
No.   Failing case                        Severity  Fix in the plan                       Test or run                               Result
====  ==================================  ========  ====================================  ========================================  ========================================
28    Bring-up at +300 ppm and 128        Serious   Settle judges the corrections summed  make cal-noise (noise of the block        Every phase of every bring-up ends on
      symbols: the gain phase needs two             per interleave over a block of four   measure against its bound); make          its settle bit, with no TIMED_OUT bit
      windows in a row with every                   judged windows against four times     seq-sweep (40 bring-ups from the gain     and no SEQ_TIMEOUT cause, and the
      interleave below GAIN_BOUND (160),            the bound, which leaves the noise     and skew extremes at 0, +-150 and +-300   residuals are met at every residual
      but noise alone gives a largest               well below it. The reset timeouts     ppm) for the reset timeouts; make         point. A timed-out phase fails the run.
      single-window estimate of about               come from a sweep over the error      bringup and make cal-residual at 128      make bringup, make cal-residual.
      208, so the phase settles by                  ranges, phases and offsets, with the  symbols, with the three runs whose gain
      chance and times out in 3 of 15               margin in the design document,        phase timed out on release 1.0 and nine
      runs.                                         section 5.6.                          spans of 65,536 cycles at 0 and +-300
                                                                                          ppm.
29    OFS_EN cleared in cycle t while     Serious   A TRIM or RES write to an interleave  gbk_tb_cal_handover_s16 and _s128: each   TRIM and RES reads and the corrected
      interleave k's update at the end              cancels that interleave's waiting     loop disabled in each cycle of a pass     samples equal the model on every word,
      of t waits in the residue delay.              change in the fields it writes, and   with a trim carry in flight, TRIM and     and an RTL assertion checks that a live
      Software restores TRIM[k] at t+2              a waiting change that is not          RES written back to back to the           loop's accumulator equals its trim and
      and RES[k] at t+4, and the waiting            cancelled lands at its cycle in the   interleaves in the delay, clear and set   residue. Both tests fail on release 1.0,
      change lands at t+5 over the                  residue that the register file        2 to 6 cycles apart, soft reset in the    which drops a waiting change. make test.
      hand-written residue.                         keeps.                                same cycles.
30    Soft reset of a locked link with    Moderate  Every soft-reset copy has the same    gbk_tb_reset_link_s16, _nomlse and        IRQ_STATUS stays clear through the entry
      copies of different depth: the CDR            depth, two register stages after      _nomon: soft reset of a locked link with  and the exit of every soft reset of the
      clears LOCKED a cycle or two                  CTRL, so the whole block enters and   every interrupt enabled, then soft reset  locked link, trims, residues, active set
      before the monitor enters reset,              leaves soft reset in one cycle. Soft  at -3 to +3 cycles from an adaptation     and PI code are kept, and every word and
      so the monitor sees the lock lost             reset is in force from the third      update, a window close and a trim         read equals the model. RTL assertions
      and sets LOL, which soft reset                cycle after the CTRL write.           update, and at -3 to +1 from a commit.    check that every leaf copy equals the
      keeps. A driver that answers LOL                                                                                              others and follows CTRL by two cycles.
      with a soft reset loops.                                                                                                      make test.
31    A COMMIT write whose setup phase    Serious   The select, the per-register write    gbk_tb_reset_apb_s16, _s16_2 and _s128:   The held write is applied to the reset
      is in cycle s, with i_rst_n low in            strobes and the write data are        hard reset in the setup cycle and in      contents and COMMIT takes effect, a
      s or s+1 and the access phase held            registered in every cycle in which    each held cycle of writes to a            setup phase without an access phase
      by PREADY. A strobe registered                PSEL is high and no access phase      configuration register, a shadow and      writes nothing, and every read equals
      only in the setup phase is cleared            completes, and a register is written  COMMIT; abandoned setup phases;           the register mirror and the model. make
      by the reset, so the master sees              only when PSEL, PENABLE and PREADY    back-to-back transfers to one register,   test.
      the write complete and nothing is             are all high.                         a read right after a write, a COMMIT
      written.                                                                            right after a shadow write.
32    OFS_EN cleared at t and set at      Moderate  A loop that is enabled again goes     gbk_tb_cal_handover_s16 and _s128 (clear  The accumulators load the trim and
      t+2: the update at the end of t               live only once its residue delay has  and set 2 to 6 cycles apart);             residue in force, checked by the RTL
      carried into the trim, the loads              emptied, from cycle max(r+2, p+7)     gbk_tb_seq_gain_gap_s16 (a one-cycle      assertion and against the model, and the
      at t+1 to t+4 take the new trim               for an enable set again in cycle r    enable gap from a sequencer START just    gap test kills mutant m72. make test.
      with the old residue, and the                 after a last live cycle p.            as the wait runs out).
      residue lands at t+5 after the
      loop is live, so the accumulator
      is up to 15/16 of a step from the
      correction in force.
====  ==================================  ========  ====================================  ========================================  ========================================
