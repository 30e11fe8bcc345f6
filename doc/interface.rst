.. =============================================================================
.. interface.rst : ports, registers and behaviour of Grosbeak-RXDSP
.. =============================================================================

==================================
Grosbeak-RXDSP Interface Datasheet
==================================

1. Design
=========

Grosbeak-RXDSP is the receive DSP back end of a 53.125 GBd PAM4 SerDes lane.
A 64-way time-interleaved 6-bit ADC delivers one word of 128 samples per
cycle, and the block returns one word of 128 PAM4 symbols per cycle to the
PCS, a fixed number of cycles later. The block runs on one clock, ``i_clk``,
at 415.0390625 MHz (period 2409 ps), which is the symbol rate divided by 128.
The APB4 port runs on the same clock, so the block has a single clock domain.

The main path is a fixed-latency pipeline: sample alignment, per-interleave
correction, a 12-tap FFE, a one-tap look-ahead DFE, an optional windowed MLSE
and symbol output. Calibration estimators, the CDR, adaptation, the link monitor
and the startup sequencer work beside it and never stall it. Nothing in the
block applies backpressure.

The word width is the top-level parameter ``SYMBOLS``. It is 128 in the
product and 16 in the layout build. The main path requires a multiple of 16
from 16 to 128, and the units that the formal proofs run on alone also
accept 8. There are ``INTERLEAVES = SYMBOLS/2`` sub-ADCs, and each one
contributes two samples to every word.

The figure below shows the main path and the cycle at which each unit
registers its result, counted from the cycle in which the word is on
``i_adc_data``.

.. code-block:: text

   i_adc_data -> align -> corr -> FFE -----> DFE ---------> MLSE --------> symout -> o_sym_data
                  1       2..3    4..6       7..10           7..17          11 / 18
                           ^       ^          ^                              ^
                  APB -> regs -> coef (active set, one delay line per unit) -+
                           |
                           +-> trims, residues, PI code

2. Ports
========

2.1 Port list
-------------

The ports of ``gbk_top`` are listed in the table below. They are the same in
every build. Widths use ``S`` for ``SYMBOLS`` and ``I`` for ``INTERLEAVES``.

=================  =====  ======  ==================================================
Port               Dir    Width   Description
=================  =====  ======  ==================================================
i_clk              in     1       Clock, 415.0390625 MHz
i_rst_n            in     1       Synchronous active-low reset of the whole block
i_adc_valid        in     1       The word on ``i_adc_data`` is valid this cycle
i_adc_data         in     6*S     ADC word (section 2.2)
o_trim_offset      out    6*I     Offset trim code of each sub-ADC (section 3.3)
o_trim_gain        out    6*I     Gain trim code of each sub-ADC
o_trim_delay       out    6*I     Delay trim code of each sub-ADC
o_pi_code          out    7       Phase interpolator code, 1/128 UI per step
o_sym_valid        out    1       The word on ``o_sym_data`` is valid this cycle
o_sym_data         out    2*S     PCS symbol word (section 2.3)
i_psel             in     1       APB4 select
i_penable          in     1       APB4 enable
i_pwrite           in     1       APB4 write
i_paddr            in     16      APB4 byte address
i_pwdata           in     32      APB4 write data
i_pstrb            in     4       APB4 write strobes
i_pprot            in     3       APB4 protection, ignored
o_prdata           out    32      APB4 read data
o_pready           out    1       APB4 ready
o_pslverr          out    1       APB4 slave error
o_irq              out    1       Interrupt, active high
=================  =====  ======  ==================================================

Trim fields are packed with interleave ``k`` in bits ``[6k+5:6k]``.

Every output port is driven straight by a flip-flop of the block, with no
logic between the flip-flop and the port. ``o_pi_code`` is the top seven
bits of the CDR's phase register (section 11), and ``o_pready`` is a
register that a hard reset clears (section 6.1).

2.2 ADC word
------------

Sub-ADC ``k`` occupies bits ``[12k+11:12k]`` of ``i_adc_data``. Bits
``[12k+5:12k]`` hold its first sample of the word, which is symbol ``k``, and
bits ``[12k+11:12k+6]`` hold its second sample, which is symbol ``k+I``.
Symbol 0 is the earliest in time. Interleave ``k`` therefore samples symbols
``k`` and ``k+I`` of every word, and symbol ``n`` belongs to interleave
``n mod I``.

Each code is 6-bit unsigned offset binary with mid-scale between codes 31 and
32. Codes 0 and 63 are full scale. A word offered with ``i_adc_valid`` low is
a bubble: its samples are replaced by x = 0 (section 4.1) at the input, it
never sets a CLIP bit, and it travels down
the pipeline so that the latency of every other word is unchanged.

2.3 Symbol word
---------------

Symbol ``n`` of the output word occupies ``o_sym_data[2n+1:2n]``, in the same
time order as the input word. Each symbol is the Gray-decoded PAM4 symbol
(section 4.5). While ``o_sym_valid`` is low, ``o_sym_data`` is zero.

2.4 APB4
--------

The APB4 port is a zero-wait-state slave. ``o_pready`` is high in every
access phase, except in every cycle of a hard reset and in the first cycle
after it (section 6.1). ``i_paddr[1:0]`` and ``i_pprot`` are ignored. For
writes, a byte lane whose strobe is low is left unchanged, including
write-one-to-clear and command fields. Strobes are ignored for reads.

The address is decoded in the setup phase, and the read data and the error
response are registered at the end of the setup cycle, so ``o_prdata`` and
``o_pslverr`` come straight from flip-flops. A read therefore returns the
contents of its register as they stand in its setup cycle, before the clock
edge that ends it. These contents include every write whose access phase
completed in an earlier cycle and every change that another section places at
the end of an earlier cycle. Where this datasheet says that reads return a
value from cycle ``c``, it means reads whose setup phase is in cycle ``c`` or
later. Reads have no side effects. A write, with its write-one-to-clear and
single-cycle actions, takes effect at the end of the cycle in which its access
phase completes (section 5.2).

In the cycle after every cycle in which ``i_psel`` is high and no access
phase completes, ``o_prdata`` and ``o_pslverr`` carry the response for the
address and direction of that cycle. In every other cycle both are zero.
The response registered in a cycle in which ``i_rst_n`` is low is formed
from the reset contents. The master samples ``o_prdata`` and ``o_pslverr``
only in the cycle in which the access phase completes. ``o_prdata`` is zero
for a write and for an access that ends with ``o_pslverr`` high.

The outcome of the cases that a testbench has to know is given in the table
below. In it, the setup phase is in cycle ``s`` and the access phase in cycle
``s+1`` unless stated otherwise.

==================================================  ===========================================================
Case                                                Outcome
==================================================  ===========================================================
Read                                                Returns the contents of cycle ``s``
Write whose access phase completes in cycle ``t``,  The read returns the written value, merged under the
then a read of the same register with ``s = t+1``   strobes with the old contents
Event that changes a status bit at the end of       The read misses it, and the next read returns it
cycle ``s``
Hard reset in force in the access phase ``s+1``,    The access phase is held while ``o_pready`` is low and
or in the setup cycle ``s``                         completes in the second cycle after the reset (section
                                                    6.1). A read returns the reset value of its register
                                                    (section 8), however long the reset. A write is applied
                                                    to the reset contents
Soft reset coming into force in cycle ``s``         The read returns the contents of cycle ``s``, before the
(CTRL write completing in cycle ``s-3``)            soft reset clears any state at the end of that cycle
                                                    (section 6.2). STATUS.0 already reads one
Setup phase not followed by its access phase        No effect. Nothing is written, and the response of the
                                                    setup phase is driven in cycle ``s+1`` and ignored
==================================================  ===========================================================

An access to an address that is not in the register map (section 8) completes
with ``o_pslverr`` high, read data zero and no side effect. The per-interleave
arrays are mapped only for ``k < I``. The registers of a unit left out of the
build remain mapped and read zero, and writes to them are ignored, except
ALPHA and ACT_ALPHA (section 8.3, note 2). A write to a read-only register
or field is ignored without an error.

3. Formats
==========

3.1 Formats at unit boundaries
------------------------------

The formats below hold at the boundaries between units, and the reference
model uses them.

======================  ==========================================================
Signal                  Format
======================  ==========================================================
ADC code c              6-bit unsigned offset binary
Sample x                8-bit two's complement, quarter-LSB units, x = 4c - 126
Corrected sample z      8-bit two's complement, quarter-LSB units
FFE coefficient         8-bit two's complement, six fraction bits (64 is 1.0)
FFE output y            8-bit two's complement, quarter-LSB units
Decision                2-bit index k of slicer level Lk, whatever the level order
Slicer level, DFE tap   8-bit two's complement, y units
Programmed threshold    8-bit two's complement, y units
Speculative threshold   10-bit two's complement, y units
MLSE alpha              8-bit two's complement, six fraction bits
Fine offset residue     8-bit two's complement, 1/16 of a quarter LSB
Fine gain residue       8-bit two's complement, 2^-12 per step
Trim code               6-bit two's complement, 0 means no correction
PI code                 7-bit unsigned, 1/128 UI per step, wraps from 127 to 0
Output symbol           2 bits, Gray decoded, symbol 0 in bits 1:0
======================  ==========================================================

In every formula below, ``sat8(v)`` clamps ``v`` to -128..127, ``>>>`` is an
arithmetic shift right (a floor), and all arithmetic is exact integer
arithmetic before the clamp.

3.2 Bubbles and neighbouring words
----------------------------------

The neighbours of the word offered in cycle ``t`` are the words offered in
cycles ``t-1`` and ``t+1``. A neighbour contributes its samples only if it was
offered with ``i_adc_valid`` high while no reset was in force (section 6),
and otherwise contributes zeros. State carried from word to word, such as the
DFE's and the precoder's last decision, advances only on delivered words.

3.3 Trim codes
--------------

The trim codes are defined by what the sub-ADC does with them. The ranges
cover twice the start errors, because gain is corrected against the average
of all interleaves and skew against interleave 0.

========  ====================================================  ==============
Trim      Effect of code v on sub-ADC k                         Range
========  ====================================================  ==============
Offset    Input shifted by +0.25 v LSB                          +-8 LSB
Gain      Gain multiplied by (1 + 0.005 v)                      +-16 %
Delay     Sampling instant moved later by 0.15 v ps             +-4.8 ps
========  ====================================================  ==============

Each trim output is a register that holds the code in force. A code that a
calibration loop writes at the end of cycle ``c`` is on its output from cycle
``c+2``, and a TRIM write whose access phase completes in cycle ``t`` is on
its output from cycle ``t+1`` (section 5.2). Apart from a hard reset, which
clears every code, a trim output changes at no other time. In particular, no
trim output changes in the cycle in which a loop is enabled or disabled or a
soft reset starts or ends, and a TRIM write changes only the fields that its
strobes select, of its own interleave.

A trim code that is on its output in cycle ``u`` reaches the samples of the
words offered from cycle ``u + TRIM_LATENCY`` on. A PI code that is on
``o_pi_code`` in cycle ``u`` reaches the samples of the words offered from
cycle ``u + PI_LATENCY`` on. Both latencies are 4 cycles. A larger PI code
samples later, and the code is unwrapped by the shortest signed difference
between successive codes.

4. Main path arithmetic
=======================

4.1 Alignment
-------------

Symbol ``n`` of a valid word has ``x[n] = 4c - 126``, where ``c`` is its code
taken from the position given in section 2.2. A bubble has ``x[n] = 0``.

4.2 Correction
--------------

Each sample is corrected with the fine residues of its interleave ``k``.
With fine offset ``ro[k]`` and fine gain ``rg[k]``:

.. code-block:: text

   a    = 16 * x + ro[k]
   p    = a * (4096 + rg[k])
   z    = sat8((p + 32768) >>> 16)

4.3 FFE
-------

The FFE forms each output from the word and its two neighbours. Let ``s[m]``
be the corrected samples of the previous, current and next words laid end to
end, with ``s[0]`` the current word's symbol 0, so ``s[-1]`` is the previous
word's last symbol and ``s[S]`` is the next word's symbol 0. A neighbour that
is not valid gives zeros (section 3.2). With taps ``c[0..11]`` and main-cursor
position ``P`` from the word's coefficient set:

.. code-block:: text

   acc[n] = sum over k = 0..11 of c[k] * s[n + P - k]
   y[n]   = sat8((acc[n] + 32) >>> 6)

Taps ``k < P`` are pre-cursor taps and multiply later samples. The FFE always
waits for the next word, whatever ``P`` is, so its latency is fixed.

4.4 DFE
-------

Each word's coefficient set yields three threshold midpoints ``m[i]`` and
twelve speculative thresholds ``t[j][i]``, one set of three for each value
``j`` of the previous decision. With levels ``L[0..3]``, programmed thresholds
``T[0..2]`` and DFE tap ``b``:

.. code-block:: text

   m[i]    = T[i]                       if MODE.THRESH_PROG = 1
   m[i]    = (L[i] + L[i+1]) >>> 1      otherwise
   t[j][i] = m[i] + b * (2j - 3)        10 bits, exact
   d[n]    = (y[n] >= t[d[n-1]][0]) + (y[n] >= t[d[n-1]][1]) + (y[n] >= t[d[n-1]][2])

For ``n = 0``, ``d[-1]`` is the last decision of the most recent valid word
since the last reset of the data path, or 0 if there is none. The decisions
are resolved across the word by a parallel prefix, and the result equals the
serial recursion above exactly.

4.5 Symbol output
-----------------

Let ``r[n]`` be the selected decision, which is the DFE decision unless the
MLSE is built and enabled. With MODE.PRECODE set, the inverse of the
1/(1+D) mod 4 precoder is applied, otherwise ``g[n] = r[n]``. The result is
Gray decoded.

.. code-block:: text

   g[n]    = (r[n] + r[n-1]) mod 4      if MODE.PRECODE = 1
   bits    = 00, 01, 11, 10             for g = 0, 1, 2, 3 (bit 1 first)

``r[-1]`` is the last selected decision of the most recent valid word since
the last reset of the data path, or 0 if there is none. It is tracked whether
or not MODE.PRECODE is set.

5. Timing
=========

5.1 Latency
-----------

A valid word offered in cycle ``t`` appears on ``o_sym_data`` with
``o_sym_valid`` high in cycle ``t + LATENCY``. The latency depends only on the
build. It never depends on data, register settings, the cursor position or
whether the MLSE is enabled. The table below gives the published latency.

=====================  =========  ====================
Build                  Latency    Specification limit
=====================  =========  ====================
Without MLSE           11 cycles  14 cycles
With MLSE (default)    18 cycles  22 cycles
=====================  =========  ====================

The table below gives the cycle, counted from the cycle in which the word is
on ``i_adc_data``, at which each unit registers its result.

=========  ==========  ====================================================
Cycle      Unit        Work
=========  ==========  ====================================================
1          align       Reorder, code conversion, bubble zeroing
2          corr        Partial products, offset folded in as a constant row
3          corr        Final add, round and saturate
4          ffe         Wait for the next word
5          ffe         Products and carry-save reduction to three rows
6          ffe         Addition of three rows, round and saturate
7          dfe         Twelve comparisons per symbol
8 to 9     dfe         Parallel prefix of decision maps
10         dfe         Resolve with the previous word's last decision
7 to 17    mlse        Windowed detector beside the DFE (section 13.5)
11 to 17   mlse        DFE decisions delayed to the detector's output
11 or 18   symout      Precoder inverse, Gray decode, output register
=========  ==========  ====================================================

5.2 Effect of register writes
-----------------------------

The table below states which words a register write reaches. The write's
access phase completes in cycle ``t``, which is the cycle in which
``i_psel``, ``i_penable`` and ``o_pready`` are all high.

=======================  ====================================================
Write                    Effect
=======================  ====================================================
COMMIT                   Named groups apply to words offered in cycle t+2 and later,
                         and SET_ID and the ACT registers read the new set from t+2
RES[k]                   Applies to words offered in cycle t+1 and later
TRIM[k]                  New code on the trim output from cycle t+1
PI_CODE                  With the CDR disabled, new code on ``o_pi_code`` from cycle t+2
CDR_LOCK, CDR_SETTLE     Lock detector uses the new fields from cycle t+1, and the
                         settle and false-lock limits of the window take the new
                         MEAN_LIMIT and LIMIT for words judged from t+1 (section 11.5)
CTRL.SOFT_RESET          Setting the bit puts soft reset in force from cycle t+3,
                         and clearing it ends soft reset after cycle t+2
                         (section 6.2)
Shadow registers         No effect on traffic until committed
=======================  ====================================================

A sub-ADC code of 0 or 63 in a valid word offered in cycle ``u`` sets that
interleave's CLIP bit and IRQ_STATUS.CLIP at the end of cycle ``u+1``, so a
read whose setup phase is in cycle ``u+2`` or later returns them set, and a
write-one-to-clear completing in cycle ``u+1`` leaves them set. ``o_irq`` is
high in cycle ``w+1`` when some bit is set and enabled in cycle ``w``.

6. Resets
=========

6.1 Hard reset
--------------

