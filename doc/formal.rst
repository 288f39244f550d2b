Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least often:
ordering, exclusive ownership of the map banks, nothing lost or duplicated, and progress
within a bound. Each proof runs on one unit, the RTL exactly as it is in ``rtl/``, made
small through its parameters where it has them. A harness module under
``dv/formal/<name>/`` instantiates the unit, ties its inputs to free values under
assumptions taken from :doc:`interface` and the unit descriptions, and states every
property as an immediate assertion in a clocked block. Yosys reads the sources with its
built-in SystemVerilog front end, which takes assertions only in that form. The
scheduler and list handover harnesses drive the same unit through the same interfaces,
so they include one file (``dv/formal/common/blw_scheduler_bench.svh``) that instantiates
the scheduler and ties its interfaces to the harness's free inputs. The properties read
those interfaces by name, and some of them read registers inside the scheduler.

Most properties also exist as a concurrent SVA assertion in a bound checker under
``rtl/chk``, so that the testbenches check them in simulation at full size. The tables
name that assertion, or say "none" where a property is proved only. Where the unit's own
checker already held the property, the tables name that assertion. The new ones are in
the ``blw_<unit>_formal_chk`` checkers.

Running the proofs
------------------

``make -C dv/formal run BUILD=<dir>`` runs every proof and cover task, writes one result
line per task, and fails unless every task reports PASS. A failed, unknown or timed-out
result counts as a failure, and so does a task that cannot run at all. Every task has a
time-out of 600 s. Unbounded proofs use either ``abc pdr`` or k-induction with
``smtbmc`` and yices. k-induction proves the property for every depth, and the depth
given with it is only the induction length. Each proof has a cover task next to it that
must reach a few interesting states, so that an assumption that rules out all useful
behaviour shows up as a failure.

The run times below come from one run of ``make formal`` on the tree with the acoustic
path, one task after another, while other jobs kept the machine at a load of about 22 on
8 cores. All tasks together took 958 s of wall time. Every proof is unbounded. None of
them is a bounded model check.

That run failed, because the slot-length cover task reached its time-out of 600 s. It
had reached all its covers in 296 s in an earlier run at a lower load. The other 23 tasks
of that run passed. A later ``make formal`` on the present tree, with the modulator's own
mute tasks, ran at a load of about 14: the same task timed out again while the other 25
passed, and run alone right after, it passed in 367 s.

==========================  ============================  ==========
Task                        Engine                        Run time
==========================  ============================  ==========
fifo prove                  abc pdr                       3 s
fifo cover                  smtbmc yices, depth 16        1 s
event_log prove             smtbmc yices, k-induction 10  24 s
event_log cover             smtbmc yices, depth 24        3 s
map_swap order_alternate    abc pdr                       1 s
map_swap order_free         abc pdr                       1 s
map_swap banks              smtbmc yices, k-induction 3   34 s
map_swap cover              smtbmc yices, depth 20        13 s
scheduler prove             abc pdr                       9 s
scheduler cover             smtbmc yices, depth 24        13 s
mac_reads prove             smtbmc yices, k-induction 4   2 s
mac_reads cover             smtbmc yices, depth 80        22 s
handover prove              smtbmc yices, k-induction 6   16 s
handover cover              smtbmc yices, depth 30        11 s
slot_bound prove            smtbmc yices, k-induction 4   4 s
slot_bound cover            smtbmc yices, depth 190       time-out at 602 s
slot_bound requests         smtbmc yices, k-induction 2   5 s
slot_bound requests_cover   smtbmc yices, depth 40        6 s
mailbox prove               abc pdr                       151 s
mailbox cover               smtbmc yices, depth 24        3 s
ac_clamp prove              smtbmc yices, k-induction 24  8 s
ac_clamp cover              smtbmc yices, depth 60        7 s
rcv_mute prove              smtbmc yices, k-induction 2   7 s
rcv_mute cover              smtbmc yices, depth 20        12 s
rcv_mute sdm_prove          smtbmc yices, k-induction 4   1 s
rcv_mute sdm_cover          smtbmc yices, depth 6         1 s
==========================  ============================  ==========

The two ``sdm`` rows were added to the list after that run. They and the other four
acoustic rows were then run again on their own through their ``proof-<task>`` targets,
on the tree with the changed clamp assertions, and all six passed (4, 3, 2, 6, 1 and 1 s
in table order).

FIFO
----

The harness runs ``blw_fifo`` at ``Depth`` = 4 and ``Width`` = 4 and follows one
tracked word. A free input picks any word that is pushed. The harness remembers its
value and counts the words ahead of it, one less on every pop. The word must sit at the
head with its own value when none is ahead, and it can never be counted ahead of the
level. Because the tracked word can be any word, the i-th pop returns the i-th push, so
nothing is lost, duplicated or reordered. The environment keeps the use rules of the
FIFO (no push into a full FIFO without a pop, no pop from an empty one).

