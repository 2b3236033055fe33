Flameback-DPC microarchitecture
===============================

This document describes how the units of fbk_top talk to each other. Types
come from fbk_pkg. Datapath registers and RAM contents are not reset.

Reset
-----

The top synchronizes ``rst_ni`` in two flops, and every unit passes the
result through one more flop of its own (``u_rst_stage``, a
``fbk_rst_sync`` with ``RST_UNIT_STAGES`` stages) before it reaches the unit's
control registers. Every unit has the same stage depth, so all of them leave
reset in the same cycle, and each unit's reset tree starts from a flop inside
the unit. A unit's ``rst_ni`` port is therefore a synchronous input, and the
unit layouts time recovery and removal from it. The RAM wrapper resets its
enables and read flags, but not its addresses or data. The other registers
without a reset hold data, or tags that travel beside a valid flag that is
reset and are read only with it. This was checked by reading the list of
registers without a reset, not by a tool.

Stall domain
------------

The spectral multiplier, the inverse transform, the front of egress and the
waveform unit's write-back form one stall domain. In a cycle with ``adv`` low
nothing in the domain changes: no register loads, no RAM read or write is
issued, and RAM outputs hold their last read data. A word at the inverse
output is transferred in a cycle where both its valid and ``adv`` are high.

``adv`` is distributed as a tree with a root and one level of leaves
(``ADV_TREE_DEPTH`` = 1 in ``fbk_pkg``). Egress computes it from its FIFO
level into the root register ``adv_root_q`` and drives ``adv_o`` from it.
Every unit of the domain registers ``adv_i`` once into a leaf and uses only
the leaf inside, so every enable in the domain sees the root's value exactly
one cycle later. Where a leaf would drive several hundred enables it is a set
of equal flops, one per group of loads. Synthesis would merge them into one
flop again, so they carry the ``keep`` attribute, and an assertion
(``a_adv_leaves_agree``) checks that the copies agree.

===============  ======  ==========================================================
Unit             Leaves  Loads of each leaf
===============  ======  ==========================================================
``fbk_specmul``  7       streamer, arbiter and tags; the two planners; read catch
                         and stages A1, A2; complex product; gain product, real
                         part; gain product, imaginary part; stages P1, P2 and the
                         output
``fbk_inv``      60      input registers and header FIFO; output registers; the
                         registers of every SDF stage, every delay line, every
                         twiddle unit and every multiplier of a twiddle unit
``fbk_wave``     1       write-back of the waveform frame (a few dozen flops and
                         the slot RAM requests)
``fbk_egress``   2       input data register; the rest of the front and the gain
                         read
===============  ======  ==========================================================

The egress FIFO (128 words) must take every word that is still on its way
when ``adv`` drops. The root for cycle c + 1 is set from the FIFO level of
cycle c, and the leaves pass it on in cycle c + 2. The level grows by at most
one word a cycle, so a word taken in cycle c + 2 finds at most level(c) + 2
words in the FIFO, and it and the ``PIPE_STAGES`` words ahead of it in the
egress pipeline must still fit. The root is therefore high only while

    level + IN_FLIGHT <= 128, with IN_FLIGHT = PIPE_STAGES + 2 + ADV_TREE_DEPTH,

where the 2 stands for the word taken in the cycle itself and the root
register. With the ten-stage egress pipeline IN_FLIGHT is 13, and ``adv``
stays high up to a level of 115. A deeper tree only raises
``ADV_TREE_DEPTH``. The assertion ``a_headroom`` checks in every cycle with
the egress leaf high that level + ``PIPE_STAGES`` + 1 <= 128, and
``a_fifo_no_overflow`` checks every push.

The multiplier's read catch is the one part of the domain that does not
follow ``adv``. The replica read returns three cycles after its enable and the
spectrum read two, whatever ``adv`` does in between. The multiplier delays the
spectrum word by one cycle, catches both in a three-entry buffer and takes
them out at the third ``adv`` cycle after the read (stage ``ST_RAM``). A word
leaves at its third ``adv`` cycle, so at most the words of the last three
reads can have returned and not yet left, and three entries are enough. While
``adv`` stays high the buffer is empty and the returning word bypasses it.

The ingress framer, the record reader and the forward transform never stall.

RAM read ports between units
----------------------------

The spectrum buffer (forward transform), the replica RAM, the folded tables
and the gain tables (waveform unit) are read by other units through ports
with an enable, an address and, where needed, a slot or buffer select. Egress
issues its gain read together with taking a word from the inverse, so only on
``adv`` cycles.

=================  ==========================  ===================================
Port               Read data after the enable  Output
=================  ==========================  ===================================
Spectrum buffer    2 cycles                    hold register of the buffer
Folded tables      2 cycles                    output register of the waveform unit
Replica RAM        3 cycles                    output register of the waveform unit
Gain tables        3 cycles                    output register of the waveform unit
=================  ==========================  ===================================

