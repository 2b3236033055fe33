# Flameback-DPC

Flameback-DPC is an eight-channel digital pulse-compression engine for
dual-polarization phased-array weather radar, written in SystemVerilog. It
computes the normalized matched filter of *Demystifying Pulse Compression in
Weather Radar* by fast convolution: a forward transform of up to 4,096 points
per channel record, a product with the conjugate replica spectrum replicated U
times and scaled by sqrt(U/E_u), and an inverse transform of up to 16,384
points. One clock, 533 MHz target in ASAP7.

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
- Two waveform slots loaded through an AXI4 write port, with the replica
  spectrum computed in the inverse transform's idle time, a correctly rounded
  reciprocal square root for the normalization, and swaps at PRI boundaries.
- APB4 registers with a shadow set, commit checks, counters and an interrupt.
  The C header is `sw/fbk_regs.h`.
- AXI4-Stream output, 64 bits (32-bit I and Q with 8 fractional bits), TUSER
  with channel, PRI sequence number and saturation flag.

What is not built yet, and every target not yet met, is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
| --- | --- |
| [doc/specification.rst](doc/specification.rst) | What the engine computes, bit for bit |
| [doc/interface.rst](doc/interface.rst) | Ports, registers, table port, reset |
| [doc/microarchitecture.rst](doc/microarchitecture.rst) | Units and their interfaces |
| [doc/design_review.rst](doc/design_review.rst) | Review findings and the tests that cover them |
| [doc/verification.rst](doc/verification.rst) | Testbench, models and test list |
| [doc/known_issues.rst](doc/known_issues.rst) | Known issues and unmet targets |
| [tools/README.rst](tools/README.rst) | The team tools and the steps they run |
| [syn/README.rst](syn/README.rst) | Constraints and flow settings |

## Build and test

```
make lint      # Verilator -Wall and slang on the shipped build
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make test      # float-model self-tests, unit and top-level tests
make formal    # SymbiYosys proofs at small sizes
make mutants   # deliberate test bugs, each run against its test
make coverage  # line, branch and cover-point coverage of the whole list under Verilator
make synth     # full-design synthesis at the slow corner (outside CI)
make gls       # top-level tests on the synthesized netlist from X (outside CI)
```

CI runs `.ci/run`, which installs the Python packages and runs `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`. The simulator,
synthesis and the router are the team's own tools, named only in `tools/`.

## Measured results

All figures come from the targets named beside them, run on this tree with
the simulator at 533 MHz clock cycles. The synthesis figures are the
synthesis tool's own estimate of the layout at the slow ASAP7 corner; no
place and route has been run.

| Target (requirements) | Measured | Where |
| --- | --- | --- |
| Accuracy: error power at least 100 dB below the strongest peak, every N_fft and U | 107.2 to 133.2 dB (strong target, −20 dBFS noise and weak inputs) | `make test`, file_case accuracy cases |
| Dynamic range: target 90 dB down recovered within 0.2 dB | worst 0.127 dB over 600 weak targets, N_fft 256 to 4,096 | `make test`, file_case dynamic_range cases |
| Noise at 4 LSB rms kept within 0.05 dB | MF −0.003 dB, ZMF central bins +0.000 dB, UMF (U = 8) +0.006 dB | `make test`, file_case noise cases |
| Tutorial's N = 500, M = 80 example: peak sidelobe within 0.1 dB of the float model | 15.243 dB at U = 1, 15.139 dB at U = 8, equal to the float model | `make test`, file_case tutorial cases |
| Gain and resolution within 1% | 17.404 dB and 2.682 bins (201 m), within 6.1e-6 of equation 26 per bin | `make test`, file_case tutorial cases |
| Eight channels, N_fft 2,048, U 8, 300 us PRI: finish within one PRI | 155,454 cycles (real), 153,395 (complex), of 159,900 | `make test`, mission_latency |
| No record dropped over 64 PRIs under 5% backpressure | none dropped, 512 records | `make test`, mission_latency seed 2 |
| Coverage: 90% of RTL lines and of branches, every cover point hit | 92.1% of lines, 99.2% of branches, 39 of 41 cover points (c_round_up and c_claim_on_done not hit) | `make coverage` |
| 533 MHz in ASAP7 | worst setup slack +27.8 ps by the synthesis estimate, −587.1 ps before buffering | `make synth` |
| Area and macros | 321,664 um², 294,758 cells, 332 RAM macros | `make synth` |
| Synthesized netlist from X: every output beat equal to the class model | passed, mf_sizes seed 1 (66,663 checks, 584,454 cycles) and no_active seed 1 (1,827 checks, 85,808 cycles), 29 min 33 s for both | `make gls` |
| Control outputs never X or Z from the first clock edge after reset assertion | failed: m_axis_tlast_o X whenever m_axis_tvalid_o is low, the other eight known throughout, the same on the RTL (`make gls-rtl`) | `make gls` |

The RTL is about 9,100 lines (the generated twiddle table aside), the
testbench, class model and unit testbenches about 6,800 lines.