========================================  =========  =================  ==========================
Property                                  Kind       Formal assertion   SVA assertion
========================================  =========  =================  ==========================
The tracked word is at the head with its  unbounded  ``head_value_a``,   ``fifo_head_a``
own value when no word is ahead of it                ``in_fifo_a``
Level follows pushes and pops             unbounded  ``level_a``         ``a_level_step``,
                                                                         ``fifo_level_a``
Level at most the depth                   unbounded  ``level_range_a``   ``a_level_range``
Full and empty agree with the level       unbounded  ``full_a``,         ``a_full_flag``,
                                                     ``empty_a``         ``a_empty_flag``
========================================  =========  =================  ==========================

``fifo_head_a`` compares the head with a shadow queue, which in simulation checks every
word instead of one tracked word.

Event log
---------

The harness runs ``blw_event_log`` with 3 sources and ``Depth`` = 8, so the last four
entries are reserved for fault records as in the full-size log. Sources keep an event
until it is taken, as the event interface requires. The harness has its own model of
the arbitration (faults and other events in turn while both wait, each class walking
round its sources from the one after its last grant) and of the log level and
drop counter from the rule in :doc:`units/control` (a record is stored below
``Depth`` - 4 entries, a fault record below ``Depth``). The record order is checked with
one tracked record, picked by a free input among the stored ones, as for the FIFO.

Two helper assertions reach into the log (the write pointer equals the read pointer plus
the level, and the tracked record sits in its entry). They hold in every reachable
state and make the induction start from reachable states only.

=============================================  =========  ======================  ==============================
Property                                       Kind       Formal assertion        SVA assertion
=============================================  =========  ======================  ==============================
A taken fault is stored while the log holds    unbounded  ``fault_kept_a``        ``log_fault_kept_a``
fewer than ``Depth`` records
A non-fault record never takes a reserved      unbounded  ``plain_reserve_a``     ``log_plain_reserve_a``
entry
A taken event is stored or the drop counter    unbounded  ``no_silent_loss_a``,   ``log_no_silent_loss_a``
moves (unless saturated)                                  ``dropped_a``
Level follows the storage rule                 unbounded  ``level_a``             ``log_level_a``
Grant goes to a fault first, then the lowest   unbounded  ``grant_a``,            ``log_grant_order_a``
index                                                     ``taken_a``
Records leave in the order they were stored,   unbounded  ``head_a``,             ``log_head_a``
with their own timestamp and event                        ``in_log_a``
=============================================  =========  ======================  ==============================

Taken together, the first two rows mean that with the log full of non-fault records up
to the reserved entries, the next four fault events are all stored.

Map swap and map banks
----------------------

The harness connects ``blw_map_swap`` to ``blw_map_banks`` as control does. A free input
picks one map word, and the harness reads it from the compute bank through the host read
port and from the playout bank through the sweep port. The environment follows control.
The staging bank is written and a check passes only while no swap is pending, because
APB answers a staging write with PSLVERR then and a commit cannot start a check. A
compute tick (phase 512) and a playout tick (phase 0) never fall in the same cycle.

We run the order properties twice. In ``order_free`` the ticks come in any order, which
covers a soft datapath reset that restarts the timebase while control keeps its banks.
In ``order_alternate`` every compute tick is followed by its playout tick before the
next compute tick, as the timebase produces them, and the progress properties are added.
The ``banks`` task adds the two 4096-bit banks and proves that the views in use hold
still, with free tick order.

The timed commit's two inputs are free in every task. ``swap_allow`` may be low on any
compute tick, and a held-off tick must leave both sides where they are. ``cancel`` may
come in any cycle in which the swap is pending and the compute side has not taken it,
except the cycle of a compute tick that would swap, because the timed commit gates the
host's cancel that way. The compute side and the progress rows therefore count only
the compute ticks with ``swap_allow`` high.

================================================  =========  ===========================  ============================
Property                                          Kind       Formal assertion             SVA assertion
================================================  =========  ===========================  ============================
No host or checker write reaches the compute or   unbounded  ``write_compute_a``,         ``banks_write_free_a``
playout bank while it is in use                              ``write_playout_a``
A bank word and the derived values of a side in   unbounded  ``compute_word_a``,          none (see below)
use do not change until that side switches                   ``playout_word_a``,
                                                             ``compute_derived_a``,
                                                             ``playout_derived_a``
