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
correction, a 12-tap FFE, a one-tap look-ahead DFE, an optional MLSE slot and
symbol output. Calibration estimators, the CDR, adaptation, the link monitor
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

   i_adc_data -> align -> corr -> FFE -----> DFE ---------> [MLSE slot] -> symout -> o_sym_data
                  1       2..3    4..6       7..10           11..17         11 / 18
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

The APB4 port is a zero-wait-state slave. Outside hard reset ``o_pready`` is
high in every access phase, and read data and ``o_pslverr`` are valid in the
access phase. ``i_paddr[1:0]`` are ignored. ``i_pprot`` is ignored. For writes,
a byte lane whose strobe is low is left unchanged, including write-one-to-clear
and command fields. Strobes are ignored for reads.

An access to an address that is not in the register map (section 8) completes
with ``o_pslverr`` high, read data zero and no side effect. The per-interleave
arrays are mapped only for ``k < I``. The registers of a unit left out of the
build remain mapped and read zero, and writes to them are ignored.

A write to a read-only register or field is ignored without an error.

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
Decision                2-bit level index, 0 for the lowest level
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
11 to 17   MLSE slot   Detector, or a matching delay of the DFE decisions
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
PI_CODE                  New code on ``o_pi_code`` from cycle t+1
CTRL.SOFT_RESET          Soft reset in force from cycle t+1 while the bit is set
Shadow registers         No effect on traffic until committed
=======================  ====================================================

A sub-ADC code of 0 or 63 in a valid word offered in cycle ``u`` sets that
interleave's CLIP bit and IRQ_STATUS.CLIP at the end of cycle ``u+1``, so a
read whose access phase is in cycle ``u+2`` or later returns them set, and a
write-one-to-clear completing in cycle ``u+1`` leaves them set. ``o_irq`` is
high in cycle ``w+1`` when some bit is set and enabled in cycle ``w``.

6. Resets
=========

6.1 Hard reset
--------------

``i_rst_n`` is a synchronous active-low reset of the whole block. While it is
low, ``o_pready`` is low, so no APB transfer completes, and words on the ADC
port are discarded. The APB master need not be reset with the block. A
transfer whose access phase is held by ``o_pready`` through a hard reset
completes normally, with its own address and data, in the first cycle after
the reset ends. Every register, shadow and active coefficient set, trim
code, residue, counter and loop returns to its reset value. The first cycle
with ``i_rst_n`` high accepts an APB setup phase and a valid ADC word.

6.2 Soft reset
--------------

CTRL.SOFT_RESET resets the data path and the loops while keeping calibration
and coefficients. The table below lists what it resets and what it keeps.

==========================================  ===========================
State                                       Soft reset
==========================================  ===========================
Words in flight, decision and precoder      Discarded and reset
carries, ``o_sym_valid``
Estimator windows and accumulators          Reset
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
reaches the first words offered after the soft reset ends.

6.3 Words and resets
--------------------

A valid word offered in cycle ``t`` is delivered in cycle ``t + LATENCY`` if,
and only if, neither reset is in force in any cycle from ``t`` to
``t + LATENCY - 1``. Otherwise it is discarded and no output word stands for
it. Note that a word delivered in cycle ``t + LATENCY`` has no reset in force
from ``t`` on, so its next neighbour is counted by the rule of section 3.2
even if a later reset discards that neighbour itself.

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

The active set carries a 4-bit identifier, SET_ID, which advances by one,
modulo 16, at every commit with a non-zero group mask, whether or not the
committed values differ from the active ones. It is an identifier and not a
count, so it wraps.

7.2 Requests that meet
----------------------

The table below states the outcome wherever two requests meet on one register
or resource.

