Design review
=============

The architecture was reviewed three times by reviewers who had no part in it and were
given only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. The first review covered the whole plan. The second
covered the changes that followed it (the soft datapath reset, the scrubber, the
multirate history and the command numbering) and the error budget. The third covered the
revised timing: the one-slot compute budget, the pre-added filterbank and the playout
from the next slot tick. Every finding is listed below with the test or run that covers
it. A test marked "planned" is not written yet, and a test that is written but has not
been seen to pass is named as such.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 1
     - A 24-channel CIS map with F = 24 (or 8-of-20 with F = 8) has P = F, so no slot
       is ever idle and impedance requests and status polls never go out.
     - high
     - The implant reports impedance and compliance on regular pulses without being
       asked, commands carry no current, and host commands wait visibly
       (``CMD_WAITING``) for an idle slot. Re-lock runs while muted and never waits.
     - ``commands`` and ``p_equals_f_commands`` top-level tests (a status poll waits
       through a P = F map without a STIM frame lost, goes out once the host mutes,
       and its retry timer starts at transmission).
   * - 2
     - With F = 8 and 8-channel CIS a sample just after an analysis point waited 7
       slots and its list played a frame later, so the last pulse took 23 slots
       against 16.
     - high
     - Loudness runs per channel in the filterbank's shadow and selection follows.
       Playout started two slots after the compute tick. Measured from the
       microphones that still missed 2F, and the third review replaced it (findings
       13 to 17).
     - ``latency_onset`` top-level test, measured from the microphones at the worst
       onset phase, for the same three maps and more.
   * - 3
     - With C - T = 100 steps, a 30 dB window and a compressive table (26.7 steps
       per dB), a third of the 0.5 dB envelope target moves the level by 4.4 steps.
     - high
     - The checker bounds the loudness slope at 16 steps per dB (reason
       ``RejSlope``), and the words are sized for a third of a step at that bound.
       The filterbank keeps 30-bit results with 10 bits shifted off, so its
       rounding stays within the budget down to 73 dB below a full-scale tone
       (:doc:`design`).
     - Error budget (``make budget``), map checker unit test (``slope_at_bound``,
       ``slope_above_bound``), and the ``accuracy_bound`` top-level test, which
       scores levels with a map at the slope bound.
   * - 4
     - 24-channel CIS at F = 24 has every interval exactly 24 slots, yet the packed
       bound F x D - (P - 1) = 1 rejected any minimum interval above one slot.
     - medium
     - CIS uses fixed slots, so its interval is F x D. The per-electrode rate limit
       and the minimum interval are checked separately.
     - Map checker unit test (``cis24_f24_2000pps``, ``cis24_rate_999``) and the
       ``random`` top-level test, which checks every interval and rate.
   * - 5
     - With F at least 6 and one pulse per channel per frame, 4 channels reach only
       16,000 pps, not 24,000.
     - medium
     - No change. The limit of 4,000 frames per second sets this bound, and 24,000
       pps is the link's ceiling, which any map with P = F and 6 or more channels
       reaches.
     - ``rate_24k`` top-level test.
   * - 6
     - After reset the scrubber and the first pass read words that were never
       written, and about half of random SECDED words decode as double errors, so
       every power-up would mute.
     - high
     - After reset zero codewords are written to both RAMs before a pass, a scrub or
       a host access is allowed.
     - ``boot_commit_run`` top-level test from random RAM contents, and the filterbank
       unit test (host read held across the reset and the clearing).
   * - 7
     - A double-bit error flushes the lists, but the same pass writes the next list
       afterwards. If the host clears the fault just before a boundary that list
       plays, and a flop upset in C can send a level above the committed C.
     - high
     - A list whose pass saw a fault is poisoned. Release also needs a full clean CRC
       sweep after the clear and a list from a pass that started after it.
     - ``faults`` top-level test: a history double-bit error with an immediate clear,
       and a raised C bit in the bank in use followed by a clear. No STIM frame comes
       from a faulty pass or carries a level above the committed C.
   * - 8
     - A front capsule that dies silent while its modulator still toggles trips
       neither the stuck nor the saturation rule, and the mismatch rule excluded the
       good rear microphone.
     - high
     - A mismatch excludes the quieter microphone.
     - Microphone health unit test (``mic_health``) and the ``mic_health`` top-level
       test, in which a dead front capsule is excluded and the levels follow the
       rear microphone.
   * - 9
     - Link events fill the 32 entries between clinic visits, after which a
       double-bit error is counted but not recorded.
     - medium
     - The last four entries take fault records only, and every fault class has a
       sticky status bit with its first timestamp.
     - Control unit test and the ``event_log`` top-level test (log filled with link
       events, then fault records in the reserved entries, the sticky bit and its
       timestamp).
   * - 10
     - With no map there was no F and no frame tick, so a committed map waited forever
       while both banks refused writes.
     - medium
     - A defined no-map state makes a compute tick every six slots, the first passing
       commit switches both sides at once, and no CRC sweep runs until a map is in
       use.
     - ``boot_commit_run`` top-level test and the control unit test (first map in the
       no-map state).
   * - 11
     - An impedance command in an idle slot drove current four slots after the
       electrode's last pulse, inside its nine-slot minimum interval, unchecked.
     - medium
     - Commands carry no current, and impedance is measured on regular pulses.
     - The implant's command check, in every top-level test.
   * - 12
     - 1 / 61.44 MHz is 16.276 ns, not 16.3 ns.
     - low
     - The constraints use 16.276 ns.
     - ``make synth`` and ``make pnr`` time the clock at 16.276 ns, and their reports
       show that period.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 1
     - A soft datapath reset reset the filterbank, which then zeroed both RAMs and
       erased the filter coefficients that the soft reset must keep.
     - high
     - The filterbank has a second reset input carrying the block reset alone. The
       coefficient RAM is cleared only after the block reset, and a soft reset clears
       only the history RAM.
     - ``resets`` top-level test (soft reset while stopped keeps the coefficients) and
       the filterbank unit test.
   * - 2
     - A scrubber read of a history word in the cycle in which the tree writes it on
       the other port can return a mix of old and new bits and raise a false
       double-bit fault.
     - high
     - The filterbank holds the scrub read off and retries it. The 2P RAM wrapper's
       checker asserts that the ports never access one address in one cycle when
       either writes.
     - The 2P wrapper assertion in every simulation, and the filterbank unit test
       (scrub read against a tree write).
   * - 3
     - Channels on the 12 kHz and 6 kHz streams missed the two-frame latency,
       because the decimated tree output lagged the compute tick by up to three
       slots.
     - high
     - Every stream is computed and stored at 24 kHz, and the MAC reads 12 kHz
       channels at stride 2 and 6 kHz channels at stride 4.
     - ``multirate_latency`` top-level test with channels on the 12 kHz and 6 kHz
       streams. Measured from the microphones it reaches 12.2 slots against 2F = 12,
       the same miss as ``latency_onset`` (README, known issues).
   * - 4
     - After a soft reset the supervisor numbered its commands from 0 again, so a new
       command numbered like the implant's remembered one was acknowledged but not
       executed.
     - high
     - RELOCK is exempt from the duplicate check and clears the implant's remembered
       number, and host commands wait for the relock acknowledgement.
     - Murphi model of the link protocol (``make model``, :doc:`protocol`), the
       ``reset_no_quiet`` case of the link supervisor unit test, and the
       ``cmd_after_soft_reset`` top-level test, in which the implant executes a
       command that reuses a number from before the soft reset.
   * - 5
     - The level error budget left out the noise-reduction slope, which multiplies
       envelope errors before the window.
     - medium
     - The checker bounds ``nr_slope`` at 1 dB per dB (``RejNrSlope``), and the error
       budget includes it.
     - Error budget script (:doc:`design`) and the map checker unit test
       (``nr_slope_256``, ``nr_slope_257``).

