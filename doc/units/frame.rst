Frame half after the filterbank
===============================

Four stages turn the 24 filterbank results of a pass into a pulse list. The envelope
stage (``blw_envelope``) takes the magnitude of each complex result in the log2 domain
and smooths it per channel. Noise reduction (``blw_noise_red``) tracks a noise floor
per channel and derives an attenuation from the SNR. Loudness (``blw_loudness``) maps
each channel to a clinical level twice, on two independent datapaths, and compares
them. The selector (``blw_chan_select``) collects the 24 records and sends the pulse
list to the scheduler.

The stages are joined by channel streams (``blw_chan_if``). A record moves when
``valid`` and ``ready`` are both high. Records of a pass come in channel order 0 to 23,
and ``last`` is high on channel 23. Every stage may hold its producer off with
``ready`` low and must keep working when records arrive back to back, although the
filterbank sends at most one every 64 cycles. All stages read the compute-side map
view, which holds the map of the running pass for the whole pass.

All log-domain values are Q6.12 log2 units (4,096 = 1.0 = 6.02 dB). In the formulas
below ``>>`` is a shift of a non-negative value, ``>>>`` is an arithmetic shift of a
signed value (rounding toward minus infinity), and ``min`` and ``max`` are plain
integer comparisons. Each formula is evaluated without overflow in the widths of the
RTL, so it can be read as exact integer arithmetic.

Envelope
--------

For the result (re, im) of channel c, both 31-bit signed with 2 fraction bits, the
stage computes the energy ``E = re*re + im*im`` (62 bits unsigned, at most 2^61), its
log2 with the library's ``blw_log2`` (:doc:`library`), and halves it by truncation. The
result's fraction bits are then taken off, so the envelope is the log2 magnitude of the
result counted in whole units and stops at zero:

.. code-block:: text

   half  = max((log2(E) >> 1) - 8,192, 0)   0 for E up to 16, at most 28.5 (116,736)
   diff  = (half << 8) - S[c]               S[c] is the state, 26 bits unsigned
   S[c]  = S[c] + ((diff * env_alpha) >>> 16)
   env   = S[c] >> 8

A full-scale tone at a channel's centre gives an envelope of about 23.0 (94,208), and
only a saturated result reaches 28.5. The state keeps 8 bits below the envelope LSB, so
a small ``env_alpha`` still moves it. The update truncates toward minus infinity. A
rising envelope therefore settles up to 65,536 / ``env_alpha`` state LSBs below its
input, and a falling one settles exactly on it. ``env_alpha`` = 0 freezes the state.
Every S[c] is 0 after reset.

The two squares are registered multipliers, and the sum is registered before the
log2 unit. Channel number and ``last`` travel beside the log2 pipeline in a small tag
FIFO, so the stage does not depend on the log2 latency. The fraction offset has a
register stage of its own, and the smoother takes one cycle for the difference and one
for the product. A result enters the output FIFO (16 entries) 9 cycles after its input
was taken. A credit counter counts records taken and
not yet sent on, and ``ready`` is low once it reaches 16, so the output FIFO never
overflows and the stage runs at one record per cycle when the consumer keeps up.

Noise reduction
---------------

Per channel the stage keeps a floor F[c] (18 bits unsigned) and an applied gain G[c]
(18 bits signed). Both are 0 after reset. For the envelope ``env`` of channel c:

.. code-block:: text

   F[c]   = min(env, F[c] + nr_rise)
   snr    = env - F[c]                                       never negative
   target = 0                                                when snr >= nr_knee
   target = -min(((nr_knee - snr) * nr_slope + 128) >> 8, nr_floor)   otherwise
   gap    = target - G[c]
   G[c]   = G[c] + nr_slew_up       when gap > nr_slew_up
   G[c]   = G[c] - nr_slew_down     when gap < -nr_slew_down
   G[c]   = target                  otherwise

So the floor drops to the envelope at once and rises by ``nr_rise`` per frame, and the
SNR uses the new floor. ``nr_slope`` is Q1.8 (256 = 1 dB per dB), and the product is
rounded half up. ``nr_knee``, ``nr_rise``, ``nr_floor`` and both slew limits are
unsigned Q4.12. The gain is never positive. The record that leaves carries the
unchanged ``env`` and the new G[c] (``nr_result_t``).

The stage is a four-stage pipeline (input register, floor and SNR, slope product,
target) with the gain update in the last cycle. Results go through an 8-entry output
FIFO guarded by a credit counter in the same way as in the envelope stage.

Loudness
--------

The level function is the same on both paths. For channel c with electrode
e = ``chan[c].electrode``:

.. code-block:: text

   x     = env + gain + gain_offset[c]                     gain_offset is signed Q4.12
   w     = ((x - win_base) * win_recip) >>> 12
   u     = min(max(w, 0), 65536)                           Q0.16
   i     = u >> 11,  frac = u & 2047
   L     = P[32]                                           when i = 32
   L     = P[i] + (((P[i+1] - P[i]) * frac) >>> 11)        otherwise
   raw   = T[e] + (((C[e] - T[e]) * L + 16384) >>> 15)
   level = max(0, min(raw, C[e], Q[e]))

P is the 33-point growth table (unsigned 16 bits), T and C come from the electrode
words, and Q[e] is ``derived.charge_level[e]`` from the map view. L always lies between
P[i] and P[i+1], so it fits in 16 bits even for a table the checker would reject. An
electrode index of 24 or more gives level 0. As an example, with ``win_base`` =
65,536 (16.0, 42 dB below a full-scale tone), ``win_width`` = 20,480 (a 30 dB window,
``win_recip`` = 13,107), an input x of 75,776 gives w = 32,767, so i = 15 and
frac = 2,047. With T = 40 and C = 200 and L = 16,384 the level is 40 + 80 = 120.

Path A (``blw_loud_path_a``) is a nine-stage pipeline with three array multipliers
(window, segment and level), each followed by a register. Its answer comes exactly 9
cycles after its input.

Path B (``blw_loud_path_b``) runs the same function on one shift-and-add multiplier
with a 38-bit accumulator, one multiplier bit per cycle: 16 bits for the window
product, 11 for the segment and 16 for the level. It reads the map view through its
own multiplexers, fetches P[i] and P[i+1] one after the other, and raises ``done_o``
51 cycles after ``start_i``. It must answer within 64 cycles, the filterbank's pace,
and the loudness checker asserts that for every start.

The wrapper (``blw_loudness``) takes a record only when both paths are idle, starts
both in the same cycle, and waits for both answers. The comparator then checks
electrode and level. The record it sends carries ``env``, path A's electrode, the
lower of the two levels and the ``mismatch`` bit. We send the lower level so that a
flipped bit in either path can never raise a level while the mute takes effect. On a
mismatch the stage also raises ``EvFaultLoudness`` with the channel number as its
argument. One event waits at the event port until control takes it. A second
mismatch in that time sets the record bit, and its event is dropped and counted in
``EVENT_COUNT.DROPPED`` (the fault is sticky in control anyway).

A record takes 54 cycles from acceptance to the next acceptance, so the stage keeps up
with the filterbank and holds its producer off when records come faster.

Channel selector
----------------

The selector stores env, electrode and level of the 24 records in flops. When the
record with ``last`` arrives it also keeps the three low bits of ``frame_count``. That
is the value of ``FRAME_COUNT`` during the pass, after the compute tick that started it
has counted. Channel c is a candidate when all of these hold:

* ``chan[c].enable`` is set,
* the electrode of its record is enabled in the map and its bit in ``elec_disable`` is
  clear,
* ``frame_count mod (1 << div_code) == div_phase`` (a ``div_phase`` of D or more never
  matches).

The candidates are marked once, in the cycle after the last record. A run-time disable
that comes later changes the next list only, and the scheduler checks every pulse
against the mask again when it issues.

For CIS the selector walks the stimulation order, position p from 0 to
``derived.chan_count`` - 1, and sends channel ``derived.order_chan[p]`` in slot p when
it is a candidate. A position whose channel is not a candidate sends nothing and leaves
its slot idle.

For n-of-m the candidates are ranked by envelope. Channel d beats channel c when its
envelope is larger, or when the envelopes are equal and its electrode index is lower.
Channels on the same electrode (only in a map the checker would reject) fall back to
the lower channel index, so the order is total. A candidate is chosen when fewer than
``n_select`` candidates beat it, which takes exactly min(n, candidates) channels. With n
equal to m and all envelopes tied every candidate is chosen. The chosen channels are
then sent in stimulation order in slots 0, 1, 2 and so on.

The ranking is a pipeline over the flops, not a search. In each of 24 cycles one row
channel is compared with all 24 channels at once on the key {env, ~electrode,
~channel}, and the next cycle counts the wins and sets that row's chosen bit. Ranking
takes 25 cycles after one cycle of candidate marking, and the walk takes one cycle per
order position plus any cycles the scheduler holds ``ready`` low.

A pulse (``pulse_t``) is sent with ``valid``. The list ends with ``done`` high and
``valid`` low, and ``count`` gives the number of pulses sent. An empty list is just
``done`` with a count of 0. The record's ``mismatch`` bit is not used here, because
control mutes on the fault event and the scheduler poisons the list.

