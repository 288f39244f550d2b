Billow-CI design description
============================

Billow-CI runs the whole sound-processing chain of a cochlear implant in RTL, from the
two PDM microphones to the Manchester stream that drives the coil. We built it around
the fact that at 61.44 MHz a 24 kHz audio sample and a 41.67 us stimulation slot are both
exactly 2,560 cycles long. One timebase therefore drives the audio side and the link,
and every rate in the block is an enable derived from one slot counter.

The block has two halves. The audio half runs once per sample (PDM decimation,
beamformer and AGC) and writes one 24 kHz stream into the filterbank's history RAM. The
frame half runs once per analysis frame of F slots. The filterbank evaluates 24 complex
128-tap filters on one shared MAC, and the envelope, noise-reduction and loudness stages
turn each result into a level while the MAC moves on to the next channel. The selector
then builds the pulse list, the scheduler plays it from the first slot after the
analysis point, and the framer sends one frame per slot. Control holds the patient map, the fault
state and the host registers. What is seen at the ports is specified in
:doc:`interface`.

The acoustic path runs beside the audio half, once per sample, for users who also wear a
hearing-aid receiver. It takes the beamformer output, before the AGC, through its own
bands, compressors and limiter to a one-bit stream on ``rcv_pdm_o``. A feedback canceller
between the front end and the beamformer takes the receiver's sound back out of both
microphones, so the beamformer, the AGC and the electric path see cancelled samples. With
the acoustic path off, its state after reset, the canceller passes the microphones
through unchanged and only adds its one subtract cycle.

Block diagram
-------------

::

                   +-----------+ front +-----------+ front +------------+       +-------+
    pdm_data_i --->|           |------>|           |------>|            |  mic  |       |
    pdm_clk_o  <---| frontend  | rear  | canceller | rear  | beamformer |--+--->|  AGC  |---+
    i2s_sck/ws/sd->|           |------>|           |------>|            |  |    |       |   |
                   |           |       +-----------+       +------------+  |    |       |   |
                   |           |------------------- aux -------------------|--->|       |   |
                   +-----------+             ^ reference                   |    +-------+   |
                                             |                             v                |
                                             |  +----------+   +---------------+            |
            rcv_pdm_o, rcv_en_o <------------|--| receiver |<--| acoustic path |            |
                                             |  +----------+ | +---------------+            |
                                             +---------------+                              |
                                                                                            |
    +-----------+   +-----------+   +-----------+   +----------+   +-------------+          |
    | selector  |<--| loudness  |<--| noise     |<--| envelope |<--| filterbank  |<---------+
    | CIS or    |   | paths A,B |   | reduction |   | log2     |   | tree, MAC,  |
    | n-of-m    |   | comparator|   |           |   | smoother |   | hist, coef  |
    +-----------+   +-----------+   +-----------+   +----------+   +-------------+
          | list                                                       ^ host, scrub, fit
          v                                                            |
    +-----------+  slot  +-----------+                                 |
    | scheduler |------->|  framer   |-----> link_tx_o                 |
    +-----------+        +-----------+                                 |
          ^ mute               ^ cmd                                   |
          |              +------------+                                |
          |   bt_rx_i -->| supervisor |                                |
          |              +------------+                                |
    +-------------------------------------------------------------+    |
    | control: APB4, map banks and checker, faults and mute,      |----+
    | event log, scrubber, watchdog, IRQ, receiver mute           |
    |                                             -> mute_o, irq_o|
    +-------------------------------------------------------------+
    +-------------------------------------------------------------+
    | timebase: slot phase, PDM and link enables, compute and     |
    | playout ticks, slot and frame counters (to every unit)      |
    +-------------------------------------------------------------+

Units and their interfaces
--------------------------

Units talk through SystemVerilog interfaces with modports. A sample stream
(``blw_sample_if``) is a one-cycle valid with a signed sample, and the receiver must
take every sample. A channel stream (``blw_chan_if``) is valid and ready with a channel
index, a last flag and a payload, and carries the 24 per-frame records between the
frame-half stages, so a slow stage can throttle its producer. The map view
(``blw_map_if``) is a read-only structure of decoded map fields, the values the checker
derived, and the run-time electrode disable mask. Every event source holds its request
on ``blw_event_if`` until control takes it.

