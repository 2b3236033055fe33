Flameback-DPC design review
===========================

The architecture was reviewed against the requirements before design work
started, by reviewers who worked concrete cases through it. A second review
of the plan added cases R1 to R6. Each row gives the failing case, its
severity, the fix that went into the design and the test or run that covers
it. Tests are named as in the regression list (dv/tests/regress.txt).

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A slot freed at the last emitted beat while egress still read it for
       the rest of the frame. N_rec 100 in a 16,384-bin frame, then an
       immediate reload: extra beats with a second TLAST, the in-flight count
       wrapped and the slot never became FREE again.
     - Critical
     - Register values travel in the descriptor. A slot's count falls only
       when the record's whole frame has left egress. Count underflow is an
       assertion.
     - Count underflow assertion in the scheduler, swap_traffic (fails, see
       the known issues)
   * - 2
     - Twiddle products rounded at the input LSB left an error floor that
       missed the dynamic-range and accuracy targets.
     - Critical
     - 12 fractional bits at the forward input, one spent per active stage.
       Twiddles with 18 fractional bits.
     - tb_fwd, file_case accuracy and dynamic-range cases at every N_fft
       and U
   * - 3
     - One bit of growth per radix-2 stage does not bound I and Q, so a
       clipped full-scale tone overflowed 28 bits.
     - Major
     - 29-bit forward words and 58-bit spectrum buffers.
     - fullscale_tone, tb_fwd
   * - 4
     - MF and UMF padded with zeros lost the circulant wrap, so the last MF
       bins lost gain and MF noise came out 0.43 dB low.
     - Major
     - The record reader repeats the kept samples after N_rec (MF window
       fill). COMMIT checks that the fill fits.
     - file_case tutorial_n500_m80_u1 and u8, noise_mf_u1, noise_umf_u8,
       mf_sizes
   * - 5
     - The budget counted inverse cycles only, and a waveform frame going
       first pushed the last bin past the next PRI.
     - Major
     - Latency counts read, forward, split and inverse. The waveform frame
       goes in the idle gap (see R5).
     - mission_latency, overload_wave
   * - 6
     - Changing only M needed a full replica reload, and without it the
       pre-pass read the old spectrum as samples.
     - Major
     - Register sets are separate from slots. A waveform commit needs the
       replica loaded up to L_u since the slot was freed.
     - commit_rules, swap_traffic
   * - 7
     - A table burst in flight when COMMIT arrived was half written, and the
       slot computed from a mix of old and new samples.
     - Major
     - Bursts are accepted or refused whole at AW. COMMIT holds PREADY low
       until every accepted burst has its B response, with AWREADY low.
     - commit_mid_burst
   * - 8
     - An all-zero or never-written replica gave E_u = 0, and the slot went
       active.
     - Major
     - The loaded-length check refuses the commit, and zero energy returns
       the slot to FREE with a cause.
     - commit_rules
   * - 9
     - Under overload a channel frame was always ready, so the waveform frame
       never started and every further commit was refused.
     - Major
     - A waveform frame that has waited 2·PRI_CYCLES takes the next frame
       boundary.
     - overload_wave
   * - 10
     - A reset of the block alone in mid-burst lost the AW, and the master's
       remaining W beats were paired with its next burst.
     - Major
     - W beats only after their AW. The table master and the stream consumer
       must be reset with the block or drained first (see R6).
     - reset_traffic, reset_ports
   * - 11
     - At small U the forward side limits the rate, and a check counting
       only inverse cycles passed a configuration that cannot meet its PRI.
     - Minor
     - The budget check counts the forward side too.
     - budget
   * - 12
     - The real and complex equivalence failed when the complex run blanked
       the converted record again.
     - Minor
     - The equivalence feeds the converted record with M = 0 and
       N_rec = N_fft.
     - file_case real_equivalence_n512_u2 and its complex counterpart
   * - R1
     - ABORT returned a COMPUTING slot to FREE while its waveform frame was
       still inside the inverse. A new replica and commit could then receive
       the aborted frame's spectrum.
     - Major
     - After ABORT the slot stays COMPUTING until the frame has left the
       inverse, and its write-back is suppressed.
     - abort_frame
   * - R2
     - A write high-water mark accepted a replica with holes. Bursts refused
       while the slot was RETIRED left old spectrum words as samples.
     - Major
     - The loaded length counts contiguous entries from 0, is cleared when
       the slot becomes FREE and advances only by OKAY bursts that start at
       or below it. The gain table uses the same rule.
     - commit_rules (replica hole), gain_table (gain-table hole)
   * - R3
     - Shadow registers written after COMMIT changed a set that had already
       been checked.
     - Major
     - An accepted COMMIT copies the shadow set into a pending set, and only
       that copy becomes active.
     - commit_rules
   * - R4
     - ZMF records could wrap near-range echoes into the far bins when
       N_rec + F > N_fft + M.
     - Major
     - COMMIT also requires N_rec + F <= N_fft + M for the ZMF window.
     - commit_rules, zmf_window
   * - R5
     - A waveform frame started late in the idle gap delayed the next PRI's
       first channel frame past the latency target.
     - Major
     - The waveform frame starts only directly after the last channel frame
       of a PRI, or after waiting 2·PRI_CYCLES. An earlier fix also let it
       start whenever nothing was upstream, which still allowed a start late
       in the gap (R8).
     - overload_wave, mission_latency, wave_gap_latency
   * - R6
     - After a reset of the block alone, a table master that was not reset
       kept sending the cut burst's W beats, which were written at the next
       burst's address with OKAY.
     - Major
     - The recovery claim was dropped. The table master must be reset with
       the block or drained first, as the interface document states.
     - reset_ports

