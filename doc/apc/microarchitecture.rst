Flameback-APC microarchitecture
===============================

The adaptive engine is built from a floating-point library, three arithmetic
units and the units around them. This document describes the units and the
interfaces between them. The arithmetic they compute is defined in
*Flameback-APC specification* (doc/apc/specification.rst). Types and widths
come from ``fbk_apc_pkg``.

::

    record bank read                          rho read
          |                                      ^
          v                                      |
   +--------------+  D window  +------------+  results  +-------------+  final estimates
   |  FIR engine  |----------->|   solver   |---------->|   update    |-----------------> egress
   | MF, lag sums |            |  32 lanes  |           | estimate RAM|
   +--------------+            +------------+           +-------------+
          |               matched-filter outputs               ^
          +----------------------------------------------------+

Work is tagged with ``apc_tag_t``: the record bank (which selects the bound
set of the PRI), the estimate RAM context, the channel, the stage and the
batch. Every unit reads the set of the tag's bank from ``set_i[bank]`` and
``taps_i[bank]``, which hold still while work of that bank is in flight.

Floating-point library
----------------------

All units are free-running pipelines that take one operation per cycle. A
``valid`` bit travels beside the data through a reset shift register, and
``ovf_o`` marks a result that saturated.

================  ==========================  =====================================
Module            Latency                     Function
================  ==========================  =====================================
fbk_fp_add        ``FP_ADD_LAT``              ``fadd``, or ``fsub`` with ``sub_i``
fbk_fp_mul        ``FP_MUL_LAT``              ``fmul``
fbk_fp_cmac       ``FP_CMAC_LAT``             ``c ∓ cmulc(a, b)``, ``c_i`` taken
                                              ``FP_MUL_LAT + FP_ADD_LAT`` cycles
                                              after ``a_i`` and ``b_i``
fbk_fp_recip      ``FP_RECIP_LAT``            ``recip``
fbk_fp_sqrt       ``FP_SQRT_LAT``             ``sqrt``
fbk_fp_cvt        ``FP_CVT_LAT``              ``cvt`` of a signed integer
fbk_fp_to_fixed   ``FP_CVT_LAT``              32-bit output word with saturation
================  ==========================  =====================================

``fbk_fp_cmac`` computes ``c − cmulc(a, b)`` with ``sub_i`` set and
``c + cmulc(a, b)`` without it. With ``real_i`` set, the imaginary part of the
result is zero. With b = (r, 0) and c = 0 it gives ``scale(a, r)`` exactly,
and with c = acc it gives one step of a lag sum, so the solver and the FIR
engine use it for both.

Every unit counts its latency from the input register, so an operation
presented with ``valid_i`` in cycle t leaves with ``valid_o`` in cycle
t + latency. Only the valid shift register is reset. A unit checks at
elaboration that its own stage count equals the package latency, so a
changed ``FP_*_LAT`` fails the build instead of skewing a pipeline. Every
width follows ``FP_MANT_W``, and the units are written for F = 24, 28 and 32
with the same stages.

The adder, the multiplier and the integer conversion end in the same rounding
stage, ``fbk_fp_round``. It takes a significand with its leading one in the
top bit, a round bit, a sticky bit and an exponent of three extra bits. It
rounds to nearest even, carries into the exponent, and then flushes or
saturates on the rounded exponent, so a value that rounds up to 2^−126 is
kept and one that rounds up past MAX saturates.

The adder works on the magnitudes, with the larger one first, so the
significand sum is never negative and the result takes the sign of the
larger operand:

=====  ===============================================================
Stage  Work
=====  ===============================================================
1      compare the magnitudes, form both exponent differences
2      swap, shift the smaller significand right into guard and round
       bits and a sticky bit, invert it for a subtraction
3      add in a prefix tree, with one carry bit above the larger
       significand
4      count leading zeros (``fbk_fp_lzc``) and shift left
5      round
=====  ===============================================================

Guard, round and sticky bits are enough for an exact rounding. Where the
exponents differ by two or more the sum loses at most one leading bit, and
where they differ by less the shifted-out part is empty. Exact cancellation
gives the all-zero word in stage 4.

The multiplier forms the exact 2F-bit significand product over stages 1 to
4 while the exponent sum and the sign wait beside it:

=====  ===============================================================
Stage  Work
=====  ===============================================================
1      significand registers, one copy per group of eight rows or
       columns of the array
2      F partial-product rows, reduced to a sum and a carry word by
       rounds of 3:2 compression
3      add the two words in 12-bit sections, each for a carry in of 0
       and of 1
4      pass the carries between the sections, then pick the top F
       bits by the product's leading one and gather the round and
       sticky bits
5      round
=====  ===============================================================

The significand product does not use ``fbk_mul``. Its limb products are
built by synthesis as arrays with a ripple-carry chain, which do not fit the
533 MHz cycle, and a carry select inside one stage is folded back into a
single ripple chain. Registering both sums of every section keeps the carry
chain out of stage 3.

``fbk_fp_cmac`` is built from four multipliers and four adders. The
multipliers' results enter the real adder (fadd) and the imaginary adder
(fsub) together, and their results meet ``c_i`` in the accumulate adders,
whose ``sub_i`` is the delayed ``sub_i`` of the operation. With ``real_i``
set, the imaginary part is replaced by zero at the output and the saturation
flags of the three imaginary operations are dropped, because those
operations are not part of the result.

The reciprocal and the square root work on the significand only. The
exponent and the special cases travel beside the datapath:

=====  =====================================  =====================================
Stage  ``fbk_fp_recip``                       ``fbk_fp_sqrt``
=====  =====================================  =====================================
1      operand, result exponent               operand, result exponent, X = m or 2m
2      seed table, 256 entries                two seed tables, 256 entries each
3      slope times offset                     slopes times offset
4      seed y0 of 1/m                         seeds s0 of sqrt(X) and y0 of 1/sqrt(X)
5–7    m y0                                   s0²
8–10   y1 = y0 (2 − m y0)                     s0 (X − s0²) y0 / 2
11–13  M c, with the candidate c              c², with the candidate c
14     remainder check, select, pack          remainder check, select, pack
=====  =====================================  =====================================

A seed is the tangent of the function at the middle of its table segment,
which gives about 17 bits. One Newton step (or one correction of s0 by the
residual) brings the estimate within a fraction of one unit of half an ulp.
One unit is subtracted, so the candidate c lies at most three units below
the exact value 2^(2F)/M (reciprocal) or sqrt(X)·2^F (square root). The
exact remainder of c, 2^(2F) − M·c or X·2^(2F) − c², is compared with the
steps to c + 1, c + 2 and c + 3. Only the low bits of the remainder are
formed, since it is known to lie in a small range. The comparisons give the
integer part of the exact value, and its half, rounded up, is the result
significand. Ties cannot occur in either function. The tables are computed
at elaboration by constant functions of the module.

Neither unit uses ``fbk_mul``, for the reason given for the multiplier. In
stage 3 the slope products are formed whole: the rows of slope times offset
are reduced by 3:2 compression (``fbk_fp_product_array``) and the two words
are added in a prefix tree (``fbk_fp_prefix_add``), so stage 4 only adds the
product to the table value. The three wide products each take three stages
in ``fbk_fp_product``:

=====  ===============================================================
Stage  Work
=====  ===============================================================
1      operand registers, one copy per group of eight rows or columns
2      partial-product rows, reduced to a sum and a carry word
3      add the two words in a prefix tree
=====  ===============================================================