Both sides use one bank whenever no swap is in    unbounded  ``roles_a``                  ``swap_roles_a``
progress
The compute side switches only on a compute tick  unbounded  ``compute_at_tick_a``        ``swap_compute_at_tick_a``
with a swap pending and the swap allowed
The playout side switches only on a playout tick  unbounded  ``playout_at_tick_a``,       ``swap_playout_at_tick_a``,
to the bank the compute side already uses, or                ``playout_follows_a``        ``swap_playout_follows_a``
together with it while no map is in use
A passing commit leaves a swap pending            unbounded  ``pending_set_a``            ``swap_pending_set_a``
A cancel drops the pending swap and moves no      unbounded  ``cancel_a``                 ``swap_cancel_a``
bank
Progress: the compute side takes a pending swap   unbounded  ``compute_progress_a``       ``swap_compute_progress_a``
on the next compute tick that allows it
Progress: the playout side takes it on the        unbounded  ``playout_progress_a``       ``swap_playout_progress_a``
playout tick after that, and the swap is no
longer pending
================================================  =========  ===========================  ============================

With ``swap_allow`` high, as for every untimed commit, the two progress properties
bound a swap to one compute tick and one playout tick after the commit, that is at most
F + 2 slots. Under free tick order they do not hold, because
a playout tick lost to a soft reset delays the playout side until the next one. The
swap then waits and stays safe, which ``order_free`` proves.

The stability of the views in use has no SVA form. The control testbench flips bits of
the banks on purpose to test the CRC sweep, and a checker cannot tell such an upset
from a write. The unnamed assertions at the top of ``blw_control_chk`` also check that
no staging write happens during a check or a pending swap and that it never addresses a
bank in use.

Scheduler
---------

The scheduler has no size parameters, so this proof runs at full size. The harness
drives ``blw_scheduler`` with free lists, free mute and fault inputs, a free
event ``ready``, and free map views. The whole content of both views and
``elec_disable`` changes freely in every cycle, and only the bank and valid bits of the
views follow :doc:`interface` and :doc:`units/link`:

* the compute view changes only in the cycle after a compute tick,
* the playout view changes only in the cycle after a compute or playout tick, and only
  to the compute view's bank and valid bit,
* in the cycle after a playout tick the playout view equals the compute view.

The map swap proof shows that control keeps these rules. The ticks are free too, except
that a compute tick never falls on a slot tick, the playout tick is the first slot tick
after a compute tick, and compute ticks are at least six slots apart (the smallest F).
The filterbank's ``pass_busy`` is a free input.
Slot ticks may follow each other in consecutive cycles, because the scheduler never
reads the slot phase.

The harness keeps its own model of the lists. A list starts at a compute tick and is
poisoned by a ``fault_pulse`` from that tick up to the cycle before its playout tick. Its
bank is the compute view's bank in the cycle after the tick. It is late when its compute
tick finds ``pass_busy`` high. From its playout tick to the next one it is the list that
may play.

=================================================  =========  =======================  ================================
Property                                           Kind       Formal assertion         SVA assertion
=================================================  =========  =======================  ================================
A slot is presented exactly on each slot tick      unbounded  ``slot_valid_a``         ``slot_on_tick_a``,
                                                                                       ``slot_every_tick_a``
At most one pulse per slot, only in a valid slot   unbounded  ``one_pulse_a``          ``stim_with_valid_a``
No electrode twice within a frame                  unbounded  ``electrode_once_a``     ``electrode_once_per_frame_a``
Pulse electrodes in range                          unbounded  ``electrode_range_a``    ``electrode_in_range_a``
A poisoned list never plays                        unbounded  ``poisoned_silent_a``    ``sched_poisoned_silent_a``
A pulse issues only under the bank its list was    unbounded  ``bank_view_a``          ``sched_bank_owned_a``
computed with, as seen by the scheduler's checks
The playout view the framer checks next cycle      unbounded  ``bank_owned_a``         none (formal only)
shows the list's own bank
A late list never plays                            unbounded  ``late_silent_a``        none (formal only)
An overrun is logged only after a pass has         unbounded  ``overrun_watched_a``    none (formal only)
started with a map since the last reset and the
last rise of mute
=================================================  =========  =======================  ================================

``bank_owned_a`` is the stronger form of ownership and depends on the view rules above.
In simulation the scheduler testbench puts the playout view on a wrong bank for a whole
slot, which breaks those rules on purpose, so we check only the same-cycle form there.

Note that a ``fault_pulse`` in the very cycle of a playout tick does not poison the list
that starts playing in that cycle. Its first pulse goes out in the same cycle as the
fault, and the mute that control raises within one slot stops the rest of the frame.

MAC history reads
-----------------

The MAC pairs tap j with tap 127 - j and reads both history samples in one cycle, one on
each port of the history RAM. If both ports ever addressed one word, or a read left the
channel's own stream buffer, the result would still look plausible in most tests, so we
prove both rules. The harness drives ``blw_fb_mac`` with a free start, a free newest
pointer, free stream selects, a free hold and free read data. Control refuses the stream
code 3, so the harness assumes the three real streams only. Each channel may use any
of them, so every stride (1, 2 and 4) is checked on every channel.

