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
                            cycles before (11, or 18 with the MLSE slot)
Words delivered             Count of delivered words equals the count predicted from
                            the offered words and the resets
Slices of the input         With a unit main tap, no DFE tap, level midpoints and no
                            precoder, each symbol is the Gray code of the slice of
                            the sample offered LATENCY cycles before
Datasheet values            Reset values, unmapped addresses, clamped fields and
                            read-only registers, in the register test
Access after soft reset     The access that a test queues behind the CTRL write
                            ending a soft reset is set up in the first cycle with
                            soft reset out of force, as the latency checker follows it
Watchdog                    The test fails after a bounded number of cycles
==========================  ==========================================================

The latency checker follows CTRL.SOFT_RESET from the APB writes it observes,
with the delay of the Grosbeak-RXDSP Interface Datasheet, section 5.2, and
``i_rst_n`` from the port, so it does not rely on the design or the model for
the reset windows. Assertions in the top check that ``o_sym_data`` is zero
while ``o_sym_valid`` is low, that an output word had a valid input word
LATENCY cycles before, and the PREADY rules. Assertions in the APB interface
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
simulation time, so fewer and shorter runs use it.

The runs that are too long for ``make test`` have make targets of their own,
outside ``make ci`` (section 6.2). They run lists in the format of
``dv/tests/tests.txt`` through the same runner, every run of a list goes
ahead, and a target fails if any of its runs fails. The lists are given in
the table below.

======================  ================================  ===========================================
Target                  List                              Runs
======================  ================================  ===========================================
make cdr-acquire        ``dv/tests/cdr_acquire.txt``      The acquisitions at 128 symbols beyond
                                                          those of ``make test`` (section 3.10)
make cdr-lock-hold      ``dv/tests/cdr_lock_hold.txt``    Lock held for 200,000 cycles at +300 and
                                                          -300 ppm, 128 symbols (section 3.10)
make adapt-cdr-hold     ``dv/tests/adapt_cdr_hold.txt``   Locked CDR through the adaptation phase
                                                          starts, a soft reset and a forced loss of
                                                          lock, at 16 and 128 symbols (section 3.11)
make cal-residual       ``dv/tests/cal_residual.txt``     Calibration residuals at 128 symbols, from
                                                          reset by the sequencer (section 3.14) and
                                                          with the loops enabled by hand, and the
                                                          decision-directed skew over 2.2 million
                                                          cycles at 16 symbols (section 3.8)
make bringup            ``dv/tests/bringup.txt``          Bring-up from reset by the sequencer at 128
                                                          symbols, and the offsets at 16 symbols
                                                          that ``make test`` leaves out (section 3.14)
======================  ================================  ===========================================

This plan states what each test and run checks and what it must meet to
pass. The measured figures are given in the README, section 4, each with the
make target and the commit of its run.

3. Tests
========

Every test below passes by the rule of section 1.3, and in addition only if
it meets the criteria given for it here. A figure that a test prints beside
its criteria is reported and is not a pass criterion unless this plan says
so.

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
gbk_tb_reset_apb_s16            S=16                    Hard reset against a held write, abandoned
                                                        setup phases, back-to-back transfers to one
                                                        register and a random mix of them, as
                                                        described below
gbk_tb_reset_apb_s16_2          S=16                    As above, another seed
gbk_tb_reset_apb_s128           S=128                   As above, at the product width
gbk_tb_reset_link_s16           S=16                    Soft reset of a locked link, and soft reset
                                                        at offsets from four events, as described
                                                        below
gbk_tb_reset_link_nomlse        S=16, HAS_MLSE=0        As above, without the MLSE
gbk_tb_reset_link_nomon         S=16, HAS_MONITOR=0     As above, without the monitor
==============================  ======================  ============================================

The APB reset test holds a write with a hard reset placed cycle by cycle from
the write's setup cycle. The reset starts in the setup cycle or in the access
phase and lasts 1 to 4 cycles, and in two of the four placements a second
reset of 1 to 3 cycles falls in the cycle in which the held access would have
completed. Each placement is run on CAL_FLOOR, on the shadow LEVELS and on
COMMIT, with the contents and the active set first moved away from their reset
values. The write must complete in the second cycle after the last reset
cycle, without PSLVERR, and a read of every register involved must then show
the write merged into the reset contents. After the held COMMIT, SET_ID must
read 1 and the active set its reset values. A setup phase that the master
abandons by dropping PSEL must change nothing. Pairs of transfers to one
register follow with no idle cycle between them (write and write, write and
read, read and write, shadow write and COMMIT, COMMIT and an ACT\_ read,
COMMIT and SET_ID), and then random mixes of 40 transfers on the test's seed,
with a held write every fourth mix. Every read is compared with a mirror of
the registers kept by the test from the datasheet's rules, in which a commit
reaches SET_ID and the ACT\_ registers for reads whose setup phase is two or
more cycles after it.

The link test locks the CDR on the 20 dB channel at 0 ppm, with the amplitude
2 dB below the case file's so that the channel raises no CLIP, and the levels
and DFE tap scaled to match. It then runs the monitor, adaptation and the
offset, gain and skew loops with windows of 256 words, with every interrupt
cause enabled. Three soft resets of the locked link follow. IRQ_STATUS is read
back to back through the entry, during the soft reset, through the exit and
until the CDR has locked again, and must read zero throughout. It must still
read zero 128 cycles after the relock, except for LOL if the model's CDR has
lost lock again in that time. A soft reset restarts acquisition with the
frequency detector's running means at zero, so its first cross products are at
full scale and leave the frequency accumulator far from the offset. The lock
detector can set LOCKED while the accumulator is still returning, and a later
window can fail. By the interface datasheet, sections 11.5 and 14.5, that is a
loss of lock, because the seen-lock flag was set by the relock. From LATENCY +
4 cycles after the first cycle in force, ``o_trim_*`` and ``o_pi_code`` must
hold still, and PI_CODE must read the same at two points of the soft reset.
TRIM and RES of every few interleaves are read early in a calibration window
before the soft reset, so that no update pass falls between, and must read the
same twice in the soft reset and once after its release. The ACT\_ registers
are held to the same rule whenever SET_ID reads the same at both reads, which
shows that no adaptation write came between them. Soft resets are then placed
so that the first cycle in force is 3 cycles before to 3 cycles after four
events: an adaptation update, the close of a calibration window (which the
skew estimator closes in the same cycle), the trim update of interleave 0 five
cycles after the close, and a commit. The event cycles are taken from the
model. Before each commit the shadows are loaded from the active set, so that
the commit writes back what adaptation has reached and the link stays locked.
Because the commit and the CTRL write cannot complete less than two cycles
apart, offsets +2 and +3 from a commit cannot be placed and are left out. Each
offset must be reached within 20 tries. IRQ_STATUS.LOL is cleared before each
placement, and the model's LOCKED is watched from then to the entry. A
placement at which the model's CDR loses lock before the soft reset is in
force is not counted and is tried again, and the log gives the number of such
tries. The soft reset is released with a read in the first cycle out of it,
and IRQ_STATUS.LOL must read clear through the entry, the soft reset and the
exit, until the CDR has locked again.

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

``make formal`` runs the proofs of ``FORMAL_PROOFS``, each in its own work
folder and all at once, and prints one line per proof. A proof passes only
when its tool exits with 0 and leaves a PASS verdict in its work folder. An
undecided proof, an error, a missing verdict or a run longer than
``FORMAL_TIMEOUT`` (600 s) fails the target. Every proof is unbounded except
dfe_bmc. The RTL is read with ``SYNTHESIS`` defined, so its own assertion
blocks are left out. The proofs are listed in the table below.

===========  ===================  ===================  ====================  ==========================================
Proof        Unit, build          Engine               Bound or induction    Statement
===========  ===================  ===================  ====================  ==========================================
coef_swap    gbk_coef, S=8,       SymbiYosys, smtbmc   k-induction, depth    The active set after a cycle is the
             HAS_MLSE=0           with Yices           14, closes at 10      previous one with the adaptation update's
                                                                             groups and then the commit's groups
                                                                             applied, so a commit wins on the groups
                                                                             it names. SET_ID advances by one in every
                                                                             cycle that applies a commit or an update.
                                                                             A hard reset gives the reset set and
                                                                             SET_ID 0. The FFE, DFE and symbol-output
                                                                             delay lines hand every word the set
                                                                             identifier, taps, cursor, speculative
                                                                             thresholds, precoder and MLSE enables of
                                                                             the set active when the word was offered
dfe_eqy      gbk_dfe, S=8         eqy, SAT strategy    Combinational, the    The slicers, look-ahead and resolve, with
                                                       whole word as one     every register opened into a port pair
                                                       partition             and joined again, equal the serial
                                                                             recursion of ``gbk_dfe_word`` for every
                                                                             word, set and carry
dfe_bmc      gbk_dfe, S=8         SymbiYosys, smtbmc   Bounded, 24 cycles    ``gbk_dfe`` and the serial-recursion DFE
                                  with Yices                                 ``gbk_dfe_serial`` of the same latency
                                                                             give the same valid and decisions in
                                                                             every cycle after the first hard reset,
                                                                             for every input sequence, soft and hard
                                                                             resets and bubbles included
dfe_prove    gbk_dfe, S=8         SymbiYosys, smtbmc   k-induction, depth    The same as dfe_bmc without a bound. The
                                  with Yices           8, closes at 4        two carries are also asserted equal,
                                                                             which gives the induction its invariant
                                                                             across bubbles
cdr_step     gbk_cdr, S=8         SymbiYosys, smtbmc   k-induction, depth    In every enabled cycle ``o_pi_code``
                                  with Yices           4, one-step           moves by at most ``max(1, S/16)`` codes
                                                       inductive             (one at this width), modulo 128, and the
                                                                             first update after an enable or a soft
                                                                             reset does not move it. PI_CODE behaves
                                                                             as the register file drives it, and
                                                                             every other input is free
adapt_m25    gbk_adapt, S=16,     Yosys equivalence    Induction             ``gbk_adapt`` equals a copy whose nine
             HAS_MLSE=1           (``equiv_simple``,   (unbounded), from     reads of the age counter ``age_r`` are
                                  ``equiv_induct``)    any common state      masked by ``busy_r``, in every register
                                                                             and output. The counter has no reset, and
                                                                             the proof shows that its start value is
                                                                             not seen after the first cycle that
                                                                             follows a reset (mutant m25, section 5)
