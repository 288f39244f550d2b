Top-level verification
======================

The top-level environment drives ``blw_top`` through its ports only and judges it
against models written from :doc:`interface`. A C++ harness runs the simulation cycle by
cycle, plays the microphones, the codec and the implant, and checks every forward frame
on ``link_tx_o`` three times: with the implant's own safety rules, with a scoreboard of
rules that any correct stream obeys, and against a bit-true reference model that predicts
every frame. A NumPy model of the analysis chain scores the levels that a run records. No
prediction reads an internal signal. A bound testbench probe reports the values of the
datapath stages, which the reference model compares with its own to name the stage that
disagrees. The only ways into the design are the fault injection of the SRAM models and
writes to the two map bank registers, both used only to plant faults.

Environment
-----------

The harness is a Verilator C++ testbench (``dv/harness``) around the verilated
``blw_top``. Every cycle it first drives the inputs, then settles the model with the
clock low and samples every output, and then raises the clock. So each model sees the
outputs exactly as the rising edge takes its inputs, and the APB driver sees
``pready_o`` and ``prdata_o`` of the access cycle.

=================  =======================================================================
Part               Job
=================  =======================================================================
Clock and reset    61.44 MHz clock in cycles, ``rst_ni`` held low for a number of cycles,
                   the design started from random register and RAM contents
APB driver         blocking APB4 accesses with 0 to 3 random idle cycles between them,
                   random ``pprot_i``, a zero-gap mode for back-to-back accesses
PDM microphones    a front and a rear second-order sigma-delta modulator on one data line
I2S codec          the codec as clock master at 24 kHz frames, 24-bit left-justified data,
                   with the SCK half period (20 cycles nominal) and an edge offset that places
                   its words at any slot phase, and each left word reported as it is sent
Implant            link receiver, protocol side (acks, relock, reports), safety checks
Scoreboard         compares every playing frame with the transaction-level model
Cycle watchdog     ends a test with a failure when its cycle budget runs out
=================  =======================================================================

The microphone model follows the clock edges it sees on ``pdm_clk_o``, from the first
reset on. Before that edge the pin is a register at its power-up value, and a capsule that
followed it would start each run from a different modulator state. The test
``reproducible`` runs one stimulus in two models of one process, which start from
different power-up values, and asks for the same input and output pins in every slot
from the reset on, the same frames and the same edges of ``mute_o``. With the microphone
model following the pin from power-up it failed on seeds 1 and 2, with every slot
different. After a rising
edge the front capsule drives its next bit, and after a falling edge the rear capsule
does, each three cycles late, so each bit is stable well before the edge that takes it
and holds for more than one cycle after it. Every capsule has its own delay and gain,
and can be stuck at 0 or 1 or have a dead capsule (zero input to a running modulator,
which gives an idle pattern of about 50 % ones). The signal source is a tone, speech-
shaped noise (white noise through a one-pole low-pass at 500 Hz) or silence, with an
optional onset time. The modulator input is clipped at 0.7 to keep the loop stable.

Faults are planted in two ways. The SRAM models flip a bit through their DPI export
``flip_bit``. The map banks are plain registers (``bank0_q`` and ``bank1_q`` of
``u_control.u_banks``), and the RTL carries no hook for them. The harness build therefore
gives Verilator a configuration file, ``dv/harness/public.vlt``, that makes exactly these
two registers public, and builds with ``--vpi``. The harness then reads and writes a bank
word with ``vpi_handle_by_name`` and ``vpi_put_value`` and reads the word back to confirm
the write. A missing handle or a write that does not stick fails the test.

The implant receiver recovers the chip clock from the transitions on ``link_tx_o``,
takes each chip in its middle, finds the sync chips 0xE355, decodes the 56 Manchester
bits and checks the CRC-16. It records each frame with the cycle of its first chip and
the level of ``mute_o`` in the cycle before, which is the cycle in which the framer
decides the frame. A frame whose line goes quiet for three chips is reported as cut
short, which is an error except in the window of a reset that the test announces.

The protocol side of the implant answers on ``bt_rx_i`` with back frames sent back to
back at 160 cycles per chip. A relock ack follows every RELOCK, and a RELOCK clears the
number the implant remembers. A host command is executed once per sequence number and
acknowledged every time. Impedance and compliance are reported for every electrode
that receives a pulse, and otherwise a status heartbeat is sent with the locked bit set
while valid forward frames arrive. The implant can be told to lose forward frames at a
given rate, to corrupt back frames at a given rate (one inverted bit, so the CRC fails),
to drop its command acks, to lose its telemetry, or to have its coil off (it takes no
forward frame and sends nothing).

Binaural pair
~~~~~~~~~~~~~

The binaural tests use a second driver (``dv/harness/binaural.cpp``) that runs two blocks
on one time axis. Each block has its own clock, up to 200 ppm from the other, and its own
microphones, codec, implant and implant checks, from the same classes as above. The
binaural lines of the two blocks are crossed through a modem model, which delays a frame
by a fixed time of up to one slot and can lose frames, invert chips and cut the line. A
probe bound to the binaural interface (``blw_bin_probe.sv``) reports the shared count and
the linked attenuation at every slot tick. We measure the alignment as the grid error, the
distance of each follower frame from the leader's slot grid plus the offset, in the
leader's cycles. Each block is also scored against its own reference model
(`Reference models in a pair`_).

Acoustic loop
~~~~~~~~~~~~~

The harness closes the acoustic loop around every block (``dv/harness/acoustic.cpp``).
A receiver model listens to ``rcv_pdm_o`` and ``rcv_en_o`` in every cycle, from the first
reset on. While ``rcv_en_o`` is high the class-D driver puts out +1 or -1 of full scale
for each cycle of the stream, and with it low the driver is off and puts out 0. A
fourth-order Butterworth low-pass at 20 kHz, run per cycle, stands for the driver and
the receiver, and we average its output over each 96 kHz period (640 cycles). The model
therefore integrates the stream over time, so a PDM period of 19 or 21 cycles weighs what
it lasts. It keeps the 96 kHz record, the largest level of each period after the
low-pass, and the edges of ``rcv_en_o``.

The receiver's sound reaches each capsule through a feedback path, an impulse response
of 256 taps at 96 kHz from ``dv/tests/cases`` (below). The capsules hear it on top of the
test's sound field, and the PDM models modulate the sum. They take it 1.5 samples at
96 kHz (15.6 us) after the centre of its period, with linear interpolation, so both
samples they need are known. A test picks the path, can close and open the loop, and can
change the path or its gain at a given cycle.

The committed paths are written by ``gen_feedback_paths.py``. Each models the receiver (a
balanced armature with its tube), the leak from the ear canal, about 0.1 ms of air and
the capsule, with a different distance and shadowing for the two ports:

=========  ===============================  ===========================================
Path       Peak, stronger microphone        Leak
=========  ===============================  ===========================================
closed     -24 dB                           slit leak past a sealed tip (high-pass)
open       -12 dB                           open dome, almost broadband
phone      -1 dB                            the open fit with a handset over the ear,
                                            which adds a second arrival
=========  ===============================  ===========================================

The peaks are gains from the receiver's full scale to the microphone's, between 100 Hz
and 10 kHz. Each path is also given at 24 kHz (64 taps, band-limited to 10 kHz) for the
canceller's unit testbench. That form holds the receiver, the air and the capsule and
leaves out the interpolator, the modulator, the decimator and the sample pipeline.

A fitted path for a top-level test is computed, not adapted: the 96 kHz path with the
receiver model, the lag and the magnitudes of the block's interpolator and decimator,
delayed by the block's own loop delay less the bulk delay and resampled to 24 kHz. The
loop delay is 22.50 samples from the receiver sample r(n) to the microphone samples that
hear it. r(n) waits for the slot tick of slot n + 1 and leaves the modulator 3.36 samples
later. That is the 3.3 samples of :doc:`units/receiver`, plus half a bit for the centre of
a bit on the pin and 132 cycles for the low-pass that the modulator's poles give its input.
A front microphone sample is centred 46,439 cycles before phase 0 of its slot (the sound
of its last bit at phase 241, less 62 bits of CIC and the half-band delays of 9 samples at
96 kHz and 31 samples at 48 kHz). With ``afc_bulk`` = 22 the path starts at tap 4.

The receiver model is checked without the design by ``ac_selftest``: a -6.02 dBFS tone
from an ideal modulator reads -6.021 dBFS, the fed-back tone at a capsule follows the
path's response within 0.01 dB, a path change of 10 dB moves it by 10.00 dB, and the
noise analysis finds no floor above -169 dB on a pure tone and measures added noise
within 0.1 dB. At the ports we allow 0.5 dB between the model's largest level and the MPO
for its low-pass and the modulator's in-band noise.

Implant checks
--------------

These rules hold for every frame of every test. They use only the maps that the test
committed and saw accepted, and the disable masks that the host wrote. Around a swap a
pulse may satisfy either of the last two committed maps. The aggregate rate instead
follows the map in force at each frame. A map can be in force from its verdict, 649
cycles after the commit, until the playout side has taken the next map, which is at most
F + 1 slots after the next map's verdict.

=================================  ==================================================================
Check                              Rule
=================================  ==================================================================
Frame format                       CRC-16 and Manchester valid, type bit 2 zero, kind 3 never sent,
                                   IDLE body zero, STIM polarity and reserved bits zero
Slot grid                          every frame starts within 40 cycles (one link bit) of the grid set
                                   by the first frame after reset, so frames never drift or overlap
Level                              at most C of the electrode
Charge                             current code of the level times ``phase_width`` at most
                                   ``charge_limit``, with the current table of :doc:`interface`
Non-overlap                        two phase widths plus the gap plus 8 guard chips within 128 chips,
                                   and each pulse (from the end of its frame) ends 8 chips before the
                                   next one begins
Interval                           slots between two pulses on one electrode at least ``min_interval``
Electrode rate                     any nine pulses on one electrode span at least 8 x 24,000 /
                                   ``rate_limit`` slots, less one frame for n-of-m placement
Aggregate rate                     in any 384 slots, each pulse takes 1 / (``agg_rate_limit`` x 384 /
                                   24,000 + P) of the window, with the map in force at its frame (the
                                   larger budget around a swap), and the shares add up to at most 1,
                                   which for one map is at most ``agg_rate_limit`` x 384 / 24,000 + P
                                   pulses
Pulse count                        at most P STIM frames between two ``first_slot`` flags
Mute                               no STIM frame starts while ``mute_o`` is high
Run-time disable                   no STIM frame for a disabled electrode from the slot after the write
Commands                           no CMD frame with an opcode that is not defined (it could stimulate),
                                   reserved bits zero
=================================  ==================================================================

The current table is the one of :doc:`interface` (floor(100 x 175^(l/255) + 0.5)). It
agrees with the generated table in the design for all 256 levels.

Reference models
----------------

Map builder
~~~~~~~~~~~

``blw_map.cpp`` turns a short description (strategy, channel count, electrodes, order,
dividers, T and C, phase width and gap, loudness exponent, window in dB) into a map that
passes every checker rule, including rule 17 (no electrode of an enabled channel with a
charge limit below 100 x ``phase_width``) and rule 18 (``cmd_timeout`` of at least 32). It derives the electrode and aggregate rate limits, the
minimum interval and the window reciprocal, and it sets each charge limit halfway
between two current steps so that a rounding difference in a table can never flip a
result. It packs the 128-word image with the CRC-32 of :doc:`interface` and can decode an
image back. ``check_map`` states the checker rules of :doc:`interface` in the model's own
code and is used to keep the random maps legal.

Rule scoreboard
~~~~~~~~~~~~~~~

The rule scoreboard is kept beside the reference model below as an independent check of
invariants that do not need a prediction. It groups the frames into playing frames at each ``first_slot`` flag and
asks which committed map explains each group. For a map it predicts:

* the frame length F, when no slot of the frame was muted,
* for CIS, the channel of every slot (its place in the stimulation order), a STIM frame
  in every slot whose channel is a candidate, and an IDLE or CMD frame elsewhere,
* for n-of-m, min(n, candidates) pulses packed into the first slots in stimulation
  order, and with tied envelopes exactly the candidates with the lowest electrode
  numbers,
* the phase width and gap of every STIM frame, and a level at most C and the charge
  limited level.

A channel is a candidate when its electrode is enabled in the map and was not disabled
at run time over the life of the list, and its divider phase matches the list number.
The list number is not visible at the ports, so the scoreboard keeps the eight possible
values of the list number modulo 8 and drops each one that a frame contradicts. A frame
that no committed map explains, a frame that goes back to an older map after a newer one
has played, and a CMD frame in a slot that should carry a pulse are errors. Slots around
a run-time disable, muted frames and frames cut by a reset are checked for safety only.

When a test gives it an envelope prediction, the scoreboard also scores the level of
every STIM frame against the double-precision chain. For a stationary tone of amplitude
A at frequency f, the complex filter output has a magnitude between
A/2 (\|H(f)\| - \|H(-f)\|) and A/2 (\|H(f)\| + \|H(-f)\|), in units of 2^22 per full scale (samples at 2^17, taps at 2^15, a shift of 10 in the MAC), and
the envelope is the log2 of it. A margin of 0.25 dB on each side covers the decimator
passband and the assumption that the front end has unit gain. The loudness stage is
then evaluated in double precision (window, 33-point table, T, C and the charge limit),
and a level passes when it lies within one clinical step of that range. Levels are not
predicted bit for bit. The fixed-point chain is specified to stay within a third of a
step of this model, and the test asks for one step.

Reference model
~~~~~~~~~~~~~~~

The reference model (``ReferenceModel`` in ``blw_tlm.cpp``) predicts the forward link
frame by frame from the same port stimuli as the design. The harness hands it the pin
levels of ``pdm_data_i`` and the I2S lines in every cycle, every APB access with the
response, read data and completion cycle that the port gave it, every back frame that the
implant model starts on ``bt_rx_i``, and the testbench hook that holds the filterbank MAC. It compares each decoded
frame with its prediction for that slot, and it follows ``mute_o`` cycle by cycle.

The model is built from the unit documents, in three parts:

=====================  ===============================================================
Part                   Contents
=====================  ===============================================================
Audio half             ``blw_audio_model``: PDM and I2S receivers, decimators,
                       microphone monitor, beamformer and AGC, up to the filterbank
                       input (described with the accuracy tests)
Frame half             ``blw_frame_model``: half-band tree and history, the 128-tap
                       complex MAC (64 stored taps and their conjugates) with its
                       rounding and saturation, envelope (energy,
                       ``blw_log2``, smoothing), noise reduction (floor, target, slews),
                       the level function, and CIS or n-of-m selection with dividers,
                       ties and run-time disables
Playout side           ``blw_link_model``: timebase and compute ticks, map banks, checker
                       verdict and swap, the two pulse lists and their tags, the playout
                       rules, the five issue checks, the framer's final check, mute and
                       release, and the supervisor's command numbering
Control side           ``blw_control_model``: the records of the event log, the link
                       supervisor's states from the back frames, the watchdog, and the
                       pending and enabled bits behind ``irq_o``
=====================  ===============================================================

The constant tables (tree half-band, log2 segment points, current codes) come from the
project's own generators through ``dv/model/gen_model_tables.py``, which writes
``blw_model_tables.h``. Everything else is written from the formulas of
:doc:`units/filterbank`, :doc:`units/frame`, :doc:`units/link` and :doc:`interface`.
The model does not read any signal of the design to make a prediction.

