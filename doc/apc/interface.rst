Flameback-APC interface
=======================

The adaptive engine, ``fbk_apc_top``, has one clock, ``clk_i``, and one
active-low asynchronous reset, ``rst_ni``. A host and the neighbouring
blocks see it through an input stream, an output stream, an APB4 register
port and an interrupt. The arithmetic behind the output values is defined in
*Flameback-APC specification* (doc/apc/specification.rst).

Ports
-----

=====================  ======  =====  ===========================================
Signal                 Dir     Width  Meaning
=====================  ======  =====  ===========================================
clk_i                  in      1      Clock, 533 MHz
rst_ni                 in      1      Reset, active low, asynchronous assertion
s_axis_tdata_i         in      256    Channel c in bits 32c+31 .. 32c, I in the
                                      low half, Q in the high half
s_axis_tuser_i         in      1      PRI start
s_axis_tlast_i         in      1      PRI end
s_axis_tvalid_i        in      1
s_axis_tready_o        out     1      High whenever the block is out of reset
m_axis_tdata_o         out     64     I in bits 31..0, Q in bits 63..32
m_axis_tuser_o         out     20     Channel in 2..0, PRI sequence number in
                                      18..3, saturation flag in 19
m_axis_tlast_o         out     1      Last cell of a record
m_axis_tvalid_o        out     1
m_axis_tready_i        in      1
paddr_i                in      12     APB4 byte address
psel_i, penable_i      in      1
pwrite_i               in      1
pwdata_i               in      32
pstrb_i                in      4      Writes need all four strobes
pprot_i                in      3      Ignored
pready_o               out     1
prdata_o               out     32
pslverr_o              out     1
irq_o                  out     1      High while any enabled status bit is set
=====================  ======  =====  ===========================================

Input stream
------------

Every beat is one complex sample time of all eight channels, 16-bit I and Q
per channel, as the beamformer delivers them. A beat carries no mode, so a
stream of real-mode beats (two real samples per channel) cannot be told from
a complex one. The engine takes complex-mode beats only, and real-mode input
is not supported. TREADY never falls outside reset, so beats are never
stalled. The framing rules are those of the pulse-compression engine:

=====================================  ==========================================
Event                                  Outcome
=====================================  ==========================================
TUSER beat, nothing open               PRI starts. Sequence number increments
TUSER beat while a PRI is open         Open PRI closed as if TLAST had come,
                                       FRAMING counted, new PRI starts
Beat outside a PRI without TUSER       Discarded, FRAMING counted
TUSER and TLAST on one beat            PRI of one beat
PRI start with no active set           PRI dropped, CNT_INACT counts one per
                                       enabled channel of the shadow set
PRI start with no free record bank     PRI dropped, CNT_OVERRUN counts one per
                                       enabled channel of the set it would take
=====================================  ==========================================

A dropped PRI still uses its sequence number, so the consumer sees a gap. The
beat at time t of a PRI (t = 0 for the TUSER beat) is sample t. n_rec is the
number of beats of the PRI, counted up to 8,191. The engine keeps the samples
R0 − (N−1) <= t < R0 + L + 2(N−1) of every enabled channel and treats every
sample with t < M or t >= n_rec as zero.

A PRI start is accepted when a set is active or pending and the next record
bank is free. The two banks are taken in turn, so a PRI is dropped as an
overrun when the bank after the last accepted one is still busy, even if the
other bank is free. A dropped PRI counts once for every channel enabled in the
set it would have taken. When no set is active or pending, that is the
channel mask of the shadow registers (SH_CHMASK). A bank is busy in STATUS from
the acceptance of its PRI until every record of that PRI has been computed.

With the beat that causes an event taken in cycle t (TVALID and TREADY high),
the timing is:

==========================================  ====================================
Event                                       Cycle
==========================================  ====================================
PRI start, acceptance and the set taken     t + 1, which takes the set pending
                                            or active in that cycle
PRI_SEQ increments                          Edge t + 1, read from cycle t + 2
DROP_OVERRUN, DROP_INACTIVE and FRAMING     Bit set and counter counted at edge
                                            t + 2, seen from cycle t + 3
==========================================  ====================================

The beat behind a drop is the TUSER beat. For FRAMING it is the TUSER beat
that cuts an open PRI or the beat outside a PRI. A beat in the first cycle
after reset is taken and framed like any other.

