Receiver output
===============

``blw_rcv_out`` turns the acoustic path's 24 kHz receiver samples into the one-bit
stream on ``rcv_pdm_o`` that drives the receiver's class-D stage, and drives the
stage's enable on ``rcv_en_o``. It interpolates by 128 to the PDM rate (3.072 MHz
nominal) in three stages, checks every interpolated sample against the MPO, and feeds
a fourth-order one-bit sigma-delta modulator that runs once per PDM period. The unit
runs on the slot tick and the PDM rise enable of the timebase, so on a binaural
follower it sees the same 19, 20 and 21-cycle PDM periods as the microphones. We
measure the length of every bit in cycles and weight the modulator's input and
feedback by it, which keeps the follower's adjustments out of the audio band.

All samples are 24-bit signed with full scale at +/-2^23. Rounding is "round half up",
``(v + 2^(s-1)) >>> s`` for a right shift by s, and "saturate" clamps to the signed
range of the result width. The constants quoted here are generated, together with the
package ``blw_rcv_pkg``, by ``scripts/gen_rcv_tables.py``, which also prints the
filter and modulator figures below with ``--report``.

Ports and state
---------------

The unit follows the common port list of the acoustic units. The map fields it reads
come from the compute-side view.

====================  =====  =========================================================
Port                  Dir    Use
====================  =====  =========================================================
``rst_ni``            in     datapath reset (block or soft reset), low active
``blk_rst_ni``        in     block reset alone, for the overload count and the events
``tick``              in     ``slot_tick`` (the sample tick) and ``pdm_rise_en``
``map``               in     ``valid``, ``fields.ac.enable``, ``fields.ac.mpo``,
                             ``fields.ac.ovl_window``
``rcv_sample``        in     24 kHz receiver sample from the acoustic path
``ac_ctrl.rcv_mute``  in     the receiver mute computed by the control unit
``ac_ctrl``           out    ``rcv_enabled``, and the strobes ``fault_mpo``,
                             ``fault_overload`` and ``overload``
``events``            out    ``AcOverload``, ``FaultAcOverload``, ``FaultAcMpo``
``rcv_pdm_o``         out    one-bit stream, from a flop
``rcv_en_o``          out    driver enable, from a flop
====================  =====  =========================================================

The unit is *active* while ``map.valid`` and ``ac.enable`` are both 1. While it is
not active, every register of the unit holds its reset value, so ``rcv_pdm_o`` and
``rcv_en_o`` are 0, no new event or strobe is raised and the unit ignores its inputs.
Three things are kept: the count of PDM enables since the slot tick, the overload count,
and events already raised, which are still offered to the event log. Leaving the
active state clears the unit in the next cycle, and an active unit starts from the
reset values. The datapath reset clears everything except the overload count and the
events, which only the block reset clears (see Reset).

The unit is *muted* while it is active and ``rcv_mute`` is 1. A muted unit keeps the
interpolator at its reset values and forces the modulator input to zero in the cycle
after ``rcv_mute`` is first seen, so a mute reaches the modulator within one cycle.
The modulator itself keeps running, so the stream is already in its idle pattern when
the driver is enabled again.

Driver enable
-------------

``rcv_en_o`` changes only at a slot tick, except that it drops in the cycle after the
unit stops being active. At every slot tick it takes the value "active and not muted".
A mute therefore lowers it at the next slot tick, at most 2,560 cycles later, and a
release raises it at the first slot tick after ``rcv_mute`` falls. The unmute is
click-free because the interpolator starts from zero and the acoustic path ramps its
volume up from zero. ``ac_ctrl.rcv_enabled`` is ``rcv_en_o``.

Sample intake
-------------

A valid receiver sample is held until the next slot tick. At each slot tick the
interpolator takes the held sample, or zero if no sample arrived since the previous
slot tick, and a sample whose valid falls in the cycle of the slot tick is held for
the next one. If two samples arrive between slot ticks, the later one is kept. The
acoustic path delivers one sample per slot, so in normal operation each sample goes
into the interpolator at the first slot tick after it.

Interpolator
------------

We number the samples taken at slot ticks x[n]. The three stages below turn each one
into 128 interpolated samples u, one per PDM period of the slot that the tick starts.

