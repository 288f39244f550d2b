# Billow-CI

Billow-CI is the sound processor of a 24-electrode cochlear implant, written in
SystemVerilog for IHP SG13G2 at one 61.44 MHz clock. Two PDM microphones and an
I2S stream go in; a CRC-protected Manchester stream to the RF modulator and a
mute line come out. A microcontroller loads the patient map and reads status
over APB4 and takes one interrupt.

```
 pdm_data_i ──► frontend ──► beamformer ──► AGC ──► filterbank ──► envelope ──► noise ──► loudness ──► selector
 i2s_*      ──►  (CIC, half-band,  (omni, fixed,         (24 complex     (log2,      reduction   (dual path,     (CIS or
                  I2S, mic health)   NLMS)                 128-tap FIRs)   smoothing)              comparator)     n-of-m)
                                                                                                                 │
 paddr_i ... ──► control (APB4 registers, map banks, CRC-32, checker, swap, faults, mute, event log) ◄──┐     ▼
 irq_o, mute_o ◄─┘        │ map views, mute                                                                  │ scheduler
                          ▼                                                                                   │     │
 bt_rx_i ────────────► link supervisor (back telemetry, re-lock, commands) ──► link framer (CRC-16, Manchester) ◄─┘
                                                                               └──► link_tx_o
```

## Features

- Two PDM microphones at 3.072 MHz, decimated by 128 to 24 kHz, and an I2S
  auxiliary input, with a microphone health monitor.
- Omni, fixed and adaptive two-microphone beamforming, and a dual-loop AGC.
- A half-band tree and 24 complex 128-tap band-pass filters on one shared MAC,
  with SECDED-protected coefficient and history RAMs.
- Log-domain envelope, noise reduction and loudness mapping between T and C
  levels, computed by two independent datapaths and compared.
- CIS or n-of-m selection, slot scheduling with issue-time safety checks, and
  one 64-bit CRC-protected frame per 41.67 us slot on a Manchester link.
- A double-buffered map with CRC-32 and a checker that rejects unsafe maps,
  swapped only at a frame boundary.

The specification is in `doc/` (`doc/index.rst`).

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build),
`make test` (unit testbenches in the team simulator, the top-level list on
Verilator, and the error budget), `make elab` (the synthesis front end refuses
latches, combinational loops, undriven and multiply driven nets),
`make formal` (SymbiYosys proofs) and `make mutants`. `.ci/run` installs the
Python packages and calls it. Other targets run outside CI:

| Target | What it does |
|---|---|
| `make test-unit-verilator` | every unit testbench under Verilator |
| `make test-top-long` | longer top-level runs (more random seeds, latency from the ports) |
| `make test-top-sim` | the top-level list on the team simulator |
| `make coverage` | line, branch and cover-point coverage under Verilator |
| `make model` | the Murphi models of the link protocol and the map swap |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make pnr` | layout of the whole block at the slow and fast corners, then sign-off |

The commands of the team's own tools are in `tools/`, with their versions and
the tool behind each step in `tools/README.rst`. The block needs Verilator
5.052, slang, Verible, SymbiYosys with Yosys and Yices, Python 3 with NumPy
and SciPy, and for `make model` the Debian package `rumur`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `blw.f` (design) and `blw_chk.f` (bound checkers) |
| `dv/` | unit testbenches (`tb/`), the C++ top-level harness (`harness/`), models (`model/`), SRAM simulation models (`sim/`), mutants (`mutants/`), test inputs (`tests/cases/`) |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | constraints and layout settings |
| `sw/` | register header `blw_regs.h` |
| `scripts/` | coefficient and table generators, test and mutant runners |
| `tools/` | everything that names the team's own tools |

## Measured results

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Level against the double-precision chain | within one clinical step | 599 levels, none outside (`cis_basic`); 395 levels at the 16 steps per dB slope bound, none outside (`accuracy_bound`) | `make test-top` |
| Fixed-point level error at the checker's bounds over a 70 dB range | a third of a step | 0.286 step worst | `make budget` |
| Aggregate rate, 6-channel CIS at F = 6 | 24,000 pulses per second | 24,000, zero overlaps | `make test-top` |
| Overlaps and rate violations in random regressions | zero | zero (seeds 1 to 3; 4 to 8 in the long list) | `make test-top` |
| Latency from the arrival slot: F = 6, 24-channel CIS at F = 24, 8-of-20 at F = 8 | 2F | 12, 48, 16 slots | `make test-top` |
| Latency from the microphone, decimator group delay removed, same maps | 2F | 13.3, 49.0, 16.6 slots (miss) | `make test-top-long` |
| Latency from the microphone on the 12 and 6 kHz streams, F = 6 | 2F = 12 | 10.8 and 12.2 slots with 4 onsets, 13.2 with 8 (miss) | `make test-top`, `make test-top-long` |
| Coil-off to mute | 2 ms | 1.42 ms | `make test-top` |
| Link restored to stimulation | 20 ms | 2.13 ms | `make test-top` |
| Single-bit RAM errors | no change on the link | 200 frames equal to a reference run | `make test-top` |
| Double-bit RAM error, map bank flip, framer check failure to mute | one slot (2,560 cycles) | 5, 112 and 4 cycles, each logged | `make test-top` |
| Frame start against its slot | within one link bit (40 cycles) | 8 cycles after the slot tick, every frame (framer testbench); at the top, every frame exactly on the grid of the first one (0 cycles off) in every test | `make test-unit`, `make test-top` |
| Filterbank pass | 3,200 cycles | 3,077 cycles | `make test-unit` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 90 % each, and every cover point of the test plan | 99.5 % lines, 98.6 % branches; 26 of 28 cover points | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Formal proofs (FIFO, event log, map swap and banks, scheduler) | pass | 10 of 10 tasks, unbounded | `make formal` |
| Murphi models | no violation, under 5 minutes each | pass; 4.3 million states in 28 s and 3.1 million in 50 s | `make model` |
| Setup slack after layout, slow / fast corner | 0 ns or more | +0.630 / +2.381 ns | `make pnr` |
| Hold slack after layout, slow / fast corner | 0 ns or more | +0.219 / +0.159 ns | `make pnr` |
| Router DRC violations | none | none | `make pnr` |
| Synthesized netlist against the RTL | equivalent | equivalent | `make pnr` |
| Routed against synthesized netlist | equivalent | equivalent | `make pnr` |
| Reset from X on the synthesized netlist | every control output known | known; `boot_commit_run` passes on the same netlist | `make pnr` |
| Cells after synthesis | | 198,543 (25,984 registers, 3.88 mm²) | `make synth` |

The whole block is laid out at full size, not at reduced sizes or unit by
unit. The layout figures come from the design as of the sign-off run recorded
in `doc/signoff.rst`.

## Known issues

- Latency measured from the microphone misses two analysis frames: 13.3, 49.0
  and 16.6 slots against 2F = 12, 48 and 16 (`latency_onset`, long list), and
  12.2 slots for the 6 kHz channel at F = 6 (`multirate_latency`). The
  decimated sample leaves the front end at the slot tick after its last input
  bit and then waits for the next compute tick. Latency counted from the slot
  in which the sample arrives, as the specification defines it, meets 2F
  exactly. The three entries are listed in `dv/tests/known_failures_top.txt`.
- The direct equivalence proof of the routed netlist against the RTL ends
  undecided after its 900 s budget, so `make pnr` fails at its last step. The
  routed netlist is proved in two steps instead (synthesized netlist against
  the RTL, routed against synthesized).
- Two cover points of the test plan are not reached at the top level yet: a
  commit refused while a check runs or a swap is pending, and a retried command
  that is then acknowledged. They are listed with their reasons in
  `dv/coverage/known_unhit.csv`.
- `make coverage` does not run in CI yet, because with the top-level list under
  coverage it takes about 20 minutes more. CI runs lint, unit and top-level
  tests, the error budget, elaboration, the formal proofs and the mutants.
- The top-level list runs on Verilator in CI. The team simulator builds and
  runs the same harness (`make test-top-sim`) but about five times slower with
  the bound checkers.
- Levels are predicted within one clinical step, not bit for bit, and envelopes
  are scored only through the levels, because the chip has no envelope
  observation point. Levels on the 12 and 6 kHz streams are not scored.
- No top-level test yet for the fixed and adaptive beamformer modes, stuck and
  saturated microphones, a loudness comparator mismatch or the scrubber
  registers; each has a unit test.
- Each event source holds one pending event. A second event from the same
  source before the log takes the first is merged or lost without being
  counted.
- A compute tick that arrives while a filterbank pass is still running is
  ignored and that frame's list is not computed; the bound checker flags it.
  A pass that ran late across two compute ticks would mix two lists, and the
  scheduler detects only the one-tick case.
- The I2S receiver loses the first left word after the codec starts or
  restarts.
- The beamformer's divergence threshold takes 2^x as 1 + x, so it can sit up to
  0.09 log2 units low.
- The back-telemetry receiver takes one sample at mid-chip with no filtering,
  so a glitch costs one frame. The implant's own locked bit in its status
  frames is not used.
- Mutant 3 (a reset value of the map checker that is always loaded before it is
  read) is waived rather than proved equivalent.
- The constraint's clock uncertainty also applies to hold, which adds about
  27,000 hold buffers in layout. The APB read path from `paddr_i` keeps its
  positive slack only because the port delays count from the clock source.
- Not run: timing-annotated netlist simulation, KLayout DRC and LVS, and top-level
  tests other than `boot_commit_run` on the netlist.
