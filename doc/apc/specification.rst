Flameback-APC specification
===========================

Flameback-APC is the adaptive companion of the pulse-compression engine. It
takes the same eight-channel complex input stream and, inside a window of
range cells chosen by the host, replaces the matched filter by the
reiterative minimum mean-square error (MMSE) estimator of Blunt and Gerlach,
"Adaptive pulse compression via MMSE estimation" (IEEE Transactions on
Aerospace and Electronic Systems, vol. 42, no. 2, 2006). *Demystifying Pulse
Compression in Weather Radar* cites that paper as its adaptive-filter
reference (section V, Discussion) and remains the specification of record for
the matched filter, its normalization and the gain definitions
(sections II and III). Every range cell gets a filter of its own, computed
from the received samples and from the previous stage's power estimate, so
range sidelobes are suppressed where strong echoes are and left alone where
they are not.

This document defines what the engine computes, bit for bit, so that the
SystemVerilog class model and the float64 model can be written from it
alone. The engine is a second top, ``fbk_apc_top``, beside ``fbk_top``. It
runs on the same clock, ``clk_i``, at 533 MHz.

.. contents::
   :local:

Notation and record model
-------------------------

``s[0..N−1]`` is the programmed waveform at the sample rate, complex with
16-bit I and Q, 4 <= N <= 32, and ``E_s = Σ |s[m]|²`` its energy, an exact
integer below 2^37. ``y[t]`` is one channel's record of the PRI: sample t of
the PRI for M <= t < n_rec, and zero for t < M, for t >= n_rec and for t < 0.
M is the number of blanked samples and n_rec the number of samples in the
PRI. This is the linear, zero-filled record model. The DPC's MF window
instead repeats the kept samples after n_rec, so the two engines agree, and
white noise keeps its power, only on cells whose span l .. l+N−1 lies on kept
samples (M <= l and l + N <= n_rec).

A target at cell l starts its echo at sample l, so the received vector of cell
l is ``y(l) = [y[l], ..., y[l+N−1]]ᵀ``. The window is the L cells
R0 <= l < R0 + L, with 1 <= L <= 1,024 and R0 + L <= 4,096. The extended
window is R0 − (N−1) <= p < R0 + L + N − 1, and a position in it is given as
``pos = p − R0 + N − 1``.

The equations, in exact arithmetic, are those of the MMSE estimator:

* stage 0, the normalized matched filter: ``x_0(p) = sᴴ y(p) / E_s`` on the
  extended window;
* for every stage k >= 0, ``ρ_k(p) = |x_k(p)|^(2α)`` inside the window, with α
  equal to 1 or 1/2, and ``ρ_k(p) = ρ_0(p)`` outside it;
* stages k = 1 .. K, with K from 0 to 3, for every cell l of the window:
  ``A_k(l) = Σ_n ρ_(k−1)(l+n) s_n s_nᴴ + σ² I``, where ``s_n[i] = s[i−n]``
  (zero outside 0 .. N−1) and −(N−1) <= n <= N−1, and then
  ``x_k(l) = ρ_(k−1)(l) · sᴴ A_k(l)⁻¹ y(l)`` (MMSE), or
  ``x_k(l) = sᴴ A_k(l)⁻¹ y(l) / sᴴ A_k(l)⁻¹ s`` (gain-constrained, GC = 1);
* the record: ``x_K(l) · sqrt(E_s)`` for the L cells of the window.

σ² is the noise loading, in input LSB², in the units of ``ρ·|s|²``. With the
sqrt(E_s) scale a K = 0 record equals the DPC's normalized matched filter at
U = 1 on the window's cells (tutorial, section III, equation 19 with the
normalization of section II), white noise keeps its power there, and a strong
isolated target reads the same from either engine.

Because ``A_k(l)[i, i+d] = D_d(l+i)`` with

``D_d(q) = Σ_{m=0..N−1−d} ρ(q−m) · s[m] · conj(s[m+d])``,

the matrix is never built from outer products. Each lag sum ``D_d(q)`` is
computed once per stage and batch and shared by every cell of the batch whose
matrix holds it.