================  ===========  ===============================  ==========================
Stage             Rate out     Filter                           Arithmetic
================  ===========  ===============================  ==========================
Half-band         48 kHz       11 taps, equiripple,             pre-add, one product per
                               passband edge 5.76 kHz           pair, round, saturate
Linear            96 kHz       (1/2, 1, 1/2)                    average, round
CIC               3.072 MHz    order 4, rate 32, delay 1        wrapping 40-bit sums,
                                                                round
================  ===========  ===============================  ==========================

Half-band stage
~~~~~~~~~~~~~~~

The taps are designed with the Parks-McClellan method for an 11-tap filter with a
passband to 0.12 and a stopband from 0.38 of the 48 kHz rate. The taps at even
distances from the centre are set to zero, the centre to one half, and the gain of two
of the interpolation is folded into the taps. The even branch must sum to one, so the
rounding residue goes onto its largest tap. In Q1.17 the three pair taps are

======  ==========  ==============
Tap     Value       Samples paired
======  ==========  ==============
t0      78,738      x[n-2], x[n-3]
t1      -16,405     x[n-1], x[n-4]
t2      3,203       x[n], x[n-5]
======  ==========  ==============

For each slot the stage produces two 48 kHz samples, first v0 and then v1.

* v0 = saturate24((t0 (x[n-2] + x[n-3]) + t1 (x[n-1] + x[n-4]) + t2 (x[n] + x[n-5])
  + 2^16) >>> 17). The pair sums are 25 bits, the products 43 bits and the sum of the
  three 45 bits, so nothing wraps.
* v1 = x[n-2], the centre tap.

Linear stage
~~~~~~~~~~~~

Each 48 kHz sample v gives two 96 kHz samples, the average of it and the sample
before, then the sample itself. With p the last v of the previous slot, the four
samples of slot n are

* w0 = (v0 + p + 1) >>> 1
* w1 = v0
* w2 = (v1 + v0 + 1) >>> 1
* w3 = v1

CIC stage
~~~~~~~~~

The CIC works on 40-bit words that wrap (``RcvCicW``), which is exact because its
output never needs more than 40 bits. Four combs with a delay of one run on w0 to w3
in that order, each one c_k = c_(k-1) - (the previous c_(k-1)), with c_0 = w. The
four comb outputs of slot n are z0 to z3.

The integrators run at the PDM rise enables. We count the rise enables after each slot
tick from 0, so the enable at slot phase 19 has index 0 and the one at phase 2,559 has
index 127. Before the first slot tick after a reset the count starts from the reset.
At each enable with index i the integrator input e is registered, z_(i / 32) when
i mod 32 is 4 and 0 otherwise, and in the next cycle all four integrators move at once
from their old values:

* s1 <= s1 + e
* s2 <= s2 + s1
* s3 <= s3 + s2
* s4 <= s4 + s3

The interpolated sample is u = (s4 + 2^14) >>> 15, formed from the new s4 and valid
in cycle 3, counting the enable as cycle 0. Because the CIC taps are positive and each of its 32 polyphase branches
sums to 2^15, u never lies outside the range of the w that made it, so it always fits
24 bits and needs no saturation.

Response and overshoot bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The response of the whole interpolator, computed from the committed taps, is below.

============  ============
Frequency     Response
============  ============
1 kHz         -0.02 dB
4 kHz         -0.26 dB
6.3 kHz       -0.68 dB
8 kHz         -1.56 dB
10 kHz        -3.87 dB
23 kHz        -72.4 dB
25 kHz        -74.2 dB
============  ============

The 23 and 25 kHz rows are the images of a 1 kHz tone. The passband is kept short to
hold down the overshoot, since a bimodal user's acoustic hearing lies mostly below
2 kHz.

The overshoot bound is the largest sum of tap magnitudes over the 128 polyphase
branches of the composite filter, which is the largest ratio of an interpolated sample
to the largest input magnitude. For the committed taps it is **1.4173**, below the 1.5
that the acoustic path's clamp (``AcClampScale`` = 43,690, two thirds) assumes. The
three roundings add at most 1.5 LSB, so with every input sample at most
floor(mpo x 2^7 x 43,690 / 2^16) in magnitude,

    \|u\| <= 1.4173 x (2/3) x mpo x 2^7 + 1.5 < mpo x 2^7

