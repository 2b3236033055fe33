# Flameback-DPC

Flameback-DPC is an eight-channel digital pulse-compression engine for
dual-polarization phased-array weather radar, written in SystemVerilog. It
computes the normalized matched filter of *Demystifying Pulse Compression in
Weather Radar* by fast convolution: a forward transform of up to 4,096 points
per channel record, a product with the conjugate replica spectrum replicated U
times and scaled by sqrt(U/E_u), and an inverse transform of up to 16,384
points. One clock, 533 MHz target in ASAP7.

The repository also holds its adaptive companion, Flameback-APC (top
`fbk_apc_top`, [below](#adaptive-engine-flameback-apc)), which replaces the
matched filter inside a host-chosen window of range cells by the reiterative
MMSE estimator of Blunt and Gerlach. Both tops share the RAM wrappers, the
FIFO, the reset synchronizer and the PRI framer in `rtl/common`.

The pulse-compression engine is release 1.0: every feature of the requirements is built, and no
item of [doc/known_issues.rst](doc/known_issues.rst) is a data corruption, a
lost record or a hang.

```
            +-----------+   +-------------+   +--------------+   +-----------+   +----------+
 AXIS in -->|  ingress  |-->|   forward   |-->|   spectral   |-->|  inverse  |-->|  egress  |--> AXIS out
 256 bit    |  framer   |   |  transform  |   |  multiplier  |   | transform |   |          |    64 bit
            | bank A, B |   | buffers 0,1 |   +--------------+   +-----------+   +----------+
            +-----------+   +-------------+          ^   ^          |                ^
                                   ^ folded tables   |   | replica  | waveform       | gain table
                                   +-----------------+---+----------+ spectrum       |
 AXI4 write (64 bit) ----------->  |  waveform unit, slots 0 and 1                   |
                                   +-------------------------------------------------+
 APB4 -------------------------->  scheduler and registers (to every unit) --> irq_o
```

## Features

- AXI4-Stream input, 256 bits: one complex sample period for eight channels,
  TUSER marks the PRI start and TLAST its end. Blanking of the first M
  samples, short-PRI padding, framing-error and overrun counting.
- MF and ZMF windows, with the MF-window fill that makes the fast convolution
  equal the tutorial's circulant matched filter on every emitted bin.
- Radix-2² single-path delay feedback transforms, 256 to 4,096 points forward
  (full growth, 29-bit words) and 256 to 16,384 points inverse (28-bit words,
  per-stage conditional scaling from record statistics).
- Real-input mode for a single ADC: two real samples per beat, converted by
  the tutorial's bijective split (h0 = 1, hN = −1) after the forward
  transform. A register commit switches between real and complex mode at any
  PRI start.
- A compute-budget check at every commit that refuses a configuration whose
  PRIs cannot finish within PRI_CYCLES.
- Two waveform slots loaded through an AXI4 write port, with the replica
  spectrum computed in the inverse transform's idle time, a correctly rounded
  reciprocal square root for the normalization, and swaps at PRI boundaries.
- APB4 registers with a shadow set, commit checks, counters and an interrupt.
  The C header is `sw/fbk_regs.h`.
- AXI4-Stream output, 64 bits (32-bit I and Q with 8 fractional bits), TUSER
  with channel, PRI sequence number and saturation flag.
- One reset pin, synchronized at the top and staged once more in every unit,
  so that all units leave reset together three cycles after its release.

Every target not yet met, and every known limit, is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
| --- | --- |
| [doc/specification.rst](doc/specification.rst) | What the engine computes, bit for bit |
| [doc/interface.rst](doc/interface.rst) | Ports, registers, table port, reset |
| [doc/microarchitecture.rst](doc/microarchitecture.rst) | Units and their interfaces |
| [doc/design_review.rst](doc/design_review.rst) | Review findings and the tests that cover them |
| [doc/verification.rst](doc/verification.rst) | Testbench, models and test list |
| [doc/known_issues.rst](doc/known_issues.rst) | Known issues and unmet targets, both engines |
| [doc/apc/specification.rst](doc/apc/specification.rst) | Adaptive engine: arithmetic bit for bit, number-format study, cycle counts, compute budget |
| [doc/apc/interface.rst](doc/apc/interface.rst) | Adaptive engine: ports, registers, commands, reset |
| [doc/apc/microarchitecture.rst](doc/apc/microarchitecture.rst) | Adaptive engine: units and their interfaces |
| [doc/apc/verification.rst](doc/apc/verification.rst) | Adaptive engine: models, testbenches, cases |
| [tools/README.rst](tools/README.rst) | The team tools and the steps they run |
| [syn/README.rst](syn/README.rst) | Constraints and flow settings |

## Build and test

```
make lint      # Verilator -Wall and slang on both tops
make elab      # synthesis front end on both tops: no latch, loop, undriven or multiply driven net
make test      # float-model self-tests, unit and top-level tests of both engines
make formal    # SymbiYosys proofs at small sizes
make mutants   # deliberate test bugs of both engines, each run against its test
make apc-format-study  # the adaptive engine's number-format study (outside CI)
make coverage  # line, branch and cover-point coverage of the whole list under Verilator
make rsqrt-sweep  # every scaled energy of the reciprocal square root (outside CI)
make synth     # full-design synthesis at the slow corner (outside CI)
make gls       # top-level tests on the synthesized netlist from X (outside CI)
make pnr       # layout of each unit at two corners, routed-netlist equivalence (outside CI)
make pnr-top   # layout of the whole engine (outside CI)
```

CI runs `.ci/run`, which installs the Python packages and runs `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`.
Coverage and formal cover the pulse-compression engine only so far (see the
known issues).
The simulator, synthesis, the router and the equivalence checker are the
team's own tools, named only in `tools/`. `make pnr-unit UNIT=fbk_egress` lays
out one unit, and [syn/README.rst](syn/README.rst) lists the units and their
sizes.

## Measured results

All figures come from the targets named beside them, run on this tree with
the simulator at 533 MHz clock cycles. The synthesis figures are the
synthesis tool's own estimate of the layout at the slow ASAP7 corner. The
routed figures are per unit, in the table after this one, because the whole
engine meets in neither of its two layouts.

| Target (requirements) | Measured | Where |
| --- | --- | --- |
| Accuracy: error power at least 100 dB below the strongest peak, every N_fft and U | 107.2 to 133.2 dB (strong target, −20 dBFS noise and weak inputs) | `make test`, file_case accuracy cases |
| Dynamic range: target 90 dB down recovered within 0.2 dB | worst 0.127 dB over 600 weak targets, N_fft 256 to 4,096 | `make test`, file_case dynamic_range cases |
| Noise at 4 LSB rms kept within 0.05 dB | MF −0.003 dB, ZMF central bins +0.000 dB, UMF (U = 8) +0.006 dB | `make test`, file_case noise cases |
| Tutorial's N = 500, M = 80 example: peak sidelobe within 0.1 dB of the float model | 15.243 dB at U = 1, 15.139 dB at U = 8, equal to the float model | `make test`, file_case tutorial cases |
| Gain and resolution within 1% | 17.404 dB and 2.682 bins (201 m), within 6.1e-6 of equation 26 per bin | `make test`, file_case tutorial cases |
| Eight channels, N_fft 2,048, U 8, 300 us PRI: finish within one PRI | 155,457 cycles (real), 153,398 (complex), of 159,900 | `make test`, mission_latency |
| No record dropped over 64 PRIs under 5% backpressure | none dropped, 512 records | `make test`, mission_latency seed 2 |
| Finish within one PRI with waveform commits late in the gap and at three other points | 155,456 cycles worst, of 159,900 | `make test`, wave_gap_latency |
| Mode switched every PRI at the mission's point and at the budget's edge | 155,457 of 159,900 and 24,718 of 28,848 cycles | `make test`, mode_switch seeds 1 and 2 |
| Mode drawn at random for every PRI, several channels near the budget | 120 PRIs per seed, none over PRI_CYCLES without backpressure (13 of them early), none dropped | `make test`, mode_mix seeds 1 and 2 |
| Waveform frame started after a wait of 2·PRI_CYCLES, 16 PRIs after it | none dropped, first PRI 161,512 cycles (over PRI_CYCLES, see the known issues), the rest within it | `make test`, wave_after_wait |
| Compute budget rejects what cannot finish in the PRI | every accepted point of a sweep over N_fft, U, channels and mode within PRI_CYCLES (worst 0.957 of it), and refused one cycle below its need | `make test`, budget_latency |
| Output backpressure held across PRI boundaries | every beat checked, every PRI out whole or counted in CNT_OVERRUN, seeds 1 and 2 | `make test`, stall_headroom |
| Constrained-random soak of every feature | 5 seeds, 661 PRIs started, 537 accepted, 2,698 records, 56 swaps, 21 aborts, 8 resets in traffic; every beat, register read and counter checked, `irq_o` compared with the model exactly in 9.9 million cycles, every accepted PRI out and every other one counted | `make test`, random_soak |
| Coverage: 90% of RTL lines and of branches, every cover point hit | 94.7% of lines, 99.7% of branches, 46 of 46 cover points (c_round_up shown unreachable, out of the plan) | `make coverage` |
| Proofs of ordering, ownership and progress | 9 of 9 jobs pass, 8 by induction and one bounded at depth 14 | `make formal` |
| 30 deliberate test bugs | 26 caught by their tests, 4 proved equivalent, none waived | `make mutants` |
| 533 MHz in ASAP7 | worst setup slack −7.6 ps by the synthesis estimate (a waveform unit path that meets in the unit's layout), −146.3 ps before buffering | `make synth` |
| 533 MHz in ASAP7, routed, WC and BC corners | met by all 7 units, the transforms at full size, reset recovery and removal included (table below); the whole engine misses setup at WC by 153.9 ps in its first layout, and its second leaves 678 router DRC violations | `make pnr`, `make pnr-top` |
| Area and macros | 327,332 um², 339,058 cells, 332 RAM macros | `make synth` |
| Synthesized netlist from X: every output beat equal to the class model | passed, mf_sizes seed 1 (78,612 checks, 1,116,738 cycles, 33 min) and no_active seed 1 (5,250 checks, 126,154 cycles, 13 min), on the netlist of this tree | `make gls` |
| Control outputs never X or Z from the first clock edge after reset assertion | passed, no unknown control output at any of 2,485,780 clock edges of both runs | `make gls` |

### Layout of the units

Each row comes from `make pnr-unit UNIT=<unit>` (also run by `make pnr`,
which prints the table in this form): the routed layout at the slow (WC) and
fast (BC) ASAP7 corners with a 1,876 ps clock, and the proof that the routed
netlist equals the RTL. The target is every net routed, no router DRC
violation, and no negative setup, hold, recovery or removal slack at either
corner. Slack is in ps, area is that of the standard cells and of the RAM
macros in um², and time is synthesis plus layout in seconds, on a machine
busy with other jobs. Every unit is laid out at full size, on the RTL of this
tree. `fbk_fwd` was laid out again after the change to its split pause,
statistics and spectrum buffers, and `fbk_sched` after the change to its
commit check. Their netlists hold the library-cell form of the reset
synchronizer wrapper that the proofs use (see
[tools/README.rst](tools/README.rst)). The other five layouts were made before
the wrapper got that form, so their netlists hold the plain registers of the
wrapper, and their proofs (`make pnr-eq`, the last step of `make pnr-unit`)
were run again with the reference of this tree. `fbk_wave` met on its second
attempt, with a larger setup repair margin.

| Unit | WC setup / hold | BC setup / hold | WC recovery / removal | BC recovery / removal | Cells | Macros | Area, cells + macros | Nets routed, DRC | Time | Equivalence | Result | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `fbk_sched` | 396.3 / 29.6 | 892.7 / 20.6 | 1,285.5 / 43.7 | 1,312.8 / 27.7 | 10,938 | 0 | 1,653 | 11,511 of 11,511, 0 | 7 + 120 | proved, 10 s | pass | `make pnr-unit UNIT=fbk_sched` |
| `fbk_ingress` | 31.6 / 57.1 | 441.7 / 9.6 | 936.3 / 116.8 | 1,153.4 / 54.8 | 29,726 | 32 | 3,702 + 89,376 | 38,351 of 38,351, 0 | 12 + 1,157 | proved, 25 s | pass | `make pnr-unit UNIT=fbk_ingress` |
| `fbk_egress` | 129.3 / 50.5 | 446.6 / 7.4 | 1,263.5 / 68.9 | 1,301.2 / 41.0 | 17,681 | 2 | 2,413 + 562 | 19,611 of 19,611, 0 | 20 + 353 | proved, 48 s | pass | `make pnr-unit UNIT=fbk_egress` |
| `fbk_wave` | 22.3 / 49.3 | 474.6 / 8.7 | 585.5 / 126.3 | 1,233.6 / 57.2 | 45,206 | 196 | 5,255 + 114,670 | 54,226 of 54,226, 0 | 38 + 1,217 | proved, 46 s | pass | `make pnr-unit UNIT=fbk_wave` |
| `fbk_specmul` | 134.7 / 56.0 | 540.2 / 28.3 | 1,271.8 / 56.0 | 1,305.5 / 34.7 | 34,937 | 0 | 4,623 | 38,958 of 38,958, 0 | 43 + 607 | proved, 53 s | pass | `make pnr-unit UNIT=fbk_specmul` |
| `fbk_fwd` | 95.9 / 43.2 | 749.4 / 17.5 | 924.1 / 124.9 | 1,153.1 / 54.3 | 135,774 | 47 | 19,055 + 33,421 | 148,881 of 148,881, 0 | 55 + 1,261 | proved, 475 s | pass | `make pnr-unit UNIT=fbk_fwd` |
| `fbk_inv` | 266.5 / 63.9 | 899.8 / 17.5 | 686.8 / 216.7 | 1,198.4 / 98.3 | 138,394 | 55 | 18,300 + 46,365 | 152,661 of 152,661, 0 | 127 + 1,452 | proved, 258 s | pass | `make pnr-unit UNIT=fbk_inv` |

`fbk_top` as a whole was laid out twice (`make pnr-top`, synthesis, layout
and report steps), and neither layout meets the targets. The first, on the
RTL before the last change to the forward transform, routed all 445,153
nets with no DRC violation and met hold, recovery and removal at both
corners, but missed setup at WC by 153.9 ps, the worst on an input path that
the hold repair had filled with buffers. The second, on the RTL before the
last change to the commit check and with a setup repair margin of 200 ps, met hold and missed setup only on `s_axis_tready_o`
(by 17.5 ps) by the estimate after global route, but the router left 678
DRC violations at the pin edges of four macros, so it has no routed timing.
Neither routed netlist was proved. [doc/known_issues.rst](doc/known_issues.rst)
gives the details.

The RTL is about 10,500 lines (the generated twiddle table aside), the
testbench, class model, unit testbenches, formal wrappers and mutant proofs
about 12,500 lines.

## Adaptive engine (Flameback-APC)

`fbk_apc_top` takes the same 256-bit input stream (complex beats only) and,
for the cells R0 .. R0 + L − 1 of every enabled channel, computes K stages of
the MMSE estimator of Blunt and Gerlach, "Adaptive pulse compression via MMSE
estimation" (IEEE Trans. AES, 2006), after the normalized matched filter of
the tutorial. Each cell's filter is solved by a bordered LDLᴴ elimination in
a floating-point format with a 32-bit significand. The output is the DPC's
64-bit format, one cell per beat.

```
 AXIS in -->| ingress |--> record banks A, B --+--------------------------+
 256 bit    | framer  |                       | y                        | y
                                              v                          v
                                   +-------------------+   D   +-----------------+  x_k  +--------+
                                   |   FIR engine      |------>| solver, 32 lanes|------>| update |--+
                                   | MF, lag sums      |       | LDLH, bordered  |       +--------+  |
                                   +-------------------+       +-----------------+           |      |
                                            ^ rho_(k-1)                                      |      |
                                            +------------- estimate RAM <------- rho_k ------+      |
                                                                                  x_K * sqrt(E_s)   v
 APB4 --> registers, set store, scheduler and compute budget --> irq_o         egress --> AXIS out 64 bit
```

Features:

- N = 4 to 32 taps, K = 0 to 3 stages, α = 1 or 1/2, MMSE or
  gain-constrained estimates, L = 1 to 1,024 cells, blanking of M samples.
- Lag sums shared by the cells of a batch instead of outer products, and 32
  cells solved at once per batch, stage by stage over the enabled channels.
- Correctly rounded floating point throughout (round to nearest even,
  saturation counted), with the format's width chosen by a study.
- A set per record bank, so a commit during processing never reaches a PRI
  already accepted. COMMIT checks ranges, σ², zero energy and a compute
  budget built from the exact cycle counts of the schedule.
- The DPC's framing rules through a shared framer, overrun drops counted per
  channel, counters for pivot clamps, saturated operations and beats, and an
  interrupt. The C header is `sw/fbk_apc_regs.h`.

### Measured results

Figures from the simulator at 533 MHz clock cycles, on this tree.

| Target | Measured | Where |
| --- | --- | --- |
| Accuracy: error power at least 70 dB below the strongest peak, N 4 to 32, every K, α and GC, scenes up to 60 dB above the noise | 81.1 to 103.9 dB (worst per case); full scale reported, 133.1 dB | `make test`, `file_case` apc_acc_* and apc_fullscale_n16_k2 |
| Sidelobes, LFM, K = 2, 32 seeds: at most 3 dB above the MF noise floor | −4.22 dB (N = 16), −3.63 dB (N = 32); K = 0 leaves +38.96 and +37.45 dB | `make test`, `file_case` apc_sidelobes_* |
| Masking: weak target within 1 dB of the truth after K = 2, K = 0 off by more than 3 dB, records within 0.2 dB of the float64 model | −0.094 and −0.108 dB; K = 0 off by +16.20 and +5.79 dB; worst seed 0.0003 dB from the model | `make test`, `file_case` apc_masking_* |
| Noise at 4 LSB rms, K = 0: within 0.05 dB on the kept-span cells | −0.0068 dB (L = 1,024, window past n_rec) | `make test`, `file_case` apc_noise_n32_k0 |
| K = 0 against the DPC's MF on the same input | 0.0005 LSB rms on the kept-span cells | `make test`, `file_case` apc_mfpair_n27_k0 with the DPC's file_case 101 |
| Eight channels, 300 us PRI (159,900 cycles): every PRI within PRI_CYCLES | 0.8636 of PRI_CYCLES at N = 16, K = 2, L = 192; 0.8045 at N = 32, K = 2, L = 32 | `make test`, tb_apc throughput seed 1 |
| No record dropped over 64 PRIs under 5% output backpressure | none dropped over 64 PRIs (512 records) at N = 16, K = 2, L = 192, worst latency 0.8636 of PRI_CYCLES | `make test`, tb_apc throughput seed 2 |
| Budget: every accepted point within PRI_CYCLES, a point refused one cycle below its need | 12 points, NEED − 1 refused and NEED accepted at each, worst latency 0.9981 of NEED | `make test`, tb_apc budget |
| Bit-exact against the class model | every output beat of every top-level run; every unit result in the unit benches | `make test` |
| 30 deliberate test bugs | 28 caught by their tests, 2 waived as equivalent with their reasons | `make mutants` |
| 533 MHz in ASAP7 | −202.8 ps before buffering, +0.8 ps by the synthesis estimate, the worst on the adders' normalize and round stages at F = 32 | `make synth-unit UNIT=fbk_apc_top` |
| Size | 1,191,666 cells, 666 RAM macros | `make synth-unit UNIT=fbk_apc_top` |

