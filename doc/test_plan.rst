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
the model the cycle's ADC fields and the cycle's APB phase, and clocks it. An
access is handed to the model in the cycle in which PSEL, PENABLE and PREADY
are all high, and every other cycle with PSEL high is handed to it as a setup
cycle, in which the model registers the read response from the register
contents of that cycle (Grosbeak-RXDSP Interface Datasheet, section 2.4).

The design starts from an unknown state. The environment drives every input
from time zero and lowers ``i_rst_n`` 1 ps later, so that the PREADY register,
which the reset clears at once, sees a falling edge in a two-state start. It
compares nothing before the first rising edge that sees ``i_rst_n`` low. Every
run starts ``gbk_top``, and ``gbk_dfe`` in its own bench, from a random state
drawn from the test's seed (``RANDOM_START`` of the flow's make include).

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
PRDATA and PSLVERR          Reference model, every cycle outside hard reset, so
                            both are also checked zero after a cycle without a
                            setup phase
o_pready                    Low in every cycle of hard reset and in the first cycle
                            after it, high in every other cycle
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

Most runs use ``SYMBOLS=16``. A word of ``SYMBOLS=128`` costs far more
simulation time, so fewer and shorter runs use it. ``make test`` took 495 s
with eight jobs on commit ``c162114``.

The runs that are too long for ``make test`` have make targets of their own,
outside ``make ci``. They run lists in the format of ``dv/tests/tests.txt``
through the same runner and are listed below.

======================  ================================  ===========================================
Target                  List                              Work
======================  ================================  ===========================================
make cdr-acquire        ``dv/tests/cdr_acquire.txt``      The 128-symbol acquisitions beyond those in
                                                          ``make test``
make cdr-lock-hold      ``dv/tests/cdr_lock_hold.txt``    Lock held for 200,000 cycles at +300 and
                                                          -300 ppm, 128 symbols, CDR_STATUS polled
make adapt-cdr-hold     ``dv/tests/adapt_cdr_hold.txt``   Locked CDR through the adaptation phase
                                                          starts, a soft reset and a forced loss of
                                                          lock, at 16 and 128 symbols
make cal-residual       ``dv/tests/cal_residual.txt``     Calibration residuals 65,536 cycles after
                                                          calibration starts, at 128 symbols, and
                                                          the earlier residual and skew measurements
make bringup            ``dv/tests/bringup.txt``          Bring-up from reset by the sequencer at 128
                                                          symbols, and the offsets at 16 symbols
                                                          that ``make test`` leaves out
======================  ================================  ===========================================

3. Tests
========

``make test`` passed all 134 tests of the list on commit ``c162114``. Each
figure of this section names the make target that measured it and the commit
at which it was entered in this plan. A figure entered before ``c162114`` was
measured on RTL older than that commit, and it stands until the same run is
made again.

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
                                                        strobes, clamped fields, W1C and W1P reads,
                                                        and the reset cases of the table below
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

The register test places one read and one write against a reset in each case
of the table below, four times each, and fails if any case ran zero times. A
hard reset lasts 1 to 4 cycles. The register is first written away from its
reset value, and a write is read back after it completes.

======================================  =====================  ==============================
Case                                    Completes in           Read returns, write lands on
======================================  =====================  ==============================
Access phase in the first reset cycle   Second cycle after     Reset value
                                        the reset
Setup phase in a reset cycle            Second cycle after     Reset value
                                        the reset
Access phase in the first cycle after   Second cycle after     Reset value
the reset                               the reset
Setup phase in the first cycle after    The next cycle         Contents kept by the soft
a soft reset                                                   reset
======================================  =====================  ==============================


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

``make formal`` runs the proofs listed below, each in its own work folder and
all at once. A proof passes only when its tool exits with 0 and leaves a
PASS verdict. An undecided proof, an error or a run longer than
``FORMAL_TIMEOUT`` (600 s) fails the target. Every proof is unbounded except
dfe_bmc. The RTL is read with ``SYNTHESIS`` defined, so its own assertion
blocks are left out.

=============  ===================  =============================  ===============================================
Proof          Build                Method, depth                  Statement
=============  ===================  =============================  ===============================================
dfe_eqy        gbk_dfe, S=8         eqy, combinational             The slicers, look-ahead and resolve, with every
                                    equivalence of the whole word  register opened into a port pair and joined
                                                                   again, equal the serial recursion of
                                                                   ``gbk_dfe_word`` for every word, set and carry
dfe_bmc        gbk_dfe, S=8         SymbiYosys, bounded to 24      ``gbk_dfe`` and the serial-recursion DFE
                                    cycles                         ``gbk_dfe_serial`` of the same latency give the
                                                                   same valid and decisions in every cycle after
                                                                   the first hard reset, for every input sequence,
                                                                   soft and hard resets and bubbles included
dfe_prove      gbk_dfe, S=8         SymbiYosys, k-induction,       The same as dfe_bmc without a bound. The two
                                    depth 8 (closes at 4)          carries are also asserted equal, which gives
                                                                   the induction its invariant across bubbles
coef_swap      gbk_coef, S=8,       SymbiYosys, k-induction,       The active set after a cycle is the previous
               HAS_MLSE=0           depth 14 (closes at 10)        one with the adaptation update's groups and then
                                                                   the commit's groups applied, so a commit wins
                                                                   on the groups it names. SET_ID advances by one
                                                                   in every cycle that applies a commit or an
                                                                   update. A hard reset gives the reset set and
                                                                   SET_ID 0. The FFE, DFE and symbol-output delay
                                                                   lines hand every word the set identifier, taps,
                                                                   cursor, speculative thresholds, precoder and
                                                                   MLSE enables of the set active when the word was
                                                                   offered
cdr_step       gbk_cdr, S=8         SymbiYosys, k-induction,       In every enabled cycle ``o_pi_code`` moves by at
                                    depth 4                        most ``max(1, S/16)`` codes (one at this width),
                                                                   modulo 128, and the first update after an
                                                                   enable or a soft reset does not move it. PI_CODE
                                                                   behaves as the register file drives it, and
                                                                   every other input is free
adapt_m25      gbk_adapt, S=16,     Yosys equivalence by           ``gbk_adapt`` equals a copy whose nine reads of
               HAS_MLSE=1           induction (``equiv_induct``)   the age counter ``age_r`` are masked by
                                                                   ``busy_r``, in every register and output, from
                                                                   any common state. The counter has no reset, and
                                                                   this shows that its start value is not seen
                                                                   after the first cycle that follows a reset
                                                                   (mutant m25)
mon_count      gbk_mon, S=16, the   SymbiYosys, k-induction,       Every PRBS counter, histogram bin, window sum
               PRBS checker's       depth 4                        and MON_MSE takes its old value plus the word's
               smallest width                                      count, or its maximum where that sum passes it,
                                                                   and MON_SAT's cause is raised in that case. The
                                                                   window count stays below 2^15
=============  ===================  =============================  ===============================================

``make formal`` passed all seven proofs on commit ``e4c010f``, whose RTL is
that of ``c162114``. The run took 240 s of wall time on a shared machine, set
by adapt_m25.

3.8 Calibration
---------------

The calibration tests drive the channel model with the 20 dB pulse, the
coefficient case of the channel test and a static error per sub-ADC, and let
the block's own trim outputs act on the channel model four cycles later. The
reference model carries the window, the offset and gain estimators and the
skew estimator of the interface datasheet, sections 9 and 10, so the
per-cycle trim check and the symbol check of section 1.3 compare every trim
code and, through the corrected samples, every residue with the model. The
scoreboard also compares every TRIM, RES and CAL_STATUS read.

The residuals are computed in the test from the errors given to the channel
model, the trim codes on the ports and the residues read over APB, and owe
nothing to the reference model. They are listed below, each taken as the rms
over the interleaves.

=========  ================================================================
Residual   Definition for interleave k
=========  ================================================================
Offset     (offset error + 0.25 LSB x offset trim + residue / 64 LSB) x
           (1 + gain residue / 4096), in LSB
Gain       Total gain of sub-ADC, trim and residue against the average of
           the interleaves, in %
Skew       Skew error + 0.15 ps x delay trim, against interleave 0, in ps
=========  ================================================================

The start errors are drawn uniformly within +-6 LSB, +-6 % and +-2 ps. Two
patterns of review row 4 replace them in part: interleave 0 at +2 ps and
another at -2 ps (skew_extreme), and one interleave at -6 % with every other
at +6 % (gain_extreme). The calibration plusargs are listed below. Valid gaps
start in 2 % of the cycles unless +GAP_PCT says otherwise.

=================  ===========  ===================================================
Plusarg            Default      Meaning
=================  ===========  ===================================================
+PATTERN=<p>       random       random, skew_extreme, gain_extreme, saturate,
                                no_skew or none
+LOOPS=<mask>      7            CAL_CTRL bits 3:0, OFS_EN in bit 0, bit 3 reserved
+CAL_CYCLES=<n>    32768        Cycles with the loops enabled
+WIN_LOG2, +SUB..  reset        CAL_WINDOW fields
+CAL_GAIN=<hex>    reset        CAL_GAIN word
+GEAR=<0|1>        1            CAL_CTRL.GEAR_EN
+NO_SKEW           off          Skew errors set to zero after the pattern
+TARGETS           off          Check the residual targets instead of convergence
+PPM=<ppm>         300          Frequency offset of the channel in the tests that
                                lock the CDR
+SKEW_SHIFT=<n>    reset        CAL_GAIN.SKEW_SHIFT written just before the skew
                                loop is enabled
+INTERLEAVES=<n>   all          Interleaves of the hand-back cases, the two ends of
                                the word and n-2 drawn from the seed
=================  ===========  ===================================================

The calibration tests of ``make test`` are listed below. Without +TARGETS a
convergence test requires each enabled loop to halve its offset and gain
residual and to move every trim with a start error above 1 LSB or 2 %
against that error. These tests read CAL_CTRL after the enable write and
expect bit 3 to read zero. All but gbk_tb_cal_skew_dd_p300_short_s16 leave
the CDR off, so with SKEW_EN set no skew window is accepted and no delay code
may move.

==================================  ======================  ============================================  ======
Test                                Build                   Content                                       Review
==================================  ======================  ============================================  ======
gbk_tb_cal_converge_og_s16          S=16                    Offset and gain loops from random offset and  4
                                                            gain errors without skew, 32,768 cycles
gbk_tb_cal_gain_extreme_s16         S=16                    Offset and gain loops, gain_extreme pattern   4
gbk_tb_cal_converge_s128            S=128                   Offset and gain loops, 12,288 cycles,         4
                                                            windows of 2^10
gbk_tb_cal_saturate_s16             S=16                    Offset and gain loops, one offset of +-9.5
                                                            LSB, beyond the trim's reach. The trim ends
                                                            at the end of its range, OFS_SAT and
                                                            IRQ_STATUS.CAL_SAT are set, and a W1C write
                                                            clears CAL_STATUS
gbk_tb_cal_gear_off_s16             S=16                    Offset and gain loops with GEAR_EN clear,
                                                            shifts 0 and 2, windows of 2^9 and
                                                            sub-windows of 2^4
gbk_tb_cal_skew_dd_unlocked_s16     S=16                    All three loops with CAL_CTRL bit 3 written   24
                                                            and the CDR off. Bit 3 reads zero, no
                                                            window is accepted and no delay code moves
gbk_tb_cal_skew_dd_p300_short_s16   S=16                    Sub-ADCs without skew, windows of 2^10 and    6, 15
                                                            sub-windows of 2^6. Offset and gain loops
                                                            for 32,768 cycles, then the CDR locked at
                                                            +300 ppm, 2,000 words of adaptation with
                                                            the FFE taps free (ADAPT_CTRL 0x641), and
                                                            all three loops for 40,000 cycles. The rms
                                                            skew of the delay codes on the trim port
                                                            against interleave 0 stays below 0.2 ps
                                                            after every update and at the end, and at
                                                            least one window must be solved
gbk_tb_cal_long_run_s16             S=16                    Six runs of one level, each starting at 15    14
                                                            to 95 % of a window (70 % among them) and
                                                            covering three sub-windows to over two
                                                            windows. From one sub-window and a guard
                                                            after its start to its end no trim port
                                                            moves and every residue reads the same
gbk_tb_cal_clip_s16                 S=16                    One interleave held at code 0 or 63 by an
                                                            offset of +-100 LSB. Its trims and residues
                                                            never move, no saturation bit is set, and
                                                            the others converge in offset and gain
gbk_tb_cal_reset_soft_s16           S=16                    Four soft resets in calibration, each
                                                            between window ends. Trims and residues are
                                                            the same before, during and after, and the
                                                            loops go on to convergence
gbk_tb_cal_reset_hard_s16           S=16                    Three hard resets of 1 to 5 cycles in mid
                                                            calibration with trims away from zero, an
                                                            APB setup phase in the first cycle after,
                                                            and the reset values of CAL_CTRL,
                                                            CAL_WINDOW, CAL_STATUS, every TRIM, RES and
                                                            trim port
gbk_tb_cal_ownership_s16            S=16                    TRIM and RES written with random strobes
                                                            while the loops run, under four enable
                                                            subsets. Owned fields keep their live value,
                                                            others land, and TRIM reads equal the trim
                                                            ports
==================================  ======================  ============================================  ======

Every test that checks held values also requires that the loops were seen to
run, with the offset residual below three quarters of its start, so that it
cannot pass on loops that never moved.

The calibration target is checked by the runs of ``make cal-residual``
(``dv/tests/cal_residual.txt``) named ``gbk_tb_cal_reset_*``. They bring the
block up from reset with the sequencer, every register at its reset value,
at 128 symbols and 0 and +-300 ppm, and take the residuals 65,536 cycles
after the sequencer enables the offset loop. They are described with the
bring-up tests in section 3.14, which also gives their figures.

The other runs of ``make cal-residual`` are earlier measurements. Each
enables its loops by CAL_CTRL writes and counts its 65,536 cycles from that
write, so none of them measures the target as the datasheet states it. The
two runs of the offset and gain loops alone are listed below with their
residuals after 65,536 cycles and the start figure in parentheses, as
entered at commit ``f032ac9``. They were
taken before the skew gear, the settle test by converged estimates and the
later calibration pass were introduced, and were bit-exact against the
model.

================================  ==============  ==============  ==============
Run                               Offset, LSB     Gain, %         Start errors
================================  ==============  ==============  ==============
gbk_tb_cal_residual_og_s128       0.053 (2.97)    0.205 (3.33)    Random, no skew
gbk_tb_cal_residual_gain_og_s128  0.049 (3.12)    0.207 (1.41)    gain_extreme, no
                                                                  skew
Target                            0.25            0.5
================================  ==============  ==============  ==============

The offset and gain loops meet their targets at 64 interleaves, the
gain_extreme pattern included, when the sub-ADCs have no skew.

Two runs of ``make cal-residual`` take the test of
gbk_tb_cal_skew_dd_p300_short_s16 to 2.2 million cycles of the three loops,
at +300 ppm (gbk_tb_cal_skew_dd_ppm_p300_s16) and at -300 ppm
(gbk_tb_cal_skew_dd_ppm_m300_s16), with the same checks. A window is counted
as solved there when its update moves a delay code on the trim port, so the
count is a lower bound. Their figures are listed below, as entered at
commit ``f032ac9``. No later figures are recorded.

================================  ===============  ==============  ==============
Test                              Solved windows   Worst skew, ps  End skew, ps
================================  ===============  ==============  ==============
gbk_tb_cal_skew_dd_ppm_p300_s16   1355             0.140           0.000
gbk_tb_cal_skew_dd_ppm_m300_s16   1261             0.140           0.000
Target                                             0.2             0.2
================================  ===============  ==============  ==============

