.. =============================================================================
.. design.rst : microarchitecture and unit boundaries
.. =============================================================================

=================================
Grosbeak-RXDSP Microarchitecture
=================================

1. Units
========

The block is split into the units below. Each unit is one or more ``gbk_``
modules, and the shared parameters and types live in ``gbk_pkg``.

==========================  ==============  ===============================================================
Unit                        Module          Job
==========================  ==============  ===============================================================
Sample alignment            gbk_align       Reorder sub-ADC outputs, convert codes, zero bubbles
Correction                  gbk_corr        Fine offset and gain residues per interleave
FFE                         gbk_ffe         12-tap feed-forward equalizer across the word
DFE                         gbk_dfe         Speculative slicers, log-depth look-ahead, word carry
Symbol output               gbk_symout      Decision select, precoder inverse, Gray decode, output register
Coefficient bank            gbk_coef        Active set, derived thresholds, per-unit delay lines
Register file               gbk_regs        APB4 slave, shadows, trims, residues, status, interrupt
Soft reset copies           gbk_soft_reset  Registered copies of CTRL.SOFT_RESET, one for each unit
Delay line                  gbk_delay       Valid-qualified pipeline delay of words
Coefficient delay line      gbk_coef_line   Delay of a set field group, reset to its reset value
Carry-save tree             gbk_csa_tree    Rows reduced to two by 3:2 compressors, shared by several units
Offset and gain estimators  gbk_cal_og      Window, sums, update pass, trims and residues (section 5)
Skew estimator              gbk_cal_skew    Error against neighbour decisions, delay codes (section 8)
MLSE                        gbk_mlse        Windowed min-plus detector (section 6)
CDR                         gbk_cdr         Phase and frequency detectors, loop, lock (section 9)
Adaptation                  gbk_adapt       Capture, sign correlation and integrators (section 7)
Link monitor                gbk_mon         Error statistics and PRBS checker (section 10)
Sequencer                   gbk_seq         Phase order, timeouts and enables (section 11)
==========================  ==============  ===============================================================

2. Pipeline
===========

A word offered on ``i_adc_data`` in cycle ``t`` moves through the units as
listed below. Every unit has a fixed latency, and one word passes per cycle,
so the position of a word in the pipeline is a function of time alone.

==========  ============  =====================  =========
Unit        Input cycle   Output cycle           Latency
==========  ============  =====================  =========
align       t             t+1                    1
corr        t+1           t+3                    2
ffe         t+3           t+6                    3
dfe         t+6           t+10                   4
mlse        t+6           t+17                   11 (MLSE build only)
MLSE slot   t+10          t+17                   7 (MLSE build only)
symout      t+10 or t+17  t+11 or t+18           1
==========  ============  =====================  =========

Every unit passes a valid bit with its word. Valid bits and carried state,
such as the DFE's previous decision and the precoder's previous decision, are
cleared by either reset. Registers that hold only sample data are not reset,
because valid qualifies them, and the FFE treats a neighbour word whose valid
is low as zeros.

3. Coefficient delivery
=======================

``gbk_regs`` holds the shadow set and pulses ``o_commit`` with the group mask
in the cycle after a COMMIT write. ``gbk_coef`` copies the named groups into
its active set at the end of that cycle, so the active set in cycle ``v`` is
the set of the word offered in cycle ``v``. It then delays the set to each
unit by that unit's input cycle offset: 3 cycles to the FFE, 6 to the DFE
(with the speculative thresholds derived inside the delay), and 10 or 17 to
symbol output. Each unit receives the set in the same cycle as the word it
belongs to and carries it along with the word. The MLSE is the exception,
with a delay of 5 cycles, because it registers its own copies of the
references (section 6.4). A 5-bit set identifier travels with every copy, so
assertions and the swap proof can check that every stage of a word used one
set.

The active set and its delay lines are reset only by hard reset. Soft reset
therefore loses no commit, and a commit made during soft reset reaches the
first word after it.

Residues are used in a single stage of ``gbk_corr``, which registers them once
together with the constant row derived from them, so a residue change is
word-aligned by construction.

4. Word boundary carries
========================

Only three values cross a word boundary on the main path: the previous and
next words' samples in the FFE window, the DFE's last decision and the
precoder's last decision. The FFE always waits for the next word, so its
latency does not depend on the cursor position. The DFE resolves a whole word
with a parallel prefix of decision maps, and the loop from one word to the
next is a single four-way select of the carried decision.

5. Offset and gain calibration
==============================

The offset and gain estimators are split into the modules below. The
behaviour at the ports and registers is given in the interface datasheet,
section 9, and this section covers only how it is built.

==================  ==============================================================
Module              Contents
==================  ==============================================================
gbk_cal_og          Enables, gear stages, the stages of the update pass
gbk_cal_window      Window sequence, transition counts, floors, pass slots
gbk_cal_sums        Per-interleave sums and clip counts, gain reference
gbk_cal_acc         One loop's accumulators, outputs and residue delay
gbk_cal_pkg         Widths, accumulator format and clamps
==================  ==============================================================

5.1 Window and sums
-------------------

The window runs as a small state machine (idle, wait, open, pass) with a
counter of counted words and a counter of cycles since the window's last
word. Every counted word is registered once as pair sums, pair magnitudes, a
transition count and clip flags, and the next cycle adds them into the
per-interleave sums. The sums are wide enough for the longest window
(2^16 samples), so they need no clamp. The clip flags come from the
alignment stage and are delayed two cycles to meet the corrected samples.

The transition count of a word is a popcount of ``S-1`` slice comparisons,
registered before it is added to the window and sub-window counts. Both
counts are exact (22 bits at 128 symbols), and the floors are turned from
densities into counts once per window, in the cycle after the restart, by a
product with the constant ``S-1`` and a shift. The floor comparison of the
last word is made in the cycle after, so the close is registered two cycles
after the last word.

The sums are cleared in the cycle after the restart from a registered copy
of it. The restart depends on the enables of the same cycle, and clearing
from it directly put the enables in front of every sum adder. Nothing is
added before the first counted word, seven cycles after the restart. The
registered clear and the counted-word flag are held in one copy for every
eight interleaves, and the copies are kept, because one flag loaded the
enables of every sum bit.

5.2 Update pass
---------------

The pass handles one interleave per cycle, which is allowed because it runs
once per window. The gain reference is formed in the three cycles after the
close. Each group of eight masked sums is reduced to carry-save form in the
close cycle, the groups are reduced to one carry-save pair in the next, and
the pair is added in the third. The leading one of the reference is found
in the cycle after that. The pass then has six stages per interleave,
listed below with the cycle of interleave ``k`` after a close in cycle
``e``.

=======  =======  =========================================================
Stage    Cycle    Work
=======  =======  =========================================================
Fetch    e+1+k    Select the interleave's sums
Product  e+2+k    Form ``n * ABS`` in carry-save form
Read     e+3+k    Shift the offset error, form ``n * ABS - T``, offset
                  correction for the settle test
Scale    e+4+k    Shift the gain error by the leading one, gain correction
                  for the settle test
Write    e+5+k    Add both updates to the accumulators, clamp, derive trim
                  codes and residues, add both corrections to their block sums
Judge    e+6+k    Write the block sums back, compare them with four times the
                  bounds
=======  =======  =========================================================

The sums hold still from two cycles after the window's last word, so the
fetch can run two cycles ahead of the read. The product and the subtraction
of ``T`` are split because a multiplier and a subtractor in series do not fit
one cycle at the word clock. A single-cycle gain reference, eight masked
sums and a carry chain, missed the clock at 128 symbols, which is why the
pass starts a cycle later than the sums would allow. The gain shift has a
stage of its own for the same reason, because the shift, the accumulator's
carry chain and its clamp in one cycle left no margin.

The fetch selects one of ``I`` sums through a multiplexer and the write
selects one accumulator per loop the same way, so the logic per interleave is
only the registers and their write enables. Each barrel shift is a single
instance shared by all interleaves. Both steps are clamped to 20 bits and
subtracted from the accumulator, which leaves every clamped result unchanged,
keeps the adder narrow and avoids negating the wide shifted value. The delay
line of a residue holds the accumulator's fraction, and the gain residue's
constant product is formed on the way out of it, off the update path.

The settle test takes the correction before the loop gain from a second
shifter beside each loop's own, by the window length for the offset and by
the leading one for the gain, and clamps it to 14 bits. Each loop keeps a
16-bit block sum per interleave, 2,048 flip-flops for both loops at 128
symbols. The sum of the interleave is read a stage ahead into a register,
so the addition at the write stage has only registers at its inputs, and
its result is registered again before it is compared with the bound. The
comparison therefore has a stage of its own, and the settled bits are
written at the end of cycle ``e+I+5``, one cycle after the last write. A
block starts by adding to zero instead of the stored sum, so the sums are
never cleared and the sums left by a partial pass or by the first judged
window do no harm. A flag per loop records that the enable held from the
write of interleave 0, and only a pass seen whole is counted. Another
collects over the block the windows in which every interleave was heavily
clipped (for the gain loop, every window with ``T`` of 0) and, in the
block's fourth window alone, the interleaves above the bound, because only
that window's sums are complete.

The write stage reads the slot's accumulator a cycle ahead into a register,
so the selection of one of ``I`` accumulators stays off the update. The new
accumulator, trim code and residue are written into their arrays a cycle
after the update, from replicated registers, while a bypass shows them on the
outputs in their own cycle. The gain shift amount and the clip flags that mask
the gain reference are replicated as well, so that no register drives more
than about ten loads. Synthesis would merge such copies, so they are kept.

5.3 Trims, residues and ownership
---------------------------------

The trim ports are driven by the trim registers of ``gbk_regs``, which hold
the codes in force and are also the stored values that the loops start
from. While a loop owns its field, and in the cycle after its enable clears,
the register takes the loop's code in every cycle. Otherwise it holds, and a
TRIM write changes only the fields that its strobes select.

A loop's own outputs come from its registers in every cycle after an enabled
or live cycle and from the stored values otherwise, and those registers and
the accumulators load the stored values in every cycle in which the loop is
not live. The select is a register, so the enables never reach the outputs
in the same cycle. At an enable the trim register therefore takes back the
value it already holds, and at a disable it takes the loop's last code,
which the loop shows for one more cycle. Soft reset changes neither the
enables nor the registers. No trim port moves in any of these cycles, and
``gbk_regs`` asserts that a port holds whenever no loop owns it and no TRIM
write arrives.

The trim register puts one cycle between a loop's update and its port. A
residue change therefore waits in a delay line of ``TRIM_LATENCY + 1``
entries (five) of interleave number and accumulator fraction, which
suffices because the pass writes at most one interleave per cycle. Only hard
reset clears it, so a soft reset in the middle of a pass never leaves a trim
code without its residue. For the same reason the window after a pass
restarts one cycle later than the pass alone would need, so that the last
interleave's new code is on its port at the restart. Residues stay inside
the block and reach the correction through the register file's ownership
select, which is timed as an internal path.

A change leaves the line in its own cycle whether or not its loop is still
live. The loops and the register file exchange the signals below for it.
Both lines shift the pass's interleave in every cycle, so the landing
changes of the two loops always share one interleave, which ``gbk_cal_og``
asserts.

====================  ==========  ==============================================
Signal                Source      Content
====================  ==========  ==============================================
``o_res_land``        gbk_cal_og  One valid bit per loop, the interleave, and
                                  the residue of each loop, landing at the end
                                  of the cycle
``o_cal_res_cancel``  gbk_regs    One bit per loop and the interleave of a TRIM
                                  or RES write that was not ignored, a cycle
                                  after the write
====================  ==========  ==============================================