Read data holds until the next read has returned. The replica and gain RAMs
register every request, reads and writes alike, next to each group of eight
macros (``GROUP_ROWS`` of the RAM wrapper), which keeps the wide address and
data nets off the macro pins. The waveform unit registers its slot select
with the request, a cycle later for the replica and gain RAMs, and loads the
output register when the read returns, one cycle after the macros deliver
it. The
spectrum buffer takes its read word into its hold register the cycle after
the read and drives the port from there. A port driven from a register
leaves the consumer the whole cycle for its own logic.

Egress takes the gain three cycles after its read, when the word has passed
the input register and two gain wait registers, so the pipeline from the
input register to the FIFO is ten stages (``PIPE_STAGES``). The waveform
unit's pre-pass and post-pass read the replica RAM inside the unit, without
the output register, so their reads return after two cycles and they hold
their pipeline tags one cycle longer than for a plain RAM.

Record stream, ingress to forward
---------------------------------

``fwd_ready`` is high when the forward transform can take a whole record
starting in this cycle. The reader starts a record only then, and streams it
contiguously: ``rd_valid`` is high for exactly N_fft cycles, ``rd_sof`` on the
first and ``rd_eof`` on the last, with ``rd_desc`` valid on the first beat.
The words come in ``brev_n`` order.

Each record bank is 16 macros deep, and the bank wrapper registers every
request next to each group of eight macro rows (``GROUP_ROWS``), writes and
reads alike. A write therefore lands a cycle after the beat's store decision
and a read returns two cycles after its enable. The reader's pipeline has
five stages: record position, bank address and read, read in flight, read
data, and the output register. The bank word arrives two cycles after the
read even when the pipeline stands with a first word waiting at the output,
so stage 3 or stage 4 catches it in the cycle it arrives. A bank is released
with its last read, and a write of the next PRI to that bank passes the same
request register a cycle or more later, so the read still sees the old data.

With the reader idle and ``fwd_ready`` high, ``rd_sof`` of a PRI's first
record is high 11 cycles after the cycle of its TLAST beat (or of the TUSER
beat that closes it) at the input. Four of these cycles go to closing the
bank and the input shift maximum, two to loading the record parameters and
five to the pipeline. Before the two-cycle bank read it was 10 cycles.

Spectrum hand-over, forward to multiplier
-----------------------------------------

``spec_valid`` is high while the oldest full spectrum buffer waits, with its
descriptor and statistics. The multiplier pulses ``spec_take`` when it starts
planning the frame (``spec_valid`` then shows the next buffer, if any), so up
to two buffers can be taken at once, and pulses ``spec_done`` when its last
read of a buffer has been issued. Buffers are taken and released in order, so
no buffer index crosses the interface, and the read port selects the oldest
taken buffer that is not done. ``idle_o`` of the forward transform is high
when its pipeline is empty and no buffer is full or taken. The top level only
checks it in an assertion, since the waveform frame no longer starts on an
idle engine.

The twiddle ROM of every SDF twiddle stage and of the split pass registers
its two table indexes itself, so the index logic in front of it is not
registered. The quarter-wave table is cut into parts of 512 entries, and each
part has its own copy of the low index bits. The first step looks up both
values in every part and registers them, and the second selects the part by
the high index bits, places the values by quadrant and registers the
twiddle. The ROM returns a twiddle three enabled cycles after its index,
which the latencies below already count.

The transforms' multipliers (``fbk_mul``) keep their latency of three
enabled cycles. The first stage holds the operands, with a copy of each for
every limb of the other operand, and ``keep`` stops synthesis from joining
these copies or the registers of two multipliers that share a twiddle. The
limbs are cut to near-equal widths, so a 29 × 20 product takes four limb
products of at most 16 × 11 bits in the second stage. The third stage
reduces the limb products to two words with carry-save adders and adds them
in two halves with a carry select. The twiddle unit adds its two products
and the rounding constant the same way. Both give the same bits as before.

An SDF stage from stage 2 on registers its butterfly selects (first or
second half, and the −j rotation) a cycle ahead, from the tag that its input
takes at the next enable and its own count. The stage or twiddle unit in
front provides that tag, which is the input of its output tag registers. The
selects are kept in one copy per group of loads, and an assertion checks them
against the selects computed from the current input. The stage latency does
not change.

The forward transform registers its folded table request (``fold_rd_en``,
``fold_rd_slot``, ``fold_rd_addr``) one cycle after the bin enters the
statistics, and the waveform unit registers the read data, so the entry
reaches the statistics three cycles after the bin. The statistics take it at
their truncation step, which keeps their latency and results unchanged.

