Feedback canceller
==================

``blw_afc`` holds two 64-tap NLMS feedback cancellers, one per microphone (0 front,
1 rear). It sits between the front end and the beamformer and takes a third stream,
the receiver sample that ``blw_ac_path`` hands to the receiver output (the reference).
Each canceller estimates the part of its microphone sample that came back from the
receiver, and the beamformer gets the microphone sample less that estimate. The
estimate for a sample only needs receiver samples that are already known, so we
compute it in the sample period before and the audio path gains one subtract stage.
Both cancellers share one pipelined 25 x 25 signed multiplier and run a fixed
sequence of 329 products once per sample.

All samples are 24-bit signed with full scale at +/-2^23. Rounding is round half up,
``round(v, s) = (v + 2^(s-1)) >>> s``, and ``sat24`` and ``sat_tap`` clamp to the 24-bit
signed range. Taps and fitted taps are signed Q1.23 in 24 bits, so a tap of 2^23 - 1
is just below one.

Ports and timing
----------------

================  =========  ==============================================================
Port              Direction  Use
================  =========  ==============================================================
``rst_ni``        in         datapath reset (block or soft reset), low active
``blk_rst_ni``    in         block reset alone, for the event places and the event port
``front``         in         front microphone sample m_0(n) from the front end
``rear``          in         rear microphone sample m_1(n)
``reference``     in         receiver sample r(n) of the same slot, zero while muted
``front_out``     out        e_0(n) to the beamformer, exactly one cycle after ``front``
``rear_out``      out        e_1(n) to the beamformer, exactly one cycle after ``rear``
``fit``           both       fitted-path reads from the coefficient RAM
``ac_ctrl``       both       mute, freeze, restart, tap read-back and status
``events``        out        ``AcGuardReset``, ``AcRestart``, ``FaultAcPath``
================  =========  ==============================================================

Sample n of a microphone arrives at phase 424 of its slot, and the receiver sample
r(n) that the forward path computed from the same slot's samples arrives later in
that slot. The arrival of r(n) starts the canceller's sequence for sample n, which
updates the taps with the errors e_m(n) and then computes the estimates y_m(n + 1)
for the next slot. The sequence runs in the 350 cycles after the one in which the
reference arrives, so the next microphone sample may come 351 cycles after the
reference at the earliest. In the block the reference of a slot must therefore
arrive by phase 2,632 counted from that slot's start, that is by phase 72 of the next
slot, and the forward path delivers it long before that. The bound checker asserts that no microphone sample and no reference sample
arrives while a sequence runs. A reference sample that arrived then would be ignored.

Reference history
-----------------

The canceller keeps the last 128 reference samples in a circular history. In the
sequence for sample n, before r(n) is written, the regressor is

.. code-block:: text

   x_k(n) = r(n - D - k)          k = 0 .. 63,   D = afc_bulk (1 .. 63)

and after r(n) is written the same formula with n + 1 gives x_k(n + 1), which the
estimate uses. The history and every r before the first sample after a reset are
zero. D is read from the map view at the start of each sequence. A bulk delay of 0
(which the checker rejects) is taken as 1.

Subtract stage
--------------

The canceller is active while the map view is valid with ``ac.enable`` = 1, read in
the cycle the microphone sample arrives. Then

.. code-block:: text

   e_m(n) = sat24( m_m(n) - y_m(n) )

and otherwise e_m(n) = m_m(n), bit for bit, whatever the taps and the estimate hold.
Each output is registered, so ``front_out`` and ``rear_out`` are valid exactly one
cycle after their inputs in every mode. The canceller keeps m_m(n), y_m(n) and e_m(n)
for its sequence. After a reset y_m is zero until the first sequence has computed it.

This register is the only delay that the canceller adds to the audio path. The
beamformer now takes its samples at phase 425 instead of 424, and its output and the
AGC's move by the same cycle, so the AGC sample is still written long before the
compute tick at phase 600. D therefore stays at 2,309 cycles. The top-level audio
check expects the beamformer output 68 cycles after the front end's sample (the
beamformer's own 67 plus this stage) and finds every sample at that cycle, and
``latency_onset`` (``make test-top``) finds D between 2,309 and 2,329 cycles, its
search step, against the limit of 2,400 on all three maps.

The sequence
------------

Conditions and map fields (``afc_bulk``, ``afc_mu``, the guard fields) are taken from
the map view and ``ac_ctrl`` in the cycle the sequence starts. For each microphone m:

=========================  ======================================================================
Term                       Meaning at the start of sequence n
=========================  ======================================================================
active                     map view valid and ``ac.enable`` = 1
path_ok_m                  the last fitted-path load of m succeeded (0 after reset)
busy_m                     a load of m is requested, in flight, or done and not yet applied
base_m                     active, ``ac.afc_adapt`` = 1, ``afc_freeze`` = 0, ``rcv_mute`` = 0,
                           path_ok_m and not busy_m (after step 1 below)
=========================  ======================================================================

The sequence then runs these steps in order.

1. **Load requests and applies.** A load that has ended applies now (see below).
   New load requests are raised for both microphones at a start (active now and not
   active at the previous sequence, which includes the first active sequence after
   a reset) and after an ``afc_restart`` pulse in any cycle after the previous
   sequence's start cycle up to this one, and for
   microphone m at a map swap with ``fit.path_written[m]`` = 1. A map swap is a
   sequence whose map view bank differs from the previous sequence's or whose view
   became valid.
2. **Power guard.** See Guard.
3. **Reference power and step.** With the 25-bit multiplier and exact sums,

   .. code-block:: text

      E   = 2^30 + sum_k x_k(n)^2                     (53 bits, unsigned)
      p   = index of the leading one of E             (30 .. 52)
      R   = RecipTable[ (E >> (p - 4)) & 15 ]
      S   = afc_mu * R                                (< 2^23)
      sG  = p >> 1
      sU  = p - sG
      G_m = sat24( round( S * e_m(n), sG ) )

   RecipTable[i] is round(2^15 / (1 + (i + 0.5) / 16)), from 31,775 down to 16,644.
   It is the beamformer's table (``NlmsRecipTable`` in the package), and both units
   read it through the same normalization block. R * 2^-(p+15) approximates 1 / E, so
   a tap read as a fraction moves by about (``afc_mu`` / 256) e x_k / E, with no divide.
4. **Update.** For each m with update_m = base_m and no power-guard reset of m in
   step 2, every tap becomes

   .. code-block:: text

      w_m,k = sat_tap( w_m,k + round( G_m * x_k(n), sU ) )

   Mic 0 is updated before mic 1, and where update_m is 0 the taps are kept.
   ``ac_ctrl.adapting[m]`` shows update_m from the history step (6) on.
5. **Tap-distance guard.** See Guard.
6. **History.** r(n) is written.
7. **Estimate.** For both microphones, whether active or not,

   .. code-block:: text

      y_m(n + 1) = sat24( round( sum_k w_m,k * x_k(n + 1), 23 ) )

   with the taps as they stand after steps 1 to 5.

Guard
-----

Each canceller keeps two power estimates of 31 bits, zero after a reset, which step
2 updates with the values kept at the subtract stage:

.. code-block:: text

   Py_m <= Py_m - (Py_m >> 6) + (y_m(n)^2 >> 22)
   Pm_m <= Pm_m - (Pm_m >> 6) + (m_m(n)^2 >> 22)

With the new values, sample n is a power hit of m when

.. code-block:: text

   M = mantissa of blw_exp2(afc_guard_margin[11:0])       Q1.15, 32,768 to 65,535
   (Py_m >> 8) << 15  >  ((Pm_m >> 8) * M) << afc_guard_margin[15:12]

which reads "estimate power above microphone power by ``afc_guard_margin`` log2
units". M comes from the library's ``blw_exp2``, exactly as the beamformer's margin
does. A run count of hits (16 bits) is kept per microphone. Where base_m holds and
the sample is a hit, the count goes up by one, and if ``afc_guard_hold`` is not zero
and the count reaches ``afc_guard_hold``, canceller m is reset by the power rule.
Where base_m does not hold, or the sample is no hit, the count clears. At a power
reset and at every sequence without base_m, Py_m is set to Pm_m after this step, so
a diverged estimate does not fire the guard again while it decays.

In step 5, where update_m was 1 and ``afc_tap_bound`` is not zero, canceller m is
reset by the tap rule if some new tap has

.. code-block:: text

   abs( w_m,k - f_m,k ) > afc_tap_bound << 8

with f_m,k the fitted tap from the last load of m. The tap taken out of bound is kept
until the reload applies.

A guard reset of m raises a load request for m, clears its run count and raises
``AcGuardReset`` with bit 0 of the argument the microphone and bit 1 the rule (0 tap
distance, 1 power), and pulses ``ac_ctrl.guard_reset`` for one cycle. A canceller has at
most one guard reset per sequence. Because the load request makes busy_m true, the
canceller does not adapt again until its fitted path is back.

Fitted paths and loads
----------------------