adapt_gap    gbk_adapt, S=16,     SymbiYosys, smtbmc   k-induction, depth    At the ports of ``gbk_adapt_gear``, no
             HAS_MLSE=1           with Yices           24, closes at 4       loop has counted updates in two
                                                                             consecutive cycles, and the block sums
                                                                             and freeze bits do not change in the
                                                                             cycle of a counted update. Every input
                                                                             is free, with a hard reset in the first
                                                                             cycle, and neither property is
                                                                             qualified by a reset
mon_count    gbk_mon, S=16, the   SymbiYosys, smtbmc   k-induction, depth 4  Every PRBS counter, histogram bin, window
             PRBS checker's       with Yices                                 sum and MON_MSE takes its old value plus
             smallest width                                                  the word's count, or its maximum where
                                                                             that sum passes it, and MON_SAT's cause
                                                                             is raised in that case. The window count
                                                                             stays below 2^15
skew_m54     gbk_cal_skew, S=8    SymbiYosys, smtbmc   k-induction, depth    Two copies of ``gbk_cal_skew``, the
                                  with Boolector       3, one-step           original and one whose clip unit carries
                                                       inductive             mutant m54 (the clip count held in hard
                                                                             reset), on the same free inputs with a
                                                                             hard reset in the first cycle: every
                                                                             output is equal in every cycle, every
                                                                             register is equal but the clip counts and
                                                                             the heavy flags, and ``locked_all_r`` is
                                                                             clear wherever those differ, so no window
                                                                             is accepted on a held count
cal_pass     gbk_cal_og, S=16     SymbiYosys, smtbmc   k-induction, depth 4  In an update pass the read slot takes
                                  with Yices                                 the interleave after that of the read
                                                                             stage, and the read stage holds the one
                                                                             after that of the scale stage, which the
                                                                             accumulators write. An update therefore
                                                                             never meets the interleave that its
                                                                             read-ahead register loads for the next
                                                                             slot, and ``gbk_cal_acc`` has no bypass
                                                                             for that case. Every input is free
===========  ===================  ===================  ====================  ==========================================

The scripts of adapt_m25 and skew_m54 stop with an error, which fails the
proof, when the RTL no longer matches what they were written for: a count
of reads of ``age_r`` other than nine, or a line of row m54 that no longer
reads as in the mutant table. The register list of skew_m54 is taken from
the RTL at each run, so a register added to ``gbk_cal_skew`` is checked
without a change to the proof.

3.8 Calibration
---------------

The calibration tests drive the channel model with the 20 dB pulse, the
coefficient case of the channel test and a static error per sub-ADC, and let
the block's own trim outputs act on the channel model four cycles later. The
reference model carries the window, the offset and gain estimators and the
skew estimator of the Grosbeak-RXDSP Interface Datasheet, sections 9 and 10,
so the per-cycle trim check and the symbol check of section 1.3 compare
every trim code and, through the corrected samples, every residue with the
model. The scoreboard also compares every TRIM, RES and CAL_STATUS read.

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
patterns of the design review (Grosbeak-RXDSP Design Review, row 4)
replace them in part: interleave 0 at +2 ps and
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
                                the word and n-2 drawn from the seed. In the
                                block-edge tests, interleaves 0 to 3 and ``I-1``
                                and n-5 drawn from the seed
+CAL_BOUND=<hex>   reset        CAL_BOUND word of the block-edge tests
+LOOP=<loop>       offset       Loop of the settle test, offset or gain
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
gbk_tb_cal_settled_edge_s16         S=16                    Sub-ADCs without skew, windows of 2^10, the
                                                            CDR locked at 0 ppm and all three loops
                                                            settled. Each enable in turn is cleared by a
                                                            write followed by a CAL_STATUS read set up
                                                            in the next cycle, the first with the enable
                                                            clear, and a soft reset is set with a read
                                                            set up in its first cycle. The settled bits
                                                            must read set there and clear in the next
                                                            read (Grosbeak-RXDSP Interface Datasheet,
                                                            sections 9.7 and 10.6), and the transfers
                                                            must complete in their planned cycles
gbk_tb_cal_settle_ofs_s128          S=128                   Offset loop alone. The sum of interleave 7
                                                            leaves four times OFS_BOUND after the
                                                            block's first window and ends inside it, so
                                                            OFS_SETTLED reads set after the block
gbk_tb_cal_settle_ofs_nomlse_s128   S=128, HAS_MLSE=0       As above, without the MLSE
gbk_tb_cal_settle_ofs_nomon_s128    S=128, HAS_MONITOR=0    As above, without the monitor
gbk_tb_cal_settle_gain_s128         S=128                   As gbk_tb_cal_settle_ofs_s128 for the gain
                                                            loop, GAIN_BOUND and GAIN_SETTLED
gbk_tb_cal_settle_gain_nomlse_s128  S=128, HAS_MLSE=0       As above, without the MLSE
gbk_tb_cal_settle_gain_nomon_s128   S=128, HAS_MONITOR=0    As above, without the monitor
==================================  ======================  ============================================  ======

Every test that checks held values also requires that the loops were seen to
run, with the offset residual below three quarters of its start, so that it
cannot pass on loops that never moved.

The settle tests check the rule of the Grosbeak-RXDSP Interface Datasheet,
section 9.7, that a loop holds only the block sum of its corrections against
four times its bound, never the sum after the first, second or third window
of the block. They run without the channel model. After the hard reset that
starts the test, CAL_WINDOW is written 0x88 (windows and sub-windows of 256
words), CAL_GAIN and CAL_BOUND as listed below, and CAL_CTRL with the loop's
enable and GEAR_EN. Every word is valid, and symbol ``n`` of the word offered
in cycle ``c`` has code 49 when ``n + c`` is odd and 14 otherwise, so every
window mean is zero and every pair of neighbouring symbols is a transition.
Window 1 is judged and left out, and windows 2 to 5 form the first block.
Only interleave 7 differs from the others, in windows 2 and 3.

========  ========  ==========  =========================  =========================
Loop      CAL_GAIN  CAL_BOUND   Interleave 7 in window 2   Interleave 7 in window 3
========  ========  ==========  =========================  =========================
Offset    0x33F     0x30A028    Codes 53 and 18            Codes 45 and 10
Gain      0x3F3     0x302828    Codes 51 and 12            Codes 47 and 16
========  ========  ==========  =========================  =========================

The loop's shift of 15 keeps each update to a small part of a trim step. For
the offset loop, the corrections ``qo`` of interleave 7 in windows 2 to 5 are
256, -240, 16 and 16, because the update of window 2 leaves it at trim -1 and
residue 15, which raises its later corrected samples by one. For the gain
loop, ``qg`` of interleave 7 is 252, -252, 0 and 0, and that of every other
interleave -4, 4, 0 and 0. Both bounds are 40, so both limits are 160. The
test works these figures, the trims, the residues and the settled bits out
from the datasheet's arithmetic for the case, and fails unless a partial sum
lies outside the limit while every block sum lies inside.

The windows are placed by the rules of section 9.1 from the access phase of
the CAL_CTRL write. The first window restarts in the cycle after it, and with
every word valid a window closes ``2^L + 8`` cycles after its restart and
the next one restarts ``I + 6`` cycles after the close. After every window
CAL_STATUS, TRIM and RES of interleaves 0, 7 and ``I-1`` are read from cycle
``e+I+10`` on and compared with the expectation, and in window 5 CAL_STATUS
is also read before cycle ``e+I+5``, with the settled bit still clear. The
loop is then disabled, CAL_STATUS must read zero, and TRIM and RES of every
interleave and every trim port are compared. The scoreboard compares every
read and every trim port with the model as well.

The calibration target is checked by the runs of ``make cal-residual``
named ``gbk_tb_cal_reset_*``. They bring the block up from reset with the
sequencer, every register at its reset value, at 128 symbols and 0 and
+-300 ppm, and take the residuals 65,536 cycles after the sequencer enables
the offset loop. They are described with the bring-up tests in section
3.14.

The other runs of ``make cal-residual`` enable their loops by CAL_CTRL
writes and count their cycles from that write, so none of them measures the
target as the datasheet states it. Each measures one loop or one condition
that bring-up does not isolate. The two runs of the offset and gain loops
alone, with +TARGETS, are listed below. Each passes only when the offset and
gain residuals are below 0.25 LSB and 0.5 % rms 65,536 cycles after the
enable.

================================  ======  ============================================
Run                               Build   Content
================================  ======  ============================================
gbk_tb_cal_residual_og_s128       S=128   Offset and gain loops from random offset
                                          and gain errors, sub-ADCs without skew
gbk_tb_cal_residual_gain_og_s128  S=128   As above from the gain_extreme pattern
================================  ======  ============================================

Two runs take the test of gbk_tb_cal_skew_dd_p300_short_s16 to 2.2 million
cycles of the three loops, at +300 and at -300 ppm, with the same checks. The
rms skew of the delay codes against interleave 0 must stay below 0.2 ps
after every update and at the end, and at least one window must be solved.
A window is counted as solved there when its update moves a delay code on
the trim port, so the count is a lower bound. The offset and gain residuals
are printed and are not checked in these runs. The runs are listed below.

================================  ======  ============================================
Run                               Build   Content
================================  ======  ============================================
gbk_tb_cal_skew_dd_ppm_p300_s16   S=16    Sub-ADCs without skew, CDR locked at +300
                                          ppm, FFE adapting, 2.2 million cycles of
                                          the three loops
gbk_tb_cal_skew_dd_ppm_m300_s16   S=16    As above at -300 ppm
================================  ======  ============================================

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
have run for the lock and the adaptation stretch longer by the end.
CAL_WINDOW keeps its reset value, so every window after the switch holds
4,096 words. A run passes only when the offset, gain and skew residuals are
all below 0.25 LSB, 0.5 % and 0.2 ps rms, and it fails when no delay code
moves after the switch.

A second set of the nine runs writes SKEW_SHIFT 2 into CAL_GAIN just before
the switch, as software would, and leaves the offset and gain shifts at 3.
SKEW_SHIFT resets to 2, so the two sets differ in their seeds only. Runs of
the first set were used in choosing that reset value (seeds 313, 315 and
317 chose it), and the second set, on seeds 321 to 329, played no part in
the choice. The eighteen runs are listed below.