A product keeps only the low bits that are read, for example M·c modulo
2^(F+3) and c² modulo 2^(F+6). The seeds y0 and s0 are positive, so they
enter without their sign bit, and assertions check this. The residual
X − s0² can be negative and enters as a signed operand, for which the array
takes Baugh-Wooley rows and one constant row. The waveform unit squares I
and Q in the same product.

The reciprocal of m = 1 is exact and is handled beside the datapath, and a
zero operand gives +MAX with ``ovf_o``. The reciprocal of a magnitude above
2^126 lies below 2^−126 after rounding and flushes to zero. The square root
of a zero or negative word is zero.

``fbk_fp_cvt`` takes the magnitude in stage 1, normalizes it by its
leading-zero count in stage 2 and rounds in stage 3. ``fbk_fp_to_fixed``
decodes the scale of a·2^8 in stage 1, shifts the significand into a 33-bit
integer part, a half bit and a sticky bit in stage 2, and rounds and clamps
in stage 3. A negative value rounds its magnitude up only when the part
below the integer is more than one half, so floor(a·2^8 + 1/2) of a negative
value is the inverted integer part plus one less that rounding, and one
adder serves both signs.

Interfaces between the arithmetic units
---------------------------------------

FIR engine to solver: the D window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FIR engine owns the D window of ``DWIN_SLOTS`` = 2 slots. A slot holds one
batch: rows 0 .. N−1 hold the lag sums ``D_d`` (row 0 holds ``D'_0``, with
σ² added), row ``DWIN_ROW_Y`` holds ``cvt(y)`` and row ``DWIN_ROW_RHO`` holds
``ρ_(k−1)`` (real part, imaginary part zero), at the columns
c = q − (R0 + 32·b) of the batch, 0 <= c < 31 + N. The y row is zero at a
sample past the ones the record bank keeps (q >= R0 + L + 2(N−1)), where
only masked lanes read it, so that no unknown word from the bank reaches
the solver.

==================  ======  ===============================================
Signal              Dir.    Meaning
==================  ======  ===============================================
``dwin_full``       FIR     per slot, every row of the slot's batch is written
``dwin_release``    solver  per slot, one-cycle pulse after the last read of
                            the slot; the FIR engine may then refill it
``dwin_rd``         solver  read request
``dwin_slot``       solver  slot of the request
``dwin_row``        solver  row of the request
``dwin_off``        solver  column offset o, 0 .. N−1
``dwin_data``       FIR     ``DWIN_RD_LAT`` cycles after the request, lane p
                            gets the entry of column o + p
==================  ======  ===============================================

A read of a slot that is not full is an assertion failure. A lag-sum job
names its slot, and the FIR engine does not start it while that slot is full.

Solver to update: cell results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``solve_res_t`` carries the tag, the lane, q, g, the ρ of the cell that the
solver took from the ρ row, the clamp and saturation flags, and ``last`` on
the batch's last unmasked lane. Results leave lane by lane under a
valid/ready handshake. A held ``res_ready`` holds the solver at the end of
its batch, without loss.

FIR engine to update: matched-filter outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mf_res_t`` carries the tag, the position in the extended window, ``x_0``,
the saturation flag and ``last`` on the last position, under a valid/ready
handshake.

