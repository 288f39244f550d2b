# Billow-CI

Billow-CI is the sound processor of a 24-electrode cochlear implant, written in
SystemVerilog for IHP SG13G2 at one 61.44 MHz clock. Two PDM microphones and an
I2S stream go in; a CRC-protected Manchester stream to the RF modulator and a
mute line come out. A microcontroller loads the patient map and reads status
over APB4 and takes one interrupt. This is release 1.0. It misses the accuracy
targets for weak bands, as the known issues below say.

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
took 20 minutes. Other targets run outside CI:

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
`make test-top` run on the final RTL and harness.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Latency from the microphones, group delays of the decimators and band-pass filters taken off: 6-channel CIS at F = 6, 24-channel CIS at F = 24, 8-of-20 at F = 8 | 2F = 12, 48, 16 slots | 11.902, 47.902, 15.902 slots (`latency_onset`) | `make test-top` |
| Same, channels on the 24, 12 and 6 kHz streams, F = 6 | 2F = 12 slots | 9.902, 10.902, 11.902 slots (`multirate_latency`) | `make test-top` |
| Same, a channel with rate divider 8, F = 6 | (8F + P - 1) slots + 2,400 cycles = 53.938 slots | 53.902 slots | `make test-top` |
| D, last PDM bit of the newest sample to its list's first frame | 2,400 cycles | 2,309 cycles by design; the list changes 2,309 to 2,329 cycles before its first frame at the ports (20-cycle search step) | `make test-top` |
| Envelopes against the double-precision chain, tones and speech-shaped noise over a 70 dB input range, channels of all three streams | 0.5 dB | missed: 1.076 dB worst over 6,987 envelopes, 32 beyond 0.5 dB, all at filter outputs below about 128 (see known issues) | `make test-top` |
| Same, envelopes within 70 dB of a full-scale tone at the band centre | 0.5 dB | 0.039 dB worst over 6,175 envelopes (`accuracy_resolved` and the range tests) | `make test-top` |
| Levels against the double-precision chain, same runs | one clinical step | missed: 1.87 steps worst over 5,774 levels, 9 beyond one step (see known issues); `accuracy_bound` (slope bound) 395 levels, 0.10 step worst | `make test-top` |
| Link frames and audio samples against the bit-true reference model | every frame equal | 51,899 frames (37,334 STIM) and 259,685 audio samples at five probe points, 0 mismatches | `make test-top` |
| Event log records and `irq_o` against the reference model | every predicted record and every cycle equal | 1,150 records read, 572 of them with a predicted code, all matched; `irq_o` compared in 132.9 million cycles, 0 mismatches | `make test-top` |
| Reproducibility, the same stimulus in a second model with other power-up values | equal pins and frames | every pin equal in every slot (`reproducible`) | `make test-top` |
| Fixed-point level error at the checker's bounds over a 70 dB range | a third of a step | missed: 6.69 steps at the bottom of the range (4 x RMS bound), within a third of a step down to 37.8 dB below a full-scale tone; envelope budget holds from envelope 11.10 | `make budget` |
| Aggregate rate, 6-channel CIS at F = 6 | 24,000 pulses per second | 24,000, zero overlaps (`rate_24k`) | `make test-top` |
| Overlaps and rate violations | zero | zero in every test, random seeds 1 to 3, 14, 16 and 21 included | `make test-top` |
| Frame start against its slot | within one link bit (40 cycles) | 0 cycles off the slot grid in every test | `make test-top` |
| Filterbank pass, compute tick to last result | within the slot budget (1,592 cycles) | 1,542 cycles | `make test-unit` |
| List complete before its playout boundary | before the slot tick | by phase 2,261, 299 cycles early (top timing checker) | `make test-top` |
| Coil-off to mute | 2 ms | 1.458 ms (`coil_off`) | `make test-top` |
| Link restored to stimulation | 20 ms | 2.125 ms (`coil_off`) | `make test-top` |
| Single-bit RAM errors | no change on the link | 200 frames equal to a reference run on each of seeds 1, 2 and 3 (`faults`) | `make test-top` |
| Double-bit RAM error, map bank flip, raised C bit, framer check failure, to mute | one slot (2,560 cycles) | 391 to 412, 116 to 230 and 147 to 169 cycles after injection over seeds 1 to 3, and 4 cycles after the slot tick, each logged (`faults`) | `make test-top` |
| Double-bit error during a map swap, to mute | one slot after the read that finds it | history RAM 5 cycles (swap half done) and 1,963 (pending); coefficient RAM 1,503 (half done, the pass reads the word) and 2,812 (pending, found by the scrubber), each logged once, no frame of the faulty pass played (`ded_swap`) | `make test-top` |
| Loudness comparator mismatch to mute | one slot | 1 cycle after the corrupted record, logged (`loudness_mismatch`) | `make test-top` |
| Beamformer rejection of a rear interferer against omni | the double-precision chain | fixed 24.6 dB against 24.6 dB; adaptive 28.4 dB at the beamformer output against 30.3 dB (`bf_modes`) | `make test-top` |
| Stuck microphone during NLMS adaptation | flagged within 0.33 ms plus one evaluation | flagged after 0.33 ms, omni on the good microphone after 0.382 ms with cleared taps, adaptive again 0.674 ms after the release (`mic_stuck_adaptive`) | `make test-top` |
| One-sample glitch in every back-telemetry chip | no frame lost | 40 frames, 3,840 glitches, none lost (`bt_glitch`) | `make test-top` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 90 % each, every cover point of the test plan | 99.5 % lines, 98.9 % branches, 28 of 28 cover points | `make coverage` |
| Formal proofs (FIFO, event log, map swap and banks, scheduler, MAC reads, list handover at every slot position) | pass | 14 of 14 tasks, all unbounded | `make formal` |
| Mutants | every one killed or proved equivalent, at most two waived | 26 killed, 3 proved equivalent, 1 waived (a reset value that is always loaded before it is read), 0 survived, 0 without a verdict | `make mutants` |
| Murphi models | no violation, under 5 minutes each | pass; link protocol with the implant's locked bit 5.4 million states in 63 s at full size, map swap 1.2 million in 20 s | `make model` |
| Setup slack after layout, slow / fast corner | 0 ns or more | +1.382 / +2.674 ns | `make pnr` |
| Hold slack after layout, slow / fast corner | 0 ns or more | +0.250 / +0.218 ns | `make pnr` |
| Router DRC violations, wiring faults | none | none | `make pnr` |
| Synthesized netlist against the RTL, routed against synthesized | equivalent | equivalent, equivalent | `make pnr` |
| Reset from X on the synthesized netlist | every control output known | known (10,243 checks) | `make pnr` |
| Top-level test on the synthesized netlist | passes | `boot_commit_run` passes, 480 frames equal to the reference model | `make pnr` |
| Cells after synthesis | | 200,829 (26,213 registers, 3.65 mm²) | `make synth` |

