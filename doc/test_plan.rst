.. =============================================================================
.. test_plan.rst : top-level verification plan of Grosbeak-RXDSP
.. =============================================================================

==================================
Grosbeak-RXDSP Top-Level Test Plan
==================================

1. Testbench
============

1.1 Structure
-------------

The top-level testbench ``gbk_tb_top`` instantiates ``gbk_top`` by named
ports and drives its clock with a period of 2409 ps. Its parameters
``SYMBOLS``, ``HAS_MLSE`` and ``HAS_MONITOR`` are passed on to the design, so
one testbench covers every build. The test is chosen at run time by a
plusarg. The environment is written as SystemVerilog classes in
``gbk_tb_pkg`` and the tests in ``gbk_test_pkg``. It uses no verification
library.

The classes of the environment are listed in the table below.

=======================  ==========================================================
Class                    Role
=======================  ==========================================================
gbk_apb_agent            APB4 requester with setup and access phases, random idle
                         cycles, PSTRB, and access phases held while PREADY is low
gbk_adc_driver           ADC words with valid gaps, from random codes (uniform,
                         full-scale heavy, one interleave clipping) or from the
                         channel model
gbk_out_monitor          Samples every port just before each rising edge
gbk_scoreboard           Steps the reference model every cycle and compares the
                         outputs and every APB response with it
gbk_latency_checker      Predicts ``o_sym_valid`` from the offered words and the
                         resets, independently of the model
gbk_coverage             Covergroups of section 4
gbk_env                  Owns the above, the reset control and the cycle watchdog
=======================  ==========================================================

1.2 Timing of the environment
-----------------------------

Every input is driven on the falling edge of the clock, and every port is
sampled on the rising edge. In each cycle the scoreboard first compares the
sampled outputs with the values that the reference model predicted, then gives
the model the cycle's ADC fields and any APB access that completed, and clocks
it. An access is handed to the model in the cycle in which PSEL, PENABLE and
PREADY are all high.