The specification leaves some times open: when the link locks, whether a list is armed
for release while the link state is not known, and when a pass that the testbench held
ends. The model places the selector's read of the run-time disable mask 1,610 cycles
after the compute tick, one cycle before the read that :doc:`interface` (Requests that
meet) gives, and keeps no second hypothesis for it. An
impedance report takes effect 113 to 124 cycles after its last chip starts (the
receiver's decision point of :doc:`interface` and one cycle for the register), and the map
verdict comes 649 cycles after the commit, which every ``CHECK_BUSY`` read is compared
with. A held pass is taken to end 1,661 cycles after its tick plus the cycles it was
held, the list's end measured in :doc:`design`, with 300 cycles either way kept open. At each such point the model keeps one hypothesis per outcome, a full
copy of its state, and drops a hypothesis as soon as a frame or an edge of ``mute_o``
contradicts it. Hypotheses that reach the same state are merged once per slot. A
mismatch is reported only when no hypothesis explains the link, and the model then goes
on with the oldest one. The ``MODEL`` line of every test prints how many hypotheses were
forked, and how many had to be dropped for the limit of 16 (none in the regular list).
The audio half is a single instance that follows the oldest hypothesis. No hypothesis
point changes the map that the audio half reads, so its samples are the same in all.

What is scored, and how exactly:

=====================================  ======================================================
Item                                   Scored
=====================================  ======================================================
STIM frame                             every field bit for bit in its slot: ``first_slot``,
                                       electrode, level, phase width and gap, polarity,
                                       reserved bits and the CRC-16
IDLE frame                             kind, ``first_slot``, zero body and CRC-16 in its slot
Frame-half stage values                every channel of every pass: filterbank result,
                                       envelope, noise-reduction gain, electrode and level,
                                       against the probe, bit for bit
Selection                              the channels, their order and slots, for CIS and
                                       n-of-m, through the STIM frames
Issue checks and framer check          exact in the slot (a dropped pulse is an IDLE frame)
Map swap                               compute side at the tick after the verdict, playout
                                       side at that list's boundary; a verdict near a tick
                                       keeps both outcomes
Fall of ``mute_o``                     exactly in the cycle after the release boundary
Rise of ``mute_o``                     within one slot of a cause the model knows (RUN or
                                       ``HOST_MUTE`` written, soft reset, framer check)
CMD frame                              transaction level: only in a slot without a pulse,
                                       the next sequence number or a retry of the last one,
                                       RELOCK only while the link may be lost, host commands
                                       in push order with their arguments
Frames around a reset                  a frame in every slot, none before the first slot
                                       tick after a datapath reset, and the frame that a
                                       reset cuts is not scored
Command slot                           the slot of every command frame
Host access                            ``pslverr_o`` and the number of access cycles of
                                       every access, see `Host port`_
Register reads                         the known fields of every read, see `Host port`_
Event log records                      see `Event log and interrupt`_
``irq_o``                              every cycle, see `Event log and interrupt`_
=====================================  ======================================================

A test that plants a fault the model cannot see coming declares it in the cycle in which
it plants it, with ``declare_outside_causes`` and one bit per fault class (RAM double-bit
error, map CRC, loudness, framer, watchdog, link loss), and says whether the fault can
reach the datapath. The harness passes the declaration to the model, which applies it to
every hypothesis it holds. Up to the first declaration the test is scored like any other.
From then on the model accepts a rise of ``mute_o`` without a known cause and treats the
link and the release as unknown after it, and it no longer checks a RELOCK against the
lock that it holds. Stage values of a pass that ended before the first fault that can
reach the datapath still count as errors, and later ones are printed as a note. Every
frame is still compared, a STIM frame that no hypothesis explains is still an error, and
the event log and ``irq_o`` are compared as below. Each of these tests says so in its
output.

======================  ===========================================  ======================
Test                    Declared where                               Stage values scored
======================  ===========================================  ======================
``faults``              RAM at the 256 history flips, after the      until the history
                        single-bit phase; map CRC at the flip of     flips
                        word 25 (read by no unit) and at the flip
                        of a C bit; framer at the lowered C
``coil_off``            link loss when the coil comes off            throughout
``watchdog``            watchdog after the last kick                 throughout
``event_log``           link loss when every back frame is           until the history
                        corrupted; RAM at the 256 history flips      flips
``midpass_no_overrun``  map CRC at the flip of word 25 (read by no   throughout
                        unit); the soft reset before it is a cause
                        the model knows
``ded_swap``            RAM at the first injection                   until that injection
``event_burst``         RAM at the burst with double-bit errors;     until that burst
                        the single-bit burst before it is scored
``loudness_mismatch``   loudness when the corrupting hook is set     until the hook
``scrubber``            RAM at the flip of coefficient word 1400     until that flip
======================  ===========================================  ======================

The clean reference run that ``faults`` builds declares nothing.

Event log and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The harness hands the model every read of ``EVENT_COUNT``, ``EVENT_TIME`` and
``EVENT_DATA``, so each record that a test drains is compared with the prediction, and at
the end of every test that has passed so far the harness reads the log empty itself. A
record is taken by the control unit within 64 cycles of its cause, because the unit takes
one event per cycle from its sources with faults first, and its timestamp is
``TIMESTAMP`` in the cycle it is taken. ``TIMESTAMP`` steps on the edge
that ends each slot tick, so it reads s in the tick cycle of slot s and s + 1 for the rest
of that slot. A predicted record therefore allows the one or two slot values of its
window, and a record read through ``drain_events``, which skips ``EVENT_TIME``, is
compared without its time.

=========================  ===========================================  ==================
Record                     Cause in the model                           Window
=========================  ===========================================  ==================
``MapAccepted``,           the verdict 649 cycles after the commit,     verdict cycle
``MapRejected``            with reason and index from the model's own
                           checker in the priority order of
                           :doc:`interface`
``MapRejected`` (17)       a commit while a check runs or a swap is     the write
                           pending
``SwapCompute``,           the compute and the playout switch with      the tick or the
``SwapPlayout``            the new bank                                 boundary
``PulseDropped``           an issue check that fails, with its number   the slot tick
                           and the electrode
``ListOverrun``            a late list whose overrun rule is armed,     the boundary
                           with its list number
``ImpDisable``             an out-of-range impedance report while a     the report's
                           map is in use, for a bit not yet set         decision window
``BtCrcError``             every corrupted back frame                   its decision cycle
``LinkLocked``             the fourth valid back frame after the        its decision cycle
                           relock ack of the last RELOCK
``LinkLost``               a status frame with the locked bit 0, the    the frame, the
                           ``bt_timeout``-th slot tick (36 without a    tick, the reset,
                           map) after the last valid strobe while       or that
                           locked, a soft reset of a locked link, or    ``CmdFailed``
                           the fifteenth host command in a row that
                           fails
``CmdDone``                the ack with the sequence number and         its decision cycle
                           opcode of the command sent last
``CmdFailed``              ``cmd_timeout`` slots after the last of      one slot either
                           ``cmd_retries`` retries, or a link loss      side, or 200 slots
                           while the command waits for its ack          after the loss
``WatchdogFirst``,         the ``WDOG_LOAD``-th slot tick after the     the tick
``FaultWatchdog``          kick or the enable, and again after the
                           first, unless a kick or an enable falls in
                           the cycle of that tick
=========================  ===========================================  ==================

The back frames come from the implant model with the cycle of their first chip, and the
supervisor model decides each one in cycle c + 113 + d of :doc:`interface`. It follows
lost, relocking and locked from the relock acks, status frames, CRC errors and timeouts,
and takes the RELOCK numbers from the command frames on the link. A RELOCK on the link
while the supervisor model holds the link relocking or locked is an error. When the
implant stops sending in the middle of a back frame (coil off), the model allows a
``BtCrcError`` for the cut frame but does not require one.

A record of a predicted code that no hypothesis expects is an error, and so is a
timestamp outside the window. Records come out of the log in the order they were taken,
so a prediction whose window closes before the window of a matched record opens must
have been read before it, and a count read followed by as many pops must have returned
every prediction whose window closed before the count was read. A prediction that is
missing is not an error when ``EVENT_COUNT.DROPPED`` has grown since the last count read
before its window, because the log or its source may have dropped it. Fault records
(``FaultRamDed``, ``FaultMapCrc``, ``FaultLoudness``, ``FaultFramer``) are accepted only
from a class that the test has declared by then, with a timestamp no earlier than the
declaration, and only with an argument inside its fields (RAM 0
or 1, a word below 1,536 or 1,024, a bank of 0 or 1, a channel or electrode below 24).
Their time is not predicted. The tests compare it with ``FAULT_TIME``.

The audio half gives the records ``MicFlags``, ``MicsBothOut``, ``I2sSlip`` and ``BfReset``,
and the playout side gives ``ListPoisoned`` for the faults that the model raises itself.
The model also predicts the log level at every ``EVENT_COUNT`` read and the order of the
records. ``RamCorrected`` and ``ScrubCorrected`` are read but not compared, because a
test that plants a single-bit error does not tell the model when a read finds the word.
The model leaves these open where :doc:`interface` does not settle them:

* whether the first map, which switches both sides at one tick, logs ``SwapCompute`` and
  ``SwapPlayout`` (either is accepted),
* whether the slot of a command's transmission counts toward ``cmd_timeout`` (one slot
  either way),
* when a command that waits for its ack fails after a link loss,
* which map view gives ``bt_timeout``, ``cmd_timeout`` and ``cmd_retries`` (the model uses
  the playout view),
* how far a flood of fault events can delay the other sources (64 cycles are allowed).

``irq_o`` is compared in every cycle. The model keeps each ``IRQ_STATUS`` bit as set,
clear or open, from the causes above (``MAP_DONE`` at the verdict or a busy commit,
``WDOG`` at the first expiry, ``CMD_DONE`` at ``CmdDone`` or ``CmdFailed``,
``LINK_CHANGE`` at every change of the supervisor model's state, ``IMP_REPORT`` at every
valid impedance report of an electrode below 24, ``FAULT`` at a link loss, the
watchdog fault and a soft reset of a locked link) and from the writes to ``IRQ_STATUS``
and ``IRQ_ENABLE``. A bit is open while its cause window lasts and for two cycles after
it, because ``irq_o`` follows the bit one cycle later. ``EVENT`` follows the predicted
log level. It is left open from a planted fault or RAM bit flip on, after a dropped event
and while an ``EVENT_DATA`` read is in flight, and ``FAULT`` stays open in a test that declares a RAM,
map, loudness or framer fault. When an enabled bit is known to be set ``irq_o`` must be
high, and when every enabled bit is known to be clear it must be low. With no bit enabled,
as in most tests, ``irq_o`` must stay low throughout. The ``MODEL LOG`` line of every test
gives the records read, compared, matched, possibly dropped and not predicted, and the
cycles in which ``irq_o`` was compared.

In ``make test-top`` with the regular list of 87 entries (78 simulations) the tests and
the harness read 1,150 records. 572 of them had codes that the model predicts, and every
one matched a prediction in code, argument, order and time. 15 predictions were missing
where ``DROPPED`` had grown, 175 fault records came from planted faults, and 403 had codes
that the model does not predict. ``irq_o`` was compared in 132,929,650 cycles and left
open in 1,491, with no mismatch. That run was made with the 18-bit samples of release
1.0, and its two failures were ``accuracy_resolved`` and its chain-model entry, one level
1.18 steps from the double-precision chain, which the bit-true model matched in every
frame and stage. With the 24-bit samples both pass (Accuracy, below). The record and
``irq_o`` counts above are those of the 18-bit run.

When a frame differs, the report gives the slot, the expected and the actual fields, the
list, position and channel that the model played there, the model's stage values of that
channel, and the first stage at which the probe's values for that list differ from the
model's. If every probed stage of the list agrees, the report says that the difference
lies after the selector (scheduler, framer, mute or supervisor). The filterbank input is
compared sample by sample as well, so a difference that starts in the audio half is named
as such.

In ``make test-top`` (55 entries of the regular list, 52 simulations) the model compared
36,389 frames, 27,699 of them STIM, and 3,840 passes of 24 channels, with no mismatch.
The only stage differences were 432 channel records in three of the tests that plant RAM
faults, after the planted errors. Every frame of ``cis_basic``, ``nofm_basic`` and
``random`` (seeds 1 to 3) was scored bit for bit, levels included. In that run
``multirate_latency`` seed 3 reached the wall-clock limit of 600 s on a machine running
several other builds, with no model mismatch up to that point, and it is the one failure
of the run. Run alone with a limit of 1,500 s it passed, and the model compared its
2,680 frames (2,607 STIM) and 446 passes without a mismatch.

The model has a self-test of its own in ``model_selftest``. It checks the library's log2
example (12,345 gives 55,671), the loudness example of :doc:`units/frame` (level 120),
the example STIM frame of :doc:`interface` (0x92BC0C8400 with CRC 0x6FDB) and the IDLE
CRCs, and one pass worked out by hand: a tap of 0.5 on a constant input of 1,024 gives
the result (16,384, 0), the energy 2^28, the envelopes 28,672 and 43,008 with
``env_alpha`` at one half, and the levels 180 and 200 with a linear table (stored tap 0
at 0.25, so that taps 0 and 127 together give 0.5), and that a stored imaginary part of
-32,768 mirrors to +32,768. It then runs the whole model without the design on a
hand-written link stream (a 4-channel CIS map at F = 6, released at slot 61, 14 STIM
frames at level T) and expects no mismatch, and on
copies with one fault each (a level one step off, a pulse in an idle slot, the release one
cycle late, two pulses swapped, ``MapRejected`` in place of ``MapAccepted``, the record two
slots late, a log read without it, ``irq_o`` high before the verdict that sets
``MAP_DONE``, and ``irq_o`` still high after the clear), each of which must give a
mismatch. In that stream the commit write completes in cycle 900, so the verdict falls in
cycle 1,549 of slot 0, after its tick, and ``MapAccepted`` must carry the time 1. A second
stream locks the link from hand-placed back frames: a relock ack for the RELOCK of slot 30
starting in cycle 100,000 and four locked heartbeats back to back, the last of which has
its strobe in cycle 176,761 (d = 8), so ``LinkLocked`` must read time 70, and time 69 must
give a mismatch.

A third run drives the audio model alone with a codec whose words land at phase 423, one
per slot, so every read sees T = 0, a fill of 32 and f = 0, and the kernel returns the word
at i unchanged. The resampler must start at the read of slot 48 and output the word of
frame s - 33 in slot s from slot 49 on. The codec stops after frame 59, so the read of
slot 61 moves the step to 1 (e = 1,024) and slot 62 reads at f = 1, still frame 30
alone. T reaches 7,680 at phase 424 of slot 63, so that read still gives frame 30 and the
later ones 0. After the codec returns with frame 70, its 48th word starts the resampler
again at slot 118, and slot s gives frame s - 33 from slot 119 on. A burst of frames with
8-cycle bits from frame 130 must then give its first ``I2sSlip`` as a drop three cycles
after the first read whose count of words less the read position exceeds 46, counted from
the frames the test sends. None of these values comes from the design.

Host port
~~~~~~~~~

The model keeps the registered timing of the host port. A write takes one access cycle
and a read two, and a ``COEF_DATA`` access takes three or more, depending on the RAM and
the pass that holds it. For every access the model predicts ``pslverr_o`` from the error
cases of :doc:`interface` and the number of access cycles, and for every read the fields
that it keeps:

* ``ID``, ``CTRL``, ``STATUS``, ``IRQ_STATUS`` and ``IRQ_ENABLE``,
* ``FAULT_STATUS`` and ``FAULT_TIME``, ``MAP_STATUS``, the disable masks and ``WDOG_LOAD``,
* ``TIMESTAMP`` and ``FRAME_COUNT``, the coefficient registers, ``STREAM_SEL0`` and
  ``STREAM_SEL1``,
* ``LINK_STATUS``, ``CMD_STATUS``, ``SCRUB_CTRL`` and ``IMPEDANCE``,
* every word of both map banks.

``EVENT_COUNT.DROPPED``, ``SCRUB_STATUS`` and ``STATUS.RELEASE_ARMED`` are not predicted.
Every test prints a ``MODEL HOST`` line with the responses, access
cycles, log levels, log order, command slots and the reads of each register that were
compared, each with the number that matched.

Four tests aim at the port itself:

=======================  ======================================================================
Test                     What it does
=======================  ======================================================================
host_back_to_back        3,000 random accesses with no idle cycle between them, served and
                         refused ones mixed, on seeds 1 to 3
host_register_classes    a write to every register class and to every word of both map banks
                         and the coefficient RAM, each read back
host_read_after_write    a read in the cycle after each kind of write
host_reset_access        an access in the first cycle after a soft reset in mid-traffic, and
                         after each block reset
=======================  ======================================================================

Binaural model
~~~~~~~~~~~~~~

``blw_bin_model`` follows one block's binaural link from :doc:`units/binaural`: the slot
count and its holdover, the lock window and the follower's pull-in, the link state and
``ROLE_MISMATCH``, the mailbox with its losses, and the linked attenuation of the two
AGCs. ``bin_model_selftest`` checks it against the worked examples of the specification
without the design, among them the strobe in a tick cycle (down at slot 43, and at slot 42
one cycle earlier), the start of a pairing at sample 107, and the holds of 448 samples and
of 11,729 samples.
The pair tests below replay each side's received binaural frames through it and compare
its state and outputs with the register reads and the probe. A far frame's strobe is
placed 17 cycles after its last chip starts on ``bin_rx_i``, as the specification gives
it. A strobe in the cycle of a slot tick counts after the tick. The pairing model decides each sample from the frame a side sent and the
far frame of the same count, and repeats the far code and state of the sample before when
the far frame is missing. The hold model lowers H by max(H >> ``agc_slow_release``, 1)
and ends it at the first sample whose own attenuation reaches H. The AGC tests commit a
map whose AGC attenuates (threshold 12.0, slope 128), because the default map's slope of
0 leaves every attenuation at 0.

