Flameback-DPC interface
=======================

The engine has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Everything a host or a neighbouring block sees is on the five
interfaces below. The arithmetic behind the output values is defined in
*Flameback-DPC specification* (doc/specification.rst).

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
m_axis_tlast_o         out     1      Last bin of a record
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
s_axi_aw*              in/out         AWID (4), AWADDR (32), AWLEN (8), AWSIZE
                                      (3), AWBURST (2), AWVALID, AWREADY
s_axi_w*               in/out         WDATA (64), WSTRB (8), WLAST, WVALID,
                                      WREADY
s_axi_b*               in/out         BID (4), BRESP (2), BVALID, BREADY
irq_o                  out     1      High while any enabled status bit is set
=====================  ======  =====  ===========================================

Input stream
------------

Every beat is one complex sample time for all eight channels, accepted in any
cycle with TVALID high once the block is out of reset. TREADY never falls
outside reset, so beats that cannot be stored are discarded and counted, not
stalled.

=====================================  =========================================
Event                                  Outcome
=====================================  =========================================
TUSER beat, nothing open               PRI starts. Sequence number increments
TUSER beat while a PRI is open         Open PRI closed as if TLAST had come,
                                       FRAMING counted, new PRI starts
Beat outside a PRI without TUSER       Discarded, FRAMING counted
TUSER and TLAST on one beat            PRI of one beat
PRI start with nothing active          PRI dropped, DROP_INACTIVE counted
PRI start with no free record bank     PRI dropped, DROP_OVERRUN counted
Beats of a PRI past N_rec              Discarded, not counted
PRI closed after R < N_rec beats       Record padded with zeros, SHORT counted
=====================================  =========================================

A dropped PRI counts no SHORT_PRI. It still uses its sequence number, so the
consumer sees a gap.

Output stream
-------------

Each beat is one range bin of one record, with standard AXI4-Stream valid and
ready. TDATA, TUSER and TLAST hold while TVALID is high and TREADY low.
TLAST is low whenever TVALID is low, while TDATA and TUSER are undefined then.
Records leave in acceptance order, by PRI and then by increasing channel
number among the enabled channels, and each record's bins leave in increasing
range. Every record ends with TLAST. The MF window gives U·(N_rec − M) beats,
the ZMF window U·N_rec. Backpressure never loses data: the inverse transform
stalls with egress, and a PRI that then finds no free record bank is dropped
and counted at the input.

Registers
---------

All registers are 32 bits at the byte offsets below. Unlisted bits read as
zero. Writes need PSTRB = 4'b1111. An access to an unmapped offset (read or
write), a write to a read-only register, a write with partial strobes, a CMD
value other than 1, 2 or 4, and a slot field write while the shadow slot is
not FREE all complete with PSLVERR, change nothing, count in CNT_REFUSED and
raise REFUSED_WRITE. A refused commit also completes with PSLVERR but is
reported through CAUSE and COMMIT_REFUSED only. Counters are 16 bits and stop
at 65,535. Reads have no side effects except the capture of NOISE_LO. A normal
access has exactly one wait state: PREADY is low in the first access cycle and
high in the second, and a write takes effect at the end of that second cycle.

======  ===========  ====  =====================================================
Offset  Name         Acc.  Fields
======  ===========  ====  =====================================================
0x000   ID           RO    0x4642_4B01
0x004   CMD          WO    0 REG_COMMIT, 1 WAVE_COMMIT, 2 ABORT. Exactly one
                           bit must be set. Reads as zero
0x008   STATUS       RO    0 active valid, 1 commit pending, 2 active slot,
                           5..3 slot 0 state, 8..6 slot 1 state, 9 shadow slot
0x00C   IRQ_STATUS   W1C   One bit per cause, below
0x010   IRQ_ENABLE   RW    Same layout
0x014   CAUSE        RO    3..0 cause of the last refused or failed commit
0x020   SH_M         RW    11..0 M, blanked samples
0x024   SH_NREC      RW    12..0 N_rec, kept samples per PRI
0x028   SH_MODE      RW    0 real mode, 1 ZMF window
0x02C   SH_CHMASK    RW    7..0 enabled channels
0x030   SH_GATE_ST   RW    14..0 noise gate start, in output bins
0x034   SH_GATE_LEN  RW    14..0 noise gate length, in output bins
0x038   SH_PRI_CYC   RW    23..0 PRI_CYCLES, the shortest PRI in clocks
0x040   SH_NFFT      RW    3..0 log2 N_fft. Refused unless the shadow slot is
                           FREE
0x044   SH_U         RW    1..0 log2 U. Same rule
0x048   SH_LU        RW    14..0 L_u, replica samples. Same rule
0x060   ACT_M        RO    Active set, as SH_M
0x064   ACT_NREC     RO    Active set, as SH_NREC
0x068   ACT_MODE     RO    Active set, as SH_MODE
0x06C   ACT_CHMASK   RO    Active set, as SH_CHMASK
0x070   ACT_WAVE     RO    3..0 log2 N_fft, 5..4 log2 U, 20..6 L_u of the
                           active slot. Zero while no slot is active