The harness keeps its own count of the reads of a pass (64 per channel, channels in
order) and its own copy of the stream selects latched at the start. Four helper
assertions tie the count and the copy to the MAC's sequencer, which keeps the induction
in reachable states. The MAC has no size parameters, and its control state is small, so
the proof runs at full size.

=================================================  =========  =======================  ================================
Property                                           Kind       Formal assertion         SVA assertion
=================================================  =========  =======================  ================================
History reads happen only during a pass            unbounded  ``read_in_pass_a``       ``mac_read_in_pass_a``
The two reads of a cycle never address the same    unbounded  ``pair_distinct_a``      ``mac_pair_distinct_a``
word
Both reads stay inside the buffer of the           unbounded  ``near_in_buffer_a``,    ``mac_pair_in_buffer_a``
channel's stream (24 kHz words 0 to 255, 12 kHz               ``far_in_buffer_a``
256 to 511, 6 kHz 512 to 1023)
=================================================  =========  =======================  ================================

The cover task reaches reads of a 6 kHz and of a 12 kHz channel and a hold in mid-pass.

List handover and overrun
-------------------------

This harness checks the scheduler against the lists the selector sent, not against its
own flags. It drives ``blw_scheduler`` with the same free inputs and view rules as the
scheduler proof, and adds what the selector and the filterbank guarantee: a pass starts
only in the cycle after a compute tick, no entry follows the end of a list, the list of a
pass ends before the next compute tick unless that pass is still running then, and
control takes a pending event before the next slot tick. Compute ticks are at least six
slots apart and each playout tick is the first slot tick after its compute tick.

The harness follows one slot position, a free value that is chosen in the first cycle
and then held, so one proof covers every position. For each of the two lists it records
the entry that the selector sent for that position after the list's compute tick. The
scheduler reads position 0 at the boundary through a path of its own and positions 1 to
23 through one index into the playing list, and the free position takes both paths.

With the position free and only the properties to prove, every entry of both lists is
in the cone of the properties. We stopped ``abc pdr`` undecided after 16 minutes on the
loaded machine, and k-induction of length 12 failed its induction step. We therefore
state how the harness's records match the scheduler's own state, as helper assertions
whose names end in ``_h``. They tie the tracked entry of the list being filled and of
the list playing to the scheduler's arrays, the harness's lists to the scheduler's
select registers, the harness's counts and flags to the ``open``, ``complete``,
``count``, ``received``, ``watched``, ``late``, ``flushed`` and map valid tags, and the
slot position and mute to the scheduler's registers. Two more bound the harness's own
tick counters. The helpers are proven together with the properties. With them
k-induction with yices closes at an induction length of 3, and the task runs at 6, which
costs no more time. ``abc pdr`` with the helpers also passed, in 95 s on the loaded
machine. The cover task follows position 2, a fixed parameter.

The SVA checker also follows every position, in simulation. It counts the slot ticks
since the last playout tick, so it knows which list a frame belongs to and where in the
frame a slot stands. It also decides on its own whether a list is armed for the overrun
rule: a pass started with it (``pass_busy`` was low at the compute tick and high in the
next cycle), the compute view held a map then, and mute has not risen from the compute
tick to the boundary. An armed list overruns when it is not whole at its boundary, that
is when the end of the list has not arrived or its count differs from the entries
received.

=================================================  =========  ===========================  ===================================
Property                                           Kind       Formal assertion             SVA assertion
=================================================  =========  ===========================  ===================================
No pulse before the first handover                 unbounded  ``no_list_silent_a``         ``handover_framed_a``
A pulse at a position is the entry the selector    unbounded  ``own_entry_a``              ``handover_own_entry_a``
sent for that position of the list computed at
the frame's own compute tick, so no list plays
twice and no two lists mix
An armed overrun plays no pulse in its frame       unbounded  ``overrun_silent_a``         ``handover_overrun_silent_a``
An armed overrun never releases mute               unbounded  ``overrun_no_release_a``     ``handover_overrun_no_release_a``
An armed overrun is logged in the next cycle, as   unbounded  ``overrun_logged_a``         ``handover_overrun_logged_a``
an overrun or, for a list a fault already
poisoned, as a poisoned list
=================================================  =========  ===========================  ===================================

In simulation the checker records every position of both lists, not one. It also turns
the harness's assumptions into assertions (``handover_boundary_a``,
``handover_pass_start_a``, ``handover_list_ends_a``, ``handover_event_taken_a``), so
that every top-level test checks that the surroundings keep them. The cover task reaches
a pulse from position 2, a logged overrun, and a second frame that hands over
the other list.

Note that this proof says "armed implies poisoned", and the scheduler proof's
``overrun_watched_a`` says the converse, that nothing else is logged as an overrun.

Slot length
-----------

