# Billow-CI

Billow-CI is the sound processor of a 24-electrode cochlear implant, written in
SystemVerilog for IHP SG13G2 at one 61.44 MHz clock. Two PDM microphones and an
I2S stream go in; a CRC-protected Manchester stream to the RF modulator and a
mute line come out. A microcontroller loads the patient map and reads status
over APB4 and takes one interrupt. This is release 1.2. It adds the binaural
synchronization link, the first of the later features, which joins two of these
blocks, one per ear: slot alignment, a shared slot count, linked AGC, a timed
map commit, a host mailbox, and an I2S input that follows a codec on its own
crystal. The samples are 24 bits wide from the decimators to the filterbank,
and both accuracy targets are met over the whole 70 dB input range.

The acoustic path with feedback cancellation, for users who also wear a
hearing-aid receiver, is being added on top of release 1.2. Its canceller,
forward path and receiver output are in the RTL with two new ports,
`rcv_pdm_o` and `rcv_en_o`, and the path is off after reset. It is not part of
a release yet. The known issues below list what is still open.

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

 Acoustic path, off after reset (the canceller then passes both microphones through):

 frontend ──► canceller ──────────────► beamformer ──┬──► AGC ──► filterbank ...
  front,      (two 64-tap NLMS,                      │ before the AGC
  rear        one shared multiplier)                 ▼
                   ▲ reference            acoustic path (alignment delay, four bands with gain
                   │                      and compression, frequency shift, volume, limiter,
                   │                      MPO clamp)
                   │                                 │ receiver sample
                   └─────────────────────────────────┤
                                                     ▼
                  rcv_pdm_o, rcv_en_o ◄── receiver output (interpolation by 128, sigma-delta
                                          modulator, MPO comparator)
