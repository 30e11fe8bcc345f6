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

A row whose covering test belongs to a unit that is not built in this release
says so. The test plan (Grosbeak-RXDSP Test Plan, section on planned tests)
carries those cases until the unit lands.

2. First review
===============

The faults of the first review are listed in the table below.

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run
====  ==============================================  ========  =================================================  ===================================================
1     The CDR chose each symbol's slicer by the       Serious   The previous symbol's plain slice selects the      CDR not built. Planned: synthesis timing of the
      previous tentative decision, a 128-deep                   slicer, so no decision depends on another.         CDR path, and a top-level test of the
      ripple of over 3 ns. Using the DFE look-ahead                                                                sample-to-PI-code latency.
      instead put the PI code at cycle 12, over the
      limit of 10.
2     Units loaded the active set when a swap tag     Serious   The active set reaches each unit through a delay   Back-to-back and partial commits in traffic,
      reached them, so a second commit or an                    line matched to its stage, so a set travels with   bit-exact against the model; SET_ID and set
      adaptation update within the 11 to 18 cycles              its word. A set identifier travels alongside.      identifier assertions; the swap proof.
      of a tag's flight mixed two sets in one word.
3     Soft reset flushed a tagged word between the    Serious   No tags exist. The delay lines are reset only by   Soft reset around a commit and a commit during
      FFE's switch and symbol output's, a commit                hard reset. The CDR phase register is kept         soft reset, bit-exact against the model. The PI
      made during soft reset was never applied, and             through soft reset and only the frequency          code part waits for the CDR.
      clearing the loop filter moved the PI code                accumulator is cleared.
      from 100 to 0 in one update.
4     Interleave 0 at +2 ps and another at -2 ps      Serious   Delay step 0.15 ps (+-4.8 ps) and gain step 0.5 %  Calibration not built. Planned: calibration tests
      need 4.0 ps of correction against a 3.1 ps                (+-16 %).                                          with those two start patterns besides random ones.
      range, and one interleave at -6 % gain among
      others at +6 % needs 12.6 % against +-8 %.
5     A long run of one level inside an estimator     Serious   Adaptation checks the transition count of its own  Adaptation not built. Planned: long run of one
      window let adaptation apply about 256                     captured word against a per-word floor.            level during adaptation; coefficients must hold.
      updates before the window's count was known,
      so taps drifted into saturation.
6     At +300 ppm the PI steps about 0.7 ps at each   Serious   The pair of the last interleave and interleave 0   Calibration not built. Planned: calibration at
      word boundary. The pair of the last                       is taken only inside a word.                       +-300 ppm with the CDR locked.
      interleave and interleave 0 taken across it
      read short, giving a 0.2 ps rms skew ramp.
7     An MLSE swap at word W made W-1's traceback     Moderate  The warm-up and traceback spans are formed again   MLSE not built. Planned: alpha and level commits
      use W's branch metrics and W's warm-up use                with the word's own references.                    during MLSE traffic, against a model applying one
      W-1's, mixing sets within a word.                                                                            set per word.
8     Blind sign correlation of random PAM4 leaves    Serious   Skew accumulates from calibration start and        Calibration not built. Planned: the calibration
      a skew floor of 0.22 to 0.32 ps rms even                  switches to a decision-directed form once the      residual test reports the skew figure.
      after 65,536 cycles.                                      CDR locks and the FFE adapts.
9     An MLSE min-plus level was estimated at 1.8     Moderate  Four-way minimum by six parallel comparisons, and  MLSE not built. Planned: synthesis timing of the
      to 2.5 ns, and the start-vector cycle                     start vectors built up the tree one level per      MLSE at full width.
      chained two levels.                                       cycle.
10    The correction chained an offset subtract and   Moderate  Offset folded into the product as a constant row,  Synthesis timing of the correction at full width
      a gain multiply in one cycle (about 2.0 ns).              final add in the next cycle.                       (make synth).
11    The CDR loop filter chained an add, a clamp     Moderate  Phase sum and clamped alternatives formed in       CDR not built. Planned: synthesis timing of the
      and a second add in one cycle (about 2.2 ns).             parallel, then selected.                           CDR and the PI step assertion.
====  ==============================================  ========  =================================================  ===================================================

The review also recomputed and found sound: the latency of 11 cycles without
the MLSE and 18 with it, the FFE stages at about 0.8 ns and 1.2 ns, the DFE
look-ahead in two cycles, the CDR clamp of ``S/16`` codes giving 488 ppm of
slew, the offset and gain trim quantization, and MLSE windowing of 16 and 16
symbols against a full-length Viterbi.

3. Second reading
=================

The cases below were found by reading the plan, and all six held. None of the
units involved is built in this release, so each fix is a rule of the
specification and each covering test is a planned test.

====  ==============================================  ========  =================================================  ===================================================
No.   Failing case                                    Severity  Fix                                                Covering test or run
====  ==============================================  ========  =================================================  ===================================================
12    With the CDR locked and adaptation running,     Serious   Tap P-1 is frozen by default while the CDR is      Planned: long locked run with adaptation on,
      LMS retunes the taps to cancel the ISI that               enabled (ADAPT_CTRL.FRZ_PRE1), and the detector    rms phase error below 1/64 UI throughout.
      the Mueller-Muller detector steers by, so a               subtracts the DFE tap's contribution
      noise-driven phase shift is never restored.               (CDR_CTRL.DFE_SUB).
13    From 300 ppm with the frequency accumulator     Serious   A frequency search steps the accumulator through   Planned: pull-in from +-300 ppm and random phase,
      at zero, the 13-cycle loop delay and the                  presets covering +-300 ppm, with a lock detector   lock within 4,000 cycles.
      1 UI detector range make a proportional loop              and a dwell (CDR_CTRL.FSEARCH, CDR_LOCK).
      slip cycles and never lock.
14    A long run beginning 70 % into a window         Serious   A window is also discarded when any sub-window     Planned: long runs not aligned to windows; offsets
      passes a half-count floor, and its 6 LSB mean             falls below the sub-window floor (CAL_WINDOW,      must not move.
      moves every offset by 0.75 LSB.                           CAL_FLOOR).
15    Decision-directed skew at 300 ppm reads the     Serious   The estimate of interleave k has k/S of the CDR's  Planned: decision-directed skew at +-300 ppm with
      CDR's phase drift inside a word as a skew                 average phase step per word removed before it      zero true skew; residual within target.
      ramp of 0.206 ps rms.                                     steers the delay code.
16    Absolute-error branch metrics raise the MLSE    Serious   Squared-error branch metrics, sized before the     Planned: windowed MLSE against a full-length
      error rate about fourfold over squared error,             tree is synthesized, and squared error in the      Viterbi and the floating-point MLSE, both with
      and the full-length check with the same                   floating-point MLSE reference.                     squared error, at alpha 0.3 and 0.5.
      metric hides it.
17    With 20 invalid words at 300 ppm, a held        Serious   For a bubble the detector term is zero and the     Planned: locked at 300 ppm, 20 cycles without
      phase register lets the sampling phase move               frequency accumulator holds, but its value is      valid; no symbol slip.
      0.77 UI, and the loop relocks one symbol                  still added to the phase register.
      away.
====  ==============================================  ========  =================================================  ===================================================