=====================  ====================================================================
Unit                   Interfaces besides the clock and the datapath reset
=====================  ====================================================================
``blw_timebase``       tick source, compute map view, binaural view, ``stimulating_i``
``blw_frontend``       tick, PDM and I2S ports, compute map view, front, rear and aux
                       sample streams, ``mic_excluded_o[1:0]``, events
``blw_afc``            tick, map view, front, rear and receiver streams in, cancelled
                       front and rear streams out, fitted-path reads, acoustic control,
                       events
``blw_beamformer``     tick, map view, front and rear streams in, ``mic_excluded_i``,
                       sample stream out, events
``blw_ac_path``        tick, map view, beamformer stream in, receiver stream out,
                       acoustic control, events
``blw_rcv_out``        tick, map view, receiver stream in, acoustic control, events,
                       ``rcv_pdm_o``, ``rcv_en_o``
``blw_agc``            map view, microphone and aux streams in, sample stream out
``blw_filterbank``     block reset, tick, sample stream in, ``fb_result_t`` channel
                       stream out, host and scrub memory ports, fitted-path reads,
                       stream selects, ``running_i``, ``init_busy_o``, events
``blw_envelope``       map view, ``fb_result_t`` in, ``env_result_t`` out
``blw_noise_red``      map view, ``env_result_t`` in, ``nr_result_t`` out
``blw_loudness``       map view, ``nr_result_t`` in, ``loud_result_t`` out, events
``blw_chan_select``    tick, map view, ``loud_result_t`` in, pulse list out
``blw_scheduler``      tick, pulse list in, compute and playout map views, mute
                       handshake, slot content out, events
``blw_link_framer``    tick, slot content in, command in, playout map view, ``mute_i``,
                       ``link_tx_o``, events
``blw_link_super``     tick, map view, ``bt_rx_i``, command out, link control, events
``blw_control``        APB4 ports, ``irq_o``, ``mute_o``, tick, compute and playout map
                       views, mute handshake, host and scrub memory ports, link control,
                       eleven event sinks, acoustic control, ``fit_path_valid_i``,
                       binaural view, ``dp_rst_no``, ``running_o``, stream selects,
                       ``fb_init_busy_i``
=====================  ====================================================================

Each unit is described bit for bit in its own document: :doc:`units/audio` (timebase,
front end, beamformer, AGC), :doc:`units/filterbank`, :doc:`units/frame` (envelope,
noise reduction, loudness, selector), :doc:`units/link` (scheduler, framer and link
supervisor), :doc:`units/control`, :doc:`units/library` (the shared library
blocks), :doc:`units/canceller`, :doc:`units/acoustic` (forward path) and
:doc:`units/receiver`. The supervisor's behaviour at the ports is given in :doc:`interface`, and the
rules behind it in :doc:`protocol`.

The resets work as follows. ``rst_ni`` is synchronized inside and is the block reset.
Control owns the soft datapath reset, and the top combines the two into the datapath
reset of the audio half, the acoustic path, the frame half, the scheduler, the framer and
the supervisor.
The filterbank also sees the block reset alone, because after a block reset it zeroes
both RAMs, but after a soft reset it zeroes only the history RAM and keeps the
coefficients. Control, the map banks and the event log see only the block reset.

Timebase
--------

The timebase counts slot phases 0 to 2,559. Everything else is decoded from that
counter:

* The slot tick is phase 0. The scheduler hands the slot's entry to the framer there,
  and every playout boundary falls on a slot tick.
* The PDM clock has a period of 20 cycles, high in phases 0 to 9 modulo 20 (the pin
  follows one cycle later). The front microphone is sampled just before the falling
  edge and the rear one just before the rising edge.
* The last PDM bit of each 24 kHz sample is the rear bit sampled at phase L = 259. The
  CIC takes it two cycles later, through the synchronizer. Its integrators are
  registered, so a bit reaches the fourth one three bits (60 cycles) after it enters the
  first, and the last of the four dumps therefore falls at phase 322 (the others at
  962, 1,602 and 2,242). A dump at 262 would look natural but would leave the last three
  bits of each microphone for the next sample and add 60 cycles to D. The half-band
  stages finish at phase 416. The front end holds the front, rear and aux samples until
  phase 424 and delivers all three there as one-cycle valids, so the decimators' length
  does not set the phase of the streams.