Update to FIR engine: ρ reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The update unit owns the estimate RAM, two buffers of ``EXT_MAX`` words per
context. Every stage but the last writes its ρ into buffer k mod 2 (stage 0
at every position, later stages on the window's cells), and with K = 0 no ρ
is written at all. A read names the bank, the context, the
stage of the ρ wanted and the position, and returns the word
``RHO_RD_LAT`` cycles later from buffer (stage mod 2) on the window's cells
and from buffer 0 elsewhere. So outside the window every stage reads ρ_0.
The FIR engine reads ρ as zero at a position past the extended window,
which only cells of masked lanes reach.

Record bank reads
~~~~~~~~~~~~~~~~~

The FIR engine reads the record bank that ingress fills. A read names the
bank and the address ``t − R0 + N − 1`` and returns, ``REC_RD_LAT`` cycles
later, the samples of all eight channels at that time. The FIR engine
substitutes zero for t < 0, t < M and t >= n_rec, so the bank's content there
does not matter.

Update unit
-----------

``fbk_apc_update`` turns the solver's cell results and the matched filter's
outputs into estimates. It writes the power estimates ρ into the estimate RAM,
sends the final estimates, already scaled by sqrt(E_s), to egress, and counts
clamped and saturated results. Every item, whatever its kind, takes the same
free-running path of fixed length, so items leave in the order they came in
and one item can enter every cycle.

Ports
~~~~~

==================  =====  =================================================
Signal              Dir.   Meaning
==================  =====  =================================================
``set_i``           in     bound set per record bank (k, α, GC, N, L, sqrt_es)
``mf_*``            in     matched-filter outputs, valid/ready
``res_*``           in     solver cell results, valid/ready
``rho_rd_i``        in     ρ read request with ``rho_bank_i``, ``rho_ctx_i``,
                           ``rho_stage_i`` and ``rho_pos_i``
``rho_data_o``      out    the word, ``RHO_RD_LAT`` = 2 cycles after the
                           request
``out_*``           out    final estimates (``est_out_t``), valid/ready
``done_valid_o``    out    one pulse per matched-filter job or solver batch,
                           with its tag on ``done_tag_o``
``sat_inc_o``       out    result words counted for ``FP_SATURATED`` this
                           cycle, 0 to 2
``clamp_inc_o``     out    one solved cell with its clamp flag
``idle_o``          out    no item in the unit and no done pulse pending
==================  =====  =================================================

Items
~~~~~

A matched-filter output (stage 0) gives ``x = x_0``. A solver result of stage
k >= 1 and cell ``32·batch + lane`` gives ``x = scale(g, ρ)`` with the ρ that
the solver passed along (MMSE), or ``x = scale(g, recip(q))`` (GC). From x the
unit forms what the stage needs:

==========================  =================  ==============================
Item                        ρ written          Output
==========================  =================  ==============================
stage 0, K >= 1             every position,    none
                            buffer 0
stage 0, K = 0              none               positions N−1 <= pos < N−1+L,
                                               index pos − (N−1)
stage k, 1 <= k < K         cell + N − 1,      none
                            buffer k mod 2
stage K >= 1                none               index cell
==========================  =================  ==============================

ρ is ``norm(x)``, or ``sqrt(norm(x))`` with α = 1/2, and an output carries
``scale(x, sqrt_es)``. At K = 0 stage 0 is the last stage, which gives no ρ
(*Flameback-APC specification*, section "Power estimates"), so the unit
neither computes nor counts ρ_0 there. ``last`` of an output is set on the
window's cell L − 1.

Pipeline
~~~~~~~~

The arbiter places the taken item in the item register, where the set of its
bank is looked up and the write position, the output index and the flags of
the item are formed. The item then passes these points, counted in cycles
from the item register:

======  ==================================================================
Cycle   Step
======  ==================================================================
0       item register, reciprocal of q issued (GC results only)
14      two multipliers form x from g and 1/q or ρ. A matched-filter output
        takes the same multipliers with a factor of one, which is exact
19      x is issued to the two squaring multipliers (ρ) and to the two
        sqrt_es multipliers (output)
24      the output is pushed into the output queue, and the squares go to
        the adder
29      the norm goes to the square root (α = 1/2)
43      ρ is selected and registered for the write
44      ρ is written, the done pulse of a written item and the counts leave
======  ==================================================================

The side data of an item travels in delay lines beside the floating-point
units (``fbk_apc_update_delay``), with the valid bit reset and the data
unreset. Units whose result an item does not use are not issued, and their
saturation flags are masked.

Arbitration
~~~~~~~~~~~

The two inputs share one item per cycle by round robin: when both are valid,
the input that was not taken last wins. A single valid input is taken at once.
A ready output depends on the other input's valid, never on its own.

Output queue and stalls
~~~~~~~~~~~~~~~~~~~~~~~

Outputs wait in a 32-entry queue of flops in front of ``out_o``. The pipeline
itself never stalls. Instead, a credit counter reserves a queue entry for
every item from its take until cycle 24, where an item that pushes nothing
gives its entry back, and a popped entry frees its own. Both readies are
low while no credit is left. An item holds its credit for 25 cycles, so at
one item per cycle 25 credits are in use and the inputs never wait while
``out_ready_i`` is high. When it is held low, the queue fills with the items
already in flight and nothing is lost. Items that only write ρ take a credit
too, so a stall that fills the queue holds both inputs.

Estimate RAM
~~~~~~~~~~~~

The estimate RAM consists of ``2·NUM_CTX`` = 16 ``fbk_ram_2p`` arrays of
``EXT_MAX`` = 1,086 words of ``FP_W`` bits, one per context and buffer,
addressed by the position. Each array maps onto nine register-file macros of
128 words. Separate arrays keep an address adder off both ports, and every
enabled channel of a PRI keeps its ρ of both buffers from stage to stage.

A read is registered in the request cycle, together with the array that it
selects. The array is buffer (``rho_stage_i`` mod 2) of ``rho_ctx_i`` when
N−1 <= ``rho_pos_i`` < N−1+L for the set of ``rho_bank_i``, and buffer 0
otherwise. The RAM is read in the next cycle, and the word appears on
``rho_data_o`` one cycle later.

A read and a write of one word in one cycle return the new word. The macro
gives unknown data in that case, so the unit compares each request with the
write that will reach the RAM in the read cycle, suppresses the RAM read on a
match and forwards the written word instead. A read that is requested in
cycle t therefore sees every write whose done pulse comes in cycle t + 1 or
earlier. The scheduler keeps reads and writes of one word apart, so the
forwarding only matters for stray reads and the RAM's own assertion.

Done pulses and counts
~~~~~~~~~~~~~~~~~~~~~~

An item with ``last`` set ends its job or batch. If it has an output, its
done pulse comes one cycle after that output has been taken on ``out``.
If it writes ρ, the pulse comes in cycle 44, together with the write. The
two sources can meet in one cycle. In that case the written item goes first,
and an output that ends a batch is not shown on ``out`` while the done pulse
of an earlier output is held back. The wait lasts at most as long as done
pulses of written items arrive back to back, so no pulse is lost and none is
given twice. A matched-filter job at K = 0 ends with a position outside the
window, which has neither an output nor a ρ. That last item passes the output
queue as an entry without a beat, which leaves without a handshake, so the
job's done pulse comes after its last output has been taken.

``sat_inc_o`` counts, in cycle 44 of each item, one for the input's own
saturation flag and one if any operation of the item's estimate saturated:
the reciprocal (GC), the scale to x, the norm for ρ and the sqrt_es scale of
an output, each only where the item uses it. The square root never
saturates. ``clamp_inc_o`` counts each solver result with its clamp flag in
the same cycle. The ``ovf`` flag of an output is set when the input's flag
or any operation leading to that output saturated.

Latency
~~~~~~~

=====================================  =======
Path                                   Cycles
=====================================  =======
take to ``out_valid_o``                26
take to the ρ write and its done       45
output taken to its done pulse         1
``rho_rd_i`` to ``rho_data_o``         2
=====================================  =======

FIR engine
----------

``fbk_apc_fir`` computes stage 0 of a channel, the matched filter over the
extended window, and for every later stage the lag sums of one batch, which
it writes into a slot of the D window for the solver. Jobs are taken in order
into a one-entry job register. A matched-filter job (``FIR_MF``) and a
lag-sum job (``FIR_LAG``) have datapaths of their own and share only the
record read port. A job therefore starts as soon as the record port is free,
while the job before it still drains, and the matched filter of one channel
can run beside the lag sums of another. A lag-sum job also waits until the
previous lag-sum job has filled its slot and until its own slot is not full.

Ports
~~~~~

==================  =====  =================================================
Signal              Dir.   Meaning
==================  =====  =================================================
``set_i``           in     bound set per record bank (N, L, R0, M, n_rec,
                           σ², inv_es)
``taps_i``          in     waveform taps per record bank
``job_*``           in     ``fir_job_t`` under valid/ready
``rec_rd_o``        out    record read with ``rec_bank_o`` and
                           ``rec_addr_o`` = t − R0 + N − 1
``rec_data_i``      in     eight channels' samples, ``REC_RD_LAT`` cycles
                           after the read
``rho_rd_o``        out    ρ read with ``rho_bank_o``, ``rho_ctx_o``,
                           ``rho_stage_o`` = stage − 1 and ``rho_pos_o``
``rho_data_i``      in     the word, ``RHO_RD_LAT`` cycles after the read
``mf_*``            out    matched-filter outputs (``mf_res_t``),
                           valid/ready
``dwin_*``          both   the D window, as in the interface above
``lag_sat_o``       out    one-cycle pulse per saturated column of a batch
``idle_o``          out    no job held, streamed or in flight, and no
                           saturation pulse pending. Full slots do not
                           count as work
==================  =====  =================================================

Matched filter
~~~~~~~~~~~~~~

``fbk_apc_fir_mf`` forms eight positions of the extended window at a time, a
group, in eight exact integer lanes. Lane k of group g computes position
``8g + k``. With T = max(N, 8), the group takes T cycles and reads the record
addresses ``8g + 8`` to ``8g + 7 + T``, one a cycle. A window register of
eight samples shifts by one sample a cycle, so on cycle i lane k holds the
sample at address ``8g + k + i`` and multiplies it by ``conj(s[i])``. Taps at
i >= N are zero, which only happens for N < 8. A second register collects the
first eight samples read by the group, which are the next group's first
window, and a prologue of eight reads fills it before group 0. Each lane has
four 16 × 16 multipliers and a pair of 38-bit accumulators, each of which adds
two products a cycle. A 16 × 16 product does not fit in one cycle at the
target clock, so every multiplier (``fbk_apc_fir_mul``) registers the four
byte products and adds them in a second cycle. For the same reason each
accumulator is kept as two 19-bit halves, and the carry out of the low half
enters the high half one cycle later. The last carry is added when the group's
sums are taken, so the result is exact with no extra cycle.

When a group ends, its eight sums move to a holding register, and a
serializer passes one position a cycle to the two converters (38-bit input)
and the two multipliers by ``inv_es``. The results enter a 32-entry output
FIFO that drives ``mf_o``. A credit counter holds the positions that have
started and not yet left the FIFO, and a group starts only while eight more
fit, so a stall on ``mf_ready_i`` stops the stream between groups and never
inside one. With ``mf_ready_i`` held high the credit never stops the stream.

A sample with t < M or t >= n_rec (t < 0 is included, since M >= 0) is
replaced by zero, and no read is issued for it. For example, N = 16 and
L = 192 give 222 positions, which take 28 groups of 16 cycles.

Lag sums
~~~~~~~~

``fbk_apc_fir_lag`` runs a job in three phases. In the fetch phase, cycle
f = 0 .. 2N + 29 reads ρ at ``pos = 32b + f`` into a local buffer of 96 words,
held in eight banks by index mod 8. A position at or past L + 2(N − 1) is
written as zero without a read. For f <= N + 30 the same cycle reads the
record at t = q0 + f, whose conversion becomes column f of the y row. A
sample that the matched filter would replace by zero, or one at or past
R0 + L + 2(N − 1), which the bank does not keep, is zero in the y row and is
not read. The
buffer words f = N − 1 .. N + 30 are also kept as the batch's ρ row.

In the issue phase, one block is issued a cycle. A block is eight
consecutive columns 8j .. 8j + 7 of one row d, one column per lane. Row d has
``J_d = ceil((31 + N − d) / 8)`` blocks and ``S_d = N − d`` steps, and row 0
has one more step, which adds σ² to the real part. Rows are issued in order,
and within a row every step issues its J_d blocks on consecutive cycles, so
the steps of one column come J_d cycles apart in increasing m. J_d is at
least 5 on every row with more than one step, which covers the five cycles of
the adder. A step takes two words:

* the lag product ``c_d[m]``, formed on the fly and not tabled: one exact
  complex product of two taps a cycle, summed over two cycles, converted
  once and shared by the eight lanes;
* ``ρ(q − m)`` of each lane, buffer index ``8j + p − m + N − 1``, eight
  consecutive words that come one from each bank and are rotated into lane
  order.

A lane (``fbk_apc_fir_lane``) has two multipliers and two adders. Its running
sum comes back from the adder output when J_d = 5, from a register one cycle
later when J_d = 6, and from an eight-word accumulator RAM, one word per
block, when J_d is 7 or 8. Lanes past the row's last column, 31 + N − 1 − d,
multiply zero and are not written. The pipeline runs for a fixed 19 cycles
from issue to the sum. The last step of a block writes its eight columns into
the D window one cycle later, and ``dwin_full_o[slot]`` rises in the cycle
after the write of the last block of row N − 1.

Every lane carries a saturation bit beside its sum. When a block ends, each
of its columns that a cell of the window uses, q <= min(q0 + 31, R0 + L − 1)
+ N − 1 − d, sets a flag for the column if the bit is set. When the job ends,
the 63 flags are shifted out one a cycle, and ``lag_sat_o`` pulses once for
every flagged column within 63 cycles. No two columns finish together on the
port, and a job always takes longer than the shift, so the pulses of two jobs
never overlap.

D window
~~~~~~~~

``fbk_apc_fir_dwin`` keeps the window in 32 banks. Bank k holds the columns
c with c mod 32 = k, so a read of 32 consecutive columns touches every bank
once. Each bank is a two-port RAM of 128 complex words (``2·FP_W`` bits,
80 at F = 32), which the wrapper maps onto 128-word register-file macros,
two side by side at F = 32. Row 0 is real, so only its real part is
stored, and the imaginary field of its words in columns 0 .. 31 holds the ρ
row. A word lies at a local address within its slot:

======================  ================  ================================
Row                     Columns 0 .. 31   Columns 32 .. 62
======================  ================  ================================
lag row d (row 0 with   d                 34 + d, only for c <= 62 − d
the ρ row)
y row                   32                33
======================  ================  ================================

A slot needs at most 65 words in a bank, and the high half of a bank shrinks
as the bank index grows. Slot 0 is therefore placed from address 0 upward and
slot 1 from address 127 downward (``127 − local``), and slot 1's columns are
rotated by 16 banks, so that the two slots never share a word. The fullest
bank holds 65 + 49 = 114 words.

A read request at cycle t forms every bank's address and enable. At t + 1 the
words are rotated by ``off + 16·slot`` into lane order, lane p taking column
``off + p``, and at t + 2 they are on ``dwin_data_o``. A read of row 0 returns
``(re, 0)`` and a read of ``DWIN_ROW_RHO`` returns the imaginary field as the
real part. Columns that the row cannot hold (c > 62 − d on a lag row, c > 62
on the y row, c > 31 on the ρ row) are not read and return zero. Columns of a
lag row past 31 + N − 1 − d hold whatever an earlier batch left there.

The fetch writes one y column a cycle, and each completed block writes up to
eight banks, lane p reaching banks p, p + 8, p + 16 and p + 24. The two never
write in the same cycle. A read and a write can reach one bank in the same
cycle: the read is of a full slot and the write of the other slot, so they
are for different words, and the two-port RAM performs both.

Modules and storage
~~~~~~~~~~~~~~~~~~~

===================  ========================================================
Module               Contents
===================  ========================================================
fbk_apc_fir          job register, dispatch, record port
fbk_apc_fir_mf       matched filter: stream, eight integer lanes, serializer,
                     conversion and scaling, output FIFO
fbk_apc_fir_lag      fetch, ρ buffer, issue, lag products, block writes,
                     saturated columns
fbk_apc_fir_lane     one lag-sum lane with its accumulator RAM
fbk_apc_fir_dwin     D window banks, read rotation, slot state
fbk_apc_fir_delay    valid and data delay line
fbk_apc_fir_pkg      sizes, pipeline stages, D-window write ports
===================  ========================================================

The D window takes 64 macros at F = 32. The accumulator RAMs, the ρ
buffer, the ρ row and the output FIFO stay in flops. The exact cycle counts
of both job kinds are given in *Flameback-APC specification*, section "FIR
engine cycle counts".

Assertions check the ``mf`` handshake, that the D window is read only from a
full slot and released only when full, that a lag-sum job never starts into a
full slot and no slot is written while full, that the record and ρ addresses
stay in range, that the output FIFO never overflows its credit, and that
control outputs are never unknown.

Solver
------

The solver (``fbk_apc_solver``) runs the bordered elimination of a batch on 32
lanes in lockstep, lane p solving cell p of the batch. One sequencer loads
every lane's matrix from the D window and issues one lane operation per
cycle to all lanes. The lanes only follow its streams, and eight reciprocal
units, each shared by four lanes, turn the pivots into reciprocals. When the
last step has been issued, the results are copied into result registers and
leave lane by lane while the next batch loads.

=========================  ======================================================
Module                     Contents
=========================  ======================================================
fbk_apc_solver             fan-out copies, lanes, reciprocal groups, idle count
fbk_apc_solver_seq         loader, scaling and update streams, issued operations
fbk_apc_solver_lane        matrix, column and scaled RAMs, multiply-accumulate,
                           pivot check, result registers
fbk_apc_solver_recip       one ``fbk_fp_recip`` for a group of four lanes
fbk_apc_solver_out         result reservation and output register
fbk_apc_solver_pkg         stream types, stage offsets and issue distances
=========================  ======================================================

Ports
~~~~~

==================  =====  =====================================================
Signal              Dir.   Meaning
==================  =====  =====================================================
``set_i``           in     bound sets of both banks (N and σ² are read)
``taps_i``          in     taps of both banks
``cmd_*``           in     batch command (tag, slot, lanes) under valid/ready
``dwin_*``          both   D window reads and releases, as described above
``res_*``           out    cell results under valid/ready
``idle_o``          out    no batch accepted whose last result has not left
==================  =====  =====================================================

``cmd_ready`` is high whenever no batch is being eliminated, so a command is
taken in the cycle the previous batch issues its last update.

Lanes
~~~~~

A lane holds its cell in three RAMs. B[i][k] for columns 1 .. N sits in the
matrix RAM at ``i(i+1)/2 + k``. The pivot column of a step, unscaled, sits in
the column RAM, and its scaled form ``l_ij`` in the scaled RAM. Both have one
bank per step parity with one row per matrix row, so step j reads bank
j mod 2 while the next pivot column is written into the other bank.

=============  ==============  ================================================
RAM            Words × bits    Contents
=============  ==============  ================================================
matrix         595 × 80        columns 1 .. N of the lower triangle
column         128 × 80        B[i][j] of steps j and j + 1, column 0 at load
scaled         128 × 80        l_ij of steps j and j + 1
=============  ==============  ================================================

Every lane operation is one ``fbk_fp_cmac`` operation. A scaling of step j
takes a = B[i][j] from the column RAM, b = (r_j, 0) and c = 0, which gives
``scale(B[i][j], r_j)``. An update takes a = l_ij, b = B[k][j] and
c = B[i][k], subtracts, and sets ``real_i`` on the diagonal. Counted from the
cycle an operation reaches the lane, the lane reads the column and scaled
RAMs in cycle 0, registers the operands in cycle 1 and starts the
multiply-accumulate in cycle 2. The matrix RAM is read in cycle 10, so c
enters the accumulate adders in cycle 12, and the result is written back in
cycle 17:

* a scaling into the scaled RAM;
* an update of column j + 1 into the column RAM bank of step j + 1, because
  that column is the next pivot column and is never read from the matrix RAM
  again (in the last step these two updates give q and g instead);
* an update of a later column into the matrix RAM.

The pivot of step j + 1 is the first update of column j + 1. The lane
registers it, then compares it with σ² and σ²/2 through a key that orders
words like their values (the sign bit inverted for positive words, all bits
inverted for negative ones), so both comparisons are exact. The reciprocal
group puts σ² in place of a pivot below it as the pivot enters the unit,
because the replacement does not fit in the cycle of the comparison. σ²/2 is σ² with
its exponent lowered by one. When σ² has the smallest exponent, the words
below σ²/2 are zero and the negative words, so the sequencer compares with
2^−126 instead. The clamp flag collects over the steps of the batch, and the
overflow flag collects the saturation of every multiply-accumulate result
and reciprocal of the lane.

Loader
~~~~~~

The loader walks the lower triangle column by column, rows k .. N + 1 of
column k, one entry per cycle: the lag rows d = 0 .. N − 1 − k at offset k,
then the tap entry (N, k), then the y row at offset k. Window data is
conjugated on its way into the RAMs. The tap entry ``conj(cvt(s[k]))`` is the
same in every lane, so the sequencer converts it with two ``fbk_fp_cvt``
units that run ``FP_CVT_LAT`` cycles ahead of the read and sends it with the
load operation. In the tap cycle of column 0 the loader reads the ρ row at
offset 0, which needs no cycle of its own. Column 0 goes to bank 0 of the
column RAM and its diagonal to the pivot check, the other columns to the
matrix RAM. At N = 4, for example, the 18 load cycles are rows 0, 1, 2 and 3
of column 0, its tap entry with the ρ read, its y entry, then rows 1, 2 and 3
of column 1 with its tap and y entries, and so on to column 3, which has one
lag entry.

The trailing block is never loaded. The step-0 updates of (N, N) and
(N + 1, N) take c = 0 instead of reading the matrix RAM, and (N + 1, N + 1)
is never touched, so whatever an earlier batch left there does not matter.
The slot is released in the cycle after the last read.

Sequencer order
~~~~~~~~~~~~~~~

Step j consists of the scalings of rows j + 1 .. N + 1, the updates of
column j + 1 and the updates of columns j + 2 .. N, each column with its
rows in increasing order and the pair (N + 1, N + 1) left out. The scalings
form one stream and the updates another, issued in the order A_0, R_0, A_1,
R_1, ... (A_j for column j + 1, R_j for the later columns). A scaling issues
as soon as its reciprocal is ready and takes precedence over the updates.

Three timers replace handshakes with the lanes, with the distances given in
*Flameback-APC specification*, section "Batch cycle count". The first
scaling of step 0 waits D_L cycles after the first load read, and that of
step j + 1 waits D_P cycles after the update that gives its pivot, which is
the time of the multiply-accumulate, the pivot check, four lanes through the
reciprocal and the operand registers. The first update of a step waits D_S
cycles after its first scaling, so that l_(j+1)j has been written. Because
A_j is issued first, the next pivot is on its way while R_j issues, and in
the long steps the chain is hidden completely. In the last steps, where R_j
is short, the lanes wait for the chain of C cycles.

Step 0 runs beside the load. Its scalings and A_0 use the column and scaled
RAMs and read column 1 after the loader has written it, but R_0 waits for
the load to end because it shares the matrix RAM's write port. At N = 16 the
first load read is cycle 0, S_0 issues in cycles 21 .. 37, A_0 in 39 .. 55
and S_1 in 76 .. 91, while the load runs to cycle 167. R_0 then takes
cycles 168 .. 302 and A_1 starts in cycle 303.

Hazards
~~~~~~~

An update reads c ten cycles after it issues and writes its result seventeen
cycles after, so an update must not read an entry that an update issued one
to seven cycles earlier is still computing. The sequencer compares the row
and column of the next update with those of the last seven issued operations
and stalls on a match. At the latencies of the package this never happens
for N >= 4. Two updates of one entry are a step apart, and the pivot chain
keeps the first updates of two steps at least C cycles apart, so there is
always more than seven cycles between them. The cycle count of the
specification assumes no such stall, and the cover point ``c_raw_stall``
would show one. The assertion ``a_no_raw`` checks every read of c against
the writes in flight, and ``a_column1_loaded`` checks that A_0 reads column
1 only after the loader has written it.

The column and scaled RAMs need no interlock. A scaling of step j + 1 reads
B[i][j+1] at least 19 cycles after A_j wrote it, since it waits for the
reciprocal of A_j's first result, and A_j reads l_ij only after D_S. Each
RAM has one write port, shared by the loader and the write-back, and the
lane asserts that they never meet.

Reciprocal sharing
~~~~~~~~~~~~~~~~~~

The lanes produce their pivots in the same cycle, once a step. A group feeds
its four pivots into its ``fbk_fp_recip`` in four consecutive cycles, and the
results come back in the same order into each lane's reciprocal register.
Sharing costs G − 1 = 3 cycles on the pivot chain, which counts only in the
steps shorter than C (about seven of them at N = 16, some 24 cycles of a
batch of 1,423). Two lanes a unit would save about 16 cycles a batch for
eight more units, and eight lanes a unit would cost about 30 cycles to save
four, so four is the balance we chose.

Results and stalls
~~~~~~~~~~~~~~~~~~

Each lane has result registers for q, g, ρ and its clamp and overflow flags.
The sequencer reserves them when it issues the last step of a batch, which
also copies ρ and the clamp flag. q, g and the overflow flag follow with the
write-back of the last two updates, and the output unit then sends lanes 0
.. lanes − 1 through a 32-way multiplexer into one output register, with
``last`` on the last unmasked lane. Masked lanes compute like the others,
but their results are never sent.

==========================  =====================================================
Condition                   Effect
==========================  =====================================================
slot not full               the loader waits before its first read
``res_ready`` low           the output register holds its result. When the next
                            batch reaches its last step while results are
                            still waiting, that step waits, and so does the
                            next command
no command                  the lanes idle
==========================  =====================================================

Fan-out and storage
~~~~~~~~~~~~~~~~~~~

The sequencer's streams leave from root registers: the operand reads at
issue, the c reads ten cycles later, the write-back seventeen cycles later,
the load operations, and σ² with its half. One register copy per reciprocal
group, kept apart in synthesis, drives that group's four lanes, and each
lane registers its streams again. The two levels match ``DWIN_RD_LAT``, so
window data reaches a lane in the cycle its load operation does.

A complex word is ``2·FP_W`` = 80 bits at F = 32, so every RAM of a lane
takes two register-file macros of 128 × 64 bits side by side: ten for the
matrix RAM and two each for the column and scaled RAMs, 14 per lane and 448
in all. The
issued-operation line of the sequencer, the fan-out copies and the result
registers are flops. Control registers are reset, the datapath is not.

Assertions check the result handshake, that the window is read only from a
full slot and released once per batch, that RAM addresses and rows stay in
range, that no update reads an entry with a write in flight, that one write
port is never claimed twice, that the lanes and N of a command are valid,
and that control outputs are never unknown. Cover points record a clamp, a
saturation, a masked batch, a stall at the output and a hazard stall.

Top level and control units
---------------------------

``fbk_apc_top`` holds the reset synchronizer and these units, every one with
a one-flop reset stage of its own, as in the pulse-compression engine:

===============  ==================================================================
Unit             Contents
===============  ==================================================================
fbk_apc_ingress  AXIS slave through the shared framer ``fbk_pri_framer`` (also
                 used by ``fbk_ingress``), PRI acceptance, capture into record
                 bank A or B, the record read port of the FIR engine
fbk_apc_wave     Shadow taps, the derivation of E_s, 1/E_s and sqrt(E_s), the
                 pending and active sets and the two bank sets
fbk_apc_regs     APB4 slave, shadow registers, COMMIT and ABORT, checks,
                 counters, IRQ_STATUS, IRQ_ENABLE and ``irq_o``
fbk_apc_sched    Processing order, FIR jobs and solver commands, stage
                 barriers, bank release, and the compute-budget calculator
fbk_apc_egress   Final estimates to output words, TUSER, output FIFO, stall
                 toward the update unit
===============  ==================================================================

Sets
~~~~

``fbk_apc_wave`` holds five sets of the registers and taps: the shadow taps
(the shadow register fields stay in ``fbk_apc_regs``), the pending set, the
active set and one set per record bank. ``nxt_set`` is the set that a PRI
start in the current cycle would take, the pending set when one is pending
and the active set otherwise, and ``nxt_valid`` says whether there is one. A
PRI start (``pri_start``) makes a pending set active. An accepted PRI
(``pri_accept`` with its bank) copies ``nxt_set``, with the PRI's sequence
number, into the bank's set, and the PRI's close (``close_valid`` with the
bank and n_rec) completes it. ``set_o[bank]`` and ``taps_o[bank]`` feed the
FIR engine, the solver, the update unit, the scheduler and egress, and hold
still from the close until the bank is released.

Processing order
~~~~~~~~~~~~~~~~

The scheduler takes closed banks in acceptance order and processes one PRI
at a time. Every enabled channel c uses estimate RAM context c. The work of
a PRI runs stage by stage: the matched filter of each channel, then stage 1
of every channel batch by batch, then stage 2, and so on. With K = 0 only the
matched filters run. The FIR engine fills one D-window slot ahead of the
solver, the two slots taken in turn, and the matched filter of channel c is
issued to the FIR engine just before the first lag-sum job of channel c. A
lag-sum job of stage k + 1 waits until the update unit has reported the
batches of stage k whose ρ it reads (a stage barrier). Stage-major order
hides that barrier behind the other channels' batches whenever more than
one channel is enabled. Final estimates therefore reach egress channel by
channel in increasing cell order, which is the output order, so egress needs
no reordering buffer. The bank is released when the update unit reports the
last batch of stage K of the last channel (the matched filter of the last
channel when K = 0), which is after its last output has entered egress.

For example, with channels 2 and 5 enabled, K = 2 and L = 40 (two batches a
channel and stage, the second with 8 lanes) the FIR engine receives:

#. MF of channel 2, then lag sums of stage 1, batches 0 and 1 of channel 2
   (slots 0 and 1);
#. MF of channel 5, then stage 1, batches 0 and 1 of channel 5 (slots 0 and
   1);
