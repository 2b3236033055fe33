Flameback-DPC verification
==========================

The block is checked at two levels against models that were written from
*Flameback-DPC specification* alone. A bit-exact SystemVerilog class model
predicts every output beat, register read and table-port response, and a
NumPy and SciPy float64 model of the tutorial's equations sets the accuracy
bounds and measures the requirements' targets on dumped output.

Models
------

``dv/model/fbk_model_pkg.sv`` holds the bit-exact arithmetic (transforms,
split, statistics, reciprocal square root, schedule, multiplier, egress) and
the transaction-level class ``fbk_model``. The testbench's monitors pass it
every APB access, every completed table burst and every input beat, and the
scoreboard compares the predicted beats exactly. Two transitions depend on
timing that a transaction model cannot know: a COMPUTING slot becoming READY
and a RETIRED slot draining to FREE. For READY the testbench samples
``irq_o`` in every cycle. While SHADOW_READY is enabled and clear, and every
other enabled cause is predicted low, the cycle in which ``irq_o`` rises is
the cycle the slot became READY, so the model swaps at exactly the PRI start
the engine uses. swap_traffic runs this way, with SHADOW_READY as its only
enabled cause. Otherwise the model takes each STATUS read as the truth for
both transitions, after checking that the transition is legal, so tests poll
STATUS before they rely on one. A STATUS read is allowed to show the state
from before a PRI start for four cycles after its TUSER beat, and the
COMPUTING state in the cycle ``irq_o`` rises, because the interface does not
fix those latencies.

``dv/pymodel/fbk_float.py`` implements equations 19 to 22 of the tutorial
(explicit circulant matrices at small sizes, the fast form elsewhere), the
Appendix B conversion, the gain and resolution of equations 29 and 30, and
the engine's own formulation in float64. ``check_case.py`` scores a dumped
run against it. ``test_float.py`` checks the float model itself, for example
that the engine formulation equals the circulant MF on every emitted bin.

Testbenches
-----------

The top-level testbench in ``dv/tb/`` is class-based: drivers for AXIS in,
APB4 and AXI4 write, monitors on every port, an AXIS out monitor with random
backpressure, a scoreboard and one test class per test. The APB driver checks
that every access but a CMD write completes in its second access cycle.
Every top-level run starts the engine's flops and memories from random
values, assertions stay on, and a cycle watchdog ends a hung run. Only the
hardest units have their own testbenches: ``tb_fwd`` and ``tb_inv``
(bit-exact at every size, with mixed sizes, stalls and resets) and
``tb_rsqrt``. The testbench also builds under Verilator.

Tests
-----

``make test`` runs the float-model self-tests and every line of
``dv/tests/regress.txt``. A run passes when the simulator exits cleanly and
its last "N passed, M failed" line has M = 0. Runs listed in
``dv/tests/known_failures.txt`` are reported but do not fail the target.

==================  ===========================================================
Test                What it checks
==================  ===========================================================
tb_fwd, tb_inv,     Both transforms word for word at every size, real and
tb_rsqrt            complex mode, weak and full-scale records, and the
                    reciprocal square root at edge and random energies
mf_sizes            Complex MF at U = 1 for every N_fft with random M and N_rec
dc_nyquist          Pure DC and pure Nyquist input
m_limits            M = 0 and M at its largest legal value
fullscale_tone      Clipped full-scale quadrature tone in every channel
zmf_window          ZMF window
umf_sizes           U = 2, 4 and 8 at every U·N_fft the limits allow
real_mode           Real mode with DC, Nyquist and full-scale tones
overrun             PRIs dropped for lack of a bank, sequence gaps
framing             Every framing case with its counter
backpressure        5% and 50% output backpressure
stall_pri           Output stalled across a PRI boundary
commit_rules        Commit checks, refusals, loaded lengths and holes
no_active           PRIs before any commit
swap_traffic        Waveform swaps under traffic, a swap with records of the
                    old slot in flight, reload of a retired slot
abort_frame         ABORT while the waveform frame is in the inverse
commit_mid_burst    COMMIT during a replica burst
budget              Compute budget at the edge of each side that can bind, with
                    waveform and register commits
budget_latency      Budget edge over a spread of N_fft, U, channel counts and
                    modes, then TLAST to last output beat within PRI_CYCLES
