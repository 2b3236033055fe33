Flameback-DPC known issues
==========================

Each line names an issue, a missed target or a step not yet done, with its
reason. Failing runs stay in the regression list and are named in
``dv/tests/known_failures.txt``, so ``make test`` reports them without
failing.

Failing tests
-------------

mode_switch seed 3 fails its latency check, for the reason given under Mode
switch in the budget below. Its other checks pass, including the comparison
of every output beat.

Targets and limits
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Accuracy, noise only at 4 LSB
     - The output format's 8 fractional bits alone put the error 80.8 dB
       below the strongest peak of a 4 LSB rms noise record, so the 100 dB
       accuracy target cannot be met for such records and is not scored for
       them (file_case noise_mf_u1). Every other accuracy case meets it.
   * - Synthesis timing
     - ``make synth`` gives a worst setup slack of +27.8 ps by the synthesis
       tool's estimate of the layout, after two rounds of fixes. Before
       buffering 1,268 endpoints fail, the worst by 587.1 ps. The wide nets
       into the replica and gain RAM macros, the APB read mux and the input
       magnitude compare no longer fail, and the twiddle ROM index is
       registered beside each table. What still fails before buffering is
       logic with a high fan-out inside a unit: the table lookup of the
       twiddle ROM in the inverse's stage 13 (−587.1 ps, and −223.3 ps in
       the first round's run, as synthesis maps the table differently from
       run to run), the real-mode split's ROM (−175.8 ps, which registering
       its index did not improve) and the even and odd cycle flag of the
       inverse's RAM delay lines (−170.8 ps). Place and route has not been
       run, so no figure is sign-off.
   * - Stall fan-out
     - ``adv`` leaves egress from one register, and synthesis buffers its
       fan-out. A timing report from that register on the netlist of
       ``make synth``, run by hand because the target does not report it,
       found every path met before buffering in the first round's run
       (+274.8 ps) and a miss of 147.0 ps in the final run, through the
       write enables of the inverse's flop delay lines. The layout estimate
       meets. If layout confirms the miss, ``adv`` needs a registered
       distribution tree, with the egress headroom raised by its depth.
   * - Ingress bank writes
     - The ingress writes each record bank (16 macros) straight from its
       beat and count registers, without a register per macro group. It
       misses by 28.2 ps before buffering in the final run, and the record
       reader would need a two-cycle read to take such a register.
   * - RAM request registers
     - The request registers per macro row group in the single-port RAM
       wrapper (``GROUP_ROWS``) have no reset, because the wrapper has no
       reset port. They take the idle request that their drivers hold during
       the synchronized reset, so a clean start needs the clock to run for
       the two cycles of the reset synchronizer, which the interface already
       requires. Found by reading the RTL, not by a failing run; the
       gate-level runs from X saw no unknown output.
   * - Latency margin
     - At the mission's point the latency from TLAST to the last output beat
       is 155,454 cycles in real mode against 159,900 (mission_latency), a
       margin of 2.8%.
   * - Waveform frame after a wait
     - A waveform frame that has waited 2·PRI_CYCLES starts at the next
       frame boundary and can delay the next PRI by up to U·N_fft cycles,
       which the latency side of the budget does not cover (*Flameback-DPC
       specification*, section Limits checked at COMMIT). This needs PRIs
       that come faster than PRI_CYCLES, or a stream that resumes within the
       frame after a commit made while no PRIs arrived. With PRIs exactly
       PRI_CYCLES apart at the mission's point in real mode and commits
       151,000, 1,000, 70,000 and 128,000 cycles after a PRI's TLAST, the
       latency stayed at or below 155,453 cycles against 159,900 (``make
       test-sim``, wave_gap_latency). When the stream resumes 16 cycles into
       such a frame, the first PRI takes 161,509 cycles in real mode and
       161,510 in complex mode, up to 1,610 above PRI_CYCLES, and the 15
       PRIs after it stay within PRI_CYCLES, with no record dropped (``make
       test-sim``, wave_after_wait). A probe run outside the list resumed the stream in
       real mode 2·PRI_CYCLES after the commit, about 16,500 cycles before the
       frame started, so that the wait ran out among the PRI's channel frames.
       That PRI took 171,837 cycles, a delay of the whole frame.
   * - Mode switch in the budget
     - The latency side adds N_fft once for a switch from real to complex
       mode, the wait of the split pass of a real record until the complex
       record read after it has landed. When the complex record is read just
       before the real one lands, the wait is about N_fft + 4,143 cycles.
       This needs records of two PRIs in the forward transform at once,
       which the latency side rules out while TLAST beats are at least
       PRI_CYCLES apart, and which the spectrum buffers rule out at the
       mission's point. mode_switch seed 3 sets it up with one channel at
       N_fft 1,024, U 2 and PRI_CYCLES 25,776, the smallest the budget
       accepts, by a complex PRI whose TLAST comes 5,166 cycles after the
       real PRI's. The real PRI then takes 29,880 cycles from TLAST to its
       last output beat, 4,104 above PRI_CYCLES, and the complex PRI 26,762
       (``make test-sim``, mode_switch). With a gap two cycles longer the
       complex record is read after the real one lands and the real PRI takes
       24,714 cycles, as it does with PRIs PRI_CYCLES apart. Whether the latency side must hold for such a pair is
       open, because the specification promises it only for TLAST beats at
       least PRI_CYCLES apart.