==================================================  ===========================================================
Requests                                            Outcome
==================================================  ===========================================================
Two commits in cycles t1 < t2                       Words from t1+2 to t2+1 use the first, words from t2+2 the second
Commit and adaptation update of one group,          The commit wins and the update is dropped. Adaptation
same cycle                                          continues from the committed values
Commit and adaptation update of different groups,   Both apply in that cycle
same cycle
Commit during soft reset                            Applied as usual (section 6.2)
Shadow write after a commit                         Reaches the shadow only, until the next commit
TRIM or RES write while the owning estimator        Ignored. The field reads the live value
is enabled
PI_CODE write while the CDR is enabled              Ignored. The register reads the live code
Enable write while the sequencer is busy            Ignored for the enables the sequencer drives (section 15)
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
0x004    CAP          0       RO          build        MLSE slot built (HAS_MLSE)
0x004    CAP          1       RO          build        Link monitor built (HAS_MONITOR)
0x004    CAP          31:16   RO          build        SYMBOLS
0x008    CTRL         0       RW          0            SOFT_RESET
0x00C    COMMIT       4:0     W1P         0            Group mask (section 7.1)
0x010    SET_ID       3:0     RO          0            Identifier of the active set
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
0x074    DFE_TAP         7:0     RW      0            DFE tap b
0x078    LEVELS          7:0     RW      0xA0         Level L0 (-96)
0x078    LEVELS          15:8    RW      0xE0         Level L1 (-32)
0x078    LEVELS          23:16   RW      0x20         Level L2 (32)
0x078    LEVELS          31:24   RW      0x60         Level L3 (96)
0x07C    THRESH          7:0     RW      0xC0         Threshold T0 (-64)
0x07C    THRESH          15:8    RW      0x00         Threshold T1 (0)
0x07C    THRESH          23:16   RW      0x40         Threshold T2 (64)
0x080    ALPHA           7:0     RW      0            MLSE alpha
0x084    MODE            0       RW      0            PRECODE, inverse precoder on
0x084    MODE            1       RW      0            MLSE_EN, note 2
0x084    MODE            2       RW      0            THRESH_PROG, programmed thresholds
0x0C0    ACT_FFE_TAP     7:0     RO      note 1       Active tap k at 0x0C0 + 4k
0x0F0    ACT_FFE_CURSOR  3:0     RO      2            Active cursor
0x0F4    ACT_DFE_TAP     7:0     RO      0            Active DFE tap
0x0F8    ACT_LEVELS      31:0    RO      0x6020E0A0   Active levels
0x0FC    ACT_THRESH      23:0    RO      0x4000C0     Active thresholds
0x100    ACT_ALPHA       7:0     RO      0            Active alpha
0x104    ACT_MODE        2:0     RO      0            Active mode bits
=======  ==============  ======  ======  ===========  ==============================================

Note 1: tap 2 resets to 0x40 (1.0) and every other tap to 0, so the reset set
passes samples straight through with the main cursor at position 2.

Note 2: MLSE_EN is read-only zero in a build without the MLSE, and in a
build whose MLSE slot holds no detector.

8.4 Calibration
---------------

The calibration registers and per-interleave arrays are listed below. The
estimators own a trim or residue field while their enable is set (section
7.2). TRIM and RES read the live values that drive the trim outputs and the
correction.

=======  ============  ======  ======  =======  =====================================================
Addr     Register      Bits    Access  Reset    Field
=======  ============  ======  ======  =======  =====================================================
0x200    CAL_CTRL      0       RW      0        OFS_EN, offset estimator
0x200    CAL_CTRL      1       RW      0        GAIN_EN, gain estimator
0x200    CAL_CTRL      2       RW      0        SKEW_EN, skew estimator
0x200    CAL_CTRL      3       RW      0        SKEW_DD, decision-directed skew
0x200    CAL_CTRL      4       RW      1        GEAR_EN, gear shifting
0x204    CAL_WINDOW    3:0     RW      12       WIN_LOG2, window of 2^K cycles, range 8..15
0x204    CAL_WINDOW    7:4     RW      8        SUB_LOG2, sub-window of 2^K cycles, range 4..WIN_LOG2
0x208    CAL_GAIN      3:0     RW      3        OFS_SHIFT, offset loop gain 2^-n
0x208    CAL_GAIN      7:4     RW      3        GAIN_SHIFT, gain loop gain 2^-n
0x208    CAL_GAIN      11:8    RW      3        SKEW_SHIFT, skew loop gain 2^-n
0x20C    CAL_FLOOR     15:0    RW      0x0400   Window transition floor
0x20C    CAL_FLOOR     31:16   RW      0x0010   Sub-window transition floor
0x210    CAL_STATUS    2:0     RO      0        Offset, gain and skew loops settled
0x210    CAL_STATUS    3       RO      0        Last window discarded by the floor
0x210    CAL_STATUS    10:8    W1C     0        Offset, gain and skew saturation, sticky
0x1000   TRIM[k]       5:0     RW      0        Offset trim, at 0x1000 + 4k
0x1000   TRIM[k]       13:8    RW      0        Gain trim
0x1000   TRIM[k]       21:16   RW      0        Delay trim
0x1100   RES[k]        7:0     RW      0        Fine offset residue, at 0x1100 + 4k
0x1100   RES[k]        23:16   RW      0        Fine gain residue
0x1200   CLIP[0]       31:0    W1C     0        Clip of interleaves 0..31, sticky
0x1204   CLIP[1]       31:0    W1C     0        Clip of interleaves 32..63, sticky
=======  ============  ======  ======  =======  =====================================================