Later findings
--------------

The faults below were found after the design had been built: by reading the
budget check against the requirements, by probe runs of the mission's point,
by unit layouts and synthesis timing, and by reading the RTL and the interface
document against each other. Each one changed the design or its
specification, so they are kept in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R7
     - The compute budget counted throughput only. A configuration accepted
       at PRI_CYCLES 34,493 (overload_wave) showed a latency of 47,477 cycles
       from TLAST to the last output beat.
     - Major
     - COMMIT also checks a latency side, an upper bound on that time built
       from the forward, inverse and egress latencies, the record pairing of
       the two spectrum buffers, one mode switch and a waveform frame placed
       by the start rule.
     - budget, budget_latency (sweep over N_fft, U, channels and mode, with
       latency measured for every accepted configuration), mission_latency
   * - R8
     - A waveform commit issued 151,100 cycles after a PRI's TLAST at the
       mission's point started its frame late in the idle gap, because
       nothing was upstream. The next PRI's latency was 171,247 cycles
       against 159,900.
     - Major
     - The frame starts only back to back with a PRI's last channel frame,
       or after waiting 2·PRI_CYCLES.
     - wave_gap_latency, mission_latency, overload_wave
   * - R9
     - In the unit layouts the clock reached the launching flops about
       600 ps late across a die of RAM macros, and unit outputs behind logic
       missed setup: ``evt_o`` of the ingress by 319.0 ps and the replica read
       data of the waveform unit by 479.9 ps at WC.
     - Major
     - The ingress events, the replica, gain and fold read data of the
       waveform unit and the spectrum read data leave their unit from a
       register. Each consumer takes the data one cycle later, and the
       latency side of the budget counts the extra cycles.
     - make pnr, every test of make test, tb_fwd (two-cycle spectrum read)
   * - R10
     - ``adv`` left egress from one register and drove every enable of the
       stall domain, including the write enables of the inverse's delay
       lines, and missed by 147.0 ps before buffering.
     - Minor
     - A root register in egress and one register level of leaves in every
       unit, with copies per group of loads. The egress FIFO headroom counts
       the extra level (IN_FLIGHT).
     - stall_headroom, stall_pri, backpressure; a copy with IN_FLIGHT one
       word short fails stall_headroom seeds 1 and 2 on ``a_headroom`` and
       ``a_fifo_no_overflow``
   * - R11
     - The synchronized reset left the top's synchronizer and reached every
       control register of the engine, and a unit's ``rst_ni`` had no input
       delay in its layout, so recovery and removal were timed nowhere. The
       request enables of the RAM wrapper had no reset at all.
     - Major
     - A one-flop reset stage in every unit, of the same depth everywhere,
       so that every unit leaves reset in the same cycle, three cycles after
       ``rst_ni`` rises. The unit layouts give ``rst_ni`` an input delay and
       time recovery and removal. The RAM wrapper resets its enables.
     - reset_ports, reset_traffic, port_edges, make pnr (recovery and
       removal), make gls
   * - R12
     - The interface did not fix which PRI takes a newly READY slot. A
       TUSER beat one cycle before ``irq_o`` showed SHADOW_READY already
       switched, while the model switched from the cycle of the rise.
     - Minor
     - The interface states the swap window, the lag of STATUS, PRI_SEQ and
       the ACT registers, and the event timing of every interrupt cause and
       counter, and the model follows it exactly.
     - swap_window (TUSER beats at −3 to +3 cycles), swap_traffic,
       irq_causes
   * - R13
     - A waveform frame that has waited 2·PRI_CYCLES starts at the next
       frame boundary. When the stream resumes just as it starts, the next
       PRI waits for the frame.
     - Minor
     - None. No record drops and the PRIs after it return within
       PRI_CYCLES. The latency of that PRI is listed in the known issues.
     - wave_after_wait (mission's point, both modes, 16 PRIs)
   * - R14
     - A complex record read just before a real record lands makes the
       split pass of the real record wait for it, about N_fft + 4,143
       cycles instead of the N_fft that the latency side adds.
     - Minor
     - The split pass now stops only while a complex record lands, from 10
       cycles before its first bin to its last, and resumes where it
       stopped. The statistics keep their bounds per buffer. The real record
       is delayed by at most the complex record's N_fft + 12 cycles (R15).
     - tb.fwd seed 1 (complex records read 0 to 4,000 cycles after a real
       one, at five size pairs), mode_switch seeds 1 to 3
   * - R15
     - The review of the R14 fix: a commit that changes the mode to complex
       and N_fft upwards at one PRI start pauses the last real record for
       the larger record's landing, beyond the N_fft of the real set that
       the latency side added. A 256-point real record read 10 cycles
       before a 4,096-point complex one was delayed 4,107 cycles.
     - Minor
     - The latency side adds 4,096, the largest N_fft, to every
       configuration, which the mission's point still passes (L = 159,584
       of 159,900).
     - tb.fwd seed 1 (256 then 4,096 points), budget, budget_latency,
       commit_rules at the new need