Number format
-------------

From the lag sums to the estimates, the datapath is binary floating point.
A word has a sign bit, an 8-bit biased exponent e (bias 127) and F − 1
fraction bits f, with F = 32, the width picked by the number-format study
below. Its value is

* zero, if e = 0 (the only zero is the all-zero word);
* ``(−1)^sign · 2^(e−127) · (1 + f · 2^−(F−1))``, for 1 <= e <= 255.

There are no infinities, NaNs or subnormals. The largest magnitude, MAX, is
``2^128 · (2 − 2^−(F−1))`` and the smallest nonzero one is 2^−126. At F = 24
the word would be laid out as IEEE binary32, with the exponent 255 taken as a
normal one. σ² is written to its register in that 32-bit layout, and the
engine appends F − 24 zero fraction bits.

Every operation below is computed exactly and then rounded once:

#. The exact result v is rounded to F significant bits, to nearest with ties
   to even, at an unbounded exponent.
#. If the rounded magnitude is below 2^−126, the result is zero (flushed,
   not counted).
#. If the rounded magnitude is above MAX, the result is ±MAX with the sign of
   v, and the operation *saturates*.
#. An exact zero result is the all-zero word, whatever the signs of the
   operands.

The operations are:

==============  =============================================================
Operation       Exact result before rounding
==============  =============================================================
``fadd(a, b)``  a + b
``fsub(a, b)``  a − b, which equals ``fadd(a, neg(b))``
``fmul(a, b)``  a · b
``recip(a)``    1 / a. ``recip(0)`` is +MAX and saturates
``sqrt(a)``     the square root of a. ``sqrt`` of a negative word is zero
``cvt(n)``      the signed integer n
``neg(a)``      −a, exact, with ``neg(0) = 0``
==============  =============================================================

Because fadd and fmul round the exact result, both are commutative, and the
order of their operands never matters. An operation on a zero operand follows
the same rules (``fadd(0, b) = b``, ``fmul(0, b) = 0``). Comparisons such as
``a < b`` are on the exact values.

A complex word holds a real and an imaginary word. The complex forms are:

* ``cvt(z)`` of an exact complex integer: ``(cvt(Re z), cvt(Im z))``;
* ``scale(z, r)`` by a real word r: ``(fmul(Re z, r), fmul(Im z, r))``;
* ``cmulc(a, b) = a · conj(b)``:
  ``(fadd(fmul(Re a, Re b), fmul(Im a, Im b)), fsub(fmul(Im a, Re b), fmul(Re a, Im b)))``;
* ``norm(z) = |z|²``: ``fadd(fmul(Re z, Re z), fmul(Im z, Im z))``.

Values derived at COMMIT
------------------------

From the taps of the set, the engine derives ``inv_es = recip(cvt(E_s))`` and
``sqrt_es = sqrt(cvt(E_s))``, and the lag products
``c_d[m] = cvt(s[m] · conj(s[m+d]))`` for 0 <= d < N and 0 <= m < N − d, whose
exact value is a complex integer of at most 33 bits per component. Each is
rounded once. Each component is at most 2^31 in magnitude, so at F = 32
every lag product is exact, and the rounding only matters at a narrower F.
``c_0[m]`` is real.

Stage 0, the matched filter
---------------------------

For every position p of the extended window, the sum
``z(p) = Σ_{i=0..N−1} conj(s[i]) · y[p+i]`` is formed exactly in integers, and

``x_0(p) = scale(cvt(z(p)), inv_es)``.

Power estimates
---------------

For a stage k whose estimate is ``x_k(l)``:

* α = 1: ``ρ_k(l) = norm(x_k(l))``;
* α = 1/2: ``ρ_k(l) = sqrt(norm(x_k(l)))``.

With K >= 1, stage 0 gives ρ_0 at every position of the extended window.
Stages 1 .. K − 1 give ρ_k on the window's cells, and every other position of
the extended window keeps ρ_0. The last stage, K, gives no ρ, so with K = 0
no ρ is formed at all.

Lag sums
--------