#. stage 2, batches 0 and 1 of channel 2, then of channel 5, in the same
   way.

Each lag-sum job is followed by the solver command of its batch. Stage 1 of
channel 5 waits for the done of channel 5's matched filter, and stage 2,
batch 0 of channel 2 waits for the done of stage 1, batch 1 of channel 2.
A lag-sum job reads ρ up to N − 1 cells past its own batch, which lie in the
next batch for every N <= 33, so batch b waits for batch b + 1 of the stage
before, or for the last batch when b is the last. Dones of one channel come
in order, so the done of that batch implies the dones of every earlier one.

Which slot a lag-sum job takes simply alternates from job to job, across
channels, stages and PRIs, and the solver command carries the same slot.
The FIR engine starts a job only into an empty slot, and the solver loads
only from a full one, so the two stay in step without any further
handshake.

Scheduler
~~~~~~~~~

``fbk_apc_sched`` walks the work of one PRI in the order above and keeps no
list of it: a walker of four registers (matched filter or lag sums, stage,
channel, batch) names the next FIR job and steps on every job taken. The
next channel comes from a priority encoder on the channel mask above the
current one.

==========================  =====  ==================================================
Signal                      Dir.   Meaning
==========================  =====  ==================================================
``set_i``                   in     bound sets of both banks (K, L, channel mask)
``close_valid_i``,          in     a bank closed, in acceptance order
``close_bank_i``
``bank_release_o``          out    per bank, one-cycle pulse one cycle after the
                                   done of the PRI's last item