The harness drives ``blw_timebase`` with a free ``stimulating`` input and free slot-length
requests, any ``adjust`` with any ``adjust_cycles`` in any cycle, and a free map view.
It records, for every slot, the request and the stimulation that the slot tick saw, the
cycles that the slot lasted, and how many phases it held, skipped or held at the last
phase for a step. A slot is counted from one slot tick to the next, so the first slot
after the reset is checked too. The timebase keeps only the low two bits of a pull-in
or tracking request, and the link never asks for more than three (``requests`` task
below).

Helper assertions, whose names end in ``_h``, tie the records to the timebase's own
counters: the PDM and bit sub-counters equal the slot phase modulo 20 and 40, the held
cycle flag matches a repeated phase, the step cycles held plus those left equal the
request, and the cycle count of the slot equals its phase plus the held cycles less the
skipped one. With them k-induction with yices closes at length 4. Without them ``abc
pdr`` ran into the 600 s time-out, because a slot is 2,560 steps deep.

=================================================  =========  ===========================  ===================================
Property                                           Kind       Formal assertion             SVA assertion
=================================================  =========  ===========================  ===================================
Every slot lasts at least 2,559 cycles             unbounded  ``length_min_a``             ``slot_length_min_a``
A slot whose tick saw the block stimulate lasts    unbounded  ``length_stimulating_a``     ``slot_length_stimulating_a``
at most 2,563 cycles
A slot with no request lasts exactly 2,560 cycles  unbounded  ``length_plain_a``           ``slot_length_plain_a``
The length is 2,560 plus the held cycles less the  unbounded  ``length_sum_a``,            ``slot_length_sum_a``,
skipped one, a pull-in or tracking request holds              ``extend_a``,                ``slot_extend_a``,
its cycles, and only a shortened slot skips                   ``shorten_a``                ``slot_shorten_a``
A step holds the last phase for at most G cycles,  unbounded  ``step_bound_a``,            ``slot_step_bound_a``,
for exactly G unless the block stimulates in that             ``step_whole_a``             ``slot_step_whole_a``
phase, and not at all when refused
Phases run 0 to 2,559 in order, repeating only     unbounded  ``phase_range_a``,           ``slot_phase_order_a``,
100, 140 and 180 (once each, for a pull-in or                 ``phase_order_a``,           ``slot_extend_once_a``,
tracking request) and 2,559 (for a step, never                ``extend_once_a``,           ``slot_extend_request_a``,
after a stimulating cycle), and skipping only 120             ``extend_request_a``,        ``slot_step_request_a``,
(for a shorten request)                                       ``step_request_a``,          ``slot_skip_request_a``
                                                              ``skip_request_a``
Slot tick, PDM clock and enables, chip and bit     unbounded  ``slot_tick_a``,             unnamed assertions of
enables decode from the phase and fire only in                ``pdm_clk_a``,               ``blw_timebase_chk``
the first cycle of a held phase, the compute tick             ``pdm_fall_a``,
only at phase 600                                             ``pdm_rise_a``, ``chip_a``,
                                                              ``bit_a``, ``compute_a``,
                                                              ``playout_a``
D is 2,309 cycles plus any step cycles held        unbounded  ``delay_a``,                 ``slot_delay_a``,
between, and exactly 2,309 when the slot's tick               ``delay_stimulating_a``      ``slot_delay_stimulating_a``
saw the block stimulate
=================================================  =========  ===========================  ===================================

Because no phase other than 100, 140, 180 and 2,559 is ever held and only 120 is
skipped, phases 8, 249, 259, 424 and 600 each last exactly one cycle in every slot, so
the frame start, the last front and rear bits, the sample tick that the front end
decodes at phase 424 and the compute tick keep their phases. The front end itself is
not part of this proof.

The ``requests`` task proves on ``blw_bin_lock``, with every input free, that a leader
or a disabled link asks for nothing, that a step is never asked while the block
stimulates, that a pull-in or tracking request asks for at most three cycles and that a
shorten request asks for one. Together with ``length_plain_a`` this gives the 2,560-cycle
slot of a leader and of a disabled link. It is proved by k-induction of length 2,
because the requests are decoded in the same cycle from the enable and the role. The
SVA forms are ``lock_request_follower_a``, ``lock_request_step_a``,
``lock_request_extend_a`` and ``lock_request_shorten_a`` in ``blw_bin_lock_formal_chk``.

A whole slot is more than 2,560 steps from the reset, which the cover task does not
reach within its time-out, so it stops in the first slot. It reaches a third held
phase while stimulating and a skipped phase. The ``requests_cover`` task reaches a
step and a shorten request.

Mailbox
-------

The harness drives the receive side of ``blw_bin_mailbox`` with free good-frame
strobes, free frame fields, free slot ticks, free enable and free host reads. The only
assumption is the link's own gating, that a good frame strobe comes only while the link
is enabled. ``blw_bin_mailbox_formal_chk`` turns it into the assertion
``mail_strobe_enabled_a``.