fill_edge           Commit checks at the exact edges of the fill conditions
counter_saturation  A counter stops at 65,535
gain_table          Blind-range gain, GAIN_LEN, a gain table with a hole
noise_est           Noise registers, gates, capture rule, NOISE_READY
irq_causes          Every interrupt cause, W1C and the enable mask
reset_traffic       Reset in mid-traffic, access in the first cycle after it
reset_ports         Reset of the block alone in mid-traffic with a transfer
                    held through it on every port, and the leftover W beats
                    of a table master that was not reset
overload_wave       Waveform commit completing under sustained overload
mission_latency     Latency and 5% backpressure at the mission's point
wave_gap_latency    Waveform commits at the mission's point, late in the gap
                    between PRIs and at three other points of a PRI, with
                    PRIs exactly PRI_CYCLES apart. Every PRI's latency stays
                    within PRI_CYCLES, each swap comes at the PRI start the
                    model predicts, and READY within eight PRIs of its commit
file_case           38 cases from ``dv/tests/cases`` scored by the float model
==================  ===========================================================

The cases cover accuracy at every N_fft and U with strong, noise-only and
weak inputs, the dynamic-range target over 600 weak targets, noise power in
MF, ZMF and UMF, the tutorial's N = 500, M = 80 example at U = 1 and U = 8,
real mode with the real and complex equivalence, and the blind-range gain
table computed from the tutorial's gain definition. Each case directory was
written by ``dv/pymodel/gen_cases.py`` and says so.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the units where simulation is weakest:
the FIFOs, the table port, the scheduler and the spectrum buffer. The proofs
show that records leave every FIFO and the spectrum buffer in order with
nothing lost or duplicated, that no slot or spectrum buffer is written while
something that reads it is in flight, that a COMMIT is answered within 10
cycles of an idle table port, and that a RETIRED slot with no records in
flight is FREE a cycle later. All of them close by induction except the
RAM-backed FIFO with its real RAM wrapper, which is bounded at 14 cycles.
``dv/formal/README.rst`` lists the jobs, their sizes and depths. Each of
these properties is also a concurrent assertion in its unit, so every
simulation checks it as well.

Mutants
-------

``make mutants`` applies each deliberate test bug of
``dv/mutants/mutants.tsv`` to a copy of the tree and runs the tests named in
its row, which must fail. A row that cannot be caught because the bug does
not change behaviour is proved equivalent instead, by the check its result
column names: ``equiv_induct`` for a change of logic, an induction miter from
reset for a change of reset value, and identical elaboration in the synthesis
front end for row 23. The configurations lie in ``dv/mutants/eq``. A proof
that cannot run or does not pass fails the target. When RTL edits move a
line, the script uses the nearest line of the same file that holds the old
text and reports the new number, and ``scripts/mutants.py --renumber
--table dv/mutants/mutants.tsv`` writes the found numbers into the table.

Gate-level simulation
---------------------

``make gls`` (outside CI) runs the lines of ``dv/gls/regress.txt`` on the
synthesized netlist of fbk_top. It reuses the netlist in ``build/syn/fbk_top``
and runs synthesis first only when the RTL, the constraints or the synthesis
script is newer. The testbench is the top-level one without change, because
it reaches the engine through its ports alone and needs no define for the
netlist. ``dv/gls/gls.f`` lists the package, the behavioural models of the RAM
macros and the testbench, and the make target adds the netlist and the
platform's functional cell models with their timing blocks off. Unlike the
RTL runs, these start with no random state: every flop and macro word is X
in four states until the logic sets it.

In every gate-level run ``dv/gls/fbk_gls_known_check.sv`` is bound into
tb_top. From the first clock edge after reset is asserted it checks, at both
clock edges, that none of the control outputs is X or Z:

* s_axis_tready_o, m_axis_tvalid_o and m_axis_tlast_o
* pready_o and pslverr_o
* s_axi_awready_o, s_axi_wready_o and s_axi_bvalid_o
* irq_o

It keeps its own tally, apart from the test's "N passed, M failed" line,
prints a "known outputs" summary with the count of unknown edges per output,
and fails the run on any unknown edge. ``make gls`` prints these summaries.
``make gls-rtl`` runs the same list and check on the RTL, also without a
random state, which tells a fault of the design from one of synthesis.

The list holds no_active seed 1 (N_fft 512, records before and after the
first commit, 85,808 cycles) and mf_sizes seed 1 (every N_fft from 256 to
4,096, 584,454 cycles). Both compare every output beat with the class model,
as in the RTL runs. The two runs took 29.5 minutes on the netlist, against
under a minute on the RTL, so the other tests are left to the RTL runs.