``processing_o``            out    a PRI is loaded and not yet released
``job_*``                   out    FIR jobs (``fir_job_t``) under valid/ready
``cmd_*``                   out    solver commands (``solve_cmd_t``) under
                                   valid/ready
``done_valid_i``,           in     the update unit's done pulses
``done_tag_i``
``budget_req_i``,           in     request of the compute need of
``budget_set_i``                   ``budget_set_i`` (N, K, L, channel mask)
``budget_done_o``,          out    the need, ``BUDGET_LAT`` = 11 cycles after the
``budget_need_o``                  request, saturated to 24 bits
==========================  =====  ==================================================

Closed banks wait in a two-entry queue. In the cycle after a bank is
popped, the scheduler latches K, the last batch index, the lanes of the
last batch, the mask and its first and last channels from the bank's set,
clears the per-channel progress and starts issuing. The first job is
offered three cycles after ``close_valid_i``.

A matched-filter job is offered as soon as the walker reaches it. A lag-sum
job is offered when its barrier is met and the command queue has room. Each
channel keeps the stage and batch of its last done, so the barrier is one
comparison of (stage, batch) pairs on the walker's channel. Progress is
written in the cycle of the done, and a lag-sum job that waited for it is
offered in the next cycle. Once offered, a job stays valid until the FIR
engine takes it, because neither the progress nor the queue's room can go
back.