The monitor is written from `Mailbox` in :doc:`interface` alone. It keeps the last
three good frames since the reset or the enable, each with its fields and a flag that
at most two slot ticks fell between the strobe before it and its own. As in
`Binaural link` of :doc:`interface`, a tick in the cycle of the later strobe counts and
one in the cycle of the earlier strobe does not. A
message is whole when the current good frame and those three carry ``mail_valid``, one
nonzero number, positions 0 to 3 in order, and ``count_low`` rising by one, all four
close. The monitor also keeps its own e (as 0 to 14 for numbers 1 to 15), the last
number seen since a number 0, the unread word and the count of lost messages, and works
out the number that each good frame counts from the three cases of the specification,
modulo 15, plus one for an unread word that a delivery replaces.

==================================================  =========  ======================  ============================
Property                                            Kind       Formal assertion        SVA assertion
==================================================  =========  ======================  ============================
A message is delivered in the cycle after the good  unbounded  ``deliver_a``           ``mail_deliver_a``,
frame that makes it whole, and at no other time                                        ``mail_deliver_only_a``
The delivered word and number are the bytes and     unbounded  ``word_a``              ``mail_word_a``
number of those four frames
``RX_VALID`` follows the deliveries and the reads   unbounded  ``valid_a``             ``mail_rx_valid_a``
A delivered number is e, the next number neither    unbounded  ``next_number_a``       ``mail_next_number_a``
delivered nor counted
Each good frame counts exactly the lost messages    unbounded  ``lost_inc_a``,         ``mail_lost_inc_a``,
of the rule, in ``LOST`` (saturating) and in one               ``lost_event_a``,       ``mail_lost_event_a``,
event                                                          ``lost_a``              ``mail_lost_a``
==================================================  =========  ======================  ============================

Since the four frames of a delivery are the last four good frames, with one number and
rising counts, no delivery joins the bytes of two messages. Because a delivery always
takes e, and e moves past every number it leaves behind by exactly the count added to
``LOST``, each number is delivered once or counted once between two resets of the
numbering. ``abc pdr`` proves all of it at full size. The cover task reaches a delivery
that also replaces an unread word, and one frame that counts 14 lost messages.

Receiver mute
-------------

The harness drives ``blw_rcv_out`` at full size with free slot ticks, free PDM rise
enables (never in the cycle of a slot tick, as the timebase guarantees), free map
validity, ``ac.enable``, MPO and overload window, free receiver samples, a free
``rcv_mute`` and a free event-log ready. Nothing else is assumed, so the enables may
come far closer together than any timebase sends them. The properties read the
modulator's input register inside the unit.

==================================================  =========  ======================  ============================
Property                                            Kind       Formal assertion        SVA assertion
==================================================  =========  ======================  ============================
A cycle with the unit active and ``rcv_mute`` high  unbounded  ``mute_input_a``        ``rcv_mute_input_a``
is followed by a modulator input of zero
A muted cycle with a slot tick is followed by       unbounded  ``mute_enable_a``       ``rcv_en_mute_a``
``rcv_en_o`` low
A reset cycle, or a cycle with the map invalid or   unbounded  ``off_outputs_a``       ``rcv_outputs_reset_a``,
``ac.enable`` low, is followed by both outputs low                                     ``rcv_outputs_off_a``
==================================================  =========  ======================  ============================

The first property is what we need for the mute to act within one sample: the
modulator input is zero from the cycle after the mute, so no sample that the
interpolator still holds can reach the receiver. k-induction proves all three at depth
2. The cover task reaches a played 1 with the driver enabled, and a mute that meets a
modulator update in flight.

Simulation of the SVA assertions
--------------------------------

The new checkers are bound in the unit testbenches: ``blw_fifo_formal_chk`` in
``lib_fifo``, ``blw_event_log_formal_chk``, ``blw_map_swap_formal_chk`` and
``blw_map_banks_formal_chk`` in ``control``, and ``blw_scheduler_formal_chk`` in
``scheduler``. Every one of these testbenches passes with them on all its seeds under the
simulator and under Verilator. ``blw_fb_mac_formal_chk`` and ``blw_handover_formal_chk``
are bound through ``rtl/blw_chk.f`` and run in every top-level test, but in no unit
testbench.

``blw_slot_bound_formal_chk`` is bound in the ``timebase`` testbench, and
``blw_bin_lock_formal_chk`` and ``blw_bin_mailbox_formal_chk`` in ``bin_link``. All
three are also listed in ``rtl/blw_chk.f``. The ``timebase`` testbench and all five
seeds of ``bin_link`` pass with them under the simulator and under Verilator. With the
mailbox bug that leaves e at n after a delivery, seed 1 of ``bin_link`` under Verilator
stops on ``mail_lost_event_a``. With the mailbox bug that ignores ``count_low`` it
passes, because no test frame sequence joins two messages. With the timebase bug that
takes a step while stimulating, the ``timebase`` testbench stops on its own slot tick
check before any of the new assertions fires.