Each record bank holds 1,120 words, one per sample time, with all eight
channels of a beat in one word as it arrived on TDATA. The sample at time t of
an accepted PRI is held at word t − R0 + N − 1, and only the times
R0 − (N−1) <= t < R0 + L + 2(N−1) are written, which is at most L + 3(N−1) =
1,117 words. A beat with t < M is written as zero. Words for times the PRI did
not reach (t >= n_rec) keep whatever an earlier PRI left there, and the
engine reads them as zero. For example, N = 8, R0 = 3, L = 10 and M = 2 give
words 4 to 30 for t = 0 to 26, with words 4 and 5 zero and words 0 to 3
untouched.

Output stream
-------------

Each beat is one range cell of one record, with standard AXI4-Stream valid
and ready. TDATA, TUSER and TLAST hold while TVALID is high and TREADY low,
and TLAST is low whenever TVALID is low. Records leave in acceptance order, by
PRI and then by increasing channel number among the PRI's enabled channels.
A record has L beats, the cells R0 .. R0 + L − 1 in increasing order, and ends
with TLAST. The saturation flag of a beat is set when I or Q was clamped.

Beats leave from a 32-entry output FIFO, and TVALID comes straight from a
register. Without backpressure a final estimate leaves four cycles after
it reaches egress, and the stream carries at most one beat per cycle. The
beats of a record are not contiguous: with K >= 1 they leave in groups of
up to 32, one group per solver batch, and with K = 0 at the matched
filter's rate of eight cells every max(N, 8) cycles, so TVALID can fall
inside a record. When TREADY is held low, the FIFO fills first, then the
32-entry output queue of the update unit, then the solver and the FIR
engine stop.

Backpressure never loses data. A held TREADY holds the engine's processing,
so a PRI whose record bank is still busy at the next PRI start is dropped and
counted at the input, never cut or mixed.

Registers
---------

All registers are 32 bits at the byte offsets below. Unlisted bits read as
zero. Writes need PSTRB = 4'b1111. An access to an unmapped offset, a write
to a read-only register, a write with partial strobes and a CMD value other
than 1 or 2 complete with PSLVERR, change nothing, count in CNT_REFUSED and
raise REFUSED_WRITE. A refused commit also completes with PSLVERR, and is
reported through CAUSE, CNT_COMMIT_REF and COMMIT_REFUSED only. Counters are
16 bits and stop at 65,535. A read has no side effect, except that a refused
read counts like any refused access. A normal access has
exactly one wait state: PREADY is low in the first access cycle and high in
the second, and a write takes effect at the end of that second cycle.

======  ==============  ====  ==================================================
Offset  Name            Acc.  Fields
======  ==============  ====  ==================================================
0x000   ID              RO    0x4642_4B02
0x004   CMD             WO    0 COMMIT, 1 ABORT. Exactly one bit must be set.
                              Reads as zero
0x008   STATUS          RO    0 active set valid, 1 commit pending, 2 record
                              bank 0 busy, 3 record bank 1 busy, 4 processing
0x00C   IRQ_STATUS      W1C   One bit per cause, below
0x010   IRQ_ENABLE      RW    Same layout
0x014   CAUSE           RO    3..0 cause of the last refused commit. An
                              accepted commit leaves it unchanged
0x018   NEED            RO    23..0 compute need of the last commit that ran
                              its budget check, in cycles
0x020   SH_N            RW    5..0 N, taps of the waveform
0x024   SH_K            RW    1..0 K, adaptive stages
0x028   SH_MODE         RW    0 α = 1/2 (else 1), 1 GC
0x02C   SH_SIGMA2       RW    31..0 σ² as a word of the format at F = 24
                              (sign, 8-bit exponent, 23 fraction bits). A
                              wider format appends zero fraction bits
0x030   SH_R0           RW    11..0 R0, first cell of the window
0x034   SH_L            RW    10..0 L, cells of the window
0x038   SH_M            RW    11..0 M, blanked samples
0x03C   SH_CHMASK       RW    7..0 enabled channels
0x040   SH_PRI_CYC      RW    23..0 PRI_CYCLES, the shortest PRI in clocks
0x060   ACT_N .. ...    RO    Active set, at SH offset + 0x40 (0x060 ACT_N
                              to 0x080 ACT_PRI_CYC)
0x090   ES_LO           RO    E_s of the active set, bits 31..0
0x094   ES_HI           RO    4..0 E_s of the active set, bits 36..32
0x098   INV_ES          RO    1/E_s of the active set, as SH_SIGMA2. A wider
                              format reads its leading 32 bits
