# Billow-CI

Billow-CI is the sound processor of a 24-electrode cochlear implant, written in
SystemVerilog for IHP SG13G2 at one 61.44 MHz clock. Two PDM microphones and an
I2S stream go in; a CRC-protected Manchester stream to the RF modulator and a
mute line come out. A microcontroller loads the patient map and reads status
over APB4 and takes one interrupt. This is release 1.1: the samples are 24 bits
wide from the decimators to the filterbank, and both accuracy targets are met
over the whole 70 dB input range. The binaural synchronization link, the first
of the later features, is built into the block but not finished; the known
issues below say what it still lacks.

```
 pdm_data_i ──► frontend ──► beamformer ──► AGC ──► filterbank ──► envelope ──► noise ──► loudness ──► selector
 i2s_*      ──►  (CIC, half-band,  (omni, fixed,  (linked   (24 linear-phase (log2,      reduction   (dual path,     (CIS or
                  I2S, mic health)   NLMS)         gain)     128-tap FIRs,   smoothing)              comparator)     n-of-m)
      timebase (slot grid, follower adjustments) ▲   ▲       pre-added MAC)                                          │
                          ▲                      │   │                                                              ▼
 bin_rx_i ──► binaural link (frames, lock, shared count, mailbox) ──► bin_tx_o                                   scheduler
                          │ registers, timed commit                                                              │
 paddr_i ... ──► control (APB4 registers, map banks, CRC-32, checker, swap, faults, mute, event log) ◄──┐         │
 irq_o, mute_o ◄─┘        │ map views, mute                                                                  │     │
                          ▼                                                                                   │     ▼
 bt_rx_i ────────────► link supervisor (back telemetry, re-lock, commands) ──► link framer (CRC-16, Manchester) ◄─┘
                                                                               └──► link_tx_o
```

## Features

- Two PDM microphones at 3.072 MHz, decimated by 128 to 24 kHz into 24-bit
  samples, and an I2S auxiliary input taken as whole 24-bit words, with a
  microphone health monitor. The last PDM bit of every sample falls at a fixed
  slot phase, so a sound reaches the link in at most (F + P - 1) slots plus
  2,309 cycles.
- Omni, fixed and adaptive two-microphone beamforming, and a dual-loop AGC.
- A half-band tree and 24 complex 128-tap linear-phase band-pass filters on one
  shared MAC that pre-adds the two samples of each conjugate tap pair, so a pass
  of all 24 channels takes 1,542 cycles. Results keep two fraction bits.
  Coefficient and history RAMs are SECDED protected and scrubbed.
- Log-domain envelope, noise reduction and loudness mapping between T and C
  levels, computed by two independent datapaths and compared.
- CIS or n-of-m selection, slot scheduling with issue-time safety checks, and
  one 64-bit CRC-protected frame per 41.67 us slot on a Manchester link. A late
  list plays idle and is logged as an overrun.
- A double-buffered map with CRC-32 and a checker that rejects unsafe maps,
  swapped only at a frame boundary. Every event is either logged or counted,
  and the event log serves faults and other events in turn, so no source waits
  more than 41 cycles.
- The APB request is registered at the block edge in the setup cycle. Writes
  complete in their first access cycle and reads one cycle later.
- A binaural synchronization link on `bin_tx_o` and `bin_rx_i`, off after reset:
  one frame per slot to the processor on the other ear, leader and follower
  roles, follower slot alignment within one link bit, a shared slot count,
  linked AGC attenuation, a timed map commit and a host mailbox. With the link
  disabled the block behaves as release 1.1 without it.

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
took 46 minutes, most of it the coverage build and the two-block binaural runs (about ten minutes each for the stimulating alignment runs). That run stopped after `make coverage`, on six tests that the reference model scored with an old interrupt-enable width and sample scale, corrected since; `make budget`, `make elab`, `make formal` and `make mutants` were then run on their own on the same RTL and passed. Other targets run outside CI:

