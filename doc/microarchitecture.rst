Flameback-DPC microarchitecture
===============================

This document describes how the units of fbk_top talk to each other. Types
come from fbk_pkg. Every unit resets its control state with the synchronized
active-low reset. Datapath registers and RAM contents are not reset.

Stall domain
------------

The spectral multiplier, the inverse transform, the front of egress and the
waveform unit's write-back form one stall domain. Egress drives ``adv`` from a
register. In a cycle with ``adv`` low nothing in the domain changes: no
register loads, no RAM read or write is issued, and RAM outputs hold their last
read data. A word at the inverse output is transferred in a cycle where both
its valid and ``adv`` are high. The egress FIFO keeps enough headroom for
``adv``'s own latency and the egress pipeline.

The ingress framer, the record reader and the forward transform never stall.

RAM read ports between units
----------------------------

The spectrum buffer (forward transform), the replica RAM and the folded tables
(waveform unit) are read by other units through ports with an enable, an
address and, where needed, a slot or buffer select. Read data appears exactly
one cycle after the enable and holds until the next enable. The provider
registers its select with the enable, so the path from RAM output to the
reader's register is one mux level.

Record stream, ingress to forward
---------------------------------

``fwd_ready`` is high when the forward transform can take a whole record
starting in this cycle. The reader starts a record only then, and streams it
contiguously: ``rd_valid`` is high for exactly N_fft cycles, ``rd_sof`` on the
first and ``rd_eof`` on the last, with ``rd_desc`` valid on the first beat.
The words come in ``brev_n`` order. ``idle_o`` of the ingress is high when no
accepted PRI is open and no record waits to be read.

Spectrum hand-over, forward to multiplier
-----------------------------------------

``spec_valid`` is high while the oldest full spectrum buffer waits, with its
descriptor and statistics. The multiplier pulses ``spec_take`` when it starts
the frame (``spec_valid`` then shows the next buffer, if any) and pulses
``spec_done`` when its last read of that buffer has been issued. Buffers are
taken and released in order, so no buffer index crosses the interface; the
read port selects the oldest taken buffer. ``idle_o`` of the forward transform
is high when its pipeline is empty and no buffer is full or taken.

Inverse input and output
------------------------

A frame enters the inverse as 2^n' words on consecutive ``adv`` cycles, with
``inv_sof`` and ``inv_frame`` on the first word. Between frames the multiplier
presents bubbles (valid low). The inverse has a fixed latency in ``adv``
cycles, the same for every size, and presents each frame's words in natural
order with ``out_sof``, ``out_eof`` and ``out_frame`` (held for the whole
frame). Frames with ``frame.wave`` set belong to the waveform unit, the others
to egress.

For a channel frame, ``frame.exp`` is the record exponent E. For the waveform
frame it is k_w, the number of shifting stages.

Waveform frame
--------------

The waveform unit raises ``wf_req`` with the slot and the bounds PB_w and SB_w
once its pre-pass is done. The multiplier starts the frame under the rule of
the specification, reads the time samples through the replica port and pulses
``wf_start`` in the cycle the first word enters the inverse. The waveform unit
drops ``wf_req`` on ``wf_start``. ABORT before ``wf_start`` drops ``wf_req``
at once.

Scheduler, ingress and waveform unit
------------------------------------

The scheduler presents ``nxt_*``, the configuration that a PRI start in this
cycle would make active, from registers. The ingress pulses ``pri_start``
on a TUSER beat with ``pri_accept`` set when ``nxt_valid`` is high and a bank
is free. The scheduler applies a pending swap on every ``pri_start``, and on
acceptance adds the number of enabled channels to the slot's count of records
in flight. Egress pulses ``rec_done`` with the slot when a record's whole
frame has left, and the count falls by one.

A waveform commit is passed as ``wc_start`` with the slot sizes. The waveform
unit answers ``wc_done`` with CAUSE_NONE (READY), CAUSE_ZERO_ENERGY or
CAUSE_ABORTED, the last only after an aborted frame has left the inverse.
