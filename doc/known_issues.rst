Flameback-DPC known issues
==========================

Each line names an issue, a missed target or a step not yet done, with its
reason. Failing runs stay in the regression list and are named in
``dv/tests/known_failures.txt``, so ``make test`` reports them without
failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason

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
     - ``make synth`` gives a worst setup slack of +13.9 ps by the synthesis
       tool's estimate of the layout, after one round of fixes (the first run
       gave −14.5 ps). Before buffering, wide nets still miss by up to
       2,099.8 ps: the table port's write data and the waveform unit's
       address into 64 replica RAM macros, the twiddle ROM index, the APB
       read mux and the input magnitude compare. They need a register stage
       per RAM row group and a registered ROM index. Place and route has not
       been run, so no figure is sign-off.
   * - Latency margin
     - At the mission's point the latency from TLAST to the last output beat
       is 155,452 cycles in real mode against 159,900 (mission_latency), a
       margin of 2.8%.
   * - Waveform frame in the gap
     - The latency side of the budget does not cover a waveform frame whose
       request arrives after a PRI's last channel frame has started. The
       start rule then lets the frame begin at any time in the idle gap,
       also just before the next PRI's first channel frame, which waits for
       the whole frame. In a probe run of the mission's point (real mode,
       PRI_CYCLES 159,900) with a waveform commit of the same sizes issued
       151,100 cycles after a PRI's TLAST, the next PRI's latency was 171,247
       cycles, against 155,451 for the PRIs around it. The same probe with
       the overload_wave configuration at its new budget (PRI_CYCLES 48,736)
       gave 63,791 cycles against 47,479. A frame that starts only at the
       boundary directly after a PRI's last channel frame, or after waiting
       2·PRI_CYCLES, would fall inside the latency side. That rule lives in
       the spectral multiplier and has not been changed.
   * - Mode switch in the budget
     - The latency side adds N_fft once for a switch from real to complex
       mode, the wait of the split pass of a real record until the complex
       record read after it has landed. When the complex record is read just
       before the real one lands, that wait can reach N_fft + 4,144 cycles.
       Both cases need records of two PRIs in the forward transform at once,
       which the latency side rules out while TLAST beats are at least
       PRI_CYCLES apart. This was found by reading the RTL and has not been
       seen in a run.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Coverage
     - ``make coverage`` builds the testbench under Verilator and runs the
       top-level list, but a full run takes longer than CI's budget, so it
       is not in CI. On 13 of its 71 runs it measured 88.1% of RTL lines and
       95.9% of branches (target 90%), with 15 of 41 cover points hit. The
       full figure has not been measured.
   * - Verilator assertion
     - Under Verilator, ``a_info_stable`` in the waveform unit fires while
       the slot information is steady, which a probe traced to the
       simulator's sampling of ``$past`` and ``$stable``. With a random start,
       mf_sizes seed 2 also shows 74 assertions at the first clock edge under
       Verilator only. Neither occurs in the simulator that runs ``make
       test``.
   * - Formal depth
     - The scheduler and spectrum-buffer proofs are bounded (depth 50 and 24)
       because induction did not close. The RAM-backed FIFO proof is bounded
       at depth 10.
   * - Mutants
     - Of the 30 deliberate test bugs, 26 are caught. Two are waived as
       equivalent (rows 21 and 22 of dv/mutants/mutants.tsv). Rows 23 and 30
       survive and are equivalent by reasoning (a write past an array end,
       and a register read only under a valid bit), but no equivalence proof
       has been run, so they stand here.
   * - APB access held through reset
     - The interface does not say when an APB access completes whose setup
       phase fell in a reset of the block alone. The block takes the first
       cycle after the release as the setup phase and completes the access in
       the second cycle, without error. reset_ports checks for that reading,
       which the interface document should state, or else require the APB
       master to be reset with the block.
   * - Swap timing in the model
     - With SHADOW_READY as the only enabled cause, the model swaps at the
       first PRI whose TUSER beat comes in or after the cycle in which
       ``irq_o`` rises. The interface does not say how many cycles the engine
       takes from a TUSER beat to its swap decision, so a TUSER beat within a
       cycle or two of READY can be predicted at the wrong PRI. No run has
       been seen to hit that window, and no test aims at it.

Steps not yet done
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Reason
   * - Place and route
     - ``make pnr`` is not set up. syn/config.mk holds the flow settings,
       untested.
   * - Equivalence and gate-level simulation
     - No synthesized netlist has been checked against the RTL or simulated.