| Target | What it does |
|---|---|
| `make test` | unit testbenches in the team simulator, the top-level list on Verilator, the error budget |
| `make test-unit-verilator` | every unit testbench under Verilator |
| `make test-top` | the top-level list on Verilator without coverage |
| `make test-top-long` | random seeds 4 to 8, the latency entries with more onset phases, and the three-second resampler run |
| `make test-top-sim` | the top-level list on the team simulator |
| `make model` | the Murphi models of the link protocol, the map swap and the binaural link |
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
| `rtl/` | RTL, file lists `blw.f` (design) and `blw_chk.f` (bound checkers); the binaural link unit is in `rtl/bin/` |
| `dv/` | unit testbenches (`tb/`), the C++ top-level harness with its testbench probes and the two-block binaural driver (`harness/`), the bit-true reference model and the double-precision chain (`model/`), SRAM simulation models (`sim/`), proofs (`formal/`), mutants (`mutants/`), coverage lists (`coverage/`), test inputs (`tests/cases/`) |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | constraints and layout settings |
| `sw/` | register header `blw_regs.h` |
| `scripts/` | coefficient and table generators, test, coverage and mutant runners |
| `tools/` | everything that names the team's own tools |

## Measured results

Every figure below comes from the top-level list (`dv/harness/tests.list`),
which `make test-top` runs and which CI runs under `make coverage`, unless the
row names another target. The top-level figures were read from the logs of the
top-level list of one `.ci/run` on the final RTL. The reference model was
corrected after that run in one point (below), and the tests it touched were
run again.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Envelopes against the double-precision chain, tones on all three streams and speech-shaped noise over a 70 dB input range | 0.5 dB | 0.021 dB worst over 6,987 envelopes (`accuracy_tone_6k`, `_12k`, `_24k` 0.015 dB, `accuracy_noise` 0.021 dB, `accuracy_bound_low` 0.018 dB, `accuracy_resolved` 0.002 dB) | `make test-top` |
| Levels against the double-precision chain, same runs | one clinical step | 0.53 steps worst over 5,774 levels (0.50 in every test but `accuracy_bound_low`, 0.53 there, at the loudness slope bound at the bottom of the range); `accuracy_bound` 400 levels, 0.10 step worst | `make test-top` |
| Fixed-point level error at the checker's bounds over a 70 dB range | a third of a step | 0.3015 steps at the bottom of the range by a 4 x RMS bound of the samples' rounding; envelope budget holds from a filter output of 43.2 | `make budget` |
| Latency from the microphones, group delays of the decimators and band-pass filters taken off: 6-channel CIS at F = 6, 24-channel CIS at F = 24, 8-of-20 at F = 8 | 2F = 12, 48, 16 slots | 11.902, 47.902, 15.902 slots (`latency_onset`) | `make test-top` |
| Same, channels on the 24, 12 and 6 kHz streams, F = 6 | 2F = 12 slots | 9.902, 10.902, 11.902 slots (`multirate_latency`) | `make test-top` |
| Same, a channel with rate divider 8, F = 6 | (8F + P - 1) slots + 2,400 cycles = 53.938 slots | 53.902 slots | `make test-top` |
| D, last PDM bit of the newest sample to its list's first frame | 2,400 cycles | 2,309 cycles by design; the list changes 2,309 to 2,329 cycles before its first frame at the ports (20-cycle search step) | `make test-top` |
| Link frames and audio samples against the bit-true reference model | every frame equal | 48,245 frames (35,089 STIM) and 241,550 audio samples at five probe points, 0 differ | `make test-top` |
| Event log records, host accesses, register reads, command slots and `irq_o` against the reference model | every prediction equal | 892 log records read, 685 of them predicted, all matched; 948,950 host access responses and 948,953 access-cycle counts, all matched; 799,497 register reads, 17 of them mismatched (the model kept `IRQ_ENABLE` to bits 6:0, corrected after that run, and the six tests concerned pass since); 141 command slots matched; `irq_o` compared in 123.6 million cycles, 0 mismatches | `make test-top` |
| Reproducibility, the same stimulus in a second model with other power-up values | equal pins and frames | every pin equal in every slot (`reproducible`) | `make test-top` |
| Aggregate rate, 6-channel CIS at F = 6 | 24,000 pulses per second | 24,000, zero overlaps (`rate_24k`) | `make test-top` |
| Overlaps and rate violations | zero | zero in every test, random seeds 1 to 3, 14, 16 and 21 included | `make test-top` |
| Frame start against its slot | within one link bit (40 cycles) | 0 cycles off the slot grid in every single-block test | `make test-top` |
| Coil-off to mute | 2 ms | 1.458 ms (`coil_off`) | `make test-top` |
| Link restored to stimulation | 20 ms | 2.125 ms (`coil_off`) | `make test-top` |
| Single-bit RAM errors | no change on the link | 200 frames equal to a reference run on each of seeds 1, 2 and 3 (`faults`) | `make test-top` |
| Double-bit RAM error, map bank flip, raised C bit, framer check failure, to mute | one slot (2,560 cycles) | 365 to 375, 212 to 216 and 57 to 92 cycles after injection over seeds 1 to 3, and 4 cycles after the slot tick, each logged (`faults`) | `make test-top` |
| Binaural alignment while the follower stimulates, 200 ppm apart, largest gap | one link bit within 60 ms | pull-in 41.55 ms (+200 ppm) and 29.37 ms (-200 ppm), worst grid error once pulled in 37.6 cycles (`bin_align_stim`); unit testbench 40.716 and 29.064 ms, worst 32 cycles | `make test-top`, `make test-unit` |
| Binaural alignment while the follower does not stimulate | one link bit within 1 ms | within 0.08 ms of link up (`bin_align_quiet`) | `make test-top` |
| Linked AGC attenuation at the largest offset and modem delay | bit-equal on both sides | 345 and 344 samples paired on both sides, 0 unequal, 0 different from the model (`bin_agc_link`) | `make test-top` |
| Binaural mailbox with lost, broken and cut frames | every message delivered once or counted lost | 90 messages: 55 delivered, 35 counted lost, as the model gives (`bin_mailbox`) | `make test-top` |
| Binaural link loss | down within its register-set count | down after 2.72 and 5.72 slots for counts of 1 and 4 (`bin_link_loss`) | `make test-top` |
| Timed commit agreed through the mailbox | both sides swap at their first compute tick at or after S | swaps at shared count 143 and 144 for S = 137, F = 8, across a 12-slot fade; S out of range rejected, a late check swaps late, a cancel keeps the old map (`bin_timed_commit`) | `make test-top` |
| Binaural link disabled | frames as without the link | 606 frames per block, equal to each block alone, 2,560-cycle slots (`bin_disabled_alone`) | `make test-top` |
| Line and branch coverage of `rtl/`, unit and top-level tests | 90 % each, every cover point of the test plan | 99.6 % lines (5,370 of 5,393), 99.2 % branches (2,578 of 2,598), 28 of 28 cover points, from the runs that passed in the last full run (13 failing runs left out, all since corrected or listed below) | `make coverage` |
| Formal proofs | pass | 14 of 14 tasks, all unbounded (FIFO, event log, map swap and banks, scheduler, MAC reads, list handover) | `make formal` |
| Mutants | every one killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent, 2 waived (a reset value that is always loaded before it is read, and an AGC saturation value that an attenuating gain never reaches), 0 survived, 0 without a verdict | `make mutants` |
| Murphi models | no violation, under 5 minutes each | pass; link protocol 5.4 million states in 63 s, map swap 1.2 million in 20 s, binaural lock and timed commit 1.6 million in 51 s, binaural mailbox 4.2 million in 94 s; every binaural check fails on its deliberate fault | `make model` |
| Setup slack after layout, slow / fast corner | 0 ns or more | +3.057 / +7.188 ns | `make pnr` |
| Hold slack after layout, slow / fast corner | 0 ns or more | +0.279 / +0.141 ns | `make pnr` |
| Router DRC violations, wiring faults | none | none | `make pnr` |
| Synthesized netlist against the RTL, routed against synthesized | equivalent | equivalent, equivalent | `make pnr` |
| Reset from X on the synthesized netlist | every control output known | known (10,243 checks) | `make pnr` |
| Top-level test on the synthesized netlist | passes | `boot_commit_run` passes, 480 frames equal to the reference model | `make pnr` |
| Cells after synthesis | | 218,858 (29,004 registers, 3.93 mm²); release 1.0 had 200,829. The layout added 20,917 hold buffers | `make pnr` |