=============================================  ============  =====  ====
Run                                            Pattern       ppm    Seed
=============================================  ============  =====  ====
gbk_tb_cal_residual_dd_random_ppm0_s128        random        0      311
gbk_tb_cal_residual_dd_random_p300_s128        random        +300   312
gbk_tb_cal_residual_dd_random_m300_s128        random        -300   313
gbk_tb_cal_residual_dd_skew_ppm0_s128          skew_extreme  0      314
gbk_tb_cal_residual_dd_skew_p300_s128          skew_extreme  +300   315
gbk_tb_cal_residual_dd_skew_m300_s128          skew_extreme  -300   316
gbk_tb_cal_residual_dd_gain_ppm0_s128          gain_extreme  0      317
gbk_tb_cal_residual_dd_gain_p300_s128          gain_extreme  +300   318
gbk_tb_cal_residual_dd_gain_m300_s128          gain_extreme  -300   319
gbk_tb_cal_residual_ddshift2_random_ppm0_s128  random        0      321
gbk_tb_cal_residual_ddshift2_random_p300_s128  random        +300   322
gbk_tb_cal_residual_ddshift2_random_m300_s128  random        -300   323
gbk_tb_cal_residual_ddshift2_skew_ppm0_s128    skew_extreme  0      324
gbk_tb_cal_residual_ddshift2_skew_p300_s128    skew_extreme  +300   325
gbk_tb_cal_residual_ddshift2_skew_m300_s128    skew_extreme  -300   326
gbk_tb_cal_residual_ddshift2_gain_ppm0_s128    gain_extreme  0      327
gbk_tb_cal_residual_ddshift2_gain_p300_s128    gain_extreme  +300   328
gbk_tb_cal_residual_ddshift2_gain_m300_s128    gain_extreme  -300   329
=============================================  ============  =====  ====

Enables cleared at an update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hand-back tests clear calibration enables in the cycles around an
update, where the register file must keep a value that the loop wrote in its
last enabled cycle (Grosbeak-RXDSP Interface Datasheet, sections 3.3, 9.6,
9.8 and 10.6). They start from random errors with windows of 256 words,
sub-windows of 16 words and GEAR_EN clear, so that every window has the same
length. The test follows the window rules of the Interface Datasheet,
section 9.1, from the words it offers and the CAL_CTRL writes on the bus,
and offers every word valid near the end of a window, so that it knows the
close cycle ``e`` about forty cycles ahead. The trim ports may move only in
cycles ``e+7+k`` and ``e+9`` and in the cycle after a TRIM write, which
checks the tracked windows against the design.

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
the same after the enable is set again, and that no trim or delay code moves
when its loop was cleared one cycle before its update. A residue change made
while the loop was live still lands five cycles after its update
(Grosbeak-RXDSP Interface Datasheet, section 9.8), so the held residue is
read once every change of the case has landed, and a RES write must still
read back then, because it cancels the change of the fields it writes. A run also fails unless, for every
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

Residue changes in flight
~~~~~~~~~~~~~~~~~~~~~~~~~

The hand-over tests place an event in every cycle of an update pass, with
residue changes still waiting in the residue delay (Grosbeak-RXDSP Interface
Datasheet, sections 9.6 and 9.8). The offset and gain loops run with the
window settings of the hand-back tests and CAL_GAIN 0x311, so that most
updates carry into the trim code. With ``e`` the close cycle that the window
tracker predicts, the access phase of the event is placed in cycle ``e+p``
for every ``p`` from 3 to ``I+10``, which covers the pass and the cycle in
which the last residue lands. The events are listed below.

==================  ==============================================================
Event               Stimulus
==================  ==============================================================
Clear               CAL_CTRL write clearing OFS_EN, GAIN_EN or both. Every other
                    clear is followed by a TRIM write and a RES write, back to
                    back in either order and with random strobes, to interleaves
                    whose change is still waiting at the write. The enables are
                    set again 0 to 16 cycles after the last read
Clear and set       The same clear, and the write that sets the enables again 2 to
                    6 cycles after it
Soft reset          CTRL.SOFT_RESET written to 1 and, 2 to 6 cycles later, to 0.
                    CAL_CTRL is then cleared and set again, so that the tracker
                    knows the next restart
==================  ==============================================================

RES of every interleave whose change is waiting at the event is read back to
back from the event on, so that the reads fall in the cycles in which the
changes land, and TRIM and RES of the same interleaves are read again once
every change has landed. The scoreboard compares every read, every trim port
and every symbol with the model, which carries the landing, cancel and
re-enable rules, so the corrected samples are checked on every word through
the decisions. Besides the scoreboard, the test checks that TRIM reads equal
the trim ports, that no trim port moves outside the tracked update cycles and
the cycle after a TRIM write, that every planned event was placed in its
cycle, and that for each kind of event at least one event met a trim code
that changed in an update whose residue was still waiting. The tests are
listed below.

================================  ======  ==================================================
Test                              Build   Content
================================  ======  ==================================================
gbk_tb_cal_handover_s16           S=16    Every cycle from ``e+3`` to ``e+18``, the clears
                                          and the clears with a set for each of OFS_EN,
                                          GAIN_EN and both (+ALL_MASKS), 112 events
gbk_tb_cal_handover_s128          S=128   Every cycle from ``e+3`` to ``e+74``, one event of
                                          each kind per cycle with the enables taken in
                                          turn, 216 events
================================  ======  ==================================================

Enables cleared at a window close or a block end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block-edge tests clear one calibration enable, or every enable, so that
``f``, the first cycle with the enable clear, falls one cycle before an edge
``x``, in it, or one or two cycles after it (Grosbeak-RXDSP Interface
Datasheet, sections 9.1, 9.3, 9.6 to 9.8, 10.3, 10.5 and 10.6). The edge is a
window close ``e``, or the cycle at whose end a block's settled bit is
written, which is ``e+I+5`` for the offset and gain loops and ``e+8`` for the
skew loop. The write's access phase is in ``f-1``, so the four offsets also
place the access phase itself one cycle before, in and one cycle after the
edge. The runs start from random errors with all three loops enabled,
windows of 256 words, sub-windows of 16 words, GEAR_EN set, the reset
CAL_GAIN and CAL_BOUND, and the CDR locked at 0 ppm. With WIN_LOG2 at 8 every
window holds 256 words in any gear stage.

The close cycle comes from the window tracker of the hand-back tests and is
compared with the model's. The test counts the block position of each loop
itself, by the rules of the Interface Datasheet, sections 9.7 and 10.6, from
the enables on the bus and the tracked closes. It takes only the keep of a
window and the acceptance of a skew window from the model, and it compares
its count with the model's in every cycle. A block case takes the window
that is the fourth of its block. A close case takes a window before which
the settled bits of the cleared loops read set.

In each case CAL_STATUS and RES of the watched interleaves are read before
the window. After the CAL_CTRL write, CAL_STATUS is read with its setup in
``f``, or in ``f+1`` when ``f`` is the settle cycle itself, and read again
two or four cycles later. In the first of the two passes over the cases the
enables are set again by a write whose access phase is in ``f+3`` (``f+4``
for a clear in the settle cycle), between the two reads. In the second they
are set again 0 to 16 cycles after the window's residue changes have landed.
TRIM and RES of the watched interleaves are read once those changes have
landed. The outcomes that the Interface Datasheet gives are listed below. In
every case the settled bit of a cleared loop reads clear from ``f+1`` until
the loop settles again.

=============  ===========  ==============  ==================================================
Loops cleared  Edge         ``f``           Outcome
=============  ===========  ==============  ==================================================
Offset or      Close        ``e-1``         The loop is not live in ``e`` and its gear stage
gain                                        there is 0, so the window does not count for the
                                            gear and the pass takes the stage 0 shift
Offset or      Close        ``e`` to        The pass takes the shift of the stage held in
gain                        ``e+2``         ``e``
Offset or      Close        ``e-1`` to      Set again in ``r``, the loop is live from
gain                        ``e+2``         ``max(r+2, f+6)``, so with the set in ``f+4``
                                            interleaves 0 to ``f-e`` (none for ``e-1``) are
                                            not updated and the window is judged and left
                                            out unless ``f`` is ``e+2``. Set again after the
                                            pass, no interleave is updated and the window is
                                            not judged
Offset or      Block end    ``e+I+4``       The window is not judged, no settled bit is
gain                                        written and interleave ``I-1`` is not updated.
                                            The bit reads its old value in ``f``
Offset or      Block end    ``e+I+5``       Every interleave is updated and the window is
gain                                        judged. The clear overrides the settled bit's
                                            write, so the bit reads clear in ``e+I+6``
Offset or      Block end    ``e+I+6``,      The bit takes the block's value at the end of
gain                        ``e+I+7``       ``e+I+5`` and reads it in ``f``
Skew           Close        ``e-1``, ``e``  SKEW_EN is clear in ``e``, so the window is
                                            discarded and no delay code moves
Skew           Close        ``e+1``,        The window may be accepted, but its update is
                            ``e+2``         dropped and no delay code moves
Skew           Block end    ``e+7``         The block's fourth update is dropped, no delay
                                            code moves and SKEW_SETTLED is not written
Skew           Block end    ``e+8``         The update is made and reaches ``o_trim_delay``
                                            in ``e+9``. The clear overrides the SKEW_SETTLED
                                            write, so the bit reads clear in ``e+9``
Skew           Block end    ``e+9``,        SKEW_SETTLED takes the block's value at the end
                            ``e+10``        of ``e+8`` and reads it in ``f``
All three      Close        ``e-1``, ``e``  The calibration is not active in ``e``, the
                                            window is abandoned and the next one begins at
                                            the set. No trim, residue or delay code moves
All three      Close        ``e+1``,        The window closes and its pass is abandoned in
                            ``e+2``         ``f``. No trim, residue or delay code moves
=============  ===========  ==============  ==================================================

Besides the scoreboard, which compares every trim port, read and symbol with
the model, the test checks the CAL_STATUS reads, the RES reads and the trim
ports of the interleaves that must not be updated, and the delay codes
against the table. It also checks that TRIM reads equal the trim ports, that
every transfer completes in its planned cycle, that the model has a settled
bit due at a block end exactly where the table has a write, and that the
model accepts no window that closes with SKEW_EN clear. A run fails unless
every case was placed. For each loop, at least one close case must read the
settled bit set in ``f``, at least one block case must read the bit rise to
the block's value in ``f``, and at least one clear in the settle cycle must
meet a block whose write would have set the bit. For the offset and gain
loops, at least one interleave must be held and the residue of at least one
updated interleave must move, and at least one accepted skew window must
have its update dropped. The tests are listed below.

================================  ======  ==================================================
Test                              Build   Content
================================  ======  ==================================================
gbk_tb_cal_block_edge_s16         S=16    56 cases, every interleave watched. For each
                                          offset and each way of setting the enables again,
                                          a close case and a block case per loop and a
                                          close case with every enable
gbk_tb_cal_block_edge_s128        S=128   As above, with interleaves 0 to 3, 63 and one
                                          drawn from the seed watched (+INTERLEAVES=6)
================================  ======  ==================================================