``i_rst_n`` is a synchronous active-low reset of the whole block, and it
takes effect at the end of each cycle in which it is low. The one exception
is ``o_pready``, a register that the reset clears at once, so it is low in
every cycle with ``i_rst_n`` low and in the first cycle with ``i_rst_n``
high, and high again from the second cycle after the reset ends. No transfer
completes while the reset is in force, whatever the cycle in which it starts
(section 2.4). Words on the ADC port
are discarded while ``i_rst_n`` is low. The APB master need not be reset
with the block. A transfer whose access phase is held by ``o_pready``
through a hard reset completes normally, with its own address and data, in
the second cycle after the reset ends. Every register, shadow and active coefficient set, trim
code, residue, counter and loop returns to its reset value. The first cycle
with ``i_rst_n`` high accepts an APB setup phase and a valid ADC word.

6.2 Soft reset
--------------

CTRL.SOFT_RESET resets the data path and the loops while keeping calibration
and coefficients. The bit reaches every unit through two register stages, so
soft reset is in force in cycle ``c`` when CTRL.SOFT_RESET holds one in cycle
``c-2``, and the whole block enters and leaves it in the same cycle. A CTRL
write whose access phase completes in cycle ``t`` and sets the bit puts soft
reset in force from cycle ``t+3``. A write completing in cycle ``t`` that
clears the bit leaves it in force up to cycle ``t+2``, and not from cycle
``t+3``. CTRL reads the written bit from cycle ``t+1``, while STATUS.0 reads
one in the cycles in which soft reset is in force. A hard reset clears the
bit and both stages together.

The table below lists what soft reset resets and what it keeps.

==========================================  ===========================
State                                       Soft reset
==========================================  ===========================
Words in flight, decision and precoder      Discarded and reset
carries, ``o_sym_valid``
Estimator windows, sums and stages          Reset
Estimator trim accumulators (section 9.8)   Kept
CDR frequency accumulator                   Cleared
CDR phase register and ``o_pi_code``        Kept
Adaptation engine state                     Reset
Link monitor and sequencer                  Reset
Register file, shadow registers             Kept
Active coefficient set and delay lines      Kept
Trim codes and fine residues                Kept
==========================================  ===========================

Words offered while soft reset is in force are discarded. APB stays
available, and a commit made during soft reset is applied as usual, so it
reaches the first words offered after the soft reset ends. A soft reset
changes no trim code. A trim update that a loop wrote before the soft reset
still reaches its output two cycles after the write (section 3.3).

6.3 Words and resets
--------------------

A valid word offered in cycle ``t`` is delivered in cycle ``t + LATENCY`` if,
and only if, neither reset is in force in any cycle from ``t`` to
``t + LATENCY - 1``. Otherwise it is discarded and no output word stands for
it. Note that a word delivered in cycle ``t + LATENCY`` has no reset in force
from ``t`` on, so its next neighbour is counted by the rule of section 3.2
even if a later reset discards that neighbour itself.

For a soft reset set by a CTRL write completing in cycle ``t1`` and cleared
by one completing in cycle ``t2``, soft reset is in force from cycle
``t1+3`` to ``t2+2`` (section 6.2). The last word delivered before it is the
word offered in cycle ``t1 + 3 - LATENCY``, and the first word delivered
after it is the word offered in cycle ``t2+3``.

7. Coefficient sets
===================

7.1 Shadow, commit and active set
---------------------------------

Software writes coefficients into shadow registers, which have no effect on
traffic. A write of COMMIT with a group mask copies the named groups from the
shadow registers into the single active set, and the active set reaches every
unit through a delay line matched to that unit's stage, so a set travels with
its word. The groups are listed in the table below.

=======  ========  ===================================================
Bit      Group     Registers
=======  ========  ===================================================
0        FFE       FFE_TAP[0..11], FFE_CURSOR
1        DFE       DFE_TAP
2        SLICER    LEVELS, THRESH
3        MLSE      ALPHA
4        MODE      MODE
=======  ========  ===================================================

Groups not named keep their active values, so a partial commit never reverts
an adapted coefficient. Every word uses exactly one set in every unit, and the
derived thresholds of a word always come from that word's own set.

The active set carries a 5-bit identifier, SET_ID, which advances by one,
modulo 32, in every cycle in which the active set is written. A commit with a
non-zero group mask writes it, whether or not the committed values differ from
the active ones, and so does an adaptation update that names a group (section
12.3). A commit and an update in the same cycle advance SET_ID once. It is an
identifier and not a count, so it wraps. Its 32 values outnumber the 17
cycles of the longest coefficient delay line, so an identifier never repeats
within one word's flight, even at one write per cycle.

7.2 Requests that meet
----------------------

The table below states the outcome wherever two requests meet on one register
or resource.

==================================================  ===========================================================
Requests                                            Outcome
==================================================  ===========================================================
Two commits in cycles t1 < t2                       Words from t1+2 to t2+1 use the first, words from t2+2 the second
Commit and adaptation write of one group,           The commit wins and the write is dropped. Adaptation
same cycle                                          continues from the committed values, and the loop's
                                                    burst restarts (sections 12.3 and 12.5)
Commit and adaptation write of different groups,    Both apply in that cycle
same cycle
Commit of a group between an adaptation capture     The write of that group is dropped (section 12.3)
and its write
Freeze, ADAPT_CTRL.EN clear or soft reset with an   The capture is abandoned (section 12.1), or the write
adaptation capture in flight or its write pending   of each stopped loop is dropped (section 12.3)
Loss of CDR lock with an adaptation capture in      The capture is abandoned (section 12.1), or the write
flight or its write pending                         is dropped and the bursts restart (sections 12.3
                                                    and 12.5)
Commit during soft reset                            Applied as usual (section 6.2)
Shadow write after a commit                         Reaches the shadow only, until the next commit
TRIM or RES write while the owning estimator        Ignored. The field reads the live value
is enabled
PI_CODE write while the CDR is enabled or in the    Ignored. The register reads the live code
first cycle after it is disabled
Enable or freeze write while the sequencer is       Ignored for the bits the sequencer drives (section 15.2)
busy
MLSE switch-on of the sequencer and an APB          One commit of both (section 15.3)
commit, same cycle
Write-one-to-clear and a new event on one bit,      The bit stays set
same cycle
==================================================  ===========================================================

8. Register map
===============

8.1 Conventions
---------------

Addresses are byte addresses. Every register is 32 bits wide, and bits not
listed read zero and ignore writes. The access types are RW (read and write),
RO (read only), WO (write only, reads zero), W1C (write one to clear) and
W1P (write one for a single-cycle action, reads zero). Signed fields are
two's complement. A write of an out-of-range value to a field with a stated
range stores the nearest end of the range.

8.2 Block control
-----------------

The block control registers are listed below.

=======  ===========  ======  ==========  ===========  ========================================
Addr     Register     Bits    Access      Reset        Field
=======  ===========  ======  ==========  ===========  ========================================
0x000    ID           31:0    RO          0x47424B01   Block identifier and version
0x004    CAP          0       RO          build        MLSE built (HAS_MLSE)
0x004    CAP          1       RO          build        Link monitor built (HAS_MONITOR)
0x004    CAP          31:16   RO          build        SYMBOLS
0x008    CTRL         0       RW          0            SOFT_RESET
0x00C    COMMIT       4:0     W1P         0            Group mask (section 7.1)
0x010    SET_ID       4:0     RO          0            Identifier of the active set
0x014    STATUS       0       RO          0            Soft reset in force
0x014    STATUS       1       RO          0            Sequencer busy
0x014    STATUS       2       RO          0            Sequencer done
0x014    STATUS       3       RO          0            CDR locked
0x014    STATUS       4       RO          0            Loss of lock
0x018    IRQ_STATUS   8:0     W1C         0            Sticky interrupt causes (section 8.9)
0x01C    IRQ_ENABLE   8:0     RW          0            Interrupt enables, one per cause
=======  ===========  ======  ==========  ===========  ========================================

8.3 Coefficient shadows and active set
--------------------------------------

The shadow registers below read back the shadow value. The active set is read
at the ACT addresses, which hold the same fields, read only, at the offsets
given.

=======  ==============  ======  ======  ===========  ==============================================
Addr     Register        Bits    Access  Reset        Field
=======  ==============  ======  ======  ===========  ==============================================
0x040    FFE_TAP[k]      7:0     RW      note 1       Tap k at 0x040 + 4k, k = 0..11
0x070    FFE_CURSOR      3:0     RW      2            Main-cursor position P, range 0..11
0x074    DFE_TAP         7:0     RW      9            DFE tap b
0x078    LEVELS          7:0     RW      0xA0         Level L0 (-96)
0x078    LEVELS          15:8    RW      0xE0         Level L1 (-32)
0x078    LEVELS          23:16   RW      0x20         Level L2 (32)
0x078    LEVELS          31:24   RW      0x60         Level L3 (96)
0x07C    THRESH          7:0     RW      0xC0         Threshold T0 (-64)
0x07C    THRESH          15:8    RW      0x00         Threshold T1 (0)
0x07C    THRESH          23:16   RW      0x40         Threshold T2 (64)
0x080    ALPHA           7:0     RW      0            MLSE alpha, note 2
0x084    MODE            0       RW      0            PRECODE, inverse precoder on
0x084    MODE            1       RW      0            MLSE_EN, note 2
0x084    MODE            2       RW      0            THRESH_PROG, programmed thresholds
0x0C0    ACT_FFE_TAP     7:0     RO      note 1       Active tap k at 0x0C0 + 4k
0x0F0    ACT_FFE_CURSOR  3:0     RO      2            Active cursor
0x0F4    ACT_DFE_TAP     7:0     RO      9            Active DFE tap
0x0F8    ACT_LEVELS      31:0    RO      0x6020E0A0   Active levels
0x0FC    ACT_THRESH      23:0    RO      0x4000C0     Active thresholds
0x100    ACT_ALPHA       7:0     RO      0            Active alpha, note 2
0x104    ACT_MODE        2:0     RO      0            Active mode bits
=======  ==============  ======  ======  ===========  ==============================================

Note 1: tap 2 resets to 0x50 (1.25), taps 1 and 3 to 0xF8 (-0.125) and every
other tap to 0. With DFE_TAP at 9 this is a starting equalizer for the 20 dB
channel of the specification, on which it opens the eye at the slicers, so
that the CDR can lock and decision-directed calibration and adaptation can
start from reset (section 15). The main tap alone leaves that eye closed.
On another channel, software commits its own starting set before it enables
the loops.

Note 2: MLSE_EN is read-only zero in a build without the MLSE. In the MLSE
build it is read and written like the other MODE bits, in the shadow and in
ACT_MODE. ALPHA and ACT_ALPHA are read and written as in the MLSE build.

8.4 Calibration
---------------

The calibration registers and per-interleave arrays are listed below. The
estimators own a trim or residue field while their enable is set (section
7.2). TRIM reads the codes on the trim outputs, and RES reads the residues
that the correction applies.

=======  ==============  ======  ======  =======  =====================================================
Addr     Register        Bits    Access  Reset    Field
=======  ==============  ======  ======  =======  =====================================================
0x200    CAL_CTRL        0       RW      0        OFS_EN, offset estimator
0x200    CAL_CTRL        1       RW      0        GAIN_EN, gain estimator
0x200    CAL_CTRL        2       RW      0        SKEW_EN, skew estimator
0x200    CAL_CTRL        3       RO      0        Reserved, reads zero and ignores writes
0x200    CAL_CTRL        4       RW      1        GEAR_EN, gear shifting
0x204    CAL_WINDOW      3:0     RW      12       WIN_LOG2, window of 2^K words, range 8..15
0x204    CAL_WINDOW      7:4     RW      8        SUB_LOG2, sub-window of 2^K words, range 4..WIN_LOG2,
                                                  the WIN_LOG2 stored by the same write
0x208    CAL_GAIN        3:0     RW      3        OFS_SHIFT, offset loop gain 2^-n
0x208    CAL_GAIN        7:4     RW      3        GAIN_SHIFT, gain loop gain 2^-n
0x208    CAL_GAIN        11:8    RW      2        SKEW_SHIFT, skew tracking loop gain 2^-n (section 10.5)
0x20C    CAL_FLOOR       15:0    RW      0x6000   Window transition density floor, 2^-16
0x20C    CAL_FLOOR       31:16   RW      0x5000   Sub-window transition density floor, 2^-16
0x210    CAL_STATUS      2:0     RO      0        Offset, gain and skew loops settled
0x210    CAL_STATUS      3       RO      0        Last window discarded by the floor
0x210    CAL_STATUS      10:8    W1C     0        Offset, gain and skew saturation, sticky
0x214    CAL_SKEW_GEAR   3:0     RW      1        FAST_SHIFT, skew fast-stage loop gain 2^-n
0x214    CAL_SKEW_GEAR   15:8    RW      4        FAST_WINDOWS, updates in the skew fast stage
0x218    CAL_BOUND       7:0     RW      0x80     OFS_BOUND, offset settle bound, 1/16 code
0x218    CAL_BOUND       15:8    RW      0xA0     GAIN_BOUND, gain settle bound, 1/16 code
0x218    CAL_BOUND       23:16   RW      0x30     SKEW_BOUND, skew settle bound, 1/16 code
0x1000   TRIM[k]         5:0     RW      0        Offset trim, at 0x1000 + 4k
0x1000   TRIM[k]         13:8    RW      0        Gain trim
0x1000   TRIM[k]         21:16   RW      0        Delay trim
0x1100   RES[k]          7:0     RW      0        Fine offset residue, at 0x1100 + 4k
0x1100   RES[k]          23:16   RW      0        Fine gain residue
0x1200   CLIP[0]         31:0    W1C     0        Clip of interleaves 0..31, sticky
0x1204   CLIP[1]         31:0    W1C     0        Clip of interleaves 32..63, sticky
=======  ==============  ======  ======  =======  =====================================================

CLIP[1] is mapped only when ``I > 32``. Bits of CLIP for ``k >= I`` read zero.
The addresses 0x21C to 0x23C are reserved for calibration registers. They
are not mapped, so an access to them completes as in section 2.4.

8.5 CDR
-------

The CDR registers are listed below.

=======  ============  ======  ======  =======  =================================================
Addr     Register      Bits    Access  Reset    Field
=======  ============  ======  ======  =======  =================================================
0x300    CDR_CTRL      0       RW      0        EN, CDR loop drives the PI code
0x300    CDR_CTRL      1       RW      1        FD_EN, rotational frequency detector during acquisition
0x300    CDR_CTRL      2       RW      1        GEAR_EN, gear shifting
0x300    CDR_CTRL      3       RW      1        DFE_SUB, subtract the DFE tap in the detector
0x300    CDR_CTRL      11:8    RW      4        KP_SHIFT, proportional gain 2^-n
0x300    CDR_CTRL      15:12   RW      10       KI_SHIFT, integral gain 2^-n
0x304    PI_CODE       6:0     RW      0        Manual PI code, reads the live code
0x308    CDR_PHASE     15:0    RO      0        Phase register bits 23:8, code in bits 15:9
0x30C    CDR_FREQ      23:0    RO      0        Frequency accumulator, 2^-24 UI per cycle
0x310    CDR_STATUS    0       RO      0        Locked
0x310    CDR_STATUS    1       RO      0        Frequency detector armed (section 11.5)
0x310    CDR_STATUS    2       RO      0        SETTLED, tracking gains in force (section 11.5)
0x310    CDR_STATUS    8       W1C     0        Frequency accumulator saturated, sticky
0x310    CDR_STATUS    9       W1C     0        Slip after lock, sticky
0x310    CDR_STATUS    10      W1C     0        Window sum saturated, sticky
0x310    CDR_STATUS    11      W1C     0        Window step sum saturated, sticky
0x314    CDR_LOCK      15:0    RW      0x0080   DWELL, lock detector window in cycles
0x314    CDR_LOCK      23:16   RW      0xFF     LIMIT, lock detector limit on the word sum
0x314    CDR_LOCK      31:24   RW      0x02     AMBIG, limit on ambiguous symbols per 16 symbols
0x318    CDR_FD        3:0     RW      5        FD_SHIFT, frequency detector gain 2^-n
0x318    CDR_FD        6:4     RW      4        MEAN_SHIFT, running means over 2^n blocks
0x318    CDR_FD        11:8    RW      12       KA_SHIFT, integral gain 2^-n while armed
0x31C    CDR_SETTLE    15:0    RW      0x0040   MEAN_LIMIT, settle limit on the mean word sum
0x31C    CDR_SETTLE    23:16   RW      0x80     SLIP, slip limit on the window step sum, 2^16 units
=======  ============  ======  ======  =======  =================================================

8.6 Adaptation
--------------

The adaptation registers are listed below. A freeze bit stops its loop.

=======  ============  ======  ======  =======  =================================================
Addr     Register      Bits    Access  Reset    Field
=======  ============  ======  ======  =======  =================================================
0x380    ADAPT_CTRL    0       RW      0        EN
0x380    ADAPT_CTRL    7:4     RW      4        N_LOG2, capture spacing 2^n cycles, range 3..15
0x380    ADAPT_CTRL    8       RW      0        FRZ_FFE, all FFE taps
0x380    ADAPT_CTRL    9       RW      1        FRZ_MAIN, main-cursor tap
0x380    ADAPT_CTRL    10      RW      1        FRZ_PRE1, tap P-1 while the CDR is enabled
0x380    ADAPT_CTRL    11      RW      0        FRZ_DFE
0x380    ADAPT_CTRL    12      RW      0        FRZ_ALPHA
0x380    ADAPT_CTRL    13      RW      0        FRZ_LEVELS
0x384    ADAPT_STEP    3:0     RW      2        FFE acquisition step shift, 2^n fraction LSB
                                                per unit of sum