CLIP[1] is mapped only when ``I > 32``. Bits of CLIP for ``k >= I`` read zero.

8.5 CDR
-------

The CDR registers are listed below.

=======  ============  ======  ======  =======  =================================================
Addr     Register      Bits    Access  Reset    Field
=======  ============  ======  ======  =======  =================================================
0x300    CDR_CTRL      0       RW      0        EN, CDR loop drives the PI code
0x300    CDR_CTRL      1       RW      1        FSEARCH, frequency search during acquisition
0x300    CDR_CTRL      2       RW      1        GEAR_EN, gear shifting
0x300    CDR_CTRL      3       RW      1        DFE_SUB, subtract the DFE tap in the detector
0x300    CDR_CTRL      11:8    RW      4        KP_SHIFT, proportional gain 2^-n
0x300    CDR_CTRL      15:12   RW      10       KI_SHIFT, integral gain 2^-n
0x304    PI_CODE       6:0     RW      0        Manual PI code, reads the live code
0x308    CDR_PHASE     15:0    RO      0        Phase register, code in bits 15:9
0x30C    CDR_FREQ      23:0    RO      0        Frequency accumulator, signed
0x310    CDR_STATUS    0       RO      0        Locked
0x310    CDR_STATUS    1       RO      0        Frequency search running
0x310    CDR_STATUS    8       W1C     0        Frequency accumulator saturated, sticky
0x314    CDR_LOCK      15:0    RW      0x0100   Lock detector dwell in cycles
0x314    CDR_LOCK      31:16   RW      0x0040   Lock detector error limit
=======  ============  ======  ======  =======  =================================================

8.6 Adaptation
--------------

The adaptation registers are listed below. A freeze bit stops its loop.

=======  ============  ======  ======  =======  =================================================
Addr     Register      Bits    Access  Reset    Field
=======  ============  ======  ======  =======  =================================================
0x380    ADAPT_CTRL    0       RW      0        EN
0x380    ADAPT_CTRL    7:4     RW      4        N_LOG2, one word in 2^N adapts, range 3..15
0x380    ADAPT_CTRL    8       RW      0        FRZ_FFE, all FFE taps
0x380    ADAPT_CTRL    9       RW      1        FRZ_MAIN, main-cursor tap
0x380    ADAPT_CTRL    10      RW      1        FRZ_PRE1, tap P-1 while the CDR is enabled
0x380    ADAPT_CTRL    11      RW      0        FRZ_DFE
0x380    ADAPT_CTRL    12      RW      0        FRZ_ALPHA
0x380    ADAPT_CTRL    13      RW      0        FRZ_LEVELS
0x384    ADAPT_STEP    3:0     RW      0        FFE step, 2^n LSB of the coefficient
0x384    ADAPT_STEP    7:4     RW      0        DFE step
0x384    ADAPT_STEP    11:8    RW      0        Alpha step
0x384    ADAPT_STEP    15:12   RW      0        Level step
0x388    ADAPT_FLOOR   7:0     RW      0x10     Per-word transition floor
0x38C    ADAPT_STATUS  15:0    RO      0        Updates applied, saturating
0x38C    ADAPT_STATUS  16      W1C     0        A coefficient reached a limit, sticky
=======  ============  ======  ======  =======  =================================================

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
order offset, gain, skew, CDR lock, FFE, DFE and MLSE.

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
0x620    SEQ_TIMEOUT[p]  23:0    RW      0x010000  Timeout of phase p in cycles, at 0x620 + 4p
=======  ==============  ======  ======  ========  =================================================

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

