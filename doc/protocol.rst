Protocol models
===============

Three parts of the block keep state on both ends of a lossy path or across a pipeline,
and a wrong rule in any of them shows up only in rare orderings. The link supervisor and
the implant agree on re-lock and command numbers over two lossy channels, the map swap
moves two views of the map banks while the scheduler plays lists computed a frame
earlier, and the two sides of the binaural link share a slot count, a timed commit and a
mailbox. We model-checked all three in Murphi. This page says what each model contains,
what it checks and leaves out, and every rule we had to add because the checker found a
counterexample.

``make model`` runs the models with rumur (the generated C is compiled with ``-O2
-mcx16``), then the link model again at the RTL's sizes, then one copy of a model per
counterexample with the rejected rule switched back in, two copies that stop on the
transitions of the implant's locked bit, and the copies of the binaural models described
in `Binaural link models`_. Each copy must stop with the expected message, so the run
also shows that the checks can fail and that those transitions are reached. The target
is not part of CI.

Link protocol model
-------------------

The message model (``link_protocol.m``) has the supervisor, the control unit's mute, the
implant and two channels. The forward channel carries RELOCK, command and STIM frames,
and the back channel carries status, ack and relock ack frames. Both are FIFOs of two
frames, in order, and either can lose the frame at its head at any time. A frame with a
CRC error counts as lost, and a back frame that the supervisor sees as a CRC error also
drops it from the relocking state. The back channel also stands for the implant's queue
of replies, and a reply that finds it full is lost. The coil can be taken off and put
back at any time, and while it is off nothing is delivered and the implant sends
nothing.

The supervisor follows the states of the link supervisor in :doc:`interface` (lost,
relocking, locked). In the lost state it sends RELOCK with a new number and waits for a
relock ack with that number. It then counts valid back frames and locks. One host
command at a time waits in the queue. It is sent only while locked, takes a new number
on its first transmission, is sent again with the same number when its timer expires,
and fails after its last retry. The implant executes a command whose number equals the
one it remembers only once and acknowledges it again. A RELOCK clears the remembered
number and is always acknowledged. A soft datapath reset can hit the supervisor at any
point. It restarts in the lost state with number 0, drops the queued command and cuts
the forward frame on the air, while the implant and the back channel keep their state.

The implant also keeps the locked bit of its status frames. Any forward frame that
reaches it sets the bit, and so can an IDLE frame, which the channel does not hold, so
the bit may rise at any time while the coil is on. The bit may fall at any time, because
the model does not count the frames the implant misses, and it falls when the coil is
taken off. A status frame carries the bit as it was when the frame entered the back
channel, so a frame already on its way still reads 0 after the implant has heard a
RELOCK. A status frame with the bit clear moves the supervisor from relocking or locked
to lost, and in the lost state it is one more valid frame.

No check failed once the bit was in the model, at either size. To show that both new
transitions are reached, ``make model`` also runs two copies of the small model
(``unlocked_relocking`` and ``unlocked_locked``), each of which stops with an error where
a status frame with the bit clear finds the supervisor relocking or locked.

Each receive handler lists every message kind for every state. A message that the state
does not expect stops the run.

Timers are not counted in the model. The link-loss timer can expire in any state but
the lost one whenever no back frame is in the channel or the coil is off, which covers
every pattern of loss. The command timer and the RELOCK repeat timer expire only once
neither their frame nor its answer is still in a channel. That is the timing contract
that the RTL must keep (see `Decisions`_).

Checks:

* The supervisor is locked whenever the mute is released, and a STIM frame is only sent
  while locked.
* A host command is sent only while locked, and its transmissions stay within
  ``1 + cmd_retries``.
* The implant executes each host command at most once, and it never takes a new
  command for a repeat. A ghost issue number on every command frame makes both
  checkable.
