Binaural link
=============

The binaural link (``blw_bin_link``) joins the two processors of a bilateral user
through an external modem on ``bin_tx_o`` and ``bin_rx_i``. It sends one frame per slot
with our role, link state, shared count bits, AGC attenuation and a mailbox byte, and
from the far side's frames it keeps the link state, pulls a follower's slot grid onto the
leader's, gives both sides the leader's slot count, pairs the two AGC attenuations and
delivers mailbox words. The behaviour at the ports and registers is given in the
interface specification (Binaural link).

In ``blw_top`` one ``blw_bin_if`` instance joins the link, the timebase, the AGC and the
control unit. The link and the timebase run on the block reset, so the shared count, the
mailbox and a pending timed commit outlive a soft datapath reset, while the AGC restarts
with the datapath. The timebase's ``stimulating_i`` is high while ``mute_o`` is low or the
receiver plays (``rcv_en_o`` high). The link's event
port is the eighth unit source of the event log, after the supervisor.

Working as a pair
-----------------

Each host sets up its side while the link is disabled (``ROLE``, ``DOWN_SLOTS``,
``MODEM_DELAY`` and ``OFFSET``) and then sets ``ENABLE``. From the next slot on the side
sends a frame at phase 8 of every slot, whether it hears the far side or not. The two
roles do different jobs:

=================  ===============================  =====================================
                   Leader                           Follower
=================  ===============================  =====================================
Slot grid          never moves                      steps, pulls in and tracks
Shared count       its own ``TIMESTAMP``            ``TIMESTAMP`` plus the learned offset
Locks when         up, and the far side is a        up, the far side is a leader that is
                   locked follower                  up or locked, and ``PHASE_ERROR`` is
                                                    in the lock window
``PHASE_ERROR``    0                                measured from every leader frame
=================  ===============================  =====================================

A typical start goes like this. The leader is enabled first and sends frames in state
down. The follower is enabled a little later, hears four good leader frames in a row and
goes up, and the leader goes up on the follower's frames in the same way. The follower
is now up with a leader as its far side, so it starts to move its grid. While it is
muted, one step closes the whole gap in one slot. While it stimulates, it lengthens its
slots by up to three cycles each, which closes the worst gap in about 42 ms. When
``PHASE_ERROR`` enters the lock window the follower locks, learns the offset and sets
``COUNT_VALID``. The leader locks at the next follower frame that shows locked. From
then on the follower tracks with one-cycle moves, the AGCs start pairing with the first
sample whose frames show linking on from both sides, and the hosts can use the mailbox
and the timed commit.

When frames stop arriving, each side goes down after ``DOWN_SLOTS`` + 1 missed frames.
Nothing mutes. The shared count runs on with the last offset, the follower keeps its
grid where it was, and with linking on the AGC lets the last linked attenuation decay. The next lock
learns the offset again, and a change of more than one slot is logged as
``BinCountJump``.

Inside the unit
---------------

``blw_bin_link`` is a thin top over five modules, each in its own file and all listed
in ``rtl/bin/blw_bin.f``. The top packs and unpacks the frame fields, gates the
receiver with ``ENABLE`` and queues the events.

====================  =============================================================
Module                Job
====================  =============================================================
``blw_bin_tx``        frame start, sync chips, Manchester pairs and CRC-16
``blw_bin_rx``        synchronizer, chip recovery, sync search, CRC check, arrival
``blw_bin_lock``      link state, grid error, slot-length requests, shared count
``blw_bin_agc_pair``  own and far attenuation tables, linked attenuation
``blw_bin_mailbox``   send sequencing, word assembly, lost-message count
====================  =============================================================

Transmitter
~~~~~~~~~~~

The transmitter is the forward framer without its checks. It starts a frame on the
chip enable at phase 8 of every slot while ``ENABLE`` is 1. The 40 field bits are taken
into a shift register in that cycle, so the count, the state and the attenuation code
are those of the frame start. The CRC takes
each field bit on the enable that puts its first chip on the line, and once the last
field chip is out the CRC replaces the fields in the shift register. We keep a started
frame going when ``ENABLE`` falls, so the far side never sees half a frame, and the line
goes low at its end. The end of a frame is also the start of the next, which is the
strobe the mailbox uses to clear ``TX_BUSY``.

