Flameback-DPC known issues
==========================

Each line names an issue, a missed target or a step not yet done, with its
reason. Failing runs stay in the regression list and are named in
``dv/tests/known_failures.txt``, so ``make test`` reports them without
failing. No item below is a data corruption, a lost record or a hang.

Failing tests
-------------

No run is listed in ``dv/tests/known_failures.txt``. mode_switch seeds 1 to
3 and mode_mix seeds 1 and 2 passed in their last runs (``make test-sim``).

Targets and limits
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Accuracy, noise only at 4 LSB
     - The output format's 8 fractional bits alone put the error of a
       record of 4 LSB rms noise 78.8 to 81.7 dB below the record's own
       strongest peak, over the 48 records of the three noise cases
       (``make test-sim``, file_case noise_mf_u1, noise_zmf_u1 and
       noise_umf_u8). The rounding error is fixed while the peak of a noise
       record varies, so records of other sizes and seeds can fall outside
       that range. The 100 dB accuracy target therefore cannot be met for
       such records and is not scored for them. Every other accuracy case
       meets it.
   * - Synthesis timing before buffering
     - ``make synth`` meets setup by the synthesis tool's estimate of the
       layout (+94.1 ps), but before buffering and sizing 523 endpoints
       fail, the worst by 179.8 ps. The worst paths are the rotation selects
       of the inverse transform's SDF stages into their parked words
       (−179.8 ps), the reciprocal square root's quotient into its first
       mantissa (−157.2 ps) and the limb products of the forward transform's
       twiddle multipliers (−152.9 ps), which synthesis builds as chains of
       full adders. The figures vary between synthesis runs of nearly the
       same RTL by tens of picoseconds. Every unit meets setup in its
       layout, so these paths close after buffering and sizing there.
   * - Unit outputs through logic
     - Some unit outputs still leave through a few gates rather than
       straight from a flop, because registering them would change a
       handshake: ``fwd_ready``, ``spec_valid``, ``spec_desc``,
       ``spec_stats`` and ``idle`` of the forward transform, ``pri_accept``,
       ``rd_sof`` and ``rd_valid`` of the ingress, the gain read request of
       egress (8 to 10 levels from its input ports), ``spec_take``,
       ``spec_done``, the read requests and ``wf_start`` of the multiplier,
       and ``wf_req`` and the table-port handshakes of the waveform unit.
       Each meets setup in its unit layout with the 30% port budget. The
       budget is assumed, not taken from a layout of the top.
   * - Latency margin
     - At the mission's point the latency from TLAST to the last output beat
       is 155,457 cycles in real mode and 153,398 in complex mode against
       159,900 (``make test``, mission_latency), a margin of 2.8%.
   * - Latency under backpressure
     - The latency side bounds the latency without output backpressure
       only (*Flameback-DPC specification*, Limits checked at COMMIT). Under
       5% random backpressure a Verilator run of mode_mix seed 1 (eight
       channels, N_fft 1,024, U 8, at the budget's need before its mode-switch
       term became 4,096) had 17 of 40 PRIs end up to 739 cycles above
       PRI_CYCLES, with no record dropped (``make coverage``).
   * - Waveform frame after a wait
     - A waveform frame that has waited 2·PRI_CYCLES starts at the next
       frame boundary and can delay the next PRI by up to U·N_fft cycles,
       which the latency side of the budget does not cover (*Flameback-DPC
       specification*, section Limits checked at COMMIT). At the mission's
       point, with the stream resuming 16 cycles into such a frame and 16
       PRIs exactly PRI_CYCLES apart, no record drops, the first PRI takes
       161,512 cycles in real mode and 161,513 in complex mode, up to 1,613
       above PRI_CYCLES, and the 15 PRIs after it stay within PRI_CYCLES
       (``make test``, wave_after_wait). A probe run outside the list, on the
       RTL before the registered read ports, resumed the stream so that the
       wait ran out among the PRI's channel frames. That PRI took 171,837
       cycles, a delay of the whole frame. With commits at four points of
       the gap and PRIs PRI_CYCLES apart the latency stays at or below
       155,456 cycles (``make test``, wave_gap_latency).
   * - Mode switch in the budget
     - The latency side adds 4,096 cycles for the pause of a real record's
       split pass while a complex record read after it lands, which takes at
       most that record's N_fft + 12. mode_switch seed 3 reads the complex
       record of one-channel PRI pairs (N_fft 1,024, U 2, PRI_CYCLES 28,848
       at the budget's need) from 16 cycles after to 4,096 cycles before the
       real record lands, which needs TLAST beats closer than PRI_CYCLES.
       Only the last pair pauses the split, and its real PRI takes 25,752
       cycles, 1,035 more than with PRIs PRI_CYCLES apart (``make test``,
       mode_switch). That run is the only top-level one that pauses a pass
       mid-way (``c_paused`` under ``make coverage``). With two channels or
       more a record is read at least U·N_fft cycles after the one before
       it, so a pass can pause only at U of 1 or 2, and mode_mix seed 2
       (U 1) held passes before their start under ``make coverage`` but
       paused none. No
       top-level run changes the mode and N_fft together at the budget's
       edge. tb_fwd measures the pause for a 256-point real record and a
       4,096-point complex one.

Layout
------

Every unit is laid out on the RTL as delivered, the two transforms at full
size, with the results in the README (``make pnr-unit``). All seven meet
every layout target at both corners with the clock uncertainty of the
constraints, and all routed netlists are proved equal to the RTL. The whole
engine has no layout with the present RTL and constraints (Full top,
below).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Macro placement rule
     - The RAM macros have their pins on one edge, and the flow moves every
       macro so that its pin edge lies midway between two tracks of the
       layer below its pins (``syn/macro_snap.tcl``). That rule alone was
       not enough for the ``fakeregfile_128x64`` register files: the first
       layouts of ``fbk_inv`` and ``fbk_egress`` with the present
       constraints left 467 and 565 router violations at their pin edges,
       where a track of the layer above crossed the pins. In those two units
       the flow also puts the first track of the layer above as far inside
       the pin edge as the first rule allows (``FBK_SNAP_ABOVE`` in
       ``syn/config.mk``), and both then routed clean. The rule rests on the
       three register files of those layouts, not on a spacing rule we have
       found, and the other units do not use it.
   * - Full top
     - ``fbk_top`` has no layout with the present RTL and constraints
       (``make pnr-top`` was not run again). Its two layouts on earlier RTL,
       with the port delays counted from the ideal clock and no clock
       uncertainty, did not meet the targets. The first routed all 445,153
       nets with no DRC violation but missed setup at WC by 153.9 ps on an
       input path padded by 48 hold buffers. The second left 678 router
       violations at the pin edges of three ``fakeregfile_128x64`` macros
       and one fold RAM, so it has no routed timing. Neither routed netlist
       was proved. The nets between the units are timed by no layout, and
       the clock skew between units is covered only by the setup and hold
       uncertainty of the constraints.
   * - Layout checks
     - Only the router's own DRC is run. No KLayout DRC, no LVS and no
       antenna check beyond the router's have been run on the merged GDS.
   * - Equivalence claim
     - The proofs compare the routed netlist after a reset of two cycles
       with the RTL after its reset, with registers free to be merged or
       moved. They say nothing about the power-up state before the reset.
       The RAM macros are compared at their pins only. The checker pairs a
       flop that drives clear pins only with a library flop of the
       reference, so the layout flow builds the reset synchronizer wrapper
       from library flops (define ``FBK_SYNC_CELLS``) for synthesis and for
       the reference. Simulation, lint and ``make synth`` take the plain
       registers of the same wrapper. The two forms were proved equal by
       hand for one and two stages, outside the flow. Every unit layout in
       the README holds the library flops.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Coverage
     - ``make coverage`` runs the whole list under Verilator in CI, with the
       long runs shortened as ``dv/coverage/overrides.txt`` lists and the
       float-model scoring left to ``make test`` (*Flameback-DPC
       verification*, Coverage). It measured 94.7% of RTL lines and 99.7% of
       branches, with all 43 cover points of the plan hit. ``c_round_up`` in the reciprocal square
       root was shown unreachable by a written reduction and an exhaustive
       run of the design (``make rsqrt-sweep``), not by a formal cover job,
       and left the plan. The sweep runs outside CI, so a change to the
       reciprocal square root must run it again by hand.
   * - Random start and the reset stages
     - A unit's reset stage that starts at 1 behind a top synchronizer that
       starts at 0 sees no falling edge in simulation, so it only clears at
       the first clock edge, where a clear pin in silicon acts at once. The
       top-level testbench therefore holds the engine's assertions off for
       the first two clock edges of the reset. Seen as one RAM wrapper
       assertion at the first edge in file_case seeds 17 and 37.
   * - Formal depth
     - Every proof of ``make formal`` closes by induction except the
       RAM-backed FIFO with the real RAM wrapper, which is bounded at depth
       14 because its register-file tiles make each step slow, and does not
       fill the FIFO. Its control is proved by induction with a behavioural
       RAM of the same timing. The COMMIT bound of 10 cycles is counted over
       cycles in which the table port is idle, and the table-port job
       assumes the scheduler's rule for leaving FREE, which the scheduler
       job proves. The waveform unit has no proof job, so its rule that
       nothing is written to an aborted slot runs in simulation only.
   * - Formal front end
     - Yosys's ``read_slang`` turns a write to an unpacked-array element past
       the array end into a write of unknown data to element 0, where the
       language drops the write. A proof over code with such a write would
       not match simulation, so row 23 of the mutant table is proved by
       elaboration in the synthesis front end instead.
   * - Lint of reset nets
     - The check of reset nets in ``make lint`` sees registers only, so a
       reset that gates combinational logic (as TREADY, AWREADY and the
       FIFO's RAM enables do on purpose) is not checked. Verilator keeps the
       first synchronous read it meets on each net, so the one waiver, on
       the synchronizer's shift, could hide a later read of the top-level
       reset (*Flameback-DPC verification*, Lint).
   * - Mutants
     - Of the 30 deliberate test bugs in dv/mutants/mutants.tsv, rows 21, 22,
       23 and 30 are proved equivalent to the original unit by ``make
       mutants``, so none is waived. Row 21 is equivalent only in its place:
       the proof compares the pre-pass energy from the first start on,
       because the waveform unit reads it only after starting the pre-pass.
       The reset proof of row 30 holds ``rst_ni`` low over two clock edges,
       so both copies start with the unit's reset stage still asserting its
       reset, ties undriven bits to zero in both copies and compares every
       register but the mutated one. Rows 2, 3 and 24 name the renamed stall
       leaf and event signals of their statements. The stall headroom of
       egress is not a row; a copy with IN_FLIGHT one word short fails
       stall_headroom seeds 1 and 2.
   * - Noise publish in the model
     - The model times noise publishes from ``irq_o`` only while no record
       can publish in a cycle that ``irq_o`` cannot show, between a
       NOISE_READY rise and its clear. noise_race clears NOISE_READY within a
       few cycles of each rise, far inside the 196 bins of its records. An
       overrun drop is learnt late, so a test that relies on the timing must
       not overrun. Without that timing the model counts an estimate as
       published once its record's last beat has left and the output is
       empty, which is early by the few cycles the estimator takes.
   * - Interrupt timing in the soak
     - random_soak compares ``irq_o`` with the model exactly and fails on a
       difference of one cycle, but only in cycles in which every enabled
       cause is DROP_INACTIVE, FRAMING, REFUSED_WRITE, WLAST, SWAP_DONE or
       COMMIT_REFUSED. The cycles of SATURATION, SHORT_PRI, DROP_OVERRUN,
       NOISE_READY and SHADOW_READY depend on egress and on the waveform
       computation, which the model cannot see at the ports, and COMMIT_REFUSED
       is left out while a computation runs, because it can end with
       ZERO_ENERGY at any cycle. The soak does not see a fault of ``irq_o``
       in those cycles. The soak sends no faulty table burst, so the count
       edge of a refused or WLAST burst is compared only where a feature test
       happens to read or sample between that edge and the B response.
   * - Register timing left open
     - The moment CNT_RECORDS counts and a retired slot turns FREE while its
       records are in flight is not visible at the ports, so the model takes
       STATUS and the counter as read within the bounds the interface gives.
       The interface leaves free whether a commit's checks see a slot that
       turns FREE during the CMD access in its old or new state, and the
       model takes the state of the access's last cycle, so a run that frees
       the shadow slot during a commit could fail on a legal outcome. An AW
       taken in the cycle in which a commit completes sees the slot as the
       commit left it (commit_mid_burst seeds 1 and 2), and the model decides
       a burst on the shadow slot as it holds it at the W beat that ends the
       burst. Reads of PRI_SEQ and the ACT registers, and the counts and
       interrupt bits of a refused or WLAST burst, are checked exactly.
   * - Gate-level simulation
     - ``make gls`` runs two tests (no_active and mf_sizes, seed 1 each) on
       the synthesized netlist, without delays and from X only. Both pass,
       in 12 and 78 minutes on a machine busy with other jobs.
       Real mode, UMF, ZMF, resets in traffic and the file cases have not
       been run on a netlist, and no routed netlist and no SDF timing has
       been simulated.
   * - Waveform unit checks
     - A review of the waveform unit found two rules that hold by reading
       but have no assertion. The pre-pass and post-pass can still write
       one word in the cycle that carries ABORT, which
       ``a_no_write_after_abort`` does not cover because it starts a cycle
       later. The word is harmless, since the slot turns FREE and its
       loaded lengths are cleared. The write-back of a waveform frame
       reaches the slot's replica words only after the frame's reads,
       because the inverse latency of 16,441 cycles exceeds the longest
       frame, but no assertion orders the two. tb_wave sweeps ABORT from
       ``wf_start`` on only, so an ABORT during the reciprocal square root
       is not run.

Form
----

The same review listed these departures from the house style, none of which
changes behaviour. ``fbk_wave`` keeps its state enum and
``fbk_wave_postpass`` a small packed struct locally rather than in the
package. A few lines of ``fbk_wave.sv`` and ``fbk_fifo.sv`` differ from
Verible's format. The assertions of ``fbk_ram_2p`` and ``fbk_twiddle_rom``
run during reset, since those wrappers have no reset. The read-row register
of ``fbk_ram_2p`` and the rounding controls of ``fbk_wave_postpass``
(``right_q``, ``left_q``, ``half_q``) have no reset. The controls are loaded
at the start of every pass before any use, and the read row only selects
data.

Adaptive engine
---------------

The adaptive engine (``fbk_apc_top``) is built with every unit of its plan
and runs end to end in ``make test``. No item below is a data corruption, a
lost record or a hang. Its runs in ``dv/tests/known_failures.txt`` are
listed there with their reason.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Clock, synthesis
     - ``make synth-unit UNIT=fbk_apc_top`` gives −155.8 ps before
       buffering and +9.2 ps by the synthesis estimate of the layout
       (1,191,843 cells, 666 RAM macros). The failing paths are the
       floating-point adders' normalize and round stages in the solver
       lanes at F = 32: the leading-zero count and shift of a 36-bit sum,
       and the 32-bit round increment, which synthesis builds as a chain. A
       prefix form of the increment was tried and gave no better figure.
       The fix left is a sixth adder stage, which lengthens FP_ADD_LAT and
       so every cycle count of the specification and the budget. The
       multipliers, reciprocal, square root and output conversion meet
       before buffering.
   * - Layout
     - No unit of the adaptive engine has been laid out, and no routed or
       synthesized netlist of it has been proved equal to the RTL or run at
       gate level.
   * - Coverage and formal
     - ``make coverage`` and ``make formal`` cover the pulse-compression
       engine only, so no coverage of the adaptive engine is measured. Its
       top-level testbench also builds under Verilator, where ``make test``
       runs overrun_drop and overrun_drop_pending with assertions on (``make
       test-apc-vlt``). The rest of its list has not been run there.
   * - Deliberate test bugs
     - Rows 10 and 17 of ``dv/mutants/apc_mutants.tsv`` survive their tests
       and are waived as equivalent, with the reason written in the table.
       Both were shown equivalent by reasoning, not by a proof tool.
   * - Cross-check cases at F = 32
     - The five cases that compare the class model with the independent
       Python rendering clamp and saturate at F = 24 but not at F = 32, so
       at F = 32 the clamp and saturation counts are checked by the model's
       self-test and the unit testbenches (forced clamps and overflows), not
       by the cross-check.
   * - Timing checked in windows
     - The top-level testbench checks CNT_SAT, CNT_RECORDS, CNT_CLAMP,
       CNT_FPSAT and their interrupt bits within a few cycles of their
       events, and STATUS bits 2 to 4 only when the engine is idle, because
       the testbench predicts these from the output port. Its random soak
       runs with PRI_CYCLES at its maximum, so budget refusals come only
       from commit_checks and budget.
   * - Untested rules
     - Taps at i >= N left nonzero from an earlier set (the FIR engine
       zeroes them, read in the RTL) and an APB access held through a reset
       are stated in the documents but not run.
   * - Unit ports in reset
     - The solver's ``cmd_ready_o`` is high in the cycle in which its own
       reset stage still holds it, so a command offered then would be lost.
       No unit offers work in that cycle, because all leave reset together,
       and the unit benches offer work from the cycle after. Under Verilator
       with a random start state, the FIR engine's assertions
       ``a_serializer_free`` and ``a_normalized`` fired once on an earlier
       version of its bench, which was not run again.
   * - Budget bound
     - The need overstates the latency by up to about 120 cycles at N = 4,
       K = 2, L = 1,024, because the wait for a channel's matched filter is
       bounded loosely.
   * - Study run time
     - ``make apc-format-study`` took 8 minutes on an idle machine and 19
       minutes on a loaded one, outside CI.
   * - Ingress bench under Verilator
     - The adaptive engine's ingress unit testbench fails about 6,000 data
       checks under Verilator (a record word read as nonzero where zero is
       expected), alike on the RTL before and after the last assertion
       change. It passes in the simulator. The cause has not been looked
       into.
   * - Assertions in unit reset
     - ``fbk_apc_fir``, ``fbk_apc_solver`` and ``fbk_apc_update`` disable
       their assertions on the top's synchronized reset rather than on their
       own reset stage, so the assertions are live in the one cycle before
       the unit's flops leave reset.
   * - CI time
     - The adaptive engine's tests and deliberate test bugs, its Verilator
       build for ``make test-apc-vlt`` and the second Verilator lint run of
       each top add to CI, so a run of ``.ci/run`` takes longer than the
       half-hour aim.
