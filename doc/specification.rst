Flameback-DPC specification
===========================

Flameback-DPC compresses eight receive channels per PRI with the normalized
matched filter of *Demystifying Pulse Compression in Weather Radar*
(Yoshikawa and Chandrasekar), which is the specification of record. We compute
it by fast convolution. Each channel's record goes through a forward transform
of N_fft points, a product with the conjugate replica spectrum at U·N_fft
points and an inverse transform of U·N_fft points. The block runs on one clock,
``clk_i``, at 533 MHz, with one active-low asynchronous reset, ``rst_ni``.

This document defines what the engine computes, bit for bit, so that the
SystemVerilog class model can be written from it alone. Ports, registers and
the rules at the ports are in *Flameback-DPC interface* (doc/interface.rst).

.. contents::
   :local:

Block structure
---------------

::

                +-----------+   +-------------+   +--------------+   +-----------+   +----------+
     AXIS in -->|  ingress  |-->|   forward   |-->|   spectral   |-->|  inverse  |-->|  egress  |--> AXIS out
     256 bit    |  framer   |   |  transform  |   |  multiplier  |   | transform |   |          |    64 bit
                | bank A, B |   | buffers 0,1 |   +--------------+   +-----------+   +----------+
                +-----------+   +-------------+          ^   ^          |                ^
                                       ^ folded tables   |   | replica  | waveform       | gain table
                                       +-----------------+---+----------+ spectrum       |
     AXI4 write (64 bit) ----------->  |  waveform unit, slots 0 and 1                   |
                                       +-------------------------------------------------+
     APB4 -------------------------->  scheduler and registers (to every unit) --> irq_o

=================  ==============================================================
Unit               Contents
=================  ==============================================================
Ingress framer     AXIS slave, PRI framing, two record banks, record reader
Forward transform  radix-2² SDF, 256 to 4,096 points, two spectrum buffers,
                   record statistics
Waveform unit      AXI4 write port, two slots, pre-pass, reciprocal square root,
                   write-back of the waveform frame, post-pass
Spectral mult.     replication addressing, conjugate product, gain, rounding,
                   scaling schedule, inverse-slot arbitration
Inverse transform  radix-2² SDF, 256 to 16,384 points, conditional shifts
Egress             range window, exponent alignment, output FIFO, AXIS master,
                   stall
Scheduler, regs    APB4, register sets, commits, slot states, counters, interrupt
=================  ==============================================================

Notation
--------

All quantities are integers unless said otherwise. ``>>>`` is an arithmetic
right shift (floor division by a power of two). Two helpers are used
throughout:

``rnd(x, s)``
   For s > 0, ``(x + 2^(s-1)) >>> s``, round half up. For s <= 0, ``x · 2^(-s)``,
   exact.

``bitlen(x)``
   For x > 0, the number of bits of x, ``floor(log2 x) + 1``. ``bitlen(0) = 0``.

A complex value has a real and an imaginary component, each rounded
separately. ``|x|₁`` denotes ``|Re x| + |Im x|`` of a complex integer.

``brev_n(t)`` reverses the low n bits of t.

Configuration
-------------

A **register set** holds M, N_rec, the mode (real or complex), the window (MF
or ZMF), the channel mask, the noise gate (start and length, in output bins)
and PRI_CYCLES. A **waveform slot** holds N_fft, U and L_u, the replica RAM,
the gain table, the folded tables, E_u, g and the spectrum exponent. There are
two slots, each in one of the states FREE, COMPUTING, READY, ACTIVE and
RETIRED.

The host writes a shadow register set. A COMMIT checks it, and when accepted
copies it into a separate pending set, so that later shadow writes only affect
the next COMMIT. At the next PRI start the pending set becomes the active set.
Every accepted record copies the active set and the active slot's sizes into
its descriptor, and every unit reads the record's parameters from the
descriptor only. A record can therefore never mix configurations.

Limits checked at COMMIT
~~~~~~~~~~~~~~~~~~~~~~~~

With n = log2 N_fft, U = 2^u and F = ceil((L_u − 1)/U):