Timing
------

The cycle counts after the filterbank's last result are set by the pipeline depths
above, and the table adds them up for the last channel with the scheduler always ready.
They were not measured at the top level.

==============================================  ======
Step                                            Cycles
==============================================  ======
Envelope, into the output FIFO and out          10
Noise reduction                                 5
Loudness, both paths and the comparator         53
Selector, candidates and ranking                27
Selector, walk of 24 positions and ``done``     25
Total                                           120
==============================================  ======

Ports
-----

Every module has ``clk_i`` and ``rst_ni`` (synchronous, active low) first. The map
view is ``blw_map_if.unit`` everywhere.
The loudness stage also takes ``blk_rst_ni``, the block reset alone, for its fault event
place.

====================  ================================================================
Module                Ports besides clock, reset and map view
====================  ================================================================
``blw_envelope``      ``in`` (``blw_chan_if.rx``, ``fb_result_t``), ``out``
                      (``blw_chan_if.tx``, ``env_result_t``)
``blw_noise_red``     ``in`` (``env_result_t``), ``out`` (``nr_result_t``)
``blw_loudness``      ``in`` (``nr_result_t``), ``out`` (``loud_result_t``), ``fault``
                      (``blw_event_if.src``)
``blw_loud_path_a``   ``valid_i``, ``chan_i``, ``env_i``, ``gain_i``, ``valid_o``,
                      ``electrode_o``, ``level_o``
``blw_loud_path_b``   ``start_i``, ``chan_i``, ``env_i``, ``gain_i``, ``busy_o``,
                      ``done_o``, ``electrode_o``, ``level_o``
``blw_chan_select``   ``tick`` (``blw_tick_if.dst``), ``in`` (``loud_result_t``),
                      ``list`` (``blw_list_if.tx``)
====================  ================================================================

Assertions
----------

Each stage has a bound checker in ``rtl/chk``. All four check that a stalled record
keeps its value, that records come in channel order with ``last`` on channel 23, and
the unit's own rules below.

=========================  ==============================================================
Checker                    Rules besides handshakes and record order
=========================  ==============================================================
``blw_envelope_chk``       credit count within the FIFO depth, no push into a full FIFO,
                           no log2 result without a tag, envelope at most 28.5
``blw_noise_red_chk``      no push into a full FIFO, gain never positive, envelope
                           passed on unchanged
``blw_loudness_chk``       path A equals path B unless a testbench allows a mismatch, the
                           mismatch bit and the event follow the comparison, event held
                           until taken, path B done within 64 cycles, path A answer 9
                           cycles after its input, output level at most C and the charge
                           level
``blw_chan_select_chk``    no electrode or channel twice in one list, no pulse on a
                           disabled channel or electrode, electrode of the pulse is its
                           channel's, level at most C, slots rising, n-of-m slots packed,
                           ``count`` equal to the pulses sent and at most n for n-of-m,
                           ``done`` never with ``valid``
=========================  ==============================================================

Verification
------------

Three unit testbenches compare the RTL with Python models written from the formulas
above. Each runs three seeds with ``make test-unit TESTS="loudness chan_select
envelope_nr"`` in the simulator and with ``make test-unit-verilator`` for coverage.

==================  =========================================================================
Testbench           What it drives and checks
==================  =========================================================================
``envelope_nr``     Envelope and noise reduction in a chain, 6 maps of 40 passes each, with
                    results from zero to full scale, random maps (``env_alpha`` 0 and
                    65,535 included), back-to-back and gapped input, random and long
                    output stalls, and a reset with records in flight. Every output
                    record is compared with the model.
``loudness``        8 random maps of 4 passes (narrow and wide windows, flat T = C maps,
                    unordered tables, charge levels below C, and maps the checker would
                    reject with T above C or an electrode index above 23), inputs below,
                    inside and above the window, random output and event back pressure. Both paths
                    must agree with each other and with the model. A last pass forces
                    path B's level on one channel from the testbench and expects the
                    mismatch bit, the lower level and exactly one event for that channel.
``chan_select``     300 random passes of CIS and n-of-m, 4 to 24 channels, dividers and
                    phases against random frame counts, map and run-time disabled
                    electrodes, n equal to m with all envelopes tied, many equal
                    envelopes, back-to-back records, scheduler stalls, resets during
                    collection and run-time disables that change after the marking. Every pulse and count is compared with the model.
==================  =========================================================================

The model of ``blw_log2`` in the envelope test follows the description in
:doc:`library`. Only the unit testbenches have been run on these stages. The accuracy
against the double-precision chain and the top-level timing above are not measured
here.