* A command counts as done only if the implant executed it.
* No state is stuck (rumur's deadlock check).
* From every reachable state, a state in which the link is locked can be reached. Losses,
  coil-off, resets and status frames with the locked bit clear are unbounded, so this
  holds once the channels deliver again, however many losses came before.

The ghost flag of a command that is neither queued nor in the forward channel is never
read again, so the model undefines it. States that differ only in such flags are then
one state, which keeps the full-size run well inside its five-minute limit.

Sizes and run times (``make model``, 8 threads):

==========================  ==========  ===========  ==========  =========
Run                         Numbers     Frames to    States      Time
                                        lock
==========================  ==========  ===========  ==========  =========
``link_protocol``           4           2            145,704     2 s
``link_protocol_full``      16          4            5,439,912   63 s
==========================  ==========  ===========  ==========  =========

The times were taken on the shared build machine while other jobs ran (a load of about
30 on 8 cores). Before the binaural models were added, the whole of ``make model``, every
copy included, took 2 min 1 s.

Both runs have one retry, two frames per channel and four ghost issue numbers. Four
sequence numbers collide the same way as sixteen: every counterexample below needs a
number to come round again, and with four it does after three new commands instead of
fifteen. The full-size run is the same model with 16 numbers and 4 valid frames.

The model leaves out:

* timing in slots. The link loss timeout of at most 36 slots, the RELOCK repeat interval
  and ``cmd_timeout`` appear only as the order in which events may happen, so the 2 ms
  mute and 20 ms resume targets are measured in the testbenches, not here.
* more than one host command. The four-entry queue serves its head only, so later
  entries only wait and cannot change the protocol.
* the opcode echo in acks and impedance reports, which change no state of the protocol.
* how many forward frames the implant must miss before it clears its locked bit, and
  how soon it sets the bit again. The model lets the bit fall at any time and rise on any
  forward frame, which contains every timing the implant can have.
* the order of an IDLE frame against the frames in the forward channel. An IDLE frame
  may reach the implant at any time while the coil is on.
* more than one retry, which adds transmissions of the same number and no new ordering.

Map swap model
--------------

The pipeline model (``map_swap.m``) steps through four cycles of every slot: the slot
tick, the cycle after it, the compute tick and the cycle after that. Host writes and
commits, the checker's verdict, faults, fault clears, the end of a clean CRC sweep, link
loss and the selector's ``done`` may come between any two of them. Frames are 2 or 3
slots long (the map sets F), there are two banks, a list holds one or two pulses, and
the no-map compute tick comes every 3 slots instead of 6.

The swap follows the control unit's logic exactly. A passing commit makes the swap
pending, the compute side takes the staging bank on the next compute tick, and the
playout side follows on the next playout boundary, with the new view from the next
cycle. With no map in use both sides switch on the compute tick. Staging writes and
commits are refused while a check runs or a swap is pending. The scheduler keeps two
lists with the tags of :doc:`units/link` (open, complete, bank, map valid, armed,
poisoned, flushed, stale) and applies its boundary rules in their order. Its bank check
reads the compute view in the boundary slot and the playout view in every other slot,
which is the only bypass the design has. The framer reads the playout view in the cycle
after the slot tick and sends no STIM frame while muted. Control mutes on a fault or a
link loss, and a mute that rises flushes both lists.

Checks:

* Every frame plays whole under one map. When a frame starts, the model records the
  bank, its ghost version and its F from the list's tags. Every STIM frame of that
  frame must then see the same bank and version in the playout view, and the next
  boundary must come exactly F slots later.
* A bank in use is never written. A staging write must not hit the compute bank, the
  playout bank or the bank of a list that can still play.
* No poisoned list plays, and no STIM frame comes from a list whose pass saw a fault, or
  that was computed while a fault was set or before the clean sweep. The second part
  is kept by a ghost flag that does not use the scheduler's tags.
* The mute is released only while the release conditions hold.
* No state is stuck, a pending swap always completes, and the mute can always be
  released.

``map_swap`` explores 1,197,712 states in 20 s (``make model``, same machine and load as
above).

The model leaves out the pulse checks at issue other than the bank (electrode, interval,
repeat, count), run-time electrode disables, the map contents other than F, a pass
that runs across two compute ticks (the scheduler does not detect it, as
:doc:`units/link` notes) and host mute and RUN, which act like a link loss.

Decisions
---------

These rules were fixed while writing the models, some of them because of the
counterexamples that follow.

#. The supervisor waits 36 slots after any reset before it sends its first RELOCK
   (`reset_no_quiet`_). Replies that the implant queued before the reset have all
   arrived or been lost by then, because the implant holds at most four replies and
   sends one every 6 slots.
#. A relock ack is expected in every state. Only one that carries the number of the
   last RELOCK, and arrives in the lost state while that RELOCK waits for its answer,
   moves the supervisor to relocking. Any other counts as a valid frame and is otherwise
   ignored (`relock_ack_while_locked`_).
#. The relock ack itself does not count towards the four valid frames.
#. The RELOCK repeat interval is 36 slots, longer than the longest wait for a relock
   ack (one forward frame, the back frame on the air, four queued replies and the ack
   itself, 31 slots). A new RELOCK takes a new number.
#. ``cmd_timeout`` must exceed the same 31 slots, so that no ack of an earlier
   transmission is still on its way when a number is used again
   (`untimed_retry`_). The map checker rejects a map with a ``cmd_timeout`` below 32
   (``RejCmdTimeout``).
#. A command waiting for its ack when the link is lost fails at once and is not
   retried after the re-lock. Commands still queued stay queued.
#. After 15 host commands in a row have failed, the supervisor drops to the lost state
   and re-locks (`fail_no_relock`_). Fifteen is the number of sequence values less
   one.
#. An ack completes a command only in the locked state and only when both its number
   and its opcode echo match.
#. A back frame with a Manchester violation in its data is treated like a CRC error.
#. A fault poisons the list being filled until the list's playout boundary, not only
   until its ``done`` (`poison_to_done`_). The scheduler poisons every list that has not
   started playing.
#. The lock check for STIM frames is made when a frame starts. A STIM frame already on
   the air when the lock drops still reaches the implant (`stim_at_implant`_).

Supervisor constants
--------------------

The RTL (``blw_link_super``) keeps the model's rules with these values. A map field
outside the listed range falls back as shown, and so does every field while no map is
in use.

=======================  ==============================================================
Quantity                 Value
=======================  ==============================================================
Link loss timeout        ``bt_timeout`` slots for 1 to 36, else 36 slots (1.5 ms)
Quiet time after reset   36 slots before the first RELOCK
RELOCK repeat interval   36 slots after the last RELOCK, while no relock ack came
Frames to lock           4 valid back frames after the relock ack
Command timeout          ``cmd_timeout`` slots after the transmission slot (32 to 255 in
                         an accepted map), 36 slots without a map
Retries                  ``cmd_retries``, none without a map
Failures before re-lock  15 host commands in a row
=======================  ==============================================================

The link loss timeout counts slot ticks since the last valid back frame. RELOCK goes out
in the first idle slot after the lost state is entered, so a link that drops is re-locked
without waiting for the repeat interval. ``CMD_STATUS.WAITING`` is set by a slot tick at
which the head command could not go out because the slot carried a pulse. Each event
kind is held once. A second frame error before the control unit takes the first is
logged as one ``BtCrcError``.

The supervisor also counts valid back frames in a row for ``LINK_STATUS.VALID_FRAMES``.
Every valid frame adds one, up to 255, whatever its kind. A frame with a CRC error or a
Manchester violation clears the count, and so does a missing frame, which is a slot
tick that makes 8 slot ticks since the last valid frame. The implant sends a frame
every 6 slots, so a running link never reaches 8, even with the implant's clock a few
percent off. For example, when the coil is taken off just after a valid frame, the
count holds for 7 slots and reads 0 one slot later. The count has no part in the lock
rules.

Counterexamples
---------------

Each counterexample below has a test case of the same name. The supervisor's
testbench (``dv/tb/link_super``) runs ``reset_no_quiet``, ``fail_no_relock`` and
``untimed_retry`` as directed cases, and ``relock_ack_while_locked`` happens within
``reset_no_quiet``. The scheduler's testbench (``dv/tb/scheduler``) poisons a list on a
fault that comes after its ``done``, which is the ``poison_to_done`` rule at unit level.
``stim_at_implant`` needs the framer, the scheduler and control, so it belongs to the
top-level tests and is not run yet.
``make model`` runs the other five against the models with the old rule, and
``relock_ack_while_locked`` is described only, because its old rule was a wrong error
check rather than a design choice.

relock_ack_while_locked
~~~~~~~~~~~~~~~~~~~~~~~

The supervisor sends RELOCK 0 and the implant answers. A soft reset comes before the
ack arrives. After the reset the supervisor sends RELOCK 0 again, and the old ack
arrives and moves it to relocking and then to locked. The ack of the second RELOCK 0
then arrives in the locked state. We first treated that as an unexpected message. It
is harmless, because the implant's number was cleared by either RELOCK, so a relock
ack is now ignored outside the lost state.

reset_no_quiet
~~~~~~~~~~~~~~

The supervisor sends RELOCK 0 on either side of a soft reset, so the implant queues two
relock acks with number 0. The first locks the link, and command 1 is executed, so the
implant remembers 1. A second soft reset follows, the new RELOCK 0 is lost, and the
second old ack locks the link again. The first new command again gets number 1, and the
implant takes it for a repeat and never runs it. The quiet time after reset (decision 1) lets
the old ack arrive while no RELOCK waits, so it is ignored.

fail_no_relock
~~~~~~~~~~~~~~

While locked, command A with number 1 is executed. The next three commands (numbers 2,
3 and 0 in the model) are lost on the forward channel on every try and fail. The fifth
command gets number 1 again, and the implant, still remembering 1 from A, takes it for a
repeat. With sixteen numbers the same happens after fifteen failures. Decision 7 makes
the supervisor re-lock first, which clears the implant's number.

untimed_retry
~~~~~~~~~~~~~

With timers that may expire while their frame or its answer is still in a channel, the
supervisor gives up on RELOCKs and sends new ones until a number comes round while an
old relock ack with that number is still queued. That ack locks the link although the
implant never saw the newer RELOCKs, and a lost RELOCK lets a command be taken for a
repeat of one executed before. Decisions 4 and 5 rule this out by timing. For host
commands the map checker keeps ``cmd_timeout`` above 31 slots.

stim_at_implant
~~~~~~~~~~~~~~~

A STIM frame is sent while locked, the link-loss timer then expires, and the frame
reaches the implant after the supervisor has left the locked state. The mute stops
every later STIM frame, so at most the one frame on the air arrives this way. We kept
the check at the frame's start (decision 11) rather than add a delay to every STIM
frame.

poison_to_done
~~~~~~~~~~~~~~

The block is muted and a list is computed with ``release_armed`` high, so it is armed.
Its pass finishes, and then a fault arrives. The mute is already high, so nothing is
flushed, and the list completed before the fault, so it is not poisoned either. The host
clears the fault and a clean sweep ends (about 256 cycles) before the list's boundary,
so the boundary releases the mute and plays a list computed before the fault. The
release rules require a list from a pass that started after the clear. With decision 10
the fault poisons the list and it plays idle.

Supervisor testbench
--------------------

The testbench drives the supervisor with its own timebase, a framer stand-in that
offers each slot idle or with a pulse, and an implant written from :doc:`interface`. The
implant encodes its back frames with its own CRC-16 and Manchester coder, puts a relock
ack ahead of its other replies, holds at most four replies, executes a repeated number
only once, and counts every execution per host command, so the testbench flags a
command run twice or taken for a repeat. It checks every command frame against the
numbering rule, the retry spacing and count, the lock rule and the events.

==========================  ===========================================================
Case                        Checks
==========================  ===========================================================
``boot``                    quiet time, RELOCK 0, lock after four frames, ``LinkLocked``
``command``                 a status poll sent once and done, ``LAST_SEQ``
``frame_errors``            two CRC errors and one Manchester violation, three events,
                            lock kept
``implant_unlocked``        a status frame with the locked bit 0 drops the lock at once,
                            ``LinkLost``, re-lock through a RELOCK
``glitches``                a one-sample glitch at a random place in every chip of three
                            frames, no error event, the valid-frame count goes on
``report``                  impedance reports reach the report port field by field
``retries_to_failure``      acks dropped, three transmissions at least ``cmd_timeout``
                            apart, one execution, ``CmdFailed``
``waiting``                 every slot carries a pulse, the command waits with
                            ``WAITING`` set and goes out when a slot is idle
``coil_off``                lock drops one timeout after the last valid frame, the
                            waiting command fails, the queued one stays and runs after
                            the re-lock, re-lock within 20 ms of restoration
``reset_no_quiet``          two soft resets around a RELOCK, the old ack is ignored, a
                            new command after the reset runs
``fail_no_relock``          15 failed commands force a re-lock, the next one runs
``untimed_retry``           acks later than ``cmd_timeout``, retries are not executed
                            again and late acks complete nothing
``random``                  400 slots with forward losses, back frame errors, pulses,
                            pushes and event backpressure
``event_burst``             three bad back frames while the event port is stalled, one
                            ``BtCrcError`` taken and two counted on ``lost``
==========================  ===========================================================

The testbench passes on seeds 1 to 3 under the simulator and under Verilator
(``make test-unit`` and ``make test-unit-verilator`` with ``TESTS=link_super``). The ``glitches`` case fails with the receiver that took one sample
in the middle of each chip, which loses the first glitched frame.

Binaural link models
--------------------

The binaural link is checked in two models, because one model of the whole link ran
past five minutes. ``binaural_lock.m`` has the link states, the roles, the shared count
and the timed commit, and ``binaural_mail.m`` has the mailbox. In both, the two sides'
slot ticks are never more than one apart, and each direction has a channel that holds
one frame. Every slot tick sends a frame, and a newer frame pushes the older one out, as
the modem's fixed delay does. A frame in a channel can be delivered good, delivered with
a CRC error, or lost. The receive handlers take every frame in every state, and the one
frame that no state expects, a mailbox byte with number 0, stops the run.

Both models follow the up and down rules of :doc:`interface`, with two good frames in a
row to go up instead of four and the link down at the third slot tick after the last
good frame (``DOWN_SLOTS`` = 1). The up rule does not look at ``count_low``, so the
models go up in every case the RTL does and in a few more.

Lock model
~~~~~~~~~~

The lock model starts with a leader and a follower, two leaders or two followers. The
mirrored pair adds nothing, so side 0 is the leader of a complementary pair. The lock
conditions are those of the specification. The follower's alignment (``PHASE_ERROR``
in the lock window) is set by a rule that may fire whenever the follower is up and its last
good frame came from a leader, which stands for the end of any step or pull-in. It is
cleared when the follower goes down and when the leader's grid moves. At each lock the
follower learns the count of the leader's slot that lines up with its own slot, which
the model takes from the leader's count and the skew.