Reference models in a pair
~~~~~~~~~~~~~~~~~~~~~~~~~~

In a two-block test every block has its own reference model, fed from its own pins as
the single-block harness feeds the one model: the PDM and I2S levels, the back frames of
its own implant model, its forward frames and ``mute_o``. The host port is followed at the
pins rather than through the driver's access calls, so the runs that replay a recorded
host pin sequence are scored in the same way. Each side prints its own ``MODEL``,
``MODEL LOG`` and ``MODEL HOST`` lines, named after the side, and three more:

=============  ======================================================================
Line           Contents
=============  ======================================================================
MODEL GRID     binaural frames measured, the steps, pull-in and tracking moves the
               grid model made, ``BIN_STATUS`` reads compared, and the frame starts
               placed on the predicted grid
MODEL BIN      binaural frames compared field by field, and per field the differences
MODEL          as in a single-block run, plus the cycle where the model stopped and why
=============  ======================================================================

A follower holds and skips phases, so its slots are not 2,560 cycles long. We do not read
its slot ticks. ``BinTimebaseModel`` (``blw_bin_timebase.cpp``) predicts the grid instead,
from the settings the host wrote, the far frames as the testbench decodes them from
``bin_rx_i``, and ``mute_o``. It dates each far frame's sync decision 316 cycles after its
first chip, notes the phase and the move count there, takes the frame four cycles after
its strobe, and applies the link state rules of ``blw_bin_model`` and the adjustment rule
of the specification at every slot tick. The down count and the slot that the count
assembler gives a frame follow the strobe itself, not the take. A tick in the cycle of a
good strobe comes before it, so that tick is not counted after the strobe and the link
does not go down in that cycle. A tick in the four cycles between a strobe and its take
is counted after the strobe. Taking the down count at the take instead kept the link up
one slot too long whenever a strobe fell up to three cycles before a tick, as it does in
``bin_link_loss`` seeds 3 to 5 at 0 ppm. Every cycle of the block is then worth 0 (a held
cycle), 1 or 2 (a skipped phase) cycles of an unadjusted grid, and the rest of the
reference model runs on that grid, so its slot arithmetic is unchanged. The model takes
the move count of the cycle before the decision, because the count reaches the phase
detector through a register. The specification does not fix this cycle. With the count
of the decision cycle itself, a sync decided while a step was held gave an estimate one
cycle below the block's in ``bin_align_quiet`` seed 3, so the model tracked one slot
early, and the register reading of the unit document was taken instead.

The far frames reach the grid model one cycle before their strobe. We follow
``bin_rx_i`` through a three-cycle median, as the block does, and note every run of one
level that ends on a length no whole number of 19- to 21-cycle chips gives (with one
cycle of slack either way). A frame that the testbench decoded as good but that holds
such a run after its first edge is given to the grid model and to the pairing as bad.
This happens when a modem cut starts or ends partway through a chip. For example, in
``bin_agc_decay`` the cut falls 12 cycles into the last ``1`` chip of a frame. The
testbench's receiver samples that chip at its tenth cycle and decodes the frame, but the
receiver of the specification takes only chips of 19 to 21 cycles, and the block
counts no good frame there. The ``MODEL GRID`` line counts these frames.

Two checks score the grid itself. The last sync chip of every forward and binaural frame
must fall exactly at phase 309 of the predicted grid, so any move that the block makes
differently from the model fails the test. Every ``BIN_STATUS`` read must show the
predicted ``STATE`` and ``AGC_LINKED``, and on a follower a ``PHASE_ERROR`` within 3 cycles
of the model's, the accuracy that the specification gives for the estimate. The
``MODEL GRID`` line counts the reads that were equal and those 1 to 3 cycles apart. Reads
within 8 cycles of a frame take, a slot tick or a move are not compared, because the
specification leaves the change open by a few cycles there. ``PHASE_ERROR`` is not
compared before the first leader frame after the link was enabled, because the
specification gives no value for it there.

The shared count that a follower learns takes the slot of ours that lines up with the
leader's frame. The model finds it from the phase and slot noted at the decision, less the
whole slots of the expected decision time 9 + 316 + ``MODEM_DELAY`` - ``OFFSET``, and less
one slot for each wrap of the correction by a later step. With ``MODEM_DELAY`` = 2,560 and
``OFFSET`` = -1,280 the decision falls one slot later than the aligned slot.

The binaural frame of every slot with ``ENABLE`` set is predicted at phase 8 and compared
with the frame decoded from ``bin_tx_o``: ``role`` from ``BIN_CTRL``, ``state`` from the grid
model, the count from ``TIMESTAMP`` or, on a follower with a valid count, from the offset
the grid model learned at the lock, ``atten`` from the AGC's own attenuation of the
previous slot's sample in the audio model, and the mailbox fields from a model of the
sender, which starts a message at the first frame with both states up or locked. The CRC
must match. A missing frame, a frame in a slot with no prediction and each differing
field fail the test. ``state`` and the count are left open for a frame that starts within
8 cycles of a frame take.

The linked AGC is decided at every slot tick as the specification gives it. The model
takes the frame it predicted for its own side K - 1 slots earlier and the last good far
frame of the same count that the testbench decoded from ``bin_rx_i`` after the tick of
sample j - 16, or the far code and state it used for the sample before when there is
none. When both frames show ``state`` 3, the audio model applies the decoded larger code
to the sample of that slot in place of its own attenuation, and after the pairing it
holds and decays H as the AGC does. A sender's predicted frame shows 3 where it is
locked, its count is the leader's and the map its AGC uses has ``agc_link`` set. Every
``BIN_STATUS`` read also compares ``AGC_LINKED`` with the pairing of the current slot.

The model does not follow a timed commit. A side stops at a commit written with
``BIN_COMMIT_CTRL.ARM`` set, and the model prints the cycle and the reason. Nothing of
that side after the write is scored, so ``bin_timed_commit`` is scored up to it.

While the link has run since the last block reset, the model leaves open the event log
level, ``IRQ_STATUS`` bits 10:7 and ``irq_o`` while any of those bits is enabled, because
it does not predict the link's events. The log records of the link are counted as codes
not predicted. A write to ``BIN_MAIL_TX`` with ``ENABLE`` set is left open, because the model
does not hold ``TX_BUSY``. The sample-by-sample audio comparison of the single-block
harness is not attached to a pair. The filterbank inputs and pass stages are compared
through the probe, which reports to the model of the block being stepped.

Chain model
~~~~~~~~~~~

``chain_model.py`` is a second, independent implementation in NumPy, run on a recording
prefix (``chain_model.py DIR/cis_basic``). It reads the
coefficients, the map image, the input and the frames that a test recorded, filters the
tone through every channel's complex filter in double precision, takes the envelope range
over the steady state, maps it through its own decode of the map and its own loudness
function, and scores every recorded STIM level. The model self-test writes a recording at
the C++ model's levels, so the two models are checked against each other on every run.

Audio half model
~~~~~~~~~~~~~~~~

``blw_audio_model`` follows :doc:`units/audio` bit for bit from the pins: the PDM synchronizer
and take strobes, the fourth-order CIC with its 22-bit wrap, both half-band stages with their
rounding and saturation, the microphone monitor with its runs and holds, the three beamformer
modes with the NLMS step and both divergence checks, the two AGC detectors with the library's
log2 and exp2, the input select, and the I2S receiver with the resampler behind it. The phases of the
last CIC dump and of the delivery, and the beamformer and AGC latencies, are parameters of the
model. Beside each decimator output it also carries the same filters evaluated in double
precision, which the accuracy tests use.

In every test ``audio_check`` compares the model with the probe at the front, rear, aux,
beamformer and AGC outputs, value and cycle, and the ``AUDIO`` line gives the counts. Most tests
run the beamformer in omni mode with the AGC at slope 0, so ``audio_modes`` commits one map per
mode: AGC compression on the microphones and on aux, the mix, fixed and adaptive beamforming, a
tap-bound reset, a power-divergence reset after the front capsule dies, a stuck front microphone,
both microphones stuck, and a saturated rear microphone. It also reads every audio event
(``MicFlags``, ``MicsBothOut``, ``I2sSlip``, ``BfReset``) from the log and compares code,
argument and timestamp with the model's events.

The same check holds the acoustic path against the acoustic model: the cancelled microphone
samples into the beamformer (one cycle after the microphone samples), every 24 kHz receiver
sample (179 cycles after its beam sample), and ``rcv_en_o`` and ``rcv_pdm_o`` in every cycle
out of reset. The ``RECEIVER`` line gives the counts, and a test that turns the path on fails
if no receiver sample was compared. These comparisons stop in the cycle in which a test
declares an acoustic cause that the model does not know (a forced receiver sample or a planted
RAM error). The two-block runs do not make them.

Accuracy
~~~~~~~~

The accuracy tests hold the design against a double-precision model of the chain: the same PDM bits
through the CIC and both half-bands without rounding or saturation (carried by the audio model), the
beamformer in omni mode and the AGC at slope 0 (both pass the sample unchanged), the tree with
``TreeHb``, the 128-tap filters of the committed coefficient set, and the envelope smoother with the
map's ``env_alpha``. The model works on the envelope's scale, on which a full-scale sample is 2^17
and a filterbank result has no fraction bits, so it scales the exact samples by 2^-6 and the design's
results by 2^-2 before it compares them. As in the design, the envelope stops at zero, a whole result
of one. Each test runs CIS on the 12 odd channels (seven on the 6 kHz stream, three on 12 kHz, two
on 24 kHz) at F = 12. The filterbank
computes all 24 envelopes, and the probe reports them. Every STIM level on the link is scored against
``level_double`` of the model's envelope of the list's pass, except in the first 12 passes after RUN,
while the smoother still starts from zero on a partly filled history.

Four range tests step their input down over 70 dB in eight levels 10 dB apart. A tone starts at
-6 dBFS peak, the level at which :doc:`units/audio` holds the decimator to 70 dB SNR, and ends at
-76 dBFS, where it still gives an envelope of 10.38 at its band centre. The noise starts at -12 dBFS
RMS, because the source clips it at 0.6, and ends at -82 dBFS. Each level plays for 100 slots, the
first and the last for 200. The first passes still read a partly filled history, and the quietest
level must hold for the smoother's whole memory.