Every lag-sum job taken pushes its solver command (tag, slot and lanes
min(32, L − 32b)) into a four-entry queue that drives ``cmd_*``. The FIR
engine holds at most two filled slots and one job in its job register, so
no more than three commands wait and the queue never stops the walker. The
FIR engine therefore runs ahead of the solver by up to two batches, which
is what keeps the solver busy across the waits.

When the last job is taken, the scheduler waits for the done of the last
item: stage K, the last batch of the last channel, or with K = 0 the
matched filter of the last channel. It pulses ``bank_release_o`` of the
bank one cycle later, and in that same cycle it can take the next closed
bank.

The budget calculator (``fbk_apc_sched_budget``) evaluates the need of
*Flameback-APC specification*, section "Compute budget", in a fixed
pipeline of eleven stages, so a request may come in any cycle. T_batch(N)
and T_lag(N) come from two 64-entry tables that constant functions of the
module compute at elaboration from the recurrences of the specification.
The two products B · P and d · P, of a 15-bit and an 11-bit operand, go
through ``fbk_mul`` over three stages, and the small products (channels times
batches, taps times groups, counts of at most four bits times a wait) take
one stage each. The solver's issue distances that the tables use are
restated in ``fbk_apc_sched_pkg``, and ``fbk_apc_top`` checks them against
the solver's package at elaboration.