Review of the revised timing
----------------------------

Measured from the microphones, the first timing gave 13.3 slots at F = 6 against 12,
because the decimated sample waited for the slot tick and the list played two slots
after its compute tick. The revision takes the last PDM bit of each sample at phase
L = 259, halves the pass by pre-adding conjugate-symmetric taps, and plays each list
from the next slot tick, so the worst case is (F + P - 1) slots plus D = 2,309 cycles
(:doc:`design`, Latency). The findings keep the plan's numbers.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 13
     - With the pre-add a channel leaves the MAC every 64 cycles, so a loudness path
       B of 128 cycles per channel would finish channel 23 near phase 3,700 and every
       boundary would overrun.
     - high
     - Path B finishes each channel within 64 cycles, with an assertion.
     - The loudness checker's ``a_path_b_budget`` (64 cycles per channel) in every
       top-level test, and the top-level timing checker's ``list_deadline_a``, which
       asserts that every list of an unheld pass is complete at its boundary (latest
       list done at phase 2,261 over ``make test-top``).
   * - 14
     - A 40-cycle framer lead before the phase 8 frame start meant the first entry
       left the scheduler under the old map, so a swap that raises a C level would
       fail the framer's check and mute.
     - high
     - The list must be complete before its playout boundary. The scheduler hands the
       first entry over at that slot tick and checks it against the compute view,
       which holds the new list's map, the playout view switches at the end of the
       same cycle, and the framer checks the entry one cycle later against it. The
       frame starts at phase 8.
     - ``swap_raise_c`` top-level test (three swaps at P = F that raise C and enable
       an electrode, no fault, no dropped pulse, every frame start on the slot grid),
       the scheduler formal proof (``make formal``, pulse bank equal to the list's
       bank at the boundary slot), and the control checker (playout switch at the slot
       tick after the compute switch).
   * - 15
     - CIS at F = 6 with the last channel at divider 2 pulses that channel every 12
       slots, so a sound can wait 17 slots plus D for it.
     - medium
     - No change to the dividers. A channel with divider d cannot pulse sooner than
       its next pulse, so its bound is (d·F + P - 1) slots plus D, and the two-frame
       target is measured on channels with divider 1.
     - ``latency_onset`` top-level test, which adds a channel at divider 8 and checks
       it against its own bound.
   * - 16
     - A scrub read in the cycle of a tree write to the same history word could
       write back the old sample, or see a false double error.
     - medium
     - The scrubber never touches a word that the tree writes in the same cycle, and
       any tree write between its read and its write-back cancels the write-back.
     - ``a_no_stale_writeback`` at the history RAM wrapper, and the filterbank unit
       case ``scrub_tree_race`` with the scrubber forced onto the tree's address.
   * - 17
     - The timebase runs on through a soft datapath reset, so the next boundary found
       no list and logged an overrun, a hardware fault, in every reset test.
     - medium
     - A late list (its compute tick found the pass still running, or it was not
       complete at its boundary) plays idle, is poisoned and logs ``ListOverrun``.
       The rule is armed only for a list whose pass started after the last soft
       datapath reset, RAM clear, mute flush and map-less state.
     - ``late_pass`` top-level test (a pass held late by the testbench hook logs one
       ``ListOverrun`` naming its list and plays idle) and ``midpass_no_overrun`` (a
       soft reset and a fault mute in mid-pass log no ``ListOverrun``). The latter
       fails on a scoreboard error unrelated to the overrun rule and is listed as a
       known failure. Also the scheduler unit test (both kinds of late list, skipped
       passes, and a soft reset in mid-pass followed by a skipped pass) and the
       scheduler formal proof (an overrun only after a pass started since the last
       reset and mute).
   * - 18
     - At 200 ppm a follower pulling in by one cycle per slot took 2,541 slots
       (106 ms) to close 1,240 cycles, and pulling in by 2,559-cycle slots pulsed at
       4,001.6 pps under a 4,000 pps limit for up to 1,280 slots.
     - high
     - A stimulating follower pulls in only by lengthening slots, by up to three
       cycles per slot on different PDM periods and chips between phase 8 and L
       (1,012 slots, 42 ms, for the largest gap), and shortens by one cycle only to
       track once locked.
     - ``bin_align_stim`` in the two-block harness (both drift directions, a gap of
       about 2,515 cycles and the literal error of 2,520, lock within 60 ms, no
       pulse interval below the map on the leader's grid), the timebase unit test
       (every request kind and random requests) and the binaural unit test.
   * - 19
     - A 0.7 ms fade dropped the link, the follower's shared count fell back to its
       local count and a commit agreed for S swapped 1 s early. In the other power-up
       order S lay 10 minutes ahead and every bank write was refused until then.
     - high
     - The follower keeps counting with its last offset after a loss and shows
       ``COUNT_VALID``. S must lie within 65,536 slots ahead or the map is rejected, a
       count jump at re-lock swaps a pending timed commit at the next compute tick and
       logs it, and the host can cancel.
     - ``bin_timed_commit`` in the two-block harness (S agreed through the mailbox,
       a fade before S, S out of range, a late check and a cancel), the control unit
       test and the Murphi lock and timed-commit model. ``bin_relock_commit``
       re-locks on a leader that was reset while the follower's commit waits
       (``BinCountJump`` with the change, ``TimedLate`` 1) and clears ``ENABLE``
       with a commit waiting (``TimedLate`` 2), and ``bin_resets`` swaps the
       follower's commit at S in holdover after the leader's block reset.
   * - 20
     - A four-slot carrier drop with no bad CRC left the far side bytes 0 and 1 of
       one word and 2 and 3 of the next, which it delivered as one word, and a cut
       over exactly one message's frames lost it uncounted.
     - high
     - Every byte carries a message number, a message is taken only from four
       consecutive slots of one number with consecutive counts, and gaps in the
       numbers count lost messages, decided at the first good frame after the last
       byte.
     - The binaural unit test (drops and cuts at every byte position, a cut over
       one whole message, the splice attempt across a sender's reset),
       ``bin_mailbox`` in the two-block harness (deliveries, ``LOST``,
       ``BinMailLost``, ``TX_NUM`` and ``RX_NUM`` against the model) and the
       Murphi mailbox model.
   * - 21
     - Once the follower's sample tick followed the leader's crystal, its own codec
       ran up to 200 ppm off and the two-entry I2S buffer slipped every 208 ms.
     - high
     - A 64-entry buffer read through a fractional resampler steered by its fill, so
       a codec within 300 ppm never slips, with its error stated in the
       specification.
     - The resampler unit test (``i2s_resamp``, codecs 300 ppm fast and slow for
       two to three seconds, no slip, error measured) and the I2S unit test
       (``i2s``, the front end with the resampler wired, every auxiliary sample and
       slip against a bit-true model). At the top level ``bin_aux_resampler``
       (``make test-top-long``) measured -93.3 dB at the ports for a 1 kHz tone
       from a codec 300 ppm fast over three seconds, with no ``I2sSlip``, against
       the bound of -70 dB. Its second entry, 300 ppm slow, has not been run. A
       0.4 s run (``bin_aux_resampler`` seed 3) is in the CI list and fails its
       bound while the fill settles inside its fit.
   * - 22
     - With K sized from the modem delay and one frame, a follower lagging 1,000
       cycles or an offset above about 650 cycles delivered the remote attenuation
       340 cycles too late, and two leaders paired unrelated samples.
     - medium
     - AGCs link only while locked with complementary roles, the offset is at most
       half a slot, and K = 4 covers the modem delay, one frame, the largest offset,
       the alignment error and the decode with 1,683 cycles to spare.
     - ``bin_agc_link`` in the two-block harness (largest offset and modem delay,
       each side's pairing and linked attenuation against the model, with and
       without lost and broken frames, both sides compared sample by sample),
       ``bin_agc_decay`` (the hold after the lock is lost, every AGC output
       against the model) and ``bin_equal_roles`` (no linking with two leaders or
       two followers).

Findings after release 1.0
--------------------------

These faults were found while the open points of the specification were settled and
the host port was reworked. Each one was shown on a concrete case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 23
     - The event log always served faults first and then the lowest source index. A
       history RAM with a damaged region keeps the filterbank's fault port full in
       every cycle of a pass, so every other source waited about 1,540 cycles and its
       record took a later timestamp. A stream of corrected reads from the filterbank
       could hold the supervisor and the control unit's own events off without bound.
     - medium
     - The log alternates between faults and other events while both wait, and each
       class serves its sources in turn. With 24 sources an event that reaches its
       port in cycle t is taken by cycle t + 47, and a fault by t + 17
       (:doc:`interface`, Event log).
     - The event log proof (``make formal``) checks every grant against an
       independent model of the new rule, and the log's checker asserts the 47-cycle
       bound in every test that includes the control unit. No test yet floods the
       log with faults at the top level.
   * - 24
     - The map bank and register flops decoded ``paddr_i`` and took ``pwdata_i``
       straight from the ports. Against the 0.5 ns minimum input delay the layout
       added 26,186 hold buffers (13 % of 200,829 cells), and synthesis timed those
       paths at 0.040 ns of setup slack.
     - medium
     - The setup cycle loads a request register, and the access phase decodes and
       writes from it. Writes keep their single access cycle, and reads take a
       second one, so the read data comes from a flop.
     - The control testbench checks the access cycles of every transfer kind against
       the specification, with back-to-back writes and reads of every register class
       and both banks, and an access in the first cycle after each reset. A cone
       search of the synthesis front end finds only the request flops behind the APB
       inputs and no output. Synthesis and layout have not been run on the change.

Review after release 1.1
------------------------

These faults were found in a review of the RTL, the tests and the results of release
1.1, most of them in the binaural link.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 25
     - With two crystals a receive decision falls in the cycle of a slot tick from
       time to time, and nothing said which slot it counted for. A sync decided in
       that cycle came with the ``TIMESTAMP`` of the slot before, so a follower that
       learned its offset from it was one slot off. A good strobe in a tick cycle fell
       out of the run of a whole far count, and the far count and the mailbox did not
       count the tick of the later strobe's cycle as one between two frames.
     - medium
     - A strobe in the cycle of a slot tick counts as after that tick, in the slot
       that it starts, for every rule of the link (specification, Link states and
       roles). The lock unit takes one slot off the count of a sync at phase 0, and
       the two time limits count the tick of the later strobe's cycle.
     - Seed 5 of the binaural unit testbench runs both sides at one clock rate and
       sweeps ``MODEM_DELAY`` cycle by cycle around the delays that put the sync and
       the strobe on the follower's tick, and in steps of 64 over the slot. It checks
       ``STATE`` in every cycle, ``PHASE_ERROR`` after every good frame and the
       learned shared count after every lock against the model. The rule for the
       time between two frames is not swept. At the top level ``bin_link_loss``
       seeds 3 to 5 put one side's good strobes one cycle before, on and one cycle
       after its slot tick and compare the tick at which the link goes down with
       the model.
   * - 26
     - ``bin_link_loss`` with a modem delay of one slot (2,560 cycles) read the
       leader's ``STATE`` down one slot later than the two-block model, and the
       result seemed to depend on the build.
     - medium
     - Every control flop of the link and of the timebase's adjustments is reset,
       and the result is the same under three seeds of random initial values and
       with every initial value at 0. The two-block harness dates each good strobe
       exactly 5 cycles before the block gives it, on both sides. At this delay the
       leader's strobes fall 0 to 4 cycles after its slot tick, mostly 3 or 4, so the
       harness places the last one before the tick and its model counts one tick
       more. The harness must date the strobe 5 cycles later and take a tick before
       a strobe of the same cycle.
     - ``bin_link_loss`` with ``+delay=2560`` (seed 2) passes. The two-block
       harness now dates each strobe 2,557 cycles after the frame's first chip on
       ``bin_rx_i`` and counts a tick before a strobe of the same cycle. The
       coverage build was not run again.
   * - 27
     - The binaural receiver repeated the back-telemetry receiver's chip sampler,
       middle-half vote, Manchester pair check and CRC feed, so a fix to one could
       miss the other.
     - low
     - Both receivers instantiate ``blw_chip_decoder``, with the chip length, the
       payload length and the restart on a sync inside a frame as parameters. Each
       keeps its own result registers.
     - ``link_super`` and ``bin_link`` unit testbenches under both simulators, with
       the decoder's bound checker. A k-induction proof that each new receiver equals the old one
       at its ports was run once on the change and is not kept.
   * - 28
     - The event log kept its 32 records in flop arrays outside the RAM wrapper.
     - low
     - The records are in a ``blw_ram_2p``. The record that becomes the head is read
       in the cycle of its pop, and a record pushed straight to the head is also kept
       in a register, so the head still changes in the cycle after a push or pop.
     - The event log proof (``make formal``) checks the head against its model and
       against the RAM word at the read pointer. The control testbench under both
       simulators and the top-level tests ``event_log``, ``event_burst``,
       ``event_stall``, ``event_frontend_burst``, ``status_events``, ``faults``,
       ``resets`` and ``reproducible`` (seed 1) pass. A k-induction proof that the
       new log equals the old one at its ports (3 sources, 8 entries) was run once
       on the change and is not kept.
   * - 29
     - Each side started and stopped pairing from its own lock state, and the leader
       locks a few slots after the follower. In the samples between, one ear applied
       the linked attenuation and the other its own.
     - high
     - A side sends ``state`` 3 while it is locked with the leader's count and
       linking on, and pairs a sample only when its own frame of K - 1 slots back and
       the far frame of the same count both show 3. Both sides decide from the same
       two frames.
     - The pairing unit test (``agc_pair``, two pairing units with lost frames and
       staggered starts and stops against a model), the AGC unit test (pairing
       regardless of the map bit), the binaural unit test (every sample that one side
       pairs with good frames on both sides is paired on the other, and the pair is
       bit-equal), and ``bin_agc_link`` in the two-block harness.
   * - 30
     - A lost or bad far frame while locked replaced the far code by the last one
       received, which could come from a later sample than the lost one, and the
       difference this caused between the two sides was not specified.
     - medium
     - The side repeats the far code and state of the previous pairing, so only the
       sample of the lost frame differs, by at most the change of the far code
       between two samples. The specification gives that bound from the AGC's
       detector shifts, 69,632 x 2^-k + 130 in Q6.12.
     - The pairing unit test (``agc_pair``) checks the difference after every single
       lost frame against abs(dec(r) - dec(r')), and ``bin_agc_link`` with lost and
       broken frames in the two-block harness checks every unequal sample against
       the bound from the detector shifts of its map (k = 2, 17,538 in Q6.12). A
       map with larger shifts, where the bound is tight, is not run.
   * - 31
     - After a loss the held linked value decayed by H >> ``agc_slow_release``, which
       is 0 for every H below 2^``agc_slow_release``. With our own attenuation at 0
       the hold never ended, and with a shift of 17 or more it never moved at all.
     - medium
     - H falls by at least one per held sample, so the hold ends within 2^17 samples,
       and the side returns to its own undelayed attenuation.
     - The AGC unit test (holds that run down to zero, holds that our attenuation
       reaches, a hold dropped by the map), the AGC checker's assertion that the gain
       never rises by more than one decay step, and ``bin_agc_decay`` in the
       two-block harness.

Review of the acoustic path
---------------------------

One reviewer, given only the requirements and the plan, checked the acoustic path with
feedback cancellation. The canceller's 260 products per sample, D with one added
subtract stage, 1,664 of 2,048 coefficient words, the acoustic fields in 17 free map
words, the 32-bit alignment word, a receiver latency of about 3.5 ms and the top-level
run times held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 32
     - With the acoustic gain 10 dB above the canceller-off limit on the telephone
       path, a mute forced the modulator input to zero while the canceller still
       subtracted its estimate of the unmuted output. Microphone, canceller,
       beamformer, forward path and reference then formed the uncancelled loop with
       its sign inverted. It grew to the limiter in about 14 ms and reached an
       electrode through the AGC.
     - high
     - The canceller's reference is the receiver sample after every mute, the same
       zero that the modulator gets, so the estimate dies out with the real feedback
       within the bulk delay plus 64 samples. Adaptation stops while muted.
     - The canceller unit test (``afc``) mutes at 17 dB on the telephone path and
       passes under Verilator with coverage on all three seeds. At the top level
       ``ac_mute_loop`` (``make test-top``) mutes on the telephone path at 11 dB of
       forward gain: the beam stays at -50.8, -51.7 and -51.7 dBFS RMS in the 5 ms
       windows after the mute, against -50.2 dBFS before and a scene of -50.5 dBFS,
       and the largest mean electrode level stays at 40.0.
   * - 33
     - On a binaural follower every 19 or 21-cycle PDM period is a full-scale error
       pulse on the one-bit receiver stream. Tracking 200 ppm put the in-band noise
       about 69 dB below full scale against 90 dB.
     - high
     - The modulator's integrators take each bit's true length in cycles, so the
       timing error is shaped with the quantization noise.
     - The receiver output unit test (``rcv_out``), with a receiver model that sums
       the stream over every cycle: -96.8 and -97.0 dBFS with a follower 200 ppm fast
       and slow, -116.9 dBFS with 20-cycle periods. Without the length weighting the
       generator's model of the modulator gives -69.1 dBFS. At the top level
       ``ac_follower_noise 1`` (``make test-top-long``, a follower 200 ppm fast)
       gives 94.8 dB below full scale. ``ac_follower_noise 2`` (200 ppm slow) starts
       its record before the follower has locked and fails (known issues).
   * - 34
     - A map swap to a lower MPO in loud sound (-10 to -12 dBFS) left samples clamped
       to the old level in the interpolator, which the MPO comparator took as an
       excess, so the receiver muted.
     - medium
     - For the interpolator's length after a swap the comparator checks against the
       larger of the old and the new MPO.
     - The receiver output unit test (``rcv_out``): a swap from an MPO of 20,724 to
       16,462 in a sequence that drives the interpolator to its overshoot bound gives
       no fault with samples up to 2,506,352 against the new bound of 2,107,136, and
       a level between the two MPOs after the hold gives one fault.
       ``ac_mpo_swap`` (``make test-top``) swaps from -10 to -12 dBFS with a 1 kHz
       tone driven to 0 dBFS before the limiter: no fault, and the receiver settles
       at -15.53 dBFS against the new clamp level of -15.52 dBFS.
   * - 35
     - With stimulation muted by coil-off, a follower 1,000 cycles off stepped its grid
       at link up and dropped 50 PDM periods of microphone and receiver bits, which
       clicked.
     - medium
     - A playing receiver counts as stimulating, so the follower pulls in by
       lengthening slots instead.
     - ``ac_follower_step 1`` (``make test-top-long``, since the two-block run after
       link up does not fit the time of the regular list): a grid error of 864.5
       cycles at link up is pulled in 27.99 ms later with no ``BinStep`` event and no
       slot longer than 2,563 cycles, and the receiver tone's residual stays at
       -60.3 dB or below in every 1 ms window.
   * - 36
     - A double-bit error in a fitted-path word muted the receiver, and the host could
       rewrite coefficient words only with the block stopped.
     - medium
     - The host may rewrite the fitted paths while the block runs. A double-bit error
       there marks the path invalid and is logged, and the receiver mutes only if a
       start or a guard reset needs that path before it has been rewritten.
     - The canceller unit test (``afc``) reads a double-bit error at a load and
       refuses a start on a path marked bad (cover points ``cov_afc_fail_read`` and
       ``cov_afc_fail_start``). At the top level ``ac_fitted_path`` (``make
       test-top``): the scrubber marks the path 0.23 ms after the flips and logs one
       ``AcPathError``, the host rewrites the word while the block runs, a restart
       reloads both paths, and a restart that needs the unmended path mutes the
       receiver alone within a sample.

Findings on the block with the acoustic path
--------------------------------------------

These faults were shown on concrete cases, at the ports or by reading the RTL, in the
block as it stood with the acoustic path. After each mend the RTL was searched for the
same cause, and the places found there are listed as their own rows.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - 37
     - CIS with 6 channels and F = 7, ``bt_timeout`` 14. A host command waits for the
       only idle slot of the frame, and the slot tick that starts it also expires the
       silence timeout. The supervisor was still locked in that cycle, so it handed the
       command to the framer, carried its sent mark into the lost state and escaped the
       failure at the loss. After the re-lock the command was sent again with its old
       number, and the implant executed it twice. A status frame with the locked bit
       clear on a tick did the same.
     - high
     - No host command is handed over in a cycle that ends the locked state. It stays
       queued and goes out after the re-lock with a new number. The supervisor's checker
       asserts that no host command leaves in such a cycle.
     - ``cmd_at_link_loss`` 1 to 5 (``make test-top``): one execution after the re-lock,
       with the loss at the tick, one cycle after it and nine cycles before it, with
       ``cmd_retries`` 2 and 0. The supervisor's unit testbench places both causes on
       the tick.
   * - 38
     - A command's retry waits for an idle slot when its late ack arrives. The command
       ends and the next one takes the offer at once, and the checker's rule that an
       offered command stays stable fired, although the ports were right.
     - low
     - The checker allows a new offer after a command's end, as long as the new command
       has not been sent yet.
     - ``cmd_late_ack 1`` (``make test-top``), the supervisor's unit testbench.
   * - 39
     - A follower locked with a valid count, the leader reset in a slot whose count is a
       multiple of 16, its new grid 3 cycles from the old one and its next six frames
       lost. ``count_low`` matched, so the follower stayed locked with a shared count
       884,336 slots off for as long as the link held, and a timed commit would swap on
       the two sides in different slots.
     - high
     - A locked follower also compares the whole count whenever a frame completes one.
       The checks start once the present lock has learned its offset.
     - ``bin_leader_reset_16`` 1 and 2 (``make test-top``): fall to up, re-lock, the
       leader's count and ``BinCountJump`` as predicted, for moves of 400 and 405
       slots. The binaural unit testbench (``reset_on_whole_count``).
   * - 40
     - An event that a unit held for the log when a soft reset started (one that lost
       the log's arbitration in that cycle, or one behind another event of its unit) was
       cleared with its unit, with no record, no count in ``DROPPED`` and no
       ``FAULT_STATUS`` bit.
     - medium
     - Every unit keeps its event places and its event port on the block reset, and a
       unit in reset raises no event for a cause that arises in the reset. A shared
       checker asserts both for every unit. A registered strobe that carries a cause of
       the cycle before the reset is raised in its first cycle (row 44).
     - ``soft_reset_events 1`` (``make test-top``): a held ``FaultLoudness``,
       ``BtCrcError`` and ``CmdDone`` are logged after soft resets at five offsets, and
       the fault bit and ``FAULT_TIME`` are set. The loudness and framer unit testbenches
       hold a fault through a datapath reset.
   * - 41
     - ``SCRUB_CTRL`` enabled, then a soft reset about 500 cycles later. The scrubber
       drops a read that waits for its grant when the datapath reset aborts it, and the
       control checker's rule that an ungranted request stays up fired, although the
       word is read again after the reset.
     - low
     - The checker exempts the cycles of the datapath reset and the RAM clearing, and
       asserts that an aborted request is low in the next cycle.
     - ``scrub_soft_reset 1`` (``make test-top``): soft resets 500 to 504 cycles after
       the enable and 24 more while the block stimulates. The control unit testbench.
   * - 42
     - Same cause as 38 and 41, in two more checkers. The supervisor, the binaural link
       and the acoustic path offer the lowest pending place straight from their places,
       so a new event in a lower place (``LinkLost`` behind ``CmdDone``, ``BinState``
       behind ``BinMailLost``, ``FaultAcRam`` behind ``RamCorrected``) legally switches
       the offer of a source that waits for the log. The event log's checker and the
       acoustic path's and binaural link's own checkers required the offer to stay
       unchanged and would have fired.
     - low
     - These three sources must stay valid until taken but may switch their offer to a
       lower place. Every source with a registered port keeps the strict rule, and the
       wait bound is still checked per source.
     - The control unit testbench switches all three ports while they wait behind a
       fault, and the acoustic path's testbench replaces a waiting correction by a
       double error. No top-level test produces such a switch.
   * - 43
     - Same cause as 40. Three overloads, a soft reset, one more overload: the receiver
       logged ``AcOverload`` with argument 1 while ``AC_COUNTS.OVERLOADS`` read 4,
       because the receiver's own count sat on the datapath reset while ``AC_COUNTS`` is
       kept.
     - low
     - The receiver keeps its overload count on the block reset, so every argument
       equals ``AC_COUNTS.OVERLOADS`` after its overload. ``FaultAcOverload`` carries
       the same count, as the event table now says.
     - ``ac_overload_soft_reset`` 1 and 2 (``make test-top``), against ``AC_COUNTS``
       and the counting rule, and the receiver's unit testbench.
   * - 44
     - Left by the fix of 40. A map with 6 channels and F = 8, the acoustic path on with
       ``afc_tap_bound`` 1, so each canceller has about one guard reset a sample, and a
       soft reset whose write has its access cycle in the cycle in which a guard reset is
       found. The guard-reset strobe is registered, so it fell in the first cycle of the
       datapath reset. ``AC_COUNTS.GUARD_RESETS`` counted it, but the canceller gated its
       raise with the reset, so there was no ``AcGuardReset`` record and ``DROPPED`` did
       not move. Reading the RTL showed the same gate on the receiver's overload and MPO
       excess, the alignment RAM errors and the canceller's load failure, whose
       ``AC_FAULT`` bits were set without a record.
     - medium
     - A registered strobe raises its event without the reset gate, so a cause found
       before the reset is raised in the reset's first cycle, as the filterbank does for
       its RAM errors. The front end's flag strobe and the supervisor's CRC error do the
       same. ``blw_event_reset_chk`` takes a ``FirstCycleRaises`` mask of
       these raises and allows them in that cycle alone.
     - ``ac_guard_soft_reset`` and ``ac_strobe_soft_reset`` (``make test-top``),
       against the rule that every count in ``AC_COUNTS`` and every ``AC_FAULT`` bit has
       its record or a ``DROPPED`` count. Cases in the canceller (``afc``), receiver
       output (``rcv_out``) and acoustic path (``ac_path``) unit testbenches.
   * - 45
     - CIS with 6 channels and F = 8, ``RUN`` 1 and the link locked. The implant sends
       a status frame with the locked bit 0, and the host writes ``SOFT_RESET`` with its
       access cycle in the cycle of that frame's valid strobe. The supervisor logged the
       loss it made and kept the record through the reset, and the control unit saw the
       lock fall while the reset was asserted and logged a second ``LinkLost`` with the
       same timestamp. A silence timeout in that cycle did the same.
     - low
     - The control unit logs a loss at a soft reset only for a drop that the reset made,
       which is a lock still held in the reset's first cycle. A lock that the supervisor
       ends in the write's access cycle or earlier has the supervisor's record alone.
       ``blw_link_loss_chk`` asserts one raise for each fall of the lock.
     - ``link_lost_soft_reset`` (``make test-top``), against one ``LinkLost`` record for
       each loss of the lock. A case in the control unit testbench.