======================================  =========================================
Check                                   Cause when it fails
======================================  =========================================
8 <= n <= 12, u <= 3, n + u <= 14       RANGE
1 <= N_rec <= N_fft, 0 <= M < N_rec     RANGE
1 <= L_u <= U·N_fft, U·M <= 8,192       RANGE
MF window, unless M = 0 and             FILL
N_rec = N_fft: N_rec + F <= N_fft + M
and F <= N_rec − M
ZMF window: N_rec + F <= N_fft + M      FILL
channel mask not zero                   MASK
compute budget, below                   BUDGET
ZMF window: U·M <= gain table length    GAIN_LEN
======================================  =========================================

The compute budget compares what the configuration needs per PRI with
PRI_CYCLES, the shortest PRI in clocks that the host will send. With C the
number of enabled channels and r = 1 in real mode (0 in complex mode), the
check passes when all three hold:

* inverse side, with a reserve of one waveform frame and 5% output
  backpressure: ``20 · (C·U·N_fft + 16384) <= 19 · PRI_CYCLES``,
* forward side, where a record holds one of the two spectrum buffers from its
  read to the end of its inverse frame:
  ``C · ((1 + r)·N_fft + 4160 + U·N_fft) <= 2 · PRI_CYCLES``,
* latency side, below: ``L <= PRI_CYCLES`` and
  ``L + G + 4096 + I + 16384 <= 2 · PRI_CYCLES``.

The latency side bounds the time from a PRI's TLAST to the last output beat of
its last record, without output backpressure, when consecutive TLAST beats are
at least PRI_CYCLES apart. A PRI whose TLAST comes earlier than PRI_CYCLES
after the due time of the PRI before it (that PRI's TLAST, or its own due
time if it came early too) is due at that point, and its bound runs from
there, as long as no record drops and no waveform frame starts between the
two TLAST beats. Under output backpressure the latency can exceed the bound,
and the 5% reserve of the inverse side keeps records from being dropped. The
bound is built from these terms:

* ``I = U·N_fft``, the length of one frame at the inverse input,
* ``F = (1 + r)·N_fft + 4240``, from TLAST to the first word of the PRI's
  first channel frame at the inverse input,
* ``G = floor((C − 1)/2) · (I + max(I, F)) + ((C − 1) mod 2) · I``, from that
  word to the first word of the PRI's last channel frame,
* ``L = F + G + 4096 + U·N_rec + 16464``, from TLAST to the last output beat.

F holds 11 cycles for the record bank to close and the first read to start,
N_fft + 4,153 for the forward transform to fill a spectrum buffer, N_fft + 11
for the split pass in real mode, up to 44 for planning the frame and the
multiplier's pipeline, and 21 cycles of margin (32 in complex mode, which has
no split pass). Channel frames follow each
other at the inverse input without a gap while spectra are ready. A record can
only be read once the buffer of the record two places before it has been read
for the last time, so when the forward transform is the slower side a pair of
records takes up to I + F cycles at the inverse input. G counts each pair
after the first record at the larger of that and 2·I, and a single record left
over at I.

The 4,096 term is the one-time extra when records switch from real to complex
mode. A complex record feeds the statistics as it lands, so the split pass of
a real record read before it pauses while it lands. That delays the real
record by at most the complex record's N_fft + 12 cycles (the 12 come out of
the margin of F). The check adds the largest N_fft to every configuration,
because a register or waveform commit can change the mode and the size at one
PRI start, and the check does not know the sets that come before and after
it.

The U·N_rec + 16,464 term runs from the last frame's first word at the
inverse input to the last output beat: 16,441 cycles through the inverse
transform, U·N_rec − 1 cycles to the last emitted bin, 12 cycles through
egress and 12 cycles of margin.

The second condition covers a waveform frame of up to 16,384 words that
starts directly after a PRI's last channel frame. It ends at most
F + G + 4,096 + I + 16,384 cycles after that PRI's TLAST. The next PRI's
first channel frame is due F cycles after its own TLAST, at least PRI_CYCLES
later, so it is delayed by at most G + 4,096 + I + 16,384 − PRI_CYCLES.