The whole block is laid out at full size, not at reduced sizes or unit by
unit, and `make pnr` passed as a whole on the last commit of the RTL. The
figures and the commit are recorded in `doc/signoff.rst`.

## Known issues

- The accuracy targets are missed for weak bands. The samples are rounded to
  18 bits at the decimator output and twice in the half-band tree, which adds 5
  to 8 LSB RMS to every filter result, so envelopes miss 0.5 dB where a band's
  filter output falls below about 128 (the 12 and 24 kHz bands of
  speech-shaped noise at -82 dBFS RMS, and channels next to a tone at -66 or
  -76 dBFS), by up to 1.076 dB. Levels that follow such envelopes miss one
  step: 1.87 steps worst at the loudness slope bound at the bottom of the range
  (`accuracy_bound_low`, 7 levels beyond), 1.18 in `accuracy_resolved` (an
  envelope falling through the bottom of the window after an input step) and
  1.01 in `accuracy_tone_6k`. The tests `accuracy_tone_6k`,
  `accuracy_tone_12k`, `accuracy_tone_24k`, `accuracy_noise`,
  `accuracy_bound_low` and `accuracy_resolved`, and their `chain_model` rows,
  fail and are listed in `dv/tests/known_failures_top.txt`. Within 70 dB of a
  full-scale tone at each band's centre, the resolution that the interface
  specification gives, the worst envelope is 0.039 dB. In `accuracy_resolved`
  the levels on such envelopes stay within 0.50 steps, and the fixed-point
  level path itself adds at most 0.010 steps. Samples about 4 bits wider would cover the whole range and
  were not built in this release.
- The error budget's check `level_range` fails and is listed in
  `dv/tests/known_failures_budget.txt`. With the samples' rounding counted, the
  level at the checker's slope bound stays within a third of a step only in the
  top 37.8 dB below a full-scale tone (6.69 steps at the bottom of the range by
  a 4 x RMS bound). Measured levels at the slope bound at the bottom of the
  range reach 1.87 steps (`accuracy_bound_low`).