Both pass, bit-exact against the model. The gain residual, which is not
checked there, ends at 0.51 % rms at +300 ppm, above its target, and at
0.49 % at -300 ppm.

The skew residual runs of ``make cal-residual`` start from the random,
skew_extreme and gain_extreme patterns, each at 0, +300 and -300 ppm. The
offset and gain loops run alone for 32,768 cycles, because the CDR does not
lock on the raw sub-ADC errors. The CDR is then enabled with the frequency
search and CDR_STATUS is polled until LOCKED reads set. Adaptation then
starts with the reset freeze bits, which leave every FFE tap free except the
main cursor and tap P-1 (ADAPT_CTRL 0x641, ADAPT_STEP 0x2222, ADAPT_FLOOR
63), and runs for 2,000 words. The switch is the CAL_CTRL write that sets
SKEW_EN while OFS_EN and GAIN_EN stay set. The 65,536 cycles are counted
from the cycle in which that write completes, so the offset and gain loops
have run for about 36,000 to 39,000 cycles more by the end. CAL_WINDOW keeps
its reset value, so every window after the switch holds 4,096 words. A run
passes only when the offset, gain and skew residuals are all below their
targets, and it also fails when no delay code moves after the switch. The
runs are listed below.

=========================================  ============  =====
Run                                        Pattern       ppm
=========================================  ============  =====
gbk_tb_cal_residual_dd_random_ppm0_s128    random        0
gbk_tb_cal_residual_dd_random_p300_s128    random        +300
gbk_tb_cal_residual_dd_random_m300_s128    random        -300
gbk_tb_cal_residual_dd_skew_ppm0_s128      skew_extreme  0
gbk_tb_cal_residual_dd_skew_p300_s128      skew_extreme  +300
gbk_tb_cal_residual_dd_skew_m300_s128      skew_extreme  -300
gbk_tb_cal_residual_dd_gain_ppm0_s128      gain_extreme  0
gbk_tb_cal_residual_dd_gain_p300_s128      gain_extreme  +300
gbk_tb_cal_residual_dd_gain_m300_s128      gain_extreme  -300
=========================================  ============  =====

Their residuals 65,536 cycles after the switch, from ``make cal-residual``
as entered at commit ``35e261e``, are listed below, with the figure at the
start of the run in parentheses. Updates counts the solved windows whose
update moved a delay code.

=========================================  ============  ============  ============  =======
Run                                        Offset, LSB   Gain, %       Skew, ps      Updates
=========================================  ============  ============  ============  =======
gbk_tb_cal_residual_dd_random_ppm0_s128    0.069 (3.22)  0.327 (3.13)  0.063 (1.09)  14
gbk_tb_cal_residual_dd_random_p300_s128    0.062 (3.48)  0.262 (3.48)  0.061 (1.75)  14
gbk_tb_cal_residual_dd_random_m300_s128    0.064 (3.65)  0.260 (3.60)  0.058 (1.19)  14
gbk_tb_cal_residual_dd_skew_ppm0_s128      0.067 (3.72)  0.341 (3.58)  0.055 (2.36)  14
gbk_tb_cal_residual_dd_skew_p300_s128      0.062 (3.32)  0.280 (3.62)  0.061 (2.49)  14
gbk_tb_cal_residual_dd_skew_m300_s128      0.064 (3.61)  0.247 (3.37)  0.061 (2.14)  14
gbk_tb_cal_residual_dd_gain_ppm0_s128      0.068 (3.58)  0.351 (1.41)  0.063 (1.52)  14
gbk_tb_cal_residual_dd_gain_p300_s128      0.062 (3.47)  0.258 (1.41)  0.067 (1.07)  14
gbk_tb_cal_residual_dd_gain_m300_s128      0.067 (3.31)  0.324 (1.41)  0.062 (1.24)  14
Target                                     0.25          0.5           0.2
=========================================  ============  ============  ============  =======

A second set of the nine runs writes SKEW_SHIFT 2 into CAL_GAIN just before
the switch, as software would, and leaves the offset and gain shifts at 3.
The value 2 was chosen from exploratory runs on seeds 313, 315 and 317 of
the first set at the former reset SKEW_SHIFT of 3 (random at -300 ppm,
skew_extreme at +300 ppm and gain_extreme at 0 ppm). The reset value is now
2, so the two sets differ only in their seeds, 311 to 319 and 321 to 329,
and the second played no part in that choice. Its residuals are listed
below in the same way.

=============================================  ============  ============  ============  =======
Run                                            Offset, LSB   Gain, %       Skew, ps      Updates
=============================================  ============  ============  ============  =======
gbk_tb_cal_residual_ddshift2_random_ppm0_s128  0.065 (3.54)  0.309 (3.34)  0.054 (1.92)  14
gbk_tb_cal_residual_ddshift2_random_p300_s128  0.066 (3.47)  0.284 (3.44)  0.073 (1.77)  14
gbk_tb_cal_residual_ddshift2_random_m300_s128  0.064 (3.22)  0.270 (3.29)  0.053 (1.03)  14
gbk_tb_cal_residual_ddshift2_skew_ppm0_s128    0.062 (3.68)  0.355 (3.18)  0.050 (2.43)  14
gbk_tb_cal_residual_ddshift2_skew_p300_s128    0.066 (3.61)  0.229 (3.39)  0.053 (2.56)  14
gbk_tb_cal_residual_ddshift2_skew_m300_s128    0.064 (3.60)  0.270 (3.59)  0.063 (2.20)  14
gbk_tb_cal_residual_ddshift2_gain_ppm0_s128    0.064 (3.21)  0.342 (1.41)  0.048 (2.07)  14
gbk_tb_cal_residual_ddshift2_gain_p300_s128    0.062 (3.41)  0.263 (1.41)  0.076 (1.11)  15
gbk_tb_cal_residual_ddshift2_gain_m300_s128    0.068 (3.64)  0.301 (1.41)  0.057 (1.19)  14
Target                                         0.25          0.5           0.2
=============================================  ============  ============  ============  =======

All eighteen runs meet the three targets, with offset 0.062 to 0.069 LSB,
gain 0.229 to 0.355 % and skew 0.048 to 0.076 ps rms, and CDR_STATUS.LOCKED
read set at every one of the 16 polls of each run, made every 4,096 cycles.
The first update came 4,315 to 5,813 cycles after the switch. On the
previous release the skew_extreme run of the second set at -300 ppm missed
the skew target at 0.283 ps, with LOCKED read clear at five polls. Every run
was bit-exact against the model.

Enables cleared at an update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hand-back tests clear calibration enables in the cycles around an
update, where the register file must keep a value that the loop wrote in its
last enabled cycle (Grosbeak-RXDSP Interface Datasheet, sections 3.3, 9.6,
9.8 and 10.6). They start from random errors with windows of 256 words,
sub-windows of 16 words and GEAR_EN clear, so that every window has the same
length. The test follows the window rules of section 9.1 from the words it
offers and the CAL_CTRL writes on the bus, and offers every word valid near
the end of a window, so that it knows the close cycle ``e`` about forty
cycles ahead. The trim ports may move only in cycles ``e+7+k`` and ``e+9``
and in the cycle after a TRIM write, which checks the tracked windows
against the design.

Each case places the access phase of a CAL_CTRL write that clears one enable,
or every enable of the run, in the update cycle of interleave ``k``, one cycle
before it or one cycle after it. The update cycle is ``e+5+k`` for a trim
code, ``e+10+k`` for a residue and ``e+7`` for the delay codes, and a trim
update reaches its port two cycles after it. TRIM[k] and RES[k] are read
just before the write, and again after it with one idle cycle, so that an
update made in the cycle of the clear is on the port by the read's setup
phase. Half of the cases write TRIM[k] or RES[k] in the next transfer,
whose setup phase is in the cycle after the clear, which is the earliest
that APB allows. That write lands in the cycle in which the update would
reach the port, so those cases are not counted as moves. The enables are
then set again and TRIM[k] and RES[k] are read once more. The delay cases
run with the CDR locked at 0 ppm, because the skew loop accepts a window
only under lock.

Besides the scoreboard, which compares every trim port and every read with
the model, the test checks that TRIM reads equal the trim ports in their setup
cycle, that the software write lands on the fields that the clear freed, that
the settled bits of the cleared loops read clear, that the held values read
the same after the enable is set again, and that no field moves when its loop
was cleared one cycle before its update. A run also fails unless, for every
field of its loops, at least one clear in the update cycle found the field
moving in that update. The tests are listed below.

================================  ======  ==================================================
Test                              Build   Content
================================  ======  ==================================================
gbk_tb_cal_handback_s16           S=16    All three loops. First twelve cases on the delay
                                          codes, clearing SKEW_EN alone or all three enables,
                                          with CAL_GAIN 0x344 so that the offset loop
                                          settles. Then 144 cases on the offset and gain
                                          loops (every interleave and offset, OFS_EN, GAIN_EN
                                          or all three, trim and residue updates) with
                                          CAL_GAIN 0x311
gbk_tb_cal_handback_og_s16        S=16    Offset and gain loops only, with the same 144
                                          cases, both enables forming the set cleared at once
gbk_tb_cal_handback_s128          S=128   As gbk_tb_cal_handback_s16 on four interleaves,
                                          0, 63 and two drawn from the seed (+INTERLEAVES=4)
================================  ======  ==================================================

The results of ``make test``, as entered at commit ``f032ac9``, are listed
below. Each figure gives the cases whose clear in the update cycle found the
field moving, against the cases counted.

================================  ======  ======  ======  =======  =======  ==========  ======
Test                              Offset  Gain    Delay   Offset   Gain     Cycles      Result
                                  trim    trim    code    residue  residue
================================  ======  ======  ======  =======  =======  ==========  ======
gbk_tb_cal_handback_s16           6/8     5/8     2/2     7/8      8/8      58,461      Pass
gbk_tb_cal_handback_og_s16        7/8     8/8     none    7/8      7/8      44,306      Pass
gbk_tb_cal_handback_s128          4/4     3/4     2/2     4/4      4/4      54,356      Pass
================================  ======  ======  ======  =======  =======  ==========  ======

No field moved in any case whose clear came one cycle before its update,
and no trim port moved outside an update cycle or the cycle after a TRIM
write.

Trim outputs held through hand-overs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trim hold tests check review row 25 with a rule of their own, besides
the scoreboard. The offset, gain and skew loops run with windows of 1,024
words and GEAR_EN clear, and the CDR is locked at 0 ppm so that the skew loop
moves its codes. Each event is placed by the model's window position in a
stretch with no window end, so no update is due, and from four cycles before
the event to 48 cycles after it every trim port must hold. A hand write of
TRIM[k] may change only the fields that its strobes select and that no
enabled loop owns, of interleave ``k`` alone, from the cycle after its access
phase and to the written value. For each of OFS_EN, GAIN_EN, SKEW_EN and all
three, the events are the clear of the enable, a hand write, the start of a
soft reset, a hand write in the soft reset, its end, a hand write and the
enable set again, 28 events in all, and the loops then run for two windows.
The test fails unless all 28 events were watched and at least one field
was written. The results of ``make test``, as entered at commit ``f032ac9``,
are listed below.

================================  ======  =================================  ========  ======
Test                              Build   Fields written by hand             Cycles    Result
================================  ======  =================================  ========  ======
gbk_tb_cal_trim_hold_s16          S=16    11                                 20,162    Pass
gbk_tb_cal_trim_hold_s128         S=128   12                                 23,700    Pass
================================  ======  =================================  ========  ======

Lock lost in a skew window
~~~~~~~~~~~~~~~~~~~~~~~~~~

The lock loss tests check review row 24. The offset and gain loops run for
32,768 cycles from random errors, the CDR locks at +PPM, adaptation runs for
2,000 words and the skew loop is then enabled, and the test waits for its
first update that moves a delay code. At half of a window, placed by the
model's window position, the lock is taken away, first by a PI code jump of
40 codes made with CDR_CTRL.EN clear for a few cycles, then by a soft reset
of 16 to 64 cycles. CDR_STATUS.LOCKED must read clear right after each. From
the event no delay code may move until the window that lost the lock has
closed and the next has begun, and after the soft reset until the first
window after it has closed as well, because the lock must hold from three
cycles before a window's start. After the CDR locks again the loop must move
codes within 40,000 cycles. The results of ``make test``, as entered at
commit ``f032ac9``, are listed below.

================================  ======  ======  ===========================================  ======
Test                              Build   ppm     Cycles without a move, jump and soft reset   Result
================================  ======  ======  ===========================================  ======
gbk_tb_cal_skew_lock_loss_s16     S=16    +300    554 and 602                                  Pass
gbk_tb_cal_skew_lock_loss_s128    S=128   -300    601 and 688                                  Pass
================================  ======  ======  ===========================================  ======

In the same runs (entered at commit ``189dced``), the skew residual after the
first update, and after the first update that followed each relock, was 1.23,
0.73 and 0.48 ps rms at 16 symbols and 1.10, 0.62 and 0.36 ps rms at 128
symbols, so the loop went on converging through both losses of lock.

3.9 MLSE detector
-----------------

The MLSE tests are classes of ``gbk_test_mlse_pkg`` on the same testbench,
and every output word is compared bit-exact with the reference model. The
model decides a word whose own set has MODE.MLSE_EN with the windowed
detector of the datasheet (Grosbeak-RXDSP Interface Datasheet, section 13),
forming the neighbours' spans with that word's references, so a commit in
traffic is checked against one set per word.

Most tests drive a 1 + alpha D channel from the channel model. The pulse files
``pulse_pr1_a03.txt`` and ``pulse_pr1_a05.txt`` in ``dv/tests/cases/`` are
written by ``gen_pulse_pr1.py`` beside them. The channel has no jitter and PI
code 0, the data are random, the FFE is a unit main tap, the levels are -72,
-24, 24 and 72, and ALPHA is 19 or 32. The noise is given in LSB rms by
``+NOISE`` and the channel's seed by ``+SEED``, and each test prints its
symbol error rate against the transmitted symbols. The tests are listed below
with the rows of the design review (Grosbeak-RXDSP Design Review) that they
cover.

================================  ==================  ============================================  ======
Test                              Build               Content                                       Review
================================  ==================  ============================================  ======
gbk_tb_mlse_chan_a03_s16          S=16                Alpha 0.3, noise 2.0 LSB                      16
gbk_tb_mlse_chan_a05_s16          S=16                Alpha 0.5, noise 2.0 LSB                      16
gbk_tb_mlse_clean_a05_s16         S=16                Alpha 0.5 without noise, where every
                                                      decision must equal the transmitted symbol
gbk_tb_mlse_window_a03_s128       S=128               Windowed against full length (below), alpha   16
                                                      0.3, noise 2.0 LSB, 1.01 million symbols
gbk_tb_mlse_window_a05_s128       S=128               As above, alpha 0.5, noise 1.8 LSB            16
gbk_tb_mlse_window_a05_n2_s128    S=128               As above, alpha 0.5, noise 2.0 LSB            16
gbk_tb_mlse_chan20db_s16          S=16                20 dB channel with the case file's taps,
                                                      ALPHA twice the DFE tap, MLSE on
gbk_tb_mlse_chan20db_s128         S=128               As above, at the product width
gbk_tb_mlse_commit_s16            S=16                ALPHA and LEVELS commits in MLSE traffic,     7
                                                      alone, together, two cycles apart and
                                                      alternating, with random and extreme alpha