Trim outputs held through hand-overs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trim hold tests answer row 25 of the design review (Grosbeak-RXDSP
Design Review, section 5) with a rule of their own, besides the scoreboard.
The offset, gain and skew loops run with windows of 1,024 words and GEAR_EN
clear, and the CDR is locked at 0 ppm so that the skew loop moves its codes.
Each event is placed by the model's window position in a stretch with no
window end, so no update is due, and from four cycles before the event to 48
cycles after it every trim port must hold. A hand write of TRIM[k] may
change only the fields that its strobes select and that no enabled loop
owns, of interleave ``k`` alone, from the cycle after its access phase and
to the written value. For each of OFS_EN, GAIN_EN, SKEW_EN and all three,
the events are the clear of the enable, a hand write, the start of a soft
reset, a hand write in the soft reset, its end, a hand write and the enable
set again, 28 events in all, and the loops then run for two windows. The
test fails unless all 28 events were watched and at least one field was
written. The tests are listed below.

================================  ======  ==================================================
Test                              Build   Content
================================  ======  ==================================================
gbk_tb_cal_trim_hold_s16          S=16    The 28 events above, every interleave
gbk_tb_cal_trim_hold_s128         S=128   As above, 64 interleaves
================================  ======  ==================================================

Lock lost in a skew window
~~~~~~~~~~~~~~~~~~~~~~~~~~

The lock loss tests answer row 24 of the design review. The offset and gain
loops run for 32,768 cycles from random errors, the CDR locks at +PPM,
adaptation runs for 2,000 words and the skew loop is then enabled, and the
test waits for its first update that moves a delay code. At half of a
window, placed by the model's window position, the lock is taken away,
first by a PI code jump of 40 codes made with CDR_CTRL.EN clear for a few
cycles, then by a soft reset of 16 to 64 cycles. CDR_STATUS.LOCKED must read
clear right after each. From the event no delay code may move until the
window that lost the lock has closed and the next has begun, and after the
soft reset until the first window after it has closed as well, because the
lock must hold from three cycles before a window's start. The CDR must lock
again within 20,000 cycles, and the loop must then move codes within 40,000
cycles. Both events must be watched to their end. The tests are listed
below.

================================  ======  ======  ===========================================
Test                              Build   ppm     Content
================================  ======  ======  ===========================================
gbk_tb_cal_skew_lock_loss_s16     S=16    +300    PI code jump and soft reset in a skew
                                                  window, as above
gbk_tb_cal_skew_lock_loss_s128    S=128   -300    As above, at the product width
================================  ======  ======  ===========================================

3.9 MLSE detector
-----------------

The MLSE tests are classes of ``gbk_test_mlse_pkg`` and
``gbk_test_mlse_edge_pkg`` on the same testbench, and every output word is
compared bit-exact with the reference model. The model decides a word whose
own set has MODE.MLSE_EN with the windowed detector of the datasheet
(Grosbeak-RXDSP Interface Datasheet, section 13), forming the neighbours'
spans with that word's references, so a commit in traffic is checked
against one set per word.

Most tests drive a 1 + alpha D channel from the channel model. The pulse files
``pulse_pr1_a03.txt``, ``pulse_pr1_a05.txt`` and ``pulse_pr1_a08.txt`` in
``dv/tests/cases/`` are written by ``gen_pulse_pr1.py`` beside them. The
channel has no jitter and PI code 0, the data are random, the FFE is a unit
main tap, the levels are -72, -24, 24 and 72, and ALPHA is 19, 32 or 51. The noise is given in LSB rms by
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
gbk_tb_mlse_falling_s16           S=16                200 commits of LEVELS with a falling pair
                                                      (reversed, one pair swapped, shuffled or
                                                      random) and ALPHA in MLSE traffic, each set
                                                      read back from ACT_LEVELS and carried by at
                                                      least 40 output words
gbk_tb_mlse_reorder_s16           S=16                200 sets of 100 words without noise, each
                                                      with the channel's four levels in an order
                                                      that has a falling pair and ALPHA 1.0, read
                                                      back from ACT_LEVELS, ACT_ALPHA and ACT_MODE
gbk_tb_mlse_word_end_s16          S=16                1 + 0.8 D at 2.0 LSB with the MLSE on. Each
                                                      word's source checked against the
                                                      datasheet's detector. MLSE and DFE must
                                                      differ at the last and first symbols, and
                                                      each neighbour span must change decisions,
                                                      in 1 of 50 words
gbk_tb_mlse_word_end_s128         S=128               As above, at the product width
gbk_tb_mlse_edge_bubble_s16       S=16                Runs of 1 to 8 words between 1 to 3 bubbles,
                                                      MLSE on. A zero span, or the word beyond the
                                                      bubble, in place of the missing neighbour
                                                      must change decisions
gbk_tb_mlse_edge_bubble_s128      S=128               As above, at the product width
gbk_tb_mlse_switch_s16            S=16                MLSE_EN switched by MODE commits back to
                                                      back (4 words a setting), alone and with
                                                      ALPHA, with and without the precoder. Each
                                                      word's source and the carry checked, MODE,
                                                      ACT_MODE and ACT_ALPHA read back, latency 18
gbk_tb_mlse_switch_s128           S=128               As above, at the product width
gbk_tb_mlse_switch_nomlse_s16     S=16, HAS_MLSE=0    As above with MLSE_EN written 1: it reads
                                                      zero in MODE and ACT_MODE, ALPHA works as in
                                                      the MLSE build, every word from the DFE,
                                                      latency 11
gbk_tb_mlse_switch_nomlse_s128    S=128, HAS_MLSE=0   As above, at the product width
gbk_tb_mlse_swap_s16              S=16                ALPHA, LEVELS and main FFE tap swaps with     7
                                                      the MLSE on, 1 to 12 words a set, two
                                                      commits two cycles apart, back-to-back
                                                      swaps. The neighbour's references in place
                                                      of the word's must change decisions on both
                                                      sides
gbk_tb_mlse_swap_s128             S=128               As above, at the product width                7
================================  ==================  ============================================  ======

At alpha 1.0 every reference is the sum of two levels, so ``ref[j][i]``
equals ``ref[i][j]``, and without noise the FFE outputs take only a few
values. Competing paths then often tie or differ by one branch metric step.
gbk_tb_mlse_reorder_s16 joins this to level orders with a falling pair,
because the detector's second-best compare (mutant m69) was seen to decide
only with such orders, and in only a few of the sets of the test with random
falling levels. The noise is 0 unless ``+NOISE`` is given.

The window tests (``+WINDOW``) also take every output word's symbols, as
level indices, and the model's FFE outputs of that word, run the model's
full-length Viterbi over the whole run, and compare. The full-length Viterbi
is the full-length detector of the Interface Datasheet, section 13.3. It
uses the same references and the same clamped squared-error metrics, keeps
every forward metric and survivor, and decides each symbol by a backward
pass with the tie rule of the windowed detector. The traceback from the best
end state is kept beside the decisions, and its state must reach the least
sum at every symbol, which checks the backward pass against an ordinary
Viterbi. A window test fails when 1e-4 or more of the symbols differ, when
fewer than 1e6 symbols were compared, when the output stream has a gap, when
the traceback misses the least sum anywhere, or when the full-length Viterbi
made no error, so that windowing was not exercised. It prints the count of
differing symbols, the error rates of both detectors against the transmitted
symbols, the symbols with a tie and the count that differ from the traceback
path.

A comparison with the traceback path alone is dominated by ties. At alpha 0.5
a symbol with two states at the same least sum is common, and the traceback
keeps the other path on half of them, whatever the window length, so the
traceback path alone would fail the limit of 1e-4 on a correct detector.
The window tests therefore compare with the full-length decisions and only
print the count that differs from the traceback path.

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
the traceback path. The run lists are given in the table below.

=============  ==================================================================
Run            Channel
=============  ==================================================================
20db           20 dB channel, MMSE taps of the floating-point twin, 1.6 LSB rms
pr1_a03_n20    1 + 0.3 D, unit main tap, 2.0 LSB rms
pr1_a05_n18    1 + 0.5 D, unit main tap, 1.8 LSB rms
pr1_a05_n20    1 + 0.5 D, unit main tap, 2.0 LSB rms
=============  ==================================================================

``make mlse-window-short`` builds the model with warm-up and traceback spans
of 2, 4 and 8 symbols and runs alpha 0.5 at 2.0 LSB over 10^6 symbols, to
show that the comparison sees truncation. It is a measurement without a pass
criterion, and its exit status is not checked.

3.10 Clock recovery
-------------------

The clock recovery tests run the channel model with the 20 dB pulse and the
coefficients of the channel test, and the channel samples each word at the
phase that ``o_pi_code`` set PI_LATENCY cycles before. The reference model
carries the CDR of the Grosbeak-RXDSP Interface Datasheet, section 11, so
the per-cycle check of ``o_pi_code`` and every read of PI_CODE, CDR_PHASE,
CDR_FREQ, CDR_STATUS and STATUS are compared with it. Each test also
measures the sampling phase in the channel, independently of the model and
the design.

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
gbk_tb_cdr_acquire_s128_2       S=128                   make cdr-acquire (outside make ci): the
                                                        32 at 0, +-75 and +150 ppm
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
gbk_tb_cdr_sum_saturate_s16     S=16                    A held word in place of the channel, with
                                                        the unit FFE, LIMIT, AMBIG and SLIP at 0xFF
                                                        and MEAN_LIMIT at 0xFFFF. Two runs of one
                                                        window with DWELL 0xFFFF, with a DFE tap of
                                                        -128 and then 127, give D of 293,376 and
                                                        -291,072 in every word. Every word is bad,
                                                        so STEPS leaves its range in cycle 16,384
                                                        or 16,385 of the window and SUM with the
                                                        7,320th or 7,378th judged word, and the
                                                        false-lock test at the window end meets
                                                        both sums at their limits. Two runs with
                                                        DWELL 18,432, KP_SHIFT 1 and D of 1,024 and
                                                        -1,024 lock after one window and saturate
                                                        STEPS in the locked window, which must end
                                                        in a slip. CDR_STATUS is read every 16
                                                        cycles and checked against the model and
                                                        against the cycles above, within 4 cycles.
                                                        Each saturation and slip must read set, in
                                                        the reads and in the model's CDR_STATUS,
                                                        and the model's D of every polled word must
                                                        equal the value computed by the test
gbk_tb_cdr_steps_sat_s16        S=16                    The 20 dB channel at 600 ppm, beyond the
                                                        loop's reach, with DWELL 0xFFFF, the
                                                        frequency detector and the gear off and
                                                        KP_SHIFT 0, so the window step sum STEPS
                                                        saturates. CDR_STATUS bit 11 is cleared and
                                                        read 16 times more, each read checked
                                                        against the model, and the test fails if
                                                        STEPS never saturates or the bit never reads
                                                        set again after the clear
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