0x080   SLOT0_EU_LO  RO    E_u of slot 0, bits 31..0
0x084   SLOT0_EU_HI  RO    E_u of slot 0, bits 45..32
0x088   SLOT0_G      RO    17..0 gm, 26..18 eg (signed)
0x090   SLOT1_EU_LO  RO    As slot 0
0x094   SLOT1_EU_HI  RO
0x098   SLOT1_G      RO
0x0A0   CNT_OVERRUN  RO    PRIs dropped for lack of a record bank
0x0A4   CNT_INACT    RO    PRIs dropped with nothing active
0x0A8   CNT_FRAMING  RO    Framing errors
0x0AC   CNT_SHORT    RO    Short PRIs
0x0B0   CNT_SAT      RO    Saturated output bins
0x0B4   CNT_REFUSED  RO    Refused register writes and table bursts
0x0B8   CNT_WLAST    RO    Table bursts with WLAST out of step
0x0BC   CNT_RECORDS  RO    Records completed at egress
0x0C0   PRI_SEQ      RO    15..0 sequence number of the next PRI
0x100   NOISE_LO     RO    Channel c at 0x100 + 16c: noise sum bits 31..0.
                           Reading it captures the channel's other three
                           words, from the same estimate (see below)
0x104   NOISE_MID    RO    Noise sum bits 63..32, as captured
0x108   NOISE_HI     RO    13..0 noise sum bits 77..64, as captured
0x10C   NOISE_CNT    RO    14..0 bins in the sum, as captured
======  ===========  ====  =====================================================

A NOISE_LO read returns and captures the estimate held at the start of its
first access cycle. An estimate of the same channel published in that cycle
is seen by the next NOISE_LO read, so the four words of one capture always
come from one estimate.

Slot states in STATUS are 0 FREE, 1 COMPUTING, 2 READY, 3 ACTIVE and
4 RETIRED. CAUSE values are 0 none, 1 PENDING, 2 RANGE, 3 FILL, 4 MASK,
5 BUDGET, 6 NOT_LOADED, 7 SLOT_BUSY, 8 ZERO_ENERGY, 9 GAIN_LEN and
10 NO_ACTIVE.

Interrupt causes
~~~~~~~~~~~~~~~~

===  ==============  ===========================================================
Bit  Name            Set when
===  ==============  ===========================================================
0    DROP_OVERRUN    A PRI is dropped for lack of a record bank
1    DROP_INACTIVE   A PRI is dropped with nothing active
2    FRAMING         A framing error is counted
3    SHORT_PRI       A short PRI is counted
4    SATURATION      An output bin saturates
5    REFUSED_WRITE   A register write or a table burst is refused
6    WLAST           A table burst has WLAST out of step with AWLEN
7    COMMIT_REFUSED  A COMMIT is refused, or a computation ends with ZERO_ENERGY
8    SWAP_DONE       A pending set (and slot) became active at a PRI start
9    SHADOW_READY    A waveform computation finished and its slot is READY
10   NOISE_READY     A record published its noise estimate
===  ==============  ===========================================================

A bit is set at the end of the cycle of its event, so IRQ_STATUS and
``irq_o`` show it from the next cycle. It is cleared by writing one, and an
event in the same cycle as the clear wins. ``irq_o = |(IRQ_STATUS &
IRQ_ENABLE)``, with no further delay.

For the four input stream causes (DROP_OVERRUN, DROP_INACTIVE, FRAMING and
SHORT_PRI) the cycle of the event is two cycles after the beat that causes
it. That beat is the TUSER beat for a drop, the TUSER beat that cuts an open
PRI or the beat outside a PRI for FRAMING, and the beat that closes the PRI
(its TLAST beat, or the next TUSER beat) for SHORT_PRI. With that beat in
cycle t, the bit is set and the counter counts at edge t + 2, so IRQ_STATUS,
``irq_o`` and the counter show it from cycle t + 3. A register read returns
the value held in its first access cycle, so a read whose PREADY is high in
cycle t + 4 or later sees the event, and one that completes in cycle t + 3 or
earlier does not. A TUSER beat that closes an open short PRI and is itself a
one-beat short PRI counts its second SHORT_PRI at edge t + 3.

Commands
~~~~~~~~