In the range tests an envelope is scored when every pass that still weighs in it (the last 12, after
which an input's weight falls below 2^-12 at ``env_alpha`` one half) gave a double-precision filter
output of magnitude 38 or more (envelope 5.25). The floor dates from the 30-bit results of release
1.0, below which the rounding of re and im to integers alone (0.71 LSB at worst) could take more than
a third of the envelope target, and it was not changed when the samples were widened. With the 2
fraction bits that rounding is 0.18 LSB, but the error budget's bound on the samples' rounding
still reaches 0.19 dB at 38 (Error budget in :doc:`design`). The rule leaves out only outputs below
the floor, for example the channels far from a quiet tone and the short dips of a noise envelope.
Every input level must leave at least four scored envelopes on each stream that the input reaches
(the tone's own stream, all three for the noise), so a test cannot pass on its loud levels alone.

``accuracy_resolved`` scores the range in which the design states that its envelopes hold 0.5 dB
(Resolution in :doc:`interface`): an envelope counts when every pass in its memory gave an output of
2,653 or more (envelope 11.37), which is 70 dB below a full-scale tone at the band centre. It plays
speech-shaped noise at -12 and -32 dBFS RMS, then a tone at the centre of channels 7, 17 and 22 (one
per stream) at -6, -36 and -66 dBFS each. The first step of each input runs 200 slots, so that the
smoother's memory fills with it, and each step must again leave four scored envelopes on every stream
its input reaches. It is a separate test and does not replace the range tests.

``accuracy_bound_low`` places a window at the loudness slope bound (C - T = 200 over 12.55 dB, 15.9
steps per dB) at the bottom of the range, from -76 dBFS, and plays a 740 Hz tone at -70 dBFS, the
centre of channel 7, in its middle for 600 slots. It scores envelopes like the range tests. The error
budget claims a third of a step for the levels there.

Each test also writes a recording of the double-precision 24 kHz input, every pass with the design's
envelopes, every frame with the pass its list came from, the floor and the streams each step must
reach. ``chain_model.py`` runs that input through its own tree, band filters and smoother in NumPy and
applies the same rule and limits, in the ``chain_model`` rows that follow the tests in the list. Note
that the input itself comes from the audio model, so the NumPy model checks everything after the
decimators.

``make test-top`` gave, on seed 1, with the 24-bit samples:

==================  ======================  ======================  ==============  ==============
Test                Input                   Envelopes (limit        Within 70 dB    Levels (limit
                                            0.5 dB)                 of full scale   1 step)
==================  ======================  ======================  ==============  ==============
accuracy_tone_6k    740 Hz, -6 to           1,595 scored, worst     996, worst      929, worst
                    -76 dBFS                0.015 dB, none beyond   0.003 dB        0.50 steps
accuracy_tone_12k   3,137 Hz, -6 to         1,686, worst 0.015 dB,  880, worst      929, worst
                    -76 dBFS                none beyond             0.002 dB        0.50 steps
accuracy_tone_24k   6,459 Hz, -6 to         1,639, worst 0.015 dB,  603, worst      929, worst
                    -76 dBFS                none beyond             0.002 dB        0.50 steps
accuracy_noise      speech-shaped noise,    1,738, worst 0.021 dB,  1,344, worst    929, worst
                    -12 to -82 dBFS RMS     none beyond             0.002 dB        0.50 steps
accuracy_bound_low  740 Hz, -70 dBFS,       329, worst 0.018 dB,    none            529, worst
                    slope bound             none beyond                             0.53 steps
accuracy_resolved   noise and three tones,  2,352, worst 0.002 dB,  2,352, worst    1,529, worst
                    -6 to -66 dBFS          none beyond             0.002 dB        0.50 steps
==================  ======================  ======================  ==============  ==============

The column "within 70 dB of full scale" counts the scored envelopes whose memory lies within 70 dB of
a full-scale tone at the band centre. Every test scores channels of all three streams and prints the
split per input step. The ``chain_model`` rows give the same counts and worst figures on every
recording. The map's window in all but ``accuracy_bound_low`` (T = 20, C = 200 over 70 dB) gives 2.6
steps per dB, so 0.5 dB of envelope is already 1.3 steps.

All six tests and their ``chain_model`` rows pass. Over the range tests and ``accuracy_bound_low``
6,987 envelopes were scored, the worst 0.021 dB from the double-precision chain, and with
``accuracy_resolved`` 5,774 levels, the worst 0.53 steps. A level is an integer and the model's level
is not, so half a step of each of these errors is the level's own rounding. The design's filter
outputs differ from the double-precision ones by 0.13 to 0.17 LSB RMS (in whole results) on every
stream, the rounding of the 24-bit samples at the decimator output and in the tree, which the band
filters carry to the results. Release 1.0, with 18-bit samples, gave 5.1 to 8.4 LSB RMS here, and the
envelope check of five of these tests failed. The tests also print every settled envelope, scored or
not, grouped by the lowest filter output in its memory. Over the range tests and
``accuracy_bound_low`` they gave:

=============================================  ============
Lowest filter output in the smoother's memory  Worst error
=============================================  ============
below 2                                        1.17 dB
2 to 4                                         0.39 dB
4 to 8                                         0.35 dB
8 to 16                                        0.17 dB
16 to 32                                       0.064 dB
32 to 64                                       0.031 dB
64 to 128                                      0.020 dB
128 to 256                                     0.013 dB
256 to 512                                     0.006 dB
2,653 and more (within 70 dB of full scale)    0.003 dB
=============================================  ============

So the envelopes hold 0.5 dB from an output of about 2 up, far below the scoring floor of 38.
Speech-shaped noise at -82 dBFS RMS puts the 12 and 24 kHz bands at envelopes of 5.9 to 8.6, and the
channels next to a tone at -66 or -76 dBFS lie there too. They lie above the scoring floor, and every
scored one held 0.5 dB.

``make budget`` counts the same rounding. From the committed filters it computes 0.080 to 0.158 LSB
RMS at the results and takes four times the largest, 0.63 LSB, as its bound, with 0.18 LSB for the
rounding of re and im to quarters. With that term the level at the slope bound stays within a third
of a step down to an output of 2,122 (envelope 11.05, 71.9 dB below a full-scale tone), so the check
``level_range`` passes, with 0.3015 steps at the bottom of the 70 dB range. ``accuracy_bound_low``
measures 0.53 steps there, within the one-step target. The envelope target (a third of 0.5 dB) holds
in the budget from an output of 43.2 (envelope 5.43), and ``envelope_range`` passes. At the tests'
scoring floor of 38, though, the budget's bound is 0.19 dB, beyond a third of the target. The tests
measure every scored envelope within 0.021 dB, so the bound is pessimistic there, but the budget
alone does not show that the lowest scored outputs meet their share (Known issues, below). No check
is listed in ``dv/tests/known_failures_budget.txt``, which the script reads. A listed check that
fails would be printed with its reason and figure, and the budget fails on an unlisted failure or on
a listed name that is no check.

Tests
-----

Every test is one named function of the harness, run on a fixed seed and ending with a
``PASS`` or ``FAIL`` line. A test passes only when every check passed, at least one check
ran, no assertion of the design fired and its cycle watchdog did not expire. The design
starts from random register and RAM contents, so the bound checkers are switched on
after the second cycle of the first reset, once the reset synchronizer has asserted the
internal reset. Before that, every register still holds its random start value and a
checker could only report noise.

The test maps use ``bt_timeout`` = 36, the longest link loss timeout (:doc:`interface`,
section "Link supervisor"). ``link_timeout`` measures the shorter ones.

======================  ===========================================================================
Test                    What it does and measures
======================  ===========================================================================
model_selftest          CRC check values, frame and map round trips, the checker rules of the
                        model, and synthetic streams with a level above C, a repeated electrode
                        and a missing pulse, each of which must be caught
link_lock               after reset with no map, the supervisor sends RELOCK, the implant answers,
                        LINK_STATUS reaches locked, the link-loss bit of FAULT_STATUS clears and
                        ``LinkLocked`` is logged, with no back-telemetry CRC error
boot_commit_run         reset values of the outputs, an ID read in the first cycle after reset,
                        STATUS and FAULT_STATUS after reset, a coefficient access right after the
                        RAM clearing (review finding 6), commit of an 8-channel CIS map, RUN, relock
                        with the implant and 400 slots of scored frames
cis_basic               filterbank coefficients loaded over APB, 12-channel CIS at F = 12, a 1 kHz
                        tone at -20 dBFS, 600 slots of levels scored against the chain, and a
                        recording for ``chain_model.py``
aux_tone                the same on the I2S input alone (``input_src`` = 1), a tone at the centre
                        of channel 4 of an 8-channel map
nofm_basic              8-of-8 with tied envelopes (zero coefficients), then a swap to 4-of-10 where
                        ties go to the lower electrode numbers
rate_24k                6-channel CIS at F = 6, pulses counted over 50 ms (must be 1,200, which is
                        24,000 per second) and overlaps counted (must be zero)
accuracy_bound          review finding 3: a map at the loudness slope bound (15.9 steps per dB), a
                        tone on a channel centre, levels scored with a margin of only 0.03 dB
latency_onset           latency from the microphones (see below) for 6-channel CIS at F = 6,
                        24-channel CIS at F = 24, 8-of-20 at F = 8, and 6-channel CIS at F = 6
                        whose last channel has divider 8, one map per list entry (``+map`` =
                        ``cis6``, ``cis24``, ``nofm8`` or ``divider8``). Worst case per map
                        against 2F, the divider-8 channel against its own bound of
                        (8F + P - 1) slots + 2,400 cycles, and D against 2,400 cycles
map_swap                swap to a different map while one plays, a second commit while the check
                        runs and a third while the swap is pending (each completes without an
                        error, MAP_STATUS shows LAST_REASON 17 and ``MapRejected`` is logged with
                        reason 17, and the swap goes on), a staging write refused while the
                        check runs or the swap is pending, a write to MAP_ACTIVE and a wrong commit
                        key refused, the staging bank writable again after the swap, then a swap in
                        the same frame as a run-time disable of one of its electrodes
swap_raise_c            review finding 14: 6-channel CIS at F = 6 (P = F) under a loud step, so
                        every pulse is at C. Three swaps, twice to a map that raises C on the
                        electrode of the first slot and enables a new electrode in the second.
                        Every slot carries a pulse at the C of a map that enables its electrode,
                        the first new list plays the raised C and the new electrode in its first
                        two slots, and there is no fault, no mute edge, no ``PulseDropped`` and
                        no frame start more than one link bit off the slot grid
midpass_no_overrun      review finding 17: a soft datapath reset 700 cycles after a compute tick,
                        then a map bank bit flip whose fault mute lands in the same pass. After
                        each, stimulation resumes and no ``ListOverrun`` is logged
late_pass               review finding 17: the testbench hook holds the filterbank MAC from 100 to
                        1,300 cycles after a compute tick, so the pass ends after its boundary.
                        Exactly one ``ListOverrun`` naming that list (``FRAME_COUNT``), its F
                        slots idle with ``first_slot`` on the first, and the next list plays
cmd_retry_ack           a status poll whose first acknowledgement the implant drops is sent again
                        with its number at least ``cmd_timeout`` slots later, executed once and
                        acknowledged (``LAST_DONE``, one ``CmdDone``)
resets                  block reset in mid-traffic with an access in the first cycle after it, no
                        map and no pulse until a new commit, then a soft datapath reset in
                        mid-traffic with accesses right after it ends (map kept, stimulation back
                        after relock), then a soft reset while stopped (coefficients kept, a
                        coefficient access served as soon as the history clearing allows)
faults                  single-bit errors in both RAMs (the link must equal a reference run of the
                        same seed frame for frame), a double-bit error in the history RAM (mute,
                        FAULT_STATUS, FAULT_TIME, the fault record) followed by an immediate clear,
                        a bank bit flip in an unused map word (mute within one slot of a sweep, a
                        logged map CRC fault), a C bit raised in the bank in use and cleared at once,
                        and C lowered in the playout bank after a swap with word 127 rewritten to
                        match, so only the framer's check can find it (mute within one slot of the
                        pulse's slot, a logged framer fault naming the electrode, no map CRC fault,
                        no STIM frame for that electrode). After each early clear, the first list
                        that plays must come from a compute tick after the clear, and no level may
                        exceed the committed C (review finding 7)
coil_off                coil taken off in mid-traffic (mute within 2 ms) and put back (stimulation
                        within 20 ms)
commands                review finding 1 at P = F: a queued status poll waits visibly, no pulse is
                        lost, impedance reports reach IMPEDANCE, the poll goes out after HOST_MUTE
                        and is executed once, then with the acks lost the command is repeated with
                        its number cmd_retries times, at least cmd_timeout slots apart, executed
                        once and fails
random                  random legal maps (strategy, 4 to 24 channels, F, n, order, dividers,
                        widths, levels, tight charge limits), speech-shaped noise, random swaps and
                        disables, and on odd seeds one corrupted back frame in a hundred; zero
                        overlaps and zero rate violations
mic_health              review finding 8: a dead front capsule (a running modulator on zero input,
                        about 50 % ones) and a tone on the rear, ``bf_mode`` omni. ``MicFlags`` must
                        name the front excluded by the mismatch rule, the rear is never excluded,
                        and the levels must follow the rear tone within one step (omni on the
                        front would leave every level at T)
i2s                     an aux tone through the codec model at -20 and -40 dBFS, levels scored
                        at both from 172 slots after each change (140 plus the resampler's 32
                        samples) and the tone channel's mean level lower at -40 dBFS, then the
                        codec at half the rate for 60 slots (``I2sSlip`` arg 0 only) and at
                        twice the rate for 60 slots (``I2sSlip`` arg 1 only)
watchdog                a wrong kick key refused, kicks every half period hold the watchdog off,
                        the first expiry one period after the last kick sets IRQ_STATUS.WDOG and
                        raises ``irq_o`` without a mute, the second one period later mutes within
                        one slot and logs the watchdog fault, and stimulation resumes after a clear
event_log               review finding 9: corrupted back frames fill the log with link events (it
                        stops at 28 and counts the dropped ones), then a double-bit error: the
                        fault records take the reserved entries, the first names the history RAM
                        with the timestamp of FAULT_TIME, and the sticky bit stays set
impedance               an out-of-range report with IMP_AUTO_DISABLE clear only updates IMPEDANCE,
                        with it set it disables exactly its electrode in ELEC_AUTO_DISABLE, logs
                        ``ImpDisable``, and no STIM frame reaches the electrode from the next slot
                        on. A write of 1 clears the bit and the electrode is stimulated again
multirate_latency       second review, case 3: 6-channel CIS at F = 6 with channel 0 on the 6 kHz
                        stream and channel 1 on the 12 kHz stream, placed in the last two slots of
                        the frame where the worst case lies, measured like ``latency_onset``. Each
                        stream is a list entry of its own (``+stream`` = 24, 12 or 6) that times
                        the channels of that stream less its own group delays, aims the onsets
                        at its latest channel and finds D from its own bisection. Every channel
                        against 2F and D against 2,400 cycles
cmd_after_soft_reset    second review, case 4: a command, a soft datapath reset, relock with a
                        new RELOCK, then the same command. It must carry the number of the first
                        one (so the hazard is met), and the implant must execute it
p_equals_f_commands     review finding 1: with P = F and the implant's acks lost, a status poll
                        waits for 2 x ``cmd_timeout`` + 20 slots while every slot carries its pulse,
                        goes out once the host mutes, and its first retry comes at least
                        ``cmd_timeout`` slots after the transmission. Then, with acks, a poll is
                        executed once
checker_rules           rules 17 and 18 at their edges: a charge limit of 100 x ``phase_width``
                        - 1 and ``cmd_timeout`` = 31 are rejected with reasons 18 and 19 and the
                        right REASON_INDEX, the values one above are accepted, all as the model
                        decides
bf_modes                a front target at 1,917 Hz and a rear interferer at 748 Hz (135 degrees)
                        played through one capsule signal each, in omni, fixed and adaptive
                        mode. Every beamformer sample must equal the reference model's, and the
                        rejection of the interferer against omni is compared with the
                        double-precision chain run on the beamformer output
mic_stuck_adaptive      the front microphone stuck high, then the rear stuck low, in the middle of
                        NLMS adaptation. Each must be flagged within ``mic_stuck_clocks`` plus one
                        evaluation, the beamformer must run omni on the good microphone with
                        cleared taps as the model predicts, ``MicFlags`` must be logged, and the
                        map's mode must return after the recovery hold
mic_saturated           the rear microphone driven into saturation (flagged, omni on the front),
                        then both microphones excluded (zero input, every level at T,
                        ``MicsBothOut`` logged once)
bf_divergence           a forced divergence of the NLMS filter. Every guard reset must come in
                        the slot of the model's reset and be logged as ``BfReset``
ded_swap                a double-bit error in the coefficient RAM and in the history RAM, each
                        with a swap pending and with the swap half done (compute side switched).
                        Mute, a record naming the RAM and word, the swap completing, the
                        half-done list logged as ``ListPoisoned``, no STIM frame until the clear,
                        and the new map after it
loudness_mismatch       the testbench hook forces loudness path B away from path A. ``mute_o``
                        within one slot of the corrupted record and a ``FaultLoudness`` record
                        naming the channel
scrubber                SCRUB_CTRL enable and interval, the read rate, SCRUB_STATUS progress and
                        counts, single-bit errors corrected, written back and counted once, and
                        a double-bit error found by the scrubber alone muting and logging
event_burst             coefficient and history corrections in the same cycle, 200 in all. Every
                        one is either logged or counted in ``EVENT_COUNT.DROPPED``
event_stall             the testbench hook stalls the log while back frames fail their CRC. One
                        ``BtCrcError`` is logged and the others counted
soft_reset_events       the testbench hook stalls the log while the loudness unit holds a
                        ``FaultLoudness`` and the supervisor a ``BtCrcError`` and a ``CmdDone``. A
                        soft reset is written with the log still stalled, and with its access
                        cycle two cycles before to two cycles after the first cycle in which the
                        log can take an event again. Every held event is logged or counted in
                        ``DROPPED``, ``FAULT_STATUS`` bit 2 and ``FAULT_TIME[2]`` are set, and one
                        ``LinkLost`` is logged
link_lost_soft_reset    a soft reset is written with its access cycle near the cycle that ends
                        the lock while the block stimulates (CIS, 6 channels, F = 8). With
                        ``+cause=unlocked`` that cycle is the valid strobe of a status frame with
                        the locked bit 0, placed at slot phase 411 and computed from the frame's
                        start on ``bt_rx_i``, and the access goes from two cycles before it to two
                        after. With ``+cause=silence`` it is the slot tick of the silence timeout,
                        and with ``+cause=commands`` (long list) the tick at which the 15th
                        command in a row fails, each from one cycle before to one after. Every
                        loss must log exactly one ``LinkLost`` with the slot of the loss, which
                        ``FAULT_TIME[5]`` must hold too, leave ``DROPPED`` alone, set
                        ``LINK_LOSS``, ``FAULT`` and ``LINK_CHANGE``, raise ``mute_o`` within one
                        slot, send the first RELOCK in the 37th slot after the reset and lock
                        again with stimulation back
scrub_soft_reset        a soft reset 500 to 504 cycles after ``SCRUB_CTRL`` enables the scrubber
                        with the block stopped, in five runs after a block reset each, then 24 soft
                        resets spread over the slot while the block stimulates with ``INTERVAL``
                        64. A planted single-bit error is corrected once, the sweeps go on,
                        ``SCRUB_CTRL`` is kept, and no bound checker fires
event_frontend_burst    the codec runs at twice and at half its word rate in turn, so the resampler
                        drops words (``I2sSlip`` arg 1) and repeats them (arg 0) at most reads,
                        while a stuck front capsule sets and clears ``MicFlags``. In the fast
                        bursts the testbench hook stalls the log for six slots, and at least three
                        slips must then be counted in ``EVENT_COUNT.DROPPED``. Every front-end
                        event that the model raises is logged or counted there
i2s_first_word          the codec starts with its pushes at phase 423 and restarts with them at
                        phase 1,700. Aux stays 0 up to the first read after 48 words, the next
                        sample is word W - 32 unchanged, and aux is 0 again from the first read
                        after 7,680 cycles without a word. After the start every word comes out
                        unchanged 32 slots after its push, because every read sees T = 0, and
                        after the restart every sample lies between its two words. No
                        ``I2sSlip`` is raised
bt_glitch               a one-sample inverted glitch in every chip of 40 back frames. No frame is
                        lost and VALID_FRAMES counts every one
audio_modes             every beamformer, AGC and input mode and every audio event, each map
                        committed in turn, the five audio probe points against the reference
                        model sample by sample. The codec stops, restarts at twice the rate
                        (drops) and then runs at half the rate (repeats)
accuracy_tone_6k,       envelopes within 0.5 dB and link levels within one step of the
accuracy_tone_12k,      double-precision chain over a 70 dB input range, on channels of the 6, 12
accuracy_tone_24k,      and 24 kHz streams, for tones and for speech-shaped noise (see below)
accuracy_noise
chain_model             ``chain_model.py`` on the recording of ``model_selftest`` and of
                        ``cis_basic``
noise_reduction         every noise-reduction field and two gain offsets set, under silence and a
                        tone on one channel. Every gain of every channel against the floor,
                        knee, slope, attenuation limit and slews of :doc:`units/frame`, and every
                        level against the loudness function, from the probe's envelopes
checker_reject          25 maps that break checker rules 1 to 16, a few of them two rules at
                        once, committed while a map plays. Reason, index, ``MapRejected`` and
                        ``MAP_DONE`` for each, and the playing map untouched in every slot.
                        Then an image with its reserved bits set, refused until its CRC
                        covers them and then played unchanged
apb_errors              error cases 1, 2, 3, 7, 9, 10, 11 and 13, write-only registers reading 0,
                        unlisted bits, the coefficient address range and auto increment, host
                        reads of words with one and two flipped bits, and a coefficient read
                        held until the end of a pass that was running when RUN was cleared
status_events           the interrupt causes ``EVENT``, ``MAP_DONE``, ``LINK_CHANGE``,
                        ``IMP_REPORT`` and ``CMD_DONE`` with ``irq_o``, the STATUS and
                        MAP_STATUS fields, command numbers, ``PulseDropped`` for checks 2 and
                        3, staging writes in the boundary cycle of a swap and the one after,
                        and impedance reports at both edges of both limits
disable_race            a run-time disable written from two cycles before to two cycles after
                        the slot tick of a pulse on that electrode. The pulse is dropped, sent
                        as IDLE without an event, or sent, as :doc:`interface` orders it
long_overrun            the testbench hook holds a pass past the next compute tick. Both lists
                        play idle with their ``first_slot`` flags, each logs its own
                        ``ListOverrun`` with its ``FRAME_COUNT``, and the list after them plays
reset_state             the counters, every register that the soft reset keeps, the ports and
                        the exact length of the soft reset, ``CMD_PUSH`` and ``COEF_DATA``
                        refused until the history clearing ends, two transfers that meet a
                        block reset, and every register at its reset value
reset_edges             accesses with their access phase in the last cycle of the block reset's
                        RAM clearing and the cycle after, in the last cycle of a soft reset and
                        the cycle after, and in the last cycle of the history clearing and the
                        cycle after, each refused or served as :doc:`interface` gives
link_timeout            ``bt_timeout`` of 12, 0 and 40 timed from the last valid back frame,
                        with ``LinkLost``, ``FAULT_TIME[5]`` and both interrupt causes, a
                        command pending at the loss that fails without a retry, and a status
                        frame with the locked bit 0 that drops the link at once
relock_period           RELOCK after 36 quiet slots and every 36 slots with a new number, while
                        the implant cannot answer
link_relock             four commands queued while the link is lost and sent in order after the
                        lock, the relocking and locked states against the back frames that
                        cause them, ``VALID_FRAMES`` after a CRC error and after eight silent
                        slots, and the 36-slot loss timeout without a map
command_queue           four commands queued at P = F and a fifth refused, the queue drained in
                        order with the ``CmdDone`` arguments, and 15 failed commands in a row
                        that drop the link, which then re-locks
watchdog_edges          a period of 0, a kick after the first expiry, the count restarting when
                        ``WDOG_ENABLE`` is set, and ``FAULT_TIME[4]`` kept after a clear and
                        re-armed by it
map_extremes            4 channels at F = 48 with a divider, 1 of 24 and 24 of 24, and
                        ``input_src`` and ``bf_mode`` of 3
i2s_format              codec words at the edges of the sample range and near zero, four frames
                        each, with every push at phase 423 so that each read sees T = 0. Aux is
                        0 up to the start read, and every later aux sample is the word sent 32
                        places before it, whole
watchdog_race           a kick, an ``IRQ_STATUS`` clear and a ``FAULT_CLEAR`` placed one cycle
                        before, in and after the cycle of the expiry or of the bit it sets.
                        The cycle that sets a bit is taken from the first read that shows it,
                        because the specification does not fix it
commit_race             a commit whose verdict falls one cycle before a compute tick, and one
                        whose verdict falls in the tick cycle, timed by the compute bank
port_timing             ``pdm_clk_o`` cycle by cycle against the slot phase, and ``link_tx_o`` low
                        from the reset to the first chip of the frame of slot 0
bin_align_stim          both blocks stimulating, the follower's clock 200 ppm fast or slow, from a
                        gap of about 2,515 cycles (seeds 1 and 2) and from an initial error of
                        2,520 cycles (seeds 3 and 4). Pull-in time against 60 ms, the worst grid
                        error once locked against 40 cycles, ``PHASE_ERROR`` within 6 cycles of
                        the grid error, the follower's state against the model, and no pulse
                        interval below the map's on the leader's grid
bin_align_quiet         the same with the follower muted, aligned within 1 ms
bin_agc_link            linked AGC with an offset of +1,280 or -1,280 cycles and a modem delay of
                        2,560 cycles, with 5 % of the frames lost and 5 % broken in both
                        directions (seeds 3 and 4). Each side's pairing and linked attenuation
                        against the model, slot tick by slot tick. Both sides must pair the same
                        samples where no far frame is missing, be bit-equal in every sample whose
                        far frames arrived good on both sides and at the first and last paired
                        sample, differ in at most one sample per missing frame and by no more
                        than the bound of the AGC's rates
bin_agc_decay           the lock is lost with linking on and the quiet side holds the loud side's
                        attenuation. Every AGC output of both sides against the model's hold,
                        sample by sample, until 20 samples after the hold ends
bin_equal_roles         two leaders, then two followers. Never locked or paired, and
                        ``ROLE_MISMATCH`` set
bin_mailbox             lost frames, inverted chips and cut frames at every byte position of a
                        message. Deliveries, ``LOST``, ``TX_NUM``, ``RX_NUM``, ``BinMailLost``
                        and the mailbox interrupts against the model
bin_link_loss           a cut line. The link reads down within ``DOWN_SLOTS`` + 2 slot ticks, and
                        ``BinState`` and ``BinMismatch`` are logged as the model expects. Modem
                        delays of 1,000 and 2,560 cycles, and 2,553 to 2,555 cycles at 0 ppm,
                        which put the good strobes one cycle before, on and one cycle after the
                        follower's slot ticks (the test prints the phase it expects and the
                        phases it sees)