0x384    ADAPT_STEP    7:4     RW      2        DFE acquisition step
0x384    ADAPT_STEP    11:8    RW      2        Alpha acquisition step
0x384    ADAPT_STEP    15:12   RW      2        Level acquisition step
0x388    ADAPT_FLOOR   7:0     RW      S/8      Transition floor of a captured word
0x38C    ADAPT_STATUS  15:0    RO      0        UPDATES, captures past the floor, saturating
0x38C    ADAPT_STATUS  16      W1C     0        LIMIT, a coefficient reached a limit, sticky
0x38C    ADAPT_STATUS  23:20   RO      0        TRACKING, one bit per loop
0x38C    ADAPT_STATUS  27:24   RO      0        SETTLED, one bit per loop
0x390    ADAPT_TRACK   3:0     RW      0        FFE tracking step shift
0x390    ADAPT_TRACK   7:4     RW      0        DFE tracking step
0x390    ADAPT_TRACK   11:8    RW      0        Alpha tracking step
0x390    ADAPT_TRACK   15:12   RW      0        Level tracking step
0x394    ADAPT_GEAR    15:0    RW      0        ACQ_UPDATES, updates of a loop in acquisition
0x394    ADAPT_GEAR    19:16   W1P     0        RESTART, one bit per loop
0x398    ADAPT_SETTLE  15:0    RW      512      LIMIT, bound on a window sum per 16 symbols
0x398    ADAPT_SETTLE  19:16   RW      7        WIN_LOG2, settle window 2^n updates, range 1..12
0x3A0    ADAPT_HOLDS   3:0     RW      0xF      EN, bursts and holds in tracking, one bit per loop
0x3A4    ADAPT_BURST   15:0    RW      0x6666   BL, burst of 2^n updates, one field per loop
0x3A8    ADAPT_HOLD    15:0    RW      0x8888   HL, hold of 2^n updates, one field per loop
0x3AC    ADAPT_PHASE   3:0     RO      0        Loops in a burst, one bit per loop
0x3AC    ADAPT_PHASE   7:4     RO      0        Loops in a hold, one bit per loop
=======  ============  ======  ======  =======  =================================================

Bits that hold one bit per loop are ordered FFE, DFE, alpha and levels from
the lowest bit, so RESTART of the DFE loop is bit 17 and SETTLED of the
levels is bit 27. The steps, the fraction and the reset value of
ADAPT_FLOOR are defined in section 12.3, the gear and the settle window in
section 12.4, and the bursts and holds in section 12.5. The fields of
ADAPT_BURST and ADAPT_HOLD are 4 bits wide, in the same order from bit 0
(FFE in bits 3:0, levels in bits 15:12), and take every value 0 to 15.

8.7 Link monitor
----------------

The link monitor registers are listed below. In a build without the monitor
they read zero. Counters saturate and are read from a snapshot taken by
MON_CTRL.SNAPSHOT.

=======  ============  ======  ======  ==========  =================================================
Addr     Register      Bits    Access  Reset       Field
=======  ============  ======  ======  ==========  =================================================
0x400    MON_CTRL      0       RW      0           EN
0x400    MON_CTRL      1       RW      0           PRBS_EN, PRBS31Q checker
0x400    MON_CTRL      2       W1P     0           SNAPSHOT of the counters
0x400    MON_CTRL      3       W1P     0           CLEAR of the counters and histograms
0x400    MON_CTRL      11:8    RW      10          MSE_LOG2, MSE window of 2^n words
0x400    MON_CTRL      15:12   RW      0           HIST_SHIFT, histogram bin width of 2^n
0x404    MON_MSE       31:0    RO      0           Sum of squared errors of the last window
0x408    MON_STATUS    0       RO      0           PRBS checker synchronized
0x408    MON_STATUS    1       RO      0           Loss of lock
0x40C    MON_LOL       31:0    RW      0xFFFFFFFF  MSE limit for loss of lock
0x410    MON_BITS      31:0    RO      0           Bits checked, low word (HI at 0x414)
0x418    MON_BERR      31:0    RO      0           Bit errors, low word (HI at 0x41C)
0x420    MON_SERR      31:0    RO      0           Symbol errors, low word (HI at 0x424)
0x500    MON_HIST      15:0    RO      0           Bin b of level l at 0x500 + 4(16l + b)
=======  ============  ======  ======  ==========  =================================================

The high words hold bits 47:32 of each 48-bit counter.

8.8 Sequencer
-------------

The sequencer registers are listed below. Phases are numbered 0 to 6 in the
order offset, gain, skew, CDR lock, FFE, DFE and MLSE (section 15).

=======  ==============  ======  ======  ========  =================================================
Addr     Register        Bits    Access  Reset     Field
=======  ==============  ======  ======  ========  =================================================
0x600    SEQ_CTRL        0       W1P     0         START
0x600    SEQ_CTRL        1       RW      0         STOP_ON_TIMEOUT
0x600    SEQ_CTRL        14:8    RW      0         SKIP, one bit per phase
0x604    SEQ_STATUS      2:0     RO      0         Current phase
0x604    SEQ_STATUS      3       RO      0         Busy
0x604    SEQ_STATUS      4       RO      0         Done
0x604    SEQ_STATUS      14:8    RO      0         Phase completed, one bit per phase
0x604    SEQ_STATUS      22:16   RO      0         Phase timed out, one bit per phase
0x620    SEQ_TIMEOUT[0]  23:0    RW      0x001E00  Timeout of the offset phase in cycles
0x624    SEQ_TIMEOUT[1]  23:0    RW      0x002200  Timeout of the gain phase in cycles
0x628    SEQ_TIMEOUT[2]  23:0    RW      0x00C000  Timeout of the skew phase in cycles
0x62C    SEQ_TIMEOUT[3]  23:0    RW      0x001100  Timeout of the CDR lock phase in cycles
0x630    SEQ_TIMEOUT[4]  23:0    RW      0x010000  Timeout of the FFE phase in cycles
0x634    SEQ_TIMEOUT[5]  23:0    RW      0x010000  Timeout of the DFE phase in cycles
0x638    SEQ_TIMEOUT[6]  23:0    RW      0x010000  Timeout of the MLSE phase in cycles
=======  ==============  ======  ======  ========  =================================================

The reset timeouts are set for a bring-up from reset at 128 symbols. The
three calibration phases share the 65,536 cycles within which calibration
must meet its target, counted from the cycle in which the sequencer enables
the offset loop. The offset and gain phases get 7,680 and 8,704 cycles, and
the skew phase, which holds the CDR's lock, gets the remaining 49,152. The
split and the sweep of bring-ups that it was taken from are given in the
Grosbeak-RXDSP Microarchitecture, section 11.1. The CDR lock phase allows the 4,000 cycles
within which the CDR must lock once enabled, and one lock detector window
more for the change to tracking.

8.9 Interrupt causes
--------------------

Each cause sets its bit of IRQ_STATUS, and ``o_irq`` is high while any set
bit is also enabled in IRQ_ENABLE. The causes are listed below.

=====  ============  ==================================================
Bit    Cause         Set when
=====  ============  ==================================================
0      CLIP          A valid word has a code of 0 or 63 (section 5.2)
1      CAL_SAT       A calibration trim reaches the end of its range
2      ADAPT_SAT     An adapted coefficient reaches a limit
3      CDR_SAT       The frequency accumulator saturates
4      SEQ_TIMEOUT   A sequencer phase times out
5      SEQ_DONE      The sequencer completes
6      LOL           Loss of lock is detected
7      PRBS_ERR      The PRBS checker counts an error
8      MON_SAT       A monitor counter saturates
=====  ============  ==================================================

9. Calibration
==============

The offset and gain estimators run in the background on the corrected samples
``z`` (section 4.2) of valid words. For every interleave they accumulate the
sum and the sum of absolute values of its samples over a window. When the
window closes, one update pass visits the interleaves in turn. The offset
error of an interleave is its window mean, and its gain error is its mean
absolute value against the average of all interleaves, normalized by a power
of two taken from that average, because the block has no divider. Each
estimator integrates its error into an accumulator per interleave whose upper
bits are the trim code and whose lower bits give the fine residue. A residue
follows its trim code by TRIM_LATENCY cycles, so the sum of analog and digital
correction never jumps by a trim step, and the words in flight during the
pass are left out of the next window. The skew estimator (section 10) uses the
same windows.

9.1 Window
----------

The estimators take a word in cycle ``t+3`` when it was offered in cycle
``t``, which is the cycle in which its corrected samples leave the correction
stage. A word reaches that cycle if it was offered with ``i_adc_valid`` high
and no reset was in force in cycles ``t`` to ``t+2``.

The calibration is active in a cycle when at least one of CAL_CTRL.OFS_EN,
GAIN_EN and SKEW_EN is set, soft reset is not in force and ``i_rst_n`` is high.
A cycle ``r`` in which the calibration is active, following a cycle in which
it was not, is a restart. Every window begins at a restart, and the window
then counts the words that reach the estimators in cycles ``r+7`` and later,
while the calibration stays active, until it holds ``2^L`` counted words,
where ``L`` is the window length of section 9.3. Bubbles and words lost to a
reset are not counted and do not advance the count. The wait of seven cycles
lets a trim code that is on its output in cycle ``r`` reach every counted
word.

Let ``c`` be the cycle in which the window's last word reaches the
estimators. The window closes in cycle ``e = c+2``, the update pass of
section 9.5 runs in cycles ``e+3`` to ``e+I+4``, and the next window begins
with a restart in cycle ``e+I+6``. A restart also happens whenever the
calibration becomes active again, and a cycle in which it is not active
abandons the open window and any update pass that has not finished. The
timing of windows depends on the valid words and the resets only, never on
sample values or on whether a window is kept.

The window signals that the offset and gain unit gives the skew estimator are
listed below. They are internal to the block and are stated here because the
skew estimator is specified by them.

==============  =====  ==================================================
Signal          Width  Meaning
==============  =====  ==================================================
o_win_word      1      The word at the estimators this cycle is counted
o_win_close     1      High for one cycle, in cycle ``e``
o_win_keep      1      With o_win_close: the window is kept (section 9.2)
o_win_log2      4      ``L`` of the window that is open or closing
==============  =====  ==================================================

9.2 Transitions and floors
--------------------------

The coarse slice of a corrected sample is its two most significant bits,
``z[7:6]``. A transition is a pair of symbols ``n-1`` and ``n`` of one word,
for ``n`` from 1 to ``S-1``, whose coarse slices differ. Pairs across a word
boundary are not counted, so a word contributes at most ``S-1`` transitions
and a bubble none.

The counted words of a window form sub-windows of ``2^B`` consecutive counted
words, with ``B = min(SUB_LOG2, L)``. The window count and each sub-window
count are the numbers of transitions in their counted words. They are exact,
because their registers are wide enough for the longest window. CAL_FLOOR
holds both floors as transition densities, in units of ``2^-16`` of the
``S-1`` pairs of each counted word, so that one setting serves every word
width and window length:

.. code-block:: text

   window floor      = (CAL_FLOOR[15:0]  * (S-1) * 2^L) >> 16
   sub-window floor  = (CAL_FLOOR[31:16] * (S-1) * 2^B) >> 16

Uniform random PAM4 symbols differ from their neighbour with a probability
of 3/4, and the channel and the coarse slice bring the density below that.
The reset floors, 0.375 for the window and 0.3125 for each sub-window, leave
room for that loss and still discard a window whose last sub-window is
mostly a run of one level.

A window is kept when its count is at least the window floor and every one
of its sub-window counts is at least the sub-window floor. Otherwise it is
discarded. A discarded window changes no trim, residue, accumulator, gear
stage or settled bit, in any of the three estimators, so a long run of one
level freezes them even when it covers only part of a window.

9.3 Gear schedule
-----------------

With CAL_CTRL.GEAR_EN set, each of the offset and gain loops passes through
four gear stages, 0 to 3, from short windows and high loop gain to the
tracking stage 3. A loop's stage is cleared to 0 at the end of every cycle
in which its enable is clear and at either reset, so a pass that starts in
such a cycle takes its shift from the stage held in that cycle. A loop that
is live (section 9.6) in cycle ``e`` of a kept window counts that window,
and after four counted windows in a stage it moves to the next stage from
cycle ``e+1``. Stage 3 is kept until the loop is disabled or reset. With
GEAR_EN clear, both loops act as if they were in stage 3.

The window length ``L`` is fixed at the restart that begins the window. It
comes from the lowest stage ``g`` among the offset and gain loops whose
enables are set in that cycle, or ``g = 3`` when neither is set:

.. code-block:: text

   L = max(WIN_LOG2 - 3 + g, 8)

A loop's gain shift in the update pass of a window comes from the loop's own
stage ``s`` in cycle ``e``, with ``SHIFT`` its field in CAL_GAIN:

.. code-block:: text

   shift = max(SHIFT - 3 + s, 0)

With the reset values (WIN_LOG2 = 12, both shifts 3) the windows are 512,
1024, 2048 and 4096 words long and the shifts 0, 1, 2 and 3.

9.4 Window sums and clipping
----------------------------

Over the counted words of a window, the estimators form for every interleave
``k`` the sum ``SUM[k]`` of its samples ``z[k] + z[k+I]`` and the sum
``ABS[k]`` of their absolute values ``|z[k]| + |z[k+I]|``, where ``|-128|``
is 128. Both are exact, because their registers are wide enough for the
longest window. They also count, for every interleave, the counted words in
which one of its two codes was 0 or 63, the condition that sets its CLIP bit
(section 5.2).

An interleave whose clip count reaches ``2^(L-1)``, half the words of the
window, is heavily clipped in that window. Its offset and gain accumulators
are not updated, and it is left out of the gain reference, so a sub-ADC that
sits at full scale does not move the trims of the others. Occasional clipping
below that count is treated as ordinary data, because a large start error
clips a few per cent of the samples of a healthy interleave and its loop must
still converge.

9.5 Update pass
---------------

The pass of a kept window visits the interleaves in order. Interleave ``k``
is computed in cycles ``e+3+k`` and ``e+4+k``, and its accumulators take
their new values at the end of cycle ``e+5+k``. The pass of a discarded
window takes the same cycles and changes nothing.

The gain reference is formed over the ``n`` interleaves that are not heavily
clipped, with ``T`` the sum of their ``ABS[k]`` and ``lead(T)`` the position
of the most significant one of ``T``. With ``so`` and ``sg`` the shifts of
section 9.3 and ``>>>`` a floor, the updates of interleave ``k`` are:

.. code-block:: text

   do      = -((SUM[k] * 2^11) >>> (L + so))
   dg      = -(((n * ABS[k] - T) * 2^20) >>> (lead(T) + 1 + sg))
   ACC_O'  = clamp(ACC_O + do, -2^17, 2^17 - 1)
   ACC_G'  = clamp(ACC_G + dg, -2^17, 2^17 - 1)

The offset update removes ``2^-so`` of the measured mean. The gain update
removes between 0.64 and 1.28 times ``2^-sg`` of the measured gain error,
because ``T`` is normalized by ``2^(lead(T)+1)`` and not by itself. When
``T`` is 0 no gain update is made.

An accumulator is updated only when its loop is live (section 9.6) in cycle
``e+5+k``, the window is kept and interleave ``k`` is not heavily clipped.
When the unclamped sum lies outside the range, the clamped value is written
and the loop's saturation bit in CAL_STATUS and IRQ_STATUS.CAL_SAT are set,
so that reads return them set from cycle ``e+7+k`` (section 2.4).

9.6 Trim codes and residues
---------------------------

Each accumulator is 18 bits, two's complement. Its upper six bits are the
trim code, and its lower twelve bits give the fine residue, which is 0 to 15
for offset and 0 to 20 for gain:

.. code-block:: text

   trim        = ACC >>> 12
   offset res  = ACC[11:8]
   gain res    = (ACC[11:0] * 41) >> 13

One trim step is 16 offset residue steps, exactly, and 20.48 gain residue
steps, which the factor 41/8192 approximates to within 0.1 %.

A loop is live in cycle ``x`` when its enable (CAL_CTRL.OFS_EN or GAIN_EN) is
set in cycles ``x-2``, ``x-1`` and ``x``, and the loop either was live in
cycle ``x-1`` or was live in none of the cycles ``x-6`` to ``x-2``. The
second condition only matters when a loop is enabled again soon after it was
live, and it holds the loop back until its residue delay has emptied
(section 9.8).

The stored values of a loop are the codes on its trim outputs and the
residues in its RES fields. In every cycle in which the loop is not live, its
accumulators are loaded from them at the end of the cycle, a residue change
that lands at the end of that cycle included:

.. code-block:: text

   ACC_O = clamp(trim * 4096 + res * 256, -2^17, 2^17 - 1)
   ACC_G = clamp(trim * 4096 + res * 200, -2^17, 2^17 - 1)

While its enable is set, the loop owns its trim codes and residues (section
7.2), and they keep the stored values until the interleave's first update.
An update written at the end of cycle ``c = e+5+k`` puts the new trim code
on ``o_trim_offset`` or ``o_trim_gain`` from cycle ``c+2`` (section 3.3).
The new residue waits in the residue delay and lands at the end of cycle
``c+5``, so it reaches the words offered from cycle ``c+6`` on, the same
words that the new trim code reaches. A residue always moves with this
delay, whether or not its trim code changed. The change lands in cycle
``c+5`` also when the loop is no longer enabled or live in that cycle, and
through a soft reset. Only a hard reset and the hand writes of section 9.8
cancel it.