gbk_tb_mlse_commit_s128           S=128               As above, at the product width                7
gbk_tb_mlse_enable_s16            S=16                MODE.MLSE_EN switched by commits in traffic,
                                                      on for four words, with and without the
                                                      precoder, MODE and ACT_MODE readback
gbk_tb_mlse_enable_s128           S=128               As above, at the product width
gbk_tb_mlse_off_s16               S=16                MLSE build with MLSE_EN clear and alpha set,
                                                      checked as slices of the input, then channel
                                                      traffic with random sets
gbk_tb_mlse_off_nomlse            S=16, HAS_MLSE=0    As above, MLSE_EN reads zero when written
gbk_tb_mlse_bubble_s16            S=16                Single bubbles, gaps of up to 12 words and
                                                      single valid words between bubbles next to
                                                      MLSE words, channel, random and full-scale
                                                      codes
gbk_tb_mlse_bubble_s128           S=128               As above, at the product width
gbk_tb_mlse_reset_hard_s16        S=16                Hard reset in MLSE traffic, an APB setup
                                                      phase and a valid word in the first cycle
                                                      after it, reset values of ACT_ALPHA and
                                                      ACT_MODE
gbk_tb_mlse_reset_soft_s16        S=16                Soft reset in MLSE traffic, a commit during
                                                      it in every second round, an access and a
                                                      valid word in the first cycle after it
gbk_tb_mlse_reset_hard_s128       S=128               Hard reset, at the product width
gbk_tb_mlse_reset_soft_s128       S=128               Soft reset, at the product width
================================  ==================  ============================================  ======

The window tests (``+WINDOW``) also take every output word's symbols, as
level indices, and the model's FFE outputs of that word, run the model's
full-length Viterbi over the whole run, and compare. The full-length Viterbi
is the full-length detector of the datasheet, section 13.3. It uses the same
references and the same clamped squared-error metrics, keeps every forward
metric and survivor, and decides each symbol by a backward pass with the tie
rule of the windowed detector. The traceback from the best end state is kept
beside the decisions, and its state must reach the least sum at every symbol,
which checks the backward pass against an ordinary Viterbi. A window test
fails when 1e-4 or more of the symbols differ, when fewer than 1e6 symbols
were compared, when the output stream has a gap, when the traceback misses
the least sum anywhere, or when the full-length Viterbi made no error, so that
windowing was not exercised. It prints the count of differing symbols, the
error rates of both detectors against the transmitted symbols, the symbols
with a tie and the count that differ from the traceback path.

A comparison with the traceback path alone is dominated by ties. At alpha 0.5,
about 2e-4 of the symbols have two states with the same least sum, and the
traceback keeps the other path on half of them, whatever the window length. In
gbk_tb_mlse_window_a05_n2_s128 (``make test``, entered at commit ``009dbf7``),
150 of 1,013,504 symbols (1.48e-4) differ from the traceback path and none
from the full-length decisions, so the traceback path alone would miss 1e-4
there.

The MLSE unit bench ``gbk_mlse_tb`` in ``dv/unit/mlse/`` drives random FFE
outputs, as channel samples, uniform or at the rails, with references from
random levels and alpha, random in range or at the ends of the 10-bit range,
valid gaps and both resets. Each decision is compared with the model's
windowed detector through DPI-C, with the neighbours that count by the
datasheet's rule. In one kind of phase only levels 1 and 2 have near
references and a change of level costs more than a window can win back, so
each block decides by the sign of the sum of its window's samples (-1, 0 or
+1), and a window one symbol too long or too short fails at once. The bench
also runs a full-length Viterbi over every stretch of consecutive channel
words with one set, leaving out the first and last 16 symbols of each
stretch, and prints how often the windowed decisions differ from it and
how many symbols were decided by a tie. That figure is reported and is not a
pass criterion, but a run fails when the traceback of any stretch misses the
least sum at a symbol. The runs are listed below.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_mlse_s16                    S=16                    20,000 cycles
gbk_mlse_s128                   S=128                   6,000 cycles
==============================  ======================  ============================================

The error rate of the MLSE against a floating-point receiver is measured by
``make mlse-ber``, outside ``make ci``. It runs the 20 dB channel with the
MMSE taps of the floating-point twin at 1.6 LSB rms of noise, the 1 + alpha
D channel at alpha 0.3 with 2.0 LSB, and at alpha 0.5 with 1.8 and 2.0 LSB,
over 10^7 symbols each. The floating-point
receiver has the same tap counts and a full-length Viterbi in double
precision with squared-error metrics. The fixed-point receiver is the model's
FFE and windowed detector, and the fixed-point full-length Viterbi is the
one of the window tests. A run fails when the floating-point receiver makes
fewer than 100 symbol errors, when the fixed-point bit error rate is more than
twice the floating-point one, when the windowed decisions differ from the
fixed-point full-length Viterbi on 1e-4 or more of the symbols, or when its
traceback misses the least sum. Each run also prints the differing symbols by
position in the block, the symbols with a tie and the count that differ from
the traceback path. The figures of ``make mlse-ber``, as entered at commit
``009dbf7``, are given below.

=============  =========  ==================  =================  ==========  ==================
Run            SER        Windowed against    Tied symbols       Against     BER ratio to
                          full length                            traceback   floating point
=============  =========  ==================  =================  ==========  ==================
20db           3.33e-5    0 of 10^7           0                  0           1.177
pr1_a03_n20    1.58e-3    0 of 10^7           28                 8           1.011
pr1_a05_n18    2.47e-4    0 of 10^7           630                315         0.995
pr1_a05_n20    1.03e-3    0 of 10^7           2,128              1,064       0.995
=============  =========  ==================  =================  ==========  ==================

``make mlse-window-short`` builds the model with shorter warm-up and
traceback spans and runs alpha 0.5 at 2.0 LSB over 10^6 symbols, to show
that the comparison sees truncation. It is a measurement without a pass
criterion. In the run entered at commit ``009dbf7``, spans of 2 symbols give
288 differing symbols (2.9e-4), nearly all at positions 0 to 2 and 13 to 15
of the block, spans of 4 give 14, and spans of 8 give none.

3.10 Clock recovery
-------------------

The clock recovery tests run the channel model with the 20 dB pulse and the
coefficients of the channel test, and the channel samples each word at the
phase that ``o_pi_code`` set PI_LATENCY cycles earlier. The reference model
carries the CDR of the interface datasheet, section 11, so the per-cycle
check of ``o_pi_code`` and every read of PI_CODE, CDR_PHASE, CDR_FREQ,
CDR_STATUS and STATUS are compared with it. Each test also measures the
sampling phase in the channel, independently of the model and the design.

The optimum sampling phase is computed by the test in floating point from the
pulse file and the case's taps. With pulse ``p``, amplitude ``A`` in LSB, taps
``c[k]``, cursor ``P`` and DFE tap ``b``, the equalized response ``j`` symbols
after the main cursor, in ``y`` units per unit of ``2d - 3``, is given below.

.. code-block:: text

   h[j](phase) = (4 A / 3) * sum over k of c[k] / 64 * p(j + P - k + phase)

The optimum is the zero of ``h[1] - b - h[-1]`` that falls as the phase
grows, nearest the pulse peak. It is the phase at which the Mueller-Muller
detector with the DFE tap subtracted has zero mean. For the 20 dB case it is
-0.1011 UI, close to the -0.094 UI (PI code 116) that the link program's
MMSE search chose for the floating-point receiver.

The phase error of a word is the channel's common sampling phase of its
symbol 0 (PI code, frequency ramp and any common skew that the test applies,
without per-interleave skew and random jitter), unwrapped from cycle to
cycle, less the optimum. An acquisition is locked from the first of 256
consecutive cycles whose word-centre error, folded into one UI, stays within
4/64 UI, and it ends when that holds and CDR_STATUS.LOCKED has read 1.
Leaving the window before then starts the count again. The locked symbol is
the whole number of UI at lock, and a word whose centre lies more than half a
UI from it is a slip. The rms error is taken over every symbol of every
measured word, so it includes the drift of the frequency offset within a
word. Every cycle with the loop enabled also checks that ``o_pi_code`` moves
by at most ``max(1, S/16)`` codes, unwrapped by the shortest difference.

The loop latency is measured with steps of 3/16 UI later, made by a common
skew of every sub-ADC that the channel applies to the next word, each taken
back by a slow ramp before the next. The code moves after each step word are
signed against the step and averaged over the steps, and the latency is the
first cycle whose mean move exceeds 0.25 codes and five standard errors of the
moves of the locked loop before the steps. During the steps CDR_LOCK holds
its highest limits and CDR_CTRL.FD_EN is clear, so that a step neither drops
the lock nor arms the frequency detector. An early step of that size takes the
loop out of the detector's range, so the steps are late ones.

With adaptation running, the taps in force move and the optimum moves with
them. The long locked run therefore reads the twelve ACT_FFE_TAP registers and
ACT_DFE_TAP every 1,000 cycles and, whenever a value has changed, finds the
optimum again from the formula above with the read taps in place of the
case's. The new optimum applies from the cycle of the last read, so the
error of each word is taken against the taps read most recently. Those reads
are also checked against the reference model.

The tests are listed below. Each acquisition starts from a hard or a soft
reset, with the start code written to PI_CODE while the loop is off, the
channel restarted at the chosen frequency offset, and then CDR_CTRL.EN set.
The tracking, event and latency tests need a locked loop rather than a lock
time. They start 0.25 UI late and, if that start does not lock within 6,000
cycles, try 0.375 and then 0.125 UI, and only the last failure is an error.

==============================  ======================  ============================================
Test                            Build                   Content
==============================  ======================  ============================================
gbk_tb_cdr_acquire_s16          S=16                    80 acquisitions: eight start phases (0.5,
                                                        -0.49, +-0.375, -0.125, 0.25, 0 and -0.25 UI
                                                        from the optimum) at each of 0, +-75, +-150,
                                                        +-210 and +-300 ppm and one offset drawn
                                                        from the seed within +-300 ppm, lock within
                                                        4,000 cycles, LOCKED read 1, 400 locked
                                                        cycles without a slip
gbk_tb_cdr_acquire_s128_1       S=128                   The 24 of those acquisitions at -150 and
                                                        +300 ppm and at the drawn offset
gbk_tb_cdr_acquire_s128_2       S=128                   make cdr-acquire (outside make ci, two
                                                        runs of about three minutes): the 32 at 0,
                                                        +-75 and +150 ppm
gbk_tb_cdr_acquire_s128_3       S=128                   make cdr-acquire: the 24 at +-210 and
                                                        -300 ppm
gbk_tb_cdr_track_s16            S=16                    Locked at 0, +300 and -300 ppm for 20,000
                                                        cycles each, rms phase error below 1/64 UI,
                                                        no slip, at least 10 PI code wraps at
                                                        +-300 ppm
gbk_tb_cdr_track_s128           S=128                   As above at the product width, with 8,000
                                                        locked cycles at each offset
gbk_tb_cdr_events_s16           S=16                    Locked at +300 and at -300 ppm, three runs
                                                        of 20 words with ``i_adc_valid`` low and no
                                                        slip. Soft reset while locked at +300 ppm
                                                        with the code between 48 and 80, and at
                                                        0 ppm: PI code held through it, CDR_FREQ
                                                        zero, an access in the first cycle after
                                                        it, relock within 4,000 cycles, at 0 ppm on
                                                        the same symbol. Hard reset while locked at
                                                        -150 ppm, an access in the first cycle
                                                        after it, reset values of CDR_CTRL,
                                                        PI_CODE, CDR_FREQ and CDR_STATUS, a new
                                                        acquisition, then a soft reset and relock
                                                        at -150 ppm
gbk_tb_cdr_events_s128          S=128                   As above, at the product width
gbk_tb_cdr_latency_s16          S=16                    64 phase steps, sample-to-PI-code latency
                                                        within 10 cycles
gbk_tb_cdr_latency_s128         S=128                   32 phase steps, as above
gbk_tb_cdr_adapt_phase_hold     S=16                    Locked at 0, +300 and -300 ppm from a hard
                                                        reset, then FFE and DFE adaptation with the
                                                        reset freeze bits (FRZ_MAIN, FRZ_PRE1),
                                                        CDR_CTRL.DFE_SUB set, ADAPT_STEP 0x2222 and
                                                        ADAPT_FLOOR (S-1)/2 for four windows of
                                                        20,000 cycles at each offset (240,000 in
                                                        all). The rms phase error of every window
                                                        must stay below 1/64 UI against the optimum
                                                        of the taps in force, with no slip, and
                                                        ADAPT_STATUS.UPDATES nonzero
gbk_tb_cdr_limit_write_s16      S=16                    Locked at 0 ppm with DWELL 16 and
                                                        MEAN_LIMIT 0, then 32 trials that open
                                                        MEAN_LIMIT to 0xFFFF for 2 or 3 cycles at
                                                        offsets spread over the window, each after
                                                        a short disable and relock. Then 32
                                                        trials with LIMIT and AMBIG 0 and the
                                                        detector armed, which open LIMIT to 0xFF
                                                        for 2 or 3 cycles. CDR_STATUS and
                                                        CDR_PHASE are read every few cycles, and
                                                        SETTLED must read set after at least one
                                                        trial. The slip check stops before the
                                                        second set of trials, because each
                                                        false-lock slew moves the phase by half a
                                                        UI and the loop can then settle on the
                                                        next symbol
gbk_tb_cdr_limit_write_s128     S=128                   As above, at the product width
gbk_tb_cdr_pi_enable_s16        S=16                    Eight starts by the sequencer with phases 0
                                                        to 2 and 4 to 6 skipped and a CDR phase
                                                        timeout of 40 cycles, so CDR_CTRL.EN is set
                                                        from the fifth cycle after START. Three
                                                        PI_CODE writes follow START, and in at
                                                        least one trial one of them must complete
                                                        in the last cycle before the enable
gbk_tb_cdr_lock_hold_p300_s128  S=128                   make cdr-lock-hold (outside make ci): locked
                                                        at +300 ppm from a hard reset with the case's
                                                        noise and jitter, then 200,000 cycles from
                                                        the lock with CDR_STATUS read every 256
                                                        cycles. Every read must show LOCKED set, with
                                                        no slip and the rms phase error of the whole
                                                        run below 1/64 UI
gbk_tb_cdr_lock_hold_m300_s128  S=128                   As above at -300 ppm
==============================  ======================  ============================================

The plusargs of these tests are listed below.

======================  ===========  ===================================================
Plusarg                 Default      Meaning
======================  ===========  ===================================================
+POINT_MASK=<hex>       3FF          Frequency points of the acquisitions, bit n for
                                     point n of 0, +75, -75, +150, -150, +210, -210,
                                     +300, -300 and the drawn offset
+ONLY=<n>               all          Acquisition n alone
+HOLD=<n>               20000        Locked cycles measured per frequency offset
                                     (200,000 in the lock-hold runs)
+FIRST_POINT=<n>        0            Tracking from offset n of 0, +300 and -300 ppm
+STEPS=<n>              64           Phase steps of the latency test
+WINDOWS=<n>            4            Windows of 20,000 cycles per offset of the long
                                     run with adaptation
+CHAN_SEED=<n>          seed         Seed of the first channel restart
+CDR_TRACE_FROM/TO      off          Prints the code and the phase error every cycle
+PPM=<ppm>              both ends    Frequency offset of the lock-hold run
======================  ===========  ===================================================

