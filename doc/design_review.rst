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
(Grosbeak-RXDSP Test Plan, section on planned tests) carries those cases.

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
2     Units loaded the active set when a swap tag     Serious   The active set reaches each unit through a delay   Back-to-back and partial commits in traffic, bit-
      reached them, so a second commit or an                    line matched to its stage, so a set travels with   exact against the model; gbk_tb_adapt_commit_s16
      adaptation update within the 11 to 18 cycles              its word. A set identifier travels alongside.      puts commits in the cycles around adaptation
      of a tag's flight mixed two sets in one word.                                                                updates; SET_ID and set identifier assertions; the
                                                                                                                   swap proof.
3     Soft reset flushed a tagged word between the    Serious   No tags exist. The delay lines are reset only by   Soft reset around a commit and a commit during soft
      FFE's switch and symbol output's, a commit                hard reset. The CDR phase register is kept         reset, bit-exact against the model;
      made during soft reset was never applied, and             through soft reset and only the frequency          gbk_tb_cdr_events_s16 keeps the PI code through a
      clearing the loop filter moved the PI code                accumulator is cleared.                            soft reset while locked, with the PI step assertion
      from 100 to 0 in one update.                                                                                 on.
4     Interleave 0 at +2 ps and another at -2 ps      Serious   Delay step 0.15 ps (+-4.8 ps) and gain step 0.5 %  gbk_tb_cal_gain_extreme_s16 at 16 symbols; make
      need 4.0 ps of correction against a 3.1 ps                (+-16 %).                                          cal-residual runs both patterns from reset at 128
      range, and one interleave at -6 % gain among                                                                 symbols and 0 and +-300 ppm with the decision-
      others at +6 % needs 12.6 % against +-8 %.                                                                   directed skew form, which is the only form shipped
                                                                                                                   (section 5).
5     A long run of one level inside an estimator     Serious   Adaptation checks the transition count of its own  gbk_tb_adapt_long_run_s16: eight runs of one level
      window let adaptation apply about 256                     captured word against a per-word floor.            during adaptation, every coefficient holds.
      updates before the window's count was known,
      so taps drifted into saturation.
6     At +300 ppm the PI steps about 0.7 ps at each   Serious   The pair of the last interleave and interleave 0   gbk_tb_cal_skew_dd_ppm_p300_s16 and _m300_s16 (make
      word boundary. The pair of the last interleave            is taken only inside a word.                       cal-residual): zero true skew, CDR locked at +-300
      and interleave 0 taken across it read short,                                                                 ppm, adaptation running, below 0.2 ps rms after
      giving a 0.2 ps rms skew ramp.                                                                               every update. make cal-residual from +-2 ps at
                                                                                                                   +-300 ppm and 128 symbols meets the target in every
                                                                                                                   run (README, section 4).
7     An MLSE swap at word W made W-1's traceback     Moderate  The warm-up and traceback spans are formed again   gbk_tb_mlse_commit_s16 and _s128: alpha and level
      use W's branch metrics and W's warm-up use                with the word's own references.                    commits during MLSE traffic, bit-exact against a
      W-1's, mixing sets within a word.                                                                            model that applies one set per word.
8     Blind sign correlation of random PAM4 leaves    Serious   The decision-directed form, on CDR lock, with a    The blind form was removed from the product
      a skew floor of 0.22 to 0.32 ps rms even                  fast gear stage of four updates at a shift of 1    (section 5). make skew-floor gives the floor of the
      after 65,536 cycles.                                      before tracking at a shift of 2. The blind form    decision-directed form; make cal-residual gives its
                                                                is not shipped (row 23).                           residual 65,536 cycles after the sequencer enables
                                                                                                                   the offset loop, from reset at 128 symbols.
9     An MLSE min-plus level was estimated at 1.8 to  Moderate  Four-way minimum by six parallel comparisons, and  Synthesis timing of the MLSE at full width (make
      2.5 ns, and the start-vector cycle chained two            start vectors built up the tree one level per      synth, README, section 4) and the layout of the
      levels.                                                   cycle.                                             MLSE block alone (make pnr, design document,
                                                                                                                   section 12.2).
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
      noise-driven phase shift is never restored.               (CDR_CTRL.DFE_SUB).                                adapting, 16 symbols) keeps all 12 windows below
                                                                                                                   1/64 UI rms (worst 1/82 UI).
                                                                                                                   gbk_tb_adapt_cdr_hold_s16 adds level and alpha
                                                                                                                   adaptation with the MLSE on: worst 1/76 UI, the
                                                                                                                   lock never lost. At 128 symbols make adapt-cdr-hold
                                                                                                                   keeps every window below 1/64 UI with the reset
                                                                                                                   settings (row 27).