The cycles of one update of interleave ``k`` are listed below.

=============  ============================================================
Cycle          Event
=============  ============================================================
``e+5+k``      Accumulator written at the end of the cycle
``e+7+k``      New trim code on the trim output, and read by TRIM from here
``e+10+k``     New residue lands at the end of the cycle
``e+11+k``     First word offered with both the new code and the new residue,
               and RES reads the new residue from here
=============  ============================================================

9.7 Status
----------

The offset and gain bits of CAL_STATUS are listed below. Bits 2 and 10 belong
to the skew estimator (section 10).

=====  ============  ==================================================
Bit    Name          Value
=====  ============  ==================================================
0      OFS_SETTLED   Offset loop settled, see below
1      GAIN_SETTLED  Gain loop settled, see below
3      DISCARDED     The last window that closed was discarded
8      OFS_SAT       An offset accumulator was clamped, sticky
9      GAIN_SAT      A gain accumulator was clamped, sticky
=====  ============  ==================================================

A settled bit tells that the loop has converged. It is judged on the
corrections that the loop's windows ask for, summed over blocks of four
windows, because the correction of a single window varies too much from
window to window to be held against a bound below the start error. For
interleave ``k`` of a window, the corrections before the gain shift are
those of section 9.5 with ``so`` and ``sg`` at zero, taken in 1/16 of a trim
code and clamped:

.. code-block:: text

   po[k]   = (SUM[k] * 2^11) >>> L
   pg[k]   = ((n * ABS[k] - T) * 2^20) >>> (lead(T) + 1)
   qo[k]   = clamp(po[k] >>> 8, -8191, 8191)
   qg[k]   = clamp(pg[k] >>> 8, -8191, 8191)

A loop judges every kept window whose pass runs to its end, if the loop's
enable is set in every cycle from ``e+5`` to ``e+I+4``. The first window
that a loop judges after its enable is set, or after either reset, is
measured before any update of the loop and only holds the start error, so
it is left out of the test. The windows that the loop judges after it form
blocks of four in the order of their closes. The loop keeps for every
interleave a block sum ``Q[k]`` of ``qo[k]`` or ``qg[k]`` over the judged
windows of the current block, and a heavily clipped interleave adds
nothing in a window in which it is heavily clipped, as it is left out of the
update. The sums are exact in 16 bits.

At the end of cycle ``e+I+5`` of the fourth window of a block the loop
writes its settled bit and starts a new block. The bit is set when

.. code-block:: text

   |Q[k]| <= 4 * BOUND      for every interleave k

and no window of the block had every interleave heavily clipped, with
BOUND the loop's field of CAL_BOUND (OFS_BOUND or GAIN_BOUND) taken in
cycle ``e`` of that fourth window. For the gain loop, no window of the block
may have had ``T`` of 0 either. Otherwise the bit is cleared. Both bounds
are in units of 1/16 of a trim code, so a loop is settled when the mean
correction of every interleave over the block lies within its bound. The
settled bit keeps its value between the ends of blocks. The gear stage plays
no part in the test, and the windows of a block need not have the same
length.

At the end of every cycle in which the loop's enable is clear, and at either
reset, the settled bit is cleared, the block sums are cleared and the loop
forgets every judged window, so that the next window it judges is again left
out. This takes precedence over a write of the settled bit in the same cycle.
A discarded window, and a pass that is abandoned, leave the settled bit, the
block sums and the count of judged windows as they were. With the reset
windows a loop that has removed its start error in its first update sets
its settled bit at the end of the fifth window that it judges.

DISCARDED takes its new value in cycle ``e`` of every window, together with
``o_win_close``, and is clear in every cycle in which the calibration is not
active.

9.8 Settings, enables and resets
--------------------------------

WIN_LOG2, SUB_LOG2, both floors and GEAR_EN are taken in the restart cycle
of a window and hold for the whole window. The shifts of CAL_GAIN, GEAR_EN,
OFS_BOUND and GAIN_BOUND are taken in cycle ``e`` for the window's pass.

Clearing a loop's enable clears its stage and settled bit. Let ``d`` be the
last cycle in which the enable is set. The register file keeps the trim
codes and residues that the loop holds at the end of cycle ``d``, including
a trim update made in that cycle, whose code reaches the trim output in
cycle ``d+2`` (section 3.3). The trim outputs then hold. The residue changes
of the updates made in cycles ``d-4`` to ``d`` are still waiting in the
residue delay. Each of them lands in the cycle of section 9.6, five cycles
after its update, into the residue that the register file keeps, so the
correction of the interleave is never left a trim step off.

A TRIM or RES write to interleave ``k`` whose access phase completes in
cycle ``w`` and which is not ignored (section 7.2) cancels the waiting
changes of interleave ``k`` that would land at the end of cycle ``w`` or
later, in the loops whose fields it writes. A write that sets the strobe of
the offset field of TRIM or of RES cancels the waiting offset change, and a
write that sets the strobe of a gain field cancels the waiting gain change.
The delay field and the strobes left clear cancel nothing, and a change of
another interleave still lands. After a cancel the residue keeps its value,
which for a RES write is the written one, until the next write or the next
update of the loop. For example, with OFS_EN cleared by a write completing
in cycle ``t`` (``d = t``) and interleave ``k`` updated at the end of cycle
``t``, a TRIM[k] write completing in cycle ``t+2`` cancels the offset
residue change that would have landed at the end of cycle ``t+5``, and a
RES[k] write completing in cycle ``t+4`` then sets the residue.

Setting an enable leaves every trim output and residue unchanged. A loop
whose enable is set from cycle ``r`` on is live from cycle ``r+2``, or from
cycle ``p+7`` if that is later, where ``p`` is the last cycle in which the
loop was live (section 9.6). By then every waiting change of the loop has
landed or been cancelled, so the accumulators of the first live cycle hold
the trim code and residue in force. For example, with OFS_EN cleared by a
write completing in cycle ``t`` and set by one completing in cycle ``t+2``,
the loop is live from cycle ``t+7``, and a residue change of an update at
the end of cycle ``t`` lands at the end of cycle ``t+5``, before the last
load. In the cycles in which the enable is set and the loop is not yet live,
the loop updates no accumulator, so no trim code, residue or saturation bit
moves, and its gear stage stays 0. Its settled bit follows section 9.7 as in
any other enabled cycle, and it reads clear throughout the wait, because the
enable was clear before it and no pass judged with the enable set can end
within it.

Hard reset clears every accumulator, output register, count, stage and
status bit, and the residue delay, so the trims and residues start from
zero. Soft reset makes the calibration inactive, which abandons the open
window and the unfinished part of a pass, and clears the stages, the settled
bits, the judged windows and DISCARDED. It keeps the accumulators, the trim
codes, the residues and every residue change that is waiting for its cycle,
which lands as in section 9.6. No trim output changes when a soft reset
starts or ends.

10. Skew estimator
==================

The skew estimator measures the sampling instant of every interleave against
interleave 0 once per calibration window and moves each delay code toward
its estimate. Interleave 0 is the reference, and its delay code never
changes while the estimator runs. The estimate of an interleave is the
correlation of its equalized error with the difference of its two
neighbours' decisions, which measures its own timing against interleave 0.
The estimator uses the windows of section 9, so its windows are kept or
discarded together with those of the offset and gain loops, and it accepts a
window only if the CDR held lock through it. Every number in this section is
an exact integer, and ``>>>`` is an arithmetic shift right (a floor). The
measured floor of the estimator is given in the Grosbeak-RXDSP
Microarchitecture, section 8.1.

10.1 Window sums
----------------

The estimator takes every word that is counted by the window (section 9.1)
seven cycles after it reaches the estimators, when its DFE decisions
``d[n]`` and FFE outputs ``y[n]`` are formed (cycle 10). With ``Lv[0..3]``
the levels and ``b`` the DFE tap of the word's own coefficient set, and
``d[-1]`` the last decision of the previous valid word, as in section 4.4,
every interleave ``k`` takes the term ``h[k]``:

.. code-block:: text

   e[n]    = y[n] - Lv[d[n]] - b * (2 d[n-1] - 3)        n = 0 .. S-2
   q[n]    = e[n] * (d[n+1] - d[n-1])
   h[k]    = q[k] + q[k+I]                                k = 0 .. I-2
   h[I-1]  = 2 * q[I-1]

Symbol ``S-1`` is left out because its right neighbour is in the next word,
and the single term of interleave ``I-1`` counts twice. Interleave ``I-1``
therefore meets interleave 0 only inside a word (symbols ``I-1`` and ``I``),
because across a word boundary the PI code step of the CDR would shorten
that spacing. A sample taken late raises the correlation of its error with
the next decision and lowers it with the previous one, so ``h[k]`` grows
with the delay of interleave ``k``.

Each interleave has a signed sum ``D[k]``, which is exact because its
register is wide enough for the longest window. A counted word whose
decisions are formed in cycle ``t`` is added at the end of cycle ``t+3``.
Because of the seven-cycle offset, the last words of a window are added
after its close and belong to the next window's sums.

The estimator also keeps, for every interleave, a clip count of the counted
words that set its CLIP condition (section 9.4). A word counted at the
estimators in cycle ``t`` is added to the clip counts at the end of cycle
``t+1``.

10.2 Window close
-----------------

In every cycle in which SKEW_EN is clear or either reset is in force, ``D``
and the clip counts are cleared and nothing is added. In the close cycle
``e`` of a window (``o_win_close`` of section 9.1), the sums are read as
they stand in cycle ``e``, and at the end of cycle ``e`` they restart from
the terms that are added in that cycle alone. ``D`` therefore holds the
terms of decisions formed up to cycle ``e-4``, and the clip counts hold the
words counted at the estimators up to cycle ``e-2``.

In the rules below, ``e'`` is the latest cycle before ``e`` that was a
close, a cycle in which SKEW_EN was clear or soft reset was in force, or a
cycle of hard reset. The sums read in cycle ``e`` hold no decision formed
before cycle ``e'-3``.

10.3 Accepted windows
---------------------

A close in cycle ``e`` is accepted when every condition below holds.

* ``o_win_keep`` is high in cycle ``e``, so the window met its transition
  density floors (section 9.2).
* SKEW_EN is set and soft reset is not in force in cycle ``e``.
* The CDR was locked in every cycle from ``e'-3`` to ``e``. The CDR is
  locked in a cycle when CDR_STATUS.LOCKED, as the register would return it,
  is set in that cycle (section 11.5), and it counts as unlocked in every
  cycle of hard reset. The span starts three cycles before ``e'`` because
  the sums restart with the terms of decisions formed in cycle ``e'-3``.
* The offset loop was settled (CAL_STATUS.OFS_SETTLED), or OFS_EN was
  clear, in some cycle before ``e`` and after the last cycle in which
  SKEW_EN was clear or either reset was in force. The decisions of an
  interleave with a large offset error are biased, so the windows before
  the offset loop first settles are discarded.
* No interleave was heavily clipped, that is no clip count was at least
  ``2^(L-1)`` in cycle ``e``. A clipped interleave gives a wrong estimate,
  and a clipped interleave 0 spoils every estimate.
* Every word counted at the estimators since the latest close or reset
  before ``e`` was added to the clip counts, because SKEW_EN was set in the
  cycle of its addition. A window in which SKEW_EN is set part-way fails
  this test, because its sums miss the window's first words.

Any other close is discarded. A discarded window changes no delay code, does
not advance the gear count of section 10.5 and is not judged by the settle
test of section 10.6. It also restarts the block of updates of that test.
Adaptation plays no part in acceptance. With the FFE taps in force, adapted or not, the residual
intersymbol interference is the same for every interleave and cancels
against interleave 0.

The offset and gain loops judge the transition floors and their own settle
test by section 9 alone, so a window that the skew estimator discards for
lock, offset, clipping or a part-way enable can still update them.

10.4 Solution
-------------

The solution of an accepted window uses the window length ``L``
(``o_win_log2``) and the frequency accumulator ``F`` (CDR_FREQ, signed),
both taken in cycle ``e``. ``F`` is the CDR's mean phase step per word in
units of 2^-24 UI, or 2^-17 of a PI code step (section 11.4). It is read
only in the close cycle of an accepted window, so a discarded window plays
no part in the drift term. ``log2(S)`` is the exact logarithm of the
build's width. The estimate ``v[k]`` of interleave ``k`` is positive when it
samples late, and it is in units of 1/16 of a delay code on the 20 dB
channel:

.. code-block:: text

   m       = log2(S) + 17
   drift   = (13 * k * F + 2^(m-1)) >>> m
   v[k]    = ((D[k] - D[0]) >>> (L - 3)) + drift

This gives ``v[0] = 0``. The shift scales the estimate so that 16 units of
``v`` are close to 0.84 of a delay code on the 20 dB channel.

The drift term removes ``k/S`` of the CDR's mean phase step per word from
interleave ``k``. A frequency offset moves the sampling instants along the
word while the PI code steps once per word, so without the term interleave
``k`` would read ``k/S`` of the step as its own delay. One PI code step is
0.147 ps and reads as about 13/16 of a delay code in the estimate, hence the
factor 13 on the scale of 1/16 code.

10.5 Delay code update
----------------------

Each delay code is the upper six bits of a 14-bit signed accumulator
``ACC[k]``, whose lower eight bits hold 1/256 of a code, so that a small
loop gain integrates small estimates instead of rounding them away. Each
estimate is clamped and scaled by the loop gain ``2^-s``:

.. code-block:: text

   est[k]   = clamp(v[k], -8191, 8191)
   step[k]  = (16 * est[k]) >>> s
   ACC'[k]  = clamp(ACC[k] - step[k], -8192, 8191)
   code[k]  = ACC[k] >>> 8

All accumulators take their new values together at the end of cycle
``e+7``, so the estimator's delay codes change from cycle ``e+8`` and
``o_trim_delay`` carries them from cycle ``e+9``, before the next window
begins to count words. This write is the window's update,
and it is dropped when SKEW_EN is clear or either reset is in force in any
cycle from ``e`` to ``e+7``. When ``ACC[k] - step[k]`` lies outside
-8192..8191, the clamped value is written and CAL_STATUS.SKEW_SAT and
IRQ_STATUS.CAL_SAT are set, so that reads return them set from cycle
``e+9`` (section 2.4).

The loop gain follows a gear schedule of two stages, a fast stage and the
tracking stage. The estimator counts its updates since SKEW_EN was last
clear, with a count that stops at 255 and is cleared in every cycle in which
SKEW_EN is clear or either reset is in force. Only accepted windows make
updates, and a dropped update is not counted. With ``c`` that count in cycle
``e``, and the fields of CAL_GAIN and CAL_SKEW_GEAR taken in cycle ``e``,
the shift of the window is:

.. code-block:: text

   s = FAST_SHIFT    if GEAR_EN = 1 and c < FAST_WINDOWS
   s = SKEW_SHIFT    otherwise

With the reset values the first four updates use a shift of 1 and the later
ones a shift of 2. The window length is not part of this schedule. The
windows come from section 9.3, and in a bring-up they are still short when
the skew loop starts, because the gain loop has begun its own schedule only
one phase before.

10.6 Status, enables and resets
-------------------------------

The skew bits of CAL_STATUS are listed below.

=====  =============  ====================================================
Bit    Name           Value
=====  =============  ====================================================
2      SKEW_SETTLED   Skew loop settled, see below
10     SKEW_SAT       A delay code was clamped, sticky
=====  =============  ====================================================

SKEW_SETTLED tells that the skew loop has converged, by the same kind of
test as the offset and gain loops (section 9.7), on the estimates of its
updates. The first update after SKEW_EN is set, or after either reset,
which is the update made with the count ``c`` of section 10.5 at 0, is made
from the start error and is left out of the test. The updates after it
form blocks of four, and the estimator keeps for every interleave a block
sum ``E[k]`` of ``est[k]`` (section 10.5) over the updates of the current
block, which is exact in 16 bits. At the end of cycle ``e+8`` of the fourth
update of a block, SKEW_SETTLED is written and a new block starts. It is set
when

.. code-block:: text

   |E[k]| <= 4 * SKEW_BOUND      for every interleave k

with SKEW_BOUND of CAL_BOUND taken in cycle ``e`` of that fourth update, and
cleared otherwise. The bound is in units of 1/16 of a delay code on the
scale of ``v``, so the skew loop is settled when the mean estimate of every
interleave over the block lies within it. SKEW_SETTLED keeps its value
between the ends of blocks.

A discarded window breaks the run of accepted windows. At the end of its
close cycle the block sums are cleared and the next update starts a new
block, while the update count of section 10.5 and SKEW_SETTLED are kept. At
the end of every cycle in which SKEW_EN is clear or either reset is in
force, the block sums are cleared and SKEW_SETTLED is cleared, and the
update count is cleared as section 10.5 gives, so that the next update is
again left out.
This takes precedence over a write of SKEW_SETTLED in the same cycle. The
sequencer's skew phase (section 15.1) therefore ends only after five
accepted updates since SKEW_EN was set, the last four of them in a row,
or on its timeout, which counts cycles whether or not windows are accepted.

