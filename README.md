# Billow-CI

Billow-CI is the sound processor of a 24-electrode cochlear implant, written in
SystemVerilog for IHP SG13G2 at one 61.44 MHz clock. Two PDM microphones and an
I2S stream go in; a CRC-protected Manchester stream to the RF modulator and a
mute line come out. A microcontroller loads the patient map and reads status
over APB4 and takes one interrupt.

```
 pdm_data_i ──► frontend ──► beamformer ──► AGC ──► filterbank ──► envelope ──► noise ──► loudness ──► selector
 i2s_*      ──►  (CIC, half-band,  (omni, fixed,         (24 linear-phase (log2,      reduction   (dual path,     (CIS or
                  I2S, mic health)   NLMS)                 128-tap FIRs,   smoothing)              comparator)     n-of-m)
                                                           pre-added MAC)                                          │
 paddr_i ... ──► control (APB4 registers, map banks, CRC-32, checker, swap, faults, mute, event log) ◄──┐     ▼
 irq_o, mute_o ◄─┘        │ map views, mute                                                                  │ scheduler
                          ▼                                                                                   │     │
 bt_rx_i ────────────► link supervisor (back telemetry, re-lock, commands) ──► link framer (CRC-16, Manchester) ◄─┘
                                                                               └──► link_tx_o
```

## Features

- Two PDM microphones at 3.072 MHz, decimated by 128 to 24 kHz, and an I2S
  auxiliary input, with a microphone health monitor. The last PDM bit of every
  sample falls at a fixed slot phase, so a sound reaches the link in at most
  (F + P - 1) slots plus 2,309 cycles.
- Omni, fixed and adaptive two-microphone beamforming, and a dual-loop AGC.
- A half-band tree and 24 complex 128-tap linear-phase band-pass filters on one
  shared MAC that pre-adds the two samples of each conjugate tap pair, so a pass
  of all 24 channels takes 1,542 cycles. Coefficient and history RAMs are
  SECDED protected and scrubbed.
- Log-domain envelope, noise reduction and loudness mapping between T and C
  levels, computed by two independent datapaths and compared.
- CIS or n-of-m selection, slot scheduling with issue-time safety checks, and
  one 64-bit CRC-protected frame per 41.67 us slot on a Manchester link. A late
  list plays idle and is logged as an overrun.
- A double-buffered map with CRC-32 and a checker that rejects unsafe maps,
  swapped only at a frame boundary. Every event is either logged or counted.

The specification is in `doc/` (`doc/index.rst`).

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build),
`make coverage` (the unit testbenches and the top-level list, each built once
under Verilator with line and branch coverage; a failed test, less than 90 % of
lines or branches, or an unreached cover point fails it), `make budget` (the
error budget of the fixed-point chain), `make elab` (the synthesis front end
refuses latches, combinational loops, undriven and multiply driven nets),
`make formal` (SymbiYosys proofs) and `make mutants`. `.ci/run` installs what
it needs and calls it. On an 8-core machine a full `.ci/run` from a clean clone
took 18 minutes. Other targets run outside CI:

| Target | What it does |
|---|---|
| `make test` | unit testbenches in the team simulator, the top-level list on Verilator, the error budget |
| `make test-unit-verilator` | every unit testbench under Verilator |
| `make test-top` | the top-level list on Verilator without coverage |
| `make test-top-long` | random seeds 4 to 8, and the latency entries with more onset phases |
| `make test-top-sim` | the top-level list on the team simulator |
| `make model` | the Murphi models of the link protocol and the map swap |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make pnr` | layout of the whole block at the slow and fast corners, then sign-off |
| `make signoff` | the sign-off steps alone, on the netlists of an earlier `make pnr` |
| `make signoff-direct` | the direct proof of the routed netlist against the RTL, outside the pass of `make pnr` |

The commands of the team's own tools are in `tools/`, with their versions and
the tool behind each step in `tools/README.rst`. The block needs Verilator
5.052, slang, Verible, SymbiYosys with Yosys and Yices, Python 3 with NumPy
and SciPy, and for `make model` the Debian package `rumur`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `blw.f` (design) and `blw_chk.f` (bound checkers) |
| `dv/` | unit testbenches (`tb/`), the C++ top-level harness with its testbench probe (`harness/`), the bit-true reference model and the double-precision chain (`model/`), SRAM simulation models (`sim/`), proofs (`formal/`), mutants (`mutants/`), coverage lists (`coverage/`), test inputs (`tests/cases/`) |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | constraints and layout settings |
| `sw/` | register header `blw_regs.h` |
| `scripts/` | coefficient and table generators, test, coverage and mutant runners |
| `tools/` | everything that names the team's own tools |

## Measured results

Every figure below comes from the top-level list (`dv/harness/tests.list`),
which `make test-top` runs and which CI runs under `make coverage`, unless the
row names another target. The top-level figures were read from the logs of one
full `.ci/run` on the final RTL.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Latency from the microphones, group delays of the decimators and band-pass filters taken off: 6-channel CIS at F = 6, 24-channel CIS at F = 24, 8-of-20 at F = 8 | 2F = 12, 48, 16 slots | 11.902, 47.902, 15.902 slots (`latency_onset`) | `make test-top` |
| Same, channels on the 24, 12 and 6 kHz streams, F = 6 | 2F = 12 slots | 9.902, 10.902, 11.902 slots (`multirate_latency`) | `make test-top` |
| Same, a channel with rate divider 8, F = 6 | (8F + P - 1) slots + 2,400 cycles = 53.938 slots | 53.902 slots | `make test-top` |
| D, last PDM bit of the newest sample to its list's first frame | 2,400 cycles | 2,309 cycles by design; the list changes 2,309 to 2,329 cycles before its first frame at the ports (20-cycle search step) | `make test-top` |
| Envelopes against the double-precision chain, tones and speech-shaped noise over a 70 dB input range, channels of all three streams | 0.5 dB | 0.062 dB worst over 4,031 envelopes (scored spans 62.5 to 69.2 dB) | `make test-top` |
| Levels against the double-precision chain, same runs | one clinical step | 0.74 step worst over 3,316 levels; `cis_basic` 599 and `accuracy_bound` (slope bound) 395 levels, none outside | `make test-top` |
| Link frames and audio samples against the bit-true reference model | every frame equal | 38,072 frames (29,543 STIM) and every audio sample at five probe points, 0 mismatches | `make test-top` |
| Fixed-point level error at the checker's bounds over a 70 dB range | a third of a step | 0.286 step worst | `make budget` |
| Aggregate rate, 6-channel CIS at F = 6 | 24,000 pulses per second | 24,000, zero overlaps (`rate_24k`) | `make test-top` |
| Overlaps and rate violations | zero | zero in every test, random seeds 1 to 3 included | `make test-top` |
| Frame start against its slot | within one link bit (40 cycles) | 0 cycles off the slot grid in every test | `make test-top` |
| Filterbank pass, compute tick to last result | within the slot budget (1,592 cycles) | 1,542 cycles | `make test-unit` |
| List complete before its playout boundary | before the slot tick | by phase 2,261, 299 cycles early (top timing checker) | `make test-top` |
| Coil-off to mute | 2 ms | 1.458 ms (`coil_off`) | `make test-top` |
| Link restored to stimulation | 20 ms | 2.458 ms (`coil_off`) | `make test-top` |
| Single-bit RAM errors | no change on the link | 200 frames equal to a reference run (`faults`) | `make test-top` |
| Double-bit RAM error, map bank flip, raised C bit, framer check failure, to mute | one slot (2,560 cycles) | 397, 116, 162 cycles after injection, and 4 cycles after the slot tick, each logged (`faults`) | `make test-top` |
| Double-bit error during a map swap, to mute | one slot after the read that finds it | history RAM 5 cycles (swap half done) and 1,957 (pending); coefficient RAM 1,504 (half done, the pass reads the word) and 2,812 (pending, found by the scrubber), each logged, no frame of the faulty pass played (`ded_swap`) | `make test-top` |
| Loudness comparator mismatch to mute | one slot | 1 cycle after the corrupted record, logged (`loudness_mismatch`) | `make test-top` |
| Beamformer rejection of a rear interferer against omni | the double-precision chain | fixed 24.6 dB against 24.6 dB; adaptive 28.4 dB at the beamformer output against 30.3 dB (`bf_modes`) | `make test-top` |
| Stuck microphone during NLMS adaptation | flagged within 0.33 ms plus one evaluation | flagged after 0.33 ms, omni on the good microphone after 0.382 ms with cleared taps, adaptive again 0.674 ms after the release (`mic_stuck_adaptive`) | `make test-top` |
| One-sample glitch in every back-telemetry chip | no frame lost | 40 frames, 3,840 glitches, none lost (`bt_glitch`) | `make test-top` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 90 % each, every cover point of the test plan | 99.5 % lines, 98.9 % branches, 28 of 28 cover points | `make coverage` |
| Formal proofs (FIFO, event log, map swap and banks, scheduler, MAC reads, list handover) | pass | 15 of 15 tasks, all unbounded | `make formal` |
| Mutants | every one killed or proved equivalent, at most two waived | 26 killed, 3 proved equivalent, 1 waived (a reset value that is always loaded before it is read), 0 survived | `make mutants` |
| Murphi models | no violation, under 5 minutes each | pass; link protocol 4.3 million states in 32 s, map swap 1.2 million in 25 s | `make model` |
| Setup slack after layout, slow / fast corner | 0 ns or more | +0.778 / +2.384 ns | `make pnr` |
| Hold slack after layout, slow / fast corner | 0 ns or more | +0.257 / +0.137 ns | `make pnr` |
| Router DRC violations, wiring faults | none | none | `make pnr` |
| Synthesized netlist against the RTL, routed against synthesized | equivalent | equivalent, equivalent | `make pnr` |
| Reset from X on the synthesized netlist | every control output known | known (10,243 checks) | `make pnr` |
| Top-level test on the synthesized netlist | passes | not finished (see known issues) | `make pnr` |
| Cells after synthesis | | 201,058 (26,214 registers, 3.65 mm²) | `make synth` |

The whole block is laid out at full size, not at reduced sizes or unit by
unit. The layout figures come from the RTL as recorded in `doc/signoff.rst`.
The release is not numbered 1.0 yet, because the top-level test on the
synthesized netlist has not passed.

## Known issues

- The top-level test on the synthesized netlist (`boot_commit_run`, the
  last step of `make pnr`) did not finish. The simulator's build of the
  netlist harness fell back to a slower program and ran for over 40 minutes
  without a result, where the earlier release took 85 s. Every other sign-off
  step passed, so `make pnr` has not passed as a whole.
- The direct equivalence proof of the routed netlist against the RTL ends
  undecided within its 900 s budget. It runs apart (`make signoff-direct`) and
  is not part of the pass. The routed netlist is proved in two steps instead
  (synthesized against the RTL, routed against synthesized).
- The reference model predicts command frames at transaction level only (not
  the slot each one goes out in), takes the link-lock time and the end of a
  pass held by the testbench from hypotheses that the link confirms, and does
  not predict the event log, the interrupt or register reads. Nine tests that
  plant faults accept a fault mute that the model cannot foresee.
- The accuracy tests score envelopes over spans of 62.5 to 69.2 dB, not the
  full 70 dB, because the quietest input sits at the floor of the filterbank
  results and is excluded by the scoring rule.
- The list handover proof follows slot positions 0 and 1 only, because a free
  position did not finish within the proof budget. The bound checker covers
  every position in simulation.
- The Murphi link model does not contain the implant's locked bit, which now
  drops a relocking or locked link to lost.
- The list-deadline assertion exempts a pass whose MAC was held for more than
  32 cycles. Only the testbench hook does that, and the overrun rule reports
  such a list. A pass held past a whole slot also sees new samples written on
  the 12 and 6 kHz streams, so its results are wrong, but that list is always
  late and never plays.
- After a forced divergence the beamformer's guard fires again every hold
  time for a while (7 resets in 200 samples), because the output power
  estimate keeps the diverged power. This follows the specification and may
  deserve a review.
- The specification does not yet give the encoding of `bt_timeout`, nor
  whether a list poisoned before a soft reset stays poisoned after it (the
  design clears it).
- In `ded_swap` the error found by the scrubber is only bounded to 40,000
  cycles from its injection, because the scrub position is not visible at the
  ports. The latency tests locate the worst onset within 20 cycles.
- CI runs the unit and top-level lists once, on Verilator with coverage. The
  team simulator runs the unit list in `make test` and the mutants, and builds
  the top-level harness (`make test-top-sim`), about five times slower.