* The beamformer answers at phase 491 and the AGC at 508. The half-band tree then
  writes the 24, 12 and 6 kHz streams into the history RAM, done by phase 570 in the
  entries of ``make test-top`` that were run with the AGC at 508 (below).
* The compute tick falls at phase 600, by which time the slot's sample sits in the
  history RAM for all three streams. With a map, compute tick k + 1 comes F slots after
  tick k, with F read from the compute-side map view in the cycle after tick k. With no
  map it comes every six slots.
* The playout boundary of list k is the first slot tick after compute tick k. The list
  must be complete before it.
* The link chip enable is high at phases 8 + 20k and the bit enable at 8 + 40k. The
  frame of every slot starts at phase 8.
* The back-telemetry sample enable is high every 10 cycles, 16 samples per chip.

Because the compute side switches banks on the compute tick, every unit that needs list
k's map reads the view at least one cycle after the tick. The playout side switches on
the clock edge that ends the boundary cycle. The scheduler checks the boundary slot's
entry against the compute view, which holds list k's map from its compute tick until
the next one, F - 1 slots after the boundary, and the framer checks it one cycle later
against the new playout view. The first pulse of a list after a swap is therefore
checked under the map it was computed with, on both sides.

An example with F = 8 shows how the lists tile the time axis. Compute tick k falls at
phase 600 of slot 100, and list k plays in slots 101 to 108. Compute tick k + 1 falls at
phase 600 of slot 108, and list k + 1 plays from slot 109, right after list k. Each
playing frame is therefore F slots of one map, even across a map swap, because F for
the next tick is read from the map that the current list was computed with.

We chose L as late as the compute budget allows, because everything between the last
PDM bit and the frame start adds to the latency. L must be a rear-bit phase (19 modulo
20), so that a CIC block keeps its front and rear bits in the same order, and the steps
from L to the list's boundary must fit in 2,560 - L cycles. Phase 259 leaves 2,301
cycles for them (`Cycle budget of a slot`_).

Latency
-------

We measure latency from the microphone ports, from the PDM bit in which a sound begins
to the start of each STIM frame computed from it. The group delays of the decimators
and of the band-pass filters come on top and are not counted, as the requirements
allow. Counting from the slot in which a decimated sample arrives would hide up to one
slot, so we do not use it.

Call D the time from the last PDM bit of the newest sample of a pass to the start of
the first frame of its list. That bit is sampled at the edge that ends phase 259, the
list's first frame starts at the edge that ends phase 8 of the next slot, so

    D = 2,560 - 259 + 8 = 2,309 cycles (37.6 us, 0.90 slot),

within the 2,400 cycles that the specification allows. A sound that begins just after
that bit is first seen by the next pass, whose newest sample ends F slots later. Its list
starts D after that, and the last of the list's P pulses starts P - 1 slots after the
first. The worst case is therefore

    (F + P - 1) slots + D.

P is at most F and D is less than one slot, so the latency stays below 2F slots, the two
analysis frames of the target, with 251 cycles (4.1 us) to spare when P equals F. A
sound that begins just before the bit is in the current pass and reaches its first pulse
after D alone.

The ``latency_onset`` top-level test (``make test-top``) measures this from the ports. It
bisects the onset phase to 20 cycles around the point where the answer moves to the next
list, and it finds that point between 2,309 and 2,329 cycles before the list's first
frame on every map, which is D within the step of the search.

==================  =====  ==============================  ============  =========
Map                 F, P   Worst case                      Measured      Target 2F
==================  =====  ==============================  ============  =========
6-channel CIS       6, 6   11 slots + D = 11.90 slots      11.902 slots  12
24-channel CIS      24,24  47 slots + D = 47.90 slots      47.902 slots  48
8-of-20             8, 8   15 slots + D = 15.90 slots      15.902 slots  16
==================  =====  ==============================  ============  =========

As an example, take 6-channel CIS at F = 6 with compute ticks in slots 100, 106 and so
on. A sound that begins at phase 260 of slot 100 misses pass k, whose newest bit was at
phase 259, and first enters the sample whose last bit is at phase 259 of slot 106. List
k + 1 plays in slots 107 to 112, and its sixth pulse starts at phase 8 of slot 112, which
is 11 slots and 2,308 cycles after the onset, 11.90 slots.