The limit-write test tells the per-word limit sums of the settle and
false-lock tests from the product of the limit at the window end and the
judged count. A model with the product rule fails it in both halves, at
cycle 575 on a CDR_STATUS read (SETTLED) and at cycle 5460 on ``o_pi_code``
(a slew), in ``make test TESTS=gbk_tb_cdr_limit_write_s16`` (entered at
commit ``e95f1d1``).

The design review rows that these tests cover are listed below. The timing
of the detector and the loop filter (rows 1 and 11) is shown by synthesis.

=====  ==================================  =================================================
Row    Case                                Tests
=====  ==================================  =================================================
1      Sample-to-PI-code latency           gbk_tb_cdr_latency_s16, gbk_tb_cdr_latency_s128
3      Soft reset while locked at a PI     gbk_tb_cdr_events_s16, gbk_tb_cdr_events_s128
       code far from 0, PI code kept
11     PI step clamp                       Every test of this section, every enabled cycle
12     Phase held within 1/64 UI rms with  gbk_tb_cdr_adapt_phase_hold
       FFE and DFE adaptation running
13     Pull-in from +-300 ppm and any      gbk_tb_cdr_acquire_s16, gbk_tb_cdr_acquire_s128_1,
       phase within 4,000 cycles           make cdr-acquire, make cdr-sweep
17     20 invalid words at 300 ppm, no     gbk_tb_cdr_events_s16, gbk_tb_cdr_events_s128
       slip
=====  ==================================  =================================================

The figures measured by these tests through the runner of ``make test`` are
listed below. They were entered between commits ``af7d25c`` and ``f43065a``.

=======================================  ====================  ====================================
Result                                   Figure                Test
=======================================  ====================  ====================================
Sample-to-PI-code latency                10 cycles, limit 10   gbk_tb_cdr_latency_s16, _s128
Rms phase error, locked, 0 ppm           1/298 UI (S=16),      gbk_tb_cdr_track_s16, _s128
                                         1/525 UI (S=128)
Rms phase error, locked, +300 ppm        1/283 UI (S=16),      gbk_tb_cdr_track_s16, _s128
                                         1/88 UI (S=128)
Rms phase error, locked, -300 ppm        1/273 UI (S=16),      gbk_tb_cdr_track_s16, _s128
                                         1/88 UI (S=128)
PI code wraps at +-300 ppm               96 in 20,000 cycles   gbk_tb_cdr_track_s16, _s128
                                         (S=16), 307 in 8,000
                                         cycles (S=128)
Acquisitions locked within 4,000         80 of 80 (S=16),      gbk_tb_cdr_acquire_s16, _s128_1,
cycles                                   80 of 80 (S=128)      make cdr-acquire
Longest lock among those in time         2,240 cycles (S=16),  gbk_tb_cdr_acquire_s16, _s128_1,
                                         1,566 cycles (S=128)  make cdr-acquire
Relock after soft reset at -150 ppm      129 cycles (S=16),    gbk_tb_cdr_events_s16, _s128
                                         365 cycles (S=128)
Relock after hard reset at -150 ppm      74 cycles (S=16),     gbk_tb_cdr_events_s16, _s128
                                         214 cycles (S=128)
Slips after 20 invalid words at          0 in 6 runs at each   gbk_tb_cdr_events_s16, _s128
+-300 ppm                                width
Rms phase error with adaptation, worst   1/232 UI (S=16), all  gbk_tb_cdr_adapt_phase_hold
window of 20,000 cycles                  12 windows below
                                         1/64 UI
=======================================  ====================  ====================================

The lock-hold runs (``make cdr-lock-hold``, outside make ci, about eight
minutes each on a loaded machine) hold the CDR from its lock for 200,000
cycles at each end of the frequency range, with no adaptation running. Their
figures, as entered at commit ``dfe94d7``, are listed below.

=================================  ======================  ======================
Result                             +300 ppm                -300 ppm
=================================  ======================  ======================
Lock after the loop enable         698 cycles              1,399 cycles
Polls of CDR_STATUS with LOCKED    0 of 771                0 of 771
clear
Rms phase error over 200,000       1/88.1 UI               1/88.1 UI
cycles from the lock
Slips, PI step clamp violations    0, 0                    0, 0
Symbol errors against the channel  0 in 2.56e7             0 in 2.56e7
=================================  ======================  ======================

The acquisition sweep (``make cdr-sweep``, outside make ci) runs the CDR of
the reference model in closed loop with the channel model, with no RTL, over
every 10 ppm from -300 to +300 ppm and the eight start phases above, at 16
and at 128 symbols per word. Each start is a hard reset with the reset
registers, +-2 ps of uniform per-interleave skew left uncalibrated, the start
code in PI_CODE and then CDR_CTRL.EN set. Lock is judged as in the tests
above, and a start misses if either lock comes after 4,000 cycles or a slip
follows. The rms error is taken over 1,024 cycles from 400 cycles after both
locks. The sweep runs with the reset coefficient set, with the channel case's
set, and with the case's set and no skew, where the detector's false point
near -0.34 UI is stronger. Each run first prints the loop-open curve of the
mean detector sum ``D`` and the centred mean ambiguous count over one UI, with
its winding number about the origin, and the run fails if any start misses or
the curve does not wind once.

The optimum of each run comes from the formula above with the taps of its
set, read from the model's registers after reset for the reset set. The
loop-open curve also prints the falling zero of the measured ``D`` nearest
the fewest ambiguous symbols, which at 128 symbols lies within 0.005 UI of
the formula's optimum for both sets. The figures, entered between commits
``1592b62`` and ``ca33e9f``, are listed below.

==================================  ==========================  ==========================
Result                              Case coefficients           Reset coefficients
==================================  ==========================  ==========================
Starts locked in 4,000 cycles       488 of 488 (S=16),          488 of 488 (S=16),
                                    488 of 488 (S=128), the     488 of 488 (S=128)
                                    same without skew
Longest lock                        1,919 cycles (S=16),        2,687 cycles (S=16),
                                    2,631 cycles (S=128)        2,687 cycles (S=128)
Worst rms error after lock          1/66 UI (S=16),             1/70 UI (S=16),
                                    1/77 UI (S=128)             1/77 UI (S=128)
Curve winding number                -1                          -1
==================================  ==========================  ==========================

At 128 symbols per word a word spans 0.038 UI of drift at 300 ppm, and that
drift alone gives 0.011 UI rms over the symbols of a word, which is most of
the 1/88 UI figure.

3.11 Adaptation
---------------

The adaptation tests run the channel model with the 20 dB pulse and the PI
code of the channel test, without calibration, except where the table below
says otherwise. The reference model carries the adaptation engine of the
interface datasheet, section 12: the capture rule, the block sums, the update
with its hidden fractions, its write one cycle after it is formed, the
commit window, the drops in the write cycle, the CDR lock qualifier, SET_ID
and ADAPT_STATUS. The
symbol check of section 1.3 therefore compares the design's adapted
coefficients with the model's on every word, and the scoreboard compares
every read of the ACT registers, SET_ID, ADAPT_STATUS and IRQ_STATUS, and
``o_irq`` in every cycle. Each test also checks its own property from
register reads, without the model. The tests are listed below.

================================  ==================  ================================================  ======
Test                              Build               Content                                           Review
================================  ==================  ================================================  ======
gbk_tb_adapt_chan_s16             S=16                Adaptation from a pass-through set (unit main
                                                      tap, no DFE tap, reset levels) with the default
                                                      freeze bits and 256 updates of acquisition over
                                                      20,000 words. UPDATES must advance, and the
                                                      slicer SNR must gain at least 6 dB on the
                                                      pass-through set
gbk_tb_adapt_chan_s128            S=128               As above, 4,000 words
gbk_tb_adapt_mlse_s16             S=16                1 + 0.5 D channel at 1.0 LSB rms of noise with
                                                      MODE.MLSE_EN set and alpha starting at 16, so
                                                      that the word's error is the MLSE error and
                                                      alpha adapts
gbk_tb_adapt_commit_s16           S=16                Single and back-to-back commits of random         2
                                                      partial masks completing from eight cycles
                                                      before to two after the update cycle U, commits
                                                      of the adapted groups completing in cycle U, so
                                                      that they merge in the write cycle, shadow
                                                      writes in traffic, ADAPT_CTRL.EN cleared around
                                                      the update cycle, ADAPT_STEP and ADAPT_FLOOR
                                                      changed around cycle U-2 and the freeze bits
                                                      from U-3 to U+1, N_LOG2 from 3 to 6 and valid
                                                      gaps. At least four commits must complete in
                                                      cycle U and four between a capture and its
                                                      update
gbk_tb_adapt_commit_offsets_s16   S=16                Commits of the DFE group and random other         26
                                                      adapted groups completing at every offset from
                                                      three cycles before a capture to four after its
                                                      update cycle, three times each, with captures
                                                      128 cycles apart and no bubbles. The offset of
                                                      each commit is taken from the capture cycle, and
                                                      every offset must be hit three times. Once the
                                                      write cycle and the commit have passed,
                                                      ACT_DFE_TAP must read the committed value for
                                                      every commit that completed at or after the
                                                      capture, and the whole active set is read
                                                      against the model after every commit
gbk_tb_adapt_commit_offsets_s128  S=128               As above at the product width                     26
gbk_tb_adapt_cdr_unlocked_s16     S=16                Adaptation with the CDR disabled, then enabled    27
                                                      with a lock limit of zero and the frequency
                                                      detector off, so that LOCKED never sets while
                                                      the phase stays near the optimum for 60,000
                                                      cycles. Every poll must read LOCKED clear, no
                                                      coefficient and no SET_ID may move, and the
                                                      model must hold a capture back for the lock in
                                                      at least ten cycles. Then the reset limits,
                                                      lock and adaptation again, a loss of lock
                                                      forced by half a UI written to PI_CODE with the
                                                      loop disabled for a few cycles, the active set
                                                      read against the model through the relock, and
                                                      adaptation with the CDR disabled again. In each
                                                      phase with the CDR disabled or locked, UPDATES
                                                      must advance and some coefficient must move
gbk_tb_adapt_lock_loss_s16        S=16                CDR locked with the case set and lock windows of  27
                                                      131 cycles, every loop in tracking from its
                                                      first update with bursts of 4 updates and holds
                                                      of 8. First 24 losses of lock by a CDR disable,
                                                      each placed against the update cycle U of a
                                                      capture in flight: the CDR is disabled a few
                                                      cycles before U, half a UI is written to PI_CODE
                                                      in half of them, and the write that enables it
                                                      again completes in cycle U-1, U or U+1, with a
                                                      loop in a hold in the first six of every twelve
                                                      and in a burst in the others. After a re-enable
                                                      in U-1 the capture is abandoned, so UPDATES and
                                                      ADAPT_PHASE must not move. After one in U that
                                                      follows a counted update, the write cycle U+1
                                                      meets the unlocked CDR, so no loop may read as
                                                      in a hold and every loop that was in a burst or
                                                      a hold must read as in a burst. Such a loss must
                                                      be seen at least once in a burst and once in a
                                                      hold. Then 8 losses by a failing lock window
                                                      with the CDR enabled throughout. The window that
                                                      ends in the update cycle of a capture is found
                                                      ahead and made to fail by a lock limit of zero
                                                      over its last 40 cycles. LOCKED must read 1
                                                      before its end and 0 after it, and at least one
                                                      such loss must meet the write cycle, with the
                                                      same outcome. The active set and ADAPT_PHASE are
                                                      read against the model through each relock and
                                                      for 40 to 160 words after it
gbk_tb_adapt_lock_loss_s128       S=128               As above with 12 losses by a CDR disable and 6    27
                                                      by a failing window
gbk_tb_adapt_long_run_s16         S=16                Eight runs of one level of 400 words each (ADC    5
                                                      codes 2, 26, 38 and 61, with one code of dither)
                                                      during adaptation with ADAPT_FLOOR at 4. Every
                                                      coefficient, SET_ID and UPDATES read the same
                                                      before and after the run, at least ten captures
                                                      fall inside it, and UPDATES advances again when
                                                      the data return
gbk_tb_adapt_freeze_s16           S=16                Each freeze bit alone (FRZ_FFE, FRZ_MAIN,         12
                                                      FRZ_PRE1 with the CDR off and on, FRZ_DFE,
                                                      FRZ_ALPHA, FRZ_LEVELS) and none, alpha at a step
                                                      of 2^6. A frozen coefficient never changes over
                                                      at least ten reads of the active set 40 words
                                                      apart, and every loop with a free coefficient
                                                      changes. A phase runs on until every free loop
                                                      has moved, and fails after 200,000 cycles. The
                                                      phase with the CDR on starts once LOCKED reads
                                                      1, within 20,000 cycles
gbk_tb_adapt_freeze_nomlse        S=16, HAS_MLSE=0    As above without the CDR phase. Alpha never
                                                      adapts in this build
gbk_tb_adapt_saturate_s16         S=16                Channel of 3 LSB amplitude with FRZ_LEVELS and
                                                      the loops kept in acquisition, so the main tap
                                                      is driven past its range. It
                                                      reaches 127 and stays near it, LIMIT and
                                                      IRQ_STATUS.ADAPT_SAT read 1, and both are set
                                                      again after a clear. LIMIT is read through a
                                                      soft reset. The same with the main tap inverted,
                                                      to -128. Then 24 approaches from 127 with the
                                                      fraction at 128 and a step of one fraction LSB,
                                                      so that an update can land exactly on the end of
                                                      the range
gbk_tb_adapt_sat_all_s16          S=16                Uniform random codes and steps of 2^15 in both
                                                      gears, with holds of one update. Each of 150
                                                      rounds commits a set spread 20 codes around the
                                                      case and lets two updates run. Every coefficient
                                                      (alpha only with the MLSE) must read -128 and
                                                      127 in some round, LIMIT must be set in more
                                                      than half of the rounds, and
                                                      IRQ_STATUS.ADAPT_SAT at the end
gbk_tb_adapt_reset_soft_s16       S=16                Soft reset at a random point of a capture in
                                                      flight, with a commit during it in every second
                                                      round. TRIM, RES and PI_CODE read their written
                                                      values, UPDATES reads 0, an access in the first
                                                      cycle after the release, UPDATES advances again
gbk_tb_adapt_reset_hard_s16       S=16                Hard reset of 1 to 5 cycles at a random point of
                                                      a capture in flight, with a read or an
                                                      ADAPT_CTRL write in the first cycle after it.
                                                      ADAPT_CTRL, ADAPT_STEP, ADAPT_FLOOR,
                                                      ADAPT_STATUS, SET_ID, the active set,
                                                      ADAPT_TRACK, ADAPT_GEAR, ADAPT_SETTLE,
                                                      ADAPT_HOLDS, ADAPT_BURST, ADAPT_HOLD and
                                                      ADAPT_PHASE read their reset values
gbk_tb_adapt_random_s16_1         S=16                Steps of 5 to 35 words mixing writes of the       2
                                                      adaptation registers with random data and
                                                      strobes, random freeze bits and N_LOG2, sets
                                                      near the case with random masks and double
                                                      commits, soft resets with a commit inside, hard
                                                      resets, readback, valid gaps and uniform random
                                                      codes in place of the channel