The estimators run in the background on valid words while enabled, and
accumulate over a window of ``2^WIN_LOG2`` cycles. The offset error of an
interleave is its window mean. The gain error is its mean absolute value
against the average of all interleaves, normalized by a power of two, because
the block has no divider. Each estimator integrates its error into an
accumulator per interleave whose upper bits drive the trim code and whose
lower bits drive the fine residue. The residue change that matches a trim
change is delayed by TRIM_LATENCY, and words in flight during that gap are
left out of the next window.

A transition is an adjacent symbol pair whose coarse slices differ. A window
is discarded by all three estimators when its transition count is below the
window floor, or when any of its sub-windows of ``2^SUB_LOG2`` cycles is
below the sub-window floor. The second check catches a long run of one level
that covers only part of a window.

10. Skew estimator
==================

The skew estimator correlates each interleave with its neighbours and solves
for every delay error against interleave 0 once per window. The pair of
interleave ``I-1`` and interleave 0 is taken only inside a word. In the
decision-directed form, interleave ``k``'s timing estimate has the drift of
the CDR within a word removed before it steers the delay code. That drift is
``k/S`` times the CDR's average phase step per word, with the sign of the
step, and without this correction a frequency offset reads as a skew ramp
across the interleaves.

11. CDR
=======

The CDR takes the FFE output at cycle 6, forms tentative decisions with the
speculative slicers (each symbol choosing its slicer by a plain slice of the
previous symbol's ``y``), and computes a Mueller-Muller phase error. With
CDR_CTRL.DFE_SUB set, the detector uses ``y`` less the DFE tap's contribution
``b * (2d - 3)`` of the previous tentative decision ``d``, so that the
post-cursor left by the DFE does not push the phase. The loop filter has a
proportional path and an integral frequency accumulator. The PI code is the
top seven bits of the phase register, and the sample-to-PI-code latency is 9
cycles against the limit of 10.

The phase step per update is clamped to ``max(1, S/16)`` codes. For a bubble,
the detector term is zero and the frequency accumulator holds, but its value
is still added to the phase register, so the phase keeps tracking the
frequency offset through gaps. With CDR_CTRL.FSEARCH set, acquisition steps
the frequency accumulator through presets that cover +-300 ppm, spaced within
the loop's lock-in range, and keeps the first at which the lock detector
holds for CDR_LOCK dwell cycles. While the CDR is disabled its phase register
follows PI_CODE, so enabling it starts from the current code. Soft reset
clears the frequency accumulator and keeps the phase register.

12. Adaptation
==============

Adaptation captures one word in ``2^N_LOG2`` and forms block sign-sign LMS
updates for the FFE taps, the DFE tap, alpha and the four levels. Each loop
has its own step and freeze bit, and every coefficient saturates at its
limits. The main-cursor tap is frozen by default, because adapting it with the
levels leaves the gain undetermined. While the CDR is enabled the tap at
``P-1`` is frozen by default, because LMS would otherwise retune it to cancel
the pre-cursor that the phase detector steers by, and the phase would drift.
An update is dropped when the captured word's transition count is below
ADAPT_FLOOR.

13. MLSE
========

The MLSE is a windowed 4-state detector for ``y(n) = L(a(n)) + alpha L(a(n-1))``,
with 16 symbols of warm-up and 16 of traceback per 16-symbol block. Its
branch metrics are the squared error against the 16 references, because an
absolute-error metric loses about a factor of four in error rate against the
squared metric at the intended operating point. The warm-up and traceback
spans of a word are formed again with that word's own references.

14. Link monitor
================

The link monitor works on every valid word. It keeps per-level error
histograms, a windowed sum of squared errors, a self-synchronizing PRBS31Q
checker on the output bits, saturating counters with a snapshot, and loss of
lock from the windowed MSE and the frequency accumulator. The checker expects
PRBS31 with the polynomial x^31 + x^28 + 1, not inverted, taken two bits per
symbol with the first bit as bit 1 of the Gray-coded symbol.

15. Sequencer
=============

The sequencer runs offset, gain, skew, CDR lock, FFE, DFE and MLSE in that
order. Each phase has a timeout, a settle criterion, a skip bit and status. A
timeout sets its status bit and the SEQ_TIMEOUT cause, and SEQ_CTRL chooses
whether the sequence stops or goes on. While the sequencer is busy it drives
the enables in CAL_CTRL, CDR_CTRL.EN, ADAPT_CTRL.EN and MODE.MLSE_EN, and
APB writes to those bits are ignored.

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

A left-out unit's registers read zero and its enables are read-only zero. CAP
says which units are built.