The register file writes a landing change into its residue after it takes
the loop's outputs and before a hand write, so a RES write of the same cycle
wins. While the register file follows the loop, the same value arrives once
from the landing and again a cycle later from the loop's outputs. A TRIM or
RES write that is not ignored drops a change of its interleave that lands in
its own cycle, in the fields it writes. The cancel is then registered, and
each loop compares it with every entry of its line, the last one included,
so the later changes are removed before they can land. Registering keeps
the APB decode off the line. A cancel never reaches a live loop, because
hand writes are ignored while the loop is enabled, and ``gbk_cal_acc``
asserts it.

Every load of the accumulators and of the loop's residue registers takes the
change that lands in the same cycle. A loop is live only after two enabled
cycles, and a loop that was live shortly before is held back further, until
the seventh cycle after its last live cycle. The last change of that cycle
lands at the end of the fifth cycle after it, inside a load. The sixth cycle
is kept for the register that reads the accumulator ahead of the write,
which takes the accumulator as loaded a cycle earlier while the loop is not
live. The wait comes from a six-cycle history of each loop's live flag, not
from the contents of the line, so its length does not depend on which
interleaves the pass wrote or a hand write cancelled. During the wait the
register file already owns the stored values, which therefore cannot change
under the load except by a landing change. The settle test follows the
enable and is not held back.

While a loop is live, ``gbk_cal_acc`` asserts that every interleave without
a change in flight has the trim code on its port and the residue in force
that its accumulator gives. An interleave loaded and not updated since must
instead have an accumulator equal to the load of that pair, because a
hand-written residue may lie outside the loop's range. It also asserts that
a loop goes live with an empty line and with no change landed in the cycle
before, and ``gbk_regs`` asserts that a residue holds unless its loop owns
it, a change lands or a RES write arrives. The top-level tests
gbk_tb_cal_handover_s16 and _s128 check the hand-over against the model in
every cycle of an update pass (make test).

The skew estimator has no live delay of its own, so it drives the stored
codes in its first enabled cycle and loads its accumulators from them at the
end of that cycle, as it does in every disabled cycle. A TRIM write that
completed just before the enable is therefore kept. The stored codes come
from the trim registers, so this path back into the estimator makes no
combinational loop. The PI_CODE register follows the same pattern for the
CDR: it takes the live code for one cycle after CDR_CTRL.EN clears, while
the CDR holds its phase, so the last phase update is handed over.

5.4 Choice of the schedule
--------------------------

The loops must remove up to 6 LSB and 12 % (twice the start error, because
gain is measured against the average) within 65,536 cycles and then sit below
0.25 LSB and 0.5 % rms. With a window of 4,096 words and a shift of 3 alone,
the offset would shrink to only 12 % of its start value in that time, so the
gear schedule begins with a shift of 0, which removes the measured offset in
one window, and doubles the window at each stage. The gain update's
normalization by the reference's leading one leaves its loop gain between
0.64 and 1.28, which stays stable at a shift of 0.

The heavy-clip count of half a window was chosen because a healthy interleave
with a 6 LSB offset and a 6 % gain error already clips a few per cent of its
samples at the start. A count of a sixteenth of the window would freeze such
an interleave for good, because it stops the very loop that would end its
clipping, while an interleave held at full scale clips in every word.

5.5 Settle test
---------------

A settled bit says that a loop has removed its start error down to the
noise of its windows, so the measure that it is judged on must have a
window-to-window noise well below the bound, and the bound must lie below
the start error. Release 1.0 judged the largest correction of a single
window, and that correction of a running loop carries more noise than the
window alone. At a shift of 0 the loop puts the noise of each window back
into its error, so the next correction holds the noise of two windows. The
gain corrections of the running loop at 512 and 1,024 words lay above the
gain bound of 160 in most windows, and the gain phase of a bring-up from
reset at 128 symbols ended on its timeout in 3 of the 15 residual runs.

The loops now judge the sum of their corrections over blocks of four
windows, against four times the bound, as the interface datasheet gives in
sections 9.7 and 10.6. The first window judged after an enable is left out.
Over the windows of a running loop the corrections sum to the change of its
error divided by its gain, so a block that held the first window would
carry a quarter of the start error whatever the loop did after it. An
offset start error of 6 LSB reads as 384, and a quarter of it lies below
the offset bound of 128. Without the first window, the first block begins
after the first update, which at a shift of 0 removes most of the start
error. A sum over two windows was also tried and left the gain loop above
its bound in 19 of 256 windows at 512 words.

``make cal-noise`` runs the offset and gain loops on the 20 dB channel with
no sub-ADC errors, held at each gear stage with its window and shift, and
the skew loop at SKEW_SHIFT 2 on the reset coefficient set with an ideal
CDR. The table below gives the largest measure over the interleaves of each
window or block, in 1/16 of a trim or delay code, from ``make cal-noise``
on commit ``1af803c`` (32 windows after 8, on 8 seeds for offset and gain
and on 4 for skew). The single-window figure is the largest correction of a
window, and the block figure is a block sum divided by four.

======  =====  ======  ==========  ============  =========  ===========  =====
Window  Shift  Loop    Single max  Single above  Block max  Block above  Bound
======  =====  ======  ==========  ============  =========  ===========  =====
512     0      Offset  269.0       82 of 256     48.2       0 of 64      128
1,024   1      Offset  177.0       6 of 256      52.8       0 of 64      128
2,048   2      Offset  123.0       0 of 256      33.8       0 of 64      128
4,096   3      Offset  89.0        0 of 256      23.8       0 of 64      128
512     0      Gain    447.0       255 of 256    95.2       0 of 64      160
1,024   1      Gain    353.0       71 of 256     93.0       0 of 64      160
2,048   2      Gain    209.0       7 of 256      54.8       0 of 64      160
4,096   3      Gain    143.0       0 of 256      53.8       0 of 64      160
1,024   2      Skew    57.0        5 of 128      31.2       0 of 32      48
2,048   2      Skew    46.0        0 of 128      21.2       0 of 32      48
4,096   2      Skew    39.0        0 of 128      14.8       0 of 32      48
======  =====  ======  ==========  ============  =========  ===========  =====

The reset bounds are kept. The largest block measure seen is 0.41 of the
offset bound, 0.60 of the gain bound and 0.65 of the skew bound, and
each bound still lies below its start error. An offset of 6 LSB reads as
384, a gain error of 12 % against the average as 250 to 490, depending on
where the gain reference lies between two powers of two, and a skew of 4 ps
against interleave 0 as about 500. With the reset windows the offset and gain loops settle at
the end of the fifth window that they judge, in stage 1, when the first
block is below its bound. The same program runs the offset and gain phases
from start errors at the ends of the ranges with both rules. With the
release 1.0 timeouts the single-window rule let the gain phase time out in
1 of 4 runs each of the random and gain_extreme patterns, and the block rule
ended every phase on its settled bit at the end of its first block, in
3,452 cycles. The program starts each phase at a restart, while in the
block the gain phase starts with one longer window (section 5.6).

5.6 Phase budget
----------------

The calibration target counts 65,536 cycles from the cycle in which the
sequencer sets OFS_EN. The budget below is computed for 128 symbols with a
valid word in every cycle, where a window of ``2^L`` words takes
``2^L + 76`` cycles from restart to restart (section 9.1 of the interface
datasheet), so windows of 512, 1,024, 2,048 and 4,096 words take 588, 1,100,
2,124 and 4,172 cycles.

==============  ==================================================  ======  =======
Phase           Windows                                             Cycles  Ends by
==============  ==================================================  ======  =======
Offset          First window and one block: 4 of 512, 1 of 1,024    3,452   3,452
Gain            First window of 1,024, then 3 of 512 and 1 of       3,964   7,416
                1,024
Skew            CDR lock within 4,000 cycles, the window open at    36,828  44,244
                lock, the first update and two blocks of four
==============  ==================================================  ======  =======

The gain phase starts with a window of the offset loop's length, because
the settled bit is written in cycle ``e+I+5`` and GAIN_EN reaches the loops
a cycle after the restart of the next window, which the offset loop alone
has then set to 1,024 words. The gain loop then sets the window length,
because it is the lowest stage, and it judges its first block at the end of
its stage 0. In the skew phase the windows are 1,024 words long for three
more windows, then 2,048 words for four and 4,096 words after that. A
decision-directed window is accepted only when the CDR was locked from
three cycles before the close before it, so the window that is open when
lock comes is lost. With lock at 4,000 cycles that is the fourth window of
the phase, the first update follows in the fifth, and the two blocks end
with the ninth and the thirteenth window. The skew loop's first block holds
the updates at a shift of 1, whose estimates still carry a large part of a
start error of 4 ps against interleave 0, so the budget counts a second
block, which is what the bring-up runs show (section 11.1).

The residuals 65,536 cycles after OFS_EN do not depend on where the phases
end, because every loop goes on running in its tracking stage after its
phase. In the worst case above the skew loop has made nine updates by
44,244 cycles and five more by the target, four at a shift of 1, which
remove about 0.42 of the error each, and the rest at a shift of 2, which
remove about 0.21 each. Together they leave about 1 % of a start error
of 1.6 ps rms, against interleave 0, or 0.02 ps. The floor study of
section 8.1 puts the tracking floor near 0.07 ps, so the two add to below
0.1 ps against the target of 0.2 ps.

The phase lengths of the bring-up runs (``make bringup``) and the residuals
of the calibration runs 65,536 cycles after OFS_EN (``make cal-residual``),
both at 128 symbols from reset with only START written, are given in the
test plan, section 3.14.

The gain loop follows the skew, because a skewed interleave samples a
different point of the pulse and reads a different mean magnitude. It
tracks in its stage 3 while the skew loop converges, with a time constant of
about ten windows. This is the tightest part of the budget and is checked
by the residual runs at 128 symbols, not by this computation.

6. MLSE detector
================

The detector is split into the modules below. Its behaviour is given in the
interface datasheet, section 13, and this section covers how it is built.

==============  ========================================================================
Module          Contents
==============  ========================================================================
gbk_mlse        Instances of the front, the trees and the blocks, and their wiring
gbk_mlse_front  Reference copies, previous word's segment, word control, samples and
                references held for the blocks, start-vector selection
gbk_mlse_tree   One segment's branch metrics, products over spans 2, 4 and 8, start
                vectors, and in the end tree the next word's end vector
gbk_mlse_block  One block's down-sweep, second branch metrics, decisions
gbk_mlse_pkg    Metric widths, min-plus products, four-way minimum
==============  ========================================================================

The coefficient bank derives the 16 references in the last two stages of the
MLSE delay line (alpha products, then the sums), so they reach the detector
in cycle 5, one cycle ahead of the word's FFE outputs. The front registers
them in cycle 6 as one copy for each segment tree (section 6.4).

6.1 Segments and blocks
-----------------------

The extended word of ``S + 32`` symbols is cut into ``S/16 + 2`` segments of
16 symbols. Each segment has a tree (``gbk_mlse_tree``) that registers the
segment's branch metrics from its samples and its copy of the references.
From them it forms the min-plus products over aligned spans of 2, 4 and 8
symbols, 14 matrix products in all, and beside them the two vectors that
start from equal metrics at the segment's far end, one level per cycle. The
forward start vector of a segment is the warm-up of the block after it, and
its backward start vector the traceback of the block before it. The front
keeps the previous word's last segment for its tree. The previous word's
segment only needs its forward vector and the next word's segment only its
backward vector, so synthesis of the whole block keeps 12 and 11 of their
products.

Each block (``gbk_mlse_block``) receives its two start vectors in cycle 12,
as the front selects them, and runs a four-level down-sweep, spans 8, 4, 2
and 1, over its own segment's products. The forward and backward vectors of
all 16 symbols are registered in cycle 16 and the decisions in cycle 17.