gbk_tb_adapt_random_s16_2         S=16, HAS_MLSE=0    As above, seed 412
gbk_tb_adapt_holds_s16            S=16                Bursts of 1 to 8 updates and holds of 1 to 16     19
                                                      after a gear of 2 to 7 updates, with random
                                                      tracking steps. Commits of random groups next to
                                                      an update, whole-loop and single-tap freezes, EN
                                                      cleared next to an update, RESTART and
                                                      ACQ_UPDATES writes, ADAPT_HOLDS, ADAPT_BURST and
                                                      ADAPT_HOLD rewritten inside bursts and holds,
                                                      soft resets and valid gaps. At every 40th step
                                                      and on some drawn ones, the case set is
                                                      committed and the FFE loop is driven into a hold
                                                      of 256 updates after bursts of 8, with captures
                                                      64 cycles apart. Two reads of its taps inside
                                                      one hold, fewer than eight updates apart, must
                                                      agree, and a steady hold must be found within
                                                      40,000 cycles of each try. At least one burst
                                                      must end in a hold
gbk_tb_adapt_holds_s128           S=128               As above, 4,000 words                             19
gbk_tb_adapt_cdr_hold_s16         S=16                CDR locked at 0, +300 and -300 ppm from a hard    12, 27
                                                      reset with the case taps. Adaptation then starts
                                                      in the order of bring-up at the reset gear,
                                                      bursts and holds (main and P-1 taps frozen): the
                                                      FFE taps and levels, then the DFE tap, then
                                                      alpha with MODE.MLSE_EN set, with a window of
                                                      20,000 cycles from each start and +WINDOWS more
                                                      with every loop running. A soft reset and a loss
                                                      of lock forced by half a UI written to PI_CODE
                                                      with the loop disabled for a few cycles follow,
                                                      each with a relock within 4,000 cycles and a
                                                      window from it. Every window must stay below
                                                      1/64 UI rms against the optimum of the taps in
                                                      force (read back every 250 cycles), with no
                                                      slip, CDR_STATUS.LOCKED read 1 at every poll
                                                      inside the windows and some loop in tracking at
                                                      the end
gbk_tb_adapt_cdr_hold_s128        S=128               As above at -300 ppm alone. The runs at all       12, 27
                                                      three points with three more windows, at both
                                                      widths, are make adapt-cdr-hold
================================  ==================  ================================================  ======

Six plusargs belong to these tests: +MLSE sets MODE.MLSE_EN in the channel
test, +NO_CDR leaves out the freeze phase with the CDR on, +WINDOWS sets the
windows with every loop running after the alpha start in the locked runs (1
by default), +PPM=<ppm> runs those at one frequency offset alone, and in the
lock-loss tests +EVENTS and +WINDOW_EVENTS set the number of losses of lock
by a CDR disable and by a failing window (24 and 8 by default).

The lock-loss tests place the lock windows by the window rule of the
datasheet (section 11.5), counted from the cycle in which the write that set
CDR_CTRL.EN completed. The update cycle of the capture in flight is taken from
the model, and with no bubbles the later ones follow it every ``D`` cycles
(section 12.1). The window length of 131 cycles is prime, so the window ends
meet every residue of the capture period at both widths. A loss of lock by a
slip or a frequency step is not placed in a write cycle by any test.

The slicer SNR of the channel tests is taken from the model's FFE outputs,
the levels and DFE tap of each word's own set, and the transmitted levels.
With ``a`` and ``a'`` the transmitted level indices of a symbol and of the
symbol before it, it is the mean square of ``L[a]`` over the mean square of
``y - b (2a' - 3) - L[a]``. Symbol 0 of each word is left out. The symbol
check holds bit-exact, so the model's FFE outputs stand for the design's.
Apart from the gain of 6 dB and the phase limit of 1/64 UI, the figures are
reported and are not pass criteria. They are listed below, each from ``make
test`` but for the two rows of ``make adapt-cdr-hold``, and were entered
between commits ``105efa8`` and ``45e1b7c``.

==========================================  ===========================  =========================
Result                                      Figure                       Test
==========================================  ===========================  =========================
Slicer SNR, pass-through set, S=16          8.85 dB                      gbk_tb_adapt_chan_s16
Slicer SNR, adapted, S=16, second half of   19.54 dB, 0 symbol errors    gbk_tb_adapt_chan_s16
20,000 words                                in 160,912
Slicer SNR, adapted, S=128, second half of  21.65 dB, 1 symbol error in  gbk_tb_adapt_chan_s128
4,000 words                                 262,528
Slicer SNR, 1 + 0.5 D channel, MLSE on      5.66 dB at reset, 16.50 dB   gbk_tb_adapt_mlse_s16
                                            adapted, SER 7.4e-5
Commits at every offset from three cycles   27 offsets (S=16) and 34     gbk_tb_adapt_commit_offsets_s16, _s128
before a capture to four after its update   (S=128), each hit 3 times,
                                            72 and 93 reads of the
                                            committed DFE tap, all
                                            equal
CDR enabled and unlocked for 60,000 cycles  877 polls, LOCKED clear in   gbk_tb_adapt_cdr_unlocked_s16
                                            each, no coefficient or
                                            SET_ID moved, captures held
                                            back in 60,099 cycles
Rms phase error, locked, phase starts,      worst 1/149 UI over 15       gbk_tb_adapt_cdr_hold_s16
soft reset and loss of lock, S=16           windows, no loss of lock
Rms phase error, locked, FFE and DFE        worst 1/232 UI over 12       gbk_tb_cdr_adapt_phase_hold
adapting, S=16                              windows
Rms phase error, locked, phase starts,      worst 1/79 UI over 5         gbk_tb_adapt_cdr_hold_s128
soft reset and loss of lock, S=128,         windows, after the soft
-300 ppm                                    reset, no loss of lock
Same, 0 and +-300 ppm, three more windows   worst 1/79.3 UI over 24      make adapt-cdr-hold
with every loop running, S=128              windows, after the soft
                                            reset at -300 ppm; 1/81.7
                                            to 1/282 in the others
Same, S=16                                  worst 1/138 UI over 24       make adapt-cdr-hold
                                            windows, at the alpha start
                                            at -300 ppm
==========================================  ===========================  =========================

The channel and MLSE tests run 256 updates of acquisition, the reset value of
ADAPT_GEAR.ACQ_UPDATES before this release. The reset value is now 0, which
the CDR needs at 128 symbols, and with the tracking gear alone a pass-through
set at 16 symbols gains only 0.94 dB of slicer SNR in 20,000 words
(gbk_tb_adapt_chan_s16 at the reset gear, ``make test``, commit ``5cb978e``),
because the block sums at 16 symbols are small and the tracking step moves a
coefficient by one fraction LSB per unit of sum. The freeze, saturation and
commit-offset tests keep every loop in acquisition, so that no hold of the
tracking gear stands in for an update. ``make adapt-cdr-hold`` took 124 s at
16 symbols and 1,310 s at 128 symbols of wall time on a shared machine (commit
``45e1b7c``).

The runs of ``make adapt-cdr-hold`` are listed below. Each runs the test of
gbk_tb_adapt_cdr_hold_s16 at 0, +300 and -300 ppm with three more windows
with every loop running (+WINDOWS=3), so that 24 windows are measured, and
each of them must meet the checks of that test.

================================  ======  ===============================================
Test                              Build   Content
================================  ======  ===============================================
gbk_tb_adapt_cdr_hold_s16_long    S=16    Three offsets, eight windows at each
gbk_tb_adapt_cdr_hold_s128_long   S=128   As above, at the product width
================================  ======  ===============================================

The equalization targets are measured by ``make adapt-snr``, outside ``make
ci``. The measurement program runs the model's cycle interface at 128
symbols per word on the 20 dB channel, beside the floating-point twin with
the MMSE taps, PI code and cursor of the same search as the link program. The
model starts from a unit main tap at the twin's cursor, with FRZ_LEVELS and
FRZ_PRE1 set, N_LOG2 at 3, and the reset gear, bursts and holds, and adapts
for 200,000 cycles. The PI code is held at the twin's code for the first
100,000 cycles, so that tap P-1 adapts, and the CDR loop of the model is then
closed (CDR_CTRL 0xA40F) and steers the channel's sampling phase for the rest
of the run. Both receivers are then scored on the same 10^7 symbols with
adaptation running, bursts and holds included. The slicer SNR is measured at
the channel's noise of 0.5 LSB rms, and the BER at 1.4 LSB rms, where the
twin makes more than 100 errors and the CDR keeps its lock. A run fails if
the CDR reads unlocked in any scored cycle. The target fails if either run
misses a limit, and the same runs with adaptation stopped (-e) and with the
PI code held at the twin's code (-o) are reported beside them. The figures,
as entered at commit ``105efa8``, are listed below.

==========================  ====================  ====================  ===================
Run                         Float twin            Adapted model         Result
==========================  ====================  ====================  ===================
Slicer SNR, adapting        26.46 dB              26.18 dB              Gap 0.28 dB, passes
Slicer SNR, stopped         26.46 dB              26.25 dB              Gap 0.21 dB, passes
Slicer SNR, PI code held    26.49 dB              26.19 dB              Gap 0.30 dB, passes
BER at 1.4 LSB, adapting    1.32e-5 (264)         1.14e-5 (227)         Ratio 0.86, passes
BER at 1.4 LSB, stopped     1.37e-5 (273)         1.13e-5 (225)         Ratio 0.82, passes
BER at 1.4 LSB, PI code     7.25e-6 (145)         1.01e-5 (201)         Ratio 1.39, passes
held
==========================  ====================  ====================  ===================

With the loop closed the CDR settles a code or two from the twin's code (115
to 118 at 0.5 LSB, 116 to 123 at 1.4 LSB), and the twin's taps, fixed for its
own code, then lose more than the adapted ones, which is why the adapted model
beats the twin on BER there. The runs with the PI code held compare both
receivers at the twin's phase. At 1.5 LSB the CDR's reset lock detector lets
go of the lock, and the loop's frequency search then runs the phase away.
Without bursts and holds the same program loses 1.05 dB (design document,
section 7.5). ``make adapt-snr`` runs two programs at a time and took 282 s
and 595 s of wall time in two runs on a shared machine (commit ``64efd38``).

3.12 Link monitor
-----------------

The reference model carries the link monitor of the interface datasheet,
section 14: the error of every symbol from the DFE decisions, the histograms,
the MSE window, loss of lock, the PRBS31Q checker with its three-cycle counter
pipeline and its loss of synchronization, the snapshot and CLEAR one cycle
after their write, and the three interrupt causes. The scoreboard
therefore compares every read of MON_CTRL, MON_MSE, MON_STATUS, the counter
snapshot and the 64 bins, STATUS.4 and IRQ_STATUS, and ``o_irq`` in every
cycle. Each test also checks its own property without the model.

The PRBS tests count bits, bit errors and symbol errors of every output word
against the transmitted bits of the channel model, in the testbench. A
SNAPSHOT and CLEAR write completing in cycle ``t1`` and a SNAPSHOT write
completing in cycle ``t`` must give exactly the independent count of the
output words of cycles ``t1-2`` to ``t-3``. The channel runs at 2.0 LSB rms
of noise, which gives a bit error ratio near 1e-3, and a run without a bit
error fails. The tests are listed below.

============================  ====================  ================================================
Test                          Build                 Content
============================  ====================  ================================================
gbk_tb_mon_prbs_s16           S=16                  The checker synchronizes on the channel's
                                                    PRBS31Q data, then six snapshots over 20,000
                                                    words against the independent count. Each
                                                    snapshot is read again 50 words later and must
                                                    not have moved. Bit errors lie between the
                                                    symbol errors and twice them, PRBS_ERR is set
                                                    if a bit error was counted, and every bin,
                                                    MON_MSE and MON_STATUS are read at the end
gbk_tb_mon_prbs_gaps_s16      S=16                  As above with 30 % bubbles, through which the
                                                    checker runs free, and 150 snapshots over
                                                    10,000 words
gbk_tb_mon_prbs_nomlse_s16    S=16, HAS_MLSE=0      As above without bubbles, where the statistics
                                                    stage lies past the output, 10,000 words
gbk_tb_mon_prbs_clear_s16     S=16                  100 writes with SNAPSHOT and CLEAR both set and
                                                    30 % bubbles. Each snapshot must hold exactly
                                                    the words since the one before, so that no
                                                    word is lost or counted twice between them
gbk_tb_mon_resync_s16         S=16                  Loss of synchronization with 10 % bubbles. The
                                                    testbench predicts the checker from the
                                                    channel's bits (below). Stretches of 400 words
                                                    at 5 LSB rms of noise, each followed by 40
                                                    quiet words, give bad words and losses, and
                                                    go on until a run of three has been broken by
                                                    a good word (at most eight). 200 words at 10 LSB
                                                    from a synchronized checker trip the rule, and
                                                    quiet traffic synchronizes it again. The
                                                    snapshot over all of it must equal the
                                                    prediction, and MON_STATUS.0 is read against
                                                    it every 20 words. Then 90 words of random data
                                                    clear MON_STATUS.0 and raise PRBS_ERR, the
                                                    symbol error count grows by at least S, and
                                                    after the PRBS31 data resume out of step the
                                                    checker synchronizes again and 1,000 words
                                                    match the prediction
gbk_tb_mon_sat_s16            S=16                  Code 63 on every field with the top level at
                                                    -128, so that every symbol adds 16129 to the
                                                    window and 16 to bin 15 of level 3. The bin
                                                    reads 65535 50 words after the 4,096 that fill
                                                    it, MON_SAT is set, and set again after a clear
                                                    while the bin stays clamped. After CLEAR the
                                                    window sum, which CLEAR leaves alone,
                                                    saturates near word 16,644 of a window of
                                                    2^15. One word after MSE_LOG2 is set
                                                    to 0, MON_MSE reads 0xFFFFFFFF, then 258064
gbk_tb_mon_lol_s16            S=16                  MON_LOL at four times the quiet window sum plus
                                                    a margin, then a burst of 6 LSB rms of noise
                                                    for 300 words sets MON_STATUS.LOL, STATUS.4 and
                                                    IRQ_STATUS.LOL. Quiet again, LOL clears at the
                                                    next window. The same with a step of the
                                                    channel's frequency offset to 300 ppm and
                                                    back. A second burst, then EN cleared, which
                                                    clears LOL
gbk_tb_mon_lol_cdr_s16        S=16                  Loss of lock from LOCKED with MON_LOL at its
                                                    reset value. The CDR acquires from a quarter
                                                    UI away with LOL clear, then a burst of 6 LSB
                                                    rms of noise and a step of the channel to
                                                    2000 ppm each clear LOCKED, which sets
                                                    MON_STATUS.LOL, STATUS.4 and IRQ_STATUS.LOL.
                                                    Quiet traffic at 0 ppm relocks and clears LOL.
                                                    EN cleared while LOL is set clears it, and
                                                    with EN set again LOL stays clear until the
                                                    CDR has locked once more
gbk_tb_mon_reset_s16          S=16                  Three rounds of a hard reset with a MON_STATUS
                                                    read held through it, a hard reset with a setup
                                                    phase in the first cycle after it, and a soft
                                                    reset with a read in the first cycle after its
                                                    release, each while the checker counts.
                                                    Counters, snapshot, MON_MSE and bins read zero
                                                    afterwards, and MON_CTRL its reset value after
                                                    a hard reset and its own value after a soft one
gbk_tb_mon_absent_s16         S=16, HAS_MONITOR=0   Every monitor register and bin reads zero
                                                    after writes of all ones and 2,000 words of
                                                    traffic, and the three causes stay clear
gbk_tb_mon_random_s16_1       S=16                  Steps of 5 to 45 words with random MON_CTRL
                                                    values and strobes (EN, PRBS_EN, MSE_LOG2,
                                                    HIST_SHIFT, SNAPSHOT, CLEAR), MON_LOL, random
                                                    coefficient sets with MLSE_EN, uniform data,
                                                    bubbles, soft and hard resets, and random
                                                    reads of the monitor registers, all against
                                                    the model