bin_resets              a soft reset keeps the lock, the count, a pending timed commit and a
                        message in flight. A command push in the first cycle after the soft reset
                        is served and one in its last cycle is refused. A binaural write set up in
                        the first cycle after the block reset is served in one access cycle and
                        one set up in the reset's last cycle in two. The follower keeps its count
                        through a reset of the leader, swaps its commit at S and locks again
bin_timed_commit        a commit slot S agreed through the mailbox, with a fade before S, an S out
                        of range refused, a late check with ``TimedLate`` 0, a cancel with
                        ``TimedCancel``, and the set-up registers read back
bin_relock_commit       the leader is reset while the follower's timed commit waits. The re-lock
                        learns another offset, the follower's frames carry the leader's count of
                        the lined-up slot before the reset and after the re-lock,
                        ``BinCountJump`` carries the change between them, and the commit swaps
                        at the next compute tick with
                        ``TimedLate`` 1. Then ``ENABLE`` is cleared with a commit waiting, which
                        swaps with ``TimedLate`` 2 and no ``BinState``
bin_leader_reset_16     the leader is reset in its slot of count 400, its new grid 3 cycles after the
                        old one, and its first six frames after the reset are lost, so the follower
                        stays within the lock window with ``DOWN_SLOTS`` 15. The shared count moves
                        by a multiple of 16, so only the whole count shows the change. The follower
                        must fall to up, lock again with the leader's count and log the
                        ``BinCountJump`` and ``BinState`` events of the model. Seed 2 resets in the
                        slot of count 405, which ``count_low`` already catches
bin_disabled_alone      with the link disabled, each block gives exactly the frames it gives alone,
                        with every slot 2,560 cycles long
bin_aux_resampler       a codec 300 ppm off, for 0.4 s (more than two slip periods of a two-entry
                        buffer) and for 3 s, all in the long list. No ``I2sSlip``, and the aux
                        tone against -70 dB
======================  ===========================================================================

Latency is measured from the microphones, as the requirements define it. The filters
of every channel are reduced to one linear-phase pair, taps 63 and 64 at one half (only
taps 0 to 63 are loaded), a low-pass with unit gain at DC and exactly the band-pass group
delay of 63.5 samples of its stream. The envelope smoother is nearly open
(``env_alpha`` = 65,535) and the AGC and noise reduction are at unity. A step of 0.3 of full
scale is applied to both microphones, and each electrode's first pulse at or above the
level of half the step is timed. The window is placed so that half the step falls exactly
halfway between two levels, and the level rounds half up, so that pulse is the first one
computed from samples past half the step. The latency of a channel is the time from the
onset to that pulse less the group delays, which are computed from the specified taps, not
from the RTL:

========================================  ===================================================
Filter                                    Group delay
========================================  ===================================================
Testbench microphone (second-order        one PDM period, 20 cycles (signal transfer
modulator)                                0.25 / (1 - 1.25 z^-1 + 0.5 z^-2))
CIC, fourth order, rate 32                4 x 31 / 2 = 62 bits, 1,240 cycles
``DecHb1``, 19 taps at 96 kHz             9 samples, 5,760 cycles
``DecHb2``, 63 taps at 48 kHz             31 samples, 39,680 cycles
``TreeHb``, 47 taps (12 kHz stream)       23 samples, and 69 for the 6 kHz stream
Band-pass, 128 taps                       63.5 samples times the stride (1, 2 or 4)
========================================  ===================================================

The half-band tables are read from ``blw_coef_pkg`` when the test starts, checked for
symmetry, and their delay is taken as their centre of mass. The CIC's registered
integrators pass a bit to the last stage three bits later, and the sample's last dump
waits for it. That is a pipeline delay, not part of the filter's symmetric response, so
it is counted in D.

The worst onset is just after the last PDM bit of the newest sample of a pass, because
the step then waits for the next pass. The test finds it from the ports. It aims two
onsets at random phases of the frame, then two at 80 cycles either side of phase L of the
slot before a list's first frame, and bisects between them until the onset at which the
answer moves to the next list is known within 20 cycles. A side on which the answer does
not land in the list expected is moved out to 320 and then 1,280 cycles before the
bisection starts. The latest onset that still made the list gives D, the time from the
effective onset to the list's first frame, and the earliest one that missed it gives the
worst case. For the divider-8 channel the onsets are aimed at a list in which that
channel is a candidate. The testbench microphone computes a bit at the PDM clock edge,
and the front end takes it 8 cycles later, so D measured this way is about 8 cycles above
the 2,309 cycles of the Timebase section of the specification.

Before each onset every electrode that the entry times must have pulsed below the
threshold since the previous step faded, and after it each level must settle within two
steps of the chain model's level for the whole step, so that the threshold really sits
at half the step. An onset is held until the slowest of those channels has settled, so
each stream of ``multirate_latency`` times only its own channels and waits for no longer
delay than its own.

Acoustic tests
~~~~~~~~~~~~~~

The acoustic tests (``tests_acoustic.cpp``, and the two follower tests in
``tests_binaural.cpp``) commit the electric test map with the acoustic fields written
into its image. Unless a test says otherwise the bands have 0 dB of gain and no
compression, the crossovers sit at 400, 1,000 and 2,500 Hz, the MPO is at its ceiling
and the volume at unity. Tests where the level plays no part play at a quarter of full
volume, which ramps up in 64 samples instead of 256. Every test that plays checks that
the receiver never goes above the MPO, and the harness compares every receiver sample,
every cancelled microphone sample and ``rcv_en_o`` and ``rcv_pdm_o`` in every cycle with
the bit-true model until a test plants a cause the model cannot see. Expected levels come
from the double-precision model of the chain in ``dv/model`` (``AcChainDouble``), with
the interpolator's and decimator's magnitudes from their coefficients. A second chain,
written in the test from :doc:`units/acoustic`, must agree with it within 0.1 dB.

======================  ===========================================================================
Test                    What it does and measures
======================  ===========================================================================
ac_selftest             the paths' peaks and spacing, the 24 kHz forms against the 96 kHz ones,
                        the receiver model, the loop and the noise analysis, without the design
ac_off                  the acoustic registers after reset and their fields, and the receiver off
                        while stimulating with the path off
ac_latency              a 1 kHz tone starting at the microphones, no alignment delay: the time to
                        half the receiver's final amplitude and the phase delay, each within 4 ms
ac_band_gain            -75 dBFS in bands 0 and 2 and -5 dBFS in bands 1 and 3 (``+points=full``:
                        every band at eight levels from -75 to -5 dBFS), from quiet to loud, at
                        half volume, bands with different gains and 2:1 compression above
                        -30 dBFS, each within 0.5 dB of the model
ac_noise                a -6 dBFS tone at the microphones played at -7.4 dBFS, because the clamp at
                        the MPO ceiling sits at -6.53 dBFS: in-band noise and distortion to 10 kHz
                        at least 90 dB below full scale
ac_mpo_overdrive        every band at its largest gain, a tone in each band and then noise 20 dB
                        above the level that reaches the MPO: the receiver reaches the clamp and
                        never the MPO, with no fault
ac_stable               one path (``+fit``), a forward gain 6 dB above the path's peak
                        (``+above_db``, 10 dB in the CI list): the loop howls with no fitted path
                        and no adaptation (the limiter engages or the last 5 ms reach 10 dB above
                        the forward gain alone), and from the fitted start with the canceller
                        adapting it stays within 3 dB of the forward gain alone
ac_fit_measure          (long list) the cancellers adapt from zero taps for 100 ms on white noise in a
                        stable loop, their taps are read back through ``AFC_TAP_DATA`` and must lie
                        within -10 dB (misalignment) of the computed fitted path
ac_fault_mpo            the receiver sample forced to full scale for one sample by the probe,
                        because the clamp and the comparator leave no way from the ports, with
                        assertions off in the forced sample's cycle
ac_fault_overload       the MPO raised to 65,535 in the compute bank (CRC signed anew) and the
                        receiver sample forced to 0.9 of full scale by the probe, because loud
                        noise with the raised MPO gave a single overload in 20 ms
ac_overload_soft_reset  the forced overloads of ``ac_fault_overload`` until the receiver mutes, a
                        soft reset, the fault cleared and a second burst once the receiver plays
                        again. ``AC_COUNTS`` must be kept, and the ``AcOverload`` arguments of
                        each burst run on from the count before it to the count read after it,
                        with every ``FaultAcOverload`` carrying the argument of the overload in
                        its slot
ac_guard_soft_reset     6 channels, F = 8, tap bound 1 and 1.5 kHz tones at 0.3 and 0.25 of full
                        scale, so both cancellers make a guard reset in every slot. Reading
                        ``AC_COUNTS`` back to back finds the phase of each canceller's strobe, and
                        soft resets are written with their access cycle swept from 4 cycles before
                        each strobe to 2 after it (``+margin`` widens the sweep). After each reset
                        the guard resets come back, and every one that ``AC_COUNTS`` counts must be
                        logged as ``AcGuardReset`` or counted in ``DROPPED``, with the ``AC_FAULT``
                        bits matching the fault records. The model counts a guard reset when its
                        canceller sequence starts, so its acoustic predictions are turned off
                        before the first read. ``+strobe=path`` (seed 2) marks the rear fitted path
                        bad with a double-bit error and sweeps the reset across the failed load of
                        an ``AFC_RESTART`` instead, where ``AC_FAULT.PATH`` must come with a
                        ``FaultAcPath`` record or a count in ``DROPPED``
ac_strobe_soft_reset    a registered strobe in the first cycle of a soft reset, one kind per entry
                        (``+kind``): a single overload, an overload that is a fault, an MPO excess
                        and an alignment RAM double error. The causes are those of
                        ``ac_fault_overload``, ``ac_fault_mpo`` and ``ac_fault_align_ram``, the last
                        with a delay of one sample so that only one read finds a flipped word. For
                        the receiver we copy the model's receiver once ``rcv_pdm_o`` and
                        ``rcv_en_o`` have followed it for three slots, and run the copy ahead on
                        the forced samples to find the overload strobe (phase 1) or the rise enable
                        of the first excess (strobe 5 cycles later). The alignment strobe is placed
                        4 cycles after the sample's ``beam.valid``. The ``SOFT_RESET`` access cycle
                        is swept over five cycles around the one before the strobe, one soft reset
                        each, with the log read empty before and after. Every count of
                        ``AC_COUNTS`` and every new ``AC_FAULT`` bit must have its record or a count
                        in ``DROPPED``, the ``AcOverload`` arguments must rise one count per
                        overload, the ``FaultAcMpo`` argument must be the model's magnitude and the
                        ``FaultAcRam`` argument the address read (the pointer counts receiver
                        samples since the reset), and classes 0 to 4 of ``FAULT_STATUS`` and
                        ``FAULT_TIME`` must stay clear. The outcome must turn from no strobe to a
                        strobe within the sweep, which shows that one reset met the strobe in its
                        first cycle
ac_fault_align_ram      double-bit errors in every word of the alignment RAM, with a delay of 48
                        samples so that reads reach back to them, and no further fault once every
                        word read has been written after the flips
ac_fitted_path          review finding 36: a double-bit error in a fitted-path word found by the
                        scrubber, its rewrite while running, a restart, then a restart that needs
                        the broken path
ac_electric_faults      a history RAM fault and coil-off mute stimulation, and the receiver plays on
ac_both_mute            a map CRC fault and the second watchdog expiry mute both outputs
ac_mute_loop            review finding 32: the telephone path 10 dB above its canceller-off gain,
                        then a host mute; the beamformer output and the electrode levels must not
                        grow
ac_mpo_swap             review finding 34: a swap from -10 to -12 dBFS in loud sound, no fault, and
                        the new clamp level reached
ac_resets               block reset and soft reset in mid-traffic, each with an access in the first
                        cycle after it, the registers they keep and the receiver's return
