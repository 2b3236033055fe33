Flameback-DPC known issues
==========================

Each line names an issue, a missed target or a step not yet done, with its
reason. Failing runs stay in the regression list and are named in
``dv/tests/known_failures.txt``, so ``make test`` reports them without
failing.

Failing tests
-------------

No run is listed in ``dv/tests/known_failures.txt`` at present.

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
       frame after a commit made while no PRIs arrived, and no latency
       figure has been taken for it. With PRIs exactly PRI_CYCLES apart at
       the mission's point in real mode and commits 151,000, 1,000, 70,000
       and 128,000 cycles after a PRI's TLAST, the latency stayed at or
       below 155,453 cycles against 159,900 (``make test-sim``,
       wave_gap_latency).
   * - Mode switch in the budget
     - The latency side adds N_fft once for a switch from real to complex
       mode, the wait of the split pass of a real record until the complex
       record read after it has landed. When the complex record is read just
       before the real one lands, that wait can reach N_fft + 4,144 cycles.
       Both cases need records of two PRIs in the forward transform at once,
       which the latency side rules out while TLAST beats are at least
       PRI_CYCLES apart. This was found by reading the RTL and has not been
       seen in a run.

Layout
------

These come from ``make pnr`` on an earlier state of the RTL, before the
register stages on the RAM write paths, the registered ROM index, the APB
decode register and the waveform start rule. The units have not been laid
out again since.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - fbk_ingress setup
     - Setup slack at WC is −319.0 ps on the second attempt (``make pnr-unit
       UNIT=fbk_ingress``), on the path from ``open_nrec_q`` through the
       event logic to the output ``evt_o``. The clock reaches the launching
       flop 600.7 ps late through a 13-level tree across a die of 32 RAM
       macros (230,000 um²). The output budget is 1,313 ps from the ideal
       clock (70% of the period), which leaves 712 ps for 1,031 ps of logic
       and wire. A registered ``evt_o``, or port budgets that count the clock
       latency of the receiving unit, are the likely fixes. The first
       attempt, with a 2 um macro halo, still had 18,000 tracks of overflow
       after 20 global route iterations and was stopped.
   * - fbk_wave setup
     - Setup slack at WC is −479.9 ps (``make pnr-unit UNIT=fbk_wave``) on
       the path from a replica RAM's row register ``row_q`` through the read
       mux over the slot's macros to the output ``rep_rd_data_o``. The clock
       reaches ``row_q`` 646 ps late, which leaves 667 ps of the 1,313 ps
       output budget for 1,147 ps of mux and wire. The first attempt, with a
       2 um macro halo, gave −468.0 ps on the same kind of path, the best
       figure so far. A register stage after the read mux is the likely fix.
   * - Reduced transforms
     - ``fbk_fwd`` and ``fbk_inv`` are laid out with ``FBK_REDUCED_SIZE``
       (256 and 1,024 points) and still hold 78,025 and 70,739 cells, because
       their short delay lines stay in flops at every size. Their full-size
       builds (111,684 and 106,563 cells, 47 and 55 macros) have not been
       laid out.
   * - Full top
     - ``fbk_top`` has not been laid out, so the nets between the units, the
       reset synchronizer and the reset tree of the whole engine are not
       timed. At unit level ``rst_ni`` has no input delay and its recovery
       and removal checks are not timed, and the port budgets of 30% of the
       period are assumed, not taken from the top.
   * - Layout checks
     - Only the router's own DRC is run. No KLayout DRC, no LVS and no
       antenna check beyond the router's have been run on the merged GDS.
   * - fbk_inv equivalence
     - The proof of the routed ``fbk_inv`` (reduced size) gave no answer
       (exit 2), so the unit fails ``make pnr-unit UNIT=fbk_inv`` although
       its layout meets every target. With the reset held for two cycles the
       search stopped at its budget after 1,337 s (``EQ_WALL_S=1500``), and
       an earlier try was stopped after 958 s. Both times 1,331 registers
       found no partner. The checker suggests letting registers that the
       reset leaves unset take any value after it, which weakens the claim
       and has not been tried. The other six units are proved.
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
