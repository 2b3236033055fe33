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
other enabled cause is predicted low, the first cycle R in which ``irq_o``
shows it gives the model the swap rule of *Flameback-DPC interface*, section
Swap and status timing. A PRI whose TUSER beat comes in cycle R − 1 or later
takes the new slot, and one in cycle R − 2 or earlier runs on the old one.
The model only sees R one cycle after the beat of cycle R − 1, so it takes a
start that could meet READY without the swap and keeps the state from before
it. When ``irq_o`` rises in the next cycle it takes the start again, this time
with the swap, and a PRI of one beat is closed only once its start is
decided. swap_traffic and swap_window run this way, with SHADOW_READY as
their only enabled cause. A DROP_INACTIVE of the start as first taken is
raised only two cycles after its beat, so ``irq_o`` in the next cycle is not
affected by it. A CMD or IRQ_ENABLE write in the cycle of a start that
turns out to swap is reported as an error, because the model cannot order
the two.

Register reads are predicted with the timing of *Flameback-DPC interface*.
A read returns the value held in its first access cycle, so a read that
completes in cycle c sees the events of cycle c − 2 and earlier. The model
keeps the interrupt bits and the counters as they stood at the start of the
last two cycles for this. An event sets its bit at the end of its own cycle,
and a W1C clear that completes in that cycle loses to it. The four input
stream causes (DROP_OVERRUN, DROP_INACTIVE, FRAMING and SHORT_PRI) are queued
when their beat is seen and are counted and raised two cycles later, or three
for the second SHORT_PRI of a TUSER beat that is itself a one-beat short PRI.
A read of IRQ_STATUS, CNT_FRAMING or CNT_INACT in those cycles is checked
exactly.

A refused register access counts and sets REFUSED_WRITE at the edge that
completes it. A refused commit sets COMMIT_REFUSED and CAUSE one edge earlier,
so ``irq_o`` already shows the bit in the cycle in which PREADY is high. The
model only learns of the refusal from that completed access, so it then sets
the bit in the state it holds for the current cycle as well. No other access
can complete at the edge before, so no W1C clear can meet it. A table burst
is scored at the W beat that ends it: its WLAST beat, an early WLAST, or beat
AWLEN without WLAST. With that beat in cycle w, CNT_REFUSED, CNT_WLAST and
their interrupt bits count at edge w + 1, whenever the B response comes, and
the monitor checks that the B handshake is no earlier than that edge.
Whether the burst is refused for its slot is decided on the shadow slot as
the model holds it at that beat, because the interface does not say whether
an AW taken in the cycle in which a COMMIT completes sees the slot before or
after the commit. A write of SH_NFFT, SH_U or SH_LU is decided on the shadow
slot of its first access cycle, as the interface states.

STATUS shows a PRI start when the read completes in the third cycle after the
TUSER beat or later, and a READY slot when it completes in the cycle after
``irq_o`` first shows it or later. For this the model keeps the STATUS value
from before each PRI start of the last three cycles. PRI_SEQ and the ACT
registers change with STATUS, so a read of them is predicted from the same
values kept from before each start and checked exactly. The slot that a swap
retires turns FREE two cycles after the TUSER beat when none of the PRIs it
ran can still be in flight, which the model only knows when it has accepted
none on that slot. A read that completes in the third cycle after the beat then shows
RETIRED and one in the fourth shows FREE. Otherwise the moment is not visible
at the ports, and the model takes each STATUS read as the truth for that
transition and for the end of a computation without ``irq_o``, so tests poll
STATUS before they rely on one. A FREE is accepted only from the fourth cycle
after the swap, and not before the fourth cycle after the last PRI of the slot
closed. A read that shows a slot READY while the model still has it COMPUTING
saw a state that held two cycles earlier, so a PRI start since then would
already have taken the slot, and the model reports that as an error.
SWAP_DONE is set one cycle after the TUSER beat, so IRQ_STATUS and ``irq_o``
show it from the second cycle after the beat.