While SKEW_EN is set the estimator drives the delay codes and the register
file stores them (section 7.2). The estimator's delay codes equal the stored
TRIM values in the first cycle in which SKEW_EN is set and in every cycle in
which it is clear, except the first cycle after it clears, which still shows
the accumulators so that an update of the last enabled cycle is stored. At
the end of every cycle in which SKEW_EN is clear, and of the first cycle in
which it is set, every ``ACC[k]`` is loaded with 256 times its stored code.
The estimator therefore starts from the stored codes, including a TRIM write
that completed in the cycle before SKEW_EN was set, and no delay code on
``o_trim_delay`` changes when SKEW_EN is set or cleared.

Hard reset clears the accumulators, the sums, the update count and every
status bit. Soft reset clears the sums, the solution in flight, the update
count and SKEW_SETTLED, and keeps the accumulators.

11. CDR
=======

11.1 Loop
---------

The CDR recovers the sampling phase from the FFE output of every word and
drives ``o_pi_code``. A Mueller-Muller phase detector works on tentative
decisions that the CDR forms itself, because the DFE decisions arrive too late
for the loop. A proportional-integral loop filter with a frequency accumulator
updates a phase register whose top seven bits are the PI code. A rotational
frequency detector and a lock detector bring the loop in from any phase and
any frequency offset within +-300 ppm.

The table below gives the cycle, counted from the cycle ``t`` in which a word
is on ``i_adc_data``, at which each stage of the loop registers its result.
The sample-to-PI-code latency is 10 cycles, which is the limit. A PI code
reaches the samples PI_LATENCY = 4 cycles later (section 3.3), so a word
offered in cycle ``t`` first steers the samples of the word offered in cycle
``t + 14``.

=====  ==================================================================
Cycle  Work
=====  ==================================================================
6      FFE output ``y`` and the word's own slicer set enter the detector
7      Tentative decisions registered
8      Mueller-Muller terms and their sum over the word registered
9      Proportional and integral terms registered after their gain shifts
10     Phase register and frequency accumulator updated, new ``o_pi_code``
=====  ==================================================================

In this section ``S`` is ``SYMBOLS``, ``C = max(1, S/16)`` is the step clamp
in codes, and ``W`` is the largest integer with ``S * 2^W <= 128`` (0 for
``S = 128``, 3 for ``S = 16``, 4 for ``S = 8``). All arithmetic is exact
integer arithmetic, and ``>>>`` is the arithmetic shift right of section 3.1.

11.2 Words seen by the loop
---------------------------

A word offered in cycle ``t`` is used by the loop filter if it was offered
with ``i_adc_valid`` high, neither reset is in force in any cycle from ``t``
to ``t + 8``, and CDR_CTRL.EN is set in cycle ``t + 8``. Its gain terms are
formed in cycle ``t + 8`` and its update of the phase register is made in
cycle ``t + 9`` (section 11.4). Every other cycle is a bubble for the loop
filter, including cycles whose word was discarded by a reset.

The detector carries the FFE outputs ``y[-3]``, ``y[-2]`` and ``y[-1]`` from
one word to the next. They are the last three outputs of the most recent word
that was in cycle 6 as a valid FFE word (offered with ``i_adc_valid`` high and
no reset in force in cycles ``t`` to ``t + 6``), or zero if no such word
arrived since the last cycle in which either reset was in force.

11.3 Phase detector
-------------------

For the word of cycle ``t``, let ``y[0..S-1]`` be its FFE outputs, ``t[j][i]``
its speculative thresholds and ``b`` its DFE tap (section 4.4), all from the
word's own set. The carried outputs ``y[-3..-1]`` are sliced with the same set.
DFE_SUB is the value of CDR_CTRL.DFE_SUB in cycle ``t + 6``.

.. code-block:: text

   m[i] = (t[1][i] + t[2][i]) >>> 1                      level midpoints of section 4.4
   p[n] = (y[n] >= m[0]) + (y[n] >= m[1]) + (y[n] >= m[2])           plain slice
   d[n] = (y[n] >= t[p[n-1]][0]) + (y[n] >= t[p[n-1]][1]) + (y[n] >= t[p[n-1]][2])
   a[n] = 2 * d[n] - 3                                   n = -2..S-1
   u[n] = y[n] - b * a[n-1]    if DFE_SUB = 1
   u[n] = y[n]                 otherwise                 n = -1..S-1
   e[n] = u[n] * a[n-1] - u[n-1] * a[n]                  n = 0..S-1
   E    = e[0] + e[1] + ... + e[S-1]

The lock detector (section 11.5) also counts the ambiguous symbols of the
word, those that lie within 16 of a threshold of the slicer that the previous
tentative decision selects.

.. code-block:: text

   q[n] = 1  if t[d[n-1]][i] - 16 < y[n] < t[d[n-1]][i] + 16 for some i
   q[n] = 0  otherwise                                   n = 0..S-1
   A    = q[0] + q[1] + ... + q[S-1]

Each tentative decision ``d[n]`` takes the speculative slicer chosen by the
plain slice of the previous output, so no decision depends on another and
nothing ripples across the word. ``u`` removes the DFE tap's contribution of
the previous tentative decision, so that the post-cursor cancelled by the DFE
does not push the phase. ``|e[n]|`` is at most 3072 and ``|E|`` at most
``3072 S``.

11.4 Loop filter
----------------

The loop holds a 24-bit unsigned phase register ``phi`` in units of 2^-24 UI
and a 24-bit signed frequency accumulator ``f`` in units of 2^-24 UI per cycle.
One PI code is 2^17 units of ``phi``. The filter works in two cycles. In
every cycle ``c`` it forms the gain terms below from the sum ``E`` registered
for the word of cycle ``c - 8``, and registers them.

.. code-block:: text

   D(c)   = E * 2^W                 if the word is used (section 11.2), otherwise 0
   P(c)   = (D(c) * 2^8) >>> kp
   I(c)   = (D(c) * 2^8) >>> ki

``kp`` and ``ki`` are set by the gear of section 11.5 from LOCKED, SETTLED,
CDR_CTRL.GEAR_EN, CDR_CTRL.FD_EN, KP_SHIFT, KI_SHIFT and KA_SHIFT as they are
in cycle ``c``.

The update below is made in every cycle ``c`` in which CDR_CTRL.EN is set and
no soft reset is in force. It takes ``D``, ``P`` and ``I`` registered in cycle
``c - 1``, and ``phi``, ``f``, the state of section 11.5 and every register
setting as they are in cycle ``c``.

.. code-block:: text

   D      = D(c - 1)
   P      = P(c - 1)
   I      = I(c - 1)
   F      = ((X * 2^8) >>> FD_SHIFT) >>> W      if the detector is armed, otherwise 0
   s      = min(max(P + f, -C * 2^17), C * 2^17)
   phi'   = (phi + s) mod 2^24
   f'     = min(max(f + I + F, -C * 2^17), C * 2^17)

``X`` is the cross product of the frequency detector registered at the end of
cycle ``c - 1``, and the detector is armed when it is in cycle ``c`` (section
11.5). In a slew cycle (section 11.5), ``P`` is replaced by ``C * 2^17`` or
``-C * 2^17``, and ``s`` is formed as above. The lock detector and the
frequency detector of section 11.5 take the word of ``D`` in the update of
cycle ``c``, with that word's count of ambiguous symbols. The step ``s`` is
clamped to ``C`` codes in the cycle of the update, whatever the registered
terms hold, so the PI code moves by at most ``C`` codes (modulo 128) from one
cycle to the next, which gives 488 ppm of slew at every word width. The phase
register wraps modulo 2^24, so the PI code wraps from 127 to 0 and back. The
frequency accumulator saturates at the step clamp and never wraps, because a
larger value would only slip at the clamp while the frequency detector drove
it further, and it would then take the detector far longer than the lock
budget to bring it back. A cycle in which ``f + I + F`` lies outside
``-C * 2^17`` to ``C * 2^17`` is a saturation event. A write of
KP_SHIFT, KI_SHIFT, KA_SHIFT or GEAR_EN first reaches the terms formed in the
cycle after the write completes, and the phase one cycle later.

``o_pi_code`` is ``phi[23:17]`` in every cycle, because the port is driven
by the phase register itself. At the end of every cycle with CDR_CTRL.EN set,
and of the first cycle with it clear after such a cycle, the PI_CODE register
takes the code that was on ``o_pi_code`` in that cycle, and a PI_CODE write
that completes in one of those cycles is ignored. In that first cycle
with CDR_CTRL.EN clear, ``phi`` holds. In every later cycle ``c`` with
CDR_CTRL.EN clear, ``phi'`` is ``PI_CODE * 2^17`` with PI_CODE as it stands in
cycle ``c``, so a PI_CODE write that completes in cycle ``w`` reaches
``o_pi_code`` in cycle ``w + 2``. In a cycle with the soft reset in force and
CDR_CTRL.EN set, ``phi`` holds.
The terms registered in a cycle with CDR_CTRL.EN clear or either reset in
force are zero (section 11.2), so the first update after the loop is enabled
or after a soft reset adds only ``f``, which the acquisition start has
cleared (section 11.5). Enabling the loop therefore starts from the current
code without a jump. A PI_CODE write that completes in the last cycle before
the enable (possible only when the sequencer sets CDR_CTRL.EN) is lost, like
a write in the first cycle after a disable: the loop starts from the code
that PI_CODE held before the write, and the register then takes the live
code. Software that sets the PI code for a bring-up must write it before
START or skip the CDR phases. Disabling the
loop leaves the code of its last update on ``o_pi_code``, also without a
jump, and only the fraction bits of ``phi`` are cleared one cycle later. ``f`` is the
mean phase advance per cycle, so in lock ``f = -ppm * 1e-6 * S * 2^24`` for a sampling clock whose
phase drifts later by ``ppm`` (644,245 units at -300 ppm and ``S = 128``).
Positive values move the sampling instant later.

11.5 Acquisition and lock
-------------------------

The loop keeps two state bits, LOCKED and SETTLED. While LOCKED is clear and
CDR_CTRL.FD_EN is set, the rotational frequency detector is armed and pulls
the frequency accumulator towards the offset. The lock detector sets LOCKED,
which disarms the frequency detector, and later SETTLED, which steps the phase
loop down to its tracking gains. A failing window or a slip clears both bits
and so arms the detector again, from the frequency in hand.

The gains in force are listed in the table below. A shift below zero is taken
as zero. With CDR_CTRL.GEAR_EN clear, ``kp`` is KP_SHIFT in every state and
``ki`` is KI_SHIFT in every state in which the detector is disarmed.

=========  =======  ======  ============  ============  =========================
LOCKED     SETTLED  FD_EN   kp            ki            Frequency detector
=========  =======  ======  ============  ============  =========================
0          0        1       KP_SHIFT - 1  KA_SHIFT      Armed
0          0        0       KP_SHIFT - 1  KI_SHIFT - 2  Disarmed
1          0        either  KP_SHIFT - 1  KI_SHIFT - 2  Disarmed
1          1        either  KP_SHIFT      KI_SHIFT      Disarmed
=========  =======  ======  ============  ============  =========================

**Frequency detector.** While the phase slips, the detector sum and the
number of ambiguous symbols turn once around their means for every UI of
slip, in a direction set by the sign of the frequency error. The detector
takes the cross product of consecutive blocks of 128 symbols, normalized by
running means with shifts, and the loop adds it to ``f`` through ``F``
(section 11.4). A block is ``2^W`` consecutive cycles of the loop filter, so
it holds 128 symbols at every word width. Blocks are counted from the
acquisition start, in every cycle in which the update of section 11.4 is
made. In each such cycle ``c`` the detector takes the word of the update
(the word whose ``D`` was registered in cycle ``c - 1``), with its sum ``E``
and ambiguous count ``A`` (section 11.3), and the running means and
normalization shifts as they stand at the start of the cycle:

.. code-block:: text

   G     = sum of E over the words of the block            raw sums, no 2^W
   H     = sum of A over the words of the block            0..128
   Z     = 16 * H - MA
   n(v, k) = min(max((16 * v) >>> k, -127), 127)
   Gn    = n(G, KG),  Zn = n(Z, KZ)
   X     = Gp * Zn - Gn * Zp      if this block and the block before it are good, otherwise 0
   KG'   = lz(MG),  KZ' = lz(MZ)                           lz(m) = floor(log2 m), 0 for m = 0
   MA'   = MA + ((16 * H - MA) >>> MEAN_SHIFT)
   MG'   = MG + ((|G| - MG) >>> MEAN_SHIFT)
   MZ'   = MZ + ((|Z| - MZ) >>> MEAN_SHIFT)
   Gp'   = Gn,  Zp' = Zn

A block is good when the update of every one of its cycles took a used word
(section 11.2). ``G``, ``H``, ``X``, the shifts, the means and ``Gp``, ``Zp``
are formed in the block's last cycle, and only for a good block are the
shifts, the means, ``Gp`` and ``Zp`` updated. The shifts KG and KZ take the
leading one of MG and MZ as they stand before the update, so a mean formed at
the end of one good block first scales the sums of the second good block
after it. The detector records whether the block before was good. ``X``
is registered at the end of the block's last cycle and is zero at the end of
every other cycle, so ``F`` applies once per block, in the cycle after the
block ends. ``|X|`` is at most 32,258. The means stay within the range of
their inputs (0 to 2,048 for MA and MZ, 0 to 393,216 for MG) because each step
moves them by a floor of a part of the distance to the input, so they need no
saturation. The detector is fed in every cycle of the update, armed or not, so
its means are current when a slip arms it.

**Lock detector.** The lock detector works in windows of
``L = max(DWELL, 16)`` cycles, where DWELL is CDR_LOCK[15:0]. A window starts
with the acquisition start, and the next one starts in the cycle after a
window ends. Windows count the cycles in which the update of section 11.4 is
made, and a cycle ``c`` is the ``w``-th of its window, counting from 0. The
word of the update of cycle ``c``, if it is used, is judged when LOCKED is
set, or when ``w >= L >>> 1``, so an unlocked window spends its first half
settling. A
judged word is bad when ``|D| >= 8 * LIMIT`` or ``16 * A > AMBIG * S``, where
LIMIT is CDR_LOCK[23:16] and AMBIG is CDR_LOCK[31:24]. The second test judges
the ambiguous symbols per 16 symbols at every word width, and it catches a
false lock point of the detector, where the word sums are small but the eye
is closed. Each window keeps two sums, cleared when it starts:

.. code-block:: text

   SUM'   = sat32(SUM + D)                       for every judged word
   STEPS' = sat32(STEPS + min(max(P, -C * 2^17), C * 2^17))     in every cycle of the window

where ``sat32`` clamps to -2^31..2^31-1. A cycle in which either sum leaves
that range is a saturation event of that sum.

The window ends in the cycle with ``w >= L - 1``. It passes if it judged at
least one word and ``8 * bad <= judged``, counting the words of that cycle.
It holds a slip if LOCKED is set and ``|STEPS'| >= SLIP * 2^16``, where SLIP is
CDR_SETTLE[23:16]. At the end of the window the state changes as listed below,
in order of precedence, with MEAN_LIMIT taken from CDR_SETTLE[15:0].

=====================================================  ==========================
Window                                                 Result
=====================================================  ==========================
Fails, or holds a slip                                 LOCKED and SETTLED clear
Passes with LOCKED clear                               LOCKED set
Passes with LOCKED set and a small mean word sum       SETTLED set
Passes otherwise                                       No change
=====================================================  ==========================

The mean word sum is small when ``|SUM'| <= MSUM'``. The window keeps two
limit sums, cleared when it starts, to which every judged word adds
MEAN_LIMIT and LIMIT as they stand in the cycle of that word:

.. code-block:: text

   MSUM' = MSUM + MEAN_LIMIT                     for every judged word
   LSUM' = LSUM + LIMIT                          for every judged word

While the settings are unchanged, ``MSUM' = MEAN_LIMIT * judged`` and
``LSUM' = LIMIT * judged``, counting the word of the window's last cycle.
Neither sum can overflow, because a window judges fewer than 2^16 words.

The window's judged and bad counts and its four sums are cleared for the
next window.

A window that fails or holds a slip after lock is a loss of lock, which arms
the frequency detector again and keeps ``f``, so acquisition restarts from the
frequency in hand. The slip test uses the proportional steps because a slip
moves the phase by a whole UI against the frequency accumulator. The settle
test keeps the acquisition gains until the windowed mean of ``D`` is near
zero, which is when the integral path has taken up the frequency offset.

A window that fails while the frequency detector is armed and with
``|SUM'| <= LSUM'`` has a small mean word sum but a closed eye, which
marks a false lock point of the detector. A CDR_SETTLE or CDR_LOCK write
that completes in cycle ``t`` changes the share of the words judged from
cycle ``t + 1`` on, and the words judged before keep the share they added.
The ``floor(64 / C)`` cycles after a false lock window's end are slew cycles, which
move the phase by half a UI at every word width. The first slew after an
acquisition start is positive (``P = C * 2^17``), and each later one takes
the other sign. A slew that starts while another runs replaces it. Slew
cycles are ordinary cycles of their window in every other respect.

The acquisition start is the state after hard reset, and the state in the
cycle after any cycle in which CDR_CTRL.EN is clear or the soft reset is in
force: LOCKED and SETTLED clear, ``f = 0``, no slew cycles left and the next
slew positive, a new window with no judged words and all four sums zero, a new
block with zero sums, the block before marked not good, and ``Gp``, ``Zp``,
``X``, KG, KZ, MA, MG and MZ zero. A soft reset therefore clears the frequency
accumulator and restarts acquisition, and keeps the phase register, so the
PI code does not jump.