0x09C   SQRT_ES         RO    sqrt(E_s) of the active set, as INV_ES
0x0A0   CNT_OVERRUN     RO    Records dropped for lack of a record bank
0x0A4   CNT_INACT       RO    Records dropped with no active set
0x0A8   CNT_FRAMING     RO    Framing errors
0x0AC   CNT_SAT         RO    Saturated output beats
0x0B0   CNT_REFUSED     RO    Refused register accesses
0x0B4   CNT_COMMIT_REF  RO    Refused commits
0x0B8   CNT_RECORDS     RO    Records that have left
0x0BC   CNT_CLAMP       RO    PIVOT_CLAMP count of the specification
0x0C0   CNT_FPSAT       RO    FP_SATURATED count of the specification
0x0C4   PRI_SEQ         RO    15..0 sequence number of the next PRI
0x100   SH_TAP0         RW    Tap s[i] at 0x100 + 4i, i = 0 .. 31: 15..0 I,
                              31..16 Q, two's complement
0x180   ACT_TAP0        RO    Active taps at 0x180 + 4i
======  ==============  ====  ==================================================

Interrupt causes
~~~~~~~~~~~~~~~~

===  ==============  ===========================================================
Bit  Name            Set when
===  ==============  ===========================================================
0    DROP_OVERRUN    A PRI is dropped for lack of a record bank
1    DROP_INACTIVE   A PRI is dropped with no active set
2    FRAMING         A framing error is counted
3    SATURATION      An output beat saturates
4    REFUSED_WRITE   A register access is refused
5    COMMIT_REFUSED  A COMMIT is refused
6    SWAP_DONE       A pending set became active at a PRI start
7    PIVOT_CLAMP     CNT_CLAMP counts
8    FP_SATURATED    CNT_FPSAT counts
===  ==============  ===========================================================

A bit is set at the end of the cycle of its event, so IRQ_STATUS and
``irq_o`` show it from the next cycle. It is cleared by writing one, and an
event in the same cycle as the clear wins. ``irq_o = |(IRQ_STATUS &
IRQ_ENABLE)``, with no further delay.

Commands
~~~~~~~~

COMMIT derives E_s, 1/E_s and sqrt(E_s) from the shadow taps, runs the checks
of the shadow set and, if they pass, makes the shadow set (registers, taps
and derived values) the pending set. PREADY stays low until the checks are
done. A refused commit completes with PSLVERR and latches its cause. When
several checks fail, CAUSE reports the first in this order:

=====  ===========  =============================================================
Cause  Name         Refused when
=====  ===========  =============================================================
0      none
1      PENDING      A commit is already pending
2      RANGE        N outside 4 .. 32, L outside 1 .. 1,024, or R0 + L > 4,096
3      MASK         No channel enabled
4      SIGMA2       σ² outside 2^−16 .. 2^40, or negative
5      ZERO_ENERGY  E_s = 0 over the first N taps
6      BUDGET       The compute need exceeds PRI_CYCLES
=====  ===========  =============================================================

The compute need is defined in the specification, section Compute budget.
ABORT discards a pending set, so PRI starts keep taking the active set. ABORT
with nothing pending completes without error and does nothing. Both commands
complete within the bound given under Command timing.

A PRI start takes the pending set, if there is one, and makes it active
(SWAP_DONE), and then copies the active set into the record bank it is given.
Every unit that works on the PRI reads that copy, so a commit during
processing never reaches a PRI already accepted.

Where requests meet
~~~~~~~~~~~~~~~~~~~

====================================  ==========================================
Requests                              Outcome
====================================  ==========================================
COMMIT while a commit is pending      Refused, PENDING
COMMIT during processing              Runs at once. The new set reaches only
                                      PRIs that start after it completes
Shadow register write after COMMIT    Affects only the next COMMIT
ABORT while COMMIT runs               Cannot happen: APB carries one access at a
                                      time and COMMIT holds PREADY low
COMMIT that shortens PRI_CYCLES       The last PRI of the old set can still hold
                                      its bank when the second PRI of the new
                                      set starts, which is then dropped and
                                      counted as an overrun
====================================  ==========================================

Command timing
~~~~~~~~~~~~~~

Cycles of a CMD write are counted from its first access cycle, cycle 1, the
cycle after the setup phase. ABORT completes like any other write, with
PREADY high in cycle 2, and the pending set is gone from the end of that
cycle.