Stage k >= 1 of a batch uses ``ρ = ρ_(k−1)``. For each lag d, 0 <= d < N, and
each position q that a cell of the batch needs, the lag sum is accumulated in
increasing m, starting from zero:

``acc ← 0``; for m = 0 .. N−1−d: ``acc ← (fadd(Re acc, fmul(ρ(q−m), Re c_d[m])), fadd(Im acc, fmul(ρ(q−m), Im c_d[m])))``;
``D_d(q) = acc``.

``D_0(q)`` is real, and the diagonal uses ``D'_0(q) = fadd(D_0(q), σ²)``.
Every position q − m that a cell of the window reaches lies in the extended
window.

Bordered elimination
--------------------

Each cell l of the window is solved by one LDLᴴ elimination of the bordered
Hermitian matrix B of size N + 2,

``B = [[A, s, y(l)], [sᴴ, 0, 0], [y(l)ᴴ, 0, 0]]``,

stopping after N pivots. Only the lower triangle, ``B[i][k]`` with
0 <= k <= i <= N + 1, is held. It is loaded as follows:

==============================  ==========================================
Entry                           Initial value
==============================  ==========================================
``B[i][i]``, i < N              ``(D'_0(l+i), 0)``
``B[i][k]``, k < i < N          ``conj(D_(i−k)(l+k))``
``B[N][k]``, k < N              ``conj(cvt(s[k]))``
``B[N+1][k]``, k < N            ``conj(cvt(y[l+k]))``
``B[N][N]``, ``B[N+1][N]``,     zero
``B[N+1][N+1]``
==============================  ==========================================

Step j, for j = 0 .. N−1, is:

#. The pivot is ``d_j = Re B[j][j]``. If d_j < σ², it is replaced by σ², and
   if d_j < σ²/2 the cell is marked *clamped*. Both comparisons are exact.
#. ``r_j = recip(d_j)``, with the replaced value where there is one.
#. For every i with j < i <= N + 1, ``l_ij = scale(B[i][j], r_j)``.
#. For every pair j < k <= i <= N + 1 other than (N+1, N+1),
   ``B[i][k] ← B[i][k] − cmulc(l_ij, B[k][j])``, computed as
   ``(fsub(Re B[i][k], Re t), fsub(Im B[i][k], Im t))`` with
   ``t = cmulc(l_ij, B[k][j])``. On the diagonal (i = k) only the real part
   is computed, and the imaginary part is set to zero. The operations of
   ``Im t`` are then not performed and count nothing.

``B[k][j]`` in the last step is the entry of column j before the scaling of
step 3, which does not write B. Each entry therefore receives its updates in
increasing j, and the order in which the pairs of one step are computed does
not change any result. After step N − 1 the trailing block holds the Schur
complement of A, ``−[[sᴴA⁻¹s, ·], [y(l)ᴴA⁻¹s, ·]]``, and the solver's
results for the cell are

* ``q = neg(Re B[N][N])``, the value of sᴴA⁻¹s;
* ``g = (neg(Re B[N+1][N]), Im B[N+1][N])``, the value of sᴴA⁻¹y(l).

In exact arithmetic every pivot is at least σ², so a pivot below σ²/2 means
that the arithmetic broke down on that cell.

Estimates and output
--------------------

Stage k >= 1 of a cell l gives

* MMSE: ``x_k(l) = scale(g, ρ_(k−1)(l))``;
* GC: ``x_k(l) = scale(g, recip(q))``.

The final stage's estimate, ``x_K`` (``x_0`` of the window's cells when
K = 0), is scaled to ``o(l) = scale(x_K(l), sqrt_es)``, and each component of
o is converted to a 32-bit word with 8 fractional bits:
``out = sat32(floor(o · 2^8 + 1/2))``, where sat32 clamps to
[−2^31, 2^31 − 1] and a clamped component sets the beat's saturation flag.

Error counts
------------