Layout
------

Every unit was laid out on the current RTL, before the unit reset stages and
the other timing changes now in progress, the two transforms at full size.
All of them but ``fbk_ingress`` and ``fbk_wave`` meet every layout target.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - fbk_ingress setup
     - Setup slack at WC is −68.8 ps on the current RTL (``make pnr-unit
       UNIT=fbk_ingress``), on the path from the input ``s_axis_tdata_i``
       to the magnitude register ``beat_re_mag_q``. The older run missed by
       319.0 ps on the output ``evt_o``, which now meets.
   * - fbk_wave setup
     - Setup slack at WC is −288.0 ps on the current RTL (``make pnr-unit
       UNIT=fbk_wave``), on the path from a replica RAM's row register
       ``row_q`` through the read mux over the slot's macros to the output
       ``rep_rd_data_o``. The older run gave −479.9 ps on the same kind of
       path, with the clock reaching ``row_q`` 646 ps late. A register stage
       after the read mux is the likely fix.
   * - Unit reset timing
     - A unit's ``rst_ni`` now has the port budget of a data input, and the
       layout report fails a unit on negative recovery or removal slack or
       on a corner without these figures. All seven units have been laid
       out with it, and all meet recovery and removal, the closest being
       removal at BC in ``fbk_sched`` (+31.7 ps). The report gives the worst slack only. A count by
       hand on the routed ``fbk_fwd`` found a recovery check on 999 of its
       1,998 clear and set pins. The other 999 are the unused pins of the
       same flops, each tied off by a tie cell.
   * - fbk_inv routing
     - The first full-size layout of ``fbk_inv`` (``make pnr-unit
       UNIT=fbk_inv``) ended with 57 router violations, all on metal 4 at the
       pin edge of one register file of the record headers, and the final
       extraction refused the layout for its 6 shorts, so it gave no timing.
       That macro moved 9 nm routed clean by hand, and the flow now moves
       every macro to put its pin edge midway between two tracks
       (``syn/macro_snap.tcl``). The next full-size layout, with every macro
       moved so, routed clean and met every target. The layouts of
       ``fbk_wave`` (196 macros) and ``fbk_egress`` (2), with their macros
       moved the same way, routed clean as well. Why the first
       position failed, while a like macro beside it at almost the same
       offset routed clean, is not understood, so the move is a rule found on
       one case and may not hold for the whole engine.
   * - Unit reset stages in the proof
     - A one-flop or two-flop reset stage inside a unit, tried on a copy of
       ``fbk_sched``, stops the equivalence proof with no answer (exit 2):
       the checker finds that the stage's flop, which drives the clears, has
       no partner of its own in the RTL. Other settings of the job that keep
       the claim did not help, and the one the checker offers drops its
       guard against pulses on the clears. Until this is solved, every unit
       with such a stage is expected to fail ``make pnr-unit`` on its proof
       (*Team tools*, Unit reset stages).
   * - Full top
     - ``fbk_top`` has not been laid out, so the nets between the units, the
       reset synchronizer and the reset tree of the whole engine are not
       timed, and the port budgets of 30% of the period are assumed, not
       taken from the top. ``make pnr-top`` holds the settings for a first
       try and has not been run.
   * - Layout checks
     - Only the router's own DRC is run. No KLayout DRC, no LVS and no
       antenna check beyond the router's have been run on the merged GDS.
   * - Equivalence claim
     - The proofs compare the routed netlist after a reset of two cycles
       with the RTL after its reset, with registers free to be merged or
       moved. They say nothing about the power-up state before the reset.
       The RAM macros are compared at their pins only.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Coverage
     - ``make coverage`` runs the whole list under Verilator in CI, with the
       two mission_latency runs shortened and the float-model scoring left
       to ``make test`` (*Flameback-DPC verification*, Coverage).
       It measured 92.4% of RTL lines and 99.2% of branches, with all 40
       cover points of the plan hit, and passes. ``c_round_up`` in the reciprocal
       square root was shown unreachable by a written reduction and an
       exhaustive run of the design (``make rsqrt-sweep``), not by a formal
       cover job, and left the plan. The sweep runs outside CI, so a change to
       the reciprocal square root must run it again by hand, and the line
       that rounds up stays uncovered (*Flameback-DPC verification*,
       Coverage). With 3 jobs on a shared machine the target took 35
       to 40 minutes; its runs took 4,374 CPU seconds and its builds about 12 CPU
       minutes, which we expect to be about 12 minutes on 8 free cores,
       above the 10 minutes aimed at. This was not measured on 8 cores.
       The runs of wave_after_wait, mode_switch and stall_headroom, added
       since, took 1,124 s more when run on their own with 2 jobs (``make
       coverage`` with ONLY set to them), and the whole target has not been
       run with them.
   * - Verilator assertion
     - Both Verilator-only faults were traced to the simulator and fixed.
       ``a_info_stable`` fired because Verilator shares a ``$past`` register
       between the iterations of a generate loop, so the check is now
       written once per slot. The 74 assertions at the first edge of a
       random start came from two reset assignments at time zero that
       Verilator merged, so the test now starts after the reset edge. No
       run fires an RTL assertion under Verilator except reset_ports (a
       known failure), which fires ``AccessHeldA`` in the register block
       after its own first failure. That firing has not been looked into.
   * - Formal depth
     - Every proof of ``make formal`` closes by induction except the
       RAM-backed FIFO with the real RAM wrapper, which is bounded at depth
       14 because its register-file tiles make each step slow, and does not
       fill the FIFO. Its control is proved by induction with a behavioural
       RAM of the same timing. The
       COMMIT bound of 10 cycles is counted over cycles in which the table
       port is idle, and the table-port job assumes the scheduler's rule for
       leaving FREE, which the scheduler job proves. The waveform unit has no
       proof job, so its rule that nothing is written to an aborted slot runs
       in simulation only.
   * - Formal front end
     - Yosys's ``read_slang`` turns a write to an unpacked-array element past
       the array end into a write of unknown data to element 0, where the
       language drops the write. This was seen on the mutant of row 23 and on
       a small probe. A proof over code with such a write would not match
       simulation, so row 23 is proved by elaboration in the synthesis front
       end instead.
   * - Mutants
     - Of the 30 deliberate test bugs in dv/mutants/mutants.tsv, rows 21, 22,
       23 and 30 are proved equivalent to the original unit by ``make
       mutants``, so none is waived. Row 21 is equivalent only in its place:
       the proof compares the pre-pass energy from the first start on,
       because the waveform unit reads it only after starting the pre-pass.
       The reset proof of row 30 starts both copies with their registers
       that have no reset at zero, and its induction step covers every state
       in which the copies agree. The other 26 rows are caught by their
       tests (``make mutants``: 30 passed, 0 failed).
   * - Noise publish in the model
     - The model times noise publishes from ``irq_o`` only while no record
       can publish in a cycle that ``irq_o`` cannot show, between a
       NOISE_READY rise and its clear. It relies on two rules that the
       interface and the specification now state: an interrupt bit shows
       from the cycle after its event, and a record publishes no sooner
       after the record before it than its number of emitted bins.
       noise_race clears NOISE_READY within a few cycles of each rise, far
       inside the 196 bins of its records. An overrun drop is learnt late, so
       a test that relies on the timing must not overrun. Without that
       timing the model counts an estimate as published once its record's
       last beat has left and the output is empty, which is early by the
       few cycles the estimator takes (three in noise_race seed 1).
   * - Swap timing in the model
     - With SHADOW_READY as the only enabled cause, the model swaps at the
       first PRI whose TUSER beat comes in or after the cycle in which
       ``irq_o`` rises. The interface does not say how many cycles the engine
       takes from a TUSER beat to its swap decision, so a TUSER beat within a
       cycle or two of READY can be predicted at the wrong PRI. No run has
       been seen to hit that window, and no test aims at it.
   * - Interrupt timing in the soak
     - random_soak compares ``irq_o`` with the model and fails only on a
       difference that lasts three cycles. The model raises SWAP_DONE in the
       cycle of the TUSER beat and COMMIT_REFUSED in the cycle in which the
       refused CMD access completes. The engine sets SWAP_DONE one cycle
       later and COMMIT_REFUSED one cycle earlier, and the interface does not
       say which cycle is the event's in either case. Such differences are
       counted and printed instead. The five runs of ``make test-sim`` showed
       12 of them, one to four per seed, each of one of these two kinds. Any
       other fault of ``irq_o`` that lasts one or two cycles would be missed
       in the same way.
   * - Gate-level simulation
     - ``make gls`` runs two tests (no_active and mf_sizes, seed 1 each) on
       the synthesized netlist, without delays and from X only. The netlist
       is too slow for the whole list (the two runs took 40 minutes), so
       real mode, UMF, ZMF, resets in traffic and the file cases
       have not been run on a netlist. No routed netlist and no SDF timing
       has been simulated.