The saturation test reaches SUM well inside one window. At 16 symbols
``|D|`` is at most 393,216, so SUM needs at least 5,462 judged words, and
STEPS needs 16,384 cycles at the step clamp. The held words of the test
give three quarters of that bound. The settle test is not reached with SUM
at its limit. In a locked window whose word sums share one
sign, ``|STEPS|`` is at least ``|SUM| / 128`` less one per word at every
KP_SHIFT, which is above ``SLIP * 2^16`` for every SLIP once SUM passes
2^31, so the window holds a slip.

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

The lock-hold runs of ``make cdr-lock-hold`` hold the CDR from its lock for
200,000 cycles at each end of the frequency range, with no adaptation
running. Each passes only when every poll of CDR_STATUS reads LOCKED set,
no slip occurs and the rms phase error of the whole run stays below 1/64 UI.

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
the fewest ambiguous symbols, as a check of the formula.

At 128 symbols per word a word spans 0.038 UI of drift at 300 ppm, and that
drift alone gives 0.011 UI rms over the symbols of a word, which the rms
error of every locked run at +-300 ppm includes.

3.11 Adaptation
---------------

The adaptation tests run the channel model with the 20 dB pulse and the PI
code of the channel test, without calibration, except where the table below
says otherwise. The reference model carries the adaptation engine of the
Grosbeak-RXDSP Interface Datasheet, section 12: the capture rule, the block
sums, the update with its hidden fractions, its write one cycle after it is
formed, the commit window, the drops in the write cycle, the CDR lock
qualifier, SET_ID and ADAPT_STATUS. The symbol check of section 1.3
therefore compares the design's adapted coefficients with the model's on
every word, and the scoreboard compares every read of the ACT registers,
SET_ID, ADAPT_STATUS and IRQ_STATUS, and ``o_irq`` in every cycle. Each test
also checks its own property from register reads, without the model. The
tests are listed below.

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
gbk_tb_adapt_abandon_s16          S=16                Uniform random codes with every word valid,
                                                      ADAPT_FLOOR at 0, ADAPT_CTRL at 0x0630 (EN
                                                      clear, N_LOG2 of 3), ADAPT_TRACK at 0x5555 and
                                                      every SEQ_TIMEOUT at 5,000. Each round starts
                                                      the sequencer with phases 0 to 3 skipped
                                                      (SEQ_CTRL 0x0F01), so that phase 4 sets EN six
                                                      cycles after the START. A SEQ_CTRL write of
                                                      0x1F00 then ends phase 4 by skip, and the drive
                                                      of phase 5 leaves EN clear for one cycle, two
                                                      cycles after the write. The write completes 1
                                                      to ``D+3`` cycles after the second capture of
                                                      phase 4 (at least 16), three times each, so
                                                      that the gap meets every cycle of a flight.
                                                      Every capture and abandon of the model must
                                                      match the capture rule, which the testbench
                                                      runs beside it. ADAPT_CTRL read in the gap
                                                      must show EN clear and two cycles later set.
                                                      At least three gaps must abandon a capture
                                                      with the next capture in the cycle after.
                                                      ADAPT_STATUS is read every other cycle through
                                                      the next flight and the active set after it,
                                                      and once phases 5 and 6 are skipped, SEQ_STATUS
                                                      must read 0x16 and UPDATES the number of
                                                      captures that reached their update cycle
gbk_tb_adapt_abandon_nomlse       S=16, HAS_MLSE=0    As above, ``D`` of 13 cycles
gbk_tb_adapt_abandon_nomon        S=16,               As above
                                  HAS_MONITOR=0
gbk_tb_adapt_abandon_s128         S=128               As above, ``D`` of 27 cycles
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
                                                      values, UPDATES reads 0 once the soft reset is
                                                      in force, an access in the first cycle after
                                                      the release, UPDATES advances again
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
                                                      the end. The symbol errors of every window are
                                                      counted beside those of the float twin on the
                                                      same samples, and with +SER_BOUND they are
                                                      bounded by the rule given below for make
                                                      adapt-cdr-hold
gbk_tb_adapt_cdr_hold_s128        S=128               As above at -300 ppm alone. The runs at all       12, 27
                                                      three points with three more windows, at both
                                                      widths, are make adapt-cdr-hold
================================  ==================  ================================================  ======

Seven plusargs belong to these tests: +MLSE sets MODE.MLSE_EN in the channel
test, +NO_CDR leaves out the freeze phase with the CDR on, +WINDOWS sets the
windows with every loop running after the alpha start in the locked runs (1
by default), +PPM=<ppm> runs those at one frequency offset alone, +SER_BOUND
applies the symbol error bound in the locked runs, and in the
lock-loss tests +EVENTS and +WINDOW_EVENTS set the number of losses of lock
by a CDR disable and by a failing window (24 and 8 by default).

The lock-loss tests place the lock windows by the window rule of the
Interface Datasheet (section 11.5), counted from the cycle in which the
write that set CDR_CTRL.EN completed. The update cycle of the capture in
flight is taken from the model, and with no bubbles the later ones follow it
every ``D`` cycles (Interface Datasheet, section 12.1). The window length of
131 cycles is prime, so the window ends meet every residue of the capture
period at both widths. A loss of lock by a slip or a frequency step is not
placed in a write cycle by any test.

The slicer SNR of the channel tests is taken from the model's FFE outputs,
the levels and DFE tap of each word's own set, and the transmitted levels.
With ``a`` and ``a'`` the transmitted level indices of a symbol and of the
symbol before it, it is the mean square of ``L[a]`` over the mean square of
``y - b (2a' - 3) - L[a]``. Symbol 0 of each word is left out. The symbol
check holds bit-exact, so the model's FFE outputs stand for the design's.
The gain of 6 dB of the channel tests and the phase limit of 1/64 UI of the
locked runs are pass criteria. The other SNR and error-rate figures are
reported only.

The channel and MLSE tests write ADAPT_GEAR.ACQ_UPDATES to 256, so that
their loops acquire before they track. With the reset value of 0 every loop
tracks from its first update, and at 16 symbols the block sums are small and
the tracking step moves a coefficient by one fraction LSB per unit of sum,
so a pass-through set gains too little in 20,000 words for the test to
judge the loops. The freeze, saturation and commit-offset tests keep every
loop in acquisition, so that no hold of the tracking gear stands in for an
update.

The runs of ``make adapt-cdr-hold`` are listed below. Each runs the test of
gbk_tb_adapt_cdr_hold_s16 at 0, +300 and -300 ppm with three more windows
with every loop running (+WINDOWS=3), so that 24 windows are measured, and
each of them must meet the checks of that test. Both runs apply the symbol
error bound (+SER_BOUND).

The symbol error bound of these tests holds the block to the BER target of
the requirements. Beside the block, the floating-point twin of ``make
adapt-snr`` decides every sample of the channel, with the MMSE taps, cursor
and DFE tap of the same search, made for the case's amplitude, noise and
jitter. The twin therefore sees the same noise, jitter and sampling phase as
the block, which the block's own PI code sets. The block's decisions are
counted against the transmitted symbols. Each window counts the same words
for both, the block's as they leave it and the twin's lagged by the block's
latency. The windows after the soft reset and after the forced loss of lock
are reported and not bounded. The counts are then pooled over the bounded
windows of the run (18 with +WINDOWS=3), because at the case's noise of
0.5 LSB a single window holds few twin errors. The rule below was fixed
before any run of the bound.

=================================  ==============================================
Twin errors in the pooled windows  Pass condition
=================================  ==============================================
50 or more                         Block SER at most 2 times the twin's SER
Fewer than 50                      Block SER at most 100 over the twin's symbol
                                   count
=================================  ==============================================

Below 50 twin errors a factor of two between two counts is not resolved. A
block exactly as good as the twin would exceed twice the twin's count by
chance in about 1 run in 2,400 at 50 errors, and in about 1 in 60 at 20. A
window in which either count has no symbols fails the test.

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
CDR keeps its lock. At 1.5 LSB the CDR's reset lock detector lets go of the
lock. The criteria are listed below.

==========================  ==============================================================
Run                         Pass criterion
==========================  ==============================================================
Slicer SNR, adapting        The adapted model's slicer SNR is at most 0.5 dB below the
                            twin's
BER, adapting               The adapted model's bit error ratio is at most twice the
                            twin's, and the twin makes at least 100 symbol errors
Both                        At least 10^7 symbols scored, and the CDR reads locked in
                            every scored cycle
==========================  ==============================================================

The same runs with adaptation stopped (-e) and with the PI code held at the
twin's code (-o) are reported beside them and do not decide the target. The
program without bursts and holds is the tracking study of the
Grosbeak-RXDSP Microarchitecture, section 7.5.

3.12 Link monitor
-----------------

The reference model carries the link monitor of the Grosbeak-RXDSP Interface
Datasheet, section 14: the error of every symbol from the DFE decisions, the
histograms, the MSE window, loss of lock, the PRBS31Q checker with its
three-cycle counter pipeline and its loss of synchronization, the snapshot
and CLEAR one cycle after their write, and the three interrupt causes. The
scoreboard therefore compares every read of MON_CTRL, MON_MSE, MON_STATUS,
the counter snapshot and the 64 bins, STATUS.4 and IRQ_STATUS, and ``o_irq``
in every cycle. Each test also checks its own property without the model.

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
gbk_tb_mon_en_window_s16      S=16                  EN cleared inside an MSE window and set again,
                                                    19 rounds over windows of 1, 4, 16 and 64
                                                    words with PRBS_EN set throughout and MON_LOL
                                                    at zero. EN first reads clear in the cycle of
                                                    the window's first word, its second, its
                                                    middle, its last two and the cycle after its
                                                    close, and stays clear for 2, 3, 8 or twice the
                                                    window plus 3 cycles. MON_MSE and MON_STATUS
                                                    are read before, while EN is clear, before and
                                                    after the first close with EN set again, and
                                                    later. With EN clear at the end of each round
                                                    every bin, the counter snapshot and
                                                    IRQ_STATUS.LOL are read (below)
gbk_tb_mon_en_window_nomon    S=16, HAS_MONITOR=0   As above, where every monitor read must be zero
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

The EN test predicts the error statistics from the bus and the offered words
alone. A MON_CTRL write completing in cycle ``t`` is in force from cycle
``t+1``, and the word offered in cycle ``c`` reaches the statistics at the end
of cycle ``c+14`` when EN is set in that cycle. Words are offered in every
cycle, so each EN write is placed at a chosen word of the window, and the
round fails unless the prediction holds that many words when EN clears. The
following must then hold without the model:

* The 64 bins add up to S times the words that reached the statistics since
  the round's CLEAR, and every level has a nonzero bin.
* Two MON_MSE reads with no window close predicted within three cycles of
  either read, nor between them, return the same value, and a read after a
  close is nonzero.
* MON_STATUS.LOL is set after a close and clear from the first cycle with EN
  clear until the first close after EN is set again, where no close lies
  within three cycles of the read. MON_STATUS.0 stays set.
* The counter snapshot equals the channel's own count, as in the PRBS tests,
  and a run without a bit error fails.

The model checks the value of every read, among them the MON_MSE of the
first window after EN is set again, which must hold only the words of that
window.

3.13 Sequencer
--------------

The reference model carries the sequencer of the Grosbeak-RXDSP Interface
Datasheet, section 15: START, the phase rules in their order, the settle
inputs of every phase as the status registers return them (the calibration
settled bits, the CDR's SETTLED bit, and the settled and tracking bits of
the adaptation loops), the enables and freeze bits it drives, the MLSE
switch-on commit, SEQ_STATUS, STATUS bits 1 and 2, the two interrupt causes
and both resets. The scoreboard compares every read, ``o_irq``,
``o_pi_code``, the trim ports and every output symbol with the model in
every cycle, so a drive or a switch-on commit made a cycle early or late
shows as a mismatch. The tests also check the datasheet's values at the end
of each sequence without the model. They are listed below.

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
gbk_tb_seq_gain_gap_s16       S=16                  A START whose phase 0 ends in its first cycle
                                                    (SEQ_TIMEOUT[0] of 0, or the offset loop
                                                    settled) clears GAIN_EN for exactly one cycle.
                                                    CAL_CTRL clears GAIN_EN four cycles before the
                                                    START and sets it two cycles before, in
                                                    back-to-back transfers, so the gain loop is
                                                    still waiting to go live when the gap comes,
                                                    its wait from the last live cycle ends in the
                                                    cycle after the gap, and the window's pass
                                                    updates a gain trim in that cycle. The loop
                                                    must not go live before the second cycle after
                                                    the gap (Grosbeak-RXDSP Interface Datasheet,
                                                    section 9.8), which the scoreboard sees on the
                                                    gain trims. The transfers must complete in
                                                    their planned cycles, and CAL_CTRL read in the
                                                    gap must show GAIN_EN clear and two cycles
                                                    later set. Four rounds, with gain errors of
                                                    5 % so that one update moves a trim, and the
                                                    trims and residues read after each
gbk_tb_seq_soft_edge_s16      S=16                  A phase 0 timeout of 100 to 400 cycles, and the
                                                    end of a sequence with every phase skipped, fall
                                                    due in the first cycle of a soft reset, three
                                                    rounds each. SEQ_STATUS read in that cycle shows
                                                    the phase still in force with no TIMED_OUT or
                                                    DONE, and after the reset SEQ_STATUS is zero and
                                                    IRQ_STATUS shows neither cause (Grosbeak-RXDSP
                                                    Interface Datasheet, section 15.4). Each round
                                                    is repeated with the event due in the cycle
                                                    before the soft reset, where the event is
                                                    recorded and its cause set. The transfers must
                                                    complete in their planned cycles
============================  ====================  ================================================

3.14 Bring-up
-------------

The bring-up tests take the link from reset to counted PRBS traffic with the
sequencer of the Grosbeak-RXDSP Interface Datasheet, section 15. Every
register keeps its reset value. Software writes SEQ_CTRL with START set and
no skip bit, and from then on only reads, so the tests run exactly the
bring-up that the datasheet's targets assume. They are classes of
``gbk_test_bringup_pkg`` on the same testbench, so the scoreboard compares
every symbol, trim code, PI code, ``o_irq`` and register read with the
reference model in every cycle.

The channel model runs the 20 dB pulse with the amplitude, noise and jitter
of the channel case (section 3.1), PRBS31Q data and the frequency offset of
+PPM. Each sub-ADC gets offset, gain and skew errors drawn from the seed
within +-6 LSB, +-6 % and +-2 ps, the start limits of section 3.8, or one of
the patterns of row 4 of the design review (+PATTERN). The block's trim
outputs and PI code act on the channel model as in sections 3.8 and 3.10.
Valid gaps start in 2 % of the cycles and last up to three words.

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
                once without the MLSE), DONE set, and BUSY clear within the sum
                of the phase timeouts and 1,000 cycles. SEQ_STATUS, read again
                after the end, holds no TIMED_OUT bit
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
                same output words (Grosbeak-RXDSP Interface Datasheet, section 14.4). In the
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
neighbour (Grosbeak-RXDSP Interface Datasheet, section 3.2), so its edge
symbols can fail on a clean channel. These words are counted by the checker
and by the testbench alike, and they are left out of the error count only.