for every MPO from 1 up. A map swap is the one case where this does not hold, as
described under the MPO comparator.

MPO comparator
--------------

The comparator is independent of the acoustic path's clamp. It takes the magnitude of
every interpolated sample u in cycle 3 and compares it in cycle 4 with the bound
B = M << 7, as M stands in cycle 4. An excess is \|u\| > B, and its strobe is high in
cycle 5. M is the map's ``ac.mpo`` except after a change.

When the view's ``ac.mpo`` differs from the value the unit last took, we keep the old
value as a held MPO for the next 10 slot ticks (if a held value is already running, the
larger of the two is kept), and M is the larger of the new and the held value until the
10th slot tick after the last change. Ten slots cover the sample waiting for its slot
tick, the six samples of the half-band stage, the linear stage and the CIC. A swap to a
lower MPO in loud sound therefore does not trip the comparator, and the new MPO alone
applies once the old samples have left the interpolator.

The first excess in a slot raises ``fault_mpo`` for one cycle and a ``FaultAcMpo``
event with the sample's magnitude in arg 23:0. Later excesses in the same slot are not
reported again. The control unit sets ``AC_FAULT.MPO`` and mutes the receiver, so the
excess reaches the modulator input for at most the few cycles until ``rcv_mute`` is
seen.

Modulator
---------

The modulator is a cascade of four delaying integrators with distributed feedback and
a one-bit quantizer on the last one. Its noise transfer function has four zeros at DC
and the poles of a fourth-order Butterworth high-pass (cut-off 0.0633 of the bit
rate), so its peak gain is 1.297. With that choice the generator's model stays stable
for DC inputs up to 0.80 of full scale, above the MPO ceiling of 0.707. The loop is scaled so that its DC product of inter-stage gains is exactly
20 x 2^-14, which lets the first integrator count in cycles and the others take plain
shifts.

Bit lengths
~~~~~~~~~~~

A follower lengthens a PDM period to 21 cycles or shortens one to 19, and a one-bit
stream turns every such period into a full-scale error pulse. The class-D driver and
the receiver integrate the stream over time, so we make the modulator integrate over
time as well. A counter gives the length L of each bit in cycles (the cycles from one
rise enable to the next, saturating at 21), and the modulator's input and all four of
its feedback terms are weighted by L / 20. The length error is then inside the loop and
gets the same fourth-order shaping as the quantization noise. L outside 19 to 21 is
taken as the nearer of 19 and 21 for the weights. Longer bits only come from a
follower's step, which is refused while the receiver plays, and shorter ones only from
the first enable after a reset or a clear.

Update
~~~~~~

We call the bit that starts at rise enable k bit k, with output y_k (0 or 1, taken as
-1 or +1 for its sign s_k), length L_k (taken as 19 to 21 as above) and input u_k. The
input is the modulator's input register as it stands at enable k + 1. That register
takes the sample that the CIC formed at enable k in cycle 3 after that enable, and a
cycle in which the unit is muted clears it until the next sample arrives. At enable
k + 1 the integrators take the whole of bit k:

* x1' = x1 + 20 u_k + (L_k - 20) u_k - s_k F1(L_k)
* x2' = x2 + (x1 >>> 8) - s_k F2(L_k)
* x3' = x3 + (x2 >>> 3) - s_k F3(L_k)
* x4' = x4 + (x3 >>> 3) - s_k F4(L_k)

with the old x1, x2 and x3 on the right. If every \|x_j'\| is at most its limit C_j,
the integrators take the new values. Otherwise the update is an overload and all four
integrators are cleared to 0. We clear rather than clamp because a fourth-order loop
that has reached its limits keeps cycling there. With clamps in their place, the unit
testbench (``make test-unit-verilator TESTS=rcv_out``) saw two full-scale samples leave
the modulator overloaded for 147 slots of zero input. The next bit is y_(k+1) = 1 when
the new x4 is at least zero. The registers are 33 bits wide (``RcvSdmW``). The first
integrator is in cycle units, so F1(L) is 2^23 L.