The publish of a noise estimate is timed the same way. An interrupt event
sets its bit at the end of its cycle, so ``irq_o`` shows a publish in the
next cycle, the first whose start holds the new estimate. While NOISE_READY
is enabled and clear, and every other enabled cause is predicted low, the
model takes the next record in output order as published in the cycle before
``irq_o`` rises. It then checks every NOISE_LO read exactly against the
estimate held at the start of the read's first access cycle, the cycle
before PREADY. noise_race runs this way and clears NOISE_READY as soon as
``irq_o`` shows it. Between a rise and its clear ``irq_o`` cannot show a
publish, so the model stays exact only while no record can publish in such a
cycle. A record cannot publish before its PRI has closed, and we take it that
it publishes no sooner after the record before it than it has bins, because
egress takes one bin per cycle. Once a record could have published unseen, or
a PRI was dropped for lack of a record bank, the model falls back until the
next reset. An estimate then counts as published once a later record has
left egress or the output has drained, and each read before that is checked
against every value it may hold. Tests that read the noise registers without
NOISE_READY enabled therefore drain the output and wait 20 cycles first.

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
(bit-exact at every size, with mixed sizes, stalls and resets),
``tb_rsqrt`` and ``tb_wave``. ``tb_inv`` also sends a run
of 72 smallest frames back to back, which fills the frame-header FIFO past
half. ``tb_fwd`` also starts a record in the cycle that releases the other
spectrum buffer, twice at every size, and reads complex records at set gaps
after real ones so that they land before, during and after the real
record's split pass. ``tb_wave`` sweeps ABORT cycle by cycle across the
start of the waveform frame and its end, with the stall leaf low in about a
quarter of the frame's cycles, and checks the cause and that nothing is
written to an aborted slot. The testbench also builds under Verilator.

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
tb_wave             ABORT at every cycle around the waveform frame's start
                    and end, and the spectrum shift of undisturbed frames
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
irq_causes          Every interrupt cause, W1C and the enable mask, and a
                    FRAMING event set at the edge of its clear (it wins) and
                    one edge before it (it is cleared)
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
abort_race          ABORT swept in single cycles across the end of a waveform
                    computation, into the post-pass and the cycle of its end
noise_race          NOISE_LO read back to back while its channel publishes
                    estimates, so that a capture meets a publish, with
                    NOISE_READY alone on ``irq_o`` timing each publish
port_edges          APB setup phase in the last cycle of reset, W1C clear of
                    FRAMING during stray beats, a table beat with a partial
                    strobe
count_both          A PRI start in the cycle a record of the same slot leaves
                    egress, swept in single cycles around it
zmf_stall           ZMF blind-range gains under 60% output backpressure
range_ends          The largest replica at U·N_fft = 16,384 with every sample
                    at full scale (E_u = 2^45 read back), N_fft 4,096 with
                    U 4, N_fft 256 with U 8 and M 255, and a table beat at
                    the replica table's last address
swap_window         A TUSER beat at each offset from three cycles before to
                    three cycles after ``irq_o`` first shows SHADOW_READY,
                    with the set each PRI ran on and STATUS read in every
                    cycle around the PRI start and around READY
wave_after_wait     A waveform commit at the mission's point with no input
                    until its frame has waited 2·PRI_CYCLES and started, then
                    16 PRIs exactly PRI_CYCLES apart from the frame's 16th
                    cycle, in both modes. No record drops, and every PRI stays
                    within L of the latency side plus U·N_fft
mode_switch         Real and complex mode in turn, by a register commit before
                    every PRI, with every PRI's latency within PRI_CYCLES.
                    Seed 1 runs at the mission's point and seed 2 at the
                    budget's need of a one-channel configuration where the
                    latency side binds. Seed 3 adds PRI pairs whose complex
                    record is read from 16 cycles after to 4,096 cycles
                    before the real record lands, by a TLAST less than
                    PRI_CYCLES after the real PRI's. Such a PRI is bounded
                    from the time it was due, PRI_CYCLES after the TLAST
                    before it, and every other PRI from its own TLAST