The forward transform has a fixed latency: bin k of a record is written
4,144 + k cycles after ``rd_sof``, and ``spec_valid`` rises N_fft + 4,153
cycles after it in complex mode. A buffer is claimed when its record starts,
because the forward pipeline cannot stall. Each buffer is two banks of
2,048 words, bins below N_fft/2 in one and the rest in the other, so that the
split pass reads bins k and N_fft − k in one cycle. In real mode the buffer is
full only after the split pass, which reads a pair every second cycle and
writes both results back nine cycles later. Its two bins reach the
statistics 9 and 10 cycles after the read (``SPLIT_BIN_LATENCY``).

A complex record feeds the statistics as it lands, so the split must stay off
them meanwhile. Each buffer counts down from its claim, and ``complex_soon``
is high from 10 cycles before the first bin of a complex record lands
(``FWD_LAND_LATENCY`` after the claim) until its last bin has landed. While it
is high the split issues no reads: a pass that has not started waits, and one
under way pauses and resumes with the next pair. The real record is thus
delayed by up to the complex record's N_fft + 11 cycles, and only when the
complex record is read within about N_fft + 10 cycles (of the real record)
after the real record's read ends. For example, a 1,024-point complex record
read 48 cycles after a 1,024-point real record delays the real spectrum by
about 1,035 cycles. The statistics keep
their peak and L1 bounds per buffer, so the bins of the two records can
interleave in their pipeline, and each result names its buffer. Assertions
check that the two sources never meet and that the hold was up 10 cycles
before the first complex bin.

Inverse input and output
------------------------

A frame enters the inverse as 2^n' words on consecutive ``adv`` cycles, with
``inv_sof`` and ``inv_frame`` on the first word. Between frames the multiplier
presents bubbles (valid low). The inverse has a fixed latency in ``adv``
cycles, the same for every size, and presents each frame's words in natural
order with ``out_sof``, ``out_eof`` and ``out_frame`` (held for the whole
frame and changing only on ``adv`` cycles). The latency is 16,441 ``adv``
cycles from a frame's first word in to its first word out, for every size.
Frames with ``frame.wave`` set belong to the waveform unit, the others to
egress.

For a channel frame, ``frame.exp`` is the record exponent E. For the waveform
frame it is k_w, the number of shifting stages.

Waveform frame
--------------

The waveform unit publishes the slot's sizes in ``slot_info`` the cycle after
``wc_start`` and raises ``wf_req`` with the slot and the bounds PB_w and SB_w
once its pre-pass is done (it also clears the replica words from L_u up to
U·N_fft, so the frame reads zeros there). The multiplier starts the frame
under the rule of the specification, reads the time samples through the
replica port and pulses ``wf_start`` when it commits to the frame, about 16
``adv`` cycles before the first word enters the inverse. The waveform unit
drops ``wf_req`` on ``wf_start``. ABORT before ``wf_start`` drops ``wf_req``
at once, and after it the frame runs with its write-back suppressed. The
2·PRI_CYCLES wait is counted in ``adv`` cycles.

Scheduler, ingress and waveform unit
------------------------------------

The scheduler presents ``nxt_*``, the configuration that a PRI start in this
cycle would make active, from registers. The ingress pulses ``pri_start``
from a register in the cycle after the TUSER beat, with ``pri_accept`` set
when ``nxt_valid`` is high and a bank is free. ``pri_accept`` is one gate
behind ``nxt_valid``, because the ingress keeps the state of the bank that the
next PRI would take in a register of its own. The scheduler applies a
pending swap on every ``pri_start``, and on acceptance adds the number of
enabled channels to the slot's count of records in flight. Egress pulses ``rec_done`` with the slot when a record's whole
frame has left, and the count falls by one.

The ingress events (``ing_evt``: DROP_OVERRUN, DROP_INACTIVE, FRAMING and
SHORT_PRI) leave the ingress from a register, one cycle after ``pri_start``
for a drop. The register block counts them and sets their interrupt bits at
the end of the cycle in which they arrive, so all four show two cycles after
the cycle in which the ingress decodes the beat (see Register interface).

A waveform commit is passed as ``wc_start`` with the slot sizes. The waveform
unit answers ``wc_done`` with CAUSE_NONE (READY), CAUSE_ZERO_ENERGY or
CAUSE_ABORTED, the last only after an aborted frame has left the inverse.

Register interface
------------------

The register block takes PADDR into a register in the APB setup phase and
decodes it in the first access cycle. PREADY, PRDATA and PSLVERR are set from
that decode and are high in the second access cycle, so every access but a
CMD write has one wait state. A NOISE_LO read captures the channel's other
words in the decode cycle, together with its own read data.

An input beat in cycle t is decoded by the ingress in cycle t + 1, and its
event reaches the register block in cycle t + 2. The counter and the
interrupt bit change at the end of that cycle, so IRQ_STATUS, ``irq_o`` and
the counter show it from cycle t + 3, and a read sees it when its first
access cycle is t + 3 or later (PREADY high in t + 4 or later). This is one
cycle later than before the ingress registered its events. When a TUSER beat
closes an open short PRI and is itself a one-beat short PRI, the second
SHORT_PRI count follows a cycle later.