Counts are kept modulo 8 and relative to side 0's count, so each state holds only the
difference. The follower keeps its shared count only, because nothing else reads its
``TIMESTAMP`` or offset. Side 1's host may commit a map timed at any S once per run, with
a window of 2 slots, and may cancel it at any time. Compute ticks come every 2 slots at a
phase chosen at the commit. One of these events can happen per run: a block reset of the
leader, which restarts its count anywhere and moves its grid out of the lock window, or
an ENABLE cycle of either side.

Checks:

* No side locks with equal roles.
* While both sides are locked, the follower's shared count is within one slot of the
  leader's, unless its offset was learnt before the leader's last reset
  (`stale_leader_lock`_).
* A locked follower never keeps an offset from before the leader's reset once it hears
  the leader again. The run assumes that the reset moves the leader's grid out of the
  lock window (`reset_in_window`_).
* A timed commit swaps at the first compute tick at or after S and not before, or it is
  late. A ghost distance to S, moved with every tick and every change of the shared
  count by one slot, decides this without the design's modular comparison. After a jump
  of more than one slot, or with ``COUNT_VALID`` cleared, a pending commit must be late.
* With complementary roles, a state with both sides locked can always be reached. The
  slot ticks are always enabled, so rumur's deadlock check cannot fail here, and this
  property stands in for it.

