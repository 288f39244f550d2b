Control unit
============

The control unit (``blw_control``) is where the host meets the block. It holds the
patient map in two flop banks, checks a new map when the host commits it, and swaps it
in at a frame boundary. It also owns the fault state and the ``mute_o`` line, the event
log, the watchdog, the RAM scrubber, the interrupt and the receiver mute of the acoustic
path. Everything runs on ``clk_i`` and
is reset by the block reset alone, so a soft datapath reset keeps the registers, the
map banks, the stream selects and the log.

The unit is split into these modules:

=====================  ==============================================================
Module                 Job
=====================  ==============================================================
``blw_apb_regs``       APB4 completer, register file, soft reset, host command push,
                       impedance registers, interrupt
``blw_bin_regs``       binaural registers 0x0A0 to 0x0C0 and their interrupt causes
``blw_ac_regs``        acoustic registers 0x0D0 to 0x0E8, their interrupt causes and
                       the receiver mute
``blw_coef_port``      COEF_ADDR and the COEF_DATA access sequence on the host port
``blw_map_banks``      two 128 x 32 banks with their derived values, map views
``blw_map_checker``    CRC-32 and rule check of the staging bank, derived values
``blw_map_ac_rules``   the four acoustic rules of the checker
``blw_map_swap``       bank roles and the pending swap
``blw_timed_commit``   verdict on the slot of a timed commit, its wait, late swap
                       and cancel
``blw_crc_sweep``      continuous CRC-32 check of the banks in use
``blw_fault_ctrl``     sticky faults, first timestamps, mute and release
``blw_event_log``      32-entry event FIFO, fault-first arbitration taking turns
``blw_watchdog``       slot-counting watchdog
``blw_scrubber``       background read of both SECDED RAMs
=====================  ==============================================================

Ports
-----

===========================  =========  ==================================================
Port                         Direction  Meaning
===========================  =========  ==================================================
``clk_i``, ``rst_ni``        in         clock and synchronized block reset
``psel_i`` ... ``pprot_i``   in         APB4 requester signals (PPROT is ignored)
``prdata_o``, ``pready_o``   out        APB4 completer signals
``pslverr_o``                out        APB4 completer error
``irq_o``                    out        OR of the enabled pending interrupt bits
``mute_o``                   out        stimulation muted
``tick``                     dst        timebase ticks and counters
``compute_map``              ctrl       compute-side map view
``playout_map``              ctrl       playout-side map view
``mute``                     ctrl       mute handshake with the scheduler
``host_mem``, ``scrub_mem``  req_side   host and scrubber access to the SECDED RAMs
``link``                     ctrl       host commands, link state, telemetry reports
``*_event`` (eleven)         sink       frontend, beamformer, filterbank, loudness,
                                        scheduler, framer, supervisor, binaural
                                        link, canceller, acoustic path and receiver
                                        events
``ac_ctrl``                  ctrl       receiver mute, canceller freeze and restart,
                                        volume and tap index out, acoustic status,
                                        tap value and fault and count strobes in
``fit_path_valid_i``         in         per microphone, the filterbank holds no bad
                                        mark in the fitted path (AC_STATUS.PATH_VALID)
``bin``                      ctrl       binaural configuration, status, shared count
                                        and mailbox
``dp_rst_no``                out        soft datapath reset, low for 16 cycles
``running_o``                out        CTRL.RUN
``stream_sel_o``             out        stream of each filterbank channel
``fb_init_busy_i``           in         the filterbank is clearing its RAMs
===========================  =========  ==================================================

Register access
---------------

The setup cycle only loads the request register (address, write data, strobes and the
write bit), and everything else works from that register. We do this because the map
banks and registers used to decode ``paddr_i`` and take ``pwdata_i`` straight from the
ports. Against the 0.5 ns minimum input delay the layout then needed 26,186 hold
buffers (13 % of the 200,829 cells), and synthesis left only 0.040 ns of setup slack on
those paths. Now only the 50 flops of the request register see the APB inputs, and no output depends on
an input in the same cycle.