========  ===============  ==============  ==============  ==============
Stage     C_j              F_j(19)         F_j(20)         F_j(21)
========  ===============  ==============  ==============  ==============
1         2^32 - 1         159,383,552     167,772,160     176,160,768
2         2^27 - 1         9,400,696       9,895,470       10,390,243
3         2^27 - 1         8,322,858       8,760,903       9,198,948
4         2^24 - 1         4,137,239       4,354,988       4,572,738
========  ===============  ==============  ==============  ==============

The limits are twice the largest state seen with a 1 kHz tone and a slow ramp at the
MPO ceiling, rounded up to a power of two less one, so they are never reached in
normal use. After a reset or a clear, x1 to x4 are 0, y is 0 and L counts from 20.

The update at enable k + 1 takes L_k, u_k and y_k in the enable cycle (cycle 0).
``rcv_pdm_o`` carries y_k from
cycle 6 after rise enable k to cycle 6 after enable k + 1, so every bit lasts exactly as
long as the PDM period whose length weighted it.

Overload
~~~~~~~~

A modulator overload is a slot in which any update was an overload. An update reports
its overload in cycle 5 after its enable and counts in the slot where that cycle
falls, so the update at the last enable of a slot (index 127) counts in the next slot,
and a report in the cycle of a slot tick still counts in the slot that ends. At the
slot tick that ends such a slot the unit raises ``overload`` for one cycle (in the
cycle after the tick) and an ``AcOverload`` event whose arg 15:0 is the overload count
after it.

The unit keeps its own copy of ``AC_COUNTS.OVERLOADS`` for the argument. The copy is
16 bits wide, saturates at 65,535 like the register, steps at the clock edge that
raises ``overload`` and is cleared only by the block reset. The control unit counts the
same strobe one cycle later, so the argument always equals ``AC_COUNTS.OVERLOADS``
after the overload. For example, three overloads, a soft reset and one more overload
give the arguments 1, 2, 3 and 4.

An overload is a fault when the previous overload was at most W slot ticks earlier,
where W is ``ac.ovl_window`` and a window of 0 counts as 1. Two overloads in
consecutive slots are therefore always a fault. A fault raises ``fault_overload`` for
one cycle and a ``FaultAcOverload`` event (arg 15:0 the same count) along with the
overload's own strobe and event. The first overload after a reset or a clear is never
a fault. The control unit sets ``AC_FAULT.OVERLOAD`` and mutes.

Events
~~~~~~

Each of the three events has its own one-place hold. An event that finds its place
still full is dropped and counted on ``events.lost``. The event register offers
``FaultAcMpo`` first, then ``FaultAcOverload``, then ``AcOverload``. The strobes to
the control unit do not wait for the event log, so ``AC_FAULT`` is set even when the
log is full.

The three holds and the event register run on ``blk_rst_ni``. An event raised before a
soft reset is still offered to the log during and after it, and is taken or counted
lost like any other. The ``overload``, ``fault_overload`` and ``fault_mpo`` strobes
are registered, so an overload whose slot ends in the cycle before a datapath reset,
or an excess found in that cycle, strobes in the reset's first cycle. The unit raises
its events with those strobes, and the control unit counts them and sets ``AC_FAULT``
in the same cycle, so the log and the registers agree. Nothing is raised in a later
cycle of the reset.

Latency
-------

A sample waits for the next slot tick, at most one slot. From that slot tick, the
interpolator's group delay is 2.5 samples in the half-band stage, 0.25 in the linear
stage and 0.48 in the CIC, and the CIC takes its first input at enable index 4 (slot
phase 99). The integrators add three PDM periods, and the modulator's loop a little
more. The unit testbench measures the delay from the phase of a 1 kHz tone in the
stream: 3.40 samples (0.142 ms) from the slot tick that takes a sample, so at most
4.4 samples (0.18 ms) from its valid.

Reset
-----

The block reset and the soft reset both reach the unit as the datapath reset on
``rst_ni``. Every register of the datapath returns to its reset value, so both outputs
are 0 during the reset and the unit starts again as described under Ports and state.
The held MPO and the count of slots since the last overload are cleared as well, so
the first overload after a reset is never a fault.