``PIVOT_CLAMP`` counts the solved cells (one cell of one stage) that were
clamped. ``FP_SATURATED`` counts the result words in whose own computation at
least one operation saturated: a matched-filter output ``x_0(p)``, a column
q of a batch's lag sums, a solved cell, and a cell's estimate (its x, ρ or
o). A column q counts when any of its lag sums that a cell of the window
uses saturated, all lags of that q together. Of batch b, the lag sum
``D_d(q)`` is used when ``R0 + 32·b <= q <= min(R0 + 32·b + 31, R0 + L − 1) + N − 1 − d``.
A cell's estimate counts for the operations that form it from q, g and ρ
(or from x_0), whatever the flag of the solved cell it comes from, so a
solved cell that saturated and an estimate formed from it without a further
saturation count one. A column of lag sums that two batches both compute is
counted once per batch. Cells of a batch beyond the window are computed by the solver's masked
lanes and count nothing, and neither do the lag sums that only they use.

Batches
-------

The solver has P = 32 lanes in lockstep. Lane p of batch b solves cell
``l = R0 + 32·b + p``. A batch whose last cells lie beyond the window runs with
those lanes masked, so a stage of a channel takes ``ceil(L/32)`` batches. The
lag sums of batch b cover the positions ``R0 + 32·b <= q < R0 + 32·b + 31 + N``,
and those of lag d the positions ``q < R0 + 32·b + 31 + N − d``.

FIR engine cycle counts
-----------------------

The counts below run from the cycle in which the FIR engine accepts the job
(``job_valid`` and ``job_ready`` both high) and hold when the engine is idle
at that cycle and ``mf_ready`` stays high.

A matched-filter job of E = L + 2(N − 1) positions transfers its last result

``T_mf(N, L) = (max(N, 8) − 8) · ceil(E / 8) + L + 2N + 31``

cycles after acceptance. Its record reads take ``9 + max(N, 8) · ceil(E / 8)``
cycles, and a second matched-filter job accepted meanwhile starts its reads
after them, so consecutive matched-filter jobs follow each other at that
interval.

A lag-sum job raises ``dwin_full`` of its slot

``T_lag(N) = 2N + 54 + W(N)``

cycles after acceptance, with the issue count

``W(N) = Σ_{d=0..N−1} ceil((31 + N − d) / 8) · (N − d + [d = 0])``,

where ``[d = 0]`` is 1 on row 0 and 0 elsewhere. The next lag-sum job starts
one cycle after ``dwin_full`` rises, if its slot is not full, so consecutive
lag-sum jobs follow each other at intervals of ``T_lag(N) − 1``. Its record
and ρ reads take the first 2N + 30 cycles after the start, so a
matched-filter job accepted behind it starts its reads after them and then
runs beside it.

====  ======  =========  ===========  ============  ==============
N     W(N)    T_lag(N)   T_mf(N, 32)  T_mf(N, 192)  T_mf(N, 1,024)
====  ======  =========  ===========  ============  ==============
4     54      116        71           231           1,063
8     184     254        79           239           1,071
16    776     862        159          479           2,143
32    3,708   3,826      415          1,055         4,383
====  ======  =========  ===========  ============  ==============

Batch cycle count
-----------------

The solver issues one lane operation per cycle to all 32 lanes, and its
sequencer keeps fixed distances between them, so a batch takes a number of
cycles that depends on N alone. Cycle 0 is the cycle in which the solver
accepts a batch command. When the next command is already waiting, its D
window slot is full and results are taken as soon as they are offered, the
next command is accepted in cycle T_batch(N).

Step j of the elimination has ``m_j = N + 1 − j`` rows below its pivot. Its
lane operations are m_j scalings, the m_j updates of column j + 1 and
``U(m_j) = (m_j − 2)(m_j + 1)/2`` updates of the later columns. The load
writes ``n_L = (N + 2)(N + 3)/2 − 3`` entries, one per cycle. With G = 4
lanes per reciprocal unit, the sequencer keeps these distances:

=====================================================  ======================================
Distance                                               Cycles
=====================================================  ======================================
first load read to the first scaling of step 0         ``D_L = G + FP_RECIP_LAT + 3`` = 21
update that gives pivot j + 1 to the first scaling     D_P = G + FP_RECIP_LAT +
of step j + 1                                          FP_CMAC_LAT + 4 = 37
first scaling of a step to its first update            ``D_S = FP_CMAC_LAT + 3`` = 18
first updates of two consecutive steps, at least       ``C = D_P + D_S`` = 55
=====================================================  ======================================

The first load read is issued in cycle ``FP_CVT_LAT + 3``. Counted from it,
the first scaling of step j issues in cycle s_j and the first update of step
j in cycle a_j:

* ``s_0 = D_L`` and ``a_0 = s_0 + max(m_0, D_S)``.
* ``s_1 = a_0 + D_P``. The later-column updates of step 0 start after the
  load, at ``r_0 = max(a_0 + m_0, n_L)``, and need U(m_0) cycles. The m_1
  scalings of step 1, in cycles s_1 to s_1 + m_1 − 1, take precedence over
  them. So these updates end in cycle e_0, where
  ``e_0 = r_0 + U(m_0) + m_1`` if ``r_0 <= s_1 < r_0 + U(m_0)``,
  ``e_0 = s_1 + m_1 + U(m_0)`` if ``s_1 < r_0 < s_1 + m_1``, and
  ``e_0 = r_0 + U(m_0)`` otherwise. Then
  ``a_1 = max(e_0, s_1 + max(m_1, D_S))``.
* ``a_j = a_(j−1) + max(m_(j−1) + U(m_(j−1)) + m_j, C)`` for 2 <= j <= N − 1.

The last update of the batch issues in cycle a_(N−1) + 1 after the first
load read, and the next command is accepted in that cycle, so

``T_batch(N) = a_(N−1) + FP_CVT_LAT + 4``.

With the latencies of the package:

====  ====  ===========  =====  =======  ==========
N     n_L   lane ops     a_1    a_(N−1)  T_batch(N)
====  ====  ===========  =====  =======  ==========
4     18    44           94     204      211
8     52    200          95     425      432
16    168   1,104        303    1,416    1,423
32    592   7,072        1,119  7,760    7,767
====  ====  ===========  =====  =======  ==========

The D window slot of a batch is released in cycle ``n_L + FP_CVT_LAT + 3``,
the cycle after its last read. Results leave 22 cycles after the point at
which the next command can be accepted, whether or not one waits: with
``res_ready`` held high, the result of lane p is offered and taken in cycle
``T_batch(N) + 22 + p``.

Number-format study
-------------------

F was chosen by running the bit-exact rendering of this specification against
a float64 model of the equations, in which every ``A_k(l)`` is built from its
outer products and solved by a library routine. The study runs with
``make apc-format-study``, which needs about 30 minutes of processor time and
spreads them over all cores. Its scenes are fixed by their seeds, so every run
prints the same figures.

Each scene is one record with L = 96 cells (three batches), R0 = 40, M = 8
and ``n_rec = R0 + L + N/2``, so the window runs past n_rec. The waveform is an
LFM chirp (quadratic phase sweeping the full sample rate) or a random-phase
code, both with taps of magnitude 32,000 LSB. The strongest target lies inside the
window. A second target follows it within N − 1 cells, 3 to 40 dB weaker, and
two more lie at random cells of the extended window at random levels below the
strongest. The noise is 2 or 4 LSB rms, and σ² is the noise power per sample
(4 or 16 LSB²), which is the value the MMSE estimator assumes. Two classes of
scenes are run:

* the strongest echo 20, 40, 50 or 60 dB above the noise per sample, with 12
  seeds per level and waveform;
* full scale, where the strongest echo reaches 32,767 LSB per sample (78 dB
  above 4 LSB noise and 84 dB above 2 LSB), clipped to 16 bits where echoes
  add.

Every scene is run at N = 4, 8, 16 and 32, α = 1/2 and 1 and GC 0 and 1, and
the records of K = 0 to 3 are all scored. The error of a record is the mean
over its L cells of ``|out · 2^−8 − r|²``, where out is the pair of output
words and r the float64 record, and it is given in dB below ``max |r|²``, the
power of the strongest output peak. The table gives the worst error over K, α,
GC, both waveforms and all seeds. A negative figure means that the error is
larger than the peak.