A write to CMD is an access that can take several cycles. With no table burst
outstanding, PREADY is high in access cycle 12 of a COMMIT and in access cycle
3 of an ABORT, which takes effect at the edge before its completion, as a
commit does. For a commit, PREADY stays low until every table burst already
accepted has had its B response, and AWREADY stays low meanwhile so that no
new burst starts. The checks of *Flameback-DPC specification*, section
Configuration, then run on the shadow set, with N_fft, U and L_u taken from
the shadow slot fields for a waveform commit and from the active slot for a
register commit. A refused commit completes with PSLVERR and latches its
cause. When several checks fail, CAUSE reports the first in this order:
PENDING, then NO_ACTIVE (register commit) or SLOT_BUSY (waveform commit),
RANGE, FILL, MASK, BUDGET, NOT_LOADED, GAIN_LEN. ABORT leaves CAUSE unchanged,
and with nothing pending it completes without error and does nothing.

Where requests meet
~~~~~~~~~~~~~~~~~~~

+--------------------------------------+--------------------------------------------+
| Requests                             | Outcome                                    |
+======================================+============================================+
| COMMIT while a commit is pending     | Refused, PENDING                           |
+--------------------------------------+--------------------------------------------+
| COMMIT while a table burst runs      | Waits for the burst's B response, then     |
|                                      | runs its checks                            |
+--------------------------------------+--------------------------------------------+
| Table burst while COMMIT waits       | AWREADY low until the COMMIT completes     |
+--------------------------------------+--------------------------------------------+
| Table burst to a slot not FREE       | Refused whole at AW, SLVERR, W beats taken |
|                                      | and discarded                              |
+--------------------------------------+--------------------------------------------+
| Waveform commit without the replica  | Refused, NOT_LOADED                        |
| loaded up to L_u                     |                                            |
+--------------------------------------+--------------------------------------------+
| SH_NFFT, SH_U, SH_LU write while the | Refused with PSLVERR, counted              |
| shadow slot is not FREE              |                                            |
+--------------------------------------+--------------------------------------------+
| Shadow register write after COMMIT   | Affects only the next COMMIT               |
+--------------------------------------+--------------------------------------------+
| PRI start with a READY slot          | Slot ACTIVE, pending set active, old slot  |
|                                      | RETIRED, SWAP_DONE. The PRI uses the new   |
|                                      | set                                        |
+--------------------------------------+--------------------------------------------+
| Register commit completing in cycle  | The PRI runs on the new set when           |
| c and a PRI start with its TUSER     | t >= c − 1, on the previous set when       |
| beat in cycle t                      | t <= c − 2                                 |
+--------------------------------------+--------------------------------------------+
| ABORT during a waveform frame        | Slot stays COMPUTING until the frame has   |
|                                      | left the inverse, write-back suppressed,   |
|                                      | then FREE                                  |
+--------------------------------------+--------------------------------------------+
| Record of a RETIRED slot in flight   | Finishes with its own configuration. The   |
|                                      | slot is FREE after the last such record    |
+--------------------------------------+--------------------------------------------+
| ABORT completing in cycle t + 1 or   | The ABORT cancels the pending set, the PRI |
| earlier, TUSER beat in cycle t       | runs on the old one                        |
+--------------------------------------+--------------------------------------------+
| ABORT completing in t + 2 or later   | The swap is made, the ABORT does nothing   |
+--------------------------------------+--------------------------------------------+
| ABORT as a computation ends          | The slot returns to FREE                   |
+--------------------------------------+--------------------------------------------+

Swap and status timing
~~~~~~~~~~~~~~~~~~~~~~

Here cycle n is the clock period that ends with rising edge n of ``clk_i``. A
transfer in cycle n has its valid and ready high at edge n, and an output in
cycle n is its value at edge n. Take cycle R as the first cycle in which
``irq_o`` shows SHADOW_READY for a slot that has just become READY (with
SHADOW_READY enabled and no other enabled bit set). The slot is READY in
STATUS from the same edge that sets the bit.

A PRI whose TUSER beat is in cycle t makes the pending set and the READY slot
active when t >= R − 1, and runs on the old active set when t <= R − 2. The
beat one cycle before ``irq_o`` rises therefore already switches. For
example, with ``irq_o`` first high in cycle 1,000, a TUSER beat in cycle 998
uses the old slot and one in cycle 999 the new slot.

A PRI start with its TUSER beat in cycle t changes STATUS (ACTIVE_SLOT, both
slot states and PENDING), PRI_SEQ and the ACT_* registers at edge t + 1, and SWAP_DONE shows in
IRQ_STATUS and ``irq_o`` from cycle t + 2. A STATUS read returns the state
that held during its first access cycle, so a read whose PREADY is high in
cycle t + 3 or later shows the start, and one that completes in cycle t + 2 or
earlier shows the state from before it. In the same way a read that completes
in cycle R shows the slot still COMPUTING, and one that completes in cycle
R + 1 or later shows it READY.