A write is decoded, checked and performed in its first access cycle, so writes still
have no wait state. A read samples the read mux in its first access cycle into
``rdata_q`` and completes in the second, so PRDATA comes straight from a flop. COEF_DATA
starts the coefficient port in the first access cycle and completes when the port is
done. The state behind this is small: ``request_q`` marks a captured request,
``pending_q`` a read or coefficient access past its first cycle, and ``coef_busy_q``
the coefficient case. ``irq_o`` and
``mute_o`` are registered, so both follow their cause by one cycle. IRQ_STATUS.CMD_DONE
is set by ``link.cmd_end``, a one-cycle pulse of the supervisor in the first cycle that
LAST_DONE, LAST_FAILED and LAST_SEQ show a finished host command. A change of those
levels would miss a command that ends with the same status and number as the one
before, which happens when exactly 16 numbers, RELOCKs included, lie between them. IRQ_STATUS.LINK_CHANGE is set on any change of the link state.
LINK_STATUS[15:8] shows the supervisor's count of valid back frames in a row
(``link.valid_frames``).

PREADY and PSLVERR are held low while ``rst_ni`` is asserted, so no transfer completes
while the registers behind it are in reset. A transfer whose setup phase fell in the
reset has no request captured when the reset ends. We capture it in its first access
cycle after the release and run it from the next cycle on. For example, an ID read
started during the reset returns the ID two cycles after the release, and a MAP_COMMIT
with a wrong key whose access phase was cut by the reset still ends with PSLVERR one
cycle after the release.

A transfer ends with PSLVERR, and changes nothing, in these cases:

* an offset outside the register map, or an address that is not word aligned,
* a write to a read-only register, or a write with PSTRB other than 4'hF,
* MAP_COMMIT with a value other than CommitKey, WDOG_KICK with a value other than KickKey,
* COEF_DATA while RUN is set, while the filterbank initializes its RAMs, during the soft
  datapath reset, or while COEF_ADDR points past word 1,535,
* a write to STREAM_SEL0 or STREAM_SEL1 while RUN is set, or with a field of 3,
* CMD_PUSH with an opcode other than STATUS_POLL (2) and MEAS_SETUP (3), during the
  soft datapath reset, or when the supervisor queue holds four commands or a pushed
  command has not yet been taken,
* a write to MAP_STAGING while a check runs or a swap is pending.

Every check is made in the first access cycle, from the request register and the
state in that cycle (RUN, a running check, a pending swap, the RAM clearing, the soft
reset and the command queue), so a MAP_STAGING write whose access phase falls in the
cycle after the playout side switched is performed. A read that ends with an error returns zero and
pops nothing. Reading a write-only register returns zero without an error. A MAP_COMMIT with the key
while a check runs or a swap is pending is not an error on the bus. It is rejected with
reason RejBusy (17), which MAP_STATUS and the log show.

Writing 1 to CTRL.SOFT_RESET pulls ``dp_rst_no`` low for 16 cycles starting in the cycle
after the write, and CTRL.SOFT_RESET reads 1 for the same cycles. If a coefficient
access were still running, the last reset cycle would be held until it ends. An access
in the first cycle after the reset completes normally.

Map banks and swap
------------------

One bank is the staging bank and the host writes it through MAP_STAGING. The other
bank, or both when a swap is under way, is in use and cannot be written. On COMMIT the
checker runs over the staging bank, and when the map passes, its derived values are
stored next to it and a swap is pending.

The swap then follows the ticks of the timebase:

* At the next compute tick the compute side switches to the new bank. The compute view
  shows the new map from the cycle after the tick, which is when the timebase reads F
  for the next frame.
* At the next playout boundary, the first slot tick after that compute tick, the
  playout side switches the same way. The list that plays up to that boundary was computed with the old map and plays
  out under it.
* The swap stays pending, and both banks refuse writes, until the playout side has
  switched. The old bank then becomes the staging bank.

After reset no map is in use. The timebase makes a compute tick every 6 slots, and the
first map that passes switches both sides together at the next compute tick. For
example, with an F = 6 map in use and an F = 10 map committed, the compute side switches
at compute tick k, compute tick k+1 comes 10 slots later, and the playout side switches
at the first slot tick after tick k.

