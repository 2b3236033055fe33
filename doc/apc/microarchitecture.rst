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

Interfaces between the arithmetic units
---------------------------------------

FIR engine to solver: the D window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FIR engine owns the D window of ``DWIN_SLOTS`` = 2 slots. A slot holds one
batch: rows 0 .. N−1 hold the lag sums ``D_d`` (row 0 holds ``D'_0``, with
σ² added), row ``DWIN_ROW_Y`` holds ``cvt(y)`` and row ``DWIN_ROW_RHO`` holds
``ρ_(k−1)`` (real part, imaginary part zero), at the columns
c = q − (R0 + 32·b) of the batch, 0 <= c < 31 + N.

==================  =====  ===============================================
Signal              Dir.   Meaning
==================  =====  ===============================================
``dwin_full``       FIR    per slot, every row of the slot's batch is written
``dwin_release``    solver per slot, one-cycle pulse after the last read of
                           the slot; the FIR engine may then refill it
``dwin_rd``         solver read request
``dwin_slot``       solver slot of the request
``dwin_row``        solver row of the request
``dwin_off``        solver column offset o, 0 .. N−1
``dwin_data``       FIR    ``DWIN_RD_LAT`` cycles after the request, lane p
                           gets the entry of column o + p
==================  =====  ===============================================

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
context. Stage k writes its ρ into buffer k mod 2 (stage 0 at every position,
later stages on the window's cells). A read names the bank, the context, the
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