mode_mix            Mode and window drawn for every PRI by a register commit,
                    at 4 to 8 channels, N_fft 512 or 1,024 and U 4 or 8 (U 1 in
                    seed 2), with PRI_CYCLES at the need or up to 0.5% above
                    it. Three runs of 40 PRIs, under 5% output backpressure,
                    without it, and without it with early PRIs. An early TLAST
                    comes N_rec + 64 cycles or more, but less than PRI_CYCLES,
                    after the one before, and the next TLAST at least
                    PRI_CYCLES after the early PRI's due time. Every other
                    TLAST comes PRI_CYCLES after the one before or up to a few
                    thousand cycles more. No record drops, and every PRI
                    without backpressure stays within PRI_CYCLES of its TLAST
                    or of the time it was due. The specification bounds the
                    latency only without backpressure, so under it the test
                    reports the PRIs above PRI_CYCLES
stall_headroom      TREADY held low for 100 to 40,000 cycles across input PRI
                    starts and ends, output record ends and waveform frames,
                    single ready cycles between short holds, and short random
                    backpressure, at N_fft 256 and 1,024 in both modes. Every
                    PRI comes out whole or is counted in CNT_OVERRUN, and at
                    least 10 holds of 100 cycles or more start with a beat
                    waiting on the output
random_soak         Random register sets committed under traffic, with refused
                    commits, swaps, aborts, stalls, framing errors, overruns
                    and resets, and every started PRI accounted for
==================  ===========================================================

swap_window cannot know in advance the cycle in which ``irq_o`` will rise, so
it measures the computation time of each of its two sets first. The time is
fixed for one configuration with the engine idle, but a slot committed with
nothing active computes sooner, so the set of slot 0 is measured again once
slot 1 is active. Each commit then releases its TUSER beat at the predicted
cycle plus the wanted offset, and the offset is checked after the fact. A
beat that lands elsewhere is still checked as a case of the offset it hit,
the prediction is corrected from the measured time and the offset is tried
again, up to four times. The sets differ in their channels (one channel and
two), so the beat count of each PRI in the output stream shows which set it
ran on. STATUS is read back to back from about 14 cycles before to 14 cycles
after the predicted rise, and the first read is placed so that one read
completes a chosen number of cycles after the beat. Further commits are
aimed at the cycles still missing until reads have completed in every cycle
from the start to five cycles after it and from two cycles before the rise
to three after it. The log lists the offsets and read cycles hit.

The cases cover accuracy at every N_fft and U with strong, noise-only and
weak inputs, the dynamic-range target over 600 weak targets, noise power in
MF, ZMF and UMF, the tutorial's N = 500, M = 80 example at U = 1 and U = 8,
real mode with the real and complex equivalence, and the blind-range gain
table computed from the tutorial's gain definition. Each case directory was
written by ``dv/pymodel/gen_cases.py`` and says so.

random_soak runs 24 groups of PRIs on each of seeds 1 to 5. Each group draws
a register set with ``randomize()``: the mode, the window, M, N_rec, the
channel mask, the noise gate and a PRI_CYCLES at the compute budget or up to
half above it. A waveform group also draws new sizes (N_fft from 256 to
2,048, mostly up to 1,024, U from 1 to 8 and U·N_fft up to 8,192), loads a
new replica and gain table while PRIs run and makes a waveform commit. Any
other group makes a register commit on the active slot's sizes. The commit
comes in the middle of an input PRI or in the gap between two. A group can
also try copies that COMMIT must refuse: one cycle or more below the budget,
an empty mask, M or N_rec out of range, a fill or gain-table shortfall, a
replica loaded in part, a commit while one is pending, and a waveform commit
into the retired slot while its records are still in flight. Each cause is
checked against the model's rule as well as against the engine. Around the
commit a group can abort it, hold the output low while records are due until
the next PRI has started, send stray beats and short, long and unterminated
PRIs, send PRIs far faster than PRI_CYCLES, or reset the block in
mid-traffic. After a reset an input beat, a table burst, an APB setup phase
and a ready output all meet the first cycle the interface allows.