The whole block is laid out at full size, not at reduced sizes or unit by
unit. The figures and the commit are recorded in `doc/signoff.rst`.

## Known issues

- The hold repair inserts 20,917 buffers (9.6 % of the cells) against an aim of
  under 5 %. Two layouts of the same RTL before the binaural link gave 27,187
  at a 0.3 ns margin and 18,997 (9.0 %) at the flow's usual 0.2 ns. Nearly all
  repaired endpoints are flop-to-flop paths a few picoseconds short of the
  margin at the fast corner (`doc/signoff.rst`, Hold repair); no RTL cause was
  found.
- The AGC does more than one wide add in a pipeline stage in three places: the
  output stage (variable shift, rounding add and saturation), which is the
  latest path of the synthesis estimate at 0.257 ns of slack; the detector step
  (subtract, variable shift and add); and the choice between the own and the
  linked attenuation (a compare and a multiplexer beside the rounding add).
  Each meets the clock by the estimate and in the layout.
- The error budget's `level_range` check covers a tone at the band centre. At
  the accuracy tests' lowest scored filter output (38), the budget's 4 x RMS
  bound is 0.19 dB, above a third of the 0.5 dB target, while the measured
  error there stays within 0.021 dB. For weak bands of quiet noise only the
  tests show that the target is met.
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
- No top-level test floods the event log with faults. The 41-cycle wait bound
  is checked by the log's assertion and the event-log proof.