Because the chip enable comes from the timebase, a held phase makes one chip 21 cycles
long and a skipped one makes it 19, and a step only widens the gap after the last chip.
Nothing in the transmitter knows about the adjustments.

Receiver
~~~~~~~~

``bin_rx_i`` goes through ``blw_sync`` and is sampled in every cycle. We keep the last
three samples, and their median restarts the chip phase at each of its edges, one
sample after the edge of the line. Without an edge the phase wraps after 20 cycles by
itself, which carries us through the three-chip runs of the sync word. A chip is the
majority of the ten samples 5 to 14 after its edge, so a chip of 19 or 21 cycles, or a
run of three of them, still has its vote well inside the chip, and a one-cycle glitch
costs one vote and never moves the phase.

The sync search shifts every decided chip into a 16-chip window. On a match we note the
local slot phase and ``TIMESTAMP`` of that cycle and decode 56 Manchester pairs. A pair
of equal chips ends the frame at once with the bad strobe. The window keeps shifting
during a frame, and a sync pattern found there ends the frame with the bad strobe and
starts a new one. That pattern never occurs in Manchester data, but a far side that is
reset in mid-frame starts its next sync before the broken frame has shown a violation,
and without this we would lose that first frame too. After the last pair the CRC
over the first 40 bits is compared with the last 16, and the good or bad strobe comes
with the fields and the noted phase and count. The sync is decided 316 cycles after the
first chip of the frame reached ``bin_rx_i`` (chip 15 starts 300 cycles in, and the
synchronizer, the median and the vote add 16). With ``ENABLE`` low the search is held,
so no frame that began while the link was off can be taken.

Lock and phase detector
~~~~~~~~~~~~~~~~~~~~~~~

From the registers we keep the phase at which a frame from an aligned far side would be
decided, 9 + 316 + ``MODEM_DELAY`` - ``OFFSET`` on a follower (plus ``OFFSET`` on a
leader), reduced into one slot. For each good frame the grid error E is that phase less
the decision phase, wrapped to -1,280 to 1,279. For example, with ``MODEM_DELAY`` = 700
and ``OFFSET`` = 300 a follower expects the leader's sync at phase 725. A decision at
phase 760 gives E = -35, so our grid is 35 cycles early.

A frame is decided in the middle of the slot, but its fields and CRC are known about
2,250 cycles later, and by then the timebase may have moved our grid. We count the
moves as the timebase makes them: a cycle in which the slot phase repeats adds one,
and a phase that jumps by two takes one off. The count at the sync decision is kept,
and E is corrected by what the count has grown since, then wrapped again. The four
steps (difference, wrap, correction, wrap) are registered one after the other, each a
14-bit add at most. From then on the live estimate is the corrected E plus every move
made after it, one register and one add, and that is ``PHASE_ERROR``. A sync decided
while phase 2,559 is held for a step reads phase 2,559, and the hold cycles still to
come are added as they are made, so it needs no special case.

The state logic follows the table of the specification. A run counter counts good
frames whose ``count_low`` is one above the one before, and a bad frame clears it. A
second counter counts slot ticks since the last good strobe, and the state goes down
at the tick that makes it ``DOWN_SLOTS`` + 2, unless a good strobe falls in that cycle.
Up and locked are decided when the corrected E is ready, four cycles after the good
strobe, and a follower is aligned while the corrected E lies within -32 to 32. The
register block refuses a role change while the link is enabled, so the lock unit takes
the role as fixed while enabled and the checker asserts it.

A strobe in the cycle of a slot tick counts as after that tick. The tick counter is
cleared by the strobe and does not count the tick of the same cycle, so the down rule
needs no special case. The two rules that allow at most two ticks between frames (a
whole far count here, and the mailbox assembly) add the tick of the later strobe's
cycle to the ticks counted since the earlier one. A sync decided in the tick cycle reads
phase 0 of the new slot, but ``TIMESTAMP`` still holds the slot before until the next
cycle, so the count that comes with a sync at phase 0 is one short. We take one off the
slot skew for it. For example, a follower that expects the leader's sync at phase 0
and decides it there, with ``TIMESTAMP`` still at 99, lines the frame up with slot 99
and not 98.