Mailbox model
~~~~~~~~~~~~~

Side 0 sends and side 1 receives. The host writes a new word whenever the sender is
idle, without a limit. Messages have two bytes instead of four and numbers 1 to 5
instead of 15, and ``count_low`` runs modulo 4 instead of 16. A ghost sequence number,
counted modulo 10, tags each message, and the receiver's ghost follows the last message
that it delivered or counted. One of these events can happen per run: a block reset of
the sender, which restarts its numbers and its count, or an ENABLE cycle of the
receiver, which forgets e. The run assumes that the receiver hears a frame with number
0 between a reset of the sender and the sender's next message (`unseen_sender_reset`_).

Checks:

* A mailbox byte never carries number 0.
* At every frame without a byte, every message that the sender started has been
  delivered or counted exactly once.
* A byte belongs to the next message that is neither delivered nor counted, so no
  message is delivered twice or out of order.
* A delivered word holds the bytes of one message.
* A delivery can always happen again.

Five numbers are the fewest that do not wrap. With four, the receiver can miss the
first byte of one message and the whole of the next three before the sender stops, and
the idle frame that follows counts none of the four as lost.

Sizes and run times (``make model``, rumur with two threads, on the shared build
machine at a load of about 15 on 8 cores):

==================  ===========  ==========  ======================================
Run                 States       Time        Sizes
==================  ===========  ==========  ======================================
``binaural_lock``   1,581,139    51 s        counts modulo 8, window 2, F = 2
``binaural_mail``   4,157,304    94 s        numbers 1 to 5, 2 bytes, counts mod 4
==================  ===========  ==========  ======================================