Binaural registers and timed commit
-----------------------------------

``blw_bin_regs`` decodes the nine binaural registers from the same request register as
the rest of the host port and answers with a hit, a read value and the refusals of
write errors 15 to 17, which the host port folds into its own decode. The registers
drive the link's configuration on ``bin`` directly. A BIN_MAIL_TX write is handed to
the mailbox as a one-cycle ``mail_tx_valid`` in its access cycle, which the mailbox
always takes because the write is refused unless ``TX_BUSY`` is 0 and ``ENABLE`` is 1. A
read of BIN_MAIL_RX that ends without an error pulses ``mail_rx_read``. IRQ bits 7 to
10 are set by the link's ``state_change``, a rise of ``role_mismatch`` while enabled,
``mail_rx_new``, ``mail_tx_done`` and the timed commit's done strobe.

``blw_timed_commit`` takes ARM and BIN_COMMIT_SLOT in the cycle in which a commit starts
its check. When the checker accepts a timed map, it judges S in the verdict cycle from
d = S - C, with C the shared count of that cycle. ``COUNT_VALID`` at 0 gives
RejCommitSlot with index 1, d below 65,536 makes the swap pending and waiting, d of
2^32 - 65,536 or more makes it pending and late (TimedLate 0), and any other d gives
RejCommitSlot with index 0. The verdict mux puts RejCommitSlot after every checker
reason, so MAP_STATUS, MAP_DONE and the MapRejected record see it like any rule.

While the timed commit waits, ``blw_map_swap`` gets ``swap_allow`` low and skips the
compute ticks. It goes high at the first compute tick whose shared count C has
(C - S) mod 2^32 below 2^31, or at once when the commit is late. A ``count_jump`` from
the link or a fall of ``COUNT_VALID`` while waiting makes it late (TimedLate 1 or 2).
The compute switch clears PENDING and sets TIMED_DONE. A CANCEL write while PENDING
drops the swap in ``blw_map_swap`` and frees the banks from the next cycle, sets
CANCELLED and TIMED_DONE, and logs TimedCancel, unless the compute tick of that cycle
swaps. LATE and CANCELLED clear when the next timed commit is accepted. For example,
with S = 0x0000_0014 and the shared count at 0xFFFF_FFF6, d is 30, and an F = 6 map
swaps at the first compute tick at a count of 0x14 to 0x19.

Both subtractions are one 32-bit add each, in the verdict cycle and the compute tick
cycle, with only a compare and a mux behind them.

Map checker
-----------

The checker starts in the cycle after the MAP_COMMIT write, and CHECK_BUSY reads 1
from that cycle on. It reads the staging bank in a few hundred cycles (the CRC takes 127, the
channel and electrode loops two cycles per item, and the charge search 384). Each rule
is evaluated on its own and remembers the first channel, electrode or table point that
broke it. When several rules fail, the first one in the table below is reported, with
that index in MAP_STATUS.REASON_INDEX (0 for rules that are not per item).

The table uses these names: m is the number of enabled channels, n the n-of-m
selection, P the pulses per frame (n for n-of-m, m for CIS), F the frame length in
slots, D the rate divider of a channel (1 << div_code), and for an electrode T, C, its
rate limit R and its charge limit Q. W is win_width and V win_recip. S is the steepest
loudness-table step, the largest P[i+1] - P[i].

=====  ===============  ==========  =======================================================
Order  Reason           Index       Accepted when
=====  ===============  ==========  =======================================================
1      RejCrc (1)       0           CRC-32 of words 0..126 equals word 127
2      RejChanCount     0           4 <= m <= 24
3      RejElectrode     channel     every enabled channel names an electrode below 24
                                    that is enabled and used by no lower enabled channel
4      RejNRange        0           n-of-m only: 1 <= n <= m
5      RejOrder         channel     every enabled channel has order < m, and no two
                                    enabled channels share an order
6      RejDivPhase      channel     div_phase < D for every enabled channel
7      RejFrameLen      0           6 <= F <= 48 and P <= F
8      RejPulseWidth    0           2 * phase_width + phase_gap + 8 <= 128
9      RejElecRate      channel     24000 <= R * F * D for every enabled channel
10     RejInterval      channel     CIS: min_interval <= F * D, n-of-m:
                                    min_interval + P <= F * D + 1