On a follower whose last good frame came from a leader, the request is formed in every
cycle from the live estimate, the state and ``stimulating``, and the timebase takes it
in the tick cycle. Because the estimate already holds every move made, a request is
never repeated for a move that the timebase has made, and all moves of a slot are made
before its next tick.

=======================================  ================================================
Condition                                Request
=======================================  ================================================
not stimulating, E outside -32 to 32     step by G = (-E) mod 2,560, unless a step was
                                         taken and no frame that started after it has
                                         been measured yet
stimulating, E outside -32 to 32         extend by min(3, G)
locked, E below 0                        extend by 1
locked, E above 0                        shorten by 1
=======================================  ================================================

A leader, a follower whose last frame came from another follower, and a disabled link
ask for nothing. A frame counts as started after a step when no step was being made at
its sync decision and none has been taken since, which we keep as a two-bit count of
taken steps. The timebase refuses a step while the block stimulates, so a step counts as
taken, and ``BinStep`` is logged, only when ``stimulating`` is low at that tick.

Shared count
~~~~~~~~~~~~

Each frame carries bits 3:0 of the far count and one 7-bit piece of bits 31:4. Four
frames in a row hold each piece once, but those whose piece number is above that of the
newest frame belong to the group of four slots before it. We join the four pieces as
they are and add one at the bit above the newest frame's pieces when the newest count is
less than 4 in those bits, which is exactly the carry that the step from the older group
brought. For example, if the newest frame has count 0x00040001 (j = 1), pieces 0 and 1
are from it and pieces 2 and 3 from counts 0x0003FFFE and 0x0003FFFF, whose bits 31:18
are 0. Bits 17:2 of the newest count are 0, so we add 1 at bit 18 and get 0x00040001.

A follower learns the offset at each change to locked, from the first locked frame
that has a whole far count. The four frames of a far count must come in a row by their
count bits and also without three slot ticks between two of them, so a far side that
was reset and happens to restart at the next count bits cannot join pieces of its old
count to its new one. ``COUNT_VALID`` rises with the learned offset on a follower and
with the lock on a leader, and it falls when ``ENABLE`` is cleared.

The frame was decided in our slot n, but it belongs to our aligned slot n - k, where k
is the number of whole slots in its expected decision time (-1 to 2, depending on
``MODEM_DELAY`` and ``OFFSET``). A step between the decision and the lock can move our
slot numbering by one more: a late grid is stepped by more than half a slot, which
makes the corrected E wrap, and each wrap of the correction counts as one slot. The
offset is the far count less the count of slot n - k, plus those wraps, formed in two
registered stages of one 32-bit add each. ``BIN_SHARED_COUNT`` is ``TIMESTAMP`` plus the
offset through one more adder, so it takes a new offset in the cycle in which
``COUNT_VALID`` rises. A new offset learned while ``COUNT_VALID`` is already 1 raises
``BinCountJump`` with the difference when it differs from the old one by more than one.

While a follower is locked with a learned offset, every frame from the leader is checked
against it. The low four bits of the offset that the frame gives must equal those of
the learned one, and when the frame completes a whole far count the whole offset must
equal it. A leader that was reset can come back with its grid inside our lock window,
and if we lose its frames of state down we would otherwise stay locked on an offset
that no longer holds. The low bits catch most restarts at the first frame after the
gap, and the whole offset catches a restart by a multiple of 16 slots at the fourth.
Both comparisons read the new offset register and the learned one when the lock is
decided, four cycles after the good strobe, so they add one 32-bit equality ahead of
the state register and no stage. A frame that fails either check breaks the lock, the
state falls to up, and the next lock learns the offset again.

AGC pairing
~~~~~~~~~~~

``blw_bin_agc_pair`` keeps our last K - 1 frames in a short pipe (code, ``count_low``
and whether ``state`` was 3) and the far frames in a 16-entry table indexed by their
count minus one, the sample whose code they hold. The link top sends 3 while it is
locked with ``COUNT_VALID``, the map bit is set and, on a follower, the offset was
learned since the lock (the lock unit's learn pulse, which comes with the lock itself
in normal operation). A good far frame writes its code and whether its ``state`` is 3,
and marks the entry fresh.