READY comes after the waveform frame, which follows the last channel frame
of a PRI, so with PRIs PRI_CYCLES apart the records before a swap have
usually left egress. A waveform group therefore mostly starts one PRI early,
while the computation runs, and the swap PRI early again, into that PRI's
output. Each group forces the first feature of a shuffled list that has not
come up yet, until all have, and the run fails if any of them did not come
up, a swap with old records in flight among them.

Every output beat, register read and table response is scored by the class
model, as in the other tests. A background process reads random registers
and clears random interrupt bits during traffic, and ``irq_o`` is compared
exactly with the model in every cycle in which every enabled cause is one
whose timing the model knows (DROP_INACTIVE, FRAMING, REFUSED_WRITE, WLAST,
SWAP_DONE, and COMMIT_REFUSED while no computation runs). A difference of a
single cycle fails the run. The test samples ``irq_o`` after the model has
taken the cycle's port events, so that a refused commit is already in the
bits the model holds for that cycle. Each refused copy of a commit is preceded
by a W1C clear of COMMIT_REFUSED, so that the cycle in which the refusal sets
it is compared whenever the bit is enabled. The log gives the count of
enabled bits that rose in compared cycles, by cause.

At the end of every group the output is drained and the test checks that
the PRIs started since the last reset equal the accepted ones plus
CNT_OVERRUN and CNT_INACT, that each channel has one record out for every
accepted PRI that enabled it, that CNT_RECORDS equals the records out and
that the noise registers hold the model's estimates. A group without a
waveform commit, a stall, an injected error, a reset or more than 5%
backpressure must drop no PRI.

The test keeps to the model's timing rules (Models, above). SHADOW_READY is
the only enabled cause from a waveform commit until its swap, so ``irq_o``
gives the model the cycle of READY. A slot is loaded or committed again only
after STATUS has shown it FREE. Noise registers are read exactly only after
the output has drained, and during traffic only while every record in flight
has at least 64 bins. NOISE_READY is never enabled, because the overrun drops
that the test provokes would mislead the model's publish tracking. Note that
CNT_RECORDS counts a record once its whole frame of U·N_fft bins has left
egress, up to U·(N_fft − N_rec) cycles after its last beat, so the check
polls it. ``+SOAK_GROUPS`` sets the number of groups.

The five runs took 5.2 to 6.7 million cycles and started 658 PRIs in all,
of which 560 were accepted. ``irq_o`` was compared in 0.7 to 2.6 million
cycles of each run, and 16 COMMIT_REFUSED rises fell in compared cycles.
``make test-sim`` ran all five in 4 min 30 s with 2 jobs, build included, on
a machine shared with other jobs.

Lint
----

``make lint`` runs Verilator with ``-Wall`` and slang on both tops. With
assertions in, the disable iff of the assertions samples a reset net, as do
the properties of ``a_release_in_order``, ``a_tready_high`` and
``a_ready_in_reset_low``, and Verilator reports such a net as SYNCASYNCNET.
The ``-Wall`` runs therefore waive that warning, and a second Verilator run
per top compiles the assertions out (``FBK_NO_ASSERT``) and checks it alone,
so a register that samples a reset net on the clock alone fails lint. The one
waiver in ``rtl/`` is the shift of the two-stage synchronizer in
``fbk_rst_sync``, whose first stage is data for the stage that drives the
reset.

Verilator keeps only the first synchronous read that it meets on each net, so
the waiver would also hide a later read of the top-level reset if Verilator
met the shift first. Verilator does not look at combinational logic either,
so a reset that gates TREADY, AWREADY or the FIFO's RAM enables is not
checked.

Coverage
--------

``make coverage`` measures line, branch and cover-point coverage of the whole
regression list under Verilator, since the simulator of ``make test`` counts
none. It builds each testbench of the list once (``tb_top``, ``tb_fwd``,
``tb_inv``, ``tb_rsqrt`` and ``tb_wave``), runs every line of ``dv/tests/regress.txt``
with its seeds, random start and plusargs, ``COV_JOBS`` at a time (the core
count unless given), merges the data and writes ``build/coverage/report.txt``.
The float-model check of the file_case runs is left to ``make test``, but
every run must still pass, with no assertion fired. Runs listed in
``dv/tests/known_failures.txt`` are reported as known, as in ``make test``.