The fitted path f_m,k of microphone m sits in coefficient RAM word 1,536 + 64 m + k,
and ``fit.req_index`` is 64 m + k. A load reads the 64 words of one microphone in tap
order through ``blw_fit_if``. The RAM side accepts a request in a cycle with
``req_ready``, in the filterbank's MAC-idle cycles, and answers every request in
order with ``rsp_tap`` and ``rsp_ded``. The canceller has one loader. It serves mic 0
before mic 1 when both wait, and a load that is requested again while it runs is run
again after it ends. A new load of m never starts before the outcome of the last one
has applied, so the fitted copy does not change under a waiting outcome. The fitted copy f_m,k of the canceller is written by each
response as it comes.

A load of m fails when ``fit.path_valid[m]`` is 0 in the cycle it starts (no word is
then read) or when any of its responses has ``rsp_ded`` set. It ends with its 64th
response, or in the cycle it starts if it fails there, and ``fit.load_done[m]`` pulses
in the cycle after it ends. It applies at the first sequence whose reference arrives
in or after the cycle in which it ended:

==========  ========================================================================
Outcome     At the next sequence start
==========  ========================================================================
success     w_m,k = f_m,k for every k, path_ok_m = 1, ``AcRestart`` (arg 0 = m)
failure     w_m,k = 0 and f_m,k = 0 for every k, path_ok_m = 0
==========  ========================================================================

A failure also pulses ``ac_ctrl.fault_path`` and raises ``FaultAcPath`` (arg 0 = m) in
the cycle after the load ends. Control turns the pulse into ``AC_FAULT.PATH``, which
mutes the receiver. With zero taps the failed canceller estimates zero and does not adapt
(path_ok_m is 0) until a load of m succeeds, which takes ``AFC_RESTART`` or a map swap
after the host has rewritten the path. A double-bit error that the scrubber finds in a
fitted word only clears ``path_valid``. The canceller acts on it only when it next needs
that path.

The host may write the fitted words while the block runs. The canceller does not
watch those writes, and they reach the taps only through a load: a map swap with
``path_written[m]`` set, ``AFC_RESTART``, a start or a guard reset.

Events and status
-----------------

=====================  =======================================================  ==================
Event                  Raised                                                   Argument
=====================  =======================================================  ==================
``FaultAcPath``        a load of m fails                                        bit 0 m
``AcGuardReset``       a guard reset of m                                       bit 0 m, bit 1 rule
``AcRestart``          a successful load of m applies                           bit 0 m
=====================  =======================================================  ==================

Each kind and microphone has its own pending place, and the port offers them in the
order of the table, mic 0 before mic 1 within a kind. A new event that finds its own
place still taken is dropped and counted on ``events.lost``. With at most one event of
each kind and microphone per sequence this cannot happen while the event log is served
within a slot.

``ac_ctrl.adapting[m]`` holds update_m of the last sequence (0 after reset).
``ac_ctrl.tap_value`` shows w_m,k for ``ac_ctrl.tap_index`` = 64 m + k in the cycle after
the index is presented, and it follows tap updates with the same one-cycle delay.

Mute, freeze and the path off
-----------------------------

The reference is taken as it comes. While the receiver is muted ``blw_ac_path`` sends
zero, so the history fills with zeros and every estimate dies out within D + 64
samples, like the real feedback. Mute, ``afc_freeze``, ``ac.afc_adapt`` = 0, a failed
path and a load in progress each stop the updates (base_m = 0) but never the estimate
or the subtraction. With ``ac.enable`` = 0 the outputs equal the inputs, the sequence
still runs and the taps are kept, and the next sequence that finds ``ac.enable`` set
again is a start, so both cancellers reload their fitted paths.

Resets
------

``rst_ni`` is the datapath reset, so the block reset and the soft reset do the same
here: taps, fitted copies, history, estimates, power estimates, run counts and the
loader go to zero, and path_ok is 0 for both microphones. The first sequence with
``ac.enable`` set after the reset is a start and loads both paths.

The event places and the event port run on ``blk_rst_ni``. An event raised before a
soft reset is still offered to the log after it, and only the block reset clears it.
The guard-reset and load-failure strobes are registered, so a guard reset or a failed
load found in the cycle before a datapath reset strobes in the reset's first cycle. The
unit raises ``AcGuardReset`` or ``FaultAcPath`` with that strobe, and the control unit
counts it or sets ``AC_FAULT.PATH`` in the same cycle. ``AcRestart`` is raised only
when a load applies at a sequence start, which the reset prevents, so a restart that
would fall in the reset raises nothing. No other event is raised while ``rst_ni`` is
low.

Verification
------------

The unit testbench (``dv/tb/afc``) runs in two halves, and a run passes only when
both do.