COMMIT pulses the derivation and the budget request in cycle 2. The
derivation walks M taps, where M is N limited to 32 (and M = 1 when N = 0),
and its results are ready in cycle M + 27. The checks are evaluated in the
cycle after both the derivation and the budget calculator have answered, and
PREADY is high in the cycle after that. When the budget answer arrives in
cycle B_c, COMMIT completes in cycle

``T_commit = max(M + 29, B_c + 2)``.

The budget calculator must answer within 26 cycles of its request (B_c <= 28)
for the bound to depend on N alone. COMMIT then completes in exactly cycle
M + 29, which is cycle 33 at N = 4 and cycle 61 at N = 32. At N = 32,
PREADY is thus low for 60 cycles.

The outcome takes effect at the end of cycle T_commit: the pending set is
loaded, or CAUSE, CNT_COMMIT_REF and COMMIT_REFUSED are updated. NEED is
written when every check before BUDGET passed, that is when the commit is
accepted or refused with BUDGET, and keeps its value otherwise. The PENDING check looks at
the pending set in cycle T_commit − 1, so a swap in that cycle or later
does not lift it.

Register and event timing
~~~~~~~~~~~~~~~~~~~~~~~~~

A read returns the values that the registers hold in its first access
cycle. A write, an ABORT and the outcome of a COMMIT take effect at the end
of the completion cycle, so a read whose first access cycle follows it sees
the new value.

An event in cycle t (a PRI start that swaps, a counted input event, a
refused access or commit in its completion cycle) updates its counter and
sets its IRQ_STATUS bit at the end of cycle t. Both are visible from cycle
t + 1, and so is ``irq_o``. Counters add the whole increment of a cycle,
for example eight for a PRI dropped with all eight channels enabled, or up
to three FP_SATURATED counts in one cycle (two from the update unit and one
from the FIR engine), and stop at 65,535. An output beat taken in cycle t
that saturates or ends a record counts in CNT_SAT or CNT_RECORDS, and sets
SATURATION, at the end of cycle t + 1, so both show from cycle t + 2.
STATUS bit 4 is set from the cycle after a closed bank is taken for
processing and clear from the cycle after that bank is released. The bank
is released after the update unit reports the PRI's last job done: the last
batch of stage K of the last channel, or with K = 0 the last channel's
matched filter, whose last N − 1 positions lie past the window. STATUS can
therefore show the bank busy for a while after the last output beat, and a
testbench must poll for it. A record
bank shows busy in STATUS from the cycle after its PRI is accepted until the
cycle after its release, and a PRI start decided in a cycle in which both
banks are busy is dropped.

A PRI start in cycle t with a pending set makes it active at the end of that
cycle. STATUS (bits 0 and 1), the ACT registers, ES_LO, ES_HI, INV_ES,
SQRT_ES and the ACT_TAP words show the new set from cycle t + 1, together
with SWAP_DONE. Where a PRI start meets a command in one cycle, the order is
as follows:

=========================================  =====================================
Same cycle                                 Outcome
=========================================  =====================================
PRI start and completion of an accepted    The PRI takes the previous set. The
COMMIT                                     new set is pending from the next cycle
PRI start and completion of ABORT          The PRI takes the pending set and
                                           makes it active. ABORT finds nothing
                                           to discard
=========================================  =====================================

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer and then a one-flop stage inside every unit, so every unit
leaves reset on the third rising edge of ``clk_i`` after ``rst_ni`` rises,
all in the same cycle. During reset and until then:

================================  ==============================================
Port                              During reset
================================  ==============================================
s_axis_tready_o                   Low
m_axis_tvalid_o, m_axis_tlast_o   Low, a record cut by reset ends without TLAST
pready_o, pslverr_o               Low
irq_o                             Low
================================  ==============================================

The first cycle after the release accepts a transfer on every port. An APB
access whose PSEL and PENABLE were held through the release takes that cycle
as its setup phase and then runs as a new access, so a COMMIT held through
reset runs on the reset shadow set and is refused with RANGE. Reset
clears the active and pending sets (so PRIs are dropped as inactive until a
COMMIT), both record banks, every counter, the PRI sequence number,
IRQ_STATUS and IRQ_ENABLE, and empties the output FIFO. The shadow registers
and taps reset to zero. The stream consumer must be reset with the engine, or
drop a record that ends without TLAST.