The next word reaches the detector one cycle after the word itself, so its
segment's branch metrics are registered in cycle 8 by the end tree
(``gbk_mlse_tree`` with ``END_GIVEN`` set). The end tree registers the end
vector, the row minimum of that segment's last symbol, in the same cycle,
which brings its backward start vector to cycle 12 with the others. Of two
references ``a`` and ``b`` with ``a < b``, the sample ``y`` is nearer to
``a`` (or tied) exactly when ``2y <= a + b``, so the front registers the
bounds of each pair (``end_split_r``) from the references in cycle 7, as the
next word's samples arrive, and passes them to the end tree with a copy of
the references of their own (``end_target_r``). The row minimum is then one
select of the symbol's error magnitudes by the sample's side of each bound.
Equal references always select the lower index, which keeps the select
one-hot on every tie. The selected magnitudes are squared in cycle 9, in
front of the add of the first backward step. The other trees leave the end
inputs unused and take the row minimum of their last span-2 product
instead.

6.2 Stages
----------

The table below lists the work of each cycle. Every cycle after the branch
metrics holds at most one min-plus level: an add and a four-way minimum
taken with six parallel comparisons and a one-hot select.

=========  ===================================================================
Cycle      Work
=========  ===================================================================
7          Branch metrics of the previous word's segment and the own segments
8          Products over span 2. Next word's branch metrics and last row minimum
9          Products over span 4. Start vectors over span 2
10         Products over span 8. Start vectors over span 4
11         Start vectors over span 8
12         Start vectors over span 16, gated by the neighbour words' valid
13         Down-sweep level 1 (span 8)
14         Down-sweep level 2 (span 4). Error magnitudes formed again
15         Down-sweep level 3 (span 2). Squares of those magnitudes
16         Down-sweep level 4 (single symbols)
17         Sum of forward and backward vectors, least level, decision register
=========  ===================================================================

Products are held from the cycle they are formed to the level that reads
them: span 2 for six cycles, span 4 for four and span 8 for two or three. The
single-symbol matrices would need eight cycles of 224 bits per symbol, so the
front holds the samples (8 bits per symbol) and the references to cycle 13
instead, and the blocks form the branch metrics a second time over two
cycles.

6.3 Metric widths
-----------------

Every metric is an exact sum of a known number of branch metrics, so the
widths below follow from the number of terms, and nothing but the error
magnitude is saturated. The combinational logic works on the 19-bit type,
and each register keeps only the bits that its bound allows. Assertions in
the tree and block modules check every bound on valid words.

=====================  =======  ===========  =======
Metric                 Terms    Bound        Bits
=====================  =======  ===========  =======
Branch metric          1        16,129       14
Product, span 2        2        32,258       15
Product, span 4        4        64,516       16
Product, span 8        8        129,032      17
Start vector           16       258,064      18
Down-sweep vector      32       516,128      19
Decision sum           48       774,192      20
=====================  =======  ===========  =======

The error ``y - ref`` takes 11 bits and its magnitude is clamped to 7 bits
before the square, so the squarer is 7 by 7 bits.

6.4 Timing and size
-------------------

Every symbol of a word compares its sample with the same 16 references, and
each of the first 16 samples also feeds the next word's segment and its row
minimum. With one register behind each of these signals the branch metric
paths had ample slack with an ideal clock, but lost most of it to wire load
in the layout estimate. The detector therefore reads the registers below,
each of which drives a single tree, or the detector alone. All but the
sample copy of the FFE are in ``gbk_mlse_front``.

=========================  ======  ================================================================
Register                   Cycle   Readers
=========================  ======  ================================================================
``target_copy_r[b]``       6       Branch metrics in the tree of segment ``b``, 16 symbols
``target_copy_r[S/16]``    6       Previous word's tree, and the reference delay line
``target_copy_r[S/16+1]``  6       The two copies below, and the end vector's bounds
``next_target_r``          7       Branch metrics in the end tree
``end_target_r``           7       Error magnitudes of the next word's last symbol, in the end tree
``y_mlse_r`` (FFE)         6       The detector only, never the DFE, CDR or delay lines
=========================  ======  ================================================================

The coefficient bank sends the MLSE set in cycle 5, one stage earlier than
the other units' sets. The copies then hold the word's own set in cycle 6,
so every decision of a word still depends on one set (interface datasheet,
section 13.6) and the latency is unchanged. Every copy carries the ``keep``
attribute, because synthesis otherwise joins registers that always hold
equal values. Assertions in ``gbk_mlse_front`` check each reference copy
against the set it was loaded from, and one in ``gbk_ffe`` checks the sample
copy against the main output.

The second branch metrics still read the one reference register at the end
of the delay line, in cycle 13. Kept copies of it, one for each block, were
tried in a synthesis of the detector alone and left those paths with less
slack, not more.

The deepest logic is the branch metric cycle of each segment, which chains
the error, its clamp and the square. It is placed in the tree, right behind
the tree's inputs, because the layout pads every unit input for hold against
the unit's own clock tree (section 12.2). There the logic's own delay counts
toward that hold margin, while a unit input that loads a register directly
would be padded by the whole latency on top of the logic in front of it. The
blocks split the same work over cycles 14 and 15, and the next word's last
row minimum stops at the clamp and one select, so neither adds to it.

The block magnitudes take 1,792 registers a block (7 bits for each of 256
branch metrics), of which holding the samples one cycle less returns 128.
The held products over spans 2 and 4 make up about half of the detector's
registers. Built as its own top at 16 symbols, the tree synthesizes to
132,323 cells, the end tree to 134,156 and the block to 88,738, and the front
to 7,837 (``make pnr`` on ``ab633f9``). The trees and the block are the
largest units of the layout (section 12.2).

The table below gives the detector's worst paths in ``make synth`` on commit
``ab633f9``. The previous word's branch metrics start at the held samples
(``y_r``), because synthesis merges the register of the previous word's
segment with the first stage of ``y_r``, which loads the same samples.

==========  ==========================================  =========  ==========================================  =========
Build       Worst path, ideal clock                     Slack, ps  Least of the layout estimate's paths        Slack, ps
==========  ==========================================  =========  ==========================================  =========
Default     Own segment's branch metrics from the       +178.2     Own segment's branch metrics from a         +218.1
            FFE's sample copy                                      reference copy
No monitor  Previous word's branch metrics from the     +224.6     Own segment's branch metrics from a         +236.2
            held samples                                           reference copy
==========  ==========================================  =========  ==========================================  =========

7. Adaptation
=============

Adaptation works on one captured word at a time and returns at most one
write of the active set per capture. ``gbk_adapt`` holds the capture
registers, the schedule, the commit tracking and the integrators,
``gbk_adapt_sums`` forms the error signs and block sums,
``gbk_adapt_gear`` keeps the gear and the settle window of each loop, and
``gbk_adapt_burst`` the bursts and holds of tracking. The arithmetic is
the one of the interface datasheet, section 12.

7.1 Schedule
------------

The engine takes the word's data from the main path as the word passes, so it
needs no copy of the FFE or the DFE. Ages in the table below count cycles
from the capture cycle ``u``, in which the word's corrected samples leave the
correction stage. ``B`` is ``S/16``, and ``M`` is 0 without the MLSE and 7
with it.

===================  ================================================================
Age                  Work
===================  ================================================================
0                    Signs of the word's samples and of the previous word's last 11
                     samples, the word's cursor and alpha (a 3-stage copy of the
                     active set)
1                    Signs of the next word's first 11 samples
7                    FFE outputs, levels, and the post-cursor terms ``b (2j - 3)``
                     and ``(A L[j] + 32) >>> 6`` for the four previous decisions
7 + M                Selected decisions and MODE.MLSE_EN of the word
8 + M to 7 + M + B   Stage A, one block of 16 symbols a cycle: error signs, and the
                     27 sample signs that the block's taps reach
9 + M to 8 + M + B   Stage B: block sums added into the word's sums
9 + M + B            Settings, floor check and the sums scaled by their steps
                     (cycle ``U-2``)
10 + M + B           Candidate values of all 18 coefficients (cycle ``U-1``)
11 + M + B           Update cycle ``U``: commit gating, burst or hold choice, held
                     codes, all registered in the write stage
12 + M + B           Write cycle ``U+1``: compare with the active set, drop gating
                     and the write into the active set
===================  ================================================================

Only signs are kept of the samples, so the capture holds 2 bits per sample,
8 bits per FFE output and 2 bits per decision, about 1,600 flops at 128
symbols.

7.2 Timing
----------

Each cycle holds one short step. Stage A is a 4-way select of the level and
of the post-cursor term, a three-input add of 12 bits and a sign. Stage B is
a tree of 16 signed values in {-1, 0, 1} per sum and an 8-bit accumulate.
The scaled sum is saturated to 18 bits in cycle ``U-2``, which changes no
result, because any step beyond twice the integrator's range saturates the
integrator from every value it can hold. The integrator's 19-bit add and
clamp then run alone in cycle ``U-1`` into registers. Cycle ``U`` chooses per
group between the candidate, the held code and no write, and registers the
choice in the write stage, so no path from the burst counters reaches the
coefficient bank. Cycle ``U+1`` compares the registered values with the
active set to find the groups that change, gates them and hands them to the
bank's merge and the set identifier's increment.

Stage A takes its block through an AND-OR mux whose one-hot select comes
straight from flip-flops. The select of block ``j`` is decoded from the next
value of the age in the cycle before age ``8 + M + j`` and registered. Each
block has four copies of its select, one for every four symbols and the
matching quarter of the 27 slice positions, so that no copy gates more than
62 data bits. The copies are marked to be kept, because synthesis joins
equal registers otherwise. With a single decode of ``busy_r`` and the age,
one inverter drove 165 loads and held the worst path of the design by the
layout estimate (+55.8 ps).

The results of ``make synth SYNTH_BUILDS=no_mlse`` for adaptation after the
change are given in the table below, with an ideal clock.

=================================  =========  ==========================================
Endpoint                           Slack, ps  Start
=================================  =========  ==========================================
Worst in adaptation                   +234.4  Burst sum to the write stage
Worst stage A error sign              +248.4  Block select copy
=================================  =========  ==========================================

In that run no path ending in adaptation is among the four worst register
paths of the layout estimate, which end at +27.3 ps, so the estimate gives no
closer figure for the unit.

Computing the candidates two cycles ahead of the write is exact. A group
whose active values differ between ``U-1`` and ``U+1`` has had a commit in
one of those cycles, and every commit from the captured word to the write
drops that group's write, while no other write can be in flight. A new
capture can start in cycle ``U+1`` beside the pending write, because its own
candidates are formed many cycles later.

7.3 Commits, resets and identifiers
-----------------------------------

The engine keeps the commit masks of the last three cycles, so that at the
capture it knows the commits that reached the active set after the captured
word was offered, and it ORs every later commit into a stale mask until the
update cycle. A commit in the write cycle itself wins in the bank and is also
masked in the write stage. Each commit sets the fractions of its groups to one
half and restarts the bursts of their loops. The fractions of a write change
in the write cycle with the values, so a dropped write leaves both.

Either reset, a cleared ADAPT_CTRL.EN and the loss of CDR lock while the CDR
is enabled abandon the word in flight. In the write cycle the same conditions,
and the freeze bit of a loop for that loop's group, drop the pending write.
The lock qualifier is ``cdr_status.locked`` of the CDR, which the CDR clears on
every slip, disable and reset. A write dropped for lost lock also restarts
every burst, since its burst sums were taken on decisions that can no longer
be trusted. Soft reset also clears the fractions and the update count, and the
active set keeps the adapted values.