gbk_tb_mon_random_s16_2       S=16, HAS_MLSE=0      As above, seed 312
gbk_tb_mon_random_s128        S=128                 As above, 3,000 words
============================  ====================  ================================================

The 48-bit counters cannot be driven to saturation in simulation. At 16
symbols per word the bit counter grows by 32 a cycle, so it reaches 2^48 - 1
after about 8.8e12 cycles, and the error counters grow more slowly. Their
clamp is proved instead by mon_count of ``make formal`` (section 3.7), which
covers every update of the three counters, the 64 bins, the window sum and
MON_MSE from any state, so a value near the maximum needs no run to reach it.
When the proof was entered (commit ``383754f``), it was run outside ``make
formal`` against eight faults, each applied to a copy of the RTL
(a counter, bin or window sum that wraps, a clamp one below the maximum, a
lost saturation cause, CLEAR ignored by the bins, a wrong bit count per word
and a window one word too long), and proved none of them.

While the checker is synchronized, its sequence is the transmitted one, so
the errors of an output word against the channel's bits are the checker's.
The resynchronization test therefore runs the rule of the datasheet on the
testbench's own count: a word of at least S/4 symbol errors is bad, the
fourth bad word in a row (bubbles hold the run) clears the flag three cycles
after it was checked, the words checked in those three cycles are counted,
and the checker synchronizes again on the first two consecutive valid words
without an error. The random data of its last part cannot be predicted this
way, because the checker's sequence runs on through them while the
transmitter's holds, and only the datasheet's visible signs are checked
there.

The loss-of-lock test reads MON_STATUS between two CDR_STATUS reads and
counts the read only when both show the same LOCKED, so LOL is checked
against LOCKED without the model. A lock window of 128 cycles is far longer
than the reads.

Two mutants of the model's monitor were run once by hand against these tests,
outside any make target, as entered at commit ``1f8d326``: reading HIST_SHIFT
one cycle late was caught by the random test, and a counter pipeline of two
cycles instead of three by the PRBS test with 30 % bubbles, whose 150
snapshots put word boundaries next to bubbles. Three more were run once by
hand against gbk_tb_mon_random_s16_1 and gbk_tb_mon_resync_s16. A model that
never loses synchronization and one that synchronizes again over its stored
sequence instead of the previous received word were caught by the random test,
and a prediction that loses synchronization on the third bad word by the
resynchronization test. A model that takes a read from the access cycle
instead of the setup cycle was caught by gbk_tb_seq_s16 and
gbk_tb_mon_prbs_s16.

3.13 Sequencer
--------------

The reference model carries the sequencer of the interface datasheet,
section 15: START, the phase rules in their order, the settle inputs of
every phase as the status registers return them (the calibration settled
bits, the CDR's SETTLED bit, and the settled and tracking bits of the
adaptation loops), the enables and freeze bits it drives, the MLSE switch-on
commit, SEQ_STATUS, STATUS bits 1 and 2, the two interrupt causes and both
resets. The scoreboard compares every read, ``o_irq``, ``o_pi_code``, the
trim ports and every output symbol with the model in every cycle, so a drive
or a switch-on commit made a cycle early or late shows as a mismatch. The
tests also check the datasheet's values at the end of each sequence without
the model. They are listed below.

============================  ====================  ================================================
Test                          Build                 Content
============================  ====================  ================================================
gbk_tb_seq_s16                S=16                  Only the FFE phase runs, with ADAPT_FLOOR
                                                    written to 255, above the S-1 transitions of a
                                                    word, so its loops cannot settle. With
                                                    STOP_ON_TIMEOUT it stops in phase 4 with
                                                    TIMED_OUT[4], DONE clear, SEQ_TIMEOUT set and
                                                    ADAPT_CTRL left as the phase drove it (0x1E41:
                                                    EN set, FFE and level loops free, DFE and alpha
                                                    frozen), CAL_CTRL and CDR_CTRL at their reset
                                                    values. A START and an ADAPT_CTRL write while
                                                    busy have no effect. Going on, it ends in phase
                                                    6 with DONE, SEQ_TIMEOUT and SEQ_DONE. Then the
                                                    three calibration phases with timeouts of 200
                                                    cycles, which leave CDR_CTRL.EN set by the skew
                                                    phase, every phase skipped, the FFE phase
                                                    completing with ADAPT_FLOOR at 2, and the MLSE
                                                    phase alone, whose first cycle sets MODE.MLSE_EN
                                                    and commits the MODE group (MODE, ACT_MODE and
                                                    SET_ID read back). A SKIP bit set for the FFE
                                                    phase in force ends it with no status and
                                                    drives every adaptation freeze bit set and EN
                                                    clear (0x3F40), and a timeout lowered in the
                                                    phase ends it at once. The CDR phase from a
                                                    quarter UI away completes on the CDR's SETTLED
                                                    bit, and a CDR phase of 40 cycles times out and
                                                    stops. Four soft resets at random points of a
                                                    sequence with every phase, a START during the
                                                    reset and a read in the first cycle after it.
                                                    Four hard resets at random points, two with a
                                                    read held through the reset and two with a
                                                    START whose setup phase is in the first cycle
                                                    after it
gbk_tb_seq_nomlse_s16         S=16, HAS_MLSE=0      As above, where the MLSE phase is never run, so
                                                    no switch-on is made and FRZ_ALPHA stays driven
                                                    set
============================  ====================  ================================================

3.14 Bring-up
-------------

The bring-up tests take the link from reset to counted PRBS traffic with the
sequencer of the interface datasheet, section 15. Every register keeps its
reset value. Software writes SEQ_CTRL with START set and no skip bit, and
from then on only reads, so the tests run exactly the bring-up that the
datasheet's targets assume. They are classes of ``gbk_test_bringup_pkg`` on
the same testbench, so the scoreboard compares every symbol, trim code, PI
code, ``o_irq`` and register read with the reference model in every cycle.

The channel model runs the 20 dB pulse with the amplitude, noise and jitter
of the channel case (section 3.1), PRBS31Q data and the frequency offset of
+PPM. Each sub-ADC gets offset, gain and skew errors drawn from the seed
within +-6 LSB, +-6 % and +-2 ps, the start limits of section 3.8, or one of
the patterns of review row 4 (+PATTERN). The block's trim outputs and PI
code act on the channel model as in sections 3.8 and 3.10. Valid gaps start
in 2 % of the cycles and last up to three words.

The phase between the far end and the sampling clock is drawn from the seed
within +-0.35 UI and given to every sub-ADC as a common delay, because
PI_CODE keeps its reset value. The residuals take skew against interleave 0,
so the common delay drops out of them. The span keeps the CDR's optimum near
-0.1 UI within half a UI of the channel's symbol alignment, which the
testbench's own count relies on.

SEQ_STATUS is read every 8 cycles until BUSY clears, and from the skew
phase on, which enables the CDR, STATUS is read as well, for the cycle at
which LOCKED first reads 1. Each phase is timed to within 12 cycles, and
the lock time is counted from the last read before the skew phase, so it is
an upper bound. The checks are listed below.

==============  ==================================================================
Check           Pass condition
==============  ==================================================================
Sequence        Every phase completed within its reset timeout (phase 6 ends at
                once without the MLSE), none timed out, DONE set, and BUSY clear
                within the sum of the phase timeouts and 1,000 cycles
CDR lock        STATUS.3 reads 1 within 4,000 cycles of CDR_CTRL.EN
End state       STATUS reads done and locked, the calibration, CDR and
                adaptation enables are left set and the adaptation freeze bits
                clear (FRZ_ALPHA set without the MLSE), ACT_MODE.MLSE_EN is set
                in a build with the MLSE, IRQ_STATUS.SEQ_DONE is set and
                SEQ_TIMEOUT is clear
Traffic         No symbol error over +COUNT_WORDS output words in the words
                whose two neighbours are valid
PRBS checker    MON_STATUS.0 reads 1 within 200 reads after MON_CTRL.EN and
                PRBS_EN are written and still reads 1 at the end. Between a
                write of SNAPSHOT and CLEAR and a write of SNAPSHOT
                +COUNT_WORDS words later, MON_BITS, MON_BERR and MON_SERR equal
                the testbench's own count against the transmitted bits over the
                same output words (interface datasheet, section 14.4). In the
                build without the monitor only the testbench's count is taken
Phase error     The rms phase error against the optimum of the taps in force is
                below 1/64 UI in every window of 20,000 cycles, from the
                testbench's own lock detection to the end of the run, with no
                slip. The last window runs to its end before the test ends, and
                at least one window must be measured
Watchdog        +MAX_CYCLES
==============  ==================================================================

The phase error is measured with the helpers of the clock recovery tests
(section 3.10), on the channel's own sampling phase and not on the PI code.
The common phase of the sampling instants is the channel's common delay plus
the mean over the interleaves of the sub-ADC delay errors and their delay
codes, followed every 250 cycles. The optimum is the zero of the
Mueller-Muller balance of the FFE taps, cursor and DFE tap in force, read
over APB every 250 cycles, so it follows adaptation. The testbench's lock
detection starts when the first SEQ_STATUS read shows the skew phase, which
enables the CDR, and needs 256 cycles within 4/64 UI of the optimum. Each
window names the sequencer phases it spans.

A word next to a bubble is equalized with zeros in place of the missing
neighbour (interface datasheet, section 3.2), so its edge symbols can fail on
a clean channel. These words are counted by the checker and by the testbench
alike, and they are left out of the error count only.

The calibration residual runs use the same bring-up and take the residuals
of section 3.8 65,536 cycles after the first cycle in which CAL_CTRL.OFS_EN
is set, which is two cycles after the access phase of the START write
(interface datasheet, sections 15.1 and 15.2), whatever phase the sequencer
has reached by then. CAL_CTRL is read after START and must show OFS_EN set.
Each run fails above 0.25 LSB, 0.5 % or 0.2 ps rms.

Two corners of these runs cover review row 23. With +CORNER=long_run the
ADC is held at one level for +RUN_CYCLES (3,000) from the first STATUS read
that shows the CDR locked in the skew phase. With +CORNER=late_lock the far
end moves to 1,500 ppm, beyond the CDR's slew limit of 488 ppm, for the same
span from the first read that shows the skew phase, so the CDR cannot lock
before it ends. Besides the residual targets, the skew phase must not end
before two windows of at least 256 words have passed after the run and after
the earliest cycle at which the CDR can have locked (the lock read less 96
cycles), and no delay code may move within one such window of that cycle.
The late lock must be read after the end of the run.

The corner tests use the settings that the sequencer leaves. The runs of
one level start at 70, 15, 45, 85 and 95 % of a calibration window, placed
by the model's window position, and last three sub-windows and a guard plus
up to two windows. From one sub-window and a guard after the start to the
end no trim port moves, the delay codes included, and every residue reads
the same at both ends. The soft reset falls 50 to 450 cycles into the first
adaptation phase. SEQ_STATUS reads zero in it, no trim port moves during it,
the trims and residues read the same before and after it, and a new START
must then complete every phase with the CDR locked within 4,000 cycles. The
clip test holds one interleave at code 0 or 63 from before START. Its offset
and gain trims never move, its residues stay zero, no saturation bit is set,
and 65,536 cycles after the offset enable the other interleaves meet the
offset and gain targets.

The tests are listed below. The runs of ``make test`` are short. The runs
at 128 symbols and the other offsets are in ``dv/tests/bringup.txt``
(``make bringup``), and the calibration runs at 128 symbols in
``dv/tests/cal_residual.txt`` (``make cal-residual``), both outside ``make
ci``. None of their seeds was used to choose a setting.

====================================  ====================  ========  ====  ==================
Test                                  Build                 Offset    Seed  List
====================================  ====================  ========  ====  ==================
gbk_tb_bringup_s16_0ppm               S=16                  0 ppm     521   make test
gbk_tb_bringup_s16_p300               S=16                  +300      522   make test
gbk_tb_bringup_s16_m150               S=16                  -150      523   make test
gbk_tb_bringup_nomlse_s16_m210        S=16, HAS_MLSE=0      -210      524   make test
gbk_tb_bringup_nomon_s16_p150         S=16, HAS_MONITOR=0   +150      525   make test
gbk_tb_cal_reset_residual_s16_p300    S=16                  +300      526   make test
gbk_tb_cal_reset_long_run_s16         S=16                  -300      527   make test
gbk_tb_cal_reset_late_lock_s16        S=16                  +300      528   make test
gbk_tb_seq_long_run_s16               S=16                  +100      531   make test
gbk_tb_seq_soft_reset_s16             S=16                  -100      532   make test
gbk_tb_seq_clip_s16                   S=16                  0 ppm     533   make test
gbk_tb_bringup_s16_p150               S=16                  +150      551   make bringup
gbk_tb_bringup_s16_p210               S=16                  +210      552   make bringup
gbk_tb_bringup_s16_m210               S=16                  -210      553   make bringup
gbk_tb_bringup_s16_m300               S=16                  -300      554   make bringup
gbk_tb_bringup_s128_0ppm              S=128                 0 ppm     541   make bringup
gbk_tb_bringup_s128_p150              S=128                 +150      542   make bringup
gbk_tb_bringup_s128_m150              S=128                 -150      543   make bringup
gbk_tb_bringup_s128_p210              S=128                 +210      544   make bringup
gbk_tb_bringup_s128_m210              S=128                 -210      545   make bringup
gbk_tb_bringup_s128_p300              S=128                 +300      546   make bringup
gbk_tb_bringup_s128_m300              S=128                 -300      547   make bringup
gbk_tb_cal_reset_*_s128               S=128                 0, +-300  341   make cal-residual
                                                                      to
                                                                      352
gbk_tb_cal_reset_long_run_m300_s128   S=128                 -300      353   make cal-residual
gbk_tb_cal_reset_late_lock_p300_s128  S=128                 +300      354   make cal-residual
gbk_tb_cal_reset_late_lock_m300_s128  S=128                 -300      355   make cal-residual
====================================  ====================  ========  ====  ==================

The plusargs of these tests are listed below.

==================  ===========  ==================================================
Plusarg             Default      Meaning
==================  ===========  ==================================================
+PPM=<ppm>          0            Frequency offset of the channel
+PATTERN=<p>        random       Start errors, as in section 3.8
+COUNT_WORDS=<n>    2000         Output words counted after the sequence
+CAL_CYCLES=<n>     65536        Cycles from the offset enable to the residuals
+CORNER=<c>         long_run     long_run, soft_reset or clip in the corner tests;
                                 none, long_run or late_lock in the calibration
                                 residual runs, where none is the default
+RUN_CYCLES=<n>     3000         Length of the calibration residual runs' corner
==================  ===========  ==================================================

The figures below were measured through the runners of ``make test``,
``make cal-residual`` and ``make bringup``, on the calibration RTL with the
skew window rules and the registered trim outputs, and on the CDR and
adaptation RTL before their own changes of this release. They were entered
between commits ``afcaf00`` and ``6bb510f``. Every run was
bit-exact against the model, with no symbol, trim code, PI code, interrupt
or read mismatch.

The residuals of the calibration runs of ``make cal-residual``, 65,536
cycles after the offset enable, as entered at commit ``6bb510f``, are listed
below with the figure at START
in parentheses. The last column gives the phases that had completed and
those that had timed out by then. Every run was bit-exact against the
model, with no symbol, trim code, PI code or read mismatch.