The start rule of the waveform frame (Waveform slots and commits, below) keeps
every other start outside the normal flow of PRIs. A frame that has waited
2·PRI_CYCLES can start at any frame boundary and then delays the next PRI by
up to the frame's length, U·N_fft of its slot. That happens only when PRIs
come faster than PRI_CYCLES, or when a waveform commit is issued while no
PRIs arrive and the stream resumes within that frame, and the latency side
does not cover it.

The mission's operating point (eight channels, N_fft = 2,048, U = 8,
N_rec = 2,000, PRI_CYCLES = 159,900) passes all three in both modes. Its
latency side gives L = 159,584 in real mode and 157,536 in complex mode, and
the second condition needs 311,136 and 309,088 against 319,800.

The ZMF condition keeps the circular read of the last bins on the blanked
zeros. Without it an echo just after M would wrap into the far bins of the
same record.

Record framing
--------------

A beat with TUSER set starts a PRI. Every PRI start increments the 16-bit PRI
sequence number, which starts at 0 after reset and wraps, whether the PRI is
accepted or dropped. At the PRI start, before acceptance, a pending set (and a
READY slot with it) becomes active. The PRI is then accepted when a set is
active and a record bank is free. It is dropped whole otherwise, and its beats
are discarded up to its end.

Beat b of an accepted PRI (b = 0 is the TUSER beat) holds the sample of time
b for every channel. Beats with b >= N_rec are discarded. The PRI ends at its
TLAST beat, or at the next TUSER beat, which closes it and starts a new PRI.
R is the number of beats stored, at most N_rec. R < N_rec counts as a short
PRI.

The record of a channel, r[p] for 0 <= p < N_fft, is built from the kept
samples s[p] (I + jQ, 16-bit each):

* ``r[p] = s[p]`` for M <= p < R and 0 for R <= p < N_rec (short PRI padding).
* MF window, unless M = 0 and N_rec = N_fft: the F positions from N_rec repeat
  the kept samples with period N_rec − M. Position q in [N_rec, N_rec + F)
  holds ``r[q − (N_rec − M)]`` and is stored at ``q mod N_fft``. The wrapped
  positions land below M.
* Every other position is zero, including every position below M that no
  wrapped fill position lands on.

Forward transform
-----------------

Input words carry 12 fractional bits, and a weak record is first shifted up
so that its largest sample reaches at least 2^14. With m the largest of
``max(|I|, |Q|)`` over the record's kept samples (positions M <= p < R, with
``|−32768| = 32768``), the record's input shift is ``s_in = 15 − bitlen(m)``
when ``bitlen(m) < 15`` and 0 otherwise, so ``m · 2^s_in <= 2^15`` always.
With n = log2 N_fft, the forward transform takes
``a[t] = r[brev_n(t)] · 2^(12 + s_in)`` for t = 0 .. N_fft − 1 and runs n
radix-2 decimation-in-time stages in place. Component words are 29 bits
signed. The shift keeps the rounding of the last stages far below a weak
record's own level, which a fixed binary point would not.

Stages are grouped in pairs (1, 2), (3, 4) and so on. Before the first stage
of pair (2q+1, 2q+2), for q >= 1 and 2q + 2 <= n, each element is multiplied
by a twiddle. Within its block of 2^(2q+2) elements, write the offset as
``c·2^(2q) + k`` with 0 <= c < 4 and 0 <= k < 2^(2q), and let m be c with its
two bits swapped (c = 0, 1, 2, 3 gives m = 0, 2, 1, 3). The twiddle is
``W(m·k, 2^(2q+2))``. When n is odd the last stage n stands alone: before it,
the element at offset ``2^(n−1) + k`` is multiplied by ``W(k, 2^n)``.

A twiddle multiply of a complex word x by the table value w rounds the sums
once: ``Re = rnd(Re x · Re w − Im x · Im w, 18)`` and
``Im = rnd(Re x · Im w + Im x · Re w, 18)``. A multiply by exactly W(0) is
skipped.