The age counter of the capture has no reset. Every read of it is qualified by
``busy_r``, which both resets clear, and an idle engine loads it with a
constant. The block selects of the sums are cleared while idle for the same
reason. The formal proof ``adapt_m25`` shows the unit equal to a copy in
which every read of the age is masked by ``busy_r``.

A write names only the groups in which a coefficient changes, so SET_ID
moves only when the active set does. The 5-bit identifier cannot repeat
within the 17 cycles of the longest delay line even at one write per cycle,
and the swap proof drives adaptation updates in every cycle beside the
commits.

7.4 Gears, settling, bursts and holds
-------------------------------------

``gbk_adapt_gear`` holds the gear and the settle window of each of the four
loops. A loop's gear is a 16-bit count of its acquisition updates, compared
with ACQ_UPDATES in every cycle. In cycle ``U-2`` every sum is scaled by both
steps of its loop, and the gear selects one of the two results, so the
compare runs beside the shifts instead of in front of them.
Every cycle in which the loop is stopped or restarted clears its state,
which returns it to acquisition without an edge detector while ACQ_UPDATES
is above zero, and the sequencer restarts a loop simply by freezing it for a
cycle or more. With ACQ_UPDATES at zero it tracks from its first update.

In tracking, each of the 18 coefficients has a 20-bit window sum, which
holds 4,096 sums of 128 exactly and saturates beyond. The block sums and
freeze bits of a capture are held from cycle ``U-2``, and a window sum moves
only in an update cycle, so ``A + G`` is registered in cycle ``U-1``. A window
cleared in cycle ``U-1`` is accounted for in cycle ``U`` by a registered flag
per loop, which selects ``G`` alone, so the RESTART decode of an APB write
reaches no adder. The flag follows the clear condition and not a window
close. That is exact because the engine holds one capture in flight, so
counted updates are at least the processing time apart and none falls in
the cycle after a close. The formal proof ``adapt_gap`` shows that no loop
has counted updates in consecutive cycles, and that the sums and freeze bits
do not change in an update cycle, for every input sequence. The update
cycle then compares ``A'`` with the settle bound and its negative and ANDs
the results over the loop, which needs no magnitude. The bound is LIMIT times the build constant
``max(1, S/16)``, which is a wired shift at 16 and 128 symbols, and its
largest value (524,280) still fits the 20-bit window sum. The window counts
are 12 bits wide, because WIN_LOG2 is held to 12 by the register file.

``gbk_adapt_burst`` keeps the burst and hold phase of each loop, its count
of updates and a 23-bit sum of codes for each coefficient. Cycle ``U-1``
only registers the candidate codes. Cycle ``U`` adds them to the sums and
forms the held code as ``((A >>> (BL-1)) + 1) >>> 1``, which equals the
rounded mean, so the shift runs beside the add and the rounding is a 10-bit
increment. The end of a burst is found by comparing the count with
``2^BL - 1`` rather than the incremented count with ``2^BL``.

Because each group of the active set belongs to exactly one loop, the loop's
phase in cycle ``U`` chooses per group between the integrator's candidate,
the held code and no write. The phase, the count and the settings read in
cycle ``U-2`` are registers, so the choice adds no input to the update
cycle's paths, except for the gear's compare, which gates a burst's last
update because a loop that leaves tracking in its update cycle updates as a
plain one. The lengths are registered at a burst's first update and at its
last, so a count never passes its end and the mean of exactly ``2^BL`` codes
needs no clamp.

A settle rule on the codes was rejected. With 14 coefficients adapting, a
sign-sign update changes some code almost every time, so a rule that waits
for unchanged codes never fires. The window sum of a coefficient is the
distance that the loop has moved it over the window, in units of the
tracking step, and it stays near zero only when the loop has stopped
walking.

7.5 Tracking study
------------------

With the tracking step running, the 20 dB channel lost 1.05 dB of slicer
SNR against the floating-point twin, and the stopped set only 0.22 dB. A
sign-sign loop on an 8-bit code whose optimum lies between two codes toggles
between them, and the duty cycle, not the step, places the optimum. Two
remedies were tried on the fixed-point model with the measurement program of
``make adapt-snr`` (128 symbols, 10^7 symbols scored, seed 1 unless stated).

A scaling that uses more of the 8-bit range cannot be had on this channel.
The FFE output already carries the outer level 96 plus the post-cursor term
``3 b`` of about 27 that the DFE removes, which is 123 of the 127 that ``y``
can hold. With the rounded MMSE taps frozen, the gap is 0.66 dB at the reset
levels, 2.82 dB with the levels scaled to 108 and 7.37 dB at 120, because
``y`` clips. The reset coefficients, levels and thresholds of the datasheet
are therefore unchanged.

Bursts and holds were chosen instead (interface datasheet, section 12.5).
Each loop holds at its mean code, so the data path sees one code per tap
for most of the time, and the mean of a burst places the optimum to within
half a code. The table below lists the gap with the gear of the interface
datasheet, section 12.4, at its reset values and the PI code fixed at the
twin's code.

=====================  ==========  ===================================
Bursts, holds          Seed        Slicer SNR gap
=====================  ==========  ===================================
None                   1           1.05 dB
None, stopped          1           0.22 dB
64, 256 (reset)        1 to 4      0.30, 0.29, 0.33, 0.36 dB
=====================  ==========  ===================================

The lengths were compared earlier with the program's own step schedule in
place of the gear (8, 2, then 1 fraction LSB per unit of sum over 200,000
cycles), with holds of 256 updates. Bursts of 16 updates spread from 0.22 to
0.87 dB over five seeds, bursts of 64 from 0.29 to 0.53 dB over four, and a
burst of 256 updates gave 0.61 dB on the seed where 64 gave 0.53 dB. The
reset lengths of 64 and 256 updates were taken from this sweep. The CDR's
phase detector therefore sees moving taps for a fifth of the updates
(interface datasheet, section 12.5).

The results of ``make adapt-snr`` with the reset settings and the CDR loop
closed are given in the test plan, section 3.11.

8. Skew estimator
=================

``gbk_cal_skew`` holds the delay codes, the window acceptance, the gear
count and the settle test, and three modules do the rest.
``gbk_cal_skew_dd`` registers the decisions, FFE outputs and slicer set of
each word as they arrive at cycle 10, forms the equalized error of every
symbol against its neighbours' decisions a cycle later, and sums it per
interleave. ``gbk_cal_skew_clip`` counts the clipped words of every
interleave, so that a window with a heavily clipped interleave is not
accepted. ``gbk_cal_skew_solve`` turns the window sums into one estimate
per interleave in seven pipeline stages after the close, listed below. Each
delay code is the upper six bits of an accumulator with eight fraction bits,
because a step rounded to whole codes would leave a dead band of several
codes at the smaller loop gains.

=======  ==============================================================
Cycle    Work
=======  ==============================================================
e+1      Low and high parts of D[k] - D[0], ``F``
e+2      D[k] - D[0] joined, multiples 0 to 7 of 13 F in carry-save form
e+3      Sums scaled by the window length, low halves of the multiples
         joined
e+4      High halves of the multiples joined
e+5      Sums clamped, drift term of every interleave
e+6      Estimate with its drift, clamp
e+7      Step scaled by the loop gain, estimate registered
e+8      Accumulators updated, new delay codes, block sums updated
e+9      Block sums compared with the bound, settled bit written. New
         codes on ``o_trim_delay`` from the register file's trim registers
=======  ==============================================================

The solution holds the update at cycle ``e+7``, which the specification
fixes, and still ends well before the next window counts its first word.
The spare stages are spent on the drift term, so that no stage holds a
full-width carry chain.

The decision-directed sums take the counted words seven cycles late, so the
last words of a window fall into the next one. That costs less than 1 % of
a window. Each sum is kept as a 14-bit low part, a high part and the carry
of the last low addition, which the high part takes a cycle later, so no
adder of the word path is wider than half the sum. The first solution stage
subtracts the parts of ``D[0]`` from those of every other sum, the low and
the high parts apart, and the second takes the borrow of the low difference
into the high one. The sums cannot overflow, because the largest term
(about 3,800) over 2^15 words and the few that spill from the previous
window stays below 2^27, so they need no clamp.

With ``k`` written as ``8a+b``, the drift term of interleave ``k`` is 8
times multiple ``a`` plus multiple ``b`` of ``13 F``, rounded. Each multiple
``13 j F`` is reduced from its shifted copies of ``F`` to two rows by four
levels of 3:2 compression in cycle ``e+2``, and the two rows are added over
the next two cycles, the low 15 bits first and the high 16 bits with their
carry after.

A window is accepted only if the CDR lock qualifier held from three cycles
before the previous close. The sums restart at a close with the terms of
the decisions still in the three-stage term pipeline, so those decisions
belong to the new window and must have been taken in lock. A three-bit
history of the qualifier is sampled at every close and every stopped cycle,
and a single flag then records any cycle without lock up to the next close.
A discarded window also restarts the block of the settle test, so that
the test only ever sums accepted windows in a row. Without that, a loop
that had three good windows before a long run of discarded ones (a run of
one level, or a CDR that loses lock) could settle on the first accepted
window after them.

The gear count and the shift it selects are formed in the close cycle from
registers, and the shift and the settle bound are held for the solution.
The estimate is registered beside its step and added into a 16-bit block
sum per interleave in the update cycle. The sums are compared with the
bound a cycle later, so the 64 comparisons and their OR have a cycle of
their own. The heavy-clip flags are registered beside the clip counts,
so that the close reads them from flip-flops and the window length never
reaches the solution's start in the same cycle.

8.1 Floor study
---------------

The estimator was run in floating point on the 20 dB channel by
``make skew-floor``, which builds ``dv/model/gbk_skew_floor.c`` on the
channel model. The study follows the update arithmetic of the interface
datasheet, section 10, on floating-point sums. It starts from uniform skews
within +-2 ps on all 64 interleaves, uses the gear schedule's window
lengths, an MMSE equalizer and an ideal CDR, and reports the skew residual
against interleave 0 after 65,536 cycles and its mean over the windows that
follow. The figures below are the rms over four seeds, for the reset
SKEW_SHIFT of 2 (``make skew-floor`` on commit ``01e660d``) and for
SKEW_SHIFT 3 (``make skew-floor SKEW_FLOOR_SHIFT=3`` on commit ``05e3304``).

==========================================  =====  =============  ============  =============  ============
Form                                        ppm    s = 2, 65,536  s = 2, later  s = 3, 65,536  s = 3, later
==========================================  =====  =============  ============  =============  ============
Decision-directed                           0      0.055 ps       0.059 ps      0.117 ps       0.070 ps
Decision-directed                           +300   0.064 ps       0.063 ps      0.114 ps       0.071 ps
Decision-directed                           -300   0.063 ps       0.062 ps      0.117 ps       0.072 ps
Decision-directed without drift removal     +300   0.214 ps       0.208 ps      0.264 ps       0.226 ps
==========================================  =====  =============  ============  =============  ============

The estimator meets the 0.2 ps target at both gains, and its floor of 0.06 to
0.07 ps includes the 0.043 ps rms quantization of the delay code. Without
the drift removal it misses the target at 300 ppm. The study starts the
estimator at once and with an MMSE equalizer, while the block reaches it
only after CDR lock and with the taps in force, so the figures at 65,536
cycles are a lower bound for the calibration test. The taps in force need
not be adapted, because the intersymbol interference that they leave is
the same for every interleave and cancels against interleave 0.

9. CDR
======

The CDR is split into a detector (``gbk_cdr_detect``), a loop
(``gbk_cdr_loop``), a rotational frequency detector (``gbk_cdr_fd``) and a
top (``gbk_cdr``) that selects the PI code and packs the status. Widths,
gains and detector constants live in ``gbk_cdr_pkg``. The behaviour is
specified in the interface datasheet, section 11, and the stages are listed
below.