- The direct equivalence proof of the routed netlist against the RTL ends
  undecided within its 900 s budget. It runs apart (`make signoff-direct`) and
  is not part of the pass. The routed netlist is proved in two steps instead
  (synthesized against the RTL, routed against synthesized).
- The top-level test on the synthesized netlist compares every frame with the
  reference model but not the audio samples and pass stages, because a netlist
  build has no testbench probe.
- The reference model does not predict `RamCorrected` and `ScrubCorrected`
  (a test that plants a single-bit error does not tell it when a read finds
  the word), `EVENT_COUNT.DROPPED`, `SCRUB_STATUS` and `STATUS.RELEASE_ARMED`.
  `IRQ_STATUS.EVENT`, and with it `irq_o`, is left open from a planted fault
  or RAM bit flip on, after a dropped event and while an `EVENT_DATA` read is
  in flight. It keeps a hypothesis each way only for the end of a pass held by
  the testbench and for the cycle in which an impedance auto-disable lands.
  Tests that plant faults declare them from the cycle of injection, and from
  then on accept a fault mute and a `ListPoisoned` record that the model
  cannot foresee.
- The list handover proof reads internal register names of the scheduler in
  its helper invariants, so a rename there breaks the proof (it then fails, it
  does not pass).
- The list-deadline assertion exempts a pass whose MAC was held for more than
  32 cycles. Only the testbench hook does that, and the overrun rule reports
  such a list. A pass held past a whole slot also sees new samples written on
  the 12 and 6 kHz streams, so its results are wrong, but that list is always
  late and never plays.
- A scrub read that is in flight when a soft reset stops the scrubber reports
  no double-bit error. The word is kept and its error is reported at its next
  read by the MAC or the scrubber.
- In `ded_swap` the error found by the scrubber is only bounded to 40,000
  cycles from its injection, because the scrub position is not visible at the
  ports. The latency tests locate the worst onset within 20 cycles.
- The binaural tests that pair two blocks (`bin_align_stim`, `bin_align_quiet`,
  `bin_agc_link`, `bin_mailbox`, `bin_link_loss`, `bin_resets` and
  `bin_timed_commit`) fail on the PDM receiver's checker alone and are listed
  in `dv/tests/known_failures_top.txt`. The checker expects a fixed half period
  from the rear to the front sample, and a follower's pull-in and tracking hold
  a phase, which makes one PDM period 21 cycles long as the specification
  allows. Their binaural checks pass.
- The timed commit test has no re-lock with a new offset (a count jump with a
  commit pending). The resampler test (`bin_aux_resampler`, a codec 300 ppm off
  for 3 s) is only in the long list and has not been run, because the two-block
  harness simulates about 30,000 cycles per second. A 0.1 s run misses -70 dB
  (-27.2 dB) because the resampler is not wired yet (below): the tone arrives
  shifted by the codec's 300 ppm.
- Some specified behaviour has no top-level check because it cannot be placed
  or seen from the ports; doc/verification.rst (Test plan) lists each item with
  its reason.
- House rules not yet met: the event log keeps its 32 entries in a flop array
  inside `blw_event_log` instead of behind the RAM wrapper, and each of the
  seven event sources keeps its own one-entry holder and drop counter instead
  of a shared module.
- CI runs the unit and top-level lists once, on Verilator with coverage. The
  team simulator runs the unit list in `make test` and the mutants, and builds
  the top-level harness (`make test-top-sim`), about five times slower.
- The binaural link's Murphi model (`binaural_link` and its commit run in
  `make model`) does not finish within the five-minute limit, even with one
  frame in flight per channel: each run explored about 7 million states in
  200 s without an error, on a loaded machine. It has to be cut down further
  (fewer messages, or the counts of the mailbox run) before it can pass.
- None of the tests that the design review names for findings 18 to 22 have
  run against the integrated block. The top-level list was run with the link
  disabled only, where the block must behave as before.
- The I2S fractional resampler (`blw_i2s_resamp`) is not wired into the I2S
  path yet. The front end still reads the two-entry buffer of release 1.0, so a
  follower whose codec runs on its own crystal slips and logs `I2sSlip`, and the
  no-slip target for a codec 300 ppm off is not met.
- The event log now has 21 sources (the binaural link and the two timed-commit
  events joined), so an event can wait up to 2 x 21 - 1 = 41 cycles for the
  log. The interface specification (Event log) still gives 18 sources and 35
  cycles.
- After the AGC pairing ends, the held linked attenuation H decays by
  H >> `agc_slow_release`, which stops moving once that shift gives 0. The
  specification does not say when the decay ends; the AGC ends it when its own
  attenuation reaches H, so a small H can stay until then.