Stage s combines elements at block offsets k and k + 2^(s−1) within blocks of
2^s elements, u = a[k] and v = a[k + 2^(s−1)]. For the second stage of a pair
(s even), v is first rotated by −j, ``(Re, Im) → (Im, −Re)``, when
``k >= 2^(s−2)``. The forward transform then writes

* ``a[k] = rnd(u + v, 1)`` and ``a[k + 2^(s−1)] = rnd(u − v, 1)``, per component.

The output Y[k] = a[k] is in natural order. Each stage halves the word, so the
true spectrum is ``DFT(r)[k] ≈ Y[k] · 2^(n − 12 − s_in)``. The magnitude of every word
stays below √2 · 2^27, so 29 bits never overflow.

Twiddle table
~~~~~~~~~~~~~

With Q = 4,096, the table holds ``C[i] = round(cos(π·i / (2Q)) · 2^18)`` for
0 <= i <= Q, rounded to nearest with ties away from zero in double precision.
``W(e, L)`` for L dividing 16,384 is ``W16(e · 16384 / L)``, and ``W16(e)`` for
0 <= e < 16,384, with quadrant h = e >> 12 and r = e mod 4,096, is

=====  ===================  ===================
h      Re                   Im
=====  ===================  ===================
0      C[r]                 −C[Q − r]
1      −C[Q − r]            −C[r]
2      −C[r]                C[Q − r]
3      C[Q − r]             C[r]
=====  ===================  ===================

This is exp(−j·2π·e/16384) with 18 fractional bits. The inverse transform uses
the conjugate, Im negated.

Real-input split
~~~~~~~~~~~~~~~~

In real mode the two ADC samples of a beat, x[2p] in the low half and
x[2p+1] in the high half, form the complex word x[2p] + j·x[2p+1], and the
record of those words (blanked, padded and filled as in complex mode, with
positions counted in beats) goes through the forward transform unchanged,
giving Z (with the record's input shift taken over both real samples of
every kept beat). The split then forms the spectrum of the tutorial's Appendix B
conversion, with h0 = 1 and hN = −1, in place over the spectrum buffer. For
1 <= k < N_fft, with A = Z[k] and B = conj(Z[N_fft − k]):

* ``S = A + B`` and ``D = A − B``, exact,
* ``T`` is the twiddle multiply of D by ``W(k, 2·N_fft)``, rounded as above,
* ``Re Y[k] = rnd(Re S + Im T, 1)`` and ``Im Y[k] = rnd(Im S − Re T, 1)``.

For k = 0 the DC and Nyquist packing gives exactly ``Y[0] = Z[0]``. Bins k and
N_fft − k are computed together, so the pass takes N_fft cycles. Y keeps the
scale of Z, ``DFT(conversion)[k] ≈ Y[k] · 2^(n − 12 − s_in)``, and its
components stay below 1.28 · 2^27.

Record statistics
-----------------

As a spectrum lands (complex mode) or during the split (real mode), the
forward transform forms, for every bin, the short
float ``f_k = F8(|Y[k]|₁)``. With the record slot's folded tables Â_k and Ā_k
(below) it accumulates

* the peak bound ``P = max_k val(f_k) · val(Â_k)``,
* the L1 bound ``S = Σ_k val(f_k) · val(Ā_k)``,

both exact integers. F8 rounds a non-negative integer up to an 8-bit mantissa:
for x < 256, mantissa x and exponent 0; otherwise e = bitlen(x) − 8 and
mantissa ``ceil(x / 2^e)``, and a mantissa of 256 becomes 128 with e + 1.
``val`` gives mantissa · 2^exponent, which is never below x.

Waveform computation
--------------------

The replica α_u, L_u complex samples of 16-bit I and Q, is loaded into the
shadow slot through the table port. A waveform commit then runs four steps.

1. **Pre-pass.** ``E_u = Σ (Re α² + Im α²)`` over the L_u samples, exact in 46
   bits. The frame bounds are ``PB_w = max_n |x[n]|₁`` and
   ``SB_w = Σ_n |x[n]|₁`` for the frame input x below. E_u = 0 refuses the
   commit, drops its pending set and returns the slot to FREE.
