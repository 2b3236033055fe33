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

σ² is the noise loading, in input LSB², in the units of ρ·|s|². With the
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
fraction bits f, with F = 24 (the number-format study below picks F). Its value
is

* zero, if e = 0 (the only zero is the all-zero word);
* ``(−1)^sign · 2^(e−127) · (1 + f · 2^−(F−1))``, for 1 <= e <= 255.

There are no infinities, NaNs or subnormals. The largest magnitude, MAX, is
``2^128 · (2 − 2^−(F−1))`` and the smallest nonzero one is 2^−126. The format
of F = 24 is that of IEEE binary32 with the exponent 255 taken as a normal
one. σ² is written to its register as such a word.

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
rounded once, so at F = 24 the lag products of large taps are not exact.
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

Stage 0 gives ρ_0 at every position of the extended window. Stages 1 .. K − 1
give ρ_k on the window's cells, and every other position of the extended
window keeps ρ_0. The last stage, K, gives no ρ.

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
   ``t = cmulc(l_ij, B[k][j])``. On the diagonal (i = k) the imaginary part
   is set to zero instead.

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
clamped. ``FP_SATURATED`` counts the result words in whose computation at
least one operation saturated: a matched-filter output ``x_0(p)``, a column
q of a batch's lag sums (all lags of that q together), a solved cell, and a
cell's estimate (its x, ρ or o). A column of lag sums that two batches both
compute is counted once per batch. Cells of a batch beyond the window are
computed by the solver's masked lanes and count nothing.

Batches
-------

The solver has P = 32 lanes in lockstep. Lane p of batch b solves cell
``l = R0 + 32·b + p``. A batch whose last cells lie beyond the window runs with
those lanes masked, so a stage of a channel takes ``ceil(L/32)`` batches. The
lag sums of batch b cover the positions ``R0 + 32·b <= q < R0 + 32·b + 31 + N``,
lag d only up to ``R0 + 32·b + 31 + N − d``.