The overload count, the event holds and the event register run on ``blk_rst_ni``, the
block reset alone, because the interface specification keeps ``AC_COUNTS`` and the
events that a unit holds for the log through a soft reset. After a soft reset the
count in the event arguments goes on from where it stood. The count does not step
while ``rst_ni`` is low. An overload whose slot ends in the first cycle of the reset is
neither counted nor strobed, so the control unit does not count it either. The bound
checker asserts that the count steps only with ``overload`` and holds through a
datapath reset (``rcv_count_step_a`` and ``rcv_count_reset_a``).

The reset takes hold at the first clock edge with ``rst_ni`` low. Until that edge both
outputs hold their power-up values, like every other output of the block. The clock
must therefore run while ``rst_ni`` is low at power-up, to avoid the driver being
enabled by a random flop.

Testbench
---------

``dv/tb/rcv_out`` drives the unit from a timebase of its own that makes held (21-cycle)
and skipped (19-cycle) PDM periods at the follower's phases, and steps that hold phase
2,559. A stand-in for the acoustic path delivers one sample per slot at phase 700, and
the testbench plays the control unit, muting two cycles after a fault strobe where a
test asks for it. A cycle model written from this document (``tb_rcv_model.sv``)
predicts ``rcv_pdm_o``, ``rcv_en_o``, the interpolated samples, the modulator input, the
comparator bound, the three strobes and every event argument, and the testbench compares
all of them in every cycle.

The receiver model integrates the stream over time. It sums the level of ``rcv_pdm_o``
(+1, -1, or 0 while ``rcv_en_o`` is low) in every clock cycle through four integrators,
dumps them every 32 cycles, filters the result with a twelfth-order elliptic low-pass to
10 kHz (designed by ``gen.py``) and keeps every 40th output. A least-squares fit removes
DC and the tone at its true frequency in cycles, and what remains is the in-band noise
and distortion, given relative to a full-scale sine. A single integrate-and-dump stage
is not enough here, because the noise near multiples of its 1.92 MHz rate folds back
into the audio band.

The figures below come from ``make test-unit-verilator TESTS=rcv_out``. The simulator
(``make test-unit TESTS=rcv_out``) gave the same figures.

==========================================================  ============  ====================
Check                                                       Target        Result
==========================================================  ============  ====================
Noise and distortion to 10 kHz, 1 kHz at -6 dBFS,           -90 dBFS      -116.9 dBFS
20-cycle periods
Same, follower 200 ppm fast (a 19-cycle period in 51 % of   -90 dBFS      -96.8 dBFS
slots)
Same, follower 200 ppm slow (a 21-cycle period in 51 % of   -90 dBFS      -97.0 dBFS
slots)
Interpolated peak over clamped input, worst-case sequence   1.4173        1.41728
at the MPO ceiling
Same, 1 kHz square wave at the clamp                        1.4173        1.16790
Comparator, a DC level 4,000 LSB above the bound            one fault     one fault, muted,
                                                                          driver off
Swap from an MPO of 20,724 to 16,462 in loud sound          no fault      none, with samples
                                                                          up to 2,506,352
                                                                          against a new bound
                                                                          of 2,107,136
A level between the two MPOs after the hold                 one fault     one fault
Two full-scale samples after a quiet stretch                events, then  two overloads, the
longer than the window                                      a fault       second a fault
Overload reported in the cycle of a slot tick, under a      counted in    3 in 92 stepped
full-scale tone with 4-cycle timebase steps                 the slot      slots, all as the
                                                            that ends     model predicts
Mute to modulator input zero                                one cycle     one cycle
Delay of a 1 kHz tone from its sample's valid at phase 700  4.4 samples   4.13 samples
First ``AcOverload`` after a 16-cycle soft reset with the   count before  argument 5 after 4
block reset high                                            it plus one   overloads
Every output and event against the cycle model              no mismatch   16.64 million cycles,
                                                                          none
==========================================================  ============  ====================

``scripts/gen_rcv_tables.py --report`` runs the same measurement on the generator's
Python model of the modulator with a follower 200 ppm fast. It gives -96.9 dBFS with
the length weighting and -69.1 dBFS without it, which is why the feedback takes each
bit's length rather than the modulator running behind a resampler of its own. The
follower's figures are
limited by the slot grid itself: the samples land on slot ticks that are up to a cycle
off the leader's time, which alone gives about -100 dBFS for this tone.