The calibration residual runs use the same bring-up and take the residuals
of section 3.8 65,536 cycles after the first cycle in which CAL_CTRL.OFS_EN
is set, which is two cycles after the access phase of the START write
(Grosbeak-RXDSP Interface Datasheet, sections 15.1 and 15.2), whatever phase
the sequencer has reached by then. CAL_CTRL is read after START and must
show OFS_EN set. Each run fails above 0.25 LSB, 0.5 % or 0.2 ps rms. It also
fails on a phase that ended on its timeout. SEQ_STATUS and IRQ_STATUS are
read at the residual point, and at the end of the sequence when it ends
before, and any TIMED_OUT bit or IRQ_STATUS.SEQ_TIMEOUT fails the run.

Three of these runs hold the block for nine spans of 65,536 cycles from the
offset enable (+SPANS=9), at 0, +300 and -300 ppm from random start errors.
The residuals are taken at the end of every span, the first being the
target point of the other runs, and every span must meet all three targets.

Two corners of these runs answer row 23 of the design review. With
+CORNER=long_run the ADC is held at one level for +RUN_CYCLES (3,000) from
the first STATUS read that shows the CDR locked in the skew phase. With
+CORNER=late_lock the far end moves to 1,500 ppm, beyond the CDR's slew
limit of 488 ppm, for the same span from the first read that shows the skew
phase, so the CDR cannot lock before it ends. Besides the residual targets,
the skew phase must not end before two windows of at least 256 words have
passed after the run and after the earliest cycle at which the CDR can have
locked (the lock read less 96 cycles), and no delay code may move within one
such window of that cycle. The late lock must be read after the end of the
run.

The corner tests use the settings that the sequencer leaves. The runs of
one level start at 70, 15, 45, 85 and 95 % of a calibration window, placed
by the model's window position, and last three sub-windows and a guard plus
up to two windows. From one sub-window and a guard after the start to the
end no trim port moves, the delay codes included, and every residue reads
the same at both ends. Where SKEW_SETTLED reads set at the start of a run,
it must read set in every read from the end of the run to three windows
later, because a discarded window keeps it and restarts the block of four
updates that the settle test needs, and it must have read set at the start
of at least one run. The soft reset falls 50 to 450 cycles into the first
adaptation phase. SEQ_STATUS reads zero in it, no trim port moves during it, the trims and
residues read the same before and after it, and a new START must then
complete every phase with the CDR locked within 4,000 cycles. The clip test
holds one interleave at code 0 or 63 from before START. Its offset and gain
trims never move, its residues stay zero, no saturation bit is set, and
65,536 cycles after the offset enable the other interleaves meet the offset
and gain targets. SEQ_TIMEOUT reads its reset values, and the test then
writes 1,500 cycles to the timeouts of the three adaptation phases, so that
the sequence ends before the residuals are taken, and enables only
SEQ_TIMEOUT and SEQ_DONE on ``o_irq``. The test follows the sequencer cycle
by cycle with the rule of the Grosbeak-RXDSP Interface Datasheet, section
15.1, taking the settle conditions from the model's status registers as reads
of each cycle would return them, and so places the end of every phase to the
cycle. In the end cycle of each phase it drives a setup phase of SEQ_STATUS
that it then abandons, and a full read follows in the next cycle. The
response driven for the abandoned setup must show the phase still in force,
and the full read the next phase with the phase's COMPLETED or TIMED_OUT bit
set, every other field included. ``o_irq`` must be low two cycles after the
end and high three cycles after a timeout, after which the causes are
cleared. For the last phase the same two reads are made of STATUS, whose
BUSY and DONE bits must change between them. Phases 0 and 1 must complete
and phase 2 time out. What the CDR lock phase does depends on the width, as
section 15 of the datasheet gives it. At 16 symbols CDR_STATUS is read every
64 cycles in the skew and CDR lock phases and must show LOCKED and SETTLED
clear, and phase 3 must time out. At 128 symbols phase 3 must complete. At
the end STATUS.DONE must read set and SEQ_STATUS must match the phases seen.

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
gbk_tb_seq_clip_s128                  S=128                 0 ppm     534   make test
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
gbk_tb_cal_reset_random_ppm0_s128     S=128                 0 ppm     341   make cal-residual
gbk_tb_cal_reset_random_p300_s128     S=128                 +300      342   make cal-residual
gbk_tb_cal_reset_random_m300_s128     S=128                 -300      343   make cal-residual
gbk_tb_cal_reset_skew_ppm0_s128       S=128                 0 ppm     344   make cal-residual
gbk_tb_cal_reset_skew_p300_s128       S=128                 +300      345   make cal-residual
gbk_tb_cal_reset_skew_m300_s128       S=128                 -300      346   make cal-residual
gbk_tb_cal_reset_gain_ppm0_s128       S=128                 0 ppm     347   make cal-residual
gbk_tb_cal_reset_gain_p300_s128       S=128                 +300      348   make cal-residual
gbk_tb_cal_reset_gain_m300_s128       S=128                 -300      349   make cal-residual
gbk_tb_cal_reset_random2_ppm0_s128    S=128                 0 ppm     350   make cal-residual
gbk_tb_cal_reset_random2_p300_s128    S=128                 +300      351   make cal-residual
gbk_tb_cal_reset_random2_m300_s128    S=128                 -300      352   make cal-residual
gbk_tb_cal_reset_long_run_m300_s128   S=128                 -300      353   make cal-residual
gbk_tb_cal_reset_late_lock_p300_s128  S=128                 +300      354   make cal-residual
gbk_tb_cal_reset_late_lock_m300_s128  S=128                 -300      355   make cal-residual
gbk_tb_cal_reset_spans_ppm0_s128       S=128                 0 ppm     356   make cal-residual
gbk_tb_cal_reset_spans_p300_s128       S=128                 +300      357   make cal-residual
gbk_tb_cal_reset_spans_m300_s128       S=128                 -300      358   make cal-residual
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
+SPANS=<n>          1            Spans of +CAL_CYCLES at whose ends the residuals
                                 are taken and checked
