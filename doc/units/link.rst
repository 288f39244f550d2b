Scheduler, forward link framer and link supervisor
==================================================

The playout side turns each pulse list from the selector into one forward frame per
slot. The scheduler (``blw_scheduler``) holds two pulse lists. The selector fills one
after every compute tick while the other plays, one entry per slot, and at the playout
boundary, the first slot tick after the compute tick, the filled list takes over. Every entry is checked again as it issues, because
a map swap or a run-time disable can arrive after the list was computed. The framer
(``blw_link_framer``) takes the slot content on the slot tick, checks a pulse once more
against the playout map, and sends a 64-bit frame starting at phase 8 of the slot.
Frames are sent back to back, so the line carries one frame in every slot. The link
supervisor (``blw_link_super``) decodes the back telemetry, keeps the link state and
hands the framer its RELOCK and host command frames.

Pulse lists
-----------

A list has 24 entries indexed by slot position. An n-of-m list packs its pulses into
the first positions, and a CIS list puts each channel at its place in the stimulation
order and leaves a gap where a channel is not a candidate. Each entry holds an
electrode and a level with a valid bit, and the list carries these tags:

========== ===============================================================================
Tag        Meaning
========== ===============================================================================
open       the list was started by a compute tick and has not seen ``done`` yet
complete   ``done`` arrived, with the entry count in ``count``
bank       compute map bank, read in the cycle after the compute tick
map valid  the compute map view was valid in that cycle
armed      ``release_armed`` was high on the compute tick
poisoned   a ``fault_pulse`` came between the compute tick and the playout boundary, or
           the list was found late at its boundary
flushed    ``mute`` rose after the compute tick
late       at this list's compute tick the filterbank pass was still busy, or the
           previous list was open and its pass had started
started    the filterbank was busy in the cycle after the compute tick, so the pass of
           this list started (not set for a late list)
watched    started with a valid map and not flushed, so an overrun of this list is
           logged (a late list inherits it from the list whose pass overran)
========== ===============================================================================

A list is clean when it is armed and not poisoned. The compute tick always opens the
list that is not playing and clears its valid bits and tags. The selector then sends
entries with ``valid`` and closes the list with ``done`` and the count, which may come
alone or with the last entry. ``ready`` is low on the compute tick, so an entry or
``done`` offered in that cycle is held by the selector and lands in the new list.
Entries and ``done`` that arrive while no list is open are accepted and dropped.

A pass that is still running at the next compute tick would send its remaining entries
into the new list, and we cannot tell them apart from a new pass. The new list is
therefore marked late and never plays, and its own pass is skipped. A pass still busy
at the compute tick after that marks the next list late too, so a list that plays never
holds entries of two passes.

At the playout boundary the scheduler looks at the list filled since the last compute
tick and takes the first rule that applies:

#. Poisoned: the frame plays idle and ``EvListPoisoned`` is raised.
#. Flushed (also by a mute that rises in the boundary cycle) or computed without a map:
   the frame plays idle and no event is raised.
#. Late, not complete, or a ``count`` that differs from the number of entries received:
   the frame plays idle, the list is marked poisoned, and ``EvListOverrun`` is raised
   when the list is watched and no mute rises in the boundary cycle.
#. Not muted: the list plays.
#. Muted, ``release_armed`` high and the list armed: ``release_ok`` is asserted in the
   boundary cycle and the list plays. Control clears ``mute`` on the same edge.
#. Otherwise the frame plays idle.

Mute
----

A rising ``mute`` flushes both lists and stops the playing list at once, so every
following slot is idle. Lists opened while ``mute`` stays high are not flushed, which is
how a release can happen at all. For example, after a double-bit error the list being
filled is poisoned by the ``fault_pulse`` and flushed by the mute. The host clears the
fault, control raises ``release_armed`` once its release conditions hold, and the first
list whose compute tick sees ``release_armed`` high is armed. If no fault comes before
its boundary, that list releases the mute there. A fault after ``done`` still poisons the
list, because the map swap model showed that a list finished before a fault could
otherwise be released once the host clears it.

Slot issue
----------

On every slot tick the scheduler presents one slot on ``blw_slot_if`` with ``valid``
high for that cycle. ``first_slot`` is set on the boundary slot, whether the frame plays
or not. Position 0 is the boundary slot, and the position counts up with every slot
tick. A slot is idle when no list plays, when the block is muted (except in the release
cycle), when the entry at that position is not valid, or when the position is F or more
for the playing map.

An entry that is present is checked in this order. The first failing check turns the
slot idle and raises ``EvPulseDropped`` with the reason in ``arg[11:8]`` and the
electrode in ``arg[4:0]``.