Deliberate test bugs
--------------------

To see that the proofs can fail, we applied small bugs by hand to copies of the RTL
and ran the matching task once on each. The last six rows were run against the handover
``prove`` task with a free position. These are deliberate test bugs, not part of the
design, and no script in the project repeats them.

================  ==================================================  ===========================
Unit              Deliberate bug                                      Result
================  ==================================================  ===========================
blw_fifo          head read at the write pointer                      ``head_value_a`` fails
blw_fifo          read pointer wraps after entry 2                    ``head_value_a`` fails
blw_event_log     plain records allowed up to ``Depth`` - 3           ``level_a``,
                                                                      ``plain_reserve_a`` fail
blw_event_log     drops of fault records not counted                  ``dropped_a`` unproven
blw_event_log     highest source index granted first                  ``grant_a`` fails
blw_event_log     timestamp stored plus one                           ``head_a`` fails
blw_scheduler     poisoned lists not checked at the boundary          ``poisoned_silent_a`` fails
blw_scheduler     issue check ignores the list's bank                 ``bank_owned_a`` fails
blw_scheduler     repeat check removed                                ``electrode_once_a`` fails
blw_map_swap      compute side switches while the playout side waits  ``roles_a`` fails
blw_map_swap      playout side switches on a pending swap             ``playout_at_tick_a`` fails
blw_map_banks     bank 1 written when the playout side uses it        ``compute_word_a`` unproven
blw_fb_mac        far tap equal to the near tap                       ``pair_distinct_a`` fails
blw_fb_mac        6 kHz addresses placed in the 12 kHz buffer         ``near_in_buffer_a``,
                                                                      ``far_in_buffer_a`` fail
blw_fb_mac        stream read from the live select, not the latched   ``near_in_buffer_a``,
                  one                                                 ``far_in_buffer_a`` fail
blw_scheduler     boundary slot read from the list that played        ``own_entry_a`` unproven
                  before
blw_scheduler     a list that is not whole plays                      ``overrun_silent_a`` fails
blw_scheduler     entry data written into the playing list (both      ``fill_entry_h`` fails
                  data lines)
blw_scheduler     entry valid bits set in the playing list            ``fill_has_h`` fails
blw_scheduler     mute release tried before the overrun check         ``overrun_silent_a``,
                                                                      ``overrun_no_release_a``
                                                                      fail
blw_scheduler     level of the entry for position 3 stored with its   ``fill_entry_h`` fails
                  lowest bit inverted
blw_timebase      step taken although the block stimulates at the     ``step_sum_h``,
                  slot tick                                           ``step_left_h`` fail
blw_timebase      pull-in phases held again in their repeated cycle   ``extend_once_a``,
                                                                      ``extend_h`` unproven
blw_timebase      shortened slot skips phase 121 in place of 120      ``skip_phase_h`` unproven
blw_timebase      PDM sub-counter runs on through a held phase        ``pdm_clk_a``,
                                                                      ``pdm_phase_h`` unproven
blw_bin_mailbox   ``count_low`` not compared                          ``deliver_a``, ``valid_a``
                                                                      fail
blw_bin_mailbox   three slot ticks allowed between two bytes          ``lost_a``, ``lost_inc_a``,
                                                                      ``lost_event_a``,
                                                                      ``valid_a`` fail
blw_bin_mailbox   e left at n after a delivery                        ``lost_a``, ``lost_inc_a``,
                                                                      ``lost_event_a`` fail
blw_bin_mailbox   lost numbers counted modulo 16                      ``lost_a``, ``lost_inc_a``
                                                                      fail
blw_map_swap      compute side ignores ``swap_allow``                 ``compute_at_tick_a``,
                                                                      ``cancel_a`` fail
blw_map_swap      cancel ignored                                      ``cancel_a`` fails
blw_rcv_sdm       modulator input register not cleared by the mute    ``mute_input_a`` unproven
================  ==================================================  ===========================

"Unproven" means the induction step failed while the base case, which is only as deep
as the induction length, found no trace. The task then reports UNKNOWN, which the run
target counts as a failure, but it gives no counterexample.

Where a helper fails first, the property itself was also checked. We removed the
helpers and ran a bounded check of 24 cycles (16 for the position 3 bug) on each of
these bugs. ``own_entry_a`` failed at cycle 12 for the boundary bug, at cycle 4 for the
entry data and at cycle 7 for the position 3 bug. The valid bit bug gave no trace within
24 cycles, because ``own_entry_a`` judges only the pulses that play, and a stale entry
plays only in a later frame. The helpers catch it at once. The position 3 bug passes the
proof with the position fixed at 1, as the former ``prove_later`` task had it.