11.6 Bubbles
------------

For a bubble ``D`` is 0, so the detector term and the integral update are
zero, but ``s`` still adds ``f`` to the phase register. The phase therefore
keeps tracking the frequency offset through a gap in valid words. A bubble is
never judged by the lock detector, and the window counts cycles, not words.
A bubble makes its block, and the cross product of the next block, zero for
the frequency detector. It does not stop a block from ending on time.

11.7 Registers and status
-------------------------

The CDR fields read as listed below, with the values of the read's setup
cycle (section 2.4).

================  ==============================================================
Field             Value
================  ==============================================================
CDR_PHASE         ``phi[23:8]``, so the PI code is in bits 15:9
CDR_FREQ          ``f``, 24-bit two's complement
CDR_STATUS.0      LOCKED, also STATUS.3
CDR_STATUS.1      CDR_CTRL.EN and CDR_CTRL.FD_EN set and LOCKED clear
CDR_STATUS.2      SETTLED
CDR_STATUS.8      Sticky saturation of ``f``, write one to clear
CDR_STATUS.9      Sticky slip, set by a window that holds a slip
CDR_STATUS.10     Sticky saturation of SUM
CDR_STATUS.11     Sticky saturation of STEPS
PI_CODE           ``o_pi_code`` in every cycle (section 11.4)
================  ==============================================================

The loop state follows section 11.5 in every cycle, so in the first cycle
with CDR_CTRL.EN clear, CDR_PHASE, CDR_FREQ, LOCKED and SETTLED still show the
values of the last enabled cycle's update. From the next cycle on, CDR_FREQ
reads zero and LOCKED and SETTLED are clear, while CDR_PHASE keeps its value
for one more cycle and then reads the previous cycle's PI_CODE in bits 15:9
and zeros below. CDR_STATUS.0 and STATUS.3 read LOCKED
as it is, without regard to CDR_CTRL.EN. A PI_CODE read whose setup cycle
directly follows the cycle in which a PI_CODE write completed returns the
previous code, because the phase register takes the written code one cycle
after the register file does. The FFE output of a valid word whose
neighbour is a bubble is used as it is (section 3.2).

LOCKED is the block's one lock qualifier, present in every build, and the
decision-directed loops (adaptation and the skew estimator) are held by it.
It is cleared by a hard reset, by every cycle with CDR_CTRL.EN clear or the
soft reset in force (the acquisition start of section 11.5), and by the end
of a window that fails or holds a slip. It is set only at the end of a
window that passes while LOCKED is clear, and nothing else changes it.

An event of CDR_STATUS bits 8 to 11 in cycle ``c`` sets its bit at the end of
cycle ``c + 1``, and a write of one to clear the bit in cycle ``c + 1`` leaves
it set. A saturation of ``f`` also sets IRQ_STATUS.CDR_SAT at the end of cycle
``c + 1``. A slip event is the end of a window that holds a slip. Hard reset
clears ``phi``, ``f``, every state bit and every sticky bit. The settings
KP_SHIFT, KI_SHIFT, GEAR_EN, FD_EN, CDR_LOCK, CDR_FD and CDR_SETTLE take
effect in the cycle after their write completes. For the settle and
false-lock tests this means the words judged from that cycle on (section 11.5).

**Reset values.** The reset values of CDR_CTRL, CDR_LOCK, CDR_FD and
CDR_SETTLE are those with which the acquisition sweep (``make cdr-sweep``) was
run at 16 and 128 symbols per word on the 20 dB channel, from eight starting
phases at every 10 ppm from -300 to +300 ppm, with +-2 ps of uniform
per-interleave skew left uncalibrated. The loop locked within the 4,000-cycle
budget from every one of the 488 starts at each width, both with the reset
coefficient set and with the channel case's starting set, and with the case's
set also without skew.

12. Adaptation
==============

Adaptation runs sign-sign LMS on one captured word at a time. It captures
the FFE input window, the FFE output and the selected decisions of one word,
correlates the signs of that word's errors with the signs of its data, and
adds the block sums, scaled by each loop's step, to the coefficients of the
active set. The loops are the 12 FFE taps, the DFE tap ``b``, alpha and the
four levels ``L[0..3]``. Each loop has its own freeze bit and its own steps
for acquisition and for tracking, and every coefficient saturates at its
limits. The engine forms an update in one cycle and writes it into the
active set in the next, group by group, and the new values reach every unit
with the words that follow (section 7.1).

The main-cursor tap is frozen by default, because adapting it together with
the levels leaves the gain undetermined. While the CDR is enabled the tap at
``P-1`` is frozen by default, because LMS would otherwise retune it to cancel
the pre-cursor that the phase detector steers by, and the phase would drift.
A captured word with too few transitions gives no update, so a long run of
one level cannot drive the coefficients into saturation. While the CDR is
enabled and not locked, adaptation takes no capture and completes none,
because the decisions of a loop that is reacquiring are not reliable.

12.1 Capture
------------

A word offered in cycle ``t`` is captured in cycle ``u = t+3``, which is the
cycle in which its corrected samples leave the correction stage, and its
update cycle is ``U = t + LATENCY + 3 + S/16``. The capture is in flight in
cycles ``u+1`` to ``U``. The engine forms the update in cycle ``U`` and
writes it at the end of the write cycle ``U+1`` (section 12.3), in which the
write is pending. The engine's processing time ``D = U - u + 1 = LATENCY +
S/16 + 1`` is listed below.

=========  ===========  ==========
SYMBOLS    No MLSE      MLSE
=========  ===========  ==========
16         13 cycles    20 cycles
128        20 cycles    27 cycles
=========  ===========  ==========

A capture takes place in cycle ``v`` when all of the following hold in that
cycle:

* ADAPT_CTRL.EN is set and soft reset is not in force.
* CDR_CTRL.EN is clear, or the CDR's LOCKED bit (section 11.5) is set.
* No capture is in flight.
* At least ``2^N_LOG2`` cycles have passed since the last capture
  (``v - u_last >= 2^N_LOG2``, with N_LOG2 read in cycle ``v``), or there has
  been no capture since the last hard or soft reset.
* The word offered in cycle ``v-3`` was offered with ``i_adc_valid`` high,
  and no reset was in force in cycles ``v-3`` to ``v``.

Captures are therefore ``2^N_LOG2`` cycles apart when that is at least
``D`` and valid words are offered. With a smaller N_LOG2 a capture waits
until the previous one is no longer in flight. A bubble is never captured,
and the capture goes to the next valid word. A capture can take place in the
write cycle ``U+1`` of the previous one.

A capture in flight is abandoned, with no update and no change of status,
if in any cycle from ``u+1`` to ``U`` ADAPT_CTRL.EN is clear, soft reset is
in force, or CDR_CTRL.EN is set with LOCKED clear. The abandoned capture
still counts as the last capture for the spacing rule, and the next capture
may take place in the cycle after the abandon.

12.2 Errors and correlations
----------------------------

The captured word is processed with its own coefficient set, the one it was
equalized and decided with (section 7.1). From that set come the cursor
``P``, the DFE tap ``b``, alpha ``A``, the levels ``L[0..3]`` and
MODE.MLSE_EN. The data are the word's FFE output ``y[n]`` (section 4.3), its
corrected samples laid end to end with its neighbours ``s[m]`` (section 4.3,
a neighbour that is not valid gives zeros), and its selected decisions
``r[n]`` (section 4.5), which are the MLSE decisions when the word's
MODE.MLSE_EN is set and the DFE decisions otherwise.

Only the symbols ``n = 1`` to ``S-1`` are used, so every term below
depends on the captured word alone. The two errors of a symbol are its
distance from the DFE target and from the MLSE target, each exact and
unsaturated.

.. code-block:: text

   a[n]  = 2 r[n] - 3                                  (-3, -1, 1 or 3)
   ed[n] = y[n] - L[r[n]] - b * a[n-1]                 DFE error
   em[n] = y[n] - L[r[n]] - ((A * L[r[n-1]] + 32) >>> 6)   MLSE error
   e[n]  = em[n] if MODE.MLSE_EN = 1, else ed[n]        error of the word
   q[n]  = +1 if r[n-1] >= 2, else -1                   sign of a[n-1]

The sign function is ``sgn(v) = +1, 0 or -1`` for ``v > 0``, ``v = 0`` and
``v < 0``. The block sums of the word are listed in the table below, with
every sum taken over ``n = 1`` to ``S-1``.

==========================  ==================================================
Sum                         Definition
==========================  ==================================================
``G_ffe[k]``, k = 0..11     ``- sum sgn(e[n]) * sgn(s[n + P - k])``
``G_dfe``                   ``sum sgn(ed[n]) * q[n]``
``G_alpha``                 ``sum sgn(em[n]) * q[n]``
``G_level[i]``, i = 0..3    ``sum of sgn(e[n]) over the n with r[n] = i``
``X``                       ``number of n with r[n] != r[n-1]`` (transitions)
==========================  ==================================================

12.3 Update
-----------

Each adapted coefficient ``c`` has a hidden fraction ``f`` of 8 bits, and the
loop integrates on ``V = 256 c + f``. A fraction is 128 after either reset,
and every fraction of a group is set to 128 when a commit names that group.
With the step shift ``STEP`` of the coefficient's loop and its sum ``G``,
the update formed in cycle ``U`` is

.. code-block:: text

   W  = V + G * 2^STEP
   V' = min(max(W, -128 * 256), 127 * 256 + 255)
   c' = V' >>> 8,  f' = V' mod 256

where ``c`` and ``f`` are the coefficient's value in the active set and its
fraction in cycle ``U+1``.
``STEP`` is the loop's field of ADAPT_TRACK if the loop is in tracking in
cycle ``U-2`` (section 12.4), and its field of ADAPT_STEP otherwise, read in
cycle ``U-2``. The limits are -128 and 127 for every adapted coefficient.
The coefficient reaches a limit when ``W`` lies outside the range and is
clamped. The update applies to a coefficient only if all of the following
hold:

* ``X >= ADAPT_FLOOR``.
* The coefficient is not frozen (table below).
* No commit naming its group writes the active set in any cycle from ``t``
  to ``U+1``. Such a commit applies first to a word offered in cycles
  ``t+1`` to ``U+2``, and its COMMIT write completes in cycles ``t-1`` to
  ``U`` (section 5.2).
* In the write cycle ``U+1``, ADAPT_CTRL.EN is set, soft reset is not in
  force, the freeze bit of the coefficient's loop (FRZ_FFE, FRZ_DFE,
  FRZ_ALPHA or FRZ_LEVELS) is clear, and CDR_CTRL.EN is clear or LOCKED is
  set.

A coefficient to which the update does not apply keeps its value and its
fraction. When ``X`` is below the floor, nothing changes at all. ADAPT_FLOOR
resets to ``S/8`` (16 at 128 symbols, 2 at 16 symbols), which is one
transition for every eight symbols. A word has at most ``S-1`` transitions,
so the reset floor can be met at every width. The freeze rules are listed in
the table below. ADAPT_FLOOR, the freeze bits and CDR_CTRL.EN of the table
are read in cycle ``U-2``, like the steps, and the conditions of the last
item above in cycle ``U+1``.

=============  ===============================================================
Coefficient    Frozen when
=============  ===============================================================
FFE tap k      FRZ_FFE, or ``k = P`` and FRZ_MAIN, or ``k = P-1`` and FRZ_PRE1
               and CDR_CTRL.EN
DFE tap        FRZ_DFE
Alpha          FRZ_ALPHA, or the build has no MLSE
Levels         FRZ_LEVELS (all four)
=============  ===============================================================

The new values and fractions are written at the end of cycle ``U+1``, so the
values apply to words offered in cycle ``U+2`` and later, and the ACT
registers read them from cycle ``U+2``. An update names a group (FFE, DFE,
SLICER or MLSE of section 7.1) only when a coefficient of that group to which
it applies differs from its value in the active set in cycle ``U+1``, and
only the named groups are written. The other fields of a named group (the cursor,
the programmed thresholds) keep their active values. An update that names a
group advances SET_ID once (section 7.1), and one that names none leaves it.

12.4 Gear, settling and status
------------------------------

The four loops are numbered 0 to 3 in the order FFE (the 12 FFE taps), DFE
(``b``), alpha (``A``) and levels (``L[0..3]``). A loop is running in a
cycle when ADAPT_CTRL.EN is set, soft reset is not in force and the loop's
freeze bit (FRZ_FFE, FRZ_DFE, FRZ_ALPHA or FRZ_LEVELS) is clear, and for
alpha when the build has the MLSE. It is stopped otherwise. FRZ_MAIN and
FRZ_PRE1 freeze single taps and do not stop the FFE loop.

Each loop starts in acquisition, with the steps of ADAPT_STEP, and drops to
tracking, with the steps of ADAPT_TRACK, after ADAPT_GEAR.ACQ_UPDATES
updates. In tracking it adds up the block sums of each of its coefficients
over windows of ``2^WIN_LOG2`` updates, and it reports itself settled when
every such window sum of the last window lies within the settle bound ``B``
of zero. The sums are watched rather than the codes, because a sign-sign loop
changes some code at almost every update even when it has settled. Every
loop keeps the following state:

* ``K``, its count of updates in acquisition, 0 to 65535.
* ``w``, the number of updates in its open window.
* ``A[j]``, the window sum of each of its coefficients, signed and
  saturated to -524288..524287.
* SETTLED, one bit.

The settle bound scales with the word width, because a block sum is taken
over ``S-1`` symbols:

.. code-block:: text

   B = LIMIT * max(1, S/16)

where LIMIT is ADAPT_SETTLE.LIMIT and ``S`` is ``SYMBOLS``. ``B`` is exact
and lies within the range of ``A``.

The loop is in tracking in a cycle when it is running and ``K >=
ACQ_UPDATES``, and in acquisition otherwise. A capture counts for a loop
when it reaches its update cycle ``U`` with ``X >= ADAPT_FLOOR`` and the loop
is running in cycle ``U-2``, whether or not a value changes. At the end of
every cycle ``c`` the first of the following rules that applies is taken:

* Hard reset, the loop stopped in cycle ``c``, or a write of ADAPT_GEAR with
  the loop's RESTART bit set completing in cycle ``c``: ``K``, ``w``, every
  ``A[j]`` and SETTLED are cleared.
* The loop in acquisition in cycle ``c``: ``w``, every ``A[j]`` and SETTLED
  are cleared. If ``c`` is the update cycle of a capture that counts for the
  loop, ``K`` increases by one.
* The loop in tracking, and ``c`` the update cycle of a capture that counts
  for it: every coefficient of the loop forms ``A'[j] = A[j] + G``, with the
  coefficient's sum ``G`` of section 12.2, or ``A'[j] = A[j]`` if the
  coefficient is frozen (section 12.3, read in cycle ``U-2``), saturated to
  the range of ``A``. If ``w + 1 >= 2^WIN_LOG2`` the window closes: SETTLED
  is set if ``|A'[j]| <= B`` for every coefficient of the loop and
  cleared otherwise, and ``w`` and every ``A[j]`` are cleared. Otherwise
  ``w`` increases by one and every ``A[j]`` takes ``A'[j]``.
* In every other cycle the state is kept.

ACQ_UPDATES, WIN_LOG2 and LIMIT are read in cycle ``c``. An update that a
commit or a condition of the write cycle drops (section 12.3) leaves its sums
in the window. A loop that starts running therefore starts in acquisition
while ACQ_UPDATES is above zero, and so does a loop restarted by software.
Raising ACQ_UPDATES above ``K`` returns a loop to acquisition, and lowering
it to ``K`` or below moves it to tracking at once. With ACQ_UPDATES at zero
a loop tracks from its first update, and a RESTART leaves it in tracking.

The reset values suit bring-up at every word width. With ACQ_UPDATES at its
reset value of 0 every loop tracks from its first update, with bursts and
holds (section 12.5). Tracking runs at 1 fraction LSB per unit of sum, so a
window of 128 updates moves a coefficient by ``A[j] / 256`` codes, and at 16
symbols the reset LIMIT of 512 allows a drift of two codes. In tracking with
bursts and holds a coefficient whose optimum lies between two codes is held
at one of them, and its block sums keep a bias that grows in proportion to
``S``. The bound grows with it, so the same LIMIT serves every width. A loop
that settles on its first window reports SETTLED 128 updates after it
starts, which is about 3,500 cycles with the MLSE at the reset N_LOG2.

The acquisition gear is off at reset because of the CDR. The DFE tap and
the FFE tap after the main cursor move the CDR's lock point by 0.025 UI and
0.010 UI per code on the 20 dB channel, and at 128 symbols one update at the
acquisition step of ADAPT_STEP (4 fraction LSB per unit of sum) can move each
by two codes, about every 27 cycles, faster than the loop can follow. A
plain sign-sign loop keeps toggling them at any step, and only the holds of
tracking keep that toggling to a fifth of the updates. With ACQ_UPDATES
above zero at 128 symbols, the rms phase error of the CDR can therefore
exceed 1/64 UI while a loop acquires (``make cdr-hold-study``).