=====  ==================  ===================================================
Cycle  Module              Work
=====  ==================  ===================================================
7      gbk_cdr_detect      Plain slices, tentative decisions, ambiguous
                           symbols and the rows of the word sum
8      gbk_cdr_detect      Carry-save tree from the rows to eight rows
9      gbk_cdr_loop        Gear, gain shifts of the proportional and
                           integral terms, magnitude of the word sum
10     gbk_cdr_loop        Phase step, frequency accumulator, lock detector
10     gbk_cdr_fd          Block sums, normalized cross product and means
=====  ==================  ===================================================

9.1 Detector
------------

Each symbol's tentative decision is taken by the speculative slicer that
the plain slice of the previous output selects. Every output is compared
with all twelve speculative thresholds, and tested against their ambiguity
bands (interface datasheet, section 11.3), beside its plain slice, so the plain slice only steers
four-way selects of finished results. The plain slice compares ``2y + 1``
with the sum of the speculative thresholds of slicers 1 and 2, which is the
same as comparing ``y`` with their midpoint, so the CDR needs neither a copy
of the slicer group nor the midpoint's add. Cycle 7 ends with the rows of
the word sum, each picked by selects decoded from one to three decisions, and
cycle 8 holds nothing but the carry-save tree.

The term ``u[n] a[n-1] - u[n-1] a[n]`` is expanded into the sample products
and a tap part, ``b (a[n-2] a[n] - a[n-1]^2)``. Over the word the sample
products are collected sample by sample, so ``y[m]`` enters once with the
weight ``a[m-1] - a[m+1]`` for m from 0 to S-2, and the ends add
``y[S-1] a[S-2]`` and ``-y[-1] a[0]``. A weight is 0, 2, 4 or 6 in either
sign inside the word and 1 or 3 in either sign at the ends. Each sample's
multiples, negatives included, are formed in cycle 7 beside the slicers, so a
sample row is a select and needs no correction for an inversion. The tap part
takes only the values 0, 2b, 8b, -2b, -4b, -6b, -8b, -10b, -12b and -18b. The
nine nonzero multiples are prepared a cycle ahead with the thresholds, and
each symbol's tap row is a select among them. A word therefore has 2S + 1
rows (257 at 128 symbols), and one carry-save tree reduces them to eight rows
at the 20-bit width of the word sum. The loop compresses the eight rows to
two and adds them once in cycle 9 (section 9.6). The detector carries the
last three outputs of the previous valid word and slices them again with the
current word's set, so a word boundary needs no stored decisions.

9.2 Loop filter
---------------

The phase register holds 24 bits with the PI code on top, and the frequency
accumulator is in the same units per cycle, so the accumulator is added to
the phase without a shift. The word sum is scaled to the 128-symbol width by
a shift of ``W`` before the gains, so the loop has the same dynamics in
cycles at every word width, while the noise of a word sum grows as the word
narrows.

The proportional term is held to twice the step clamp when it is
registered. That changes neither the step nor the window's step sum, because
``|f|`` never exceeds the clamp, and it keeps the sign tests of the phase
update narrow.

The clamp is applied without chaining an add, a clamp and a second add. The
sums ``P + f - C - 1`` and ``P + f + C`` and the free phase ``phi + P + f``
are formed side by side from three-input adds, while ``phi + C`` and
``phi - C`` need only a constant. The signs of the first two select one of
the three phases. The proportional and integral shifts are barrel shifts of
the scaled sum by four-bit amounts, and they are registered in a stage of
their own, so the gear and the shift amounts never reach the phase adders in
the same cycle. The clamp stays in the cycle of the phase update and takes
the frequency accumulator of that cycle, so the step bound holds whatever the
registered terms contain. The armed state (FD_EN set and the loop not locked) gates the
frequency detector term ahead of the accumulator's one sum, which is clamped
in the same way as the phase step. The term registers are loaded with zero whenever
the loop restarts, so the first update after an enable or a soft reset adds
only the cleared accumulator.

9.3 Acquisition
---------------

With 14 cycles from a word to the first word that its PI code steers, a
proportional-integral loop cannot pull in 300 ppm from a zero frequency
accumulator on the phase detector alone. While the loop is unlocked, the
rotational frequency detector of ``gbk_cdr_fd`` feeds the accumulator
instead. It sums the word sums and the ambiguous counts over blocks of 128
symbols, normalizes both by running means, and adds the cross product of
consecutive blocks to the accumulator once per block. The normalization
shifts the scaled block value right by the position of the leading one of a
mean, so the detector has no divider. The two shifts (KG and KZ in the
interface datasheet, section 11.5) are held in registers, and at every good
block close they take the leading ones of the means as registered before
that close. A mean formed at one close therefore first scales the second
good block after it, and the leading-one logic starts from the mean
registers instead of following the mean update. A restart clears the shifts
with the means. The block sum is the registered sum of the block so far plus
the word sum of cycle 10. The product is registered and applied to the
accumulator in the next update. The eye metric, the block's ambiguous count
less its running mean, is formed one cycle ahead from the count of the next
update and the mean as this update leaves it, and registered, so that no
subtraction stands in front of the shift, the clamp and the products. The
means are formed for all eight values of MEAN_SHIFT and the setting selects
one, so the setting meets only a multiplexer.

The lock detector judges one window of DWELL cycles at a time, with the
ambiguous test scaled per 16 symbols. Each window also sums the judged word
sums and the clamped proportional steps in saturating 32-bit registers. The
first sum steps the gear down once the mean word sum is near zero, and the
second finds a slip after lock. A window that fails with a small mean word
sum while the frequency detector is armed sits at a false lock point of the
detector, where the eye is closed, and starts a slew of half a UI, with the
sign alternating from one slew to the next. The slew replaces the
proportional term by a full clamped step, so it never exceeds the step
clamp. The settle and slew tests compare the window sum with two limit sums,
to which every judged word adds MEAN_LIMIT and LIMIT, so no multiplier is
left at the window end. The current word's share is taken off the window sum
beside the limit sum, and the tests with and without the current word are
formed side by side and selected by the judging compare last, because that
compare depends on DWELL.

LOCKED is the block's one lock qualifier. The loop clears it on a hard reset,
on every restart (CDR_CTRL.EN clear or soft reset) and at the end of a window
that fails or holds a slip, and sets it only at the end of a passing window.
``o_pi_code`` is the top of the phase register in every cycle. In the first
cycle with the loop off the register holds, while the register file copies
the live code into PI_CODE, and from then on it loads PI_CODE, so a manual
code reaches the port one cycle after the register file takes it.

9.4 Phase error with adaptation running
---------------------------------------

The Mueller-Muller lock point is the zero of ``h(1) - b - h(-1)``, so every
code of the DFE tap ``b`` and of the FFE tap after the main cursor moves it.
On the 20 dB channel case one code moves it by 0.025 UI for ``b``, 0.010 UI
for tap ``P+1`` and 0.010 UI for tap ``P-1`` (frozen while the CDR runs), and
by less than 0.003 UI for every other tap. Sign-sign LMS moves ``b`` and tap
``P+1`` together, since both correlate the error with the previous symbol.
At 128 symbols one update at the acquisition step (4 fraction LSB per unit
of a block sum of up to 127) can move each by two codes, once in about 27
cycles with the MLSE on, while the loop needs its 14 cycles of delay and
about 25 cycles more to follow a step of its lock point. At 16 symbols the
same step moves a code by at most a quarter per update, which the loop
follows.

``make cdr-hold-study`` runs ``dv/model/gbk_cdr_hold.c`` on the bit-exact
model. It locks on the channel case, turns on the MLSE and every adaptation
loop with the reset freeze bits, and reports the rms phase error of four
windows of 20,000 cycles from lock, against the optimum of the taps in force
in every cycle and against one found again every 250 cycles as the top-level
test does. It runs at 0 and +-300 ppm and at 128 and 16 symbols, and at +-300
ppm and 128 symbols it adds a window from the relock after a soft reset and
one from the relock after a forced loss of lock. The results below are the
worst window of each row against the optimum in force, with ACQ_UPDATES at
256 (the previous reset value) and at 0.

===================================  ==================  ==================
Point                                ACQ_UPDATES 256     ACQ_UPDATES 0
===================================  ==================  ==================
128 symbols, +300 ppm, first window  1/54.4 UI           1/74.5 UI
128 symbols, -300 ppm, first window  1/54.5 UI           1/76.8 UI
128 symbols, +-300 ppm, windows 1-3  1/75.3 UI           1/71.2 UI
128 symbols, 0 ppm, every window     1/89.1 UI           1/126.8 UI
128 symbols, after soft reset        1/55.2 UI           1/74.5 UI
128 symbols, after loss of lock      1/77.4 UI           1/77.8 UI
16 symbols, every point and window   1/117.4 UI          1/195.1 UI
===================================  ==================  ==================

Against the optimum found every 250 cycles, the worst window with
ACQ_UPDATES at 0 is 1/71.1 UI. At +-300 ppm and 128 symbols the phase ramp
across one word alone gives 1/90 UI, so the taps may add no more than about
0.011 UI rms. The other settings were tried on the first window at +300 and
-300 ppm. An acquisition step of 1 fraction LSB per unit of sum gave 1/64, a
DFE acquisition step of 1 with the others at 4 gave 1/59, a proportional
shift of 3 gave 1/62 to 1/64, and one of 5 gave 1/47, while a shift of 2 does
not hold lock. Acquisitions of 16, 32 and 64 updates gave 1/72, 1/72 and
1/69, and with 16 the measure of the top-level test (optimum found every 250
cycles) reached 1/62 to 1/69 on four channel seeds, against 1/70 to 1/74
with none. The plain sign-sign loop toggles
``b`` at any step, and only the bursts and holds of tracking keep the
toggling to a fifth of the updates, so ACQ_UPDATES resets to 0. With it the
slicer SNR of the ``make adapt-snr`` measurement (0.5 LSB noise, unit main
tap start) is 0.30 dB from the floating-point receiver, against 0.22 dB
with 256.

9.5 Proof and assertions
------------------------

``formal/cdr_step`` proves by k-induction at 8 symbols per word that the
PI code moves by at most one code between two cycles in which the loop is
enabled, taking the wrap into account, and that it holds in the first two
updates after a restart (``make formal``). The step property also runs as a
concurrent assertion inside ``gbk_cdr`` at every width with that width's
clamp. ``gbk_cdr_loop`` also asserts that SETTLED implies LOCKED, that
the lock detector's counts stay within the window and that each limit sum
stays within its setting's largest value times the judged count.
``gbk_cdr_fd`` asserts that its means and cross product stay within their
ranges, that each shift register holds the leading one of its mean as it
stood before the last good block close (``a_shifts_ahead``), and that the
normalized values are the block values shifted by those positions and
clamped (``a_normals_picked``).

9.6 Timing
----------

Every path that ends in the CDR starts at a flip-flop at the top level. The
samples come from the FFE output register, the slicer set from the
coefficient bank and the settings straight from the register file's
configuration registers, so a port path of the CDR taken alone is judged in
the full-design run of ``make synth``. When the CDR is laid out alone, those
inputs are given 20 % of the period, which stands in for the launching
unit's clock tree, its register and the wire (section 12.2).