11     RejAggRate       0           n-of-m: P * 24000 <= agg_rate_limit * F, CIS: the
                                    sum over enabled channels of 24000 * (8 / D) is at
                                    most 8 * agg_rate_limit * F
12     RejWindow        0           W >= 8192 and W * V - 2^28 lies in [-W, W]
13     RejNrSlope       0           nr_slope <= 256
14     RejLoudTable     point       every point is at most 32768 and no point is below
                                    the one before it
15     RejTAboveC       electrode   T <= C on every enabled electrode
16     RejSlope         electrode   (C - T) * S * 2048 <= 16 * 3083 * W on every enabled
                                    electrode
17     RejChargeFloor   electrode   Q >= 100 * phase_width on every electrode that an
       (18)                         enabled channel uses, so level 0 always fits
18     RejCmdTimeout    0           cmd_timeout >= 32, because an ack can take 31 slots
       (19)
19     RejAcMpo (21)    0           ac.enable = 0, or 1 <= mpo <= 46341
20     RejAcGain (22)   band        ac.enable = 0, or every band gain <= 27213 (signed)
21     RejAcDelay (23)  0           ac.enable = 0, or afc_bulk >= 1 and
                                    align_delay <= 240
22     RejAcXover (24)  0           ac.enable = 0, or xover[0] < xover[1] < xover[2]
=====  ===============  ==========  =======================================================

The four acoustic rules sit in ``blw_map_ac_rules``, which registers its results from the
decoded staging bank. The checker samples them in its global step with the global rules,
so a check still takes the same number of cycles and its verdict comes in the same
cycle. The gain rule gives the lowest band over the limit as its index. The checker also
reports whether rules 1 to 18 passed (``electric_accepted_o``). The timed commit judges
its slot on that, because RejCommitSlot ranks above the acoustic rules: a timed commit
of a map that fails only an acoustic rule, without a valid shared count, is reported as
RejCommitSlot with index 1.

Rules 17 and 18 have the codes 18 and 19, after RejBusy. The charge floor is the
current code of level 0 (100) times the map's phase width, which the checker computes
once in the global step. It is compared with Q in the electrode loop, where the set of
electrodes used by enabled channels is already known. For
example, with phase_width = 37 an electrode in use needs Q >= 3700, while an enabled
electrode that no channel uses may have Q = 0. The command timeout rule follows the
worst acknowledgement time in the protocol description (Link supervisor, Command
frames), and 0, which the supervisor would take as 1, is rejected with the rest.

The CIS aggregate rule is the sum of 24000 / (F * D) over the channels, multiplied
through by 8 * F. Since 8 is a multiple of every divider, it needs no division and is
exact. For example, seven CIS channels at F = 7 sum to exactly 24,000 pulses per second,
so a limit of 24,000 passes and 23,999 fails.

The slope rule bounds the loudness slope at SlopeBoundStepsPerDb (16) steps per dB. The
window fraction goes from 0 to 65536 across a window of W in Q6.12 log2 units, and a
table step of S covers 2048 of it, so the steepest slope is (C - T) * S * 4 / (W * k)
steps per dB, with k = 20 log10 2 dB per log2 unit. The checker takes k as 3083 / 512,
which is 0.015 % above the true value, so a map exactly at 16 steps per dB passes and
the highest slope accepted is 16.0023 steps per dB. For example, with C - T = 200,
W = 8192 and a linear table of step 986 the slope is 15.99 and the map passes, while
step 987 gives 16.01 and the map fails.

A passing map gets these derived values, stored beside its bank:

* ``chan_count`` is m and ``pulses_per_frame`` is P.
* ``order_chan[o]`` is the enabled channel with order o, and 0 for o >= m.
* ``charge_level[e]`` is the highest level L for which
  ``blw_current(L) * phase_width <= Q``, found by an 8-step binary search of the current
  table for every electrode. It is 0 when even level 0 is above the limit, which rule 17
  allows only on an electrode that no enabled channel uses.