=====================================  ============  ============  ============  ==========================
Run                                    Offset, LSB   Gain, %       Skew, ps      Phases at the snapshot
=====================================  ============  ============  ============  ==========================
gbk_tb_cal_reset_random_ppm0_s128      0.057 (3.33)  0.255 (3.33)  0.050 (1.16)  done 0 to 6
gbk_tb_cal_reset_random_p300_s128      0.058 (3.72)  0.307 (3.45)  0.075 (2.00)  done 0, 2 to 5; 1 timed out
gbk_tb_cal_reset_random_m300_s128      0.058 (3.66)  0.298 (3.38)  0.064 (1.28)  done 0 to 6
gbk_tb_cal_reset_random2_ppm0_s128     0.055 (3.23)  0.319 (3.51)  0.059 (1.26)  done 0 to 6
gbk_tb_cal_reset_random2_p300_s128     0.051 (3.48)  0.306 (3.48)  0.064 (1.73)  done 0, 2 to 5; 1 timed out
gbk_tb_cal_reset_random2_m300_s128     0.056 (3.13)  0.276 (3.71)  0.066 (1.28)  done 0 to 6
gbk_tb_cal_reset_skew_ppm0_s128        0.051 (3.52)  0.292 (3.76)  0.050 (2.29)  done 0 to 5
gbk_tb_cal_reset_skew_p300_s128        0.057 (3.54)  0.322 (3.38)  0.053 (2.13)  done 0 to 5
gbk_tb_cal_reset_skew_m300_s128        0.057 (3.42)  0.271 (3.60)  0.068 (2.40)  done 0 to 6
gbk_tb_cal_reset_gain_ppm0_s128        0.053 (3.74)  0.233 (1.41)  0.056 (1.49)  done 0 to 6
gbk_tb_cal_reset_gain_p300_s128        0.049 (3.51)  0.239 (1.41)  0.074 (1.54)  done 0 to 6
gbk_tb_cal_reset_gain_m300_s128        0.060 (3.34)  0.283 (1.41)  0.057 (1.71)  done 0, 2 to 6; 1 timed out
Target                                 0.25          0.5           0.2
=====================================  ============  ============  ============  ==========================

All twelve runs meet all three targets, on the RTL with the skew window
rules and the registered trim outputs. The gain phase times out in three
runs (SEQ_TIMEOUT[1] of 13,124 cycles), at +300 ppm twice and at -300 ppm
once, and the targets are still met. The skew reaches 0.050 to 0.075 ps
rms, the gain 0.233 to 0.322 % and the offset 0.049 to 0.060 LSB. The run
of ``make test`` at 16 symbols and +300 ppm
(gbk_tb_cal_reset_residual_s16_p300) ends at 0.038 LSB, 0.221 % and 0.044
ps rms.

The corner runs of review row 23 are listed below with their residuals 65,536
cycles after the offset enable, as entered at commit ``f032ac9``. Lock gives
the first STATUS read that showed the CDR locked, and Run the span of the
corner, both in cycles from reset. Move is the first cycle in which a delay
code moved, and Skew end the first read that showed the sequencer past the
skew phase, both counted from the later of the run's end and the lock read.
Every run was bit-exact against the model and passed.

====================================  =====  =====  =====  ======  ===============  =====  ========
Run                                   LSB    %      ps     Lock    Run              Move   Skew end
====================================  =====  =====  =====  ======  ===============  =====  ========
gbk_tb_cal_reset_long_run_s16         0.045  0.199  0.026  5,764   5,765-8,765      1,683  8,121
gbk_tb_cal_reset_late_lock_s16        0.052  0.264  0.050  14,257  10,545-13,545    2,692  15,544
gbk_tb_cal_reset_long_run_m300_s128   0.059  0.295  0.062  12,542  12,543-15,543    4,932  22,325
gbk_tb_cal_reset_late_lock_p300_s128  0.049  0.343  0.057  12,196  8,344-11,344     3,832  27,671
gbk_tb_cal_reset_late_lock_m300_s128  0.046  0.257  0.058  13,694  9,492-12,492     2,311  21,842
Target                                0.25   0.5    0.2
====================================  =====  =====  =====  ======  ===============  =====  ========

The phases of the bring-up runs, as entered at commit ``50c5dc7``, are listed
below in cycles, each to within 12 cycles. Total runs from START to DONE, and
Lock is the upper bound on the cycles from the CDR enable to the first read of
STATUS.3 set. Without the MLSE the last phase ends at once.

=================  ======  =====  ======  ===  ======  ======  ======  ======  =====
Run                Offset  Gain   Skew    CDR  FFE     DFE     MLSE    Total   Lock
=================  ======  =====  ======  ===  ======  ======  ======  ======  =====
s16_0ppm           1,650   1,638  9,147   0    7,694   7,707   7,701   35,537  141
s16_p300           1,668   4,356  10,767  0    7,704   7,699   7,707   39,901  658
s16_m150           1,650   4,356  14,946  0    7,691   7,701   7,702   44,046  527
nomlse_s16_m210    1,650   5,499  13,914  0    6,170   6,170   0       33,403  781
nomon_s16_p150     1,659   3,276  11,823  0    7,710   7,687   7,706   39,861  402
s16_p150           1,677   3,294  9,689   0    7,696   7,710   7,708   37,774  399
s16_p210           1,659   3,294  9,666   0    7,721   7,702   7,700   37,742  528
s16_m210           1,668   1,638  7,057   0    7,704   7,704   7,708   33,479  270
s16_m300           1,659   1,647  11,335  0    7,709   7,701   7,700   37,751  2,320
s128_0ppm          1,821   7,020  21,731  0    10,398  10,393  10,399  61,762  266
s128_p150          1,812   7,038  17,348  0    10,378  10,393  10,397  57,366  1,796
s128_m150          1,821   5,841  18,472  0    10,381  10,392  10,387  57,294  656
s128_p210          2,442   7,488  21,746  0    10,402  10,384  10,380  62,842  1,415
s128_m210          1,839   7,002  21,658  0    10,393  10,393  10,381  61,666  646
s128_p300          2,460   6,390  18,526  0    10,396  10,386  10,381  58,539  520
s128_m300          1,839   6,966  17,389  0    10,401  10,384  10,376  57,355  1,298
=================  ======  =====  ======  ===  ======  ======  ======  ======  =====

The state after the same runs is listed below: the offset (LSB), gain (%)
and skew (ps) residuals when BUSY cleared, the symbol errors of the PRBS
checker and of the testbench over the counted words, the symbol errors in
the counted words clear of bubbles, the phase error windows measured and
the worst of them with the phases it spans, and the result.

=================  =====  =====  =====  ========  ==============  =======  =========  =======  ======
Run                LSB    %      ps     Symbol    Clear words     Windows  Worst,     Worst    Result
                                        errors                             UI rms     phases
=================  =====  =====  =====  ========  ==============  =======  =========  =======  ======
s16_0ppm           0.057  0.29   0.056  6 / 6     0 in 61,696     2        1/157.6    5 to 6   Pass
s16_p300           0.048  0.29   0.065  2 / 2     0 in 61,856     2        1/139.3    5 to 6   Pass
s16_m150           0.054  0.26   0.043  2 / 2     0 in 61,952     3        1/122.0    4 to 6   Pass
nomlse_s16_m210    0.095  0.35   0.071  23 / 23   0 in 62,224     2        1/183.0    2 to 5   Pass
nomon_s16_p150     0.054  0.22   0.051  none / 8  0 in 61,264     2        1/150.3    2 to 5   Pass
s16_p150           0.076  0.47   0.055  7 / 7     0 in 61,568     2        1/168.6    2 to 5   Pass
s16_p210           0.056  0.37   0.060  6 / 6     0 in 61,184     2        1/162.5    2 to 5   Pass
s16_m210           0.039  0.30   0.048  6 / 6     0 in 61,472     2        1/166.9    2 to 5   Pass
s16_m300           0.050  0.24   0.048  9 / 9     0 in 61,120     2        1/166.4    5 to 6   Pass
s128_0ppm          0.053  0.32   0.056  18 / 18   0 in 1,966,848  4        1/86.9     2 to 5   Pass
s128_p150          0.048  0.29   0.066  31 / 31   0 in 1,967,744  4        1/92.9     4 to 6   Pass
s128_m150          0.061  0.27   0.058  33 / 33   0 in 1,965,440  4        1/87.4     4 to 6   Pass
s128_p210          0.058  0.28   0.051  26 / 26   0 in 1,967,488  4        1/78.2     2 to 5   Pass
s128_m210          0.055  0.30   0.057  29 / 29   0 in 1,969,408  4        1/74.3     2 to 5   Pass
s128_p300          0.054  0.29   0.055  18 / 18   0 in 1,982,208  4        1/64.8     4 to 6   Pass
s128_m300          0.056  0.31   0.066  25 / 25   0 in 1,968,384  4        1/68.4     4 to 6   Pass
=================  =====  =====  =====  ========  ==============  =======  =========  =======  ======

Every run passes, in all three builds and at both widths. Every phase
completes within its timeout, the CDR locks within 2,320 cycles of its
enable against the budget of 4,000, and every counted symbol error fell in a
word next to a bubble. The PRBS checker's three counters equal the
testbench's in every build with the monitor. Every phase error window is
below 1/64 UI rms. The worst windows at 128 symbols are those that span the
FFE, DFE and MLSE phases or the skew to DFE phases, where the adaptation
loops run at their acquisition steps, and the margin is smallest at +300
ppm (1/64.8 UI). The windows after the sequence stay between 1/77 and
1/143 UI at 128 symbols.

The corner tests of ``make test`` pass. In gbk_tb_seq_long_run_s16, as entered
at commit ``50c5dc7``, the five runs of one level last 2,717 to 8,819 cycles,
and no trim port, delay code or residue moves in them. SKEW_SETTLED read set
at the start of each run, read clear after it and was set again 11,226 to
14,948 cycles after its end. In gbk_tb_seq_soft_reset_s16 the soft reset falls
in the FFE phase, the trims and residues are kept, and the new START completes
every phase with STATUS.3 read set at most 396 cycles after the CDR enable. In
gbk_tb_seq_clip_s16 the other interleaves end at 0.062 LSB and 0.213 % rms
65,536 cycles after the offset enable. The skew and CDR phases time out there,
as the datasheet requires, because no window with a heavily clipped interleave
is accepted (section 10.3).

4. Coverage
===========

4.1 Line and branch coverage
----------------------------

Line and branch coverage is counted in Verilator, which runs the same
testbench and test list as ``make test`` (the simulator counts no coverage).
``make coverage`` builds each top and parameter set of ``dv/tests/tests.txt``
once, runs the tests through the runner of ``make test`` and merges the data
of every test that reaches ``$finish``. Points are merged by source location
in ``rtl/``, so a point reached in any instance, build or bench is covered.
Verilator counts a straight run of statements as one line point and each arm
of an ``if``, ``case`` or conditional operator as one branch point. It places
no point in a package or a continuous assignment, so the functions of the
``*_pkg.sv`` files are outside both figures.

The goal is 90 % of the line points and 90 % of the branch points, both
before and after the waivers below. A figure below the goal fails ``make
coverage``, and with it ``make ci``, unless ``dv/tests/known_issues.txt``
lists it with its reason (as ``coverage_line``, ``coverage_branch``,
``coverage_line_raw`` or ``coverage_branch_raw``), in which case it is
reported as a known issue. A build that fails, a failing test that is not a
known issue, and a passing test that left no data fail the target in every
case. The report also lists, for every test, the points that it alone
reaches, from the data of each test.

A point that no test hit may be waived in ``dv/coverage_waivers.txt`` by a
line range and a reason that holds for every point in the range. The report
gives both figures with and without the waivers, and names a waiver that no
longer matches an unhit point as stale. The reasons in use are listed below.

=========================  ==========================================================
Reason                     Points
=========================  ==========================================================
Return in a function       An ``if`` arm or ``case`` item of a function that ends in
                           ``return``. Verilator 5.052 places its count after the
                           jump, so it reads zero whether or not it ran.
Constant function          A function called only at elaboration, to size or check
                           the build
Assertion-only code        Logic that feeds an assertion and nothing else, and
                           property declarations, which Verilator 5.052 counts as
                           a block that never runs
Unreachable default        The ``default`` of a ``case`` over an enumerated value
                           whose every value has its own item
=========================  ==========================================================

Points that a test could reach but none does, such as the saturation of a
counter after 2^24 cycles, are not waived and count as misses.

The tests that ``make coverage`` leaves out, which ``make test`` still runs,
are listed in section 6.3 with their reasons.

The figures of the last full run of ``make coverage`` are listed below. It
ran as the coverage stage of ``make ci`` in a clean clone of commit
``05e3304``. All 133 tests run in Verilator passed and left their data, and
all 79 cover-point bins were hit. Both figures before waivers reach the
goal, so neither is listed as a known issue.

=========  ============  ===============  ====
Figure     With waivers  Without waivers  Goal
=========  ============  ===============  ====
Lines      99.0 %        90.1 %           90 %
Branches   96.7 %        95.2 %           90 %
=========  ============  ===============  ====

The report of that run names four waivers as stale, those of
``rtl/gbk_adapt.sv`` lines 317 to 319, ``rtl/gbk_coef.sv`` line 413,
``rtl/gbk_cdr_detect.sv`` lines 388 to 398 and ``rtl/gbk_top.sv`` lines 544
and 545. The constructs that they describe now stand at other lines (335 to
337, 417, 420 and 550 to 551), where their points count as misses in the
figures with waivers. The figures without waivers do not depend on the
waivers.

4.2 Cover points of the main path
---------------------------------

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

4.3 Cover points of the loops
-----------------------------

The corner cases of the calibration, CDR and adaptation are covered by
``gbk_corner_coverage`` in ``gbk_test_cover_pkg``, which the testbench top
starts in every test from an initial block of its own, so it draws nothing
from the test's random state. It samples the ports and the completed APB
accesses only. Register values are followed from the writes and from the
data of reads, so enables that the sequencer sets are seen once software
reads them. A word's transitions are counted on the two top bits of its ADC
codes, in symbol order. The drift of the PI code before a wrap is converted
to a frequency offset with ``f = -ppm * 1e-6 * S * 2^24`` (section 11.4 of
the Grosbeak-RXDSP Interface Datasheet).

The cover points are listed below. For each bin the table names one test
that hit it in the run of ``make coverage`` entered at commit ``1f8d326``,
with the number of tests that hit it in parentheses.

================  ============  ============================================  ============================================
Covergroup        Cover point   Bins                                          Hit by
================  ============  ============================================  ============================================
cg_pi_wrap        cp_drift      A wrap of ``o_pi_code`` after 1,024 cycles    minus_300 in gbk_tb_cdr_track_s16 (6)
                                that drifted at -300 and at +300 ppm, within  plus_300 in gbk_tb_cdr_track_s16 (6)
                                50 ppm
cg_pi_wrap        cp_direction  Wraps from 127 to 0 and from 0 to 127         down in gbk_tb_cdr_track_s16 (14)
                                                                              up in gbk_tb_cdr_track_s16 (13)
cg_level_run      cp_loop       A run of words below the sub-window floor     adaptation in gbk_tb_seq_s16 (6)
                                (CAL_FLOOR) for a sub-window with a           calibration in gbk_tb_ownership_s16 (3)
                                calibration loop enabled, and a run below
                                ADAPT_FLOOR for 2^N_LOG2 words with
                                adaptation enabled