The detector's first cycle (cycle 7) does not add the slicer set. The
coefficient bank also gives out the set that its DFE set register loads next
outside reset (``o_dfe_set_ahead``), and the detector registers from it the
threshold sums of the plain slice, the near bounds (each threshold minus and
plus MARGIN) and the nine nonzero multiples of the tap (``prepared_r``). That
register is loaded in the same edge as the bank's own, so it holds the
prepared form of the word's own set. Under hard reset the bank loads
``DFE_RESET_SET`` and the detector ``PREPARED_RESET``, its prepared form.
``gbk_pkg`` derives ``DFE_RESET_SET`` from ``RESET_SET`` with the functions
that the bank's delay line uses, so both registers load constants, and the
reset drives only the select in front of each. The assertion
``a_prepared_set`` compares ``prepared_r`` with the prepared form of the set
on ``i_set`` in every cycle. No valid word reads the register in the first
cycle after a reset, so that cycle of the assertion is what checks
``PREPARED_RESET``. DFE_SUB still gates the tap rows in cycle 7, because a
register write reaches the detector in the cycle after it completes.

The detector's second cycle (cycle 8) is a single carry-save tree from all
2S + 1 rows of the word straight to the eight rows that the loop takes. At
128 symbols that is nine levels of 3:2 compressors. The tree is written out
in the detector because ``gbk_csa_tree`` always reduces to two rows, which
would take four more levels. The full-adder cells of the library drive their
wire load slowly, so the depth of this tree, not its width, sets the layout
estimate of the cycle. The assertion
``a_regrouped_sum`` compares the sum of the rows with the term of section 9.1
summed symbol by symbol, and ``a_tree_sum`` compares the sum of the eight
rows with the rows they came from.

In the loop's last cycle every clamp and bound test is formed beside the sum
that it guards, as the sign of the same rows with the bound added. The
frequency accumulator shifts the detector term by FD_SHIFT and gates it by
the armed state first, then adds its three rows once, and the clamp tests
add ``-C - 1`` and ``C`` to the same rows. At the window end the slip test
takes the unsaturated step sum against ``SLIP * 2^16`` and its negative,
once for the slew step and once for the proportional term, and the slew
state selects last. The threshold lies far inside the saturation range, so
the unsaturated sum gives the same answer. For this the proportional term
held to the step clamp is registered in cycle 9 beside the term held to
twice the clamp. The settle and false-lock tests take ``SUM + D`` against
the window's limit sum and the word's own share as two signed bounds, and
the overflow of ``SUM + D`` selects between these and the tests of the two
saturation values.

These sums are written as 3:2 carry-save steps and a Kogge-Stone carry
network (``gbk_cdr_pkg``), because synthesis builds plain adds there as
ripple chains of full adders, which miss the clock. The window sums
themselves are added the same way before they saturate. The word sum of
cycle 9 is the same kind of add: ``gbk_csa_tree`` compresses the detector's
eight rows to two in four levels, and the prefix adder adds them once. The frequency
detector takes the same functions for all of its adds, the eye mean update
and the eye metric (``spread_nxt``) included.

In the frequency detector the leading-one positions of the two means are
registered one-hot. Because a block close loads them from the mean
registers, the leading-one detection follows a register alone, and the block
sum and the mean update end at the mean registers. The normalized block sum
and eye metric are registered as well, so the 8-bit products start from
registers. They are formed a cycle ahead from the block sum and eye metric
of the next cycle and the positions that will be in force then. A restart
takes position 0, a good block close the leading one of the mean register,
and every other cycle keeps the register. The block sum of the next cycle
takes the loop's detector sum before its cycle 9 register
(``i_detect_next``) and, below 128 symbols, the block sum so far. Each
position has its own shifted and clamped value, formed in parallel, and the
one-hot position picks one with an AND-OR, so no shifter or compare stands
in that cycle either. The assertion ``a_normals_registered`` compares the
registered values with the pick from the current block sum, eye metric and
position registers. The two products are summed as partial-product rows in
one carry-save tree, with the subtracted product and the sign rows taken by
inversion and their ones collected in one more row (assertion
``a_cross_product``). Each running mean moves by the floor of its distance
over ``2^s``. For the means of the magnitudes of the block sum and of the
eye metric that floor is taken as ``(x >> s) - (m >> s)`` less a borrow of
the low ``s`` bits, so the new mean is a single add of three terms and a
carry. The eye mean adds the registered eye metric, which is already its
distance, shifted right by ``s`` in one prefix add. Every result of these
adds is the same in every cycle and bit as that of the plain adds.

The CDR's worst endpoints in each shipped build are listed in section 12.1.

10. Link monitor
================

The monitor has two parts that share nothing but the register interface.
``gbk_mon_stats`` takes the DFE decisions, the FFE outputs and the slicer
set of each word in cycle 10, where the DFE registers them, and
``gbk_mon_prbs`` takes the output word in the cycle in which it leaves the
block. Both parts are pipelines that accept a word in every cycle, and every
word costs the same number of stages whatever its contents.

The stages of the error statistics are listed below, counted from the cycle
in which the word is on ``i_adc_data``.

=========  ===================================================================
Cycle      Work
=========  ===================================================================
10         Error of every symbol against the DFE target, with the word carry
11         Clamped square, and level and bin as one 6-bit code per symbol
12         Sums of squares and code counts over groups of 16 symbols
13         Word totals
14         Histogram bins, window sum, window close and loss of lock
=========  ===================================================================

The PRBS checker keeps the last 31 bits of its sequence and extends them by
a whole word in one cycle. Each expected bit is an exclusive OR of state
bits, at most about nine gates deep for 256 bits, and the state update is
the last 31 of those bits, so the loop closes within one cycle. The error
bits of a word are registered in the cycle in which it leaves the block, and
two further stages count them in groups of 32 bits and 16 symbols before
the 48-bit counters add them. The counters therefore take a word three
cycles after it leaves the block, and a snapshot copies the registered
counters one cycle after the write, which is where the three-cycle offset
of the snapshot comes from.

The checker drops synchronization after four checked words in a row with at
least a quarter of their symbols in error. The count of a word is known
where the counters take it, three cycles after the word was checked, so the
loss is decided there and clears the flag at the end of that cycle. The
words checked in the meantime are still counted, but the bits that mark a
word as judged are dropped from the pipeline whenever the flag is clear at
the end of a cycle. A word checked before a loss therefore never counts
toward a run after the checker has synchronized again, and the run starts
with the first word checked after the new synchronization.

SNAPSHOT and CLEAR are registered in ``gbk_mon`` before they reach the
counters and bins. They are decoded from the APB inputs, which arrive late
in the cycle, and they fan out to more than a thousand counter and bin
bits, so the register takes that fan-out off the path from the APB port.

Every counter and sum adds in one bit more than its width and clamps on the
carry, and the clamp raises the saturation event. ``gbk_mon_stats`` asserts
that the code counts of a word add up to the word width and that the window
count stays below its largest length. ``gbk_mon_prbs`` asserts that a word
that was not checked adds no errors, that the symbol errors of a word lie
between half its bit errors and its bit errors, that only checked words are
judged and that a loss of synchronization comes only with the flag set.

11. Sequencer
=============

``gbk_seq`` is a small state machine that holds the phase in force, a
24-bit cycle timer and one bit per adaptation loop that records whether the
loop has shown its acquisition gear in the phase. It decides the end of a
phase in one cycle from registered state and the live status of the loops,
so every phase, skipped ones included, costs a fixed number of cycles beyond
the wait for its loop. It works one phase at a time because the phases are
meant to follow one another, and no throughput is asked of it. The skip bits
and the phase timeouts are read through vectors of eight entries, one for
every code of the 3-bit phase register, so no read passes the end of a
vector. The eighth code is never reached, and it would count as skipped with
a timeout of zero.

The drives are a function of the phase in force and the skip bits, and the
register file stores them in the plain registers while BUSY is set: the
calibration and CDR enables, ADAPT_CTRL.EN and the four freeze bits of the
FFE, level, DFE and alpha loops. Storing them, rather than overriding the
outputs, leaves the loops running with the values of the last busy cycle
when the sequence ends, which is what software expects after a completed
bring-up. The sequencer gears no loop itself. Each loop returns to its
acquisition gear when it is started and drops to tracking by its own rule,
so the sequencer only starts loops and reads their settled status.

The MLSE switch-on is a single-cycle drive in the first cycle of the MLSE
phase. The register file turns it into a write of the shadow MLSE_EN bit and
a commit of the MODE group through the same commit register as an APB
COMMIT write, so the switch reaches the coefficient bank as an ordinary
commit and stays aligned to a word. Writing the shadow as well keeps the
shadow and the active MODE equal, so a later software commit of MODE does
not switch the detector off unless software clears the bit.

11.1 Phase budget
-----------------

The reset timeouts are set for a bring-up from reset at 128 symbols, from
the phase lengths of ``make seq-sweep``. Its forty runs start from the
gain_extreme and skew_extreme errors at 0, +-150 and +-300 ppm, four runs
at each, and every run draws its own common sampling phase. Every register
keeps its reset value and software writes START only. The offset and gain
phases of the model study (section 5.5) cover the same offsets with four
error patterns at the ends of the ranges and eight phases each, 160 runs in
which every phase ended at the end of its first block.

The offset and gain timeouts are twice the longest phase seen, rounded up
to a multiple of 512 cycles. The skew phase takes the rest of the 65,536
cycles of the calibration target. Its length depends on the window in which
the CDR locks, and its timeout lies above the worst case of section 5.6,
with the lock at the end of its 4,000-cycle budget and 4 % of bubbles, as
well as above the longest phase seen. An offset or gain block above its
bound would need a second block, 5,424 cycles more, and would end the phase
on its timeout instead. The noise figures of section 5.5 make that
unlikely on a healthy link, and the loop goes on running after the
timeout. The CDR phase allows the
4,000-cycle lock budget and one window of the reset lock DWELL of 128
cycles, which is what it needs when the skew phase is skipped. The
adaptation phases have no budget in the datasheet and keep a timeout of
65,536 cycles each. The timeouts and the longest phases of ``make
seq-sweep`` are listed below. The runs were made on commits ``9d8dcef``,
``c3eea81`` and ``fc2ba27``, which differ in the reset timeouts of the
calibration phases only, and no phase came near any of them.

=====  ========  =======  ============  ==========================================
Phase  Name      Timeout  Longest seen  Timeout set by
=====  ========  =======  ============  ==========================================
0      Offset    7,680    3,612         Twice the longest seen
1      Gain      8,704    4,149         Twice the longest seen
2      Skew      49,152   33,744        Rest of the 65,536-cycle target
3      CDR lock  4,352    13            4,000-cycle lock and one 128-cycle window
4      FFE       65,536   3,480         No datasheet budget
5      DFE       65,536   3,472         No datasheet budget
6      MLSE      65,536   10,395        No datasheet budget
=====  ========  =======  ============  ==========================================

Every phase of the forty runs ended on its settled bit, and every run
reached DONE. In the longest skew phase the CDR locked at most 2,697 cycles
after its enable, in the third window of the phase, so the first update
came in the fourth and both blocks fell on longer windows. The skew phases
with the lock in the first window took 25,042 to 25,152 cycles. The
skew timeout is 1.46 times the longest skew phase seen and 1.28 times the
worst case of section 5.6 with bubbles (38,301 cycles). The phase lengths
are read every 8 cycles and hold to within 12 cycles.

A timeout does not stop a loop. Unless STOP_ON_TIMEOUT is set, the loop of
a phase that times out keeps running through the later phases, so a
calibration phase that overruns its share only marks the overrun.

11.2 Assertions
---------------

The sequencer asserts that the phase stays in range, that BUSY and DONE are
never set together, that the MLSE phase of a build without the MLSE ends at
once without status, and that the switch-on drive is high only in the first
cycle of a run MLSE phase.

12. Timing closure
==================

12.1 Synthesis
--------------