Faults, mute and release
------------------------

A fault is an event whose code is one of the EvFault codes. The event log takes fault
events before any other, and when it takes one the fault controller sets the sticky bit
of its class, records the slot counter in FAULT_TIME if the bit was clear since the last
FAULT_CLEAR, pulses ``fault_pulse`` and sets ``mute``. Nine sources can offer a fault,
so the log takes a fault within 17 cycles, far inside the one-slot limit.
The acoustic fault records (0x85 to 0x88) count as faults in the log's arbitration and
may take its reserved entries, but the fault controller has no class for them, so they
set no FAULT_STATUS bit and never touch ``mute``.
Link loss (``link.locked`` low) is the sixth class. It mutes the same way but is not
sticky, and FAULT_STATUS bit 5 shows the current state. Only a fall of ``link.locked``
counts as an occurrence and stamps FAULT_TIME[5]. We keep ``link_lost_q`` set through the
block reset, so the lost state after reset stamps nothing, and a FAULT_CLEAR while the
link stays lost only re-arms the time for the next loss.

``mute`` is also set while RUN is clear, while HOST_MUTE is set and while no map is in
use. It falls only through the release handshake. ``release_armed`` is high when no
sticky bit is set, the link is locked, HOST_MUTE is clear, RUN is set, a map is in use
and the CRC sweep has finished a clean pass since the last FAULT_CLEAR or bank switch.
When the scheduler raises ``release_ok`` at a playout boundary while all of that holds,
``mute`` is low from the next cycle.

The CRC sweep reads the compute-side bank one word a cycle, then the playout-side bank
when it differs, and compares each CRC-32 with the bank's word 127. A mismatch raises
EvFaultMapCrc with the bank number, once until the next restart, so a stuck bit cannot
flood the log. A restart is registered one cycle after its cause, and ``clean`` falls
with the registered restart itself rather than one cycle later. Otherwise a compute tick
in the cycle after a FAULT_CLEAR would find the sweep from before the clear still clean
and arm its list.

Event log
---------

The log holds 32 records of timestamp, code and argument. In every cycle it takes one
pending event. A fault event goes first, unless the log took a fault in the cycle
before and some other event waits, in which case that event goes first. Faults and
other events each keep the index of the source they served last, and the next grant of
that class goes to the first waiting source above it, wrapping round to index 0. Every
source is served within 2 x 24 - 1 = 47 cycles of offering an event, which the log's
checker asserts, and a fault within 17 cycles, since nine sources can offer faults.
The supervisor, the binaural link and the acoustic path drive their ports straight from
their places, so while one of them waits, a new event in a lower place takes over the
port (a double error in the alignment RAM replaces a waiting ``RamCorrected``, for
example). The checker holds these three to staying valid until taken, and every other
source to an unchanged event. A change between a fault and another event starts a new
wait for the bound. A
taken event is always acknowledged. It is stored when the log holds fewer than 28 records, or fewer than 32 for a fault, and is
otherwise dropped and counted in EVENT_COUNT. Every unit port also carries ``lost``,
the number of events that the unit dropped in that cycle because their place was still
taken (up to 7), and our own sources each count one when a new event finds the last one
still waiting. Each of our own sources holds its event in a ``blw_event_hold`` place,
which the log's grant empties, as do the places inside the other units. The log adds all of these to the dropped count in the same cycle,
saturating at 65,535. Reading EVENT_DATA pops the oldest record and returns zero when
the log is empty.

The records are kept in a 32 x 64 ``blw_ram_2p`` (timestamp above code and argument),
which builds it from flops. Port a writes the taken record at the write pointer, and
port b only reads. Because a RAM read returns its word in the next cycle, we read the
record that will be the head after a pop in the cycle of the pop, so ``EVENT_TIME`` and
``EVENT_DATA`` show the new head one cycle later, as they did with flops. A record that
goes straight to the head (a push into an empty log, or into a log of one record that
is popped in the same cycle) is written to the RAM and also kept in a head register,
because the wrapper must never read a word in the cycle that writes it.
The head register serves the head until the next pop reads from the RAM again.