ADAPT_STATUS.TRACKING[l] reads one in every cycle in which loop ``l`` is in
tracking, and ADAPT_STATUS.SETTLED[l] reads the loop's SETTLED bit, so a
window that closes in cycle ``U`` is read from cycle ``U+1``.
ADAPT_STATUS.UPDATES counts the captures that reached their update cycle
with ``X >= ADAPT_FLOOR``, whether or not a value changed, and saturates at
65535. ADAPT_STATUS.LIMIT and IRQ_STATUS.ADAPT_SAT are set at the end of
cycle ``U+1`` when a coefficient to which the update applies reaches a limit.
Both changes are read from cycle ``U+2``.

Hard reset and soft reset return the engine to its reset state: no capture
in flight, no write pending, no capture since the reset, fractions at 128, UPDATES at 0 and
every loop stopped, with its gear state cleared. The active coefficients are
kept through soft reset (section 6.2), so adaptation resumes from them, in
acquisition. ADAPT_STATUS.LIMIT and IRQ_STATUS.ADAPT_SAT belong to the
register file, so soft reset keeps them, and only a hard reset or a write of
one clears them.

The internal signal ``o_active`` tells the skew estimator that the FFE is
adapting. It is high in every cycle in which ADAPT_CTRL.EN is set,
ADAPT_CTRL.FRZ_FFE is clear and soft reset is not in force.

12.5 Bursts and holds
---------------------

Sign-sign LMS on an 8-bit code toggles between the two codes either side of
the optimum, and the duty cycle of the toggling encodes where the optimum
lies. In tracking (section 12.4) each loop therefore alternates short
estimation bursts, in which it adapts as in section 12.3 and sums the codes
its coefficients take, with holds at the code nearest the mean of that sum.
The holds keep the toggling out of the data path and out of the CDR's phase
detector.

Loop ``l`` (numbered as in section 12.4) has the enable ADAPT_HOLDS.EN[l],
the burst length ``2^BL`` updates and the hold length ``2^HL`` updates, with
``BL`` and ``HL`` its fields of ADAPT_BURST and ADAPT_HOLD. The enable is
read in cycle ``U-2``, like the steps. ``BL`` is read in cycle ``U-2`` of the
first update of a burst and ``HL`` in cycle ``U-2`` of the burst's last
update, and each is kept until its burst or hold ends, so a new length takes
effect from the next burst or hold. Each loop is in one of three phases:
plain, burst and hold. A plain loop adapts as in section 12.3 alone.

A capture counts for the bursts and holds of a loop when it counts for the
loop by section 12.4 (it reaches ``U`` with ``X >= ADAPT_FLOOR`` and the loop
running in cycle ``U-2``), and no commit naming the loop's group writes the
active set in any cycle from ``t`` to ``U``. The phase in cycle ``U`` decides
whether the update applies. At the end of every cycle ``c`` the first of the
following rules that applies is taken:

* The loop not in tracking in cycle ``c`` (section 12.4): the loop becomes
  plain, and ``j`` and its sums are cleared.
* A commit naming the loop's group writes the active set in cycle ``c``: a
  loop in a burst or hold starts a new burst, with ``j`` and its sums
  cleared. A plain loop stays plain.
* ``c`` is the write cycle ``U+1`` of a capture that reached ``U`` with
  ``X >= ADAPT_FLOOR``, and in ``c`` CDR_CTRL.EN is set and LOCKED is
  clear: a loop in a burst or hold starts a new burst, with ``j`` and its
  sums cleared. A plain loop stays plain.
* ``c`` is the update cycle of a capture that counts for the loop, and its
  EN bit is clear: the update applies as in section 12.3, and the loop
  becomes plain with ``j`` and its sums cleared.
* ``c`` is the update cycle of a capture that counts for the loop, and its
  EN bit is set: the update acts and the phase advances as listed in the
  table below, with ``j`` the number of counted updates in the current burst
  or hold, this one included.
* In every other cycle the state is kept.

=====================  ===================================================================
Phase in cycle ``U``   Update and next phase
=====================  ===================================================================
Plain                  Starts a burst, and is its update ``j = 1`` (rows below)
Burst, ``j < 2^BL``    Applies as in section 12.3 and adds to each coefficient's sum.
                       Stays in the burst
Burst, ``j = 2^BL``    Adds to the sums, then writes the held values below instead of the
                       values of section 12.3. Enters the hold with ``j = 0``
Hold, ``j < 2^HL``     No coefficient or fraction of the loop changes. Stays in the hold
Hold, ``j = 2^HL``     No coefficient or fraction of the loop changes. Enters a burst with
                       ``j = 0``, whose next counted update is ``j = 1`` with its sums at 0
=====================  ===================================================================

Each coefficient of the loop has a sum ``A``, which is 0 when a burst
starts. At every update of the burst, the last included, the code that the
coefficient holds after the update is added to ``A``: the value ``c'`` of
section 12.3 when the update applies to it, otherwise its value in the
active set. A coefficient frozen by FRZ_MAIN or FRZ_PRE1 therefore adds its
unchanged code. At the burst's last update, every coefficient of the loop
that is not frozen by the table of section 12.3 takes the held value ``h``,
with its fraction set to 128, and a frozen coefficient keeps its value and
fraction.

.. code-block:: text

   h = (A + 2^(BL-1)) >>> BL        for BL >= 1
   h = A                            for BL = 0

``A`` is exact (it lies within ``-128 * 2^BL`` and ``127 * 2^BL``), so ``h``
is the mean code rounded half up and always lies within the limits. The held
values are written at the end of cycle ``U+1`` of the burst's last update,
so they apply to words offered in cycle ``U+2`` and later, like any update,
and they name their groups and advance SET_ID by the rules of section 12.3. ADAPT_STATUS.LIMIT and IRQ_STATUS.ADAPT_SAT are set by ``W`` of every
burst update, the last included, as in section 12.4, and a clamped code is
added to the sum like any other. A hold update applies to no coefficient of
the loop, so it never reaches a limit. UPDATES, the gear count ``K`` and the
settle window sums of section 12.4 take every counted update, in any phase.

The rules above cover the other controls. A freeze of the whole loop,
ADAPT_CTRL.EN clear and either reset stop the loop (section 12.4), so it
leaves tracking and becomes plain, and it starts its next tracking with a
burst. A write that one of these drops in cycle ``U+1`` therefore never
leaves a loop in a burst or hold. So does a RESTART of the loop while
ACQ_UPDATES is above zero, or an ACQ_UPDATES raised above ``K``. A capture
abandoned by section 12.1 changes nothing.

ADAPT_PHASE shows each loop's phase from the cycle after the one in which it
changed. With the reset values every loop uses bursts and holds in tracking,
with bursts of 64 updates and holds of 256 updates. At the reset N_LOG2 of 4
captures are ``max(16, D)`` cycles apart (section 12.1), so at 128 symbols
with the MLSE a burst lasts 1,728 cycles every 8,640 cycles.

13. MLSE
========

The MLSE is a windowed 4-state detector for the partial-response target
``y[n] = L[a[n]] + alpha L[a[n-1]]``, where ``a[n]`` is the level index of
symbol ``n``. Each word is cut into blocks of 16 symbols, and every block is
decided on its own window, which adds 16 symbols of warm-up before it and 16
symbols of traceback after it. The decision of a symbol is the state with the
least sum of forward and backward metric over the window. This is the state
of that symbol on the best path through the window, so the detector equals a
Viterbi detector with free start and end states, run once per block.

The branch metrics are the squared error against 16 references, because an
absolute-error metric loses about a factor of four in error rate against the
squared metric at the intended operating point. The warm-up and traceback
spans that fall on the neighbouring words are formed again with the word's
own references, so every decision of a word depends on one coefficient set.

13.1 References and branch metrics
----------------------------------

Each word's coefficient set (section 7.1) gives the levels ``L[0..3]`` and
alpha ``A``. The reference of a transition from level index ``i`` at symbol
``n-1`` to level index ``j`` at symbol ``n`` and the branch metric of symbol
``n`` are:

.. code-block:: text

   ref[j][i]   = L[j] + ((A * L[i] + 32) >>> 6)          10 bits, exact
   bm[n][i][j] = min(|u[n] - ref[j][i]|, 127)^2           14 bits, 0..16129

Here ``u[n]`` is the FFE output of symbol ``n`` of the extended word (section
13.2). The reference lies in -382..383, so it needs no saturation. The error
magnitude is clamped to 127 before it is squared, which is the only
saturation in the detector.

13.2 Blocks and windows
-----------------------

The extended word ``u[m]``, for ``m = -16 .. S+15``, lays the word's FFE
outputs ``y[0..S-1]`` (section 4.3) between the last 16 FFE outputs of the
previous word, at ``m = -16 .. -1``, and the first 16 FFE outputs of the next
word, at ``m = S .. S+15``. The neighbours' FFE outputs are the values that
the FFE delivered for those words, and their branch metrics use the
references of the word being decided.

Block ``k``, for ``k = 0 .. S/16-1``, decides the symbols ``16k .. 16k+15``.
Its window runs from ``lo = 16k-16`` to ``hi = 16k+31``, so block 0 warms up
on the previous word and the last block traces back on the next word. With
``S = 16`` the single block warms up on the whole previous word and traces
back on the whole next word. Inside a word, the window of a block overlaps
its neighbouring blocks, and a symbol is decided only by the block that
contains it.

13.3 Metrics and decisions
--------------------------

For block ``k`` with window ``lo .. hi``, the forward metric ``F`` starts
from equal metrics on the state before the window, and the backward metric
``B`` starts from equal metrics on the state of the last symbol of the
window:

.. code-block:: text

   F[lo-1][i] = 0                                             i = 0..3
   F[m][j]    = min over i of ( F[m-1][i] + bm[m][i][j] )     m = lo .. 16k+15
   B[hi][j]   = 0                                             j = 0..3
   B[m][i]    = min over j of ( bm[m+1][i][j] + B[m+1][j] )   m = hi-1 down to 16k
   d[n]       = the least j that minimizes F[n][j] + B[n][j]  n = 16k .. 16k+15

Ties in the decision go to the lowest level index. The other minimums give
only a value, so their ties need no rule. Every sum is exact and unsaturated.
``F[n][j] + B[n][j]`` covers at most 48 branch metrics, so it never exceeds
48 x 16129 = 774,192 and fits in 20 bits. A model can therefore use plain
integers, and any order of evaluation gives the same decisions.

Because the samples and references are integers, two paths through a window
can have exactly the same metric. The decision then follows the tie rule
above, whichever of the two paths a traceback would have kept. With alpha 0.5
and evenly spaced levels the references lie on a grid of a quarter of the
level spacing, and at a symbol error rate of 10^-3 about 2 x 10^-4 of the
symbols have two states with the same least sum.

The full-length detector applies the equations above to a whole sequence of
words with one set, from equal metrics at both ends, with the same
references, branch metrics and tie rule. With 16 symbols of warm-up and 16 of
traceback, the windowed decisions must differ from those of the full-length
detector on fewer than 10^-4 of the symbols, at alpha 0.3 and 0.5 and at
symbol error rates up to 10^-3.

13.4 Neighbours, bubbles and resets
-----------------------------------

A neighbour word counts by the rule of section 3.2: it must have been
offered with ``i_adc_valid`` high while no reset was in force. When the
previous word does not count, ``lo`` of block 0 becomes 0, so its forward
metric starts from equal metrics on the state before symbol 0. When the next
word does not count, ``hi`` of the last block becomes ``S-1``, so its
backward metric starts from equal metrics on the state of symbol ``S-1``.
The first word after either reset has no previous word that counts, and both
resets clear the detector's copy of the previous word. A bubble's FFE
outputs are never used by a neighbour.

13.5 Selection and latency
--------------------------

The detector runs on every word, and its decisions replace the DFE's when the
word's own MODE.MLSE_EN is set. The bit comes from the word's coefficient
set, so a commit of the MODE group switches the detector at a word boundary,
and the MODE.MLSE_EN of a neighbour word has no effect. The selected
decision ``r[n]`` of section 4.5 is ``d[n]`` in such a word and the DFE
decision otherwise. The carried ``r[-1]`` of section 4.5 is taken from
whichever detector decided that word. The latency of the MLSE build is 18
cycles with MLSE_EN set or clear.

The detector takes the word's FFE outputs in cycle 6, beside the DFE, and the
next word's first 16 FFE outputs in cycle 7, and it registers its decisions
in cycle 17. The DFE decisions are delayed to cycle 17 to match.

13.6 Coefficients with the MLSE on
----------------------------------

With MLSE_EN set, the FFE equalizes to the target ``1 + alpha D`` and leaves
the first post-cursor in ``y``. Adaptation then drives the FFE taps, the
levels and alpha with the MLSE error ``em[n]`` of section 12.2, whose
reference is ``ref[r[n]][r[n-1]]`` of section 13.1. The DFE still slices the
same ``y``, and its tap should cancel the same post-cursor, which for evenly
spaced levels is ``b = A (L[3] - L[0]) / 384``, rounded. The DFE tap keeps adapting on
the DFE error ``ed[n]``, so it follows alpha, and the DFE decisions stay
valid for a switch back to MLSE_EN clear.

ALPHA is in the MLSE group and MLSE_EN in the MODE group, so a commit that
turns the detector on with a new alpha names both groups.

13.7 Unit boundary
------------------

The detector ``gbk_mlse`` has the ports below, with ``S`` for ``SYMBOLS``.
The coefficient bank derives the 16 references once per set, in the last two
stages of the MLSE delay line, and they reach the detector in cycle 6 with
the word's ``i_y``. The build with the MLSE needs ``S`` to be a multiple of 16.

==============  =====  ===============  ================================================
Port            Dir    Type             Description
==============  =====  ===============  ================================================
i_clk           in     logic            Clock
i_rst_n         in     logic            Hard reset, active low
i_soft_rst      in     logic            Soft reset in force
i_valid         in     logic            The word on ``i_y`` counts (section 3.2)
i_y             in     sample_t [S]     FFE outputs ``y[0..S-1]``, symbol n at index n
i_set           in     mlse_set_t       The word's set: ``set_id``, ``target`` and
                                        ``mlse_en``
o_valid         out    logic            ``i_valid`` of the word, 11 cycles later
o_dec           out    dec_t [S]        Decisions ``d[0..S-1]``, 11 cycles after ``i_y``
==============  =====  ===============  ================================================

The field ``target[j][i]`` of ``mlse_set_t`` is ``ref[j][i]`` of section
13.1, as a 10-bit signed value. The next word's outputs are the values on
``i_y`` and ``i_valid`` one cycle after the word's own.

14. Link monitor
================

The link monitor watches the traffic without touching it. Its error
statistics (histograms, a windowed sum of squared errors and loss of lock)
work on the DFE decisions and FFE outputs of every valid word, and its PRBS
checker works on the output bits. MON_CTRL.EN enables the error statistics
and MON_CTRL.PRBS_EN enables the checker. The two parts are otherwise
independent. Every counter, bin and sum saturates at its maximum and never
wraps.

14.1 Symbol error
-----------------

The error of symbol ``n`` is its distance from the DFE target, formed with
the word's own slicer set (section 7.1), which gives the levels ``L[0..3]``
and the DFE tap ``b``. With the DFE decisions ``d[n]`` of section 4.4 and the
FFE outputs ``y[n]`` of section 4.3:

.. code-block:: text

   e[n] = y[n] - L[d[n]] - b * (2 d[n-1] - 3)      exact, -639..639
   q[n] = min(|e[n]|, 127)^2                        0..16129
   h[n] = min(max((e[n] >>> HIST_SHIFT) + 8, 0), 15)

``d[-1]`` is the last DFE decision of the most recent valid word since the
last hard or soft reset, or 0 if there is none, which is the carry of section
4.4. The decisions are the DFE's even when the MLSE is built and enabled, and
every symbol ``n = 0 .. S-1`` of a valid word is used. Because ``>>>`` is an
arithmetic shift, bin 8 holds the errors from 0 to ``2^HIST_SHIFT - 1``, bin
7 the same width below zero, and bins 0 and 15 also collect everything beyond
the ends.

14.2 Histograms and MSE window
------------------------------

A valid word offered in cycle ``t`` reaches the error statistics at the end
of cycle ``t+14`` if no reset is in force in cycles ``t`` to ``t+14`` and
MON_CTRL.EN is set in cycle ``t+14``. Bubbles never reach them. HIST_SHIFT
is read in cycle ``t+11`` and the other settings in cycle ``t+14``. For every
level ``l`` and bin ``b``, the word adds the number of its symbols with
``d[n] = l`` and ``h[n] = b`` to the 16-bit bin ``MON_HIST[16l + b]``, which
saturates at 65535.

The word also adds ``Q``, the sum of ``q[n]`` over its symbols, to a 32-bit
window sum that saturates at 0xFFFFFFFF, and counts itself in the window.
When the word count of the window, this word included, is ``2^MSE_LOG2`` or
more, the window closes in that cycle. MON_MSE then takes the window sum
including this word, and the sum and count restart from zero with the next
word. MSE_LOG2 may be 0 to 15. At the end of every cycle in which
MON_CTRL.EN is clear, the window sum and count are set to zero and MON_MSE
keeps its value.

14.3 PRBS checker
-----------------

The checker reads the output bits of every word on ``o_sym_data``. The bit
stream of a word is ``x[0 .. 2S-1]`` with ``x[2n] = o_sym_data[2n+1]`` and
``x[2n+1] = o_sym_data[2n]``, so symbol 0 comes first and bit 1 of each
symbol comes before bit 0. The expected sequence obeys