ac_follower_noise       (long list) review finding 33: the noise target on a follower tracking
                        200 ppm, with slots of other than 2,560 cycles counted while it is measured
ac_follower_step        review finding 35: link up 1,000 cycles off with the coil off
                        and the receiver playing, run for 1,640 slots: no ``BinStep``, no slot
                        above 2,563 cycles, aligned within one link bit, and no millisecond in
                        which the tone leaves a residual above -40 dB
======================  ===========================================================================

Each acoustic fault must lower ``rcv_en_o`` at the sample tick that ends the slot its
fault record is dated in, set its ``AC_FAULT`` bit and ``IRQ_STATUS.AC_FAULT``, and leave
stimulation running with no ``mute_o`` and no electric fault. A test that plants such a
fault reads the event log empty first. The noise analysis takes
2,048 samples at 96 kHz (8,192 in the long list) through a seven-term Blackman-Harris
window and sums the bins from 20 Hz to 10 kHz, except the 17 bins around the tone and the
lowest 8. Levels are given against a full-scale sine.

Test plan
---------

This plan lists each feature of :doc:`interface` and of the requirements with the
top-level tests that exercise it and check the result. A test only counts for a
feature when it compares the result with the specification, the reference model or the
chain model, so a test that merely runs a mode is not named. The reference model scores
every forward frame bit for bit, the event log records that a test reads and ``irq_o``
in every test, and the implant checks and the audio comparison run in every test as
well. A feature that only shows on the link is therefore checked wherever a map uses it,
and the tables name the tests that set it up on purpose.

Units of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Input front end                     audio_modes, mic_health,    samples against the audio model,
                                    i2s, i2s_first_word,        decimators against the chain
                                    i2s_format, accuracy tests
Beamformer                          bf_modes, bf_divergence,    samples bit for bit, rejection against
                                    mic_stuck_adaptive,         the chain
                                    audio_modes
Front-end AGC                       audio_modes                 samples bit for bit
Multirate filterbank                accuracy tests,             results against the model, envelopes
                                    multirate_latency, every    against the chain
                                    test
Envelope and log                    every test, accuracy tests  envelopes against the model and the
                                                                chain
Noise reduction                     noise_reduction             gains against the formulas and the model
Channel selector                    cis_basic, nofm_basic,      candidates, the n largest, ties,
                                    map_extremes, random        disables
Loudness map                        cis_basic, accuracy_bound,  levels against the chain, the comparator
                                    noise_reduction,
                                    loudness_mismatch
Stimulation scheduler               rate_24k, random,           non-overlap, rates, issue checks,
                                    status_events, late_pass    overrun
Forward link framer                 every test, faults,         format, CRC, final check
                                    disable_race
Telemetry and supervisor            link_lock, link_relock,     reports, coil-off, mute, re-lock,
                                    link_timeout, coil_off,     retries
                                    command_queue, impedance
Map and control                     map_swap, checker_reject,   registers, checker, swap, scrubbing,
                                    apb_errors, status_events,  watchdog, log, interrupt
                                    reset_state, scrubber,
                                    watchdog, event_log
==================================  ==========================  ========================================

Resets
~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Outputs during the block reset      every test (boot)           all six outputs at their reset values
Block reset in mid-traffic          resets                      no map, RUN 0, no STIM frame until a new
                                                                commit
First access after the block reset  every test (boot), resets   ID read in the first cycle, no wait
                                                                state
Transfer meeting the block reset    reset_state                 read started in the reset and read whose
                                                                access phase it cuts, PREADY low,
                                                                completion one cycle after the first
                                                                access cycle
Registers after the block reset     reset_state                 all 308 readable words against the
                                                                register map
RAM clearing after the block reset  every test (boot),          INIT_BUSY and COEF_DATA in the last
                                    reset_state, reset_edges    clearing cycle and the next, zero
                                                                contents
Soft reset in mid-traffic           resets, reset_state,        map and coefficients kept, relock,
                                    midpass_no_overrun,         stimulation back, no ListOverrun,
                                    cmd_after_soft_reset        numbers from 0
Soft reset length and next access   reset_state                 SOFT_RESET reads 1 for exactly 16
                                                                cycles, accesses served from the next
                                                                cycle
State kept by the soft reset        reset_state                 control registers, log, sticky fault and
                                                                FAULT_TIME, impedance, stream selects,
                                                                map, counters running on
Ports during the soft reset         reset_state, reset_edges    pdm_clk_o and link_tx_o low, CMD_PUSH
                                                                and COEF_DATA refused in its last cycle
Ports after the soft reset          reset_edges, reset_state    CMD_PUSH served in the first cycle,
                                                                COEF_DATA refused until the 1,024-cycle
                                                                clearing ends, then served
Events held at a soft reset         soft_reset_events           logged after the reset or counted, fault
                                                                bit and FAULT_TIME set
Soft reset at a link loss           link_lost_soft_reset        one LinkLost with the slot of the loss,
                                                                FAULT_TIME, mute and re-lock
Scrub read aborted by a soft reset  scrub_soft_reset            request dropped while its responder is
                                                                in reset, word read again
==================================  ==========================  ========================================

Host port and registers
~~~~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Response and access cycles          host_back_to_back,          PSLVERR and cycle count of every access
                                    host_register_classes,      against the model, no idle cycle
                                    host_read_after_write,
                                    host_reset_access
Read back of every register class   host_register_classes       known fields against the model, both
                                                                map banks, coefficient RAM
Read in the cycle after a write     host_read_after_write       every kind of write
Access right after a reset          host_reset_access           soft reset in mid-traffic, each block
                                                                reset
Errors 1, 2, 3, 7, 9, 10, 11, 13    apb_errors                  PSLVERR, read data 0, nothing changed or
                                                                popped
Error cases 4 and 6                 map_swap, apb_errors        wrong commit key and busy staging bank
                                                                refused
Error case 5                        watchdog                    wrong kick key refused
Error cases 8, 12 and 14            boot, reset_state,          clearing and datapath reset, full queue
                                    command_queue
Write-only and unlisted bits        apb_errors                  reads of 0 without an error, bits
                                                                ignored
Read value from the setup cycle     reset_state                 SOFT_RESET and the clearing timed by it
Check time of 649 cycles            every commit                CHECK_BUSY reads against the model
COEF_ADDR and COEF_DATA             cis_basic and every         read back, 4,095 held, 1,536 refused,
                                    coefficient load,           increment only on success
                                    apb_errors
SECDED on host reads                apb_errors                  one flipped bit corrected, two returned
                                                                raw with the RAM fault
COEF_DATA wait states               apb_errors                  a few cycles when idle, to the end of a
                                                                running pass
CTRL.RUN and HOST_MUTE              every test, commands,       mute within one slot (model),
                                    status_events               RELEASE_ARMED, MUTED, no fault logged
STATUS fields                       boot, boot_commit_run,      every bit against its cause
                                    ded_swap, commands,
                                    status_events
IRQ_STATUS, IRQ_ENABLE, irq_o       status_events, watchdog,    each cause, W1C, EVENT as a level, irq_o
                                    link_timeout, apb_errors    per enable
Fault status, clear and time        faults, loudness_mismatch,  sticky bits, link bit, timestamps
                                    watchdog_edges,             against the log, re-arm
                                    link_timeout
MAP_STATUS                          map_swap, checker_rules,    verdict, reason, index, banks, pending
                                    checker_reject,
                                    status_events
ELEC_DISABLE                        map_swap, random,           no pulse from the next slot,
                                    status_events,              PulseDropped
                                    disable_race
ELEC_AUTO_DISABLE, IMPEDANCE        impedance, commands         report values, auto disable, W1C
WDOG_LOAD, WDOG_KICK                watchdog, watchdog_edges    period, load 0, kick, enable restart
TIMESTAMP, FRAME_COUNT              reset_state, late_pass      one step per slot and per frame, run on
                                                                through the soft reset
STREAM_SEL0, STREAM_SEL1            multirate_latency,          streams in use, refused writes
                                    accuracy tests, apb_errors
Event log registers                 event_log, event_burst,     level, drops, time, pop, reserved fault
                                    event_stall,                entries
                                    event_frontend_burst
LINK_STATUS                         link_lock, bt_glitch,       state, LAST_SEQ, VALID_FRAMES
                                    status_events, link_relock
CMD_PUSH, CMD_STATUS                commands, command_queue,    level, waiting, done, failed, LAST_SEQ
                                    status_events
SCRUB_CTRL, SCRUB_STATUS            scrubber                    interval, sweeps, corrections
MAP_STAGING, MAP_ACTIVE             map_swap, boot_commit_run,  image, refused writes, bank after a swap
                                    status_events, reset_state
==================================  ==========================  ========================================

Events
~~~~~~

Every event code is read from the log with its argument in the tests below.

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
MapAccepted, MapRejected            map_swap, checker_reject    reason and index, RejBusy
SwapCompute, SwapPlayout            map_swap, ded_swap          once per swap, new bank
Audio events 0x10 to 0x13           audio_modes, mic_health,    code, argument and time against the
                                    mic_stuck_adaptive, i2s,    audio model
                                    bf_divergence,
                                    event_frontend_burst
PulseDropped                        status_events,              checks 2 and 3 with the electrode
                                    disable_race
ListOverrun, ListPoisoned           late_pass, long_overrun,    FRAME_COUNT argument, idle frames, one
                                    ded_swap                    per late list
LinkLost, LinkLocked                link_timeout, link_relock,  one per change
                                    command_queue, link_lock
CmdDone, CmdFailed                  cmd_retry_ack,              sequence and opcode
                                    status_events,
                                    command_queue,
                                    link_timeout
BtCrcError                          event_stall, link_relock    one per corrupted frame or counted
ImpDisable                          impedance                   electrode
RamCorrected, ScrubCorrected        faults, event_burst,        RAM and address
                                    scrubber
WatchdogFirst                       watchdog, watchdog_edges    time against the period
Fault records 0x80 to 0x84          faults, ded_swap,           class, argument, FAULT_TIME
                                    scrubber, apb_errors,
                                    loudness_mismatch,
                                    watchdog
==================================  ==========================  ========================================

Faults, mute and release
~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Double-bit RAM error                faults, ded_swap,           mute within one slot, record, found by
                                    scrubber, apb_errors,       every reader
                                    event_log
Map CRC failure                     faults, midpass_no_overrun  mute within one slot of a sweep, record
Loudness comparator                 loudness_mismatch           mute within one slot, record naming the
                                                                channel
Framer check                        faults                      IDLE frame, mute, record with electrode
                                                                and level
Watchdog fault                      watchdog, watchdog_edges    second expiry, mute
Link loss                           coil_off, link_timeout      mute within one slot of the loss,
                                                                FAULT_STATUS bit 5
Single-bit errors                   faults, scrubber,           link unchanged against a reference run
                                    apb_errors
Release after a clear               faults, ded_swap,           first list computed after the clear
                                    loudness_mismatch
Release at a boundary               every test                  fall of mute_o in the model's cycle
==================================  ==========================  ========================================

Map fields and modes
~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
strategy                            cis_basic, nofm_basic,      frames bit for bit, scoreboard selection
                                    random
4 to 24 channels                    map_extremes,               4 and 24 channels, every pulse per list
                                    latency_onset, random
n from 1 to m                       map_extremes, nofm_basic,   1 of 24 on the loudest channel, 24 of
                                    latency_onset, random       24, ties
frame_slots 6 to 48                 rate_24k, latency_onset,    list length, first_slot
                                    map_extremes, scrubber,
                                    random
div_code, div_phase                 random, latency_onset,      candidates per list (model), divider-8
                                    map_extremes                latency
phase_width, phase_gap              random, map_swap, rate_24k  STIM fields bit for bit, non-overlap
order                               map_swap, status_events,    slot of every channel
                                    random
input_src 0 to 3                    audio_modes, aux_tone,      samples against the audio model, 3 as
                                    i2s, map_extremes           the microphones
I2S word format                     i2s_first_word, i2s_format  first word after a start, whole words
bf_mode 0 to 3                      bf_modes, audio_modes,      samples against the model, rejection
                                    map_extremes                against the chain
AGC fields                          audio_modes                 samples against the audio model
env_alpha                           every test, latency_onset   envelopes against the model
Noise-reduction fields              noise_reduction             every gain against the specified
                                                                formulas
gain_offset                         noise_reduction             every level against the loudness
                                                                function
Window and loudness table           cis_basic, accuracy_bound,  levels against the chain and the
                                    noise_reduction             formulas
Microphone monitor fields           mic_health,                 flags and fallback against the model
                                    mic_stuck_adaptive,
                                    mic_saturated, audio_modes
Beamformer fields                   bf_modes, bf_divergence,    samples and guard resets against the
                                    audio_modes                 model
bt_timeout                          link_timeout, link_relock   12, 0, 40 and no map, timed from the
                                                                last valid frame
cmd_timeout, cmd_retries            commands, cmd_retry_ack,    retry time and count
                                    p_equals_f_commands,
                                    command_queue
imp_low, imp_high                   impedance, status_events    auto disable only below and above, both
                                                                edges
T, C, charge and rate limits        every test, random,         implant checks, tight charge limits
                                    checker_reject,
                                    checker_rules
Electrode enable                    swap_raise_c,               new electrode plays, disabled one
                                    checker_reject              refused
agg_rate_limit, min_interval        checker_reject,             rules 10 and 11, drops at a swap,
                                    status_events, every test   implant checks
Map CRC                             checker_reject, faults      a bad image never plays
Reserved bits of the image          checker_reject              covered by the CRC, stored, no effect on
                                                                the link
Checker rules 1 to 16               checker_reject              reason, index and priority
Checker rules 17 and 18             checker_rules               both edges against the model
==================================  ==========================  ========================================

Forward link and supervisor
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Frame format and slot grid          every test                  implant checks, model fields
PDM clock and first frame           port_timing                 pdm_clk_o phases, line low until phase 9
                                                                of slot 0
Back-telemetry reception            bt_glitch, event_stall,     glitches, CRC errors, VALID_FRAMES
                                    link_relock
Lock after reset                    link_lock, relock_period,   RELOCK after 36 slots and every 36,
                                    link_relock                 relocking at the ack, locked four frames
                                                                later
Commands while the link is lost     link_relock                 queued, RELOCK not delayed, sent in
                                                                order after the lock
Implant reports not locked          link_timeout                lost at the decision of that status
                                                                frame
Command queue                       commands, command_queue,    waiting at P = F, order, full queue
                                    status_events
Retry and failure                   commands, cmd_retry_ack,    same number, timeout from transmission
                                    p_equals_f_commands
Ack pending at a loss               link_timeout                no retry after the re-lock, CmdFailed
Command due at the tick of a loss   cmd_at_link_loss            no host command in the slot of a loss
                                                                at its tick, one execution after the
                                                                re-lock with a new number; a loss one
                                                                cycle after the tick fails the command
Ack while the retry waits           cmd_late_ack                CmdDone, no retry frame, the next
                                                                command with the next number
15 failures in a row                command_queue               loss and re-lock at the 15th
Sequence after a reset              cmd_after_soft_reset        implant executes the reused number
Impedance reports                   commands, impedance         IMPEDANCE fields and IMP_REPORT
==================================  ==========================  ========================================

Targets, invariants and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Accuracy                            accuracy tests, cis_basic,  0.5 dB envelopes, one-step levels
                                    accuracy_bound,
                                    chain_model
Latency                             latency_onset,              2F from the microphones, D
                                    multirate_latency
Recovery on link loss               coil_off, link_timeout      2 ms to mute, 20 ms to stimulation
Recovery on internal faults         faults, ded_swap,           no change, or mute within one slot
                                    loudness_mismatch
Timing, overlaps and rates          rate_24k, random, every     grid, 24,000 pulses per second, zero
                                    test                        violations
C level and charge limit            every test                  implant checks on every STIM frame
Map whole, at a boundary, checked   map_swap, swap_raise_c,     one map per playing frame, swap cycle in
                                    checker_reject              the model
Swap and disable in one frame       map_swap                    no pulse to the disabled electrode
Microphone stuck during adaptation  mic_stuck_adaptive          flag time, fallback, taps cleared
Coil-off with pulses queued         coil_off                    mute and resumption
n equal to m with tied envelopes    nofm_basic                  ties to the lower electrodes
Double-bit error during a swap      ded_swap                    swap completes, list poisoned, mute
==================================  ==========================  ========================================

Requests that meet
~~~~~~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Staging write against a swap        map_swap, status_events     refused in the boundary cycle, done in
                                                                the next