More than half of each time is rumur's proof of the liveness property. A second run at
a load of about 8 took 47 s and 79 s, and the whole of ``make model``, every copy of
every model included, took 8 min 42 s.

The models leave out:

* chip timing, the phase detector and the step and pull-in arithmetic. Alignment is a
  free rule, so the alignment targets are measured in the testbenches.
* the 32-bit count built from four pieces. A frame's count is whole in the model.
* the AGC pairing, which has no protocol state and is compared bit for bit in the unit
  testbench.
* the host's read of ``BIN_MAIL_RX`` and the lost word that an overwrite counts.
* more than one reset or ENABLE cycle in a run, and the follower's block reset.
* a timed commit on the leader, whose count never jumps, the checker rules other than
  the one on S, and the hosts' agreement on S.
* clearing ENABLE on the sender in mid-message.

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

``make model`` builds a copy of a binaural model for each of these deliberate test
faults, and each copy must stop with the message shown. None of them is a switch of the
design.

============================  ============================================  ==================================================
Copy                          Fault                                         Stops with
============================  ============================================  ==================================================
``bin_equal_roles``           the follower locks to any far side, and the   lock with equal roles
                              role check is off
``bin_jump_not_late``         a jump of the shared count at a re-lock       swapped after a count jump without a late event
                              leaves a pending commit on time