2. **Reciprocal square root.** ``g = sqrt(U / E_u)`` as ``gm · 2^eg``, with
   2^17 <= gm < 2^18. eg is the integer for which 2^17 <= g·2^(−eg) < 2^18, and
   gm is g·2^(−eg) rounded to nearest, ties up: the largest integer with
   ``(2·gm − 1)^2 · E_u <= 4 · U · 2^(−2·eg)``. When that gives gm = 2^18, gm
   becomes 2^17 and eg rises by one.
3. **Waveform frame.** The frame input is ``x[n] = conj(α[n]) · 2^6`` for
   n < L_u and zero up to U·N_fft. It goes through the inverse transform at
   U·N_fft points with the schedule of the frame bounds and sh = 0 (below).
   Without the 1/N of an IDFT this gives ``O_w ≈ conj(A) · 2^(6 − k_w)``, with
   A the DFT of α_u and k_w the number of shifting stages. O_w[j] is written
   back to the slot at address j, over the time samples.
4. **Post-pass.** ``pk = max_j max(|Re O_w[j]|, |Im O_w[j]|)`` and the spectrum
   shift ``sa = bitlen(pk) − 22``. The stored spectrum the multiplier uses is
   ``Â_st[j] = rnd(O_w[j], sa)`` per component, at most 2^22 in magnitude, and
   its exponent is ``eA = sa + k_w − 6``, so that conj(A[j]) ≈ Â_st[j] · 2^eA.
   For every k < N_fft, with ``a_v = |Â_st[k + v·N_fft]|₁`` for v < U, the
   folded tables are ``Â_k = F8(max_v a_v)`` and ``Ā_k = F8(Σ_v a_v)``.

The slot is then READY.

Spectral multiplier
-------------------

For the record frame, with N = N_fft, N' = U·N and n' = log2 N':

* ``prod[j] = (Y[j mod N] · Â_st[j]) · gm``, a complex product with each
  component then multiplied by gm, exact.
* ``PB = P · gm`` and ``SB = S · gm``. The mantissa shift sh is the smallest
  sh >= 0 with ``PB <= 2^(22 + sh)``.
* ``Pm[j] = rnd(prod[j], sh)`` per component, a 24-bit signed mantissa.
* The product exponent is ``eP = (n − 12 − s_in) + eA + eg + sh``.

The multiplier sends Pm[j] to the inverse transform in the order
``j = brev_n'(t)`` for t = 0 .. N' − 1.

Scaling schedule
~~~~~~~~~~~~~~~~

For a frame of 2^n' points with bounds PB and SB and mantissa shift sh, and
with c the number of shifting stages before stage s, stage s shifts when

``min(PB · 2^s, SB) > 2^(26 + sh + c)``.

k is the total number of shifting stages. The rule keeps every word of the
inverse below 2^26 in magnitude, half its 28-bit range. The waveform frame uses
PB_w, SB_w and sh = 0.

Inverse transform
-----------------

The inverse transform runs the algorithm of the forward transform with three
differences. Its words are 28 bits signed. Its twiddles are conjugated and its
trivial rotation is +j, ``(Re, Im) → (−Im, Re)``. A stage adds and subtracts
without rounding, ``u + v`` and ``u − v``, unless the schedule makes it shift,
in which case it writes ``rnd(u ± v, 1)`` as the forward transform does.