==================  ===========  ==================================================

Each run also prints the cycles of every phase, the lock time, the
residuals when BUSY clears, the symbol error counts of the checker and of
the testbench, and every phase error window with the phases it spans. These
are reported, and the pass criteria are those of the checks above. ``make
bringup`` and ``make cal-residual`` gather them, and the README, section 4,
gives them.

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

A function whose arms are to be counted assigns its result in each arm and
returns it once at its end, as the field select of the register file does.

Points that a test could reach but none does, such as the saturation of a
counter after 2^24 cycles, are not waived and count as misses.

The tests that ``make coverage`` leaves out, which ``make test`` still runs,
are listed in section 6.3 with their reasons.

The figures of ``make coverage`` are given in the README, section 4. No
coverage figure is listed in ``dv/tests/known_issues.txt``. The report also
gives the cover-point bins hit against the total. An unhit bin is reported
and does not fail the target.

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

The cover points are listed below.

================  ============  ================================================================
Covergroup        Cover point   Bins
================  ============  ================================================================
cg_pi_wrap        cp_drift      A wrap of ``o_pi_code`` after 1,024 cycles that drifted at -300
                                and at +300 ppm, within 50 ppm (minus_300, plus_300)
cg_pi_wrap        cp_direction  Wraps from 127 to 0 and from 0 to 127 (down, up)
cg_level_run      cp_loop       A run of words below the sub-window floor (CAL_FLOOR) for a
                                sub-window with a calibration loop enabled, and a run below
                                ADAPT_FLOOR for 2^N_LOG2 words with adaptation enabled
                                (calibration, adaptation)
cg_coef_traffic   cp_target     A write of each group's shadow and of COMMIT completing with
                                ``i_adc_valid`` and ``o_sym_valid`` high (ffe, dfe, slicer,
                                alpha, mode, commit)
cg_coef_traffic   cp_adapting   Such a write with ADAPT_CTRL.EN set (adapting)
cg_clip_one       cp_side       A valid word with codes of 0, of 63, or of both on exactly one
                                interleave (low, high, both)
cg_clip_one       cp_position   That interleave first, last or in between (first, last,
                                middle)
cg_soft_adapt     cp_ffe        CTRL.SOFT_RESET set with ADAPT_CTRL.EN set, with FRZ_FFE clear
                                and set (ffe_adapting, ffe_frozen)
================  ============  ================================================================

5. Planted faults
=================

5.1 Table
---------

The mutants of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each
row is a one-line change planted only in a copy of the RTL, made under the
build folder by ``dv/mutants/run_mutants.py``, and never in ``rtl/`` itself.
Its row names the test that must catch it. ``make mutants`` plants every row
in its own copy of ``rtl/`` and runs the named test on the copy. The row is
killed when the test fails, the cycle watchdog included. A build error, a
wall-clock timeout and a line that no longer reads as in the table are no
kill, and a named test that fails on the clean RTL fails the target without
running its rows. The target fails if any row is neither killed nor waived.
At most two rows may carry a waiver, and each waiver gives its reason in the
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

