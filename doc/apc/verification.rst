Flameback-APC verification
==========================

The adaptive engine is checked against models written from *Flameback-APC
specification* alone. A bit-exact SystemVerilog class model predicts every
output beat, so the testbench compares each beat exactly. Two Python models
set the bounds and measure the requirements' targets on the dumped output: a
float64 model of the equations and a bit-exact rendering of the number format.
The top-level cases run the real engine on generated scenes, and a checker
scores each dump against the float64 model.

Models
------

========================================  ====================================================
File                                      Contents
========================================  ====================================================
``dv/apc/model/fbk_apc_model_pkg.sv``     Bit-exact class model of the engine, used by the
                                          testbench's scoreboard
``dv/apc/pymodel/apc_float.py``           Float64 model: every ``A_k(l)`` built from its outer
                                          products and solved by a library routine, and the
                                          scene helpers (LFM chirp, phase code, point targets,
                                          noise)
``dv/apc/pymodel/apc_exact.py``           Bit-exact rendering of the specification at any
                                          significand width F
========================================  ====================================================

The float64 model is the reference for every figure below. It uses the
zero-filled record model of the specification, so a cell whose span runs past
n_rec or into the blanked samples reads zeros there.

Testbenches
-----------

Every bench is class-based, checks against the class model and ends with
"N passed, M failed". The unit benches model the unit's neighbours (the D
window for the solver, the record bank and the ρ source for the FIR engine),
hold random backpressure on every ready input, reset the unit in
mid-traffic and start work in the first cycle after the reset.

=================  ===============================================================
Bench and tests    What it checks
=================  ===============================================================
tb_fp: fp,         Every floating-point unit against ``apc_fp``, bit for bit, with
fp_sweep           latencies; the sweep runs the reciprocal and the square root
                   over every value of the top 23 fraction bits
tb_model: model    The class model alone: hand cases, identities, exact references
                   built in the bench, and the cross-check cases of the Python
                   rendering
tb_solver:         Batches at every N from 4 to 32 from realistic, random,
solver,            clamp-forcing and overflow-forcing D windows, short batches,
solver_reset       back-to-back batches of other N, and the batch cycle count of
                   the specification to the cycle
tb_fir: fir,       Matched-filter and lag-sum jobs at random N, R0, L, M and
fir_reset          n_rec, the D window read back whole, saturated columns and
                   both cycle counts
tb_update:         Matched-filter and solver results at every K, α and GC, the
update,            estimate RAM read back, done pulses and counts
update_reset
tb_apc_regs,       Registers, COMMIT causes and derived values, sets; framing,
tb_apc_ingress,    acceptance and banks; the scheduler's order, barriers and
tb_apc_sched       budget values against a second rendering of the formula
tb_apc             The whole engine: smoke, corners, commit_checks, commit_race,
                   errors, reset, budget, throughput (the mission points, and 64
                   PRIs under 5% output backpressure), random_soak and the case
                   runs below
tb_apc:            Three PRIs of 80 beats back to back at PRI_CYCLES = NEED, the
overrun_drop,      third dropped for lack of a record bank, without and with a set
overrun_drop\_     pending at the drop, and every counter read exactly. Both also
pending            run under Verilator with assertions on (``make test-apc-vlt``)
=================  ===============================================================

Top-level cases
---------------

``dv/apc/pymodel/gen_apc_cases.py`` writes one folder per case under
``dv/apc/tests/cases``, and the generated folders are committed with it. Every
folder holds a README line naming the command and seed that wrote it. The
testbench ``tb_apc`` reads a folder with its ``file_case`` test
(``+CASE=<folder> +DUMP=<file>``), commits the set, sends the PRIs
``pri_cycles`` apart, checks every beat against the class model and writes
every beat to the dump.

===============  ============================================================
File             Contents
===============  ============================================================
``config.txt``   Lines ``key value``: n, k, alpha_half, gc, sigma2 (hex word
                 at F = 24), r0, l, m, chmask, pri_cycles, num_pri, n_rec,
                 backpressure_pct