.. code-block:: text

   p[k] = p[k-31] XOR p[k-28]

which is PRBS31 with the polynomial x^31 + x^28 + 1, not inverted.

The checker holds a synchronized flag and the last 31 bits of a sequence. In
a cycle ``c`` with PRBS_EN set and the flag clear, the word on ``o_sym_data``
synchronizes the checker when all of the following hold:

* ``o_sym_valid`` is high in cycles ``c-1`` and ``c``.
* Every bit of the word obeys the recurrence, taken over the bits of the
  previous cycle's word followed by the bits of this word.
* The last 31 bits of the word are not all zero.

The flag is then set at the end of cycle ``c``. While the flag is clear, the
stored bits load the last 31 bits of every valid word. While it is set, the
checker runs free and never looks at the received bits: in every cycle,
whether or not ``o_sym_valid`` is high, it extends its sequence by ``2S``
bits by the recurrence, and these are the expected bits ``p[0 .. 2S-1]`` of
the word in that cycle. A bubble advances the sequence like a word, because
the transmitter kept sending through it. The flag is cleared at the end of
every cycle with PRBS_EN clear, by either reset, and on a loss of
synchronization (below). CLEAR never clears it.

A word is checked when ``o_sym_valid`` is high and PRBS_EN and the flag are
set in its cycle ``c``. The word that synchronizes the checker is not
checked. A checked word adds ``2S`` to the bit counter, the number of bits
with ``x[k] != p[k]`` to the bit error counter, and the number of symbols
with at least one such bit to the symbol error counter. The three counters
are 48 bits wide, saturate at ``2^48 - 1`` and take the word at the end of
cycle ``c+3``.

The checker drops synchronization by itself when the received bits stop
following its sequence, for example after a slip of the data path or when
the transmitter stops sending PRBS31. A checked word is bad when at least
``S/4`` of its symbols have an error (32 at ``S = 128``, 4 at ``S = 16``).
A random stream gives about ``3S/4`` symbol errors a word, and a synchronized
checker reaches ``S/4`` only at a symbol error ratio far beyond any usable
link. The checker keeps a count of bad words in a row, the run, which is
zero after either reset. A checked word of cycle ``c`` is judged in cycle
``c+3`` if the flag is set in every cycle from ``c`` to ``c+3``, and the run
changes at the end of each cycle as listed below, in order.

* When the flag is clear at the end of the cycle, for any reason, the run is
  set to zero.
* When a bad word is judged, one is added to the run.
* When a word that is not bad is judged, the run is set to zero.
* Otherwise the run holds, so bubbles and words that are not checked neither
  break a run nor add to it.

A bad word judged in a cycle in which the run is already 3 is the fourth bad
word in a row, and a loss of synchronization. With ``c`` the cycle in which
that word was checked, the flag is cleared at the end of cycle ``c+3``. Words
checked in cycles ``c+1`` to ``c+3`` reach the counters as usual, but they
are not judged, so they never count toward a later run. From cycle ``c+4``
the checker works as after PRBS_EN is set. It loads the stored bits from
valid words and synchronizes again by the rule above, at the earliest with
the word of cycle ``c+4``. Until then no word is checked, so the three
counters hold still, and the word that synchronizes the checker is not
checked.

Software sees a loss of synchronization in three ways. The symbol error
counter has grown by at least ``S`` over the four bad words, and PRBS_ERR
(section 14.6) is raised for each of them. MON_STATUS.0 reads zero from cycle
``c+4`` until the checker has synchronized again. When the received bits
are PRBS31 again at once, that is a single cycle, which a poll can miss, so
the counters are the dependable sign. When they are not PRBS31, MON_STATUS.0
stays zero. Clearing PRBS_EN for a cycle still forces a new synchronization.

14.4 Snapshot and clear
-----------------------

MON_BITS, MON_BERR and MON_SERR read a snapshot of the three counters.
SNAPSHOT and CLEAR act one cycle after their write, because the monitor
registers them before they reach its counters and bins. A MON_CTRL write
with SNAPSHOT set whose access phase completes in cycle ``t`` copies the
counters as they stand at the start of cycle ``t+1``. The snapshot therefore
holds exactly the checked words of cycles up to ``t-3``, and reads return it
from cycle ``t+2``. It changes only on such a write or a reset.

A MON_CTRL write with CLEAR set completing in cycle ``t`` sets the three
counters and all 64 histogram bins to zero at the end of cycle ``t+1``,
except that an addition due at the end of cycle ``t+1`` is made to zero. The
counters then hold the checked words of cycles ``t-2`` and later, and the
bins the words that reach them at the end of cycle ``t+1`` and later. CLEAR
leaves the snapshot, the MSE window, MON_MSE, the checker's flag and its run
of bad words alone. A write with both bits set snapshots the values from
before the clear, so no word is lost between two such writes. The histogram
bins and MON_MSE are read live.

14.5 Loss of lock
-----------------

Loss of lock has two sources, the MSE window and the CDR's LOCKED flag
(section 11.7). In every cycle ``c`` with MON_CTRL.EN set:

* The MSE flag is set at the end of a cycle in which a window closes with a
  sum greater than MON_LOL, and cleared at the end of one in which a window
  closes with a sum not greater than MON_LOL. MON_LOL is read in that cycle,
  so its reset value, 0xFFFFFFFF, never sets the flag.
* The seen-lock flag is set at the end of every cycle in which LOCKED is set.
  The CDR loses lock in cycle ``c`` when the seen-lock flag is set at the
  start of the cycle and LOCKED is clear in it.
* MON_STATUS.LOL, also STATUS.4, is set at the end of cycle ``c`` when the
  MSE flag is set at the end of that cycle or the CDR loses lock in it, and
  is cleared otherwise.

At the end of every cycle with MON_CTRL.EN clear, the MSE flag, the seen-lock
flag and MON_STATUS.LOL are cleared. Note that the seen-lock flag is never
cleared by a loss of lock, so MON_STATUS.LOL follows LOCKED once the CDR has
locked, and a relock clears it unless the MSE flag holds it.

14.6 Interrupt causes and resets
--------------------------------

The monitor raises three interrupt causes (section 8.9). Each is a
single-cycle event, and an event in cycle ``c`` sets its IRQ_STATUS bit at
the end of cycle ``c``, so reads return it from cycle ``c+1``. The events are
listed in the table below.

========  ====================================================================
Cause     Event in cycle ``c``
========  ====================================================================
LOL       MON_STATUS.LOL was set at the end of cycle ``c-1`` and clear at the
          end of cycle ``c-2``
PRBS_ERR  The counters took a checked word with a bit error at the end of
          cycle ``c-1``
MON_SAT   An addition at the end of cycle ``c-1`` to one of the three
          counters, a histogram bin or the window sum exceeded its maximum
          and was clamped
========  ====================================================================

An event of cycle ``c`` is raised even when a reset is in force in cycle
``c``, because it reports a change made at the end of cycle ``c-1``. Hard
reset and soft reset clear every monitor register: the counters, the
snapshot, the bins, the window, MON_MSE, the checker's flag, stored bits and
run, a SNAPSHOT or CLEAR not yet acted on, the ``d[-1]`` carry, the
loss-of-lock flags and the words in the monitor's pipeline. The first cycle
without reset counts as having no valid word before it. In a build without
the monitor its registers read zero and ignore writes (section 16).

15. Sequencer
=============

The sequencer brings the lane up after reset. A START runs the seven phases
below in order, one at a time. Each phase starts its own loops from the
acquisition gear and waits until they have dropped to tracking and report
that they have settled, or until the phase's timeout expires. The loops of
earlier phases keep running, on their tracking gear, for the rest of the
sequence and after it. The phases are listed in the table below.

=====  ========  ========================================  ================================
Phase  Name      Loops started                             Settled when
=====  ========  ========================================  ================================
0      Offset    Offset calibration                        CAL_STATUS.OFS_SETTLED
1      Gain      Gain calibration                          CAL_STATUS.GAIN_SETTLED
2      Skew      Skew estimator and the CDR                CAL_STATUS.SKEW_SETTLED
3      CDR lock  The CDR, if phase 2 is skipped            CDR_STATUS.SETTLED
4      FFE       FFE taps and slicer levels                FFE and level loops settled
5      DFE       DFE tap                                   DFE loop settled
6      MLSE      Alpha, with the MLSE decisions switched   Alpha loop settled
                 on
=====  ========  ========================================  ================================

The skew phase enables the CDR on the coefficients in force, which are the
reset set unless software has committed others, because the skew estimator
is decision-directed and needs CDR lock. The CDR phase confirms lock and
waits until the CDR has geared itself to tracking (CDR_STATUS.SETTLED,
section 11.5). A CDR that locked during the skew phase is not restarted. The
CDR phase enables the CDR itself only when the skew phase is skipped. Phase
6 is treated as skipped in a build without the MLSE.

The CDR takes the samples of an interleave held at full scale like any
other (section 11.2), and they add large terms to the phase detector's sum.
At 128 symbols they are 2 of 128 terms, the CDR locks and settles, and the
CDR lock phase completes, while at 16 symbols they are 2 of 16, every lock
window of the reset CDR_LOCK fails (section 11.5), LOCKED never sets, and the
CDR lock phase ends on its timeout like the skew phase (section 10.3).

The adaptation phases clear the freeze bits of their loops, which the
adaptation then runs from the acquisition gear (section 12). The sequencer
never writes FRZ_MAIN or FRZ_PRE1, so the main-cursor tap and the tap at
``P-1`` follow those bits as software has set them.

While BUSY is clear the sequencer drives nothing, and software can enable,
freeze and run any loop by hand.

15.1 Phase timing
-----------------

A SEQ_CTRL write with START set whose access phase completes in cycle ``t``
starts the sequence if the sequencer is not busy and soft reset is not in
force in cycle ``t``. At the end of cycle ``t`` BUSY is set, DONE, every
COMPLETED bit and every TIMED_OUT bit are cleared, and phase 0 begins. A
START while the sequencer is busy or soft reset is in force has no effect.
SKIP and STOP_ON_TIMEOUT written by the START write itself apply to the
sequence that it starts.

Phase ``p`` that begins at the end of cycle ``s`` is in force from cycle
``s+1``. In each cycle ``c`` of the phase in which soft reset is not in
force (section 15.4), with ``n = c - s - 1`` the number of earlier cycles of
the phase, exactly one of the following applies, in this order:

* SKIP[p] is set, or ``p = 6`` and the build has no MLSE. The phase ends
  with no status.
* The phase is settled in cycle ``c``. COMPLETED[p] is set at the end of
  cycle ``c`` and the phase ends.
* ``n >= SEQ_TIMEOUT[p]``. TIMED_OUT[p] is set at the end of cycle ``c``, and
  the phase ends. If STOP_ON_TIMEOUT is set, the sequence stops instead:
  BUSY is cleared at the end of cycle ``c`` and DONE stays clear.
* Otherwise the phase goes on.

A phase that ends in cycle ``c`` begins the next phase at the end of cycle
``c``, so a skipped phase takes one cycle. When phase 6 ends, BUSY is
cleared and DONE is set at the end of that cycle. SKIP, STOP_ON_TIMEOUT and
SEQ_TIMEOUT are read in every cycle. SEQ_STATUS.PHASE holds the phase in
force, and after the sequence ends it keeps the last phase.

The settle conditions are read as the status registers would return them in
cycle ``c``. They are listed in the table below, with ``tracking[x]`` and
``settled[x]`` the bits ADAPT_STATUS.TRACKING and ADAPT_STATUS.SETTLED of
adaptation loop ``x`` (section 12.4).

=====  ===================================================================
Phase  Settled in cycle ``c`` when
=====  ===================================================================
0      CAL_STATUS.OFS_SETTLED is set
1      CAL_STATUS.GAIN_SETTLED is set
2      CAL_STATUS.SKEW_SETTLED is set
3      CDR_STATUS.SETTLED is set
4      ``settled[FFE]`` and ``settled[LEVELS]`` are set, and each of the two
       loops had ``tracking`` clear in at least one cycle from ``s+1`` to
       ``c-1``
5      ``settled[DFE]`` is set, and ``tracking[DFE]`` was clear in at least
       one cycle from ``s+1`` to ``c-1``
6      ``settled[ALPHA]`` is set, and ``tracking[ALPHA]`` was clear in at
       least one cycle from ``s+1`` to ``c-1``
=====  ===================================================================

The condition on ``tracking`` makes an adaptation phase wait until its loops
have returned to acquisition, so a settled bit left over from an earlier run
by hand cannot end the phase before its loops have seen the freeze bits
cleared.

15.2 Drives
-----------

While BUSY is set the sequencer drives the enables and freeze bits listed
below, and APB writes to those bits are ignored (section 7.2). The other
bits of the same registers are written by software as usual. In a cycle with
phase ``p`` in force, phase ``q`` is run when ``q <= p`` and SKIP[q] is
clear in that cycle, with phase 6 never run in a build without the MLSE.
The value driven for each bit is given in the table below.

======================  ============================
Bit                     Driven set when
======================  ============================
CAL_CTRL.OFS_EN         Phase 0 is run
CAL_CTRL.GAIN_EN        Phase 1 is run
CAL_CTRL.SKEW_EN        Phase 2 is run
CDR_CTRL.EN             Phase 2 or phase 3 is run
ADAPT_CTRL.EN           Phase 4, 5 or 6 is run
ADAPT_CTRL.FRZ_FFE      Phase 4 is not run
ADAPT_CTRL.FRZ_LEVELS   Phase 4 is not run
ADAPT_CTRL.FRZ_DFE      Phase 5 is not run
ADAPT_CTRL.FRZ_ALPHA    Phase 6 is not run
======================  ============================

In phase 0 only the offset loop runs, so a loop of a later phase that
software left running before START is stopped until its own phase starts it
from acquisition. The loops of skipped phases stay stopped. A value
driven in cycle ``c`` is stored in the register at the end of cycle ``c``
and reaches the loop from cycle ``c+1``. When BUSY clears, the registers
keep the values driven in the last busy cycle, and software owns the bits
again. A completed sequence therefore leaves every loop that it did not skip
enabled and unfrozen, and a sequence stopped on a timeout leaves the loops
as they were in the phase that timed out.

15.3 MLSE switch-on
-------------------

In the first cycle ``c = s+1`` of phase 6, if phase 6 is run in that cycle,
the sequencer switches the MLSE decisions on. At the end of cycle ``c``
the shadow MODE.MLSE_EN is set, and a commit of the MODE group follows
exactly as if a COMMIT write with group mask 0x10 had completed in cycle
``c``. The active set takes MODE from the shadow at the end of cycle
``c+1``, when SET_ID advances, and the words offered from cycle ``c+2`` on
are decided by the MLSE (sections 7.1 and 13.5). The switch-on is made in
cycle ``c`` even if the phase ends in that cycle. PRECODE and THRESH_PROG
are committed with their shadow values, and ALPHA is not committed, so the
alpha loop starts from the active alpha. The switch-on is made once per
sequence, and MLSE_EN stays set in the shadow and the active set after the
sequence ends.

The switch-on meets APB requests as listed below. Because at most one APB
access completes in a cycle, a MODE write and a COMMIT write never meet it
together.

=============================================  ==============================================
Request                                        Outcome
=============================================  ==============================================
MODE write completing in cycle ``c``           The shadow takes the written PRECODE and
                                               THRESH_PROG, MLSE_EN is set, and the
                                               switch-on commits those values
COMMIT write completing in cycle ``c``         One commit of the written groups and the MODE
                                               group, with MLSE_EN set. SET_ID advances once
MODE write completing in cycle ``c+1``         Reaches the shadow only. The switch-on
                                               commits the shadow of the end of cycle ``c``
COMMIT write completing in cycle ``c+1`` or    A separate, later commit of the shadow
later
Adaptation update in cycle ``c+1``             Both apply, because updates never name MODE
Soft reset in force in cycle ``c`` or ``c+1``  The commit is applied as usual (section 6.2)
=============================================  ==============================================

15.4 Interrupt causes and resets
--------------------------------

A phase that times out in cycle ``c`` raises SEQ_TIMEOUT, and the end of the
sequence with DONE set in cycle ``c`` raises SEQ_DONE. Either event sets its
IRQ_STATUS bit at the end of cycle ``c+1``, so reads return it from cycle
``c+2``. A stop on timeout raises SEQ_TIMEOUT alone.

Soft reset returns the sequencer to its reset state at the end of every
cycle in which it is in force. In the first such cycle the bits of section
15.2 are still driven from the phase in force, the register file stores
them, and a switch-on due in that cycle is made. No phase ends, times out or
completes in a cycle in which soft reset is in force. At the end of the cycle
BUSY, DONE, PHASE, COMPLETED, TIMED_OUT and the record of the tracking bits
are cleared. The enables and freeze bits keep the values that were driven
in the last busy cycle. Hard reset clears the sequencer and returns the
enables, the freeze bits and MODE, like every register, to their reset
values.

16. Build options
=================

The build options are top-level parameters, and ports never change between
builds. The product ships the three builds listed below.

===============  ========  ===========  =========
Build            HAS_MLSE  HAS_MONITOR  Latency
===============  ========  ===========  =========
Default          1         1            18
No MLSE          0         1            11
No monitor       1         0            18
===============  ========  ===========  =========

A left-out unit's registers read zero and its enables are read-only zero,
except ALPHA and ACT_ALPHA (section 8.3, note 2). CAP says which units are
built.
