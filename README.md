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
make test      # float-model self-tests, unit and top-level tests of both engines, overrun drops under Verilator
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

Every figure in this README comes from a run of the target named beside it
on the RTL as delivered. Simulation figures are in 533 MHz clock cycles. The
synthesis figures are the synthesis tool's own estimate of the layout at the
slow ASAP7 corner. The routed figures are per unit, in the table after this
one, because the whole engine has no layout of this RTL.

| Target (requirements) | Measured | Where |
| --- | --- | --- |
| Accuracy: error power at least 100 dB below the strongest peak, every N_fft and U | 107.2 to 131.8 dB over the 23 accuracy cases (strong target, −20 dBFS noise and weak inputs), and 102.4 dB or more in every other scored case | `make test`, file_case |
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
| 533 MHz in ASAP7 | worst setup slack +94.1 ps by the synthesis estimate, −179.8 ps before buffering | `make synth` |
| 533 MHz in ASAP7, routed, WC and BC corners | met by all 7 units, the transforms at full size, reset recovery and removal included, with 37.5 ps setup and 10 ps hold uncertainty (table below); the whole engine has no layout | `make pnr` |
| Area and macros | 327,736 um², 342,939 cells, 332 RAM macros | `make synth` |
| Synthesized netlist from X: every output beat equal to the class model | passed, mf_sizes seed 1 (78,612 checks, 1,116,738 cycles, 78 min on a busy machine) and no_active seed 1 (5,250 checks, 126,154 cycles, 12 min) | `make gls` |
| Control outputs never X or Z from the first clock edge after reset assertion | passed, no unknown control output at any of 2,485,780 clock edges of both runs | `make gls` |

### Layout of the units

Each row comes from `make pnr-unit UNIT=<unit>` (also run by `make pnr`,
which prints the table in this form): the routed layout at the slow (WC) and
fast (BC) ASAP7 corners with a 1,876 ps clock, and the proof that the routed
netlist equals the RTL. The target is every net routed, no router DRC
violation, and no negative setup, hold, recovery or removal slack at either
corner. Slack is in ps, and the port clock is the clock's arrival at the
unit's reset flop, from which the port delays count (see
[syn/README.rst](syn/README.rst)). Area is that of the standard cells and of
the RAM macros in um², and time is synthesis plus layout in seconds, on a
machine busy with other jobs. Every unit is laid out at full size, and every
netlist holds the library-cell form of the reset synchronizer wrapper that
the proofs use (see [tools/README.rst](tools/README.rst)).

| Unit | WC setup / hold | BC setup / hold | WC recovery / removal | BC recovery / removal | Port clock WC / BC | Cells | Macros | Area, cells + macros | Nets routed, DRC | Time | Equivalence | Result | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `fbk_sched` | 341.0 / 43.9 | 815.5 / 13.5 | 1,115.9 / 72.1 | 1,229.4 / 49.7 | 117.3 / 62.7 | 10,520 | 0 | 1,620 | 11,088 of 11,088, 0 | 9 + 162 | proved, 6 s | pass | `make pnr-unit UNIT=fbk_sched` |
| `fbk_ingress` | 397.1 / 48.0 | 564.7 / 5.6 | 1,197.7 / 56.2 | 1,235.9 / 42.0 | 356.9 / 198.0 | 20,413 | 32 | 2,859 + 89,376 | 29,038 of 29,038, 0 | 5 + 517 | proved, 9 s | pass | `make pnr-unit UNIT=fbk_ingress` |
| `fbk_egress` | 137.3 / 41.0 | 435.2 / 12.3 | 1,231.7 / 41.0 | 1,249.2 / 36.8 | 145.6 / 80.3 | 17,232 | 2 | 2,371 + 562 | 19,146 of 19,146, 0 | 7 + 220 | proved, 33 s | pass | `make pnr-unit UNIT=fbk_egress` |
| `fbk_wave` | 101.6 / 17.3 | 636.1 / 6.9 | 820.4 / 56.1 | 1,239.6 / 42.7 | 466.5 / 268.1 | 31,376 | 196 | 4,063 + 114,670 | 40,391 of 40,391, 0 | 10 + 549 | proved, 34 s | pass | `make pnr-unit UNIT=fbk_wave` |
| `fbk_specmul` | 141.9 / 42.5 | 533.8 / 20.6 | 1,224.7 / 42.5 | 1,245.9 / 37.3 | 152.1 / 82.0 | 31,144 | 0 | 4,376 | 35,143 of 35,143, 0 | 16 + 168 | proved, 30 s | pass | `make pnr-unit UNIT=fbk_specmul` |
| `fbk_fwd` | 198.9 / 37.1 | 780.5 / 6.0 | 729.3 / 105.4 | 1,135.9 / 41.8 | 486.7 / 268.0 | 133,592 | 47 | 18,820 + 33,421 | 146,681 of 146,681, 0 | 59 + 636 | proved, 328 s | pass | `make pnr-unit UNIT=fbk_fwd` |
| `fbk_inv` | 163.1 / 40.4 | 901.6 / 12.1 | 753.7 / 128.9 | 1,144.8 / 55.8 | 374.9 / 203.3 | 132,349 | 55 | 17,933 + 46,365 | 146,579 of 146,579, 0 | 37 + 738 | proved, 377 s | pass | `make pnr-unit UNIT=fbk_inv` |

`fbk_top` as a whole has no layout of this RTL with these constraints
(`make pnr-top` was not run). [doc/known_issues.rst](doc/known_issues.rst)
gives its earlier attempts.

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

Figures from the simulator are in 533 MHz clock cycles.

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
| 533 MHz in ASAP7 | −155.8 ps before buffering, +9.2 ps by the synthesis estimate, the worst on the adders' normalize and round stages at F = 32 | `make synth-unit UNIT=fbk_apc_top` |
| Size | 1,191,843 cells, 666 RAM macros | `make synth-unit UNIT=fbk_apc_top` |