``bin_disable_not_late``      clearing ENABLE leaves a pending commit on    waits for a shared count that is no longer valid
                              time
``bin_only_at_s``             the commit swaps only at a count equal to S   missed its first compute tick at or after S
``bin_swap_early``            the commit swaps one slot before S            swapped before S
``bin_learn_from_frame``      the follower learns the count of the last     shared count off the leader's by more than a slot
                              good frame plus one
``bin_no_realign``            the follower never aligns after the leader's  liveness, complementary roles lock
                              reset
``bin_number_at_write``       a message takes its number at the write       neither delivered nor counted, or counted twice
``bin_no_hold``               a message starts without both sides up        neither delivered nor counted, or counted twice
``bin_no_number_check``       the assembly ignores the number               bytes of two messages spliced
``bin_unnumbered``            the sender never numbers its messages         mailbox byte with number 0
``bin_byte_counts_itself``    a byte frame counts its own number as lost    byte of a message already delivered or counted
``bin_count_not_advanced``    the assembly expects the same ``count_low``   liveness, messages are delivered
============================  ============================================  ==================================================

Two rules of the specification were switched off as well and no check failed. Without
the role check, equal roles still never lock, because a follower locks only to a
leader and a leader only to a locked follower, so ``ROLE_MISMATCH`` only reports the
case. Without the ``count_low`` check on mailbox bytes, no word was spliced, because
bytes with one number and consecutive positions come from one message as long as the
numbers neither wrap nor restart unseen. The check matters only in
`unseen_sender_reset`_.