====== ======== ===================================================================
Reason Name     Check that failed
====== ======== ===================================================================
1      bank     the map view is valid and its bank equals the list's bank tag
2      disabled the electrode is below 24, enabled in the map and clear in ``elec_disable``
3      interval slots since the electrode's last issued pulse reach ``min_interval``
4      repeat   the electrode has not issued a pulse earlier in this frame
5      count    fewer than ``pulses_per_frame`` pulses have issued in this frame
====== ======== ===================================================================

The interval is counted in slot ticks from the slot of the last issued pulse, so with
``min_interval`` = 4 a pulse on electrode 3 in slot 10 allows the next one from slot 14.
The counter saturates at 255 and starts saturated after reset. Only pulses that the
scheduler issues count. A pulse that the framer later drops still counts, which errs on
the safe side.

The playout map view switches one cycle after the boundary, so at the boundary slot it
still shows the old map. The checks of the boundary slot therefore read the compute map
view, which already holds the map of the list about to play, because the compute side
switched on that list's compute tick and the next compute tick is at least four slots
away. Every other slot reads the playout view. ``elec_disable`` is read live.

Framer
------

The framer latches the slot content when ``valid`` is high at phase 0. The final check
runs in three pipeline stages. In the cycle after the slot tick it reads the playout
map, which by then shows the new map at a boundary, and looks up the current of the
level with ``blw_current_pkg::blw_current``. The next stage multiplies the current by
``phase_width`` and the third compares. A pulse passes when the map is valid, the
electrode is below 24 and enabled in the map, the level is at most the electrode's C
level, and current times phase width is at most its charge limit. The comparison
includes equality. A pulse whose electrode is set in ``elec_disable`` goes out as IDLE
without a fault, because a host write can land between the scheduler's check on the slot
tick and ours one cycle later.

At phase 8 the frame kind is chosen:

* STIM when the slot carries a pulse, the final check passed and ``mute_i`` is low in
  that cycle.
* CMD when the slot had no pulse and a command was taken on the slot tick.
* IDLE otherwise. A pulse that fails the final check goes out as IDLE and raises
  ``EvFaultFramer`` with the level in ``arg[7:0]`` and the electrode in ``arg[12:8]``.
  A pulse on a run-time disabled electrode goes out as IDLE with no event.

A command is taken with ``ready`` in the slot tick cycle, and ``ready`` is high only in a
cycle where the slot is valid and carries no pulse. A slot whose pulse is later turned
into IDLE by the final check or by ``mute_i`` does not take a command. The reserved
field of a command is sent as zero.

Frame timing and format
~~~~~~~~~~~~~~~~~~~~~~~

``link_tx_o`` is a register loaded on ``chip_en``. Chip k of the frame for slot s is
loaded on the ``chip_en`` at phase 8 + 20k and is on the line from phase 9 + 20k to
phase 28 + 20k, so chip 127 ends at phase 8 of the next slot, where the next frame
begins. After reset the line is low until the first frame, which starts at phase 8 of
the first slot tick the framer sees.

The frame is 16 sync chips (E355, MSB first, sent raw) followed by 56 Manchester bits,
a 1 sent as chips 1 then 0. The bits are the type nibble {``first_slot``, 0, kind}, the
36-bit body and the CRC-16 of those 40 bits, all MSB first. The CRC is computed by
``blw_crc16`` one bit at a time as each data bit leaves, and it replaces the head in the
shift register after the last chip of bit 39. The STIM body is electrode, level,
``phase_width``, ``phase_gap``, polarity 0 and six zero bits, the CMD body is sequence,
opcode, argument and four zero bits, and the IDLE body is zero.

Link supervisor
---------------

The supervisor is built around the back-telemetry receiver ``blw_bt_rx``, which gives
one valid or one error strobe per back frame with its kind, number and payload. The
receiver takes 16 samples per chip on ``bt_sample_en`` and leaves chip recovery, the
sync search, the Manchester pairs and the CRC to the library's ``blw_chip_decoder``,
which the binaural receiver shares. It only registers the strobes and the 24 head bits.
The rules at the ports are in the interface specification (Back telemetry, Link
supervisor).
Inside, a few counters carry them, all stepped by the slot tick:

======================  ====================================================================
Counter                 Rule
======================  ====================================================================
silence                 slot ticks since the last valid strobe. The link is lost at the
                        ``bt_timeout``-th (36 for 0, above 36 or no map) unless a valid
                        strobe falls in that tick's cycle.