``taps.txt``     N lines ``re im``
``input.txt``    num_pri × n_rec lines of 16 integers, I and Q of channels 0
                 to 7
``checks.txt``   What the checker measures, below
Dump             One line per output beat: ``ch seq index re im sat``, where
                 index is the cell 0 .. L − 1 of the window
===============  ============================================================

Each of the eight channels carries a scene of its own, so one PRI gives eight
records. The blanked samples (t < M) hold noise at 2,000 LSB rms, which the
engine must never read. The generator sets ``pri_cycles`` to 1.5 times an
estimate built from the cycle counts of the FIR engine and the solver, and a
set that the engine's budget check refuses shows up as a failed run. The
budget itself is checked by the top-level test ``budget``.

The lines of ``checks.txt`` are:

=================================  ==========================================
Line                               Meaning
=================================  ==========================================
``accuracy``                       Score every record against the float64
                                   model
``scene P C dB``                   Strongest echo of PRI P, channel C, in dB
                                   above the noise per sample
``noise_rms R``                    Noise of the scenes, in LSB rms
``strong P C cell dB``             Point target of a sidelobe record
``weak P C cell dB``               Masked target of a masking record
``sidelobes``, ``masking``,        Measure that figure
``noise``
=================================  ==========================================

Checker
-------

``dv/apc/pymodel/check_apc_case.py <case> <dump>`` recomputes every record
from the case's own input with the float64 model, prints each figure and ends
with "N passed, M failed". A missing file, an unparsed line or a crash counts
as a failed check. The stream checks come first: the beat count, records in
PRI order and then by enabled channel, consecutive sequence numbers, cells 0 to
L − 1 in order, and a saturation flag set exactly where a word is clamped.

==========  ========================================================  =============================
Figure      Measured as                                               Bound
==========  ========================================================  =============================
Accuracy    Mean of ``|out · 2^−8 − r|²`` over a record's L cells,    70 dB, on records whose
            in dB below ``max |r|²`` of the float64 record r          strongest echo is at most
                                                                      60 dB above the noise per
                                                                      sample. Louder scenes are
                                                                      reported only