Synthesis trades every picosecond of slack that it is not told to keep for
area, and two runs of the same RTL differ by about 100 ps. ``make synth``
therefore builds each shipped build with 200 ps added to the setup
uncertainty of the constraints, then times the netlist with the constraints
as written. The clock is never relaxed to reach the goal. Every output port
must be driven by a flip-flop, with at most buffers and inverters between,
so the step lists each output bit with its driver and fails on any other.

The constraints time every data port against a neighbour clocked by the same
edge. The block keeps 60 % of the period for its own first and last stage.
The constraints have no timing exception. ``i_rst_n`` has the budget of the
data inputs on an ideal net, which has no load, wire or slew before the
reset is buffered, while every cell after it is timed. Synthesis therefore
times the reset's logic at 128 symbols: the write qualifier of the APB port
and the synchronous resets, and the clear of PREADY by its recovery check.
The arc through the clear pin to ``o_pready`` is left untimed, because
timing it would time every reader of PREADY from the reset edge. ``make
synth`` fails when the worst path from ``i_rst_n`` or the worst recovery
path has less than the slack goal. Layout takes the ideal net as an ordinary
net, so there the reset is timed as placed and buffered.

Each of the three shipped builds must meet both of the following at the
slow corner, and ``make synth`` fails on any miss:

* The worst path ending in each unit has at least +100 ps with an ideal
  clock. A unit with no endpoint below +500 ps passes.
* Every path that the layout estimate lists has at least +100 ps at the
  constraints as written.

The same RTL path has differed by more than 200 ps between builds, so a
path that closes in one build and misses in another is open.

The layout estimate has a section for the top and one for each module that
synthesis builds apart. A repeated module can be built apart, as the MLSE
tree and block were on release 1.0, and small changes of the RTL can change
that choice. Each section lists the four latest paths of each kind (port or
register to port or register), so the estimate covers those paths only and
is never the worst slack of a module. It is taken while the margin is in
the clock uncertainty. A path between registers, or at a port of the top,
gets the margin back at the constraints as written. At a port of a module
built apart the required time is a budget that synthesis shares out across
the border, so the margin need not move it in full, and such a path is
counted as built.

Four paths were shortened for these goals, each without moving a cycle. The
monitor and MLSE tests of the test list, the smoke test and the 16-symbol
datapath test pass on the result. In the link
monitor the clear now selects after the histogram sum, so it no longer
reaches the saturation flag through the carry, and the loss-of-lock limit
is compared in one sum of the window total, the word sum and the complement
of the limit, instead of after the saturated total. In the MLSE tree and
block every register that drives a module output holds the complement of
its value, so the inverting output of the flip-flop drives the port with no
inverter, and the late stage of the tree's span-8 products loads from a
kept copy, so the port stage drives the port alone. On release 1.0 these
paths had +7.0 ps and +14.5 ps in the no-MLSE build, and the tree's product
outputs (``o_p8``) +70.3 ps and the block's decision outputs (``o_dec``)
+79.0 ps in both builds with the MLSE, all as built.

``make synth`` on commit ``ab633f9`` built the three shipped builds at 128
symbols, one after the other on eight threads beside a run of ``make pnr``
(292 s, 112 s and 324 s). The table below gives the size of each build, its
worst setup slack with an ideal clock, the least slack of the paths that the
layout estimate lists and the worst paths from ``i_rst_n``, at the
constraints as written.

==========  =========  =========  ===============  ===================  ==========  ============  =======================
Build       Cells      Area, um2  Ideal clock, ps  Layout estimate, ps  Reset, ps   Recovery, ps  Outputs from flip-flops
==========  =========  =========  ===============  ===================  ==========  ============  =======================
default     2,711,072  374,429.6  +178.2           +218.1 (12 paths)     +281.0      +1117.5       1,451 of 1,451
no_mlse       748,338  104,832.9  +263.0           +282.5 (12 paths)     +359.2      +1116.7       1,451 of 1,451
no_monitor  2,624,118  360,867.9  +184.3           +236.2 (12 paths)     +231.9      +1203.5       1,451 of 1,451
==========  =========  =========  ===============  ===================  ==========  ============  =======================

The tables below give the worst path ending in each unit with an ideal
clock, and the least slack of the layout estimate's paths that end in the
unit, for each build. A unit marked above +500 has no endpoint below +500
ps, one marked not built is left out of that build, and one marked not
listed has no path in the estimate. The table for the default build comes
first.

===========================  ===============  ======  ==========================================  ================================================  ============
Unit                         Ideal clock, ps  Levels  Start point                                 End point                                         Estimate, ps
===========================  ===============  ======  ==========================================  ================================================  ============
Alignment                    above +500                                                                                                             not listed
Correction                   above +500                                                                                                             not listed
FFE                          above +500                                                                                                             not listed
DFE                          above +500                                                                                                             not listed
Symbol output                above +500                                                                                                             not listed
MLSE                         +178.2           35      ``u_ffe.g_mlse_copy.y_mlse_r[944]``         ``g_mlse.u_mlse.g_segment[7].u_tree.bm_r[1496]``  +218.1
Sample delay line            above +500                                                                                                             not listed
Decision delay line          above +500                                                                                                             not listed
Coefficient bank             above +500                                                                                                             not listed
Register file                +281.0           15      ``i_rst_n``                                 ``u_regs.res_gain_r[0]``                          not listed
Offset and gain calibration  +205.9           32      ``u_cal_og.u_gain.pending_fraction_r[54]``  ``u_cal_og.u_gain.acc_r[49]``                     +288.2
Skew calibration             above +500                                                                                                             not listed
CDR                          +206.9           31      ``u_cdr.u_loop.detect_r[19]``               ``u_cdr.u_loop.u_fd.sum_mean_r[17]``              not listed
Adaptation                   +240.3           25      ``u_regs.g_cfg[25].g_built.value_r[2]``     ``u_adapt.step_sum_r[116]``                       +222.4
Link monitor                 +260.5           38      ``g_mon.u_mon.u_stats.square_r[814]``       ``g_mon.u_mon.u_stats.group_sum_r[70]``           +288.3
Sequencer                    +465.3           12      ``i_rst_n``                                 ``u_seq.completed_r[0]``                          not listed
===========================  ===============  ======  ==========================================  ================================================  ============

The table below gives the same for the no-MLSE build.

===========================  ===============  ======  ==========================================  =======================================  ============
Unit                         Ideal clock, ps  Levels  Start point                                 End point                                Estimate, ps
===========================  ===============  ======  ==========================================  =======================================  ============
Alignment                    above +500                                                                                                    not listed
Correction                   above +500                                                                                                    not listed
FFE                          above +500                                                                                                    not listed
DFE                          above +500                                                                                                    not listed
Symbol output                above +500                                                                                                    not listed
MLSE                         not built
Sample delay line            above +500                                                                                                    not listed
Decision delay line          not built
Coefficient bank             above +500                                                                                                    not listed
Register file                +318.0           16      ``i_paddr[15]``                             ``u_regs.u_apb.prdata_r[4]``             +285.5
Offset and gain calibration  +292.3           30      ``u_cal_og.u_gain.pending_fraction_r[54]``  ``u_cal_og.u_gain.acc_r[373]``           not listed
Skew calibration             +471.9           10      ``i_rst_n``                                 ``u_cal_skew.acc_r[750]``                +299.9
CDR                          +263.0           32      ``u_ffe.y_r[114]``                          ``u_cdr.u_detect.addend_r[193]``         +282.5
Adaptation                   +269.0           33      ``u_adapt.candidate_set_r[103]``            ``u_adapt.write_set_r[110]``             not listed
Link monitor                 +341.6           39      ``g_mon.u_mon.u_stats.square_r[899]``       ``g_mon.u_mon.u_stats.group_sum_r[89]``  not listed
Sequencer                    above +500                                                                                                    not listed
===========================  ===============  ======  ==========================================  =======================================  ============

The table below gives the same for the no-monitor build.

===========================  ===============  ======  ==========================================  ========================================  ============
Unit                         Ideal clock, ps  Levels  Start point                                 End point                                 Estimate, ps
===========================  ===============  ======  ==========================================  ========================================  ============
Alignment                    above +500                                                                                                     not listed
Correction                   above +500                                                                                                     not listed
FFE                          +499.7           16      ``u_ffe.stage4_window_r[1008]``             ``u_ffe.stage5_parts_r[6847]``            not listed
DFE                          above +500                                                                                                     not listed
Symbol output                above +500                                                                                                     +291.6
MLSE                         +224.6           30      ``g_mlse.u_mlse.u_front.y_r[936]``          ``g_mlse.u_mlse.u_prev_tree.bm_r[1328]``  +236.2
Sample delay line            above +500                                                                                                     not listed
Decision delay line          above +500                                                                                                     not listed
Coefficient bank             above +500                                                                                                     not listed
Register file                +231.9           13      ``i_rst_n``                                 ``u_regs.trim_gain_r[6]``                 not listed
Offset and gain calibration  +184.3           32      ``u_cal_og.u_gain.pending_fraction_r[54]``  ``u_cal_og.u_gain.acc_r[319]``            +306.2
Skew calibration             above +500                                                                                                     not listed
CDR                          +285.2           30      ``u_cdr.u_loop.detect_r[1]``                ``u_cdr.u_loop.u_fd.sum_mean_r[17]``      not listed
Adaptation                   +244.8           31      ``u_adapt.u_burst.burst_sum_r[69]``         ``u_adapt.write_set_r[110]``              +240.7
Link monitor                 not built
Sequencer                    +474.3           25      ``u_seq.phase_r[1]``                        ``u_seq.acquired_r[1]``                   not listed
===========================  ===============  ======  ==========================================  ========================================  ============


12.2 Layout
-----------

A block past 40,000 cells may be laid out at reduced sizes or unit by unit.
``make pnr`` lays out the 16-symbol default build unit by unit, at the WC
and BC corners, and every unit is laid out whole at the full 16-symbol size.
The units are listed below in the order of ``PNR_UNITS`` (``tools/pnr.mk``),
which starts the longest first. Each unit takes the build parameters that
it needs (``SYMBOLS=16``, ``HAS_MLSE=1``, ``HAS_MONITOR=1``) and the fixed
parameters in the table.

=============  ==============================  ==============================================
Unit           Module and fixed parameters     Instances
=============  ==============================  ==============================================
mlse_tree      gbk_mlse_tree, END_GIVEN=0      ``g_mlse.u_mlse.g_segment[0].u_tree``,
                                               ``g_mlse.u_mlse.u_prev_tree``
mlse_tree_end  gbk_mlse_tree, END_GIVEN=1      ``g_mlse.u_mlse.u_next_tree``
mlse_block     gbk_mlse_block                  ``g_mlse.u_mlse.g_block[0].u_block``
mlse_front     gbk_mlse_front                  ``g_mlse.u_mlse.u_front``
adapt          gbk_adapt                       ``u_adapt``
cal_skew       gbk_cal_skew                    ``u_cal_skew``
cdr            gbk_cdr                         ``u_cdr``
ffe            gbk_ffe                         ``u_ffe``
cal_og         gbk_cal_og                      ``u_cal_og``
regs           gbk_regs                        ``u_regs``
seq            gbk_seq                         ``u_seq``
mon            gbk_mon                         ``g_mon.u_mon``
corr           gbk_corr                        ``u_corr``
align          gbk_align                       ``u_align``
coef           gbk_coef                        ``u_coef``
dfe            gbk_dfe                         ``u_dfe``
dec_y_delay    gbk_delay, WIDTH=293 DEPTH=4    ``u_dec_y_delay``
symout         gbk_symout                      ``u_symout``
soft_reset     gbk_soft_reset                  ``u_soft_reset``
dec_delay      gbk_delay, WIDTH=32 DEPTH=7     ``g_mlse.u_dec_delay``
=============  ==============================  ==============================================