The target fails when any run fails or writes no data, when RTL lines or
branches fall below 90%, when any cover point written in ``rtl/`` (every
``FBK_COVER``) is not hit or is missing from the data, or when a section of
the report is missing. Lines and branches are Verilator's own points, counted
over ``rtl/`` without the RAM models and the generated twiddle table, which
``dv/coverage/coverage.vlt`` leaves out of the build. Every other exclusion
is a line of ``dv/coverage/exclusions.txt`` with its reason.

Six runs are shortened under coverage only, by ``dv/coverage/overrides.txt``.
Nine runs are shortened under coverage only, by ``dv/coverage/overrides.txt``.
mission_latency seeds 1 and 2 run 24 and 64 PRIs of 159,900 cycles in ``make
test``, and under coverage both run 2 latency PRIs per mode and 2 PRIs under
5% backpressure (``+PRIS=2 +LATENCY_PRIS=1``). This reaches the same real and
complex paths, the latency check and the backpressure path. Each run then took
about 140 s with 3 jobs on a shared machine, against about 6 minutes at 4
PRIs. wave_gap_latency keeps only its commit late in the gap, with 5 PRIs
instead of 11 (``+WAVE_POINTS=1``), and budget_latency measures one PRI per
sweep point instead of three (``+BUDGET_PRIS=1``). Both keep every check of
their commits, swaps and latencies, and both shortened forms were run under
the simulator and passed. wave_after_wait runs real mode alone with two PRIs
after the pause instead of both modes with 16 (``+WAIT_MODES=1
+WAIT_PRIS=2``), which keeps the frame's start after its wait, the PRI that
meets it and the swap. mode_switch seed 1 runs three PRIs instead of ten
(``+SWITCH_PRIS=3``). Both shortened forms passed under the simulator, in
1,702,560 and 547,074 cycles. Under coverage, with 2 jobs, these two took 320
and 101 s, and the two stall_headroom runs, which are not shortened, 290 and
257 s. The evaluation code is compiled at -O1 in small files, and the
constructor and initial code stays at -O0.
the simulator and passed. random_soak runs 12 of its 24 groups on each seed
(``+SOAK_GROUPS=12``). Its groups force each feature until it has come up, so
the shortened runs still reach every feature and check. A full run of seed 1
took 667 s under coverage with one job on a shared machine, and the five
shortened runs took 301 to 458 s each with 2 jobs and passed with no
assertion fired (``make coverage ONLY='^tb\.random_soak\.'``). On their own
they reached 92.0% of RTL lines and 98.2% of branches. The evaluation
code is compiled at -O1 in small files, and the constructor and initial code
stays at -O0.

Two faults that showed only under Verilator were fixed at their cause. A
``$past`` inside a generate loop shares one sampling register between the
loop's iterations, so ``a_info_stable`` in the waveform unit compared slot 1
with slot 0's history. The check is now written once per slot
(``a_info_stable_0`` and ``a_info_stable_1``). Verilator also merges the
assignments of one time step, so when the test's own reset and the reset edge
at 1 ps both fell at time zero, some random starts showed no reset edge and
the synchronizer began released. The test now starts 2 ps in. Both are shown
by stand-alone cases in ``dv/coverage/cases`` (``make coverage-cases``).

When the plan had 41 cover points, the feature tests and unit testbenches
alone hit 31 of them.
The five tests abort_race, noise_race, port_edges, count_both and zmf_stall
were added for the ABORT race, the noise capture race, an access right after
reset, a W1C clear racing an event, a partial strobe, a PRI start racing a
record's end and a gain read after a stall. The run of smallest frames in
``tb_inv`` fills the frame-header FIFO past half.

``make coverage`` measured 94.7% of RTL lines (535 of 565 points) and 99.7%
of branches (871 of 874), with all 43 cover points of the plan hit, so the
target passes. The lowest file is the reciprocal square root, with 48 of its 73
line points, which this run did not look into further.