13    From 300 ppm with the frequency accumulator     Serious   A frequency search with a lock detector and a      make cdr-sweep (model in closed loop, every 10 ppm,
      at zero, the 13-cycle loop delay and the                  dwell. The first build stepped through presets     eight phases, +-2 ps skew): 488 of 488 starts lock
      1 UI detector range make a proportional loop              and left gaps at 128 symbols; the rotational       within 4,000 cycles at 16 and at 128 symbols, with
      slip cycles and never lock.                               frequency detector of row 21 replaces them.        the reset and with the case's coefficients.
                                                                                                                   gbk_tb_cdr_acquire_s16 (80 of 80),
                                                                                                                   gbk_tb_cdr_acquire_s128_1 (24 of 24) and make
                                                                                                                   cdr-acquire (56 of 56) on the RTL.
14    A long run beginning 70 % into a window         Serious   A window is also discarded when any sub-window     gbk_tb_cal_long_run_s16: runs of one level that
      passes a half-count floor, and its 6 LSB mean             falls below the sub-window floor (CAL_WINDOW,      start at several points inside a window leave every
      moves every offset by 0.75 LSB.                           CAL_FLOOR).                                        trim and residue unchanged.
15    Decision-directed skew at 300 ppm reads the     Serious   The estimate of interleave k has k/S of the CDR's  gbk_tb_cal_skew_dd_ppm_p300_s16 and _m300_s16 (zero
      CDR's phase drift inside a word as a skew ramp            average phase step per word removed before it      true skew, no ramp, below 0.2 ps rms after every
      of 0.206 ps rms.                                          steers the delay code.                             update at 16 symbols); make cal-residual from +-2
                                                                                                                   ps at +-300 ppm and 128 symbols meets the target in
                                                                                                                   every run; make skew-floor shows the drift removal
                                                                                                                   is needed at +-300 ppm (0.26 ps without it, 0.11 ps
                                                                                                                   with it).
16    Absolute-error branch metrics raise the MLSE    Serious   Squared-error branch metrics, sized before the     gbk_tb_mlse_window_a03_s128, _a05_s128 and
      error rate about fourfold over squared error,             tree is synthesized, and squared error in the      _a05_n2_s128 against the full-length detector with
      and the full-length check with the same metric            floating-point MLSE reference.                     the same tie rule: 0 symbols differ; make mlse-ber
      hides it.                                                                                                    (10^7 symbols a run, figures in the README, section
                                                                                                                   4).
17    With 20 invalid words at 300 ppm, a held        Serious   For a bubble the detector term is zero and the     gbk_tb_cdr_events_s16: 20 invalid words while
      phase register lets the sampling phase move               frequency accumulator holds, but its value is      locked at 300 ppm, six times, no symbol slip.
      0.77 UI, and the loop relocks one symbol                  still added to the phase register.
      away.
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
      phases ran at the acquisition step and ended              programmable count of updates and reports settled  test, make bringup): at 16 symbols every phase
      when few updates changed a code. Sign-sign LMS            from a measure of the loop after the drop, never   settles within its timeout in all nine runs, the
      keeps changing codes at any step, so every                from codes standing still.                         no-MLSE and no-monitor builds included. At 128
      phase timed out and the loops stayed at their                                                                symbols every phase completes within its timeout in
      acquisition steps.                                                                                           all seven runs (README, section 4), and no run
                                                                                                                   counts a symbol error in words clear of bubbles.
19    A coefficient whose optimum lies between two    Serious   A tracking mode chosen on the fixed-point model:   make adapt-snr with the reset gear, bursts and
      codes toggles between them with a duty cycle              see the adaptation section of the design           holds, and the CDR loop closed through the scored
      that encodes the optimum, at any step and with            document.                                          10^7 symbols meets both bounds (README, section 4),
      any hysteresis, which cost about 0.7 dB of                                                                   where tracking without bursts and holds lost 1.05
      slicer SNR and moves the CDR's lock point.                                                                   dB (design document, section 7.5).
                                                                                                                   gbk_tb_adapt_holds_s16 and _s128 check the bursts
                                                                                                                   and holds word by word against the model.
20    Decision-directed skew started after CDR lock   Serious   The skew phase enables the CDR with the reset      make cal-residual: residuals 65,536 cycles after
      and FFE adaptation reached 0.2 ps 30,000 to               taps and runs the decision-directed loop, which    the sequencer enables the offset loop, from reset
      45,000 cycles later, so counted from                      needs CDR lock only. The reset gain is the fast    at 128 symbols and 0 and +-300 ppm. Every run meets
      calibration start it missed at 65,536 cycles,             starting gain, and the calibration phases are      all three targets (README, section 4).
      and at the reset gain it missed even then.                budgeted in cycles.
      With the FFE phase skipped it never started.