Assertions check both handshakes, that a closed bank is neither in
processing nor queued, that dones belong to the PRI in processing, that a
release is one-hot, and that no control output is unknown. Beside the
walker, assertion code counts the dones of every channel and stage and the
items in flight, and checks that no lag-sum job is taken before the ρ it
reads has been reported, that lag-sum jobs alternate their slots and that
every item is done when the bank is released. Cover points record a
barrier wait, a full command queue, a bank closing while another waits, a
release and a PRI with K = 0.

Egress
~~~~~~

``fbk_apc_egress`` converts each final estimate with two ``fbk_fp_to_fixed``
units, forms TUSER from the tag's channel, the sequence number of the tag's
bank set and the two clamp flags, and pushes the beat into a 32-entry
``fbk_fifo`` that drives the output stream. The conversion takes
``FP_CVT_LAT`` = 3 cycles and never stalls, so ``est_ready_o`` comes from a
credit counter instead of the FIFO level: a credit is taken with an
estimate and returned when its beat leaves. With ``m_axis_tready_i`` high,
an estimate taken in cycle t leaves in cycle t + 4, and one estimate is
taken every cycle.

The FIFO's empty flag is a register, so TVALID leaves from a flop. TDATA,
TUSER and TLAST come from the FIFO entry at the head, and TLAST is the
record's last cell gated with TVALID. ``evt_sat_beat_o`` and
``evt_record_o`` pulse one cycle after a saturated beat or a TLAST beat
has left. Assertions check the output and estimate handshakes, TLAST low
while TVALID is low, the credit bound and that no push meets a full FIFO.

Control interfaces
~~~~~~~~~~~~~~~~~~

==========================  ================  ==========================================
Signal                      From, to          Meaning
==========================  ================  ==========================================
nxt_valid, nxt_set          wave, ingress     Set a PRI start in this cycle takes
pri_start                   ingress, wave     A TUSER beat started a PRI
pri_accept, pri_bank,       ingress, wave     The PRI was accepted into the bank, with
pri_seq                                       its sequence number
close_valid, close_bank,    ingress, wave,    An accepted PRI closed with n_rec beats
close_nrec                  sched
bank_release                sched, ingress    Per bank, one-cycle pulse: the bank is
                                              free again
rec_rd, rec_bank,           FIR, ingress      Record bank read, as above
rec_addr, rec_data
job, cmd, done              sched, FIR,       As in the arithmetic units' interfaces
                            solver, update
est_out                     update, egress    Final estimates
budget_req, budget_need     regs, sched       Compute need of the shadow set, for
                                              COMMIT
derive_req, derive_done     regs, wave        E_s and the derived values of the shadow
                                              taps, for COMMIT
commit, abort, swap         regs, wave        Accepted COMMIT, ABORT, SWAP_DONE
events                      every unit, regs  Counter increments and interrupt causes
==========================  ================  ==========================================

Registers and sets
------------------

``fbk_apc_regs`` and ``fbk_apc_wave`` work as a pair. The register block
holds the APB slave, the shadow register fields, the commit checks, the
counters and the interrupt registers, and the wave unit holds every tap and
every set. The register map and the commit causes are in
``fbk_apc_regs_pkg``, and the software header is ``sw/fbk_apc_regs.h``. Both
units have a one-flop reset stage of their own.

APB access
~~~~~~~~~~

As in the pulse-compression engine, PADDR is registered in the setup phase
and decoded in the first access cycle, so PREADY, PRDATA and PSLVERR come
from flops. The state machine has five states:

========  ======================================================================
State     Role
========  ======================================================================
IDLE      Waits for PSEL, registers PADDR
DECODE    First access cycle: read data, refusal, or the start of COMMIT
COMMIT    Waits for the derivation and the budget answer, in either order
CHECK     Picks the first failing check
ACCESS    PREADY high. Writes, ABORT and the commit outcome take effect
========  ======================================================================

PENABLE is not looked at, so we still answer an access cut by our own reset
and the master does not hang. Tap words are read through the wave unit's
32-to-1 multiplexers, addressed by the registered PADDR, and written with a
one-cycle write enable in the ACCESS cycle. The register word keeps I in the
low half, while ``csample_t`` keeps it in the high half, so the halves are
swapped at the port.

The RANGE, MASK and SIGMA2 checks are registered every cycle from the shadow
fields, which cannot change while COMMIT holds the bus. The derivation's
zero test and the budget compare against PRI_CYCLES are registered when
their answers arrive. CHECK therefore only has a priority select to do. The
σ² check reads the F = 24 word: it refuses a set sign bit, an exponent field
below 111 (2^−16) or above 167 (2^40), and exponent 167 with a nonzero
fraction. The set's σ² is the word widened to the format with zero fraction
bits.

Derivation
~~~~~~~~~~

``fbk_apc_wave_derive`` computes E_s exactly and then the two derived
values. It walks the taps one per cycle through a pipeline of seven stages
before the conversion:

=======  =======================================================================
Stage    Work
=======  =======================================================================
1        Tap select, a 32-to-1 multiplexer into a register (a zero when N = 0)
2 .. 4   I² and Q² in two ``fbk_fp_product`` multipliers of three stages
5        Low halves and high halves of I² + Q², added apart
6        Sums of the low and of the high halves, cleared by the request
7        E_s = high sum · 2^16 + low sum, once after the last tap
=======  =======================================================================

E_s then goes through ``fbk_fp_cvt`` (3 cycles) into ``fbk_fp_recip`` and
``fbk_fp_sqrt`` side by side (14 cycles each), and a result register. With
M taps walked, done follows the request by M + 25 cycles. We keep the two
halves of I² + Q² apart because a single 32-bit add after the squares and a
37-bit accumulate both missed 533 MHz at the slow corner in synthesis of
``fbk_apc_wave`` (``make synth-unit``). The halves give adds of 17, 23 and
21 bits, and the one full-width add runs once.

Sets
~~~~

The taps of the shadow, pending, active and bank sets are flops, because a
PRI start copies a whole set in one cycle and ``taps_o`` feeds the units in
parallel:

=======  ===================================  ================================
Set      Contents                             Reset
=======  ===================================  ================================
Shadow   Taps (the fields are in the          Zero
         register block)
Pending  ``apc_set_t``, taps, PRI_CYCLES,     Not reset, read only while
         E_s                                  pending
Active   As pending                           Zero, not valid
Bank b   ``apc_set_t`` with sequence number   Zero
         and n_rec, taps
=======  ===================================  ================================

COMMIT loads the pending set in its completion cycle. A PRI start with a set
pending moves it to the active set and pulses ``swap``. ``nxt_set`` is
formed from the registers before that move, so a ``pri_accept`` in the same
cycle as its PRI start copies the pending set, and one a cycle later copies
the same set from the active registers. A PRI of one beat is accepted one
cycle after its beat and closed two or three cycles later, as every PRI is,
and its bank set then takes n_rec. The
bank sets change on ``pri_accept`` and ``close_valid`` of their own bank
only.

Events
~~~~~~

Events arrive as per-cycle increments:

=====================  =====  ===================================================
Input                  Width  Counts
=====================  =====  ===================================================
evt_drop_overrun_i     1      A drop for lack of a bank, evt_drop_count_i records
evt_drop_inactive_i    1      A drop with no active set, evt_drop_count_i records
evt_drop_count_i       4      Enabled channels of the dropped PRI, 0 .. 8
evt_framing_i          1      One framing error
evt_sat_beat_i         1      One saturated output beat
evt_record_i           1      One record that has left
evt_clamp_inc_i        2      Pivot clamps of the cycle
evt_fpsat_inc_i        3      The update unit's sat_inc plus the FIR engine's
                              lag_sat, 0 .. 3 today
=====================  =====  ===================================================

Every counter is a 16-bit register with a 17-bit add that stops at 65,535.
``irq_o`` is a flop loaded with the OR of the next IRQ_STATUS and
IRQ_ENABLE values, so it follows the registers with no extra cycle.

Assertions check the APB handshake, that one command runs at a time, that
the answers arrive only while COMMIT waits, that counters never go down,
that a pending set comes only from COMMIT and leaves only by ABORT or a PRI
start, that the active set changes only at a swap, that an accepted PRI has
a set, and that a bank set holds between its accept and close. The unit
testbench ``tb_apc_regs`` adds that a bank set holds while the bank is
busy. Cover points record each refusal cause, an answer order, an ABORT with
a set pending, a clear meeting an event, a saturated counter, an access in
the first cycle after reset, a commit meeting a PRI start and a PRI of one
beat.

Ingress
-------

``fbk_apc_ingress`` frames the input stream, accepts or drops each PRI,
writes the extended window of an accepted PRI into its record bank and serves
the FIR engine's reads from the banks. The framing is done by
``fbk_pri_framer`` in rtl/common, the same module that ``fbk_ingress`` of the
pulse-compression engine uses, so the two engines cannot drift apart on the
rules of *Flameback-APC interface*, section Input stream. The framer registers
every AXIS beat before any logic looks at it and tells the ingress unit, in the
next cycle, whether the beat starts a PRI, continues the open one, closes it
or lies outside a PRI.

Ports
~~~~~

====================================  =====  =====  ==================================================
Signal                                Dir    Width  Meaning
====================================  =====  =====  ==================================================
s_axis_tdata_i, _tuser_i, _tlast_i,   in     256,   Input stream. TREADY is low in reset and high
_tvalid_i, s_axis_tready_o            out    1      otherwise
nxt_valid_i, nxt_set_i                in     1,     Set a PRI start in this cycle takes. Only n, r0,
                                                    ``apc_set_t``  l, m and chmask are read
pri_start_o                           out    1      A TUSER beat started a PRI
pri_accept_o, pri_bank_o, pri_seq_o   out    1, 1,  The PRI was accepted into the bank. The sequence
                                             16     number is valid with every start
seq_o                                 out    16     Sequence number of the next PRI (PRI_SEQ)
close_valid_o, close_bank_o,          out    1, 1,  An accepted PRI closed with n_rec beats, counted
close_nrec_o                                 14     up to 8,191. The bank can be read from this cycle
bank_busy_o                           out    2      Per bank, from acceptance to release
bank_release_i                        in     2      Per bank, one-cycle pulse. Only a closed bank
rec_rd_i, rec_bank_i, rec_addr_i      in     1, 1,  Record read of a closed bank
                                             11
rec_data_o                            out    8 ×    All channels of the word, ``REC_RD_LAT`` = 2 cycles
                                             32     after the read
evt_drop_overrun_o,                   out    1      One-cycle pulses
evt_drop_inactive_o, evt_framing_o
evt_drop_count_o                      out    4      Enabled channels of the dropped PRI's set
====================================  =====  =====  ==================================================

Pipeline
~~~~~~~~

With a beat on the port in cycle t, the unit works in three steps:

============  ================================================================
Cycle         Work
============  ================================================================
t             The framer registers the beat
t + 1         Framing decode, acceptance from ``nxt_valid_i`` and the bank
              state, ``pri_start_o`` and ``pri_accept_o``. At a start the
              window of ``nxt_set_i`` is turned into positions and latched
t + 2         The beat's word goes to the bank's RAM wrapper, blanked if
              needed. Drop and framing pulses leave their register
t + 3         ``close_valid_o`` for a PRI that this beat closed
============  ================================================================

Acceptance is one gate behind ``nxt_valid_i``, because the free flag of the
bank that the next PRI would take is computed a cycle ahead, as in
``fbk_ingress``. The banks are taken in turn, and a start that finds the next
bank busy is dropped even when the other bank is free.

We never add anything per beat to get an address. At an accepted start the
unit computes the position of the TUSER beat, N − 1 − R0, the position of the
beat after it, and the number of words of the window, L + 3(N − 1), and
latches them with M. Later beats only increment the position, which stops at
the end of the window so that a long PRI cannot wrap it, and compare it with
the latched end. The TUSER beat itself is always below the end, so it is kept
exactly when R0 < N. The beat count for n_rec and the blanking compare
(count < M) run beside it. Every piece of this is one short add or compare on
registers. ``make synth-unit UNIT=fbk_apc_ingress`` meets the 1,876 ps clock
at the slow corner with 147 ps to spare by its layout estimate. The latest
path runs from the bank's read hold register to ``rec_data_o``, so the FIR
engine should register the read data before using it.

A close leaves a cycle after the write of the PRI's last word, so a read
issued in the cycle of ``close_valid_o`` already finds that word in the RAM
wrapper's request register behind the write. A TUSER beat that cuts an open
PRI and is itself a one-beat PRI closes two banks. The cut PRI closes at
t + 3 and the one-beat PRI at t + 4. No other close can come at t + 4,
because both banks are then busy and neither can be released before its
close.

Record banks
~~~~~~~~~~~~

Each bank is one ``fbk_ram_1p`` of 1,120 words of 256 bits with a request
register per group of macro rows, which gives the two-cycle read of
``REC_RD_LAT``. One port is enough because a bank is written only while its
PRI is open and read only after its close. Assertions check that no cycle
has a write and a read on one bank, that writes go only to an open bank,
reads and releases only to a closed one, and that every address is below
1,120. The read data is selected by the bank of the read two cycles earlier.
The word is stored as it came from TDATA, and the unit only rewires it into
``csample_t`` on the way out.

Reset and TREADY
~~~~~~~~~~~~~~~~

The unit has its one-flop reset stage like every other unit. TREADY comes
from a second copy of that stage that drives only the port. The unit's own
reset net has a large buffer tree, and on the pulse-compression engine that
tree put the TREADY port out of time, so we keep the port on a flop of its
own. Both copies leave reset on the same edge, and a beat in the first cycle
after reset is taken. A reset in the middle of a PRI clears the framing, the
banks' busy and closed flags and any event in flight. A write in flight may
be lost, which does not matter because the bank is no longer owned.

Verification
~~~~~~~~~~~~

The unit testbench, dv/apc/unit/tb_apc_ingress.sv, drives the stream and
stands in for the wave unit and the scheduler. A class model of the rules
above predicts every output cycle by cycle and keeps an image of both banks,
and the scheduler stand-in reads every closed bank back and checks it against
that image. The test covers the framing cases, drops of both kinds with their
channel counts, windows at R0 = 0, R0 = N − 1, R0 = N and R0 + L = 4,096,
M beyond the window, a PRI longer than 8,191 beats, a release in the cycle of
the close, resets in mid-PRI with a start in the first cycle after them, and
random traffic with gaps. It runs in ``make test-sim`` as ``tb.apc_ingress``
with seeds 1 and 2.