The design starts from an unknown state. The environment drives every input
from time zero with the reset asserted, and compares nothing before the first
rising edge that sees ``i_rst_n`` low. Every run starts ``gbk_top``, and
``gbk_dfe`` in its own bench, from a random state drawn from the test's seed
(``RANDOM_START`` of the flow's make include).

1.3 Checks
----------

The checks made in every test are listed below.

==========================  ==========================================================
Check                       Reference
==========================  ==========================================================
o_sym_valid, every cycle    Reference model, and the latency checker
o_sym_data, valid words     Reference model, every symbol
o_sym_data, other cycles    Zero
o_pi_code, o_irq            Reference model, every cycle
o_trim_*, every cycle       Reference model, every interleave
PRDATA and PSLVERR          Reference model, every access (PRDATA of reads only)
o_pready                    Low in every cycle of hard reset, high in every access
                            phase outside it
Word identity               The model's output word was offered exactly LATENCY
                            cycles earlier (11, or 18 with the MLSE slot)
Words delivered             Count of delivered words equals the count predicted from
                            the offered words and the resets
Slices of the input         With a unit main tap, no DFE tap, level midpoints and no
                            precoder, each symbol is the Gray code of the slice of
                            the sample offered LATENCY cycles earlier
Datasheet values            Reset values, unmapped addresses, clamped fields and
                            read-only registers, in the register test
Watchdog                    The test fails after a bounded number of cycles
==========================  ==========================================================

The latency checker follows CTRL.SOFT_RESET from the APB writes it observes
and ``i_rst_n`` from the port, so it does not rely on the design or the model
for the reset windows. Assertions in the top check that ``o_sym_data`` is zero
while ``o_sym_valid`` is low, that an output word had a valid input word
LATENCY cycles earlier, and the PREADY rules. Assertions in the APB interface
check the requester's own protocol.

A test passes when it prints ``TEST PASSED: <name> checks=<n>`` with a
non-zero count. Otherwise it prints ``TEST FAILED: <name> errors=<n>`` and
ends with ``$fatal``.

2. Running
==========

The tests are entries of ``dv/tests/tests.txt`` with top ``gbk_tb_top`` and
file list ``dv/tb/tb_top.f``, and run with ``make test``. The file list
names ``rtl/gbk.f``, the testbench and the C models. The plusargs of the
testbench are listed below.

=================  ===========  ===================================================
Plusarg            Default      Meaning
=================  ===========  ===================================================
+TEST=<test>       smoke        Test of section 3
+NAME=<name>       the test     Name printed in the result line
+WORDS=<n>         2000         Length of the traffic, in words
+GAP_PCT=<p>       10           Chance in percent that a gap starts in a cycle
+MAX_CYCLES=<n>    40n + 50000  Watchdog limit
+MAX_REPORT=<n>    20           Errors printed before they are only counted
+CASE=<file>       none         Coefficient case of the channel test
+PULSE=<file>      20 dB pulse  Pulse response of the channel model
+PRECODE=<0|1>     case file    Precoder of the channel test
+HELD_ACCESS       off          Reset test holds an access phase through the reset
+VERBOSE           off          Prints every APB access and channel symbol errors
+TRACE_FROM/TO     off          Prints ports and predictions over a cycle range
=================  ===========  ===================================================

Most runs use ``SYMBOLS=16``, which runs about 9,500 cycles per second.
``SYMBOLS=128`` runs about 700 cycles per second, so fewer and shorter runs
use it. The whole list takes about one minute on eight cores.

3. Tests
========

3.1 Main path
-------------

The tests of the main path are listed below. Each compares every output
word bit-exact with the reference model.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_tb_smoke                    S=16                    ID and CAP, traffic, two random sets
gbk_tb_datapath_s16             S=16                    Every cursor 0 to 11 twice, with and without
                                                        the precoder inverse, programmed thresholds
                                                        and level midpoints, small, wide, saturating
                                                        and unit taps, random residues
gbk_tb_datapath_s16_nomlse      S=16, HAS_MLSE=0        As above, without the MLSE slot
gbk_tb_datapath_s128            S=128                   As above, at the product width
gbk_tb_channel_s16              S=16                    20 dB channel, twin's coefficients
gbk_tb_channel_precode_s16      S=16                    As above, precoder on in the channel and
                                                        the block
gbk_tb_channel_s128             S=128                   20 dB channel at the product width
==============================  ======================  ============================================

The channel tests program the PI code and the coefficients of
``dv/tests/cases/chan_20db_coef.txt``, which holds the quantized coefficients
that the link program reported for the floating-point twin, with the command
that produced them. Besides the comparison with the model, the output
symbols are compared with the transmitted ones, and the symbol error rate is
printed. That rate is reported and is not a pass criterion.

3.2 Latency and commits
-----------------------

The tests of latency and coefficient commits are listed below.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_tb_latency_mlse0            S=16, HAS_MLSE=0        Unit main tap at every cursor, checked as
                                                        slices of the input, then random sets,
                                                        precoder and gaps of up to 12 words
gbk_tb_latency_mlse1            S=16, HAS_MLSE=1        As above, 18 cycles
gbk_tb_latency_nomon            S=16, HAS_MONITOR=0     As above, build without the monitor
gbk_tb_latency_s128             S=128, HAS_MLSE=0       As above, at the product width
gbk_tb_commit_s16               S=16                    Commits in traffic with random masks, two
                                                        commits two cycles apart, commit, shadow
                                                        writes and commit with no idle cycle, an
                                                        empty mask, a strobe without byte 0,
                                                        SET_ID and ACT\_ readback
gbk_tb_commit_s128              S=128                   As above, at the product width
==============================  ======================  ============================================

3.3 Resets
----------

The reset tests are listed below. Each round programs a random set, trims and
residues, runs traffic and applies the reset in the middle of it.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_tb_reset_hard               S=16                    Hard reset of 1 to 5 cycles in traffic, an
                                                        APB setup phase and a valid word in the
                                                        first cycle after it, reset values of
                                                        SET_ID, the active set, TRIM and RES
gbk_tb_reset_hard_held          S=16                    As above, with an access phase held by
                                                        PREADY low through the reset
gbk_tb_reset_soft               S=16                    Soft reset in traffic, a commit during it
                                                        in every second round, readback of trims,
                                                        residues and the active set, an access
                                                        and a valid word in the first cycle after
gbk_tb_reset_soft_nomlse        S=16, HAS_MLSE=0        As above, without the MLSE slot
==============================  ======================  ============================================

3.4 Bubbles, clipping and registers
-----------------------------------

The remaining directed tests are listed below.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_tb_bubble_clip_s16          S=16                    Gaps of 1 to 12 words, one interleave at
                                                        full scale, CLIP and IRQ_STATUS reads,
                                                        W1C clears with random strobes, o_irq with
                                                        and without the enable, saturating taps,
                                                        residues at the ends of their range
gbk_tb_bubble_clip_s128         S=128                   As above, with CLIP[1] mapped
gbk_tb_regs_s16                 S=16                    Reset values against the datasheet, PSLVERR
                                                        and zero data on unmapped addresses with no
                                                        side effect, per-interleave addresses at
                                                        k = I, read-only registers, all-ones,
                                                        all-zeros and random writes with random
                                                        strobes, clamped fields, W1C and W1P reads
gbk_tb_regs_s128                S=128                   As above, 64 interleaves
gbk_tb_regs_nomlse              S=16, HAS_MLSE=0        As above, MLSE left out
gbk_tb_regs_nomon               S=16, HAS_MONITOR=0     As above, monitor registers read zero
gbk_tb_strobe_w1c_s16           S=16                    CLIP and IRQ_STATUS cleared under all 16
                                                        strobe patterns, a clear 0 to 3 cycles
                                                        after a clipping word, COMMIT with lane 0
                                                        not strobed and with a zero mask
gbk_tb_strobe_w1c_s128          S=128                   As above, with CLIP[1] and every byte lane
gbk_tb_ownership_s16            S=16                    TRIM, RES and PI_CODE written under every
                                                        combination of the calibration enables and
                                                        CDR_CTRL.EN, field by field, in traffic
gbk_tb_ownership_s128           S=128                   As above, 64 interleaves
==============================  ======================  ============================================

3.5 Random
----------

The random tests mix the above in steps of 5 to 35 words. A step can program
a random set with a random mask, commit twice in a row, read and write random
registers with random strobes and idle cycles, apply a soft reset with a
commit inside it, apply a hard reset, write residues, or read the active set.
The source and the gaps change at every step. The random tests are listed
below.

==============================  ======================  ============================================
Test                            Build                   Seed
==============================  ======================  ============================================
gbk_tb_random_s16_1             S=16                    81
gbk_tb_random_s16_2             S=16                    82
gbk_tb_random_s16_3             S=16, HAS_MLSE=0        83
gbk_tb_random_s16_4             S=16                    1
gbk_tb_random_s128              S=128                   84
==============================  ======================  ============================================

Random writes are kept to the block control, coefficient and per-interleave
registers, so that no loop of a unit outside the main path is started.

3.6 DFE unit bench
------------------

The DFE is the one unit of the main path with a bench of its own,
``gbk_dfe_tb`` in ``dv/unit/dfe/``. It drives random FFE outputs and random
speculative thresholds, ordered and out of order, with valid gaps and both
resets, and compares every decision with a serial recursion written in the
bench. The runs are listed below.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_dfe_s8                      S=8                     The formal width
gbk_dfe_s16                     S=16                    The layout width
gbk_dfe_s128                    S=128                   The product width
==============================  ======================  ============================================

3.7 Proofs
----------

The proofs of ``make formal`` run at 8 symbols per word and are listed below.

==============================  ==============================================================
Proof                           Statement
==============================  ==============================================================
dfe_eqy                         The DFE's slicers, look-ahead and resolve, with registers
                                bypassed, equal the serial recursion for every word, set and
                                carry (combinational equivalence)
dfe_bmc                         The DFE equals a serial-recursion DFE of the same latency for
                                every input sequence, both resets included, to 24 cycles
dfe_prove                       The same for every input sequence without bound (k-induction)
coef_swap                       Every stage of a word uses the active set of the cycle the word
                                was offered, for every commit sequence (k-induction)
==============================  ==============================================================

4. Coverage
===========

The covergroups of ``gbk_coverage`` are sampled from the observed ports and
APB accesses. They are listed below.

================  ===================  =======================================================
Covergroup        Cover point          Bins
================  ===================  =======================================================
cg_commit         cp_cursor            Committed cursor 0 to 11
cg_commit         cp_precode           Precoder off and on at the commit
cg_commit         cp_thresh_prog       Level midpoints and programmed thresholds
cg_commit         cp_group             Each group alone
cg_commit         cp_mask_kind         Empty, single, partial and full masks
cg_commit         cp_back_to_back      Commits two cycles apart
cg_commit         cp_cursor_precode    Each cursor with the precoder off and on
cg_gap            cp_gap               Gaps of 1, 2 to 4, and 5 or more words
cg_reset          cp_kind              Hard and soft reset with words in flight
cg_event          cp_clip              A valid word with a code of 0 or 63
cg_event          cp_saturated         An FFE output at -128 or 127
================  ===================  =======================================================

5. Planned tests
================

5.1 Units not built in this release
-----------------------------------

The CDR, calibration, adaptation, MLSE detector, link monitor and sequencer
are not built in this release. The table below gives the cases that their
tests must show, and the test that will show each one.

==================================  ==============================================================
Test                                Case
==================================  ==============================================================
gbk_tb_cdr_adapt_phase_hold         With the CDR locked and FFE and DFE adaptation running, the
                                    sampling phase stays within 1/64 UI rms over a long run. Tap
                                    P-1 is frozen while the CDR is enabled and the detector
                                    subtracts the DFE tap's contribution, so adaptation must not
                                    retune the taps to cancel what the phase detector steers by.
gbk_tb_cdr_pullin_300ppm            From +300 ppm and from -300 ppm with the frequency
                                    accumulator at zero, the frequency search locks within
                                    4,000 cycles.
gbk_tb_cal_partial_run_floor        A long run of one level that covers only part of a
                                    calibration window (for example from 70 % of the window on)
                                    leaves the offsets unchanged through the sub-window floor.
                                    Runs are not aligned to windows.
gbk_tb_cal_skew_dd_ppm              Decision-directed skew calibration at +300 ppm and -300 ppm
                                    with zero true skew creates no skew ramp across the
                                    interleaves, because the CDR drift within a word is removed.
gbk_tb_mlse_viterbi                 The windowed MLSE matches a full-length Viterbi with
                                    squared-error branch metrics, and the floating-point MLSE
                                    reference also uses squared error, at alpha 0.3 and 0.5.
gbk_tb_cdr_bubble_hold              With the CDR locked at 300 ppm, 20 cycles of
                                    ``i_adc_valid`` low slip no symbol, because the frequency
                                    accumulator keeps advancing the phase through bubbles.
==================================  ==============================================================

5.2 Corner cases to cover later
-------------------------------

The corner cases below will be covered once those units are built. Each will
get a cover point and a test.

=====================================================  =================================
Corner case                                            Test
=====================================================  =================================
PI code wrap from 127 to 0 and back under sustained    gbk_tb_cdr_wrap_300ppm
+300 ppm and -300 ppm
Long runs of one level freezing the estimators         gbk_tb_cal_long_run
without drift
Coefficient writes and commits during traffic while    gbk_tb_adapt_commit_traffic
adaptation updates the same and other groups
ADC full-scale clipping on one interleave while the    gbk_tb_cal_clip_one
estimators run
Soft reset during adaptation, with trims and           gbk_tb_soft_reset_adapt
residues retained
=====================================================  =================================