Each unit is synthesized and laid out as its own top with the settings of
``pnr/config.mk`` and the constraints of synthesis, and its routed netlist
is proved equal to its RTL. A unit that stands for several instances is laid
out once. The trees are laid out with every output, although the front reads
only one start vector from each neighbour word's tree. The widths and depths
of the two delay lines are written out rather than computed, so that an RTL
change that resizes either leaves the unit matching no instance, which fails
the port budgets. The whole block is synthesized as well, and its netlist
runs the gate-level smoke test and the reset-from-X check.

Every unit is placed at a ``CORE_UTILIZATION`` of 45 % with its pins on
every track of the die edge, unless its pins would then take more than 80 %
of the edge's tracks. For such a unit ``pnr/floorplan.tcl`` lowers
``CORE_UTILIZATION`` to the value at which the pins take 80 % of the tracks,
which leaves the router some tracks between them. The track pitch is the
largest of the pin layers' (``UNIT_PIN_LAYERS`` in ``pnr/config.mk``).

The block around the units must hold wiring and tie cells alone. The flow
synthesizes ``gbk_top`` with every unit as a box, and the check fails on any
cell of that netlist that is neither a unit box nor a tie cell, because such
logic would never be laid out. The tie cells hold constant inputs of units,
such as the end-vector inputs of the trees that form their own backward
vector.

Every port of a unit is timed against a register on the other side, and the
path outside the unit gets 40 % of the period. Where the elaborated block
shows a flip-flop on the other side with wires alone between, an input gets
20 % and an output 10 %. Such an input's net is driven by a register output,
directly or through a single inverter right behind it (the register is held
inverted and the inverter goes into the QN output of the flip-flop, section
12.1), and such an output is read only by data pins of registers without
enable or synchronous reset. Outside the unit an output of that kind holds a
short wire and a setup time. An input of that kind also waits for the
launching unit's clock tree, a clock-to-q of about 135 ps at the slow corner
and the launching unit's output buffer. On the block assembled by ``make
pnr`` on ``515d09f`` the FFE's MLSE samples reached the first cell inside
the MLSE trees and front 277 to 410 ps after the ideal edge (11.5 to 17 %
of the period). They were timed by hand on that run's results, not by a
step of ``make pnr``. A port with any other logic between keeps 40 %. The
lists are derived on every run by ``pnr/port_budget.py`` from the block
elaborated with every unit's module as a black box and from each unit
elaborated alone. The step fails on a unit
that matches no instance and on a box of the block that does not belong to
exactly one unit. A unit that stands for several instances (the MLSE tree)
gets the shorter budget only on the ports that pass at each of them.

Most unit inputs come straight from flip-flops. In ``make pnr-budgets`` on
commit ``7d9d01f``, 123 of the adaptation unit's 127 configuration bits do,
and the four RESTART bits, which the register file gates with the write
strobe, keep 40 %. The MLSE block's tree products, references and samples
come from registers of the trees and of the front. Outputs rarely pass,
because almost every register that reads them has a synchronous reset or an
enable. The coefficient bank is the exception, with 45 bits of its DFE set
and 160 of its MLSE set (205 of its 788 output bits) read by bare data pins
in the same run.

The paths between units are timed on the block assembled from the routed
units, without the port budgets. Each unit's routed netlist takes the name
of its box in the synthesis above and is linked with its own parasitics, and
the block is timed at both corners with the constraints of synthesis and
propagated clocks. The port nets of all units on one net of the top are
joined into a single network where their ports meet, so each load is reached
through the wire of the driving unit and of its own. The nets of the top are
never laid out and carry pin loads alone. Every flip-flop lies in a unit,
under that unit's own clock tree, and the trees of different units are not
balanced against each other.
The check fails on a negative worst setup or hold slack at either corner
over every path of the block, every path through a pin of a unit, and those
of them that run from register to register, and over four crossings with
logic on both sides: ``i_penable`` into the sequencer's configuration, the
DFE set ahead into the CDR, the configuration into the adaptation (with its
RESTART bits) and the residues into the correction, the last three also from
registers alone. It also fails when a unit is timed as an empty box, when the
parasitics of a net miss a load or are summed from several entries, when a
box's parameters are not exactly those that its unit is built with, and when
a crossing step exits with an error. For each unit and for the assembled
block the check also evaluates the routed constraints, and those with which
the corners were timed, against those of synthesis, so a changed clock,
clock uncertainty or port delay fails it, and it fails on a step without a
zero exit code, a proved netlist that differs from the routed one, any
finding of the timer's constraint check or of the wiring check, and a result
older than the run's start. The tools' README lists every check.

Hold repair may add buffers up to 60 % of a unit's cell count
(``HOLD_MAX_BUFFER_PERCENT`` in ``pnr/config.mk``), more than the flow's
default. Each input of a unit is timed for hold with a -min delay of 0
against the full latency of the unit's own clock tree, so an input that
loads a flip-flop directly is padded by the whole latency. The MLSE trees
form their branch metrics right behind their inputs, so that the metric
logic's own delay covers part of that padding (section 6.4). The flow passes
no buffer limit to its repair procedure, so
``pnr/hold_repair.tcl`` wraps the procedure to add one. The README's known
issues give the buffer counts.

PREADY is the one register with an asynchronous clear (``i_rst_n``). Its
recovery and removal checks are turned on before clock tree synthesis and
timed from then on, and the step stops there if ``i_rst_n`` drives pins but
has no finite setup or hold slack. The layout check fails when a set or
clear pin that is not tied off is left untimed or has negative recovery or
removal slack. The equivalence check covers the clear. With the clear pin
of PREADY tied high in a copy of a routed register file, it reports
``o_pready`` as different (a check run by hand on commit ``05e3304``, not a
step of ``make pnr``).

The result of ``make pnr`` (every unit at both corners, the paths between
units and the gate-level checks of the whole netlist) is given in the
README, section 4.4, with the commit it ran on.

13. Output ports
================

Every output port of ``gbk_top`` is driven straight by a flip-flop, so that
the neighbouring blocks get the whole of their share of the period. The
ready register is the one flip-flop that the reset clears at once rather
than at the clock edge, because a register cleared at the edge would still
be high in the first cycle of a hard reset and would complete a transfer
there. It is set again at the first edge after the reset, so a transfer held
through the reset completes in the second cycle after it, and the read
response registers hold while it waits. The flip-flop behind each port is listed below.

=================  ==============================  ==============  ==========================================
Port               Flip-flop                       Module          Note
=================  ==============================  ==============  ==========================================
o_trim_offset      ``trim_offset_r``               gbk_regs        Codes in force, section 5.3
o_trim_gain        ``trim_gain_r``                 gbk_regs        Codes in force, section 5.3
o_trim_delay       ``trim_delay_r``                gbk_regs        Codes in force, section 5.3
o_pi_code          ``phase_r``, top seven bits     gbk_cdr_loop    Section 9
o_sym_valid        ``valid_r``                     gbk_symout
o_sym_data         ``data_r``                      gbk_symout      Cleared when the word is not valid
o_prdata           ``prdata_r``                    gbk_regs_apb    Registered at the end of the setup cycle
o_pslverr          ``error_r``                     gbk_regs_apb    Registered at the end of the setup cycle
o_pready           ``ready_r``                     gbk_regs_apb    Cleared at once by hard reset
o_irq              ``irq_r``                       gbk_regs        OR of the enabled causes, registered
=================  ==============================  ==============  ==========================================

14. Register file and soft reset
================================

14.1 APB write path
-------------------

``gbk_regs_apb`` decodes the address by comparing it with every register and
array in parallel. Reads take the result in the setup cycle, and the read
data and error response are registered at the end of it (section 13).

Writes never take the decode in their access cycle. In every cycle in which
PSEL is high and no access phase completes, the registers listed below are
loaded from the bus, whose address, direction, data and strobes are stable
from the setup phase on. The access cycle, with PSEL, PENABLE and PREADY
high, only qualifies them (``write``), so PSEL and PENABLE pass one AND on
their way to a trim, configuration or shadow register, and no other APB
input reaches one in that cycle.

The write request registers are listed below.

============  ==========  =====================================================
Register      Bits        Contents
============  ==========  =====================================================
``sel_r``     12          Encoded register and array entry, read by the bodies
                          as ``write_id``, ``ilv_index`` and ``tap_index``
``strobe_r``  41 + 32     One write strobe for each register and each
                          configuration word, all zero for a read
``write_r``   1           PWRITE
``wdata_r``   32          PWDATA, read as ``wdata``
``pstrb_r``   4           PSTRB, read as ``wmask`` with one bit per data bit
============  ==========  =====================================================

The configuration words, COMMIT and the single-cycle actions (RESTART,
SNAPSHOT, CLEAR and START) are written from their own strobe. The shadow set,
the trims and residues and the write-one-to-clear bits are written from the
encoded select, which the assertions compare with the strobes in every
write.

The load goes on in the cycles of a hard reset, because PREADY is low there.
A transfer held by PREADY through a hard reset therefore completes in the
second cycle after the reset with the request that the master still holds.
A strobe loaded only in the setup phase would fail there. With the setup
phase of a COMMIT write in cycle ``s`` and the reset in cycle ``s`` or
``s+1``, the reset would clear it, and the master would see the write
complete while nothing was written.

The register file's synthesis figures with this write path, its worst path
at full width in each build among them, are given in section 12.1 and its
layout in the README, section 4.4.

14.2 Soft reset copies
----------------------

CTRL.SOFT_RESET (``cfg_r`` in ``gbk_regs``) reaches the units through
``gbk_soft_reset``, which holds two register stages of copies. Four root
copies take the bit, and each drives the leaf copies of one group of units.
Every unit takes soft reset from its own leaf, and the register file takes
one for STATUS.0. The depth is ``SOFT_RESET_DEPTH`` in ``gbk_pkg`` (2), and
every copy has it, so the whole block enters and leaves soft reset in the
same cycle. Soft reset is therefore in force from the third cycle after the
CTRL write, as the interface datasheet states in section 6.2. Hard reset
clears every copy.

The groups of the tree are listed below.

====  =========================================================================
Root  Leaves
====  =========================================================================
0     ``u_align``, ``u_corr``, ``u_ffe``, ``u_dfe``
1     ``u_dec_y_delay``, ``g_mlse.u_dec_delay``, ``g_mlse.u_mlse``, ``u_symout``
2     ``u_cal_og``, ``u_cal_skew``, ``u_cdr``, ``u_adapt``
3     ``g_mon.u_mon``, ``u_seq``, ``u_regs``
====  =========================================================================

The copies carry a keep attribute, because synthesis would otherwise merge
the copies of one stage, whose inputs are equal, into one flop that drives
every unit. A synthesis of ``gbk_soft_reset`` alone, run by hand on commit
``70a726e`` and not a make step, kept all 19 flops, and without the attribute
it left one flop for each stage. Leaves of units left out
of a build (the MLSE slot, the link monitor) drive nothing there.

Copies of unequal depth would break a soft reset of a locked link. The CDR
would clear LOCKED a cycle or two before the link monitor enters reset, and
the monitor would see the lock lost and set LOL. ``gbk_soft_reset`` asserts
that every leaf holds the same value and that it follows CTRL.SOFT_RESET by
exactly ``SOFT_RESET_DEPTH`` cycles.

Each unit's soft reset input is driven by a flip-flop with wires alone
between, so the layout gives it 20 % of the period as its port budget
(section 12.2) and no soft reset net fans out to every unit. ``make
pnr-budgets`` on commit ``7d9d01f`` traced the soft reset input of each
unit of the layout outside the MLSE to a leaf of its own, and those of the
MLSE's front, trees and block to the MLSE's one leaf.