================  ================  =============================================
Source index      Code              Argument
================  ================  =============================================
0 to 10           from the unit     from the unit (frontend first, then beamformer,
                                    filterbank, loudness, scheduler, framer,
                                    supervisor, binaural link, canceller,
                                    acoustic path and receiver)
11                EvMapAccepted,    reason in [12:8], index in [7:0]
                  EvMapRejected
12                EvMapRejected     RejBusy, for a commit while busy
13                EvSwapCompute     new compute bank
14                EvSwapPlayout     new playout bank
15                EvWatchdogFirst   0
16                EvFaultWatchdog   0
17                EvFaultMapCrc     bank
18                EvScrubCorrected  RAM in [23:22], word address in [11:0]
19                EvFaultRamDed     RAM in [23:22], word address in [11:0]
20                EvImpDisable      electrode
21                EvLinkLost        0, for a lock that a soft reset ends
22                EvTimedLate       0 late at the check, 1 count jump, 2 count lost
23                EvTimedCancel     0
================  ================  =============================================

The three acoustic sources sit between the binaural link and our own events, so with no
acoustic event pending the log takes events in the same order as before.

A lock that is still held in the first cycle of a datapath reset is ended by the reset
at the end of that cycle. The supervisor is then in reset and raises nothing, so source
21 logs the loss. It raises ``EvLinkLost`` only when ``link.locked`` was 1 in the
reset's first cycle and is 0 in the next. A lock that the supervisor ends itself in the
cycle before the reset has already been raised into the supervisor's own place, which
keeps it through the reset, and source 21 does not log it again. Every loss of the lock
therefore gives one record.

Watchdog and scrubber
---------------------

The watchdog counts slot ticks while WDOG_ENABLE is set. After WDOG_LOAD slots (a load
of 0 counts as 1) without a kick it sets IRQ_STATUS.WDOG and logs EvWatchdogFirst, and
after the same time again it raises EvFaultWatchdog and stops until it is kicked or
disabled.

The scrubber reads coefficient words 0 to 1,663 (the fitted paths included) and then
history words 0 to 1,023, waiting SCRUB_CTRL[31:16] cycles before each read. A corrected
read is counted and logged. The filterbank writes the corrected word back itself and
drops the write-back if the word was written since the read. A double error is logged
as EvFaultRamDed, except in a fitted-path word (1,536 and up), where the filterbank
marks the word bad and logs EvAcPathError on its own source. The scrubber
restarts the current word whenever the datapath is in reset or the filterbank
initializes its RAMs. A read that waits for its grant then drops its request in the
next cycle, because the responder is held. The scrub port checker therefore asks for a
held request only outside those times, and asserts that the request is low in the cycle
after either of them.

Acoustic registers and receiver mute
------------------------------------

``blw_ac_regs`` hangs off the host port like the binaural registers: it gets the
captured address and data with ``write_ok`` and ``read_ok`` and answers with its hit,
read-only flag and read value. AC_CTRL, AC_VOLUME and AFC_TAP_ADDR are plain flops.
AFC_RESTART leaves as a one-cycle pulse in the cycle after the write. The volume line
carries min(AC_VOLUME, 32768), while the register reads back what was written.
AFC_TAP_ADDR drives ``tap_index`` straight from its flop, and a read of AFC_TAP_DATA
takes ``tap_value`` in its first access cycle and steps the index at the end of that
cycle when AUTO_INCREMENT is set. The next read comes at least two cycles later, so the
canceller may answer the index through one register stage.

The four fault strobes set the AC_FAULT bits directly. A strobe wins over a W1C write
in the same cycle, as for IRQ_STATUS. The overload and guard-reset strobes count into
two 16-bit saturating counters. The strobes are taken in every cycle, the first cycle
of a datapath reset included, where the units raise the events of the same strobes.
IRQ bit 11 is set by any fault strobe and bit 12 by a guard-reset strobe or by the log
taking an EvAcPathError record (a record dropped by a full log still counts, because the
log takes it from its source).

The receiver mute is one flop, set by the block reset:

.. code-block:: text

   play   = compute_map.valid & ac.enable & RUN & !RCV_MUTE & (AC_FAULT == 0)
            & !FAULT_STATUS.MAP_CRC & !FAULT_STATUS.WATCHDOG & dp_rst_no & !align_init
   mute  <= !play

A fault strobe in cycle t therefore mutes from cycle t + 2, a write of RCV_MUTE, RUN or
an AC_FAULT clear moves the mute two cycles after its access cycle, and ``align_init``
and ``dp_rst_no`` move it one cycle later. The acoustic units are themselves in reset
while ``dp_rst_no`` is low, so the cycle of lag at the start of a soft reset is covered.
AC_STATUS.RCV_MUTED is the mute flop while the compute-side map has ``ac.enable`` set.
PATH_VALID comes from ``fit_path_valid_i``, which the top takes from the filterbank's
side of ``blw_fit_if``.

With the acoustic path off and no access to 0x0D0 to 0x0E8, nothing of this reaches the
rest of the block: the mute stays high, the strobes stay low and the three new event
sources stay empty. The two differences that remain are the new IRQ_ENABLE bits 11 and
12, which now read back as written, and the scrubber's 128 extra coefficient words.

Verification
------------

``make test-unit TESTS="map_checker control"`` runs both testbenches under the
simulator, and ``make test-unit-verilator`` runs them under Verilator.

``tb_map_checker`` checks every verdict, reason, index and derived value against a
Python checker written from the rules above, on directed maps for
every rule and 300 random maps per seed, many of them mutated. The directed maps include
a map at the slope bound and one just above it, a 24-channel CIS map at F = 24 under a
2,000 pulses per second limit with maps just over each limit, a 6-channel CIS map at
F = 6, the noise-reduction slope at 256 and 257, and CRC failures. For the charge floor
they hold an electrode in use at exactly 100 * phase_width (accepted) and one below
(rejected), an electrode below the floor that only a disabled channel names
(accepted), and a wider phase width that moves the floor past a limit. The command
timeout is tried at 32 and 255 (accepted) and at 31 and 0 (rejected), and two maps
check the priority between the new rules and the older ones. The acoustic rules get
directed maps at each bound and one past it (MPO 1, 46,341, 0, 46,342 and 65,535, gains
at 27,213 and one above in bands 0, 2 and 3, negative gains down to -32,768, bulk delays
of 0, 1 and 63, alignment delays of 240, 241 and 255, crossovers equal, falling and at
both ends of the table), the priority among the four rules and below the electric ones,
a map with the path off and every acoustic field out of range (accepted), and a CRC
failure that hides an acoustic one. About 40 % of the random maps carry acoustic
settings near their bounds. The generator stops when any reason other than RejBusy and
RejCommitSlot never comes out of the Python checker.