cg_coef_traffic   cp_target     A write of each group's shadow and of COMMIT  alpha in gbk_tb_smoke (90)
                                completing with ``i_adc_valid`` and           commit in gbk_tb_smoke (95)
                                ``o_sym_valid`` high                          dfe in gbk_tb_smoke (90)
                                                                              ffe in gbk_tb_smoke (100)
                                                                              mode in gbk_tb_smoke (92)
                                                                              slicer in gbk_tb_smoke (96)
cg_coef_traffic   cp_adapting   Such a write with ADAPT_CTRL.EN set           adapting in gbk_tb_adapt_commit_s16 (4)
cg_clip_one       cp_side       A valid word with codes of 0, of 63, or of    both in gbk_tb_smoke (35)
                                both on exactly one interleave                high in gbk_tb_smoke (104)
                                                                              low in gbk_tb_smoke (104)
cg_clip_one       cp_position   That interleave first, last or in between     first in gbk_tb_smoke (101)
                                                                              last in gbk_tb_smoke (99)
                                                                              middle in gbk_tb_smoke (104)
cg_soft_adapt     cp_ffe        CTRL.SOFT_RESET set with ADAPT_CTRL.EN set,   ffe_adapting in gbk_tb_adapt_random_s16_2 (4)
                                with FRZ_FFE set and clear                    ffe_frozen in gbk_tb_adapt_random_s16_2 (2)
================  ============  ============================================  ============================================

5. Planted faults
=================

5.1 Table and draws
-------------------

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault in the RTL and
the test that must catch it. ``make mutants`` plants every row in its own
copy of ``rtl/`` and runs the named test on the copy. The row is killed when
the test fails, the cycle watchdog included. A build error, a wall-clock
timeout and a line that no longer reads as drawn are no kill, and a named test
that fails on the clean RTL fails the target without running its rows. At
most two rows may carry a waiver, and each waiver gives its reason in the
table.

Rows are drawn by ``dv/mutants/draw.py`` and never picked by hand. It takes
lines with ``shuf`` from a random source seeded by the round and the unit,
half of them from control logic and half from data, and gives each line one
fault from a fixed list of operators, in turn. The operators are listed
below.

==============  ==============================================================
Operator        Fault
==============  ==============================================================
addsub          The first ``+`` becomes ``-``, or the reverse
cond            The condition of an ``if`` is inverted
const           A decimal constant moves by one
cmp             A comparison is turned round (``==`` and ``!=``, ``<`` and
                ``>=``, ``>`` and ``<=``)
dropterm        One operand of a ``&``, ``|`` or ``^`` is dropped
hold            A register keeps its value in place of its next value
swap            The two arms of a conditional operator change places
invert          A ``~`` or ``!`` is dropped
==============  ==============================================================

The table is committed before any of its rows runs. A row leaves it only if
it no longer builds or its line is gone, and later rounds only add rows. The
rounds are listed below. A round after the first names its file groups and
its line filter in a comment line of the table, so that it can be drawn
again from the same RTL.

=====  ====  ============================================  ================================================
Round  Rows  Lines                                         Units
=====  ====  ============================================  ================================================
1      27    Every statement line, 30 rows shared out      Every unit. m19 and m20, in the blind skew form,
             by code lines, six operators                  left the table with their lines, and m25 when
                                                           the adaptation age counter lost its reset
r2     16    Lines that add, shift, multiply, compare,     Alignment, correction, FFE, DFE, MLSE, symbol
             select or invert, two a unit, eight           output, monitor statistics and PRBS checker
             operators
r3     12    Lines changed in this release, two a group    CDR frequency detector and detector, adaptation,
                                                           skew, calibration, register file
r4     2     Every statement line                          Sequencer, in which no line changed
=====  ====  ============================================  ================================================

The operators swap and invert were added for round r2, at the end of the
list, so that the first round still draws the same rows. Round r3 takes the
lines added or changed since the start of this release's changes, and leaves
out the CDR loop filter and the MLSE, whose timing was still being changed
when it was drawn. In round r2 the
arithmetic filter leaves few lines in some units (two in the alignment, three
in the correction and the DFE, four in the symbol output), because most of
their arithmetic sits in functions of a package or spans several lines.

5.2 Results
-----------

``make mutants`` runs the table with the RTL's assertions in place, as every
test runs. ``make mutants-tb`` runs it again with ``SYNTHESIS`` defined in
the copies and in the clean baseline, which leaves out every assertion block
of the RTL, so that a kill there comes from the scoreboard, the model
comparison or the testbench's own checks. ``make mutants-tb`` is not part of
``make ci``. The results by unit are listed below.

The first failure of a killed row may be an assertion of the RTL or a
check of the testbench. Rounds 1 and r2 ran whole on the RTL before this
release's last changes, and their results by unit, as entered at commit
``8623660``, are listed below.

==================  ====  ======  ==================  ===========================
Unit                Rows  Killed  First failure in    Killed with the RTL's
                                  an RTL assertion    assertions left out
==================  ====  ======  ==================  ===========================
Sample alignment    3     3       1                   3
Correction          4     4       2                   4
FFE                 4     4       4                   4
DFE                 4     4       4                   4
MLSE                4     4       1                   4
Symbol output       3     3       1                   3
Coefficient bank    2     2       2                   2
Register file       6     6       4                   6
Offset and gain     1     1       0                   1
Skew                1     1       0                   1
CDR                 2     2       1                   2
Adaptation          1     1       0                   1
Link monitor        7     7       3                   7
Sequencer           1     1       0                   1
Total               43    43      23                  43
==================  ====  ======  ==================  ===========================

Every unit has at least one row that the testbench kills on its own. The
rows of rounds r3 and r4 are listed below with the tests that kill them. They
ran with the whole table on the release RTL (``make mutants``, commit
``d37f0fa``): 54 of the 56 rows are killed and m52 and m54 survive, the two
waived rows of the table. With the RTL's assertions left out (``make
mutants-tb``) 52 are killed, because m15 and m16 (register address decode)
are caught only by the register file's own check of every address. The rows
whose named test was removed with the blind skew form now name the tests
that kill them, m14 follows its moved line, and m10 left the table with its
line.

=====  ================  ======================================  ==================================
Row    Unit              Fault                                   Test, result
=====  ================  ======================================  ==================================
m47    CDR               Eye count less the ambiguous symbols    gbk_tb_cdr_acquire_s16, killed
m48    CDR               Normalizing shift held                  gbk_tb_cdr_acquire_s16, killed
m49    CDR               Tap multiple 8 taken as 16              gbk_tb_cdr_track_s16, killed
m50    CDR               Detector term valid held                gbk_tb_cdr_track_s16, killed
m51    Adaptation        Age counter loaded with 2               gbk_tb_adapt_random_s16_1, killed
m52    Adaptation        Restart on loss of lock dropped         gbk_tb_adapt_cdr_unlocked_s16,
                                                                 survives, waived
m53    Skew              Below-bound flag held at its clear      gbk_tb_seq_long_run_s16, killed
m54    Skew              Clip counter held at its clear          gbk_tb_seq_clip_s16, survives,
                                                                 waived
m55    Offset and gain   Residue pending valids held             gbk_tb_cal_handback_s16, killed
m56    Offset and gain   Residue pending index held              gbk_tb_cal_handback_s16, killed
m57    Register file     Configuration select compared unequal   gbk_tb_regs_s16, killed
m58    Register file     PREADY held at its clear                gbk_tb_reset_hard, killed
m59    Sequencer         Reset condition inverted                gbk_tb_seq_s16, killed
m60    Sequencer         Acquired flag held                      gbk_tb_seq_s16, killed
=====  ================  ======================================  ==================================

m52 survived gbk_tb_adapt_cdr_unlocked_s16, gbk_tb_adapt_cdr_hold_s16 and
gbk_tb_cal_skew_lock_loss_s16, because no test loses lock in the middle of a
burst and then compares the held code after relock. m54 survived
gbk_tb_seq_clip_s16 and gbk_tb_cal_skew_lock_loss_s16. The clip count
restarts at every window close, and the first skew window after a hard reset
cannot be accepted, so its reset value is not seen; this is by reading and
was not proved by a tool.

Mutant m45 (the carry of a bit-error group subtracted) survived
``gbk_tb_mon_prbs_gaps_s16``, in which no word has two bit errors in one
group of the PRBS checker's counter, so the carry of that group is always
zero. Its row names ``gbk_tb_mon_resync_s16``, whose noise bursts give such
words. That test kills it, and kills it with the RTL's assertions left out.


6. Continuous integration
=========================

6.1 Stages
----------

``.ci/run`` installs what the run needs, checks the tools with ``make
check-tools`` and runs ``make ci``. The stages of ``make ci`` run in the
order of the table below. Each stage runs even when an earlier one failed,
and any failure fails the run. The proofs and the whole of ``make coverage``
start in the background as soon as ``make ci`` starts, and the formal and
coverage stages wait for them. ``make coverage`` builds its Verilator models
on every core, the 128-symbol builds first, and then runs its tests on every
core, beside lint, the elaboration check, the tests and the mutants. Each
stage's time is written to ``build/ci/times.txt``, and ``make coverage``
prints the time of its builds. The test runner logs the wall-clock and
processor time of every run, and starts the longest runs first, so that no
long run starts last and sets the length of the stage.

The stage times of two runs of ``make ci`` are listed below. In the
earlier run, on a commit before this arrangement, the Verilator builds ran
in the background on half the cores and the coverage tests waited for the
mutants. The later run, on commit ``05e3304`` with this arrangement, shared
the machine with other jobs at a load average of 30 to 70 on the eight
cores for most of its length.

===============  ==========================  =====================  =====================
Stage            Work                        Before this            Commit 05e3304
                                             arrangement
===============  ==========================  =====================  =====================
lint             Verilator and slang on      181 s                  1,787 s
                 four builds, side by side
elab             Synthesis tool's checks on  3 s                    12 s
                 four builds, side by side
test             The tests of                549 s                  541 s
                 ``dv/tests/tests.txt``
mutants          Every row of the table and  335 s                  243 s
                 one baseline run of each
                 named test
formal           Eight proofs side by side   71 s, in the           601 s, in the
                                             background             background, failed
coverage         Verilator builds, then the  Builds 1,941 s in the  Builds 3,544 s and
                 tests of section 6.3        background, tests      tests 194 s, all in
                                             244 s after them       the background
Total                                        2,185 s                3,742 s
===============  ==========================  =====================  =====================

The run on ``05e3304`` failed only in the formal stage, where the proofs
``coef_swap`` and ``adapt_m25`` were stopped by the timeout of 600 s. Both
passed in 24 s and 40 s when ``make formal`` ran the eight proofs again on
the same sources, two at a time, on a machine nearly idle.

The other jobs set the length of that run, so its total says little about
an idle machine. The processor time of each stage is listed below. It is
taken from the logs of the test runners and, for lint and the builds, from
the processor time of their processes in that run, and for the proofs from
the later ``make formal``.

=====================  ==============
Stage                  Processor time
=====================  ==============
lint                   483 s
elab                   7 s
test                   2,272 s
mutants                1,078 s
formal                 112 s
Verilator builds       5,450 s
Coverage tests         1,024 s
=====================  ==============

The stages take 10,426 s, or 1,303 s on eight cores kept busy throughout.
The longest chain (the 128-symbol build with the MLSE, whose Verilator step
takes 303 s on one core, then its tests) is far shorter than that, so ``make
ci`` is expected to take about 22 minutes on an idle machine of eight cores.
It has not been run on one. Processor times measured under load are likely
to be above those of an idle machine.

The Verilator builds of the top-level testbench are listed below as
``make vlt-test`` ran them on a machine shared with other jobs (a load of 25
to 50 on eight cores). Verilator itself runs on one core for most of its
time. The files of code that runs once (the coverage points and the random
initial values) are compiled without optimisation, yet a 4.6 MB file of that
kind took as long as one of the optimised files of the same size, about 18 s.

=======================  =============  ==============  =======================
Build                    Verilator      C++ output      Whole build
=======================  =============  ==============  =======================
128 symbols, MLSE,       264 s          200 MB in 530   2,088 s processor,
monitor                                 files           51 min with 4 jobs
16 symbols, MLSE,        37 s           52 MB in 386    not timed
monitor                                 files
=======================  =============  ==============  =======================

6.2 Runs outside make ci
------------------------

The long measurements of the README (section 5) run outside ``make ci``.
Two runs were moved there from ``dv/tests/tests.txt`` for this release,
because each runs 2.2 million cycles on one core, over 300 s with other jobs
on the cores, and so sets the length of ``make test`` and can meet its
timeout. They are listed below with the runs of ``make ci`` that keep their
checks.

====================================  ===================  ===================================================
Run                                   Now in               Check kept in make ci by
====================================  ===================  ===================================================
gbk_tb_cal_skew_dd_ppm_p300_s16       make cal-residual    ``gbk_tb_cal_skew_dd_p300_short_s16`` (the
                                                           decision-directed update with the CDR locked at
                                                           +300 ppm) and ``gbk_tb_cal_reset_residual_s16_p300``
                                                           (residuals 65,536 cycles after the offset enable)
gbk_tb_cal_skew_dd_ppm_m300_s16       make cal-residual    The same two runs, which reach the same update
====================================  ===================  ===================================================

Both were already left out of ``make coverage``. Of all the points that they
reach, only the decision-directed update with the CDR locked and the FFE
adapting was reached by no other test, and
``gbk_tb_cal_skew_dd_p300_short_s16`` was added to reach it in about 80,000
cycles, so they add no coverage. ``gbk_tb_adapt_cdr_hold_s128`` also runs
for minutes, but it stays in ``make test`` as the one check at 128 symbols of
the CDR's phase error with every adaptation loop running, and the runner
starts it first.

6.3 Runs left out in Verilator
------------------------------

``make coverage`` runs the tests of ``dv/tests/tests.txt`` in Verilator, less
the tests of ``VLT_SKIP`` in ``dv/verilator.mk``, which ``make test`` still
runs in the simulator. A test is left out only when it adds no point to the
figures of a run of every test (``make coverage VLT_SKIP=``, whose report
lists the points that each test alone reaches). The tests left out are
listed below.

==================================  ============================================================
Test                                Reason
==================================  ============================================================
gbk_tb_adapt_cdr_hold_s128          A long run at 128 symbols, with a watchdog of 200,000 cycles.
                                    It was left out while it was a listed known issue, when a
                                    failing test left no data, and whether it adds a point has
                                    not been measured since. ``gbk_tb_adapt_cdr_hold_s16`` runs
                                    in its place.
gbk_dfe_s8, gbk_dfe_s128            The DFE bench at 8 and 128 symbols. In Verilator runs of the
                                    three DFE bench tests on this release's RTL, each reached the
                                    same 33 points of 33, so the bench at 16 symbols reaches every
                                    point of the other two, and two Verilator builds are saved.
==================================  ============================================================

7. Planned tests
================

7.1 Cases not yet run at the top level
--------------------------------------

The bring-up from reset by the sequencer is run by the tests of section
3.14. The bring-up cases that are run only in part, or not at all, are
listed below.

==================================  ==============================================================
Case                                State
==================================  ==============================================================
Bring-up from a soft reset          gbk_tb_seq_soft_reset_s16 (section 3.14) places a soft reset
                                    in the first adaptation phase and checks the new sequence,
                                    the CDR lock within 4,000 cycles and the kept trims, but it
                                    counts no traffic after that sequence
A second START after DONE           gbk_tb_seq_s16 (section 3.13) starts sequences of a few
                                    phases after DONE. No test repeats a whole bring-up after
                                    DONE
Bring-up with the precoder          Not written yet
==================================  ==============================================================