RELOCK timer            loaded with 36 by any reset, so the first RELOCK waits out 36
                        quiet slots, with 35 by the slot tick that sends a RELOCK, so an
                        unanswered one repeats on the 36th tick after it, and cleared on
                        entering the lost state, so a dropped link sends at once
good frames             valid frames since the relock ack, 4 lock the link
command timer           slot ticks since the head command's frame, against ``cmd_timeout``
failures                host commands failed in a row, 15 drop the link to lost
valid frames in a row   ``LINK_STATUS.VALID_FRAMES``, cleared by an error strobe and by the slot
                        tick that makes 8 ticks without a valid frame
======================  ====================================================================

A RELOCK waits for its answer from its slot until the next RELOCK is sent, and only a
relock ack with its number moves the link to relocking. Host commands wait in a
``blw_fifo`` of four entries, and only the head is in flight. Its number is taken from
the shared counter when it is first sent and kept for its retries. When it ends, the
supervisor updates ``LAST_DONE``, ``LAST_FAILED`` and ``LAST_SEQ`` and raises
``link.cmd_end`` for one cycle as they change, which sets ``IRQ_STATUS.CMD_DONE`` in
control. The events (``LinkLost``, ``LinkLocked``, ``CmdFailed``, ``CmdDone``,
``BtCrcError``) have one place each, and the port shows the first that is held in that
order. The places and the port run on ``blk_rst_ni``, so a soft reset keeps what they
hold. The supervisor raises ``LinkLost`` for every lock that it ends itself, also in
the last cycle before a datapath reset. A lock that is still held when the reset starts
is ended by the reset, the supervisor raises nothing for it, and the control unit logs
it. ``blw_bt_rx`` registers its error strobe, so a CRC error found in the cycle before
the reset raises ``BtCrcError`` in the reset's first cycle.

The head is offered to the framer while locked, but not in a cycle in which the silence
timeout or a status frame with the locked bit 0 ends the lock. A head taken in that
cycle would go out in the slot of the loss and carry its sent mark into the lost state.
There it would miss the failure at the loss and be sent again after the re-lock with
its old number, which the implant no longer remembers. The 15th failure in a row needs
no such term, because it only ends a head that waits for its ack.

Ports
-----

``blw_scheduler``:

=============== ========= ==========================================================
Port            Direction Description
=============== ========= ==========================================================
``clk_i``       in        clock
``rst_ni``      in        datapath reset, synchronous, active low
``blk_rst_ni``  in        block reset alone, for the event places and port
``tick``        dst       ``slot_tick``, ``compute_tick``, ``playout_tick``, ``frame_count``
``list``        rx        pulse list from the selector
``compute_map`` unit      compute side map view
``playout_map`` unit      playout side map view
``mute``        play      ``mute``, ``release_armed``, ``fault_pulse`` in, ``release_ok`` out
``slot``        tx        slot content to the framer
``events``      src       ``EvPulseDropped``, ``EvListOverrun``, ``EvListPoisoned``
=============== ========= ==========================================================

``blw_link_framer``:

=============== ========= ==========================================================
Port            Direction Description
=============== ========= ==========================================================
``clk_i``       in        clock
``rst_ni``      in        datapath reset, synchronous, active low
``blk_rst_ni``  in        block reset alone, for the event places and port
``tick``        dst       ``slot_tick``, ``slot_phase``, ``chip_en``
``slot``        rx        slot content from the scheduler
``cmd``         rx        command from the link supervisor
``playout_map`` unit      playout side map view
``mute_i``      in        mute from control, gates STIM frames at phase 8
``link_tx_o``   out       Manchester chip stream
``events``      src       ``EvFaultFramer``
=============== ========= ==========================================================

Both units hold one event at a time. At most one event arises per slot and control takes
it within a few cycles. An event that arrives while the previous one is still waiting,
or a second scheduler event in the same cycle, is dropped and reported on the port's
``lost`` count, so it adds to ``EVENT_COUNT.DROPPED``. An event raised in the cycle in
which the previous one is taken takes its place.

Checkers
--------