A table burst that ends in cycle w with a refused response or a WLAST out of
step (its last W beat, or the beat that breaks the step) sets REFUSED_WRITE or
WLAST and counts at edge w + 1, which is no later than the edge of its B
handshake. Every refused register access (the cases under Registers) is
decided in its first access cycle and sets REFUSED_WRITE and counts at the
edge that completes the access. A write of SH_NFFT, SH_U or SH_LU is thus
refused when the shadow slot is not FREE in its first access cycle.

A refused commit sets COMMIT_REFUSED and CAUSE at the edge before the one that
completes its CMD access, so IRQ_STATUS and ``irq_o`` already show them in
the cycle in which PREADY is high. An accepted commit takes effect at the
same edge: the set becomes pending and, for a waveform commit, the shadow
slot turns COMPUTING. AWREADY can rise again in the cycle in which PREADY is
high, so a table burst whose AW is taken then already sees the slot
COMPUTING and is refused. The checks sample the slot states in one cycle of
the access after the last B response, so a slot that turns FREE during the
access (a RETIRED slot whose last record leaves) may be seen in either
state.

CNT_RECORDS counts a record once its whole inverse frame of U·N_fft words has
passed egress, which is up to U·(N_fft − N_rec) cycles after the record's last
output beat without backpressure.

The slot that a swap retires is RETIRED from edge t + 1. It turns FREE at the
edge after the first cycle that finds it RETIRED with no record in flight. If
none of its records is in flight at the swap, it is FREE from edge t + 2, so a
read that completes in cycle t + 3 shows it RETIRED and one that completes in
cycle t + 4 or later shows it FREE. Otherwise it is FREE from the edge after
the one at which its last record's frame leaves egress (the record's
``rec_done``).

Table port
----------

The table port writes the shadow slot's replica and gain table. AWADDR bit 16
selects the table (0 replica, 1 gain) and bits 15..0 are the byte offset.
Bits 31..17 must be zero.

==========  =========================  =======================================
Table       Beat layout                Size
==========  =========================  =======================================
Replica     Sample 2b in bits 31..0,   16,384 samples, 65,536 bytes
            sample 2b+1 in 63..32,
            I low and Q high, 16 bits
Gain        Entry 4b+e in bits         8,192 entries, 16,384 bytes
            16e+15 .. 16e
==========  =========================  =======================================

A burst is accepted or refused whole when its AW is taken. It is refused when
the shadow slot is not FREE, an address bit above 16 is set, AWSIZE is not 3,
AWBURST is not INCR, AWADDR is not a multiple of 8 or the burst runs past the
table's end. A refused burst still takes its W beats, through the beat with
WLAST, and ends with SLVERR. W beats are taken only after their AW, and bursts
complete in order with one B response each, BID equal to AWID.

A beat with partial strobes is not written and the burst ends with SLVERR.
A WLAST early against AWLEN ends the burst at that beat. A missing WLAST on
beat AWLEN discards that beat and every beat through the next WLAST. Either
way the beat that shows the error is not written, the burst ends with SLVERR,
and when the burst had been accepted both loaded lengths of the slot are
cleared. WLAST is checked on refused bursts too.

Every burst that ends with SLVERR, whatever the reason, counts once in
CNT_REFUSED and raises REFUSED_WRITE. A WLAST fault also counts in CNT_WLAST
and raises WLAST. The table port takes one burst at a time. A written replica
beat occupies it for two cycles and a written gain beat for four. A beat that
is not written (refused burst, partial strobes, after a WLAST fault) is taken
in one cycle.

Each table of the slot has a loaded length in entries. It is cleared when the
slot becomes FREE, and a burst that ends with OKAY and starts at or below it
extends it to the burst's end. A burst with a partial-strobe beat leaves both
loaded lengths unchanged.

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer and then a one-flop stage inside every unit, so every unit
leaves reset on the third rising edge of ``clk_i`` after ``rst_ni`` rises.
The reset latency is therefore three cycles, and all units leave reset in the
same cycle. During reset and until then:

================================  ==============================================
Port                              During reset
================================  ==============================================
s_axis_tready_o                   Low
m_axis_tvalid_o, m_axis_tlast_o   Low, a record cut by reset ends without TLAST
pready_o, pslverr_o               Low
s_axi_awready_o, s_axi_wready_o   Low
s_axi_bvalid_o                    Low, a burst cut by reset gets no B response
irq_o                             Low
================================  ==============================================

The first cycle after the release accepts a transfer on every
port. An APB access takes that cycle as its setup phase, even when the master
held PSEL and PENABLE through the release, and then has the normal wait state,
so such an access completes in the third cycle after the release. Reset
clears both slots to FREE, the active and pending sets, every
counter, the PRI sequence number, the noise estimates, IRQ_STATUS and
IRQ_ENABLE. The shadow
registers reset to zero. The table master and the stream consumer must be
reset with the block or drained before ``rst_ni`` is asserted, because W beats
left from a cut burst would otherwise be taken as the data of the next burst.