A channel with rate divider d pulses only in every d-th frame, so a sound cannot reach it
sooner than that channel's next pulse. Its worst case is (d·F + P - 1) slots + D. For
CIS at F = 6 whose last channel has divider 2, that is 17 slots + D = 17.90 slots, and
the two-frame target applies to channels with divider 1. ``latency_onset`` measures a
channel at divider 8 in the last slot of a 6-channel CIS frame at 53.902 slots, within
its bound of 53 slots + D.

The multirate filterbank needed care to keep this bound. In the first architecture the
half-band tree decimated, so the newest 12 kHz or 6 kHz sample could be one or three
slots older than the compute tick, and channels on those streams missed the two-frame
target. We now compute and store every stream at the full 24 kHz rate. Stream 12k is the
first half-band low-pass applied at every input sample, and stream 6k is the second
half-band, with its taps spaced by 2, applied to stream 12k at every sample. The MAC
reads a 12k channel at stride 2 and a 6k channel at stride 4, starting from the sample
written in the compute tick's slot. Every channel therefore starts from a sample of the
same slot, and its longer impulse response (256 or 512 input samples for 128 taps) only
adds group delay.

The history RAM holds 256 entries of stream 24k, 256 of stream 12k and 512 of stream 6k.
A 12k channel spans 255 entries and a 6k channel 509. A pass ends inside the slot of its
compute tick, so no new sample is written while it runs and the latched window stays
intact.

Cycle budget of a slot
~~~~~~~~~~~~~~~~~~~~~~

Every step from the last PDM bit of a sample to the completed list fits between phase L
and the next slot tick. The figures in the last column are the latest phases seen over
the top-level list (``make test-top``), printed by the top-level timing checker, or
the unit test named.

=====================================================  ===========  =====================
Step                                                   Budget       Reached by phase
=====================================================  ===========  =====================
Last rear PDM bit sampled                              L = 259      259
Decimators (CIC, two half-band stages)                              416 (decimator unit
                                                                    test), delivered 424
Beamformer and AGC                                                  508 (fixed latencies
                                                                    of 67 and 17 cycles)
Half-band tree, three history writes                                570
Sum of the audio steps, from L                         under 400    311 cycles
Compute tick                                                        600
Filterbank pass, 24 channels by 64 coefficient pairs   1,536 plus   2,142 (1,542 cycles,
with pre-add, last result taken                        fill         filterbank unit test)
Envelope, noise reduction and both loudness paths of   under 300    2,261 (119 cycles
the last channel, selection, list complete                          after the last result)
Playout boundary (slot tick)                                        2,560
First frame starts                                                  2,568, D = 2,309
=====================================================  ===========  =====================

The list is complete 299 cycles before its boundary in the worst top-level case, a
margin that absorbs scrub write-backs, which hold the MAC for a cycle each, and
backpressure from the scheduler. The tree is done 30 cycles before the compute tick,
at the same phase in every test without a held pass, because it runs outside the pass
and nothing else delays it then. The top-level
timing checker asserts that the tree is idle at every compute tick and that every list
whose pass started on time is complete at its boundary. A pass that the testbench holds
on purpose is exempt from the second assertion, and the scheduler's overrun rule
reports it instead (:doc:`interface`, Scheduling and pulse checks).

The phases in the table were measured with the 18-bit samples of release 1.0, with the
AGC at 12 cycles. With its 17 cycles, the entries ``accuracy_tone_24k``,
``audio_modes``, ``aux_tone``, ``bin_agc_link`` (both seeds) and ``bin_disabled_alone``
of ``make test-top`` had every tree write done by phase 570, five cycles later than
before, and the rest of the list has not been run on that change. With the
24-bit samples the envelope stage takes one cycle more (:doc:`units/frame`). In the
accuracy entries of ``make test-top``, run with the 24-bit samples, every list was
complete by phase 2,250 and, with the AGC at 12 cycles, every tree write done by phase
565, but the whole list has not been run again for this table.

Fixed-point chain
-----------------

The chain is summarized in the table. The unit documents give each step bit for bit.