Adaptive engine
---------------

The plan of the adaptive engine was reviewed in the same way before its
design started (A1 to A6). Once the units and the documents existed, a second
review worked cases through the specification, the interface and the
microarchitecture of the adaptive engine alone (A7 to A17), and the
integration of the units found two more (A18, A19). Tests are named as in the
adaptive engine's regression list (dv/apc/tests/regress.txt), where
``file_case`` runs carry the case folder they stream.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - With one shadow and one active waveform, a commit during PRI n made
       its remaining batches use the new waveform, so one record mixed two
       sets, and a bank released at its last load let a third PRI need a
       set that was gone.
     - Critical
     - Every record bank has its own set, copied at the PRI start and read
       by every unit. The bank and its set are released after the PRI's
       last final estimate.
     - tb_apc commit_race seeds 1 to 3, random_soak
   * - A2
     - A real-mode beat carries no mode, so a real stream would be taken as
       complex words and give no peak.
     - Major
     - The engine takes complex beats only, and the interface says so.
     - None in simulation (*Flameback-APC interface*, Input stream)
   * - A3
     - The masking target failed for some short codes for reasons of the
       algorithm, not of the RTL.
     - Major
     - Sidelobe and masking targets are stated for LFM waveforms at N = 16
       and 32, together with the float64 model's figures.
     - file_case apc_sidelobes_* and apc_masking_* at K = 0 and K = 2
   * - A4
     - At the record's end the zero-filled model reads zeros where the
       DPC's MF reads its circulant fill, so the last cells lost noise
       power (−0.066 dB over the window).
     - Minor
     - The specification states the zero-filled model. The noise target
       and the equality with the DPC apply to cells whose span lies on
       kept samples.
     - file_case apc_noise_n32_k0, apc_mfpair_n27_k0 with the DPC's
       file_case 101
   * - A5
     - σ² = 2^−100 passed COMMIT, and an all-zero record then pushed
       sᴴA⁻¹s above the format.
     - Minor
     - COMMIT refuses σ² outside 2^−16 to 2^40. An overflow saturates and
       is counted.
     - tb_apc commit_checks, tb.solver (forced overflow)
   * - A6
     - At K = 0 the budget counted one matched filter, and the loader left
       the trailing block of the previous batch.
     - Minor
     - The need counts every channel's matched filter and the output. The
       trailing block starts from zero.
     - tb_apc budget, tb.solver (back-to-back batches of other N)
   * - A7
     - The estimate RAM held two channel contexts, while stage-major
       processing keeps every enabled channel's ρ from stage to stage. With
       channels 0 and 2 at K = 2, channel 0's stage 2 read channel 2's ρ.
     - Critical
     - Eight contexts, one per channel, in 16 arrays.
     - file_case runs with eight channels at K >= 2, tb_apc throughput
   * - A8
     - The significand width was not settled: F = 24 misses the accuracy
       target at N = 16 and 32, and a wider F does not fit the 64-bit RAM
       words that the documents stated.
     - Major
     - F = 32, and every RAM word is sized from the format's width.
     - Every bit-exact run at F = 32, make apc-format-study
   * - A9
     - At F = 28, σ² at a tenth of the noise power gives 64.0 dB at N = 32,
       below the 70 dB target, although COMMIT accepts it.
     - Major
     - F = 32 (89.9 dB there).
     - make apc-format-study
   * - A10
     - NEED after a commit refused before its budget check had no defined
       value.
     - Minor
     - NEED is written only when every check before BUDGET passed.
     - tb_apc_regs
   * - A11
     - The interface said both that a refused read counts and that reads
       have no side effects.
     - Minor
     - A refused read counts like any refused access.
     - tb_apc_regs, tb_apc commit_checks
   * - A12
     - The counter timing of output events was not given, and the clamp
       increment per cycle was misstated.
     - Minor
     - Output events count at the end of the cycle after the beat. Up to
       three FP_SATURATED counts and one clamp per cycle.
     - tb_apc_regs (increments per cycle); tb_apc checks the output
       counters' values within a few cycles of their events, not the cycle
   * - A13
     - A commit that shortens PRI_CYCLES can leave the last PRI of the old
       set holding its bank when the second PRI of the new set starts.
     - Minor
     - Stated as an outcome: that PRI is dropped and counted.
     - None (*Flameback-APC interface*, Where requests meet)
   * - A14
     - For N < 8 the matched filter runs eight taps per lane, so taps at
       i >= N left from an earlier set would enter x_0 unless masked.
     - Minor
     - The FIR engine zeroes every tap at i >= N (read in the RTL).
     - None that leaves such taps nonzero
   * - A15
     - An APB access held through reset runs after it on the reset
       registers, so a held COMMIT is refused with RANGE.
     - Minor
     - Stated in the interface, as for the pulse-compression engine.
     - None that holds an access through reset
   * - A16
     - FP_SATURATED could count a saturated solved cell once or twice.
     - Minor
     - An estimate counts only its own operations.
     - tb.update
   * - A17
     - The acceptance of a PRI start against a bank release, the edges of
       STATUS bit 4 and the acceptance of a one-beat PRI were not stated.
     - Minor
     - Stated in the interface and the microarchitecture.
     - tb_apc_ingress (releases in the cycle of a start and of a close); the
       edges of STATUS bit 4 are not checked to the cycle
   * - A18
     - Masked lanes of a short last batch read record words past the
       captured span, which the bank never wrote, so unknown words reached
       the y row and the solver lanes and their assertions fired.
     - Minor
     - The y row is zero past the captured span, in the RTL, the class
       model and the microarchitecture.
     - file_case runs from a four-state start, tb.fir
   * - A19
     - The count of saturated lag-sum columns did not say whether columns
       used only by masked lanes count, and the RTL and the model
       disagreed on short batches.
     - Minor
     - Only lag sums that a cell of the window uses count.
     - tb.fir