Two cover points needed more than the feature tests:

* ``c_claim_on_done`` in ``fbk_spec_buf`` is a record claiming one buffer in
  the cycle the multiplier releases the other. In ``tb_fwd`` the multiplier
  side can hold its release until the next record's first word is on the
  input and then release in that cycle. It waits on the word itself rather
  than on a flag of the sending process, because the two processes wake on
  the same clock edge in no fixed order. A section of ``tb_fwd`` sends pairs
  of records at every size, the first of a pair complex in one pair and real
  in the other, and holds the release of the first for the second. Every
  seed thus hits the point at least 10 times, and the random holds elsewhere
  add a few more. The test counts these cycles itself and fails below 10.
* ``c_round_up`` in ``fbk_rsqrt`` is the final test rounding the Newton
  estimate up. It is unreachable and has left the plan, listed in
  ``dv/coverage/unreachable.txt``. The report still gives its count, and
  ``make coverage`` fails if it is ever hit.

The argument for ``c_round_up`` has a written part and an exhaustive part.
The energy E enters the seed, the three Newton steps and the rounded estimate
gm0 only through the scaled energy x = floor(E * 2^(24-q)), which lies in
[2^22, 2^24]. The exponent q (with the parity of log2 U) and the exponent eg
do not reach gm0. The first pass of the final test rounds up when
(2 gm0 + 1)^2 * E <= 2^(q+36). Because E * 2^(24-q) >= x, this implies
(2 gm0 + 1)^2 * x <= 2^60, which is the same test for the smallest energy
of that x (E = x * 2^20 with q = 44). So it is enough to run every x once at
its smallest energy. The one exception is x = 2^22, which only a truncated
energy just above 2^(q-2) gives. The sweep runs it at E = 2^42 + 1, and
because that test fails, gm0 >= 2^18. Then (2 gm0 + 1)^2 * E > 2^(q+36) for
every E above 2^(q-2), so no energy of that x rounds up either.

``make rsqrt-sweep`` runs the exhaustive part: the ``sweep`` test of
``tb_rsqrt``, in four runs listed in ``dv/tests/sweep.txt``, starts the
design once for each of the 12,582,913 values of x (with E = 2^42 + 1 for
x = 2^22), checks every result against the class model and counts the
cycles in which the final test rounds up or down. It fails if any round-up
is seen. It found no round-up and 59,607 round-downs, with every result
equal to the model, and took about 2.5 minutes with 2 jobs. It is kept out
of the regression list for its length and must be run again after any
change to the seed table, the Newton steps or the rounding of
``fbk_rsqrt``. No SymbiYosys cover job was tried for this point, because
we did not expect the nine chained Newton products and the test's products
over some 57 cycles to close in reasonable time. The line that adds the
round-up stays in the design and stays uncovered.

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
its row one at a time, in the order of the regression list, until one fails.
The first failing run kills the mutant, and a mutant that passes them all
survives. A row that cannot be caught because the bug does
not change behaviour is proved equivalent instead, by the check its result
column names: ``equiv_induct`` for a change of logic, an induction miter from
reset for a change of reset value, and identical elaboration in the synthesis
front end for row 23. The configurations lie in ``dv/mutants/eq``. A proof
that cannot run or does not pass fails the target. When RTL edits move a
line, the script looks for the old text elsewhere in the same file. If it
stands on exactly one line, that line is used and its number reported, and
``scripts/mutants.py --renumber --table dv/mutants/mutants.tsv`` writes such
numbers into the table. If it stands on several lines, the row is refused,
because the script cannot tell which copy the bug was drawn on. A refused row
names the lines that hold the text and fails ``make mutants`` before any
mutant runs, and ``--renumber`` leaves its line as it is and fails too, so
the line must be stated by hand.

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
first commit, 126,154 cycles) and mf_sizes seed 1 (every N_fft from 256 to
4,096, 1,116,738 cycles). Both compare every output beat with the class model,
as in the RTL runs. The two runs took 46 minutes on the netlist, against
under a minute on the RTL, so the other tests are left to the RTL runs.