=====================  ================================================================  ==================
Step                   Format and rounding                                               Document
=====================  ================================================================  ==================
Samples                24-bit signed, full scale +/-2^23                                 :doc:`units/audio`
Coefficients           16-bit signed Q1.15, complex {im, re}, SECDED protected           :doc:`units/filterbank`
MAC                    48-bit accumulators, arithmetic shift right by 14 with round      :doc:`units/filterbank`
                       half up, saturated to 31 bits with 2 fraction bits (a
                       full-scale tone gives about 2^25, that is 2^23 whole)
Envelope               0.5 log2(re^2 + im^2) of the 31-bit results, less 2.0 for the     :doc:`units/frame`
                       fraction bits, Q6.12 log2 units, 0 to 28.5 (about 23.0 for a
                       full-scale tone), then a one-pole smoother (``env_alpha``,
                       Q0.16)
Noise reduction        gain in Q6.12 log2 units, slope Q1.8 dB per dB, product rounded   :doc:`units/frame`
                       half up, slew limited
Window                 x = env + gain + ``gain_offset``, u = clamp(((x - base) x         :doc:`units/frame`
                       ``win_recip``) >>> 12, 0, 65536), Q0.16
Loudness table         index u[15:11], fraction u[10:0], L = P[i] + ((P[i+1] - P[i]) x   :doc:`units/frame`
                       frac >>> 11), Q1.15 (u = 65536 gives P[32])
Level                  T + ((C - T) x L + 16384) >>> 15, then the minimum with C and     :doc:`units/frame`
                       with the charge-limited level
Charge                 15-bit current code per level (0.1 uA), times phase width in      :doc:`units/library`
                       chips, against the 24-bit map limit
=====================  ================================================================  ==================

A log2 unit is 6.02 dB, so one LSB of the 12 fraction bits is 0.0015 dB. Working in the
log domain turns every gain into an addition, and the only multiplications after the MAC
are the smoother, the noise-reduction slope, the window and the loudness interpolation.

Error budget
------------

The level target sets the precision of the chain. An envelope error of e dB moves the
level by e times the local slope in steps per dB, which is (C - T) times the steepest
table segment over the window width. The checker bounds that slope at 16 steps per dB.
The noise-reduction gain adds to the envelope, and its target moves with the SNR at
``nr_slope`` dB per dB, bounded by the checker at 1 dB per dB. The SNR is the envelope
minus the noise floor, and the floor is an earlier envelope value, so in the worst case
the two errors have opposite signs and an envelope error reaches the window input
1 + 2 x 1 = 3 times. We size the words so that the fixed-point level, before its final
rounding, stays within a third of a step of the double-precision level. The model and
the design round the final level the same way, so a third of a step leaves room for the
model's own tolerance within the one-step target.

The script ``dv/model/error_budget.py`` derives each contribution from the word widths.
It runs the log2 unit's table and interpolation over a dense sweep of inputs, runs the
smoother with the smallest coefficient that still passes 200 Hz at 4,000 frames per
second, and takes the remaining terms from the widths. ``make budget``, which runs
``python3 dv/model/error_budget.py``, printed:

==========================================  ============
Contribution                                Level steps
==========================================  ============
log2 table, interpolation and halving       0.0598
envelope smoother                           0.0716
noise-reduction gain product                0.0118
window fraction Q0.16                       0.0235
loudness table interpolation                0.0078
level rounding (same rule as the model)     0
Total of the log-domain chain               0.1744
Budget, a third of a step                   0.3333
==========================================  ============

The log-domain chain takes about half of the budget. The rest is left for the rounding
in front of the level chain, which matters only at small filter outputs. The samples are
24 bits wide and are rounded at the decimator output and again at the 12 and 6 kHz
streams of the tree, and the band filters carry that rounding to their results. The
results keep 2 fraction bits, which the envelope takes off after the log2, so the
magnitudes in this section are counted in whole results, the envelope's unit. A
full-scale tone at a channel's centre gives a magnitude of about 2^23 (envelope 23.0).

The script derives the samples' rounding from the committed filters and tree taps as
0.087 to 0.114 LSB RMS on the 24 kHz channels, 0.105 to 0.149 on the 12 kHz ones and
0.080 to 0.158 on the 6 kHz ones. The accuracy tests of ``make test-top`` measured 0.13
to 0.17 LSB RMS between the design's results and the double-precision ones, a figure
that also holds the rounding of re and im. The script takes four times the largest RMS,
0.63 LSB, as its bound, and adds the rounding of re and im to quarters (0.18 LSB at
most). ``make budget`` printed these totals at a few envelopes:

================================  ===================  ============
Envelope                          Rounding (steps)     Total
================================  ===================  ============
23.00, full-scale tone            0.0000               0.1745
20.00                             0.0003               0.1748
17.00                             0.0026               0.1770
14.00                             0.0206               0.1950
11.37, 70 dB below full scale     0.1271               0.3015
10.00                             0.3293               0.5037, over
8.00                              1.3187               1.4931, over
================================  ===================  ============

At the slope bound the level therefore holds a third of a step down to a filter output
of 2,122 (envelope 11.05, 71.9 dB below a full-scale tone), which covers the whole
70 dB range, and the budget's check ``level_range`` passes. ``accuracy_bound_low``
(``make test-top``) places a window at the slope bound at the bottom of the range, with
noise reduction off, and every level stayed within 0.53 steps of the double-precision
chain. Half a step of that is the rounding of the level to an integer.

Below the range the bound grows quickly, and it passes a third of a step under
envelope 11. The bound is a worst case, though, and the smoother averages the rounding
of successive frames. Speech-shaped noise at -82 dBFS RMS puts the 12 and 24 kHz bands
at envelopes of 5.9 to 8.6, where the bound is past a third of a step at the slope bound.
``accuracy_noise`` (``make test-top``) measured every scored envelope of that input
within 0.021 dB of the double-precision chain and every level within 0.50 steps. Note
that the check ``level_range`` covers a tone at the band centre, so for weak bands of a
quiet input only the tests show that the targets hold.

For the envelope target alone, a third of 0.5 dB, the log domain takes 0.0027 dB and
the same bound holds from a filter output of 43.2 (envelope 5.43). A full-scale tone at
a channel's centre must therefore give an envelope of 17.06 or more to cover 70 dB
below it, and the designed coefficients give about 23.0 (:doc:`units/filterbank`). The
accuracy tests score envelopes down to a filter output of 38 (envelope 5.25), where the
bound is 0.19 dB and so above a third of the target. The budget does not cover the
tests' lowest outputs, even though the errors measured there stay within 0.021 dB
(:doc:`verification`, Accuracy).

We first rounded the results to 24 bits with a shift by 16, which put the limit of the
result rounding alone 37 dB below a full-scale tone. Release 1.0 kept six more bits
(30-bit results after a shift by 10), but its samples were 18 bits wide, and their
rounding reached the results as 5 to 10 LSB RMS. The level at the slope bound then held
a third of a step only in the top 38 dB of the range, and envelopes below a filter
output of about 128 missed 0.5 dB. The 24-bit samples cut that noise by a factor of 64.
Once it is that small, the rounding of re and im matters again, and the number of
result fraction bits was chosen from the budget's total at the bottom of the range
(``make budget``):

=====================  ===================
Result fraction bits   Total (steps)
=====================  ===================
0                      0.3849, over
1                      0.3293
2                      0.3015
3                      0.2876
=====================  ===================

One bit leaves too little margin to the third of a step (0.3333), and a third bit gains
little, so the results keep two.

The script's widths are those of the RTL parameters: a 64-segment log2 table with 16
fraction bits and 12 interpolation bits, an envelope halved by truncation, a smoother
state with 8 bits below the envelope LSB that truncates its update and its output, a
noise-reduction product rounded half up, a window fraction truncated to Q0.16 (taken at
the widest window, 96 dB), a loudness interpolation that truncates to Q1.15, and
filterbank results of 31 bits after a shift by 14, 2 of them fraction bits. The smoother
term uses the smallest ``env_alpha`` that still passes 200 Hz at 4,000 frames per second
(0.2696). A smaller coefficient widens its dead band in proportion.

The script also checks the MAC. The largest channel sum, 2^45, fits the 48-bit
accumulator (2^47). On 4,000 channels of random and extreme taps and samples the paired
sums equal the full 128-tap sums of the mirrored taps, so the pre-add adds nothing to
the budget. ``make budget`` passes all five of its checks (``log_chain``,
``level_range``, ``envelope_range``, ``mac_headroom`` and ``pre_add``).