```

## Features

- Two PDM microphones at 3.072 MHz, decimated by 128 to 24 kHz into 24-bit
  samples, and an I2S auxiliary input taken as whole 24-bit words through a
  64-word buffer and a fractional resampler steered by its fill, so a codec
  within 300 ppm of the sample tick never slips, with a microphone health
  monitor. The last PDM bit of every sample falls at a fixed
  slot phase, so a sound reaches the link in at most (F + P - 1) slots plus
  2,309 cycles.
- Omni, fixed and adaptive two-microphone beamforming, and a dual-loop AGC with
  one wide add per pipeline stage.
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
  and the event log serves faults and other events in turn, so an event waits
  at most 47 cycles and a fault at most 17.
- The APB request is registered at the block edge in the setup cycle. Writes
  complete in their first access cycle and reads one cycle later.
- A binaural synchronization link on `bin_tx_o` and `bin_rx_i`, off after reset:
  one frame per slot to the processor on the other ear, leader and follower
  roles, follower slot alignment within one link bit (a stimulating follower
  only lengthens slots to pull in), a shared slot count, linked AGC attenuation
  paired from the state that both sides' frames carry, a timed map commit and a
  host mailbox that delivers every message once or counts it lost. With the
  link disabled the block behaves as it does without it. The binaural and
  back-telemetry receivers share one chip decoder.
- An acoustic path for a hearing-aid receiver, off after reset and not yet
  released: two 64-tap NLMS feedback cancellers on one shared multiplier
  between the front end and the beamformer, an alignment delay in a SECDED
  RAM, four bands with gain and log-domain compression, a frequency shift,
  volume, a fast limiter, an MPO clamp, and interpolation by 128 into a
  fourth-order one-bit sigma-delta modulator with an MPO comparator. Its unit
  testbenches and every `ac_*` test of the CI list pass; the long list's
  results are in the known issues.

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
it needs and calls it. On this 8-core machine a `.ci/run` from a clean clone of the present tree
passed whole in 80 minutes (498 minutes of processor time; 72 unit and 152
top-level tests passed, the top-level list took 21,181 s of processor time).
The last run before the soft-reset mends took 55 minutes and 297 minutes, with
a list of 12,989 s. The eight tests added with the mends take 860 s of that list.
Four other tests of the list (`random` 2, `faults` 2, `accuracy_tone_6k` 1,
`mic_saturated` 1), each run on coverage builds of the tree before the mends
and of the present tree, side by side on this machine, took the same processor
time within 7 %, so these did not grow with the changed code. The earlier run
was not repeated on this machine, and the rest of the growth was not traced
test by test. Half of a
run's processor time is the floor for a machine with two cores. The list runs
in the order of its measured times, longest first.
Other targets run outside CI:

| Target | What it does |
|---|---|
| `make test` | unit testbenches in the team simulator, the top-level list on Verilator, the error budget |
| `make test-unit-verilator` | every unit testbench under Verilator |
| `make test-top` | the top-level list on Verilator without coverage |
| `make test-top-long` | random seeds 4 to 8, the latency entries with more onset phases, the stimulating alignment runs from a small grid error (`bin_align_stim` 3 and 4), the resampler runs of 0.4 s and 3 s (`bin_aux_resampler`), and the soft reset at the 15th failed command (`link_lost_soft_reset` 3) |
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
row names another target. The top-level figures of the table below were read
from the logs of release 1.2's `.ci/run`; the present tree passes the same
tests with the acoustic path off, and its coverage, proof and mutant figures,
which are given here, come from the runs named in Build and test.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Envelopes against the double-precision chain, tones on all three streams and speech-shaped noise over a 70 dB input range | 0.5 dB | 0.021 dB worst over 6,987 envelopes (`accuracy_tone_6k`, `_12k`, `_24k` 0.015 dB, `accuracy_noise` 0.021 dB, `accuracy_bound_low` 0.018 dB, `accuracy_resolved` 0.002 dB) | `make test-top` |
| Levels against the double-precision chain, same runs | one clinical step | 0.53 steps worst over 5,774 levels (0.50 in every test but `accuracy_bound_low`, 0.53 there, at the loudness slope bound at the bottom of the range); `accuracy_bound` 400 levels, 0.10 step worst | `make test-top` |
| Fixed-point level error at the checker's bounds over a 70 dB range | a third of a step | 0.3015 steps at the bottom of the range by a 4 x RMS bound of the samples' rounding; envelope budget holds from a filter output of 43.2 | `make budget` |
| Latency from the microphones, group delays of the decimators and band-pass filters taken off: 6-channel CIS at F = 6, 24-channel CIS at F = 24, 8-of-20 at F = 8 | 2F = 12, 48, 16 slots | 11.902, 47.902, 15.902 slots (`latency_onset`) | `make test-top` |
| Same, channels on the 24, 12 and 6 kHz streams, F = 6 | 2F = 12 slots | 9.902, 10.902, 11.902 slots (`multirate_latency`) | `make test-top` |
| Same, a channel with rate divider 8, F = 6 | (8F + P - 1) slots + 2,400 cycles = 53.938 slots | 53.902 slots | `make test-top` |
| D, last PDM bit of the newest sample to its list's first frame | 2,400 cycles | 2,309 cycles by design; the list changes 2,309 to 2,329 cycles before its first frame at the ports (20-cycle search step) | `make test-top` |
| Link frames and audio samples against the bit-true reference model | every frame equal | 70,815 frames (45,559 STIM, both blocks of every two-block run included) and 265,005 audio samples at five probe points, 0 differ | `make test-top` |
| Event log records, host accesses, register reads, command slots and `irq_o` against the reference model | every prediction equal | 2,293 log records read, 1,279 of them predicted, all matched; 1,419,170 host access responses and 1,419,264 access-cycle counts, all matched; 967,903 register reads, all matched; 254 command slots matched; `irq_o` compared in 232.2 million cycles, 0 mismatches | `make test-top` |
| Reproducibility, the same stimulus in a second model with other power-up values | equal pins and frames | every pin equal in every slot (`reproducible`) | `make test-top` |
| Aggregate rate, 6-channel CIS at F = 6 | 24,000 pulses per second | 24,000, zero overlaps (`rate_24k`) | `make test-top` |
| Overlaps and rate violations | zero | zero in every test, random seeds 1 to 3, 14, 16 and 21 included, and on the follower of every two-block run | `make test-top` |
| Frame start against its slot | within one link bit (40 cycles) | 0 cycles off the slot grid in every single-block test | `make test-top` |
| Coil-off to mute | 2 ms | 1.458 ms (`coil_off`) | `make test-top` |
| Link restored to stimulation | 20 ms | 2.125 ms (`coil_off`) | `make test-top` |
| Single-bit RAM errors | no change on the link | 200 frames equal to a reference run on each of seeds 1, 2 and 3 (`faults`) | `make test-top` |
| Double-bit RAM error, map bank flip, raised C bit, framer check failure, to mute | one slot (2,560 cycles) | 365 to 375, 212 to 216 and 57 to 92 cycles after injection over seeds 1 to 3, and 4 cycles after the slot tick, each logged (`faults`) | `make test-top` |
| Binaural alignment while the follower stimulates, 200 ppm apart, largest gap | one link bit within 60 ms | pull-in 41.55 ms (+200 ppm, G = 2,518) and 29.37 ms (-200 ppm, G = 2,513), worst grid error once pulled in 37.6 and 37.1 cycles, shortest pulse interval 8.000 slots in leader cycles against a map minimum of 8 (`bin_align_stim` 1 and 2); 40.0 cycles worst in `bin_align_stim` 4 | `make test-top`, `make test-top-long` |
| Binaural alignment while the follower does not stimulate | one link bit within 1 ms | within 0.08 ms of link up in all four runs, worst grid error once locked 39.6 cycles (`bin_align_quiet`) | `make test-top` |
| Linked AGC attenuation at the largest offset and modem delay | bit-equal on both sides | 367 and 366 samples paired on both sides, 0 unequal, first and last paired sample equal, linked values up to 8,448 (`bin_agc_link` 1 and 2); with 5 % lost and 5 % broken frames 23 and 18 unequal samples, each one with a far frame missing (0.44 and 0.30 per missing frame against the specified one), 0 above the specified bound, 0 unequal where both far frames were good (`bin_agc_link` 3 and 4) | `make test-top` |
| Hold of the linked attenuation after a loss | decays by max(H >> `agc_slow_release`, 1) to its specified end | every AGC output of both sides equal to the hold model (`bin_agc_decay`) | `make test-top` |
| Binaural mailbox with lost, broken and cut frames | every message delivered once or counted lost | 90 messages: 55 delivered, 35 counted lost, as the model gives, 35 `BinMailLost` events as predicted (`bin_mailbox`) | `make test-top` |
| Binaural link loss | down within its register-set count | down after 2.70 / 2.71 slots (leader / follower) for `DOWN_SLOTS` 1 at a modem delay of 1,000 cycles and 3.71 at one slot, each equal to the model; strobes one cycle before, on and one cycle after a slot tick at 0 ppm likewise (`bin_link_loss` 1 to 5) | `make test-top` |
| Timed commit agreed through the mailbox | both sides swap at their first compute tick at or after S | swaps at shared count 143 and 144 for S = 137, F = 8, across a 12-slot fade; S out of range rejected, a late check swaps late, a cancel keeps the old map (`bin_timed_commit`); a re-lock with a new offset while pending swaps late with `TimedLate` 1 and a count jump of -23 as predicted, and a cleared `ENABLE` gives `TimedLate` 2 (`bin_relock_commit`) | `make test-top` |
| Resets on one side in mid-traffic | access in the first cycle after each reset served | a command push in the first cycle after the soft reset served with no wait, one in its last cycle refused; a write set up in the first cycle after the block reset served in one access cycle; the follower swaps its pending commit at S in holdover (`bin_resets`) | `make test-top` |
| I2S input from a codec 300 ppm off the sample tick | no slip; error of the resampled tone within -70 dB | no slip; -93.3 dB over 3 s (+300 ppm, `bin_aux_resampler` 1) and -71.0 dB (-300 ppm, `bin_aux_resampler` 2); unit testbench -78.9 / -79.0 dB at 10 kHz and -81.8 dB at 8 kHz (`i2s_resamp`) | `make test-top-long`, `make test-unit` |
| Binaural link disabled | frames as without the link | 606 frames per block (527 STIM), equal to each block alone, 2,560-cycle slots (`bin_disabled_alone`) | `make test-top` |
| Both blocks of every two-block test against their own reference model | every frame equal | 17,879 link frames (7,661 STIM) and 14,250 binaural frames compared field by field over the 23 two-block runs, 0 differ; 32,129 frame starts on the predicted follower grid, 0 off it; 107,513 `BIN_STATUS` reads, all matched; 222,727 host responses matched (scored up to a commit written with `ARM` set, see the known issues) | `make test-top` |
| Line and branch coverage of `rtl/`, unit and top-level tests, generated constant tables left out (`dv/coverage/generated.csv`) | 90 % each, every cover point of the test plan | 99.6 % lines (5,441 of 5,464), 99.0 % branches (1,970 of 1,989); with the generated tables 99.7 % and 99.4 %; every cover point of the test plan reached | `make coverage` |
| Same, the RTL that the binaural link and the acoustic path added or changed (`dv/coverage/new_rtl.csv`) | 90 % each, the new cover points | 99.6 % lines (3,218 of 3,231), 99.0 % branches (1,144 of 1,156) | `make coverage` |
| Formal proofs | pass | 26 of 26 tasks pass in the `.ci/run` named in Build and test: 14 proofs, all unbounded, and the covers; the slot-length cover task took 189 s there, and it once timed out at 600 s on a machine at a load of about 14 (see the known issues) | `make formal` |
| Mutants | every one killed or proved equivalent, at most two waived | 46 rows (30 of release 1.0, 10 of the binaural link, the acoustic share and one row that replaced a pruned one): 35 killed, 9 proved equivalent, 2 waived (a reset value that is always loaded before it is read, and an AGC saturation value that an attenuating gain never reaches), 0 survived, in one `make mutants` on the present tree | `make mutants` |
| Murphi models | no violation, under 5 minutes each | pass, run again for this release: link protocol 5.4 million states in 23 s, map swap 1.2 million in 22 s, binaural lock and timed commit 1.6 million in 65 s, binaural mailbox 4.2 million in 89 s; every check fails on its deliberate fault. The models are those of release 1.1 and do not model the slot-tick rule or the pairing from the frames' state | `make model` |
| Setup slack after layout, slow / fast corner | 0 ns or more | +2.408 / +6.923 ns | `make pnr` |
| Hold slack after layout, slow / fast corner | 0 ns or more | +0.359 / +0.254 ns | `make pnr` |
| Router DRC violations, wiring faults | none | none | `make pnr` |
| Synthesized netlist against the RTL, routed against synthesized | equivalent | both equivalent (108 s and 9.4 s) | `make pnr` |
| Reset from X on the synthesized netlist | every control output known | known (10,243 checks) | `make pnr` |
| Top-level test on the synthesized netlist | passes | `boot_commit_run` passes, 480 frames equal to the reference model | `make pnr` |
| Cells after synthesis | | 360,917 (49,902 registers, 6.12 mm² with the three macros); release 1.2 had 234,044. The layout added 49,006 hold buffers. The synthesis estimate leaves 0.014 ns of setup slack at the slow corner | `make pnr` |

### Acoustic path

The top-level and coverage figures come from the `.ci/run` named in Build and
test, on the present RTL (its `make coverage` ran both lists and the report, and
stopped only at the one cover point that the CI list now reaches), and the
long-list figures from the acoustic entries of `tests_long.list` run alone.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Receiver output after the microphone sound at 1 kHz, alignment delay 0, at the ports | 4 ms | half amplitude after 2.786 ms, phase delay 2.393 ms (`ac_latency`) | `make test-top` |
| Band gain and compression against the double-precision model | 0.5 dB over 70 dB of input | 0.17 dB worst over 4 points per band spanning 70 dB (`ac_band_gain` 1); 0.21 dB over 32 points (`ac_band_gain` 2) | `make test-top`, `make test-top-long` |
| In-band noise and distortion to 10 kHz, -6 dBFS tone at the microphones, single block | 90 dB below full scale | 94.8 dB (`ac_noise` 1 and 2) | `make test-top`, `make test-top-long` |
| Same, binaural follower 200 ppm from its leader | 90 dB below full scale | 94.8 dB at +200 ppm (`ac_follower_noise` 1); -200 ppm fails, measured before lock (known issues); receiver output unit -96.8 and -97.0 dBFS at +200 and -200 ppm (`rcv_out` seed 1) | `make test-top-long`, `make coverage` |
| Receiver samples above the MPO, 20 dB of overdrive at every band's largest gain | none | none, largest -15.45 dBFS against a clamp level of -15.52 dBFS for an MPO of -12.00 dBFS (`ac_mpo_overdrive`) | `make test-top` |
| Loop stable from a fitted start above the canceller-off limit | stable | telephone path at 11 dB of forward gain, 10 dB above the level where the loop without the canceller rises 10 dB in 13 ms: -36.3 dBFS against -35.0 dBFS from the forward gain alone, limiter never engaged (`ac_stable` 3); closed and open fits stable (`ac_stable` 1 and 2) | `make test-top`, `make test-top-long` |
| Receiver mute after an MPO excess, repeated overloads or a double error in the alignment RAM, electric path going on | within one sample, logged | `rcv_en_o` falls 0.99 slots after the fault record in `ac_fault_mpo` and `ac_fault_align_ram`, and 7.97 samples after the forced overloads began in `ac_fault_overload` (two overload events, then the fault), with records 0x85, 0x86 and 0x87 logged and stimulation going on; modulator input zero in the cycle after a mute (`rcv_mute` proof) | `make test-top`, `make formal` |
| Canceller, added stable gain over the canceller off, closed, open and telephone paths | 15 dB | 36, 34 and 37 dB (`afc` seed 1) | `make coverage` |
| Canceller, howl after a 10 dB path change | none later than 500 ms | ends 286, 276 and 215 ms after the change (`afc` seed 1) | `make coverage` |
| Canceller, loss of a 2 s pure tone with the frequency shift on | 3 dB | 1.85, 1.87 and 1.87 dB (`afc` seed 1) | `make coverage` |
| Line and branch coverage, whole block | 90 % each | 99.6 % lines (5,441 of 5,464), 99.0 % branches (1,970 of 1,989) | `make coverage` |
| Same, new and changed RTL of the binaural link and the acoustic path (`dv/coverage/new_rtl.csv`) | 90 % each | 99.6 % lines (3,218 of 3,231), 99.0 % branches (1,144 of 1,156); every file of the forward path 100 %, `blw_afc.sv` 98.6 % and 97.7 %, `blw_rcv_out.sv` 100 % and 97.1 % | `make coverage` |
| Cover points of the acoustic units and control | every one reached | 26 of 26 (`cov_ctrl_receiver_pull_in` 1,193 times) | `make coverage` |
| Formal proofs of the acoustic path | pass | `ac_clamp` (no sample leaving the clamp above its MPO, k-induction of length 24), `rcv_mute` (a mute zeroes the modulator input in the next cycle, k-induction of length 2, and on the modulator alone, length 4) | `make formal` |
| Mutants of the acoustic share and the row that replaced a pruned one | every one killed or proved equivalent, at most two waived | rows 44 to 50 run alone: 4 killed, 3 proved equivalent, 0 survived | `make mutants` |

The whole block is laid out at full size, not at reduced sizes or unit by
unit. The figures and the commit are recorded in `doc/signoff.rst`.

## Known issues

- The hold repair inserts 49,006 buffers (11.3 % of the cells) against an aim of
  under 5 %. The block with the acoustic path needs a 0.3 ns margin, because at
  0.2 ns (36,871 buffers, 8.7 %) the routes left the APB address input
  `paddr_i[5]` 3 ps short of hold at the slow corner. Release 1.2 had 22,130
  (9.5 %) at 0.2 ns (`doc/signoff.rst`, Hold repair); no RTL cause was found.
- `ac_latency` on the synthesized netlist (outside `make pnr`) fails its two
  receiver-sample checks, because a netlist build has no testbench probe and
  no sample reaches the comparison. `rcv_pdm_o` and `rcv_en_o` equal the
  model in every cycle there, and the latency at the ports is 2.786 ms.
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
- The reference model places the selector's read of the run-time disable mask
  1,610 cycles after the compute tick, one cycle before the read that the
  interface specification gives (Requests that meet). For a write in the cycle
  before the read it therefore predicts the electrode in the list. This
  follows from reading the model and the RTL and has not been seen in a run.
- The list handover proof reads internal register names of the scheduler in
  its helper invariants, so a rename there breaks the proof (it then fails, it
  does not pass). The event log proof reads the flop array of the log's RAM
  wrapper, which holds while the log stays below the wrapper's macro threshold.
- The list-deadline assertion exempts a pass whose MAC was held for more than
  32 cycles. Only the testbench hook does that, and the overrun rule reports
  such a list. A pass held past a whole slot also sees new samples written on
  the 12 and 6 kHz streams, so its results are wrong, but that list is always
  late and never plays.
- The interface specification (Soft datapath reset, and Requests that meet) says
  that a coefficient access in progress when `SOFT_RESET` is written completes
  first and that the datapath reset starts after it. The register block asserts
  the datapath reset in the cycle after the write and holds only the reset's
  last cycle until the coefficient port is idle. This was found by reading the
  RTL and has not been run.
- A scrub read that is in flight when a soft reset stops the scrubber reports
  no double-bit error. The word is kept and its error is reported at its next
  read by the MAC or the scrubber.
- In `ded_swap` the error found by the scrubber is only bounded to 40,000
  cycles from its injection, because the scrub position is not visible at the
  ports. The latency tests locate the worst onset within 20 cycles.
- No top-level test floods the event log with faults. The log's assertion holds
  every source to the 47-cycle bound but does not check the 17-cycle bound of a
  fault, and the event-log proof checks the arbitration rule with three sources.
  The proof assumes sources that keep their event until it is taken, so the ports
  that switch to a lower place while they wait (supervisor, binaural link,
  acoustic path) are checked only in simulation. The log's checker names these
  three by their source numbers at its bind, which must follow the source order
  of the control unit. A switch between a fault and another event restarts that
  source's 47-cycle count, so the bound is not checked across such a switch.
- Some specified behaviour has no top-level check because it cannot be placed
  or seen from the ports; doc/verification.rst (Test plan) lists each item with
  its reason.
- CI runs the unit and top-level lists once, on Verilator with coverage. The
  team simulator runs the unit list in `make test` and the mutants, and builds
  the top-level harness (`make test-top-sim`), about five times slower.
- CI misses its half-hour aim on 8 cores (80 minutes, see Build and test) and
  cannot pass within CI's two-hour limit on a machine with two cores: 498
  minutes of processor time give at least 249 minutes there. The top-level list's
  processor time grew by about 65 % with the acoustic path, most of it in tests
  that keep the path off: the forward path runs on every beam sample whether
  the path is enabled or not, and every cycle of the larger design is
  simulated. A session on two cores must first cut the list's processor time
  (the forward path idle while the path is off, the coverage-neutral long runs
  on a plain build) before CI can pass there.

Acoustic path:

- The acoustic path is not released, and the version stays 1.2, because the
  items below are open.
- Long-list runs (`make test-top-long`, the acoustic entries run alone on the
  present RTL): `ac_stable` 1 and 2 (closed and open fits), `ac_band_gain 2`
  (32 points over 70 dB), `ac_noise 2`, `ac_follower_noise 1` (200 ppm fast)
  and `ac_follower_step 1` pass. `ac_fit_measure` 1 and 2, `ac_follower_noise 2`
  and `ac_stable` 4 to 6 fail and are listed with their reasons in
  `dv/tests/known_failures_top.txt`: the cancellers' taps after 100 ms stay 10
  to 19 dB away from the computed fitted paths against the test's -10 dB (not
  traced), the follower 200 ppm slow is measured before it has locked, and the
  0.2 s closed-loop runs reach the harness's cycle watchdog.
- The CI list closes the loop on the telephone path alone (`ac_stable 3`, 10 dB
  above the path's peak, where the loop without the canceller reaches 10 dB above
  the forward gain alone within 13 ms). The closed and open fits close it in the
  long list only. The canceller-off run counts as howling when its level has
  risen by 10 dB, not when the limiter engages.
- The slot-length cover task of `make formal` takes 135 s on an otherwise idle
  machine within its 600 s budget, and once timed out at a machine load of about
  14, so a busy machine can fail CI there.
- The line and branch figures of `blw_afc.sv` count the positive and negative
  saturation of its shared saturation function as never run, although
  `cov_afc_error_saturated` is reached 35 times. This has not been traced.
- The receiver outputs hold their power-up values until the first clock edge
  with `rst_ni` low, as every output of the block does, so the clock must run
  while `rst_ni` is low at power-up, or the receiver driver may be enabled for
  that time.
- The model self-checks (`make -C dv/model/selftest run`) fail two of their
  figures. The sample-level loop on the closed feedback path is stable to
  +27 dB of band gain with the cancellers off and still stable at the map's
  largest band gain of 40 dB with them on, so the probe can show only 13 dB of
  added stable gain against the 15 dB target, with the shift off and at 12 Hz.
  The open and phone paths meet the target there.
- The reference model leaves `AFC_TAP_DATA`, `AC_STATUS.ADAPTING`, `RAMPING`,
  `LIMITING` and `ALIGN_INIT` open once the acoustic path has run, because
  they change inside the canceller's sequence or at cycles that the model does
  not keep.
- `ac_noise` and `ac_follower_noise` play the microphones' -6 dBFS tone 1.37 dB
  lower through the volume register. The clamp at the MPO ceiling holds receiver
  samples at -6.53 dBFS, so a -6 dBFS tone cannot reach the receiver unclipped.
- No stimulus at the ports raises an MPO excess or repeated modulator overloads,
  so `ac_fault_mpo` and `ac_fault_overload` force the receiver sample where the
  forward path hands it to the receiver output. The forward path's checker
  rightly flags the forced samples, so assertions are switched off in the one
  cycle of each forced sample. Verilator switches all assertions together, so no
  other checker is armed in those cycles either.
- `cmd_held_stable_a` and `cmd_withdrawn_on_state_change_a` of the supervisor's
  checker accept a change of offer after any end of a command, where only an
  ack can make it legal.
- `ac_overload_soft_reset` checks the `AcOverload` and `FaultAcOverload`
  arguments against `AC_COUNTS` and the counting rule, but not against the
  reference model. The forced samples and the raised MPO are unknown to the
  model, so its acoustic predictions stop where the MPO is raised, and no
  top-level test shows that the model keeps its overload count through a soft
  reset.
- The acoustic model raises the MPO comparator's strobe in cycle 4 after the
  rise enable, where the receiver output specification and the design have
  cycle 5 (`ac_strobe_soft_reset +kind=mpo` met the design's strobe with the
  soft reset starting in cycle 5). The model raises and counts a receiver
  strobe or an alignment RAM error that is due in the first cycle of a datapath
  reset, as the specification gives, but no run compares that prediction,
  because an MPO excess or an overload needs a forced sample, after which the
  model's acoustic records and registers are left open.
- The reference model raises and counts each canceller's guard reset when the
  canceller's sequence starts, up to 350 cycles before the design strobes it.
  A soft reset that cuts a sequence therefore leaves a guard reset in the
  model that the design never makes, and an `AC_COUNTS` read inside a sequence
  can differ. `ac_guard_soft_reset 1` turns the model's acoustic predictions
  off before it polls `AC_COUNTS`, and its own checks decide the run.
- The reference model raises `MicFlags` at slot phase 424, two cycles before
  the flags change in the design, so a soft reset written with its access
  cycle at phase 424 or 425 would get a record predicted that the design does
  not raise. No run was made with the access cycle there.
- The receiver samples, the cancelled microphone samples, `rcv_en_o` and
  `rcv_pdm_o` are compared with the bit-true model in every single-block RTL
  test, but not in the two-block runs, not in a netlist build (which has no
  testbench probe, and the check is left out with it), and not after a test
  plants an acoustic cause, a map CRC fault or a watchdog expiry that the model
  does not know. From an acoustic cause on, the beamformer and AGC outputs are not
  compared either.

Binaural link:

- `bin_aux_resampler 3` (CI list, a codec 300 ppm fast for 0.4 s) is listed in
  `dv/tests/known_failures_top.txt`. It raises no `I2sSlip`, but its tone error
  over the last 80 % of the run is -35.6 dB against -70 dB, because the
  resampler's loop is still settling (-67.3 dB over the last quarter, -80.9 dB
  over the last tenth). The specification gives the error bound but no
  settling time, so the short run cannot place its fit after the settling.
  The three-second runs of the long list meet the bound (-93.3 dB at +300 ppm,
  -71.0 dB at -300 ppm, 1 dB inside it; why the two directions differ by 22 dB
  has not been traced).
- In the two-block runs each block is scored by its own reference model,
  which predicts the follower's slot grid from the specification. It stops at
  a commit written with `BIN_COMMIT_CTRL.ARM` set, because the timed commit is
  not modelled there, so `bin_timed_commit`, `bin_relock_commit` and
  `bin_resets` are scored by it only up to that write (the binaural model and
  the tests' own checks score the commit). It leaves `TX_BUSY` refusals, the
  link's own log records, `IRQ_STATUS` bits 10:7 and the log level open once
  the link has run; `bin_link_loss`, `bin_mailbox`, `bin_timed_commit` and
  `bin_relock_commit` compare those events with the binaural model instead.
  `BinStep` is compared within 6 cycles.
- A far frame whose last chip a line cut leaves short is taken as bad by the
  reference model, as the block did in the one run that shows it. The
  specification does not say how the receiver decides such a chip.
- After a step, a follower's `PHASE_ERROR` read 3 below the estimate plus the
  held cycles until the next leader frame in `bin_timed_commit` and
  `bin_link_loss`, within the 3 cycles the specification allows for the
  estimate. The cause has not been traced.
- If our shared count moves forward and the far frames 8 and 16 counts after a
  skipped one are both lost, the AGC pairing can pair a stale far entry where
  the specification asks for the repeated one (`doc/units/binaural.rst`).
- The linked AGC tests use a map whose smallest detector shift is 2, so the
  lost-frame bound checked there (17,538) is loose; the `agc_pair` unit test
  checks the general form of the bound.
- When every frame with number 0 after a sender's reset is missed, the far
  side counts the restarted message numbers as lost (Murphi finding
  unseen_sender_reset, in the specification). A mailbox fault that skips the
  `count_low` check was not caught by any test, because no test sequence joins
  two messages with the same number in consecutive slots; the mailbox proof
  catches it.
- The slot-length proof covers the timebase's phases but not the front end's
  decode of the sample phase, and no cover of the proof reaches the end of a
  held, stepped or shortened slot. The proofs show that the follower's
  requests stay within their bounds, not that it asks for the right one.
- The binaural unit testbench sweeps the modem delay cycle by cycle only
  around the slot tick and in steps of 64 over the slot, and it still changes
  `DOWN_SLOTS` while enabled in three of its cases, which the register block
  refuses at the ports.