At each slot tick we take the oldest frame of the pipe, sent K - 1 slots back, and the
far entry of its count. We pair the sample of the slot that starts when both say 3, and
give the AGC the decoded larger of the two codes, which holds for the slot. The codes
are compared, not the decoded values, so both sides reach the same maximum. Both sides
look at the same two frames for every sample and need no other agreement on when to
start or stop. Keying the decision by our own frame rather than by the shared count at
the tick keeps it right when a follower's count moves (a step or a new offset) while
the last samples of a pairing are in flight.

Every tick clears the state of the frame it used and the far entry's fresh bit, so each
entry is used once and an entry from a lost frame is never paired sixteen slots later.
When the far entry is not fresh we use the far code and state of the previous tick,
which two registers keep. A far frame decided in the very tick that reads its entry is
stored but not marked fresh, and a disabled link clears the entries and the repeated
value. The lock unit sees a far ``state`` of 3 as locked, so the lock rules are those
of release 1.1.

When our own count moves forward, the far entries of the counts we skip are never read.
Each far frame therefore also clears the fresh bit of the entry eight counts back, which
was due about five slots before that frame can arrive. Note the gap that remains: if the
far frames eight and sixteen counts after a skipped one are both lost, the old entry is
paired in place of the second, where the specification asks for the repeated value.

For example, a follower whose frames show 3 from count 101 and a leader whose frames do
from count 104 both start pairing at the tick of slot 107. If the leader then misses the
follower's frame of count 120, it pairs sample 123 with the follower's code of sample
118 in place of that of sample 119, while the follower pairs the true codes, and the two
sides differ in sample 123 only.

``AGC_LINKED`` is ``link_active``. The AGC applies the linked value whenever
``link_active`` is set, and keeps the map bit only for its hold.

The pairing's bound checker asserts that its outputs to the AGC change only at a slot
tick, that a disabled link pairs nothing, that a linked value is never below either
decoded code of its pair, and that exactly one of our frames starts in a slot, away
from the tick, which the pipe of our frames relies on.