Sidelobes   Mean power of the cells within N − 1 of a 50 dB point     At most 3 dB at K = 2, above
            target (the target's cell left out), over 32 seeds, in    3 dB at K = 0
            dB above the MF noise floor ``R² + 1/6`` LSB²
Masking     Mean power read at a 10 dB target N/2 cells after a       Within 1 dB at K = 2, off by
            50 dB one, over 32 seeds, against its true power          more than 3 dB at K = 0, and
            ``R² · 10^(dB/10) · N``                                   within 0.2 dB of the float64
                                                                      model on every seed
Noise       Output power over the kept-span cells (M <= l and         Within 0.05 dB, at K = 0
            l + N <= n_rec) against the power of the kept input
            samples of the same records
==========  ========================================================  =============================

The MF noise floor adds 1/6 LSB² to the noise power because the generator
rounds I and Q of every sample to integers. The checker also prints the
float64 model's own figure next to the measured one, so a shortfall of the
algorithm can be told from one of the engine. ``--model-dump`` writes the
float64 model's records as a dump, and ``--exact-dump F`` writes those of the
bit-exact rendering at significand width F.
``dv/apc/pymodel/test_check_apc_case.py`` runs the checker on such dumps and on
damaged copies of them, one for each check, and runs with ``make test-py``.

Cases
-----

=========================  ==  ====  ===  ==  ============================================
Case                       N   K     α    GC  Scenes and window
=========================  ==  ====  ===  ==  ============================================
apc_acc_n4_k0              4   0     1    0   R0 = M = 0, window past n_rec, 2 PRIs
apc_acc_n4_k3_half_gc      4   3     1/2  1   Phase code, M inside the window, 2 PRIs
apc_acc_n8_k1_one_mmse     8   1     1    0   Short last batch, 2 PRIs
apc_acc_n8_k2_half_gc      8   2     1/2  1   Phase code, window past n_rec, 5% output
                                              backpressure, 2 PRIs
apc_acc_n16_k2_one_gc      16  2     1    1   Channel mask 0xB7
apc_acc_n16_k3_half_mmse   16  3     1/2  0   σ² = 4, M inside the window, window past
                                              n_rec
apc_acc_n32_k1_half_gc     32  1     1/2  1   Phase code, short last batch
apc_acc_n32_k3_one_mmse    32  3     1    0   Short last batch
apc_fullscale_n16_k2       16  2     1    0   Strongest echo at full scale and 6 dB past
                                              it (clipped), reported only
apc_sidelobes_n16_k2, _k0  16  2, 0  1    0   LFM, 50 dB target, L = 32, 4 PRIs
apc_sidelobes_n32_k2, _k0  32  2, 0  1    0   LFM, 50 dB target, L = 64, 4 PRIs
apc_masking_n16_k2, _k0    16  2, 0  1    0   LFM swept over 0.9 of the sample rate, 50
                                              and 10 dB targets, L = 32, 4 PRIs
apc_masking_n32_k2, _k0    32  2, 0  1    0   As above at N = 32
apc_noise_n32_k0           32  0     1    0   Noise only, R0 = M = 80, L = 1,024, n_rec =
                                              1,080, 2 PRIs
apc_mfpair_n27_k0          27  0     1    0   Phase code against the pulse-compression
                                              engine, 2 PRIs
=========================  ==  ====  ===  ==  ============================================

The accuracy scenes follow those of the number-format study: the strongest
target inside the window at 20 to 60 dB above 4 LSB rms noise, a second
within N − 1 cells of it 3 to 40 dB weaker and two more anywhere in the
extended window. σ² is the noise power per sample, 16 LSB², unless the table
says otherwise. The K = 2 and K = 0 cases of a figure share their input, so
the two runs see the same 32 seeds (eight channels by four PRIs).

The sidelobe cases use the chirp that sweeps the full sample rate, and the
masking cases a chirp that sweeps 0.9 of it. With the full sweep, the matched
filter's sidelobe at exactly N/2 cells is zero, so K = 0 would read the masked
target correctly and the K = 0 masking check would say nothing about the
waveform. The windows are kept to one or two batches: in the sidelobe cases
every cell within N − 1 of the strong target lies in the window, and in the
masking cases both targets do.

Comparison with the pulse-compression engine
--------------------------------------------

At K = 0 a record equals the pulse-compression engine's normalized matched
filter at U = 1 on every cell whose span lies on kept samples. The generator
writes the input of ``apc_mfpair_n27_k0`` a second time as the
pulse-compression case ``apc_mfpair_n27_dpc`` (replica equal to the taps,
U = 1, MF window, N_fft = 512), so both engines run the same samples with
their own ``file_case`` tests, and no testbench needs both tops. Cell l of the
adaptive record is bin l of the matched filter's output. The two regression
lines are:

.. code-block:: text

   dv/tb/tb.f  tb_top  @random  file_case  101 +CASE=dv/apc/tests/cases/apc_mfpair_n27_dpc
       --check python3 dv/pymodel/check_case.py dv/apc/tests/cases/apc_mfpair_n27_dpc {dump}
   dv/apc/tb/tb_apc.f  tb_apc  file_case  19 +CASE=dv/apc/tests/cases/apc_mfpair_n27_k0
       --check python3 dv/apc/pymodel/check_apc_case.py dv/apc/tests/cases/apc_mfpair_n27_k0 {dump}
       --dpc dv/apc/tests/cases/apc_mfpair_n27_dpc tb.file_case.101.dump

The pulse-compression run is scored by its own checker. The adaptive run's
check waits up to 600 s for the other dump to be complete, checks that both
cases hold the same taps, M, n_rec, channels and samples, and compares the
records on the kept-span cells. Per record, the rms difference must stay
within

``B = 10^−5 · peak · sqrt(n_bins / n_cells) + 5 · 2^−24 · max |r| + 2^−8.5`` LSB,

where peak is the largest output of the matched filter over its n_bins
emitted bins and n_cells is the number of cells compared. The first term is
the pulse-compression engine's own accuracy target (error power 100 dB below
the record's peak over its bins), taken over the compared cells only. The
second covers the five roundings of a K = 0 word (the conversion of the exact
sum, 1/E_s, the product, sqrt(E_s) and the product), taken at F = 24, which
also bounds the wider format of the engine. The last is the
adaptive engine's output rounding of half an LSB of 2^−8 per component.
The check also confirms that the two float models agree on those cells.

Running
-------

``make test-sim`` runs every line of ``dv/apc/tests/regress.txt`` with the
pulse-compression engine's list, and
``make test-sim ONLY='tb_apc\.file_case|tb_top\.file_case\.101'`` limits it to
the case runs. A run passes when the simulator exits cleanly and both
the testbench's and the checker's last "N passed, M failed" line have M = 0.
The pair of comparison runs must run in parallel or in list order, since the
second check waits for the first run's dump.

Results
-------

The figures below come from ``make test-sim ONLY='tb_apc\.file_case|tb_top\.file_case\.101'``
on the RTL of this tree, with every beat also matched bit for bit by the
testbench's scoreboard. The float64 column is the model's figure on the same
input. Every run passes, and the checker scores every dump.

======================  =============================  ============  ==========  =================
Target                  Case                           Measured      Float64     Bound
======================  =============================  ============  ==========  =================
Sidelobes, K = 2        apc_sidelobes_n16_k2           −4.22 dB      −4.22 dB    at most 3 dB
Sidelobes, K = 2        apc_sidelobes_n32_k2           −3.63 dB      −3.63 dB    at most 3 dB
Sidelobes, K = 0        apc_sidelobes_n16_k0           +38.96 dB     +38.96 dB   above 3 dB
Sidelobes, K = 0        apc_sidelobes_n32_k0           +37.45 dB     +37.45 dB   above 3 dB
Masking, K = 2          apc_masking_n16_k2             −0.093 dB     −0.094 dB   within 1 dB
Masking, K = 2          apc_masking_n32_k2             −0.109 dB     −0.108 dB   within 1 dB
Masking, K = 0          apc_masking_n16_k0             +16.20 dB     +16.20 dB   off by over 3 dB
Masking, K = 0          apc_masking_n32_k0             +5.79 dB      +5.79 dB    off by over 3 dB
Masking, every seed     the four masking cases         0.0003 dB     (none)      0.2 dB
                                                       worst
Noise                   apc_noise_n32_k0               −0.0068 dB    −0.0069 dB  within 0.05 dB
K = 0 against the MF    apc_mfpair_n27_k0              0.0005 LSB    (none)      0.0035 LSB
                                                       rms
======================  =============================  ============  ==========  =================

Over every window cell of the noise case, including the 55 cells whose span
runs past n_rec, the ratio is −0.1748 dB, which is why the target is scored on
the kept-span cells only. The statistical spread of the noise figure for this
input is about 0.012 dB.

The accuracy figure is the worst record of each case, in dB below its peak:

==========================  ========  ===============================  ========
Case                        Accuracy  Case                             Accuracy
==========================  ========  ===============================  ========
apc_acc_n4_k0               87.4      apc_acc_n16_k3_half_mmse         100.0
apc_acc_n4_k3_half_gc       81.1      apc_acc_n32_k1_half_gc           103.2
apc_acc_n8_k1_one_mmse      96.6      apc_acc_n32_k3_one_mmse          103.9
apc_acc_n8_k2_half_gc       96.6      apc_fullscale_n16_k2 (reported)  133.1
apc_acc_n16_k2_one_gc       100.2
==========================  ========  ===============================  ========

The sidelobe, masking, noise and comparison cases lie 75.5 dB or more below
their peaks. Where a record's figure is close to the output rounding's own
floor (a 20 dB scene at small N), the printed rounding figure says so.

Not covered
-----------

The cases set ``pri_cycles`` from an estimate, so they do not exercise the
budget check, which the top-level test ``budget`` does. No case drives
an output word into saturation: the full-scale scene peaks near 2^17 LSB, far
below the 2^23 LSB limit of the output format. The comparison with the
pulse-compression engine runs at one N (27, a phase code). The sidelobe and
masking figures are run for MMSE only, and GC only through the accuracy cases.