Commit while a check or swap runs   map_swap                    RejBusy, swap goes on
Disable against a pulse at issue    disable_race                drop, IDLE or STIM by the cycle
Several event sources, full log     event_burst,                every event logged or counted
                                    event_frontend_burst,
                                    event_stall, event_log
Command queue against a re-lock     link_timeout, link_relock,  pending command fails, queued ones wait
                                    cmd_at_link_loss
Fault against its clear             watchdog_race               bit and FAULT_TIME around the setting
                                                                cycle
Interrupt cause against a clear     watchdog_race               bit stays set in the same cycle
Kick against an expiry              watchdog_race               no expiry and a full period after a kick
                                                                in that cycle
Commit against a compute tick       commit_race                 verdict in the tick cycle waits for the
                                                                next tick
==================================  ==========================  ========================================

Binaural link
~~~~~~~~~~~~~

==================================  ==========================  ========================================
Feature                             Tests                       Checked
==================================  ==========================  ========================================
Follower pull-in and tracking       bin_align_stim,             pull-in time, grid error once locked,
                                    bin_align_quiet             PHASE_ERROR, state against the model
Pulse interval on the leader's      bin_align_stim              no interval below the map's minimum
grid
Roles                               bin_equal_roles             never locked or paired, ROLE_MISMATCH
Linked AGC                          bin_agc_link                pairing and value per side against the
                                                                model, equal on both sides, lost and
                                                                broken frames
Hold after the pairing ends         bin_agc_decay               every AGC output against the model
Mailbox                             bin_mailbox                 deliveries, LOST, TX_NUM, RX_NUM,
                                                                BinMailLost against the model
Link loss                           bin_link_loss               down within DOWN_SLOTS + 2 slot ticks,
                                                                BinState against the model
Strobe on a slot tick               bin_link_loss (seeds 3 to   strobes one cycle before, on and after
                                    5)                          the tick, down tick against the model
Resets                              bin_resets                  lock, count, commit and message kept,
                                                                access in the first cycle after each
                                                                reset, relock
Timed commit                        bin_timed_commit            agreed S, fade, range, late check,
                                                                cancel, TimedLate 0, TimedCancel
Re-lock against a pending commit    bin_relock_commit           BinCountJump, TimedLate 1 and 2, LATE
Leader reset inside the lock        bin_leader_reset_16         fall to up on the whole count, re-lock,
window                                                          BinCountJump and BinState against the
                                                                model, shared count against the
                                                                leader's TIMESTAMP
Link disabled                       bin_disabled_alone          frames equal to the block alone
Both blocks against their own       every two-block test        forward and binaural frames, mute,
reference models                                                host port, grid, AGC pairing
Aux resampler                       bin_aux_resampler           no I2sSlip, tone error against -70 dB
==================================  ==========================  ========================================

Not checked at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These features have no top-level test that checks them, for the reason given:

* A host write against the scrubber's write-back of the same word, and a scrub read
  against a tree write of the same history word. The RAM accesses do not show at the
  ports, so only the filterbank and RAM testbenches check them.
* A soft reset written while a coefficient access is in progress. The host port has one
  master and a held ``COEF_DATA`` access occupies it, so no second write can meet it.
* A cause of ``ELEC_AUTO_DISABLE`` against its clear. The cycle in which an impedance
  report sets the bit cannot be placed to the cycle from the ports.
* ``PulseDropped`` checks 1, 4 and 5. A list holds distinct electrodes and at most P
  entries, and the playout side switches at the first boundary of a new map, so no test
  has found a way to reach them from the ports.
* Impedance reports for electrodes 24 and above, and a relock ack with another number.
  The implant model never sends them.
* The saturation of ``VALID_FRAMES``, ``DROPPED`` and ``CORRECTED``, and the wrap of
  ``TIMESTAMP``, ``FRAME_COUNT`` and ``SWEEPS``, which need far longer runs than the list
  allows.
* Audio inputs and back-telemetry chips ignored during the 16 cycles of a soft reset.
* A status frame with the locked bit 0 whose valid strobe falls in the cycle of a slot
  tick. The strobe comes 111 cycles after a sample enable, so at a slot phase of 1 mod 10,
  and a tick is at phase 0 while every slot lasts 2,560 cycles. ``cmd_at_link_loss``
  places the strobe one cycle after the tick (seed 2) and nine cycles before it (seed 4)
  instead.
* ``ImpDisable`` only with a map in use and only for a new bit. The implant model
  reports only on electrodes that were stimulated, so a report never comes without a
  map or for an electrode that is already disabled.

Two of these tests found faults in the RTL, which are corrected. ``disable_race`` saw
the framer's bound checker assert that no STIM frame starts for an electrode disabled by
then, which a write landing after the framer's own check makes legal, and
``relock_period`` measured 37 slots between RELOCK frames, where :doc:`interface` gives 36.

Two more found faults in the reference model, which are corrected as well. In
``command_queue`` it did not drop the link after 15 failed host commands in a row, and in
``watchdog_race`` it counted the expiry that a kick in the same cycle cancels.

Cover points
------------

Each cover point is reached by construction in the test named beside it. The harness
prints ``COVER`` lines at the end of every test for the points it can count from the
link (frames by strategy, P = F, dividers, swaps between frames, pulses dropped for the
minimum interval, muted frames with pulses, RELOCK and host commands, retries, corrupted
back frames, cut frames and mute edges). The others are counted by the test's own checks.

==========================================================  ===================================
Cover point                                                 Test
==========================================================  ===================================
APB access in the first cycle after the block reset         boot_commit_run, resets
APB access right after the soft reset ends                  resets
Coefficient access right after the RAM clearing             every test (boot)
CIS and n-of-m, n = m with tied envelopes, n below m        cis_basic, nofm_basic, random
F = 6 with P = F, F = 24 with P = F, F up to 48             rate_24k, latency_onset, random
Dividers 2, 4 and 8 with phases                             random, latency_onset (8)
Map swap while playing, and with a disable in one frame     map_swap, random
Staging write and commit refused while busy                 map_swap
Mute and release after a fault and an early clear           faults
Coil-off with pulses queued, relock and resume              coil_off
Command waiting at P = F, retry, failure                    commands
Retried command then acknowledged                           cmd_retry_ack
Back-telemetry CRC errors                                   random (odd seeds), event_log
Single-bit and double-bit RAM errors                        faults, event_log
Map bank bit flip, raised C, framer check failure alone     faults
Front microphone excluded by the mismatch rule              mic_health
I2S resampler repeat and drop (fill outside 17 to 46)       event_frontend_burst
Watchdog first expiry and watchdog fault                    watchdog
Full event log, fault record in the reserved entries        event_log
Impedance auto-disable and its clear                        impedance
Channels on the 12 kHz and 6 kHz streams                    multirate_latency
Swap raising C and enabling an electrode at P = F           swap_raise_c
Late pass, soft reset and fault mute in mid-pass            late_pass, midpass_no_overrun
Command after a soft reset with a reused number             cmd_after_soft_reset
Retry timed from transmission after a long wait             p_equals_f_commands
Checker rules 17 and 18 at their edges                      checker_rules
==========================================================  ===================================

Binaural cover points
~~~~~~~~~~~~~~~~~~~~~

The points of the binaural link are cover properties in modules bound to the unit they
watch, so that a unit testbench reaches them as well as the top-level tests:
``blw_cover_bin`` in ``blw_bin_link``, ``blw_cover_timed`` in ``blw_timed_commit``,
``blw_cover_agc`` in ``blw_agc`` and ``blw_cover_resamp`` in ``blw_i2s_resamp``. The
follower's grid moves are seen on the timebase's slot phase, where each leaves its own
mark. Only a step holds phase 2,559, only pull-in holds phase 140 (tracking adds its one
cycle at phase 100), and a shortened slot skips phase 120. The resampler's rate point
times a run of codec words of at least 131,072 cycles (52 words at the slot period, 1,024
at the 128 cycles of the resampler testbench), so 100 ppm is at least 13 cycles there and
the timing of one push cannot fake it.

===========================================================  ==========================  ===============================
Cover point                                                  Property                    Tests that reach it
===========================================================  ==========================  ===============================
Link up from down                                            ``cov_bin_up``              bin_align_stim, bin_mailbox, others
Link locked from up                                          ``cov_bin_locked``          bin_align_stim, bin_mailbox, others
Lock lost while enabled                                      ``cov_bin_lock_lost``       bin_link_loss, bin_mailbox
``ROLE_MISMATCH`` rises                                      ``cov_bin_role_mismatch``   bin_equal_roles
Follower step (phase 2,559 held while muted)                 ``cov_bin_step``            bin_align_quiet, bin_mailbox
Pull-in (phase 140 held while stimulating)                   ``cov_bin_pull_in``         bin_align_stim
Tracking by a skipped phase 120                              ``cov_bin_track_skip``      bin_align_stim (seed 4)
Good or bad strobe in the cycle of a slot tick               ``cov_bin_strobe_on_tick``  bin_equal_roles
``COUNT_VALID`` learned on a follower                        ``cov_bin_count_learned``   bin_align_stim, bin_mailbox, others
Shared count jump                                            ``cov_bin_count_jump``      bin_resets
Paired AGC sample (state 3 on both frames)                   ``cov_bin_agc_paired``      bin_agc_link
Hold after the pairing runs out with ``agc_link`` set        ``cov_agc_hold_end``        agc unit testbench
Mailbox message sent                                         ``cov_bin_mail_sent``       bin_mailbox
Mailbox message delivered                                    ``cov_bin_mail_delivered``  bin_mailbox
Lost mailbox messages counted                                ``cov_bin_mail_lost``       bin_mailbox
Timed commit swaps at S                                      ``cov_timed_at_slot``       bin_timed_commit
Late timed commit                                            ``cov_timed_late``          bin_timed_commit
Timed commit cancelled                                       ``cov_timed_cancel``        bin_timed_commit
Resampler start                                              ``cov_resamp_start``        every binaural test
Slip-free run of codec words over 100 ppm off the read rate  ``cov_resamp_off_rate``     I2S unit testbenches
===========================================================  ==========================  ===============================

The binaural unit testbench reaches every point of ``blw_cover_bin`` as well. The AGC
hold that runs out is reached only by the AGC unit testbench, and the slip-free rate point
only by the I2S unit testbenches, because no top-level test of the regular list runs the
codec off its nominal rate. ``bin_agc_link`` reaches the paired sample too, but the report
counts no run that failed.

Acoustic cover points
~~~~~~~~~~~~~~~~~~~~~

The points of the acoustic units are cover properties in the checkers bound to
``blw_ac_path``, ``blw_rcv_out`` and ``blw_afc``, so the unit testbenches reach them,
and the five points of the control side (``cov_ctrl_*``) are in the top's cover checker.
In the run of ``make coverage`` on the present tree every one was reached except
``cov_ctrl_receiver_pull_in``, because its test, ``ac_follower_step``, was then in the
long list. On its own coverage build that test reaches the point 1,193 times on the
follower, and it now runs in the CI list. The table names the testbench meant to reach
each point.

==================================================  =============================  ============
Cover point                                         Property                       Meant for
==================================================  =============================  ============
Receiver sample at the MPO clamp level              ``cov_ac_clamp_hit``           ac_path unit
Receiver sample while the limiter reduces the gain  ``cov_ac_limiting``            ac_path unit
Unmute or volume ramp reaches its target            ``cov_ac_ramp_end``            ac_path unit
Mute after the sample's volume step zeroes it       ``cov_ac_mute_in_path``        ac_path unit
Receiver sample with the frequency shift on         ``cov_ac_shift_on``            ac_path unit
Corrected single error in the alignment RAM         ``cov_ac_ram_single``          ac_path unit
Double error in the alignment RAM                   ``cov_ac_ram_double``          ac_path unit
Beam sample in the first cycle after the reset      ``cov_ac_sample_after_reset``  ac_path unit
MPO comparator excess                               ``cov_rcv_fault_mpo``          rcv_out unit
Modulator overload repeated within the window       ``cov_rcv_fault_overload``     rcv_out unit
Modulator overload that is not a fault              ``cov_rcv_overload_alone``     rcv_out unit
Comparator bound held above the MPO after a swap    ``cov_rcv_mpo_held``           rcv_out unit
Receiver released from a mute                       ``cov_rcv_unmute``             rcv_out unit
Guard reset by the tap-distance rule                ``cov_afc_tap_reset``          afc unit
Guard reset by the power rule                       ``cov_afc_power_reset``        afc unit
Fitted-path load that read a double-bit error       ``cov_afc_fail_read``          afc unit
Load refused at its start on a path marked bad      ``cov_afc_fail_start``         afc unit
AFC_RESTART in a sequence's start cycle             ``cov_afc_restart_at_start``   afc unit
Both cancellers' loads applied at one start         ``cov_afc_apply_both``         afc unit
Fitted-path word read while a sequence runs         ``cov_afc_load_in_sequence``   afc unit
Canceller output saturated                          ``cov_afc_error_saturated``    afc unit
==================================================  =============================  ============

Coverage of the new and changed RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beside the figure of the whole block, ``make coverage`` prints the line and branch figure
of the RTL that the binaural link and the acoustic path added or changed, and fails when
either is below 90 %, the target of the block. The acoustic part counts the canceller,
forward path and receiver output files, the acoustic registers and map rules, the
fitted-path port of the filterbank, and the register block, control, checker and
coefficient files that the acoustic path changed. The files are listed with a reason each in
``dv/coverage/new_rtl.csv``. A changed file counts whole, not only its changed lines, and
a listed file that is not in the design or has no coverage points fails the report.

Running
-------

The harness builds with Verilator 5.052 or with the simulator's Verilator-compatible
front end, with the same options (``--cc --exe --build --assert --timing --vpi`` and the
configuration file ``public.vlt``). The build
goes to ``BUILD_DIR`` (``build/harness`` by default), never into the source tree.

::

    make -C dv/harness run                         # build and run tests.list
    make -C dv/harness run VERILATE=<front end> SIM_NAME=<name>
    make -C dv/harness run-long                    # more random seeds
    build/harness/verilator/blw_harness cis_basic +seed=1 +outdir=DIR

``tests.list`` holds the regular run and ``tests_long.list`` the longer one (more random
seeds, and the entries of ``latency_onset`` and ``multirate_latency`` with six and eight
onsets at random phases instead of two, ``+onsets=N``). The latency maps and streams are
entries of their own, so that the list runs them side by side. The runner names a test's
folder by test and seed, so the entries of one test take different seeds. The run prints
one line per test and ends with ``N passed, N failed``. A test named with its seed in
``dv/tests/known_failures_top.txt`` that fails is printed as ``KNOWN FAILURE`` with the
reason from that file and is not counted in that line, and a listed test that passes is
marked so that it can be taken off the list. From the top of the tree,
``make test-top`` runs the regular list and ``make test-top-long`` the long one. Each test leaves
its log in ``BUILD_DIR/SIM_NAME/run/TEST_SEED/run.log``. The plusarg ``+fe_gain_db=X``
tells the level predictors that the front end has a gain of X dB, ``+verbose`` prints the
commits, disables and the implant's traffic, ``+dump_frames=1`` writes every decoded frame
to ``frames.csv`` in the output folder, and ``+probe_scope=NAME`` tells whether a DPI scope
of the design exists.

Results
-------

The figures below were measured with Verilator 5.052, bound checkers included, on seed 1
(and seeds 1 to 3 for ``random``), by ``make test-top``. That run passed all 29 entries of
the regular list as it then stood, simulated 48 million cycles and took 315 s on 8 cores,
27 s of which were the build. The rows of ``map_swap``, ``swap_raise_c``, ``late_pass``
and ``cmd_retry_ack`` were measured after the timing rework, and the rows of
``latency_onset``, ``multirate_latency``, ``faults`` and ``midpass_no_overrun`` after the
CIC dump was moved past the registered integrators and the scoreboard fix was merged.
The row of ``accuracy_bound`` was measured with the 24-bit samples. Each came from its
entries of the regular list, run with the list's seeds and arguments by the list runner
on a list of those entries only, not from a full run of the list. The row of ``i2s`` was
measured with the I2S resampler in the path, from that entry run alone.

The latency entries simulate the following. The times were taken on a machine shared with
many other jobs and are several times those of an idle core. The harness ran about
73,000 cycles per second on an idle core before the split.