The ``agc_pair`` unit testbench joins two pairing units through a frame exchange that
loses 6 % of the frames, sometimes three in a row, while each side starts and stops
linking at its own slots and each side is disabled once. A model written from the
specification gives every decision and linked value, and the two sides are compared as
the specification promises: equal in every sample whose frames arrived on both sides,
and within abs(dec(r) - dec(r')) after one lost frame. A directed loss sixteen counts
after each re-enable checks that the entries a side skipped are retired.

========================================  ============================================
Run (``make test-unit``, seeds 1 to 3)    Result
========================================  ============================================
samples compared with good frames         5,113 to 5,125 per seed, all equal
samples after one lost frame              766 to 785 per seed, all within the bound
                                          (largest difference 51,200 to 70,272)
pairings started on both sides            52 to 66 per seed, all in the same sample
lost frames that hid a change of state    10 to 22 per seed, not compared
========================================  ============================================

The same seeds pass under ``make test-unit-verilator``.

Mailbox
~~~~~~~

The send side holds the word and a position. A frame start while ``TX_BUSY`` is set and
both sides are up, or once the message has begun, takes the byte at the position and
moves it on. The frame that takes byte 0 also takes the next number, which ``TX_NUM``
shows from the next cycle, so a message that waits for the link is never announced.
Frames without a byte carry ``TX_NUM``. The frame start that takes byte 3 marks the
message as sent, and the end of that frame clears ``TX_BUSY`` and gives
``MAIL_TX_DONE``. Clearing ``ENABLE`` drops the message without ``MAIL_TX_DONE``, and a
message dropped before its first byte takes no number.

The receive side assembles from a byte at position 0 and takes each next byte only with
the same number, the next position, ``count_low`` one higher, and at most two slot ticks
since the good frame before it. The time limit keeps a sender that was reset, and whose
frames with number 0 we all missed, from joining the halves of two messages. The fourth byte
delivers the word. Apart from the assembly we keep e, the next number neither delivered
nor counted, and the last number seen, and every good frame counts the numbers it skips
past e as the specification's three cases say. The count of one frame (at most 15, with
one for an unread word that a delivery replaces) goes into ``LOST``, saturating, and into
one ``BinMailLost``.

Events
~~~~~~

The link holds one place per event code. A place that is full when its event arises
again counts the new one in ``lost`` and keeps the old argument. The place offered first
is the lowest pending one, in the order ``BinState``, ``BinMismatch``,
``BinCountJump``, ``BinStep`` and ``BinMailLost``. No event is raised while ``ENABLE``
is low, not even the fall to down that clearing it causes.

Checker
~~~~~~~

``blw_bin_link_chk``  is bound to the unit and asserts that the role is stable while
enabled, that phase 0 comes exactly in the cycles of the slot tick, that a locked link has a far role unlike its own, that the state is down while disabled, that ``COUNT_VALID`` rises only
when locked, that only an enabled follower requests, within the ranges of each request
kind, and that a shorten request is made only when locked. It also checks the timebase
as the link sees it: at most one held phase per PDM period outside the step, every slot
that stimulates throughout lasts 2,559 to 2,563 cycles, and a slot led throughout lasts
2,560.
The line changes only on a chip enable, the mailbox's busy and done follow the
handshake, and an event stays on the port unchanged until it is taken.

Timebase adjustments
--------------------

The follower's requests reach ``blw_timebase`` through ``blw_bin_if``. The timebase
samples ``adjust`` and ``adjust_cycles`` in the slot tick cycle and applies them to the
slot that this tick starts.

==============  =========================================  ===============  ================
Request         What the timebase does                     Slot cycles      When
==============  =========================================  ===============  ================
``AdjStep``     holds phase 2,559 for G cycles             2,560 + G        step
``AdjExtend``   holds phases 100, 140 and 180 for one      2,561 to 2,563   pull-in,
                cycle each, as many as asked                                tracking
``AdjShorten``  skips phase 120                            2,559            tracking
==============  =========================================  ===============  ================

A held phase keeps the slot phase and the PDM and bit counters for one more cycle, so
every strobe keeps its place in the slot, and a skipped phase moves all three on by two.
The phases were picked so that each falls in a different PDM period and a different chip
and carries no strobe, which is why no unit may decode phases 100, 120, 140, 180 or
2,559 itself. The timebase refuses a step asked in a stimulating slot and cuts a step
short when stimulation starts. :doc:`audio` has the timebase's side in full.

The lock unit does not read the requests back. It counts the moves as the timebase makes
them, from a slot phase that repeats or jumps by two, so a refused or shortened step
is counted as what it really was.

Timed commit
------------

A timed commit is a map commit with ``BIN_COMMIT_CTRL.ARM`` set. The checker runs as for
any commit, and the verdict then compares S with the shared count: within 65,536 slots
ahead the swap waits for the first compute tick at or after S, up to 65,536 slots behind
it swaps late at the next compute tick, and anything else is rejected. "At or after"
is taken on the upper half of the 32-bit circle, so a count that skips S after a step
still swaps. A jump of the shared count by more than one slot or a fall of
``COUNT_VALID`` makes a pending commit swap at the next compute tick and log
``TimedLate``. The link only supplies the count, ``COUNT_VALID`` and the jump strobe on
``blw_bin_if``. The rest belongs to the control unit (:doc:`control`, Binaural registers
and timed commit).

For example, a host that agrees on S = 0x0002_0000 with the far host while the shared
count reads 0x0001_FF00 is accepted (d = 256). With F = 6 and compute ticks at shared
counts 0x0001_FFFE and 0x0002_0004, the swap comes at 0x0002_0004, the first tick at or
after S. The far side swaps at its own first compute tick at or after S, so the two
sides change maps less than one frame apart.

I2S input on a follower
-----------------------

A follower's sample tick follows the leader's crystal once it tracks, while its I2S
codec stays on its own clock. The I2S input therefore goes through a fractional
resampler steered by its buffer fill, described in :doc:`audio` (I2S resampler). The
link itself plays no part in it.

Protocol model
--------------

The link states, roles, shared count, timed commit and mailbox are model-checked in two
Murphi models. :doc:`../protocol` gives what they check, what they leave out and what
they found, and each finding there has a test case of the same name for the unit
testbench.