===  ===  ================  ============  ===================  ===================
F    N    Up to 60 dB (dB)  Full scale    Up to 60 dB, α = 1,  Up to 60 dB, α = 1,
                            (dB)          GC = 0 (dB)          GC = 1 (dB)
===  ===  ================  ============  ===================  ===================
24   4    80.2              −25.3         80.2                 84.6
24   8    90.2              −31.9         90.3                 90.5
24   16   60.2              −34.9         60.2                 65.6
24   32   53.1              −33.6         53.1                 59.4
28   4    84.6              61.0          84.6                 84.6
28   8    90.2              49.4          90.3                 90.5
28   16   82.3              −32.5         82.3                 83.8
28   32   76.1              −31.2         76.1                 83.1
32   4    84.6              87.6          84.6                 84.6
32   8    90.2              72.9          90.3                 90.5
32   16   87.4              87.2          88.8                 88.1
32   32   87.5              56.8          87.6                 87.7
===  ===  ================  ============  ===================  ===================

F = 32 is chosen. F = 24 reaches only 53.1 dB at N = 32 and misses the
70 dB target at N = 16 and 32. F = 28 meets it in this table, 76.1 dB below
the peak at N = 32 and α = 1 with GC = 0, but with a margin of only 6.1 dB,
about one bit, and the margin depends on σ², which the host sets. In the
60 dB scenes at N = 32 and α = 1, σ² at one tenth of the noise power gives
64.0 dB at F = 28, which misses the target, and 89.9 dB at F = 32. Ten times
the noise power gives 95.5 dB at F = 28. We take the margin to mean that the
target holds for σ² from a tenth to ten times the noise power, and only
F = 32 does that. At F = 32 the worst records of the table are those of the
20 dB scenes, whose error is set by the 8 fractional bits of the output words
rather than by the format, and the margin at N = 32 is 17.5 dB.

The worst records come from MMSE with α = 1 at K = 3 in 60 dB scenes. The
error grows with every stage, because the ρ of one stage carries its rounding
into the next stage's matrices.

Full-scale scenes lie outside the accuracy target. At F = 24 and 28 the
elimination breaks down on some of them at N = 16 and 32, where pivots are
clamped and the error exceeds the peak. F = 32 keeps them 56.8 dB below the
peak at N = 32.

F = 28 and F = 32 cost the same number of RAM macros, because a complex word
of either width takes two columns of the 64-bit register-file macros, so the
wider format costs only the larger multipliers and adders.

The same run prints the float64 model's figures for the sidelobe and masking
cases: LFM waveforms, K = 2, α = 1, noise of 4 LSB rms, σ² = 16 and 32 seeds.
The sidelobe figure is the mean power of the cells within N − 1 of a target
50 dB above the noise per sample, in dB above the matched filter's noise
floor. The masking figure is the mean power read at a target 10 dB above the
noise per sample, N/2 cells from that one, in dB against its true power.

===  ==========  ===  ===============  ===============  =============  =============
N    Sweep       GC   Sidelobes K = 0  Sidelobes K = 2  Masked K = 0   Masked K = 2
===  ==========  ===  ===============  ===============  =============  =============
16   1.0         0    39.0             −3.7             0.0            −0.16
16   1.0         1    39.0             0.4              0.0            −0.04
16   0.9         0    40.7             −2.6             15.7           −0.26
16   0.9         1    40.7             0.6              15.7           −0.18
32   1.0         0    37.5             −3.7             0.0            −0.09
32   1.0         1    37.5             0.2              0.0            −0.05
32   0.9         0    39.3             −2.7             6.1            −0.02
32   0.9         1    39.3             0.4              6.1            0.02
===  ==========  ===  ===============  ===============  =============  =============

With a chirp that sweeps the full sample rate, the matched filter's sidelobe
at exactly N/2 cells is zero, since the aperiodic autocorrelation at that lag
is a sum of alternating signs. K = 0 then reads the masked target correctly,
and only a chirp with a smaller sweep (0.9 of the sample rate in the table)
gives the masked case a matched filter that misses the target.