The timebase rows were run against the ``slot_bound`` ``prove`` task, the mailbox rows
against ``mailbox`` ``prove``, the map swap rows against ``order_free`` and the receiver
row against ``rcv_mute`` ``prove``. A bounded check of the receiver bug found no trace in
the 21 cycles it reached within six minutes, because a sample needs longer than that to
pass the interpolator, so ``mute_input_a`` itself was not seen to fail on it. With the
lost-count and ``RX_VALID`` assertions removed from a copy of the harness, the first two
mailbox bugs also fail ``deliver_a``. In the first timebase row a helper fails first.
The property it breaks, ``length_stimulating_a``, needs a whole slot of about 2,560
steps to fail, beyond the depth of a bounded check in the time-out, so that property
itself was not seen to fail on it.

In simulation the head-word
bug in ``lib_fifo`` fired ``fifo_head_a``, and the pending-swap bug in ``control`` fired
``swap_roles_a``, ``swap_playout_at_tick_a`` and ``swap_playout_follows_a``.

Acoustic clamp
--------------

The harness drives ``blw_ac_limit`` (volume, limiter and MPO clamp of the acoustic
forward path) with a free sample, MPO, release, volume and mute, and a free reset after
the first cycle. The only assumption is that a sample enters at most once in 21 cycles,
as one per slot gives. The harness keeps the MPO of the sample in flight and works out
its clamp level from the formula in :doc:`units/acoustic`. Before ``prep`` ends, the
script makes the word entering the clamp a cut point, so the proof covers any value the
limiter could deliver, not only the ones it does.

==================================================  =========  ======================  ============================
Property                                            Kind       Formal assertion        SVA assertion
==================================================  =========  ======================  ============================
A receiver sample is within the clamp level of its  unbounded  ``within_clamp_a``      ``a_clamp``
own MPO
The clamp level the unit uses is that of its MPO    unbounded  ``clamp_level_a``       ``a_clamp_level``
A receiver sample is never above ``mpo << 7``       unbounded  ``within_mpo_a``        ``a_within_mpo``
A sample that leaves after a cycle with the mute    unbounded  ``muted_zero_a``        ``a_muted_zero``
high is zero
==================================================  =========  ======================  ============================

k-induction proves all four with an induction length of 24. The cover task reaches a muted sample and a negative sample at exactly the clamp level.
A copy of the unit whose clamp let one more step through failed the proof.

Limits
------

* The FIFO and the event log are proven at small sizes only (4 and 8 entries). The
  full-size units differ in their parameters alone.
* The scheduler proof takes the map view rules as assumptions. They are proven for
  ``blw_map_swap`` under alternating ticks, but the two proofs are not run together.
* The map banks are proven against control's write rule as an assumption (no staging
  write and no passing check while a swap is pending). The APB decode that enforces the
  rule is checked only by simulation.
* The handover proof takes the selector's and the filterbank's behaviour as
  assumptions (see its section). The top-level tests check them as assertions, but no
  proof covers them.
* The deliberate test bugs of the MAC and the handover were run against the proofs only,
  not against the SVA checkers in simulation.
* ``own_entry_a`` judges only the pulses that play. No handover property requires an
  entry to play, because the issue checks may drop it, so a scheduler that dropped an
  entry for no reason would break only the helpers, and only where it loses the entry
  from its arrays.
* The rest of control, the framer and the selector have no formal proof.
* The receiver proof shows the mute at the modulator input only. That no sample leaving
  the acoustic path's clamp exceeds the MPO is a property of that path and is not part
  of this proof, and the receiver's own comparator is checked in simulation only
  (``rcv_mpo_report_a``, ``rcv_mpo_cause_a``).
* The slot-length proof covers the timebase with any request. That a follower's link
  asks only what the follower alignment rules say, and when, is checked by the
  binaural testbenches only. The ``requests`` task proves the request bounds alone.
* The slot-length cover task stops in the first slot, so no cover reaches the end of a
  held, stepped or shortened slot. The timebase testbench reaches them in simulation.
* The mailbox proof assumes that a good frame strobe comes only while the link is
  enabled. The link gates the strobe that way, and ``mail_strobe_enabled_a`` checks it
  in simulation. Without the assumption the receiver would count lost messages from a
  strobe in the cycle in which ``ENABLE`` falls.
* The mailbox proof first ran on the receiver and the specification before a tick in
  the cycle of the later strobe was counted between the two frames. It was run again
  after that change, with the monitor counting that tick, and passed.
* The acoustic clamp proof covers the last unit of the forward path only. The mute and
  the clamp at the modulator input, after interpolation, belong to the receiver output
  and are not in this proof.