- Some specified behaviour has no top-level check because it cannot be placed
  or seen from the ports; doc/verification.rst (Test plan) lists each item with
  its reason.
- House rule not yet met: the event log keeps its 32 entries in a flop array
  inside `blw_event_log` instead of behind the RAM wrapper.
- CI runs the unit and top-level lists once, on Verilator with coverage. The
  team simulator runs the unit list in `make test` and the mutants, and builds
  the top-level harness (`make test-top-sim`), about five times slower.

The binaural synchronization link is not finished. What it still lacks:

- The I2S fractional resampler (`blw_i2s_resamp`, with its own unit test) is
  not wired into the I2S path. The front end still reads the two-entry buffer
  of release 1.0, so a follower whose codec runs on its own crystal slips and
  logs `I2sSlip`, and the no-slip target for a codec 300 ppm off is not met at
  the ports. `bin_aux_resampler` (long list) misses its -70 dB bound for that
  reason (-27.2 dB on a 0.1 s run); the three-second run has not been made,
  because the two-block harness simulates about 30,000 cycles per second.
- `bin_link_loss` is listed in `dv/tests/known_failures_top.txt`. In the
  plain build the leader side reads `STATE` down one slot later than the
  binaural model (2.72 against 1.71 slots after the cut for `DOWN_SLOTS` 1),
  while the follower side matches it; the coverage build passed. The cause is
  not found yet.
- The PDM receiver's checker was corrected after the last full run, because a
  follower's held and skipped phases make a PDM period 19 to 21 cycles long.
  The five two-block tests it had failed (`bin_align_stim` 2 and 4,
  `bin_align_quiet` 2 and 4, `bin_agc_link` 2) were run again in the plain
  build and pass; they have not run under coverage since.
- The unit testbench `bin_link` fails on seeds 3 and 4 and is listed in
  `dv/tests/known_failures.txt`. Those seeds change `ROLE` while the link stays
  enabled, and the unit then clears `COUNT_VALID`, which the specification
  keeps until a block reset or a cleared `ENABLE`. The register block refuses
  a `ROLE` write while `ENABLE` is 1, so the case cannot arise at the ports,
  but the unit and its specification disagree.
- The two-block tests compare the state, the shared count, `PHASE_ERROR`, the
  linked attenuation, the mailbox and the timed commit with the binaural
  model, but not the binaural events in the log (`BinState`, `BinCountJump`,
  `BinStep`, `BinMailLost`), and register reads beyond the status fields. The
  single-block reference model knows nothing of the binaural link. The access
  after a soft reset in `bin_resets` lands within about two cycles of the end
  of the reset, not exactly in the first cycle. The stimulating alignment runs
  take about five minutes each.
- No top-level test re-locks with a new offset while a timed commit is
  pending. The Murphi model covers that case.
- Linked AGC attenuation is bit-equal only in samples that both sides pair.
  The leader locks a few slots after the follower, so the two sides start and
  stop pairing up to a few samples apart. After the pairing ends, the held
  linked attenuation decays by H >> `agc_slow_release` until the own
  attenuation reaches it; the specification does not say when the decay ends.
- When every frame with number 0 after a sender's reset is missed, the far
  side counts the restarted message numbers as lost (Murphi finding
  unseen_sender_reset, in the specification).
- No formal property covers the slot-length bound or the mailbox accept rule
  yet (the timebase and binaural checkers assert them in simulation), the map
  swap proof ties the timed commit's new inputs off, and no mutant row lies in
  `rtl/bin/`, because the unit's own test does not pass yet.