=====================================  ==========  ================  ===============
Entry                                  Cycles      Onsets            Time, loaded
=====================================  ==========  ================  ===============
``multirate_latency 3 +stream=6``      6,861,059   7                 351 s
``latency_onset 4 +map=divider8``      5,248,099   7                 321 s
``latency_onset 2 +map=cis24``         3,773,699   7                 273 s
``multirate_latency 2 +stream=12``     3,681,539   7                 277 s
``latency_onset 3 +map=nofm8``         2,299,139   7                 185 s
``latency_onset 1 +map=cis6``          2,160,899   7                 174 s
``multirate_latency 1 +stream=24``     2,160,899   7                 188 s
=====================================  ==========  ================  ===============

The two largest entries were run again side by side with the harness built as
``make coverage`` builds it (line and user coverage). The coverage build took 325 s for
``+stream=6`` and 283 s for ``+map=divider8``, against 197 s and 165 s for the plain
build at the same time, so counting costs about 1.7 times the plain run. A later run of
the nine entries of ``faults``, ``midpass_no_overrun`` and the latency entries side by
side, at a machine load of about 60 on 8 cores, gave the same cycles and figures, and its
largest entry took 537 s.

=======================================  ==========================  ==============================
Quantity                                 Target                      Measured
=======================================  ==========================  ==============================
Levels against the chain (cis_basic)     within one step             599 scored, none outside
Levels at the slope bound, 0.03 dB       within one step             400 scored, worst 0.10 step
margin (accuracy_bound)                                              beyond the model range
Levels on the rear alone, dead front     within one step             294 scored, none outside,
capsule (mic_health)                                                 mean 120 against T = 40
Aux levels at -20 and -40 dBFS (i2s)     within one step             474 scored, none outside,
                                                                     mean 120 and 80
Aggregate rate, 6-channel CIS, F = 6     24,000 pulses per second    24,000 (1,200 in 50 ms)
Overlaps and rate violations             zero                        zero in every test
Latency from the microphones, 6-channel  2F = 12, 48, 16 slots       11.902, 47.902, 15.902 slots
CIS at F = 6, 24-channel CIS at F = 24,
8-of-20 at F = 8 (latency_onset)
Divider-8 channel in the last slot,      (8F + P - 1) slots + 2,400
F = 6 (latency_onset)                    cycles = 53.938 slots       53.902 slots
D, last PDM bit to the list's first      2,400 cycles                2,309 to 2,329 cycles, every
frame (latency_onset,                                                map and stream
multirate_latency)
Latency from the microphones, 24, 12     2F = 12                     9.902, 10.902 and 11.902
and 6 kHz channels, the 12 and 6 kHz                                 slots
ones in the last two slots, F = 6
(multirate_latency)
Swap raising C and enabling an           no fault, frame starts      no fault, no pulse dropped,
electrode at P = F (swap_raise_c)        within one link bit         0 cycles off the grid
Pass held 1,200 cycles (late_pass)       one ``ListOverrun``, list   one, its 8 slots idle
                                         idle
Soft reset 700 cycles into a pass,       no ``ListOverrun``          none
fault mute 313 cycles into a pass
(midpass_no_overrun)
Interferer at 135 degrees against omni,  the double-precision        24.5 dB at the ports, 24.6 dB
fixed mode (bf_modes)                    chain, 24.6 dB              at the beamformer output
Same, adaptive mode (bf_modes)           the chain on the            28.5 dB at the beamformer
                                         beamformer output           output, 30.3 dB from the
                                                                     double-precision NLMS
Beamformer samples against the model     every sample equal          795, 1,352, 1,016 and 480
(bf_modes, mic_stuck_adaptive,                                       samples, none differs
mic_saturated, bf_divergence)
Stuck microphone during adaptation,      flag within 0.33 ms plus    flagged after 8 slots
``mic_stuck_clocks`` 1,024               one evaluation              (0.33 ms), omni on the good
(mic_stuck_adaptive)                                                 microphone 0.381 ms after the
                                                                     stick, adaptive again 0.672 ms
                                                                     after the release
Double-bit error during a swap to mute,  one slot after the read     coefficient RAM 2,812 (swap
cycles after injection (ded_swap)        that finds it               pending, found by the
                                                                     scrubber) and 1,504 (half
                                                                     done, found by the pass);
                                                                     history RAM 1,897 and 63
Comparator mismatch to mute              one slot (2,560 cycles)     1 cycle after the corrupted
(loudness_mismatch)                                                  record
Scrubber read rate (scrubber)            INTERVAL + 5 cycles         16 more per read for an
                                         per read                    INTERVAL step of 16, plus 5
                                                                     per read
Events of a same-cycle burst             each logged or counted      200 raised, 28 logged, 172
(event_burst)                                                        counted
Glitched back frames (bt_glitch)         no frame lost               40 frames, 3,840 glitches,
                                                                     none lost
Coil-off to mute                         2 ms                        1.42 ms
Link back to stimulation                 20 ms                       2.13 ms
Single-bit RAM errors                    no change on the link       200 frames equal to the
                                                                     reference run
Double-bit error to mute                 one slot                    397 cycles after injection,
                                                                     logged in the same slot
Bank bit flip to mute                    one slot                    116 cycles after injection
Raised C bit to mute                     one slot                    162 cycles after injection
Framer check failure to mute             one slot                    4 cycles after the slot tick
                                                                     of the failing pulse
Watchdog expiries, period 20 slots       first at one period, fault  19.98 and 20.00 slots
                                         one period later
Command retry after a 114-slot wait      at least ``cmd_timeout``    49 slots after transmission
                                         (48) after transmission
=======================================  ==========================  ==============================

In ``event_log`` the log was full after 11.7 ms of corrupted back frames, with two events
dropped. The double-bit error then left four fault records in the reserved entries, the
first at slot 342, equal to ``FAULT_TIME``. Every further read of the 256 corrupted words
raised its own record, so ``EVENT_COUNT.DROPPED`` rose to 3,096.

The simulator's Verilator-compatible front end builds and runs the same harness. With the
bound checkers it ran about five times slower than Verilator here, so the timings above
come from Verilator. With the configuration file and ``--vpi`` it built the harness and
passed ``faults``, map bank injection included. The rest of the list was not run on it.

Two-block runs against the reference models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every two-block entry of the regular list was run with its seed and arguments, one
harness run per entry as the list runner starts it (the entries of ``make test-top``).
The table gives the last pair of each test, per side (L leader, R follower or second
block). Forward frames are those compared by the reference model, with the STIM frames in
parentheses, and binaural frames are those compared field by field. No side showed a
forward frame, stage value or host response that differed from its model, and no frame
start fell off the predicted grid.

==================  ====  ===============  =========  ==============  ======================
Test                Side  Forward frames   Binaural   BIN_STATUS      Result
                                                      reads (equal
                                                      PHASE_ERROR)
==================  ====  ===============  =========  ==============  ======================
bin_align_stim 1    L     1,641 (0)        1,640      408             pass
                    R     1,720 (1,641)    1,639      408 (406)
bin_align_quiet 3   L     104 (0)          103        26              pass
                    R     107 (0)          102        26
bin_mailbox 1       L     493 (0)          486        4,813           pass
                    R     492 (0)          485        0
bin_resets 1        L     41 (0)           19         932             pass
                    R     39 (0)           33         7,509 (6,657)
bin_equal_roles 1   L     86 (0)           79         40              pass
                    R     86 (0)           79         40
bin_link_loss 1     L     56 (0)           49         5,121           pass
                    R     55 (0)           48         5,114 (5,110)
bin_link_loss 3     L     56 (0)           49         5,120           pass
                    R     55 (0)           48         5,128 (5,125)
bin_agc_decay 1     L     830 (751)        751        0               pass
                    R     830 (0)          751        0
bin_timed_commit 1  L     21 (0)           14         983             pass, scored up to
                    R     20 (0)           13         3,210 (2,221)   the timed commit
bin_disabled_alone  L     606 (527)        0          0               pass
                    R     606 (527)        0          0
bin_agc_link 2      L     439 (360)        359        178 (178)       fails on state 3
                    R     438 (0)          359        176 (174)       and AGC_LINKED (below)
==================  ====  ===============  =========  ==============  ======================

The other seeds of ``bin_align_stim`` and ``bin_align_quiet`` gave the same counts within a
frame and passed. ``bin_agc_link`` was also run against the RTL of the revised linked AGC,
where both seeds agreed with the model in every field, every paired sample (347 and 346
per side) and every stage value, and failed only the test's own check of the linked
attenuation, which still follows the earlier pairing rule. Note that every ``atten`` code
in those runs was 0, because the AGC of the test's map never attenuates the tones it
plays. The pairing decisions, ``state`` 3 and ``AGC_LINKED`` are therefore scored, but the
linked value itself (the larger code, its decoding and the hold after a pairing) is only
scored at 0, and no two-block test yet drives it.

Known issues
~~~~~~~~~~~~

The reference model follows the linked AGC as specified, where a pairing needs
``state`` 3 in the frames of both sides, and the RTL does the same, so every seed of
``bin_agc_link`` passes with both blocks scored.

After a step, a follower's ``PHASE_ERROR`` reads 3 cycles below the model for the rest of
that slot in ``bin_timed_commit`` and ``bin_link_loss`` (-4 where the model gives -1, in 72
reads of the first and 1 of the second). In both, the frame in use was taken while phase 2,559 was held, and the
difference looks like the held cycles made during the four cycles of the correction
being left out of the live estimate. The next leader frame brings the two together. The
check allows 3 cycles, so the tests pass, and the next step of the grid was not affected.

In ``bin_align_stim`` 1 one read was 1 cycle apart, which the estimate's accuracy allows.

The model was built to a few choices that the specification leaves to the design: the
count of moves taken from the cycle before a sync decision, a frame taken four cycles
after its strobe, and the decision 316 cycles after the first chip. Every binaural frame
that started within 8 cycles of a frame take went out with the state and count of before
the take (563 of the leader's 1,640 frames in ``bin_align_stim`` 1), which the
specification allows.

The specification does not say how the receiver decides a chip that a quiet line cuts
short, and the model takes such a frame as bad. In ``bin_agc_decay`` seed 1 the leader
agreed (the frame of the cut was not counted, and the leader's frame of slot 135 showed
down). In ``bin_timed_commit`` seed 1 the first frame after the fade, where the line
came back partway through a chip near the frame start, was also taken as bad. That run
also passes with the frame taken as good, so the block's decision there is not checked.

``bin_aux_resampler`` seed 3 (0.4 s) is listed in ``dv/tests/known_failures_top.txt``
and runs in the long list, because under coverage it took longer than any other entry of
the CI list.
With the resampler wired it logs no ``I2sSlip``, but its tone error is -35.6 dB against
-70 dB, while the 3 s run of the long list measures -93.3 dB. Fitted over later parts of
the same 0.4 s the error falls to -51.4 dB (last half), -67.3 dB (last quarter) and
-80.9 dB (last tenth), so the output is still settling. The specification does not say
how long the fill takes to settle, so the test cannot place its fit after it. The block's
reference model agrees with the run, so the tone bound is its only failing check.

The scoreboard now closes a list whose last frame a soft reset cut without checking
its length, so ``midpass_no_overrun`` passes. The accuracy tests left the list when the samples were
widened to 24 bits.

The error budget does not cover the lowest filter outputs that the accuracy tests score.
At an output of 38 (envelope 5.25) its bound of four times the samples' RMS rounding
gives 0.19 dB, above the third of the 0.5 dB target that the budget allows the
fixed-point chain (``make budget``). The measured errors there stay within 0.021 dB
(``make test-top``), so only the budget's margin is missing, not the target. In the
same way the budget's level check covers a tone at the band centre only. Weak bands of
quiet noise, at envelopes of 5.9 to 8.6, lie below the envelope of 11.05 down to which
it holds a third of a step at the slope bound, and for them only the measured levels
(0.50 steps at worst in ``accuracy_noise``) show the target met.

The scoreboard's record, ``irq_o`` and frame counts and the rows of Results other than
``accuracy_bound`` were measured with the 18-bit samples, and this document does not yet
give them for the 24-bit ones. With the 24-bit samples, only the accuracy entries of
``make test-top`` and ``accuracy_bound`` were run for it.

Binaural unit testbenches
-------------------------

The unit testbench ``dv/tb/bin_link`` runs two binaural units on two clocks 200 ppm apart.
Each side has a timebase model that carries out the unit's requests and checks that every
slot lasts 2,559 to 2,563 cycles, an AGC model, and a host and event sink that applies
backpressure. A modem between them inverts chips, loses frames and cuts the line. The
reference model ``tb_bin_model_pkg.sv`` was written from the specification, not from the
RTL. The testbench checks:

* every binaural frame, and the exact request that the follower makes in each slot,
* ``PHASE_ERROR``, and that equal roles never lock,
* the shared count and its holdover, and the count check that drops the link and brings it
  up again after a leader reset inside the window,
* at most two slots between the bytes of a mailbox message,
* clearing ``ENABLE``, ``AGC_LINKED``, and the mailbox deliveries and lost counts.

It has 14 cover properties. Seeds 1 and 2 pull in while stimulating, at +200 and -200 ppm,
and seeds 3 and 4 add chip errors, role mismatches and resets. Seeds 3 and 4 fail and
``bin_link`` is listed in ``dv/tests/known_failures.txt``. Those seeds change ``ROLE``
while the link is enabled, and the unit then clears ``COUNT_VALID``, which the
specification keeps until a block reset or a cleared ``ENABLE``.

The timebase unit test now also sends every kind of request once, stimulating and not
(extensions up to the largest, a shorten, and steps of 0, 1, 37 and the largest), a
step that stimulation cuts short, a request withdrawn before its tick, and random
requests while F changes.

The I2S resampler unit test (``dv/tb/i2s_resamp``) plays codec tones 300 ppm fast and
slow for two to three seconds and compares the output with a double-precision resampler.
No slip is allowed. At 10 kHz ``make test-unit`` measured -78.9 and -79.0 dB against its
bound of -66 dB.

Not yet checked
---------------

* The double-precision level scores above hold for stationary tones only, and only
  within one step. The bit-exact levels, envelopes and filterbank results of every test
  are scored by the reference model instead.
* The level predictors assume a front end of unit gain, a flat decimator passband within
  0.25 dB, an AGC at unity with ``agc_slope`` = 0 and no noise reduction gain with
  ``nr_slope`` = 0 and ``nr_floor`` = 0. Channels on the 12 kHz and 6 kHz streams are scored
  bit for bit by the reference model only (``multirate_latency`` and the accuracy tests
  load them).
* The reference model predicts CMD frames at transaction level only, and for the release
  of the mute it still takes the time of the link lock and an impedance auto disable from
  the hypothesis that the link confirms. The supervisor model that locks from the back
  frames serves the event log, ``irq_o`` and the register reads only. The model does not
  predict ``RamCorrected``, ``ScrubCorrected``, ``EVENT_COUNT.DROPPED``, ``SCRUB_STATUS``
  or ``STATUS.RELEASE_ARMED``, and it takes a held filterbank pass to end after a
  nominal pass length that the specification does not fix.
* The latency tests locate the worst onset phase within 20 cycles, so the worst case can
  be under-read by up to 20 cycles (0.008 slot). They time a step on the microphones, not
  a tone, and use one linear-phase pair instead of the band-pass filters of
  ``fb_coefs.hex``, whose group delay is the same 63.5 samples by the linear-phase rule.
* ``irq_o`` is open while ``EVENT`` is enabled and the bit is left open (after a planted
  fault or a dropped event, and during an ``EVENT_DATA`` read).
* In ``ded_swap`` the error that the scrubber finds is bounded only by 40,000 cycles from
  the injection, because the scrub position cannot be seen at the ports.
* Only the cover points that show on the link are counted, and no run merges the counts
  of all tests yet.
* ``BinState`` and ``BinMismatch`` are compared with the model in ``bin_link_loss``
  only, ``BinStep`` in the alignment tests only to within 6 cycles of G, and
  ``BinCountJump`` only in ``bin_relock_commit``. The binaural interrupt bits are
  checked as set after their causes, not in the cycle that sets them, and
  ``AGC_LINKED`` only as read 1 while the sides pair.
* ``bin_agc_link`` compares the pairing with the model slot tick by slot tick from the
  probe, and ``bin_agc_decay`` compares every AGC output, but the samples at a map swap
  or a soft reset of the far side, which the missing-frame bound leaves out, are not
  exercised.
* Lock decisions are compared only away from the lock window's edge and away from state
  changes, because the model decides from the true grid error and the unit from its own
  estimate.
* The two-block harness dates a far frame from its sync as its own receiver sees it. The
  held phases of a tracking side fall inside the sync chips, so a frame start reads up
  to three cycles late, and the pairing replay matches our own frames to slot ticks
  within that window.