Compute budget
--------------

COMMIT refuses a set whose compute need exceeds PRI_CYCLES. The need of a
set is an upper bound, in cycles, on the latency from a PRI's TLAST beat to
its last output beat, when the output stream is never held and consecutive
TLAST beats are at least PRI_CYCLES apart. Under that condition a PRI is
finished before the next one closes, so every PRI starts on an idle engine
and the latency depends only on N, K, L and the number n of enabled
channels. α and GC do not enter it, because the update unit takes the same
number of cycles for every item.

The need is built from the cycle counts above. With

* P = T_batch(N), G = T_lag(N) and M = T_mf(N, L);
* R = 9 + max(N, 8) · ceil(E / 8), the interval of consecutive
  matched-filter jobs, with E = L + 2(N − 1);
* b = ceil(L / 32) batches per channel and stage, and λ = L − 32(b − 1)
  lanes in the last batch;
* B = K · n · b batches in the PRI,

the need is

``need = (n − 1) · R + M + 62`` for K = 0, and

``need = B · P + M + G + λ + (n − 1) · W_mf + (K − 1) · W_st + 128``
for K >= 1,

where the two waits are

* ``W_mf = max(0, 2N + M + G + 78 − 2P)`` for b >= 2 and
  ``W_mf = max(0, 2N + M + 78 − P)`` for b = 1;
* ``W_st = max(0, P + G + 130 − d · P)``, with d = n · b − 1 for b >= 2
  and d = n for b = 1.

The result is saturated to 24 bits.

With K >= 1 the solver sets the pace, and B · P is its work when every batch
follows the one before it without a gap. The first batch can start only
after the first channel's matched filter has been reported (M plus the 45
cycles of the update unit) and its lag sums are in the D window (G). The
last batch ends with λ results, which reach the output 22 + 26 + 4 cycles
after the end of the batch through the solver, the update unit and egress.
The constant 128 holds these latencies, 16 cycles from TLAST to the first
FIR job and a margin of 16 cycles.

Two waits cannot always be hidden behind solver work, and the formula
charges each at most once per occurrence:

* In stage 1 the matched filter of the next channel is issued after the
  last lag-sum job of the channel before, and that channel's first lag-sum
  job must wait for it. W_mf bounds the gap this leaves in front of the
  solver at each of the n − 1 channel changes.
* A lag-sum job of stage k + 1 waits for the update unit's report of stage
  k of the batches whose ρ it reads. The report of a batch comes at most
  22 + 2 · 32 + 44 cycles after the batch ends, the factor 2 allowing for
  matched-filter outputs that share the update unit's input. W_st bounds the
  gap at each of the K − 1 stage changes, where the batch read lies d
  batches back.

A path through the schedule passes at most n − 1 channel changes and K − 1
stage changes, so their sum is an upper bound on the gaps. At the mission
points neither wait occurs, and the need exceeds the latency only by the
margins. The waits matter for one or two channels, short windows and small
N, where the barrier or the matched filter is longer than the solver work
queued before it.

With K = 0 only the matched filters run. Their reads follow each other at
the interval R, so the last channel's filter starts (n − 1) · R cycles after
the first and ends M cycles later. Its outputs reach the stream through the
update unit and egress, and the constant 62 holds those 30 cycles, the 16
cycles from TLAST to the first job and the margin of 16.

====================================  =====  =====  =====  =====  =======
Point                                 P      G      M      R      need
====================================  =====  =====  =====  =====  =======
8 channels, N = 16, K = 2, L = 192    1,423  862    479           138,109
8 channels, N = 32, K = 2, L = 32     7,767  3,826  415           128,673
8 channels, N = 32, K = 0, L = 1,024                4,383  4,361  34,972
====================================  =====  =====  =====  =====  =======

At the first point B = 96 and B · P = 136,608, and at the second B = 16 and
B · P = 124,272, so both mission points are accepted at PRI_CYCLES =
159,900 (300 us at 533 MHz), with 21,791 and 31,227 cycles to spare.
