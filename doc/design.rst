.. =============================================================================
.. design.rst : microarchitecture and unit boundaries
.. =============================================================================

=================================
Grosbeak-RXDSP Microarchitecture
=================================

1. Units
========

The block is split into the units below. Each unit is one or more ``gbk_``
modules, and the shared parameters and types live in ``gbk_pkg``. The units
marked as planned are specified in the interface datasheet but are not in
this release.

==========================  ==============  ===========================================================
Unit                        Module          Job
==========================  ==============  ===========================================================
Sample alignment            gbk_align       Reorder sub-ADC outputs, convert codes, zero bubbles
Correction                  gbk_corr        Fine offset and gain residues per interleave
FFE                         gbk_ffe         12-tap feed-forward equalizer across the word
DFE                         gbk_dfe         Speculative slicers, log-depth look-ahead, word carry
Symbol output               gbk_symout      Precoder inverse, Gray decode, output register
Coefficient bank            gbk_coef        Active set, derived thresholds, per-unit delay lines
Register file               gbk_regs        APB4 slave, shadows, trims, residues, status, interrupt
Delay line                  gbk_delay       Valid-qualified pipeline delay (MLSE slot)
Offset and gain estimators  gbk_cal_og      Planned
Skew estimator              gbk_cal_skew    Planned
MLSE                        gbk_mlse        Planned
CDR                         gbk_cdr         Planned
Adaptation                  gbk_adapt       Planned
Link monitor                gbk_mon         Planned
Sequencer                   gbk_seq         Planned
==========================  ==============  ===========================================================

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
belongs to and carries it along with the word. A 4-bit set identifier travels
with every copy, so assertions and the swap proof can check that every stage
of a word used one set.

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