The output O[i], i = 0 .. N' − 1, leaves in natural order and approximates
``Σ_j Pm[j] · exp(+j2π·ij/N') / 2^k``.

Egress
------

The record exponent is ``E = eP + k − n'``, so that the filter output is
z[i] ≈ O[i] · 2^E in input LSBs. Each bin is aligned to 32-bit I and Q with 8
fractional bits:

``out = sat32(rnd(O[i], −(E + 8)))`` per component,

where sat32 clamps to [−2^31, 2^31 − 1]. A bin whose I or Q was clamped
carries the saturation flag and is counted.

The MF window emits bins U·M <= i < U·N_rec. The ZMF window emits
0 <= i < U·N_rec, and multiplies each of its first U·M bins by its entry
G[i] of the slot's blind-range gain table, an unsigned 16-bit value with 12
fractional bits, in the same rounding step:

``out = sat32(rnd(O[i] · G[i], 12 − (E + 8)))`` for i < U·M in the ZMF window.

Noise estimator
~~~~~~~~~~~~~~~

For every record, egress sums ``I² + Q²`` of the emitted output words (after
saturation) whose bin index i lies in the record's noise gate,
gate_start <= i < gate_start + gate_len, and counts them. The sum is exact in
78 bits, enough for 16,384 bins at full scale. Once the record's last bin has
passed the estimator, the sum and count are published in the channel's noise
registers and NOISE_READY is raised. The estimator sits beside the output
FIFO, so without backpressure the publish comes a few cycles after the
record's last beat has left (3 cycles in noise_race), and NOISE_READY marks
the exact cycle. Egress takes at most one bin per cycle, so a record
publishes no sooner after the record before it than its own number of
emitted bins. A record whose gate holds no emitted bin publishes a
sum and count of zero. Bins leave in increasing i, TLAST marks the last bin of a
record, and records leave in acceptance order, by PRI and then by channel.

Waveform slots and commits
--------------------------

A register commit (CMD bit 0) needs an active slot. A waveform commit (CMD
bit 1) also needs the shadow slot to be FREE and the replica to be loaded:
the contiguous loaded length, counted from sample 0, must reach L_u. The
shadow slot is slot 0 while nothing is active, and otherwise the slot that is
not active. The contiguous loaded length is cleared whenever the slot becomes
FREE and advances only when a burst that ends with OKAY starts at or below it,
so holes in the replica can never pass the check.

On acceptance the waveform commit snapshots N_fft, U and L_u into the shadow
slot, copies the shadow set into the pending set and makes the slot
COMPUTING. When the post-pass ends the slot is READY. At the first PRI start
after that, the slot becomes ACTIVE, the pending set becomes the active set and
the previous active slot becomes RETIRED. A slot counts its records in flight,
up once per enabled channel at PRI acceptance and down when the record's whole
frame (all U·N_fft bins, emitted or not) has left egress. A RETIRED slot whose
count is zero returns to FREE.

Only one commit is pending at a time. A COMMIT while one is pending, or one
that fails a check, is refused with PSLVERR, its cause is latched in CAUSE and
the commit-refused interrupt is raised. ABORT cancels a pending commit. A
READY slot returns to FREE at once. A COMPUTING slot stops its computation,
and when its waveform frame has already been scheduled into the inverse
transform it stays COMPUTING until that frame has left, with the write-back
suppressed from the ABORT on, and then returns to FREE. A waveform commit during that time is refused with
SLOT_BUSY, so an aborted result never reaches a later computation.

The waveform frame starts only at the frame boundary directly after the last
channel frame of a PRI, back to back with it, and only when no channel frame is
ready there. Starting anywhere later in the idle gap would let it begin just
before the next PRI's first channel frame and delay that PRI by the whole
frame. A frame that has waited 2·PRI_CYCLES starts at the next frame boundary
regardless, which bounds the wait under overload and when no PRIs arrive. The
wait is counted in cycles in which output backpressure does not stall the
inverse transform, against PRI_CYCLES of the last record that entered the
spectral multiplier. Before the first record after reset the wait limit is
zero, so the first waveform commit starts its frame at once.

Reset
-----

``rst_ni`` resets the whole block. Its release is synchronized, and the ports
accept nothing until the synchronized reset has ended. After reset both slots
are FREE, nothing is active, every counter and the PRI sequence number are 0
and every interrupt enable is clear. The table-port master and the output
stream consumer must be reset with the block, or drained before ``rst_ni`` is
asserted: a burst cut by reset gets no B response, and W beats left over from
it would be taken as the data of the master's next burst. A record cut on AXIS
out ends without TLAST.