The first half compares every output sample, every event, ``adapting`` after each
sequence and random tap read-backs with a bit-true model written from this document
(``afc_model_pkg.sv`` in the testbench). It uses a sample period of 800 cycles, grants
the fit port in 60 % of cycles at random and stalls the event port half the time. The
reference is noise, and each microphone hears it through one of the feedback path
models plus its own noise. The run covers, in order: the map view invalid and then the
path off (pass-through), a start from fitted paths with 20 % tap error, freeze, mute,
``afc_adapt`` off, ``AFC_RESTART``, map swaps with and without a rewritten path, a
double-bit error found by a load and one already marked, the rewrite, tap-distance and
power resets, the path turned off and on, two resets in mid-sequence each followed by
a sample in the first cycle after it, and 40 blocks of random changes to every input.
Events are compared per sample period as sets, because the port's order depends on
the stalls.

The second half closes the loop at the sample level with a sample period of 360
cycles. The testbench's forward path takes the front canceller's output and applies a
gain, a 20 Hz frequency shift (a 31-tap Hilbert FIR and an oscillator), and a fast
limiter at -6 dBFS with instant attack and a release of 2^-10 per sample. Its 24-bit
output is the reference, and each microphone hears it through the 24 kHz model of its
feedback path after 23 samples of block delay. The 23 samples stand for the wait for
the slot tick, the interpolator and modulator (3.3 samples) and the CIC and decimation
half-bands (18.2 samples), so the bulk delay is set to 23 as well. The source is
low-pass noise or a 1 kHz tone, always 20 dB below the limiter at the open-loop gain.
The cancellers start from the fitted path with a fixed 20 % error per tap and use
``afc_mu`` = 2 with both guards off.

We call a loop unstable when the limiter holds for more than 50 ms in a row after the
first half second of a one-second run. The canceller-off limit is found by bisection
in 1 dB steps with the canceller bypassed (the first half shows the bypass to be
exact). The canceller-on limit is found the same way with the bit-true model running
in the loop, searched up to 40 dB above the off limit, and the DUT must then be stable
at that gain. Every DUT sample of the closed loop is also compared with the model, so
the DUT would howl 1 dB above the limit exactly as the model does. The howl run raises the path by 10 dB half a second into a
1.2 s run at 15 dB above the off limit. The tone run plays 1 kHz for 2 s at 10 dB above
the off limit, and the loss is the output power at 1,020 Hz over the last half second
against the same run with adaptation off, which the model gives.

The closed loop takes most of the run time and runs on seed 1 only. Seeds 2 and 3 run
the first half with other random choices. The figures below are from
``make test-unit-verilator TESTS=afc``, seed 1.

===============================  =============  =============  ==================
Path (24 kHz model)              closed fit     open fit       telephone
===============================  =============  =============  ==================
canceller-off limit              28 dB          16 dB          7 dB
canceller-on limit               64 dB          50 dB          44 dB
added stable gain (15 dB)        36 dB          34 dB          37 dB
howl after a 10 dB change        ends 286 ms    ends 276 ms    ends 215 ms
(none later than 500 ms)         after it       after it       after it
2 s tone loss (3 dB)             1.85 dB        1.87 dB        1.87 dB
===============================  =============  =============  ==================

Muted at 17 dB on the telephone path (10 dB above its off limit), the front output in
the last 100 ms of the mute equals the source to within 0.01 dB, 0.11 dB below its
level in the 100 ms before the mute. All 319,200 DUT samples of the closed loop match
the model. The first half compared 1,732, 1,789 and 1,856 samples on seeds 1 to 3, with
254, 208 and 378 events, 106, 82 and 167 guard resets and three path faults each, and
found no difference. No assertion of the bound checker fired. The simulator draws other
random choices from the same seed. Its run of seed 2 alone (the seed 2 step of
``make test-unit TESTS=afc``) compared 1,792 samples with 186 events and 73 guard
resets and passed as well. The closed loop was not run on the simulator for this
revision.

The figures depend on choices of the testbench that the fitting software would make
for a real user: ``afc_mu`` = 2, a 20 Hz shift and the 23-sample bulk delay. With
``afc_mu`` = 4 and a 10 Hz shift (``+mu=4 +shift=10`` on the same testbench) the tone
lost 6.0 to 7.1 dB on the three paths, against a stable gain of at least 40 dB and
howls ending within 172 ms. NLMS follows a single tone about 32 times faster than it
follows noise, because the tone fills two of the 64 dimensions, so the step must be
small against the shift for the tone to survive. The path models are 64
taps long, so the canceller's window holds each of them completely and the stable gain
is limited by the fitted start and the misadjustment, not by a tail outside the window.