At the top level the same limits are measured at the ports, with the receiver model of
the harness integrating ``rcv_pdm_o`` over time. The tests belong to ``make test-top``,
and the harness compares every receiver sample, ``rcv_en_o`` and ``rcv_pdm_o`` in every
cycle with its own bit-true model of the acoustic chain.

=====================================================  ============  =====================
Check (top-level test)                                 Target        Result
=====================================================  ============  =====================
Noise and distortion to 10 kHz, single block           -90 dBFS      -94.8 dBFS, tone at
(``ac_noise``)                                                       -8.10 dBFS
Same, binaural follower 200 ppm from its leader        -90 dBFS      -94.6 dBFS, tone at
(``ac_follower_noise +ppm=200``)                                     -7.42 dBFS
Largest receiver level with 20 dB of overdrive in      below the     -15.45 dBFS against
every band (``ac_mpo_overdrive``)                      MPO           -12.00 dBFS
Swap to a lower MPO in loud sound (``ac_mpo_swap``)    no fault      none, peak
                                                                     -15.53 dBFS against
                                                                     -12.00 dBFS
``rcv_en_o`` and ``rcv_pdm_o`` against the harness's   no mismatch   none in 9,414,004
model (``ac_noise``, ``ac_mpo_overdrive``,                           cycles
``ac_mpo_swap``, ``ac_resets``, ``ac_mute_loop``,
``ac_latency``)
=====================================================  ============  =====================

The two-block driver does not compare the receiver with the model yet, so the
follower's row has no pin comparison behind it.

The testbench also mutes and releases at random phases, steps the timebase by 700
cycles while muted, turns the path off through ``ac.enable`` and through the map's
validity, applies a block reset (timebase included) and a soft reset in mid-traffic
with a sample in the first cycle after each, and stalls the event log so that events
are counted lost. It drives the block reset and the datapath reset apart. After at
least three overloads it holds ``rst_ni`` low for 16 cycles with ``blk_rst_ni`` high, and
the argument of the next ``AcOverload`` must continue the count of the cycle model,
which keeps its count on the block reset as ``AC_COUNTS`` does. Run alone on the coverage build that ``make coverage`` uses, the
testbench covers all 309 lines and 118 of the 119 branches of the three RTL files. The
branch it misses is the saturation of the count of slots since the last overload, which
needs more than 131,071 quiet slots (5.5 s). It reaches the checker's five cover points
(``cov_rcv_fault_mpo``, ``cov_rcv_fault_overload``, ``cov_rcv_overload_alone``,
``cov_rcv_mpo_held`` and ``cov_rcv_unmute``).

Formal proof
------------

The proof ``rcv_mute`` (``make formal``) takes the whole unit with every input free,
apart from a reset in the first cycle and the timebase's rule that the slot tick and a
PDM enable never coincide. It shows, by induction and with no bound on the length of a
run, that

* a cycle in which the unit is muted leaves the modulator input at zero in the next
  cycle,
* a muted slot tick leaves ``rcv_en_o`` low in the next cycle, and
* a reset cycle or a cycle with the path off leaves both outputs low in the next cycle.

Its cover task reaches a played 1 on ``rcv_pdm_o`` and a mute that meets a modulator
update in flight. The first property is also the concurrent assertion
``rcv_mute_input_a`` of the bound checker, so every simulation of the unit and of the
top checks it as well.

On the whole unit a nonzero sample has to pass the interpolator before it reaches the
modulator's input register, which takes far more cycles than the two that the
induction's base case looks at. A modulator that ignored the mute would then leave the
whole-unit proof undecided, with no trace. We
therefore prove the same property a second time on ``blw_rcv_sdm`` alone, with the
sample stream, the enables, the clear and the mute all free (tasks ``sdm_prove`` and
``sdm_cover``). There a fault shows up within four cycles. The table below gives the
deliberate test bugs we applied to a copy of the RTL to check that.

=================================================  ==============================
Deliberate test bug in ``blw_rcv_sdm``             ``sdm_prove``
=================================================  ==============================
Input register not cleared by the mute             fails, trace at step 3
A sample arriving with the mute wins over it       fails, trace at step 3
=================================================  ==============================