The table is committed before any of its rows runs, and later rounds only
add rows. A row leaves the table only when it no longer builds or its line
is gone. The table's header gives the reason for m25, m28, m53 and m57.
Rows m19 and m20 left when the blind skew form took their lines with it,
and the header does not name them. A row whose line moves follows it with
the same fault, and a row returns with its fault when its line returns
(m10, the reset of the coefficient bank's DFE set register). A round after
the first names its file groups and its line filter in a comment line of
the table, so that it can be drawn again from the same RTL. The rounds are
listed below with the rows that each still has in the table.

========  ====  ============================================  ================================================
Round     Rows  Lines                                         Units
========  ====  ============================================  ================================================
1         26    Every statement line, shared out by code      Every unit (m01 to m30)
                lines, six operators
r2        16    Lines that add, shift, multiply, compare,     Alignment, correction, FFE, DFE, MLSE, symbol
                select or invert, two a unit, eight           output, monitor statistics and PRBS checker
                operators                                     (m31 to m46)
r3        10    Lines changed since commit ``a048614``, two   CDR frequency detector and detector, adaptation,
                a group                                       skew, calibration, register file (m47 to m58)
r4        2     Every statement line                          Sequencer (m59 and m60)
r5        10    Lines changed since commit ``b40aa89`` that   FFE, CDR detector, frequency detector and loop,
                add, shift, multiply, compare, select or      MLSE (m61 to m70)
                invert, two a group
handover  4     Lines changed since release 1.0 in the        Offset and gain calibration, register file
                calibration loops and the register file, two  (m71 to m74)
                a group
r6        5     Lines inside the CDR package adders           CDR package (m75 to m79)
                (``prefix_add``, ``add3``, ``add4``,
                ``add5`` and ``compress``)
========  ====  ============================================  ================================================

The rows are listed below with the unit file and line that each changes and
the test that must fail on it.

=====  ====================  =====  ==============================  =================================  ====================================
Row    File                  Line   Fault                           Test                               Waiver
=====  ====================  =====  ==============================  =================================  ====================================
m01    gbk_align.sv          53     Clip flag taken when the code   gbk_tb_bubble_clip_s16
                                     is not 0
m02    gbk_corr.sv           126    Flush condition inverted        gbk_tb_random_s16_1
m03    gbk_corr.sv           129    Stage 1 valid held              gbk_tb_random_s16_1
m04    gbk_ffe.sv            85     Cursor select compared unequal  gbk_tb_datapath_s16
m05    gbk_ffe.sv            239    Stage 5 valid held at its       gbk_tb_random_s16_1
                                     clear
m06    gbk_dfe.sv            114    Decision register held          gbk_tb_datapath_s16
m07    gbk_dfe.sv            129    Partial-map valid held          gbk_tb_datapath_s16
m08    gbk_symout.sv         88     Previous symbol held at its     gbk_tb_random_s16_1
                                     clear
m09    gbk_coef.sv           109    Set identifier held             gbk_tb_commit_s16
m10    gbk_coef.sv           192    DFE set reset inverted          gbk_tb_commit_s16
m11    gbk_regs.sv           157    W1C clear without the byte      gbk_tb_strobe_w1c_s16
                                     strobes
m12    gbk_regs.sv           504    Shadow held at its reset        gbk_tb_regs_s16
m13    gbk_regs.sv           527    Commit mask held                gbk_tb_regs_s16
m14    gbk_regs.sv           664    Field ownership test inverted   gbk_tb_regs_s16
m15    gbk_regs_apb.sv       54     Offset 0 of an indexed          gbk_tb_regs_s16
                                     register unmapped
m16    gbk_regs_apb.sv       77     Histogram address decode        gbk_tb_regs_s16
                                     inverted
m17    gbk_cal_og.sv         380    Gain step one less in place of  gbk_tb_cal_gain_extreme_s16
                                     one more
m18    gbk_cal_skew.sv       111    Estimator armed flag held       gbk_tb_cal_skew_dd_p300_short_s16
m21    gbk_mlse_front.sv     85     Clear condition inverted        gbk_mlse_s16
m22    gbk_mlse_front.sv     118    Start-stage valid shift held    gbk_mlse_s16
m23    gbk_cdr_loop.sv       321    Judged count subtracted         gbk_tb_cdr_acquire_s16
m24    gbk_cdr_loop.sv       608    Lock window register held       gbk_tb_cdr_acquire_s16
m26    gbk_adapt.sv          595    Reset condition inverted        gbk_tb_adapt_random_s16_1
m27    gbk_mon_stats.sv      199    Group hit count held            gbk_tb_mon_random_s16_1
m29    gbk_mon_stats.sv      346    Window sum held at its clear    gbk_tb_mon_en_window_s16
m30    gbk_seq.sv            116    Timeout comparison turned       gbk_tb_seq_s16
                                     round
m31    gbk_align.sv          45     Sign bit of the sample not      gbk_tb_bubble_clip_s16
                                     inverted
m32    gbk_align.sv          52     Accepted and rejected samples   gbk_tb_bubble_clip_s16
                                     swapped
m33    gbk_corr.sv           66     Offset row shifted by three     gbk_tb_datapath_s16
                                     bits a row
m34    gbk_corr.sv           104    Sample row shifted by three     gbk_tb_datapath_s16
                                     bits a row
m35    gbk_ffe.sv            120    Look-ahead comparison turned    gbk_tb_datapath_s16
                                     round
m36    gbk_ffe.sv            123    Look-ahead code select swapped  gbk_tb_datapath_s16
m37    gbk_dfe.sv            39     Slicer count taken downwards    gbk_dfe_s16
m38    gbk_dfe.sv            111    Carry select swapped            gbk_dfe_s16
m39    gbk_mlse_front.sv     178    Backward start select swapped   gbk_tb_mlse_chan_a05_s16
m40    gbk_mlse_pkg.sv       120    Target added to the error       gbk_tb_mlse_chan_a05_s16
m41    gbk_symout.sv         60     Precoder inverse subtracts      gbk_tb_datapath_s16
m42    gbk_symout.sv         75     Gray code bit not formed        gbk_tb_datapath_s16
m43    gbk_mon_stats.sv      168    Square carry subtracted         gbk_tb_mon_random_s16_1
m44    gbk_mon_stats.sv      188    Hit carry subtracted            gbk_tb_mon_random_s16_1
m45    gbk_mon_prbs.sv       191    Bit-error group carry           gbk_tb_mon_resync_s16
                                     subtracted
m46    gbk_mon_prbs.sv       282    Bad-word comparison turned      gbk_tb_mon_prbs_gaps_s16
                                     round
m47    gbk_cdr_fd.sv         226    Eye count less the ambiguous    gbk_tb_cdr_acquire_s16
                                     symbols
m48    gbk_cdr_fd.sv         303    Normalizing shift held          gbk_tb_cdr_acquire_s16
m49    gbk_cdr_detect.sv     62     Tap multiple 8 taken as 16      gbk_tb_cdr_track_s16
m50    gbk_cdr_detect.sv     288    Detector term valid held        gbk_tb_cdr_track_s16
m51    gbk_adapt.sv          111    Age counter loaded with 2       gbk_tb_adapt_random_s16_1
m52    gbk_adapt.sv          519    Restart on loss of lock         gbk_tb_adapt_lock_loss_s16
                                     dropped
m54    gbk_cal_skew_clip.sv  84     Clip count held in hard reset   gbk_tb_seq_clip_s16                Survives gbk_tb_seq_clip_s16 and
                                                                                                       gbk_tb_cal_skew_lock_loss_s16. Proof
                                                                                                       skew_m54 (section 3.7) shows by
                                                                                                       k-induction at 8 symbols that after
                                                                                                       a hard reset no output of
                                                                                                       gbk_cal_skew, and no register but
                                                                                                       the clip counts and heavy flags,
                                                                                                       differs from the original, because
                                                                                                       locked_all_r stays clear until the
                                                                                                       counts are cleared or reloaded
m55    gbk_cal_acc.sv        185    Residue pending valids held     gbk_tb_cal_handback_s16
m56    gbk_cal_acc.sv        190    Residue pending index held      gbk_tb_cal_handback_s16
m58    gbk_regs_apb.sv       360    PREADY held at its clear        gbk_tb_reset_hard
m59    gbk_seq.sv            182    Reset condition inverted        gbk_tb_seq_s16
m60    gbk_seq.sv            199    Acquired flag held              gbk_tb_seq_s16
m61    gbk_ffe.sv            105    Cursor range test inverted      gbk_tb_datapath_s16
m62    gbk_ffe.sv            106    Window select arms swapped      gbk_tb_datapath_s16
m63    gbk_cdr_detect.sv     204    Tap multiple 6 taken as 12      gbk_tb_cdr_track_s16
m64    gbk_cdr_detect.sv     267    Sample index offset negated     gbk_tb_cdr_track_s16
m65    gbk_cdr_fd.sv         125    Cross-product row select        gbk_tb_cdr_acquire_s16
                                     swapped
m66    gbk_cdr_fd.sv         128    Sign row shifted one bit short  gbk_tb_cdr_acquire_s16
m67    gbk_cdr_loop.sv       351    Window sum limits swapped at    gbk_tb_cdr_steps_sat_s16
                                     saturation
m68    gbk_cdr_loop.sv       490    False-lock judged and held      gbk_tb_cdr_acquire_s16
                                     tests swapped
m69    gbk_mlse_pkg.sv       201    Second-best compare inverted    gbk_tb_mlse_reorder_s16
m70    gbk_mlse_pkg.sv       208    End-vector bound clamp          gbk_mlse_s16
                                     inverted
m71    gbk_cal_acc.sv        275    Residue register held at a      gbk_tb_cal_handover_s16
                                     landing
m72    gbk_cal_og.sv         98     Live without the enable of the  gbk_tb_seq_gain_gap_s16
                                     cycle before
m73    gbk_regs.sv           612    Gain landing compared unequal   gbk_tb_cal_handover_s16
                                     to the interleave
m74    gbk_regs.sv           618    Cancel register reset           gbk_tb_cal_handover_s16
                                     inverted
m75    gbk_cdr_pkg.sv        99     Carry-save carries shifted two  gbk_tb_cdr_acquire_s16
                                     bits
m76    gbk_cdr_pkg.sv        106    Generate bits taken from one    gbk_tb_cdr_acquire_s16
                                     operand
m77    gbk_cdr_pkg.sv        109    Generate step of the prefix     gbk_tb_cdr_acquire_s16
                                     dropped
m78    gbk_cdr_pkg.sv        110    Propagate step of the prefix    gbk_tb_cdr_acquire_s16
                                     dropped
m79    gbk_cdr_pkg.sv        112    Sum carries shifted two bits    gbk_tb_cdr_acquire_s16
=====  ====================  =====  ==============================  =================================  ====================================

5.2 Results
-----------

``make mutants`` runs the table with the RTL's assertions in place, as every
test runs, and is a stage of ``make ci``. ``make mutants-tb`` runs it again
with ``SYNTHESIS`` defined in the copies and in the clean baseline, which
leaves out every assertion block of the RTL, so that a kill there comes from
the scoreboard, the model comparison or the testbench's own checks. It
applies the same rule, so a row that only an RTL assertion catches survives
there and fails it. The one exception is a row whose line is read by an RTL
assertion and by nothing else, which the eighth column of the table
(assertion_only) marks with its reason, and which may survive there. Rows
m15 and m16 are marked, because they change the reference address decode of
the register file (``decode()`` and the ``array_entry()`` that it calls),
which is called only by the assertion that compares it with the read
decode. ``make mutants-tb`` is not part of ``make ci``. The results of both
targets are given in the README, section 4.

6. Continuous integration
=========================

6.1 Stages
----------

``.ci/run`` installs what the run needs, checks the tools with ``make
check-tools`` and runs ``make ci``. The stages of ``make ci`` run in the
order of the table below. Each stage runs even when a stage before it failed,
and any failure fails the run. The proofs and the whole of ``make coverage``
start in the background as soon as ``make ci`` starts, and the formal and
coverage stages wait for them. ``make coverage`` builds its Verilator models
on every core, the 128-symbol builds first, and then runs its tests beside
the other stages. Each stage's time is written to ``build/ci/times.txt``.
The test runner logs the wall-clock and processor time of every run and
starts the longest runs first, so that no long run starts last and sets the
length of the stage.

===============  ================================  ==================================================
Stage            Work                              Pass criterion
===============  ================================  ==================================================
lint             Verilator and slang on four       No warning outside the waivers of
                 builds                            ``rtl/lint.vlt``
elab             The synthesis tool's checks on    No latch, combinational loop, undriven or
                 four builds                       multiply driven net
test             The tests of                      Every test passes (section 1.3), or fails and is
                 ``dv/tests/tests.txt``            listed in ``dv/tests/known_issues.txt``
mutants          Every row of the mutant table     Every row killed or waived (section 5)
                 and one baseline run of each
                 named test
formal           The ten proofs of section 3.7     Every proof passes
coverage         Verilator builds, then the        90 % of lines and of branches, before and after
                 tests of section 6.3              the waivers, or a listed known issue (section 4.1)
===============  ================================  ==================================================

The stage times of ``make ci`` are given in the README, section 4.2.

6.2 Runs outside make ci
------------------------

The long measurements and the studies are not part of ``make ci``. The long
measurements run for minutes to hours each, most of them at 128 symbols per
word, where a word costs far more simulation time, or over 10^7 symbols, and
together they would set the length of every CI run. The studies run the
reference model or a floating-point model to explain a design choice, and
some have no pass criterion. The figures of the long measurements are given
in the README, section 4. The targets are listed below.

======================  =====================  ================================================
Target                  Kind                   Pass criterion
======================  =====================  ================================================
make cal-residual       Long measurement, RTL  Every run meets the criteria of sections 3.8 and
                                               3.14
make bringup            Long measurement, RTL  Every run meets the checks of section 3.14
make cdr-acquire        Long measurement, RTL  Every acquisition locks within 4,000 cycles and
                                               holds 400 locked cycles without a slip
make cdr-lock-hold      Long measurement, RTL  LOCKED set at every poll over 200,000 cycles, no
                                               slip, rms phase error below 1/64 UI
make adapt-cdr-hold     Long measurement, RTL  Every one of the 24 windows of each run below
                                               1/64 UI rms, and the symbol errors of its 18
                                               bounded windows within the bound of section
                                               3.11, with the checks of
                                               gbk_tb_adapt_cdr_hold_s16
make adapt-snr          Long measurement,      Slicer SNR within 0.5 dB of the floating-point
                        model                  twin and BER within two times the twin's over
                                               10^7 symbols, with the twin making at least 100
                                               symbol errors (section 3.11)
make mlse-ber           Long measurement,      The criteria of section 3.9, over 10^7 symbols a
                        model                  run
make cdr-sweep          Long measurement,      Every start locks within 4,000 cycles without a
                        model                  slip, and the loop-open curve winds once (section
                                               3.10)
make mutants-tb         Mutant table without   Every row killed, waived or marked assertion-only
                        RTL assertions         (section 5.2)
make seq-sweep          Long measurement, RTL  Every run reaches DONE with no timed-out phase;
                                               the longest phase of each kind is reported, and
                                               other failures of a run do not fail the target
make cdr-hold-study     Study, model           Every window below 1/64 UI and every relock found
                                               in the runs with ACQ_UPDATES at its reset value
make skew-floor         Study, floating point  None, the floors are reported
make cal-noise          Study, model           None, the settle measures and their noise are
                                               reported
make mlse-window-short  Study, model           None, it shows that the window check can fail
======================  =====================  ================================================

gbk_tb_cal_skew_dd_ppm_p300_s16 and gbk_tb_cal_skew_dd_ppm_m300_s16 run 2.2
million cycles each on one core, so they are in ``make cal-residual`` and
not in ``make test``. gbk_tb_cal_skew_dd_p300_short_s16 of ``make test``
reaches the same decision-directed update with the CDR locked at +300 ppm
and the FFE adapting in 40,000 cycles, and gbk_tb_cal_reset_residual_s16_p300
checks the residuals 65,536 cycles after the offset enable.
gbk_tb_adapt_cdr_hold_s128 also runs for minutes, but it stays in ``make
test`` as the one check at 128 symbols of the CDR's phase error with every
adaptation loop running, and the runner starts it first.

``dv/tests/seq_sweep.txt`` holds the 40 bring-ups of ``make seq-sweep``,
``gbk_tb_seq_sweep_<pattern>_<offset>_<n>_s128``, from reset with START
only at 128 symbols, for the patterns ``gain`` and ``skew`` (the gain and
the skew extremes), the offsets ``ppm0``, ``p150``, ``m150``, ``p300`` and
``m300`` and four runs ``n`` of each on seeds 601 to 640, each with its own
sampling phase. They set the reset timeouts of the offset, gain and skew
phases (design document, section 5.6), and they run the checks of
``make bringup``, whose failures are listed in the README's known issues.

6.3 Runs left out in Verilator
------------------------------

``make coverage`` runs the tests of ``dv/tests/tests.txt`` in Verilator,
less the tests of ``VLT_SKIP`` in ``dv/verilator.mk``, which ``make test``
still runs in the simulator. ``make coverage VLT_SKIP=`` runs every test, and
its report lists the points that each test alone reaches. The tests left out
are listed below.

==================================  ============================================================
Test                                Reason
==================================  ============================================================
gbk_tb_adapt_cdr_hold_s128          A long run at 128 symbols, with a watchdog of 200,000
                                    cycles. gbk_tb_adapt_cdr_hold_s16 runs the same test in its
                                    place. Whether it reaches a point that no other test
                                    reaches is not measured.
gbk_dfe_s8, gbk_dfe_s128            The DFE bench at 8 and 128 symbols. The bench at 16 symbols
                                    reaches the same points of the DFE, so two Verilator builds
                                    are saved.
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