``blw_scheduler_chk`` asserts that ``slot.valid`` is high exactly on slot ticks, that
``stim`` comes only with ``valid``, that ``first_slot`` comes only with a playout tick,
that no electrode issues twice in one frame, that no pulse issues while muted except in
the release cycle, and that ``release_ok`` comes only on a playout tick while muted. On
the list it asserts that an offered entry is held while ``ready`` is low, that positions
are below 24 and written once per list, that nothing follows ``done`` before the next
compute tick, that ``count`` equals the entries sent, and that ``ready`` is low on the
compute tick. ``blw_link_framer_chk`` asserts that no STIM frame starts while
``mute_i`` is high, that every STIM frame has an enabled electrode and a level at most
its C level and an electrode that was not disabled at run time in the framer's check
cycle, that a command is taken only in a valid slot without a pulse, that the line
changes only in the cycle after ``chip_en``, and that the kind is never 3.
``blw_link_super_chk`` asserts that the state is one of the three and locks only from
relocking after four good frames, that a RELOCK goes out only while lost and a host
command only while locked and never in the cycle that ends the locked state, that a
command frame is held while not taken (a command that ends while its retry waits gives
way to the next head, which has not been sent yet), that an offer is withdrawn only at a
change of state, in the cycle that ends the locked state or after the end of a command,
that a retry keeps its number and the retries stay within ``cmd_retries``, that done and
failed never meet, the queue rules, that the receiver never gives both strobes at once,
and how ``VALID_FRAMES`` steps. All three check that a pending event is held until
taken.

Verification
------------

``tb_scheduler`` runs 6,000 slots of 128 cycles (the scheduler never reads the slot
phase) against a behavioural model of the rules above, written in the testbench. The
model keeps its own lists, reads the map it gave each list instead of the map views,
and checks every slot's content, ``release_ok``, ``ready`` and every event. The stimulus
has random maps of F from 6 to 20 slots that swap on about a third of the compute ticks
(compute view on the compute tick, playout view on the boundary), random lists with
gaps, repeats and more pulses than the count allows, run-time disables, selector passes
that finish after the boundary or after the next compute tick, faults, host mutes and
releases, a playout view on the wrong bank for a whole slot, and two resets in mid-pass.
A reset flushes both lists, but the boundary of the last compute tick before it still
comes. The first reset follows a fault by one cycle, so the list it flushes was
poisoned and must play idle at that boundary without ``EvListPoisoned``, because the
reset clears the mark. The second reset is followed by a fault that must poison the
flushed list waiting for that boundary. The test also fails if a drop reason, an
overrun, a stale list, a poisoned list, a list poisoned after a reset, a poisoned list
cleared by a reset, a list flushed by a mute or a release was never reached. One host
mute is placed between a compute tick and its boundary, so that every run reaches a list
flushed by a mute.

``tb_framer`` runs 400 slots at full timing with its own Manchester decoder and CRC-16.
It checks that the line is low before the first slot and after a reset, that the line
changes only at chip boundaries starting at phase 9, and for every frame the sync
chips, the Manchester coding, the type and body against a model of the kind rules, and
the CRC. Charge limits are set at exactly current times width of a chosen level and one
below it, and ``mute_i`` toggles around phase 8. In about one slot in eight the
electrode of a pulse that passed the check is disabled between the framer's check and
the frame start, and that pulse must still go out. The bound checker therefore judges a
STIM frame against the disable mask of the framer's check cycle, not of the frame start.
The expected charge uses the same generated current table as the design, so a wrong
table entry would not be found here.

``tb_link_super`` drives ``bt_rx_i`` from an implant model that answers RELOCK and host
commands, queues its replies and reports impedances, and takes the forward frames from
the supervisor through a framer stand-in. In turn it runs the boot quiet time, a
command, frame errors and Manchester violations, a status frame with the locked bit
clear, one-sample glitches in every chip, a missing frame, impedance reports, retries up
to a failure, a command waiting behind pulses, a coil taken off three times
(``bt_timeout`` 24, 12 and 200, which counts as 36), a soft reset with a relock ack on
its way, 15 failed commands in a row, late acks, a command that waits behind pulses
until the idle slot whose tick loses the link (once by the silence timeout and once by a
status frame with the locked bit 0 whose strobe the testbench moves onto that tick), a
late ack of a command whose retry waits for an idle slot, 400 slots of random traffic,
saturating counts and an event burst against a stalled event port. It checks that the
lock drops at exactly the ``bt_timeout``-th slot tick after the last valid strobe, that
every unanswered RELOCK repeats exactly 36 slots after it while all slots are idle, that
the first RELOCK after every reset goes at the 37th slot tick counted from the first
cycle out of reset, that a queued command goes out in the first idle slot whose tick
follows the end of the one before it, that no host command is handed over in the cycle
that ends the lock, and every command number, retry, ack, status field and event against
its own bookkeeping.

The three testbenches run on seeds 1, 2 and 3 under the simulator and under Verilator
(``make test-unit TESTS="scheduler framer link_super"`` and ``make test-unit-verilator``
with the same names), and all nine runs of each pass. The scheduler's list handover and
overrun rules also have the formal proofs of :doc:`../formal`, and the framer and the
supervisor have none. At unit level the framer does not run against the supervisor, and
the two meet in every test of the top-level list.