21    A rotational frequency detector at -210 ppm     Serious   The product is normalized by running means of      make cdr-sweep over +-300 ppm every 10 ppm from
      and 128 symbols: the size of the D-E cross                the magnitudes of D and E, acquisition gains are   eight phases at 128 and 16 symbols: with the
      product depends on taps, levels and channel,              kept until the windowed mean of D is near zero,    case's coefficients every start locks within
      falls to zero once the phase loop stops                   and the detector re-arms on any slip after lock.   4,000 cycles, with and without +-2 ps skew, and
      slipping, and stepping the gains down at that                                                                so does every start with the reset coefficients
      moment returns the loop to the failing                                                                       (worst 2,687 cycles at 128 symbols).
      pull-in case.                                                                                                gbk_tb_cdr_acquire_s128_1 and make cdr-acquire at
                                                                                                                   the top level.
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
a rule of the specification, and the last column gives the result of its test
or run. The tests of ``make test`` ran on the release commit. The long
measurements named there ran on commit 40fa36a, whose behaviour the release
commit keeps (README, section 4).

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run, result on the release commit
====  ==============================================  ========  =================================================  ===================================================
23    Skew phase from reset: the fast-gear windows    Serious   A window discarded for lock or transition density  gbk_tb_cal_reset_long_run_s16 and
      before CDR lock are discarded, and during a               counts toward neither settle, nor the gear         gbk_tb_cal_reset_late_lock_s16 (make test) and
      run of one level the decision-directed sums               schedule, nor the CDR phase-step mean, and settle  gbk_tb_seq_long_run_s16, in which SKEW_SETTLED must
      are exactly zero, so "largest estimate below              needs two accepted windows in a row. The phase     read clear after each run of one level before it is
      the bound in two windows" settled the loop                timeout still counts cycles. The blind skew form   set again (it also kills mutant m53); make cal-
      with +-2 ps left, and a gear counted in                   is removed.                                        residual runs the same corners at 128 symbols, -300
      windows was spent on discarded ones.                                                                         ppm with a run of one level and +-300 ppm with late
                                                                                                                   lock: the residual targets are met (skew 0.058 to
                                                                                                                   0.067 ps, gain up to 0.34 %, offset up to 0.058
                                                                                                                   LSB). All pass in make test on the release commit.
24    CDR lock lost in the middle of a skew window    Serious   One lock qualifier in the CDR                      gbk_tb_cal_skew_lock_loss_s16 and _s128 (make
      (a soft reset with the phase kept at 300 ppm,             (CDR_STATUS.LOCKED), present in every build,       test): a loss of lock inside a skew window at +-300
      or a slip) while a lock flag still reads set:             cleared by hard reset, soft reset, CDR disable     ppm discards that window and no delay code moves
      the window is accepted with wrong decisions               and any slip. A skew window is accepted only if    until the next accepted close. make cdr-lock-hold:
      and moves 63 delay codes.                                 the qualifier held from three cycles before its    LOCKED read clear in 0 of 771 polls over 200,000
                                                                start to its close.                                cycles at each of +-300 ppm. All pass in make test
                                                                                                                   on the release commit.
25    Registered trim outputs behind a source         Serious   The trim registers of the register file drive the  gbk_tb_cal_trim_hold_s16 and _s128 (make test): no
      multiplexer: a loop disable, a hand write or a            ports and always hold the codes in force, handed   trim output changes at 28 loop enables, disables,
      soft reset changes the selected source, so all            over equal at every enable, disable, hand write    hand writes and soft reset edges a run;
      192 trims jump while the kept residues hold               and soft reset, and the residue delay is one       gbk_tb_cal_handback_s16, _og_s16 and _s128 check
      the loop's values. A multiplexer and flop on              cycle longer (five). o_pi_code is the CDR's phase  the residue hand-over at every trim carry;
      the PI code would make the CDR latency 11 and             register in every cycle.                           gbk_tb_cdr_latency_s16 and _s128 still measure 10
      let the code jump.                                                                                           cycles; the PI step proof (make formal). make
                                                                                                                   synth: all 1,451 output bits driven by flip-flops
                                                                                                                   in each build. All pass in make test on the release
                                                                                                                   commit.
26    With one more cycle in the adaptation update,   Serious   An update is formed in cycle U and written at the  gbk_tb_adapt_commit_offsets_s16 and _s128 (make
      an update built from the old set lands the                end of U+1. The write is dropped, and the loop's   test): commits at every offset from three cycles
      cycle after a software commit to its group and            burst restarted from the committed value, when a   before a capture to four after its update, each
      overwrites the committed taps.                            commit to its group has landed since the capture.  offset hit at least three times, against the model;
                                                                Freeze, disable, both resets and loss of CDR lock  the swap proof (make formal). All pass in make test
                                                                drop writes in flight.                             on the release commit.
27    Adaptation keeps updating while the CDR         Serious   While the CDR is enabled and LOCKED is clear,      gbk_tb_adapt_cdr_unlocked_s16 (make test): no
      reacquires after a soft reset or a slip, so               adaptation takes no capture and drops a pending    capture and no write while the CDR is enabled and
      levels and taps drift on wrong decisions and              write, and skew windows are discarded.             unlocked. make adapt-cdr-hold: 24 windows a width
      the phase-error windows after relock start                ADAPT_GEAR.ACQ_UPDATES resets to 0, because the    across each phase start, a soft reset and a forced
      from a worse set.                                         acquisition step moved the DFE tap and tap P+1     loss of lock, worst 1/71.3 UI at 128 symbols and
                                                                faster than the CDR follows at 128 symbols.        1/124.7 UI at 16. make bringup: worst window 1/69.7
                                                                                                                   UI at 128 symbols. Long measurements on commit
                                                                                                                   40fa36a (README, section 4).
====  ==============================================  ========  =================================================  ===================================================