Binaural findings
~~~~~~~~~~~~~~~~~

Each finding below has a test case of the same name for the unit testbench. The first
four come from the deliberate test faults, and ``make model`` also runs a copy for each
of the last three (``bin_stale_lock``, ``bin_reset_in_window`` and
``bin_unseen_reset``), which drops an assumption of the main runs and must stop with the
counterexample.

commit_relock_jump
^^^^^^^^^^^^^^^^^^

The follower is locked and holds a timed commit one slot ahead. The leader is reset,
its count restarts, and the follower re-locks without going down and learns a count two
slots on. S is then behind the new count, so the next compute tick swaps, and without
the late rule it swaps with no ``TimedLate``. The specification's rule (``TimedLate``
with argument 1) is kept.

mail_number_at_start
^^^^^^^^^^^^^^^^^^^^

The host writes a word while the far side is down, so the message waits. A number
taken at the write is announced by the idle frames, the receiver counts the waiting
message as lost, and when its bytes arrive it counts the numbers round to it again. The
number is taken when the first byte goes out, as the specification says.

commit_at_s_after_tick
^^^^^^^^^^^^^^^^^^^^^^

A timed commit is accepted with d = 0 in a slot whose compute tick has already passed.
At the next compute tick the count is S + 1, so a comparison for equality never swaps.
The swap must come at that tick.

lock_learn_skew
^^^^^^^^^^^^^^^

A follower that learns from the count of its last good frame plus one is off by more
than a slot when the frame waited in the modem or the lock came a slot after the frame.
It must learn the leader's count of the slot that lines up with its own.

stale_leader_lock
^^^^^^^^^^^^^^^^^

After a block reset the leader goes up and locks on follower frames that were sent
before the follower heard of the reset. For a few slots both sides read locked and
``COUNT_VALID``, while the follower's shared count still follows the leader's old count.
It ends at the follower's next good frame from the leader. The main run does not compare
the counts in this window, so hosts should not agree on S in the first slots after a
lock.

reset_in_window
^^^^^^^^^^^^^^^

When the leader's grid after a block reset lands within the lock window of the
follower's, and the frames that the leader sends while down are all lost, the follower
hears the new count without ever losing the link. The model does not carry count bits,
so the main run assumes that a reset moves the leader's grid out of the lock window.
The specification closes the case with the count check of a locked follower (Binaural
link, Shared slot count). ``count_low`` of the first good frame after the gap catches
most restarts, and the whole count of the fourth catches a new count that is a multiple
of 16 away from the old one. The follower then falls to up, learns the offset again at
the next lock and logs ``BinCountJump``. The unit testbench runs both variants.

unseen_sender_reset
^^^^^^^^^^^^^^^^^^^

The sender sends the first byte of message 1 and is reset. The receiver hears none of
the sender's frames with number 0, the sender comes up again, and the last byte of its new message 1
arrives with a ``count_low`` one above that of the old first byte. The receiver delivers
the two halves as one word. In the RTL the counts line up once in sixteen, and the
receiver also counts the restarted numbers as lost messages. The far count's assembly
already requires its frames to follow each other in time, and the same rule on
mailbox bytes would close this case.