``tb_control`` drives the unit through APB with models of the timebase, the scheduler's
release handshake, both RAM ports, the supervisor, the binaural link, the acoustic units and the eleven event
sources. It covers
every PSLVERR case, the register fields, the coefficient port with auto increment, the
soft reset length and an access in the first cycle after it and after the block reset,
a soft reset of a locked link (one ``LinkLost``) and of a lost one (no entry),
commit and swap timing against the compute and playout ticks, writes refused while a
bank is in use, the RejCmdTimeout and RejChargeFloor reasons and their log entries,
transfers that meet the block reset (a read started in reset, a refused write whose
access phase the reset cuts and a write started in reset, each completing after the
release), CMD_PUSH with every opcode, LINK_STATUS.VALID_FRAMES for several counts,
fault muting and the release rule, link loss, FAULT_TIME[5] after a block reset with the
link lost (kept at 0 through a clear while lost, then stamped by a loss after a lock
and by a soft reset of a locked link), a flipped bank bit found by the CRC sweep, the watchdog, a full log with the reserved fault entries, fault-first
arbitration, the supervisor, binaural and acoustic ports each switching to a lower place
while they wait behind a fault (each source's lower event logged before its higher one),
events dropped at three sources in one cycle and over two cycles (18 in
all, added to ``DROPPED``), impedance auto disable, a clear of ELEC_AUTO_DISABLE in the
cycle of a report that does not set the bit (cleared) and of one that does (kept),
CMD_DONE for two commands in a row that end with the same status and number, a report
for electrode 27 that must change nothing and raise no interrupt, and one full scrub
sweep. The host port case checks the access cycles of every transfer against the
timing of the interface specification: a write in the first cycle after the block reset
and after the soft reset, back-to-back writes and reads of every read-write register
over three random rounds against the testbench's own register model, each read in the
transfer right after its write, the disable mask in the map views from the cycle after
its write, the write-one-to-clear, keyed and command registers and refused accesses,
and every word of both map banks written and read back to back. The fault case also
times RELEASE_ARMED after a FAULT_CLEAR with one bank in use, and a case after the
scrubber times it after a clear between the compute and playout switches of a swap,
against the 132 and 262 cycles of the interface specification. The worst time from a
fault event to ``mute_o`` that ``make test-unit TESTS=control`` measured was 1 cycle,
against the limit of one slot (2,560 cycles). The binaural case checks the limits and refusals of BIN_TIMING, BIN_CTRL and BIN_MAIL_TX
(errors 15 to 17), writes to the read-only binaural registers, every status field, the
mailbox handover and the single ``mail_rx_read`` of a BIN_MAIL_RX read, IRQ bits 7 to 9
and ``irq_o``, and a binaural event in the log. The timed commit case checks the three
rejections, a commit across the wrap of the shared count that must swap exactly at the
first compute tick at or after S, a late commit at the check, a count jump and a lost
count while waiting (each with its TimedLate argument), a cancel that keeps the bank
through two compute ticks and frees the staging bank, and an unarmed commit. The expected
swap tick comes from the testbench's own rule on the shared count it drives. A timed
commit of a map that fails the gain rule is rejected with RejCommitSlot when the shared
count is not valid, and with RejAcGain and band 2 when the slot is in range.

The acoustic cases check every acoustic register's reset value, a write in the first
cycle after the block reset and after the soft reset, the refused writes to the
read-only ones, the volume clamp at unity, one restart pulse per write of bit 2, every
AC_STATUS field from the unit models, all 128 taps back to back with AUTO_INCREMENT and
the wrap, sign extension of the most negative and largest tap, each AC_FAULT bit with
IRQ bit 11, a strobe in the access cycle of its own clear (kept) and of another bit's
clear, the acoustic fault records in the log without FAULT_STATUS bits, the three new
sources, an acoustic record in the reserved entries of a full log, both counts
saturating at 65,535, a count strobe in the first access cycle of a read, and IRQ bit 12
for a guard reset and an EvAcPathError record. The receiver mute is checked term by
term: no map, a map with the path off, the acoustic map from two cycles after its
compute tick, RCV_MUTE and RUN (two cycles after the write), each fault strobe (two
cycles), map CRC and watchdog faults (muted) against the RAM, loudness, framer and link
faults (still playing while ``mute_o`` is high), ALIGN_INIT (one cycle), the soft reset
(every cycle after a reset cycle, by a monitor) and the block reset. The mute timing
comes from the testbench's own record of the cycles of its writes and strobes. AC_FAULT,
AC_COUNTS, the volume and the tap address survive the soft reset and are cleared by the
block reset. The coefficient case writes words 1,535 to 1,663 with auto increment,
refuses 1,664, refuses a filter word while running and serves fitted words then, and
reads a fitted word in the first cycle after a soft reset while running. The scrub case
plants a double error in fitted word 1,600 that must not give EvFaultRamDed, and checks
that the sweep reaches word 1,663. The scrub abort case holds every grant back so that a
read waits on the port, then starts the RAM clearing and later a soft reset. The request
must fall one cycle after each starts and stay low while it lasts, and the next read
must be of the same word.

The bound checkers ``blw_apb_regs_chk``, ``blw_ac_regs_chk``, ``blw_control_chk``,
``blw_fault_ctrl_chk`` and ``blw_event_log_chk`` run in ``tb_control``, and
``blw_map_checker_chk`` runs in both testbenches.

The hold of the soft reset behind a running coefficient access is not tested in the
unit testbench (the APB port cannot create that case, so only the bound checker watches
it). The unit runs at the top level in every test of the top-level list.
