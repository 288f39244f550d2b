Audio half
==========

The audio half turns the two PDM microphones and the I2S input into one 24 kHz sample
stream for the filterbank. Every stage runs once per slot of 2,560 cycles, so none of
them needs more than one multiplier. The front end delivers the front, rear and
auxiliary samples at phase 424 of each slot (``SamplePhase``), the beamformer answers 67
cycles later (phase 491) and the AGC 17 cycles after that (phase 508), so the sample
reaches the filterbank's half-band tree before the compute tick at phase 600
(``ComputePhase``). The interface specification (Timebase) gives these fixed points.

All samples are 24-bit signed with full scale at +/-2^23. The map fields that are
compared with a signal level (``mic_sat_level`` and ``agc_threshold``) are set on an
18-bit scale with the same full scale, on which a sample reads 1/64 of its value, and
the steps below scale them where they meet a sample. Rounding is always "round half
up", that is ``(v + 2^(s-1)) >>> s`` for a right shift by s, and saturation clamps to
the target width. Where a step below says "saturate", the range is that of its result width.

Timebase
--------

``blw_timebase`` holds the slot phase counter (0 to 2,559) and two sub-counters of 20 and
40 cycles that are cleared with it, because 2,560 is a multiple of 40. The PDM, chip and
bit strobes on ``blw_tick_if`` are decoded from these counters. The back-telemetry sample
strobe has its own free-running count of 10 cycles, which no slot adjustment touches.

================  ==================================================================
Signal            High in the cycles where
================  ==================================================================
``slot_tick``     slot phase is 0
``pdm_clk``       slot phase mod 20 is 0 to 9
``pdm_fall_en``   slot phase mod 20 is 9
``pdm_rise_en``   slot phase mod 20 is 19
``chip_en``       slot phase mod 20 is 8
``bit_en``        slot phase mod 40 is 8
``bt_sample_en``  cycles since reset mod 10 is 0
``compute_tick``  slot phase is 600 and the frame's slot countdown has reached zero
``playout_tick``  the first slot tick after a compute tick
================  ==================================================================

The first cycle after reset is phase 0 of slot 0, and the first compute tick falls at
phase 600 of slot 0. In the cycle after every compute tick we load the countdown with F,
which is ``frame_slots`` of the compute map view, or 6 while the view's ``valid`` is low.
A value below 6 is taken as 6 (a committed map never has one). The countdown steps down
on each slot tick, and the next compute tick comes at phase 600 of the slot where it is
zero, which is exactly F slots later. A change of the view at any other time only affects
the frame after the next compute tick.

A binaural follower changes the length of single slots through ``blw_bin_if``. The
timebase samples ``adjust`` and ``adjust_cycles`` in the cycle of each slot tick and
applies them to the slot that this tick starts. A held phase keeps the slot phase and
both sub-counters for one more cycle, and the strobes decoded from them fire only in the
first of the two cycles. A skipped phase advances all three counters by two. Every phase
therefore keeps its place in the slot, and each slot still carries 128 PDM periods, 128
chips and 64 link bits. A unit that decodes ``slot_phase`` itself sees a held phase in
two cycles, so no unit acts on phases 100, 140, 180, 2,559 or the skipped 120 (the
front end uses 322, 424, 962, 1,602 and 2,242, the framer phase 8).

==============  ================================  ============  ========================
Request         Effect on the slot                Slot cycles   Allowed
==============  ================================  ============  ========================
``AdjNone``     none                              2,560         always
``AdjExtend``   phases 100, 140 and 180 held for  2,560 + n     always
                the first, second and third of
                n extra cycles (n from 0 to 3)
``AdjShorten``  phase 120 skipped                 2,559         always
``AdjStep``     phase 2,559 held for G cycles     2,560 + G     while ``stimulating_i``
                (G from 1 to 2,559)                             is low, ignored otherwise
==============  ================================  ============  ========================

The held and skipped phases lie between the frame start at phase 8 and the decimation
phase L = 259, each in its own PDM period and its own chip, so a PDM period or a chip
lasts 19 to 21 cycles and D is unchanged. Phase 120 is the first cycle of a PDM period,
so skipping it shortens the high half of that period to 9 cycles. A step stops the PDM
clock low and stretches the last chip of the frame by G cycles, which is why it is
refused when ``stimulating_i`` is high at the slot tick, and why a held cycle of phase
2,559 also needs ``stimulating_i`` low in that cycle. Stimulation that starts during the
hold therefore ends it early. In ``blw_top`` the input is high while ``mute_o`` is low or
``rcv_en_o`` is high, because a step also stops the receiver's bits for up to a slot and
the user would hear the gap as a click. With no request, which is the state after reset and
whenever the binaural link is off, the timebase runs exactly as it did without the
interface. The bound checker holds every slot to its expected length, every slot
without a step to 2,559 to 2,563 cycles, and the PDM and chip strobes to 19 to 21
cycles apart outside a step. The unit testbench (``make test-unit TESTS=timebase``)
builds each slot as its list of phases from the request and checks every strobe in
every cycle, with each request, a request withdrawn before its tick, a step cut short
by stimulation, and 240 slots of random requests.

``slot_count`` and ``frame_count`` count slot ticks and compute ticks since reset. Each
one increments on the clock edge that ends its tick cycle, so during the tick cycle of
slot s the slot count still reads s, and during compute tick k the frame count reads k.
A unit that needs the list number latches ``frame_count`` on the compute tick.

Front end
---------

PDM receiver
~~~~~~~~~~~~

``pdm_clk_o`` is ``pdm_clk`` delayed by one register, so the pin is high in cycles 1 to 10
of each PDM period and low in cycles 11 to 20. The data line passes ``blw_sync`` (two
stages). We take the front bit from the synchronizer two cycles after ``pdm_fall_en`` and
the rear bit two cycles after ``pdm_rise_en``. These are the line levels in cycles 9 and
19 of the period, one cycle before the pin edge. A 1 counts as +1 and a 0 as -1.

CIC decimator
~~~~~~~~~~~~~

Each microphone has a fourth-order CIC with rate 32, in 22-bit two's complement that
wraps. The integrators are registered: on every bit x,

.. code-block:: text

   i1 <= i1 + x
   i2 <= i2 + i1      (old i1)
   i3 <= i3 + i2      (old i2)
   i4 <= i4 + i3      (old i3)

The front end dumps ``i4`` at slot phases 962, 1,602, 2,242 and 322 (dumps 0 to 3 of the
slot). The slot's last rear bit is the line level of phase 259, and the registered
integrators pass a bit on to ``i4`` three bits after it enters, so dump 3 at phase 322 is
the first that holds it and closes the sample of the slot. The very first dump after
reset (phase 322 of slot 0) sees the 16 bits of each microphone taken since reset, and
dump j after reset, counted from 0 there, holds ``i4`` after the first 16 + 32 j bits. The comb
stages run one per cycle after the dump, each ``c_out = c_in - c_in(previous dump)``, and
the result c is ready 5 cycles after the dump. A constant input of all ones gives
c = 2^20, so 2^20 is full scale here.

Half-band decimators
~~~~~~~~~~~~~~~~~~~~

Two half-band stages (``DecHb1``, 19 taps, and ``DecHb2``, 63 taps, both signed Q1.17 in
``blw_coef_pkg``) share one 28 x 18 multiplier per microphone. Every CIC output is shifted
into the first stage's history (h1[0] is the newest). After dumps 1 and 3 of a slot the
first stage computes

.. code-block:: text

   u = saturate28( round( sum_k DecHb1[k] * h1[k], 11 ) )

and shifts u into the second stage's history. After dump 3 the second stage computes

.. code-block:: text

   v = saturate24( round( sum_k DecHb2[k] * h2[k], 20 ) )

The first stage keeps 6 bits below one CIC unit, which is 3 bits finer than the
sample, so its rounding adds less than 1 % to the noise power of the output rounding.
The shift of 20 takes u to the sample scale, on which the CIC's full scale of 2^20
reads 2^23. Both sums are exact in the 50-bit accumulator. Histories start at zero after reset.

In model terms, with c[j] the CIC output of dump j counted from 0 at the first dump after
reset (c[j] = 0 for j < 0), u[m] = f1(c[2m], ..., c[2m-18]) and
v[n] = f2(u[2n], ..., u[2n-62]). Dump j = 4n is dump 3 of slot n. The second stage
finishes at phase 416 of slot n, and v[n] goes out at phase 424 of the same slot, so
after a block reset the first sample, v[0], appears at phase 424 of slot 0.

I2S receiver
~~~~~~~~~~~~

SCK, WS and SD pass one three-bit ``blw_sync``, and we act on rising SCK edges seen on
the synchronized clock. The first rising edge that sees WS low after an edge that saw
it high starts a left word. The 24 rising edges after it shift in SD, MSB first, and
the 24th completes the word w (signed).

SCK counts as idle once 256 cycles have passed without a rising edge (more than six
bit clocks at the nominal rate). An idle SCK stands for WS high and drops a word that
was cut off, so the first rising edge after the codec starts or restarts that sees WS
low starts a left word. A codec that begins with WS low and sends the MSB of its left
word one bit clock later is therefore received from its first word on. After an idle
SCK, rising edges count only from the first falling edge on, because the codec drives
WS and SD on falling edges, so a codec whose SCK idles low and starts with a rising edge
loses nothing by it. The idle count
starts at zero after reset, so a codec that is already running when reset ends is not
taken as starting, and its first left word is the one after a WS edge. The sample is
the word w itself, with no rounding, so the I2S and microphone samples share one full
scale.

The word is pushed into the resampler (below) in cycle c + 2, where c is the cycle in
which its 24th rising SCK edge is first sampled high on ``i2s_sck_i``. That is two
synchronizer stages, and the edge itself is found without a further register. The
front end reads the resampler at phase 424 of every slot, when it delivers its
samples, and the resampler's output is the auxiliary sample.

I2S resampler
~~~~~~~~~~~~~

``blw_i2s_resamp`` lets the auxiliary input run on the codec's own crystal while the
sample tick follows the binaural leader. It takes the receiver's words into a 64-entry
buffer at the codec's rate and hands one sample out on every read, interpolated at a
read position that advances by a ratio close to one. A proportional-integral loop on
the buffer fill steers the ratio until the fill settles at 32 samples, so the input
comes out 32 samples (1.33 ms) late for any codec offset within the loop's range.

The state is listed below. Both the block reset and the soft datapath reset return it
to the values in the last column. The buffer itself (64 x 24 bits behind
``blw_ram_2p``) is not cleared, and no entry is read before it has been written again.

=============  =====  ===========================================  ===========
Name           Bits   Meaning                                      After reset
=============  =====  ===========================================  ===========
W              8      words written, modulo 256                    0
T              13     cycles since the last write, saturating      7,680
H              8      words written since the codec started        0
R              1      running                                      0
i              8      read position, integer part (modulo 256)     0
f              32     read position, fraction                      0
S              24     step, signed, in units of 2^-32 sample       0
I              24     loop integral, signed, same unit             0
y              24     output register                              0
=============  =====  ===========================================  ===========

Writes
^^^^^^

We number the words from the reset as x[0], x[1], and so on. The word pushed in a cycle
(the receiver's push, cycle c + 2 above) goes into entry W mod 64, and W counts up by
one at the end of that cycle, so x[j] sits in entry j mod 64 until it is overwritten 64
words later. T is 0 in the cycle after a push and counts up by one in every later
cycle until it reaches 7,680 (three nominal periods), where it stays. T counts clock
cycles, so held and skipped slot phases make no difference to it. The resampler counts
as stopped in every cycle in which T is 7,680. H counts the pushes made while R is 0,
up to 48, where it stays. In a stopped cycle H is set to 1 if there is a push and to 0
otherwise, so it counts the words since the codec started.

Reads
^^^^^

A read is a cycle with ``read_i`` high. Every read outputs y as it stands in that
cycle. A read uses W and T as they are in its own cycle, so a push in the read cycle
counts from the next read on. What else a read does depends on the state.

=========================================  ==============================================
Read in cycle t                            Action
=========================================  ==============================================
stopped                                    nothing (y is already 0 or clears now)
R = 0 and H < 48                           nothing, the output is 0
R = 0 and H = 48 (start)                   i = W - 32, f = 0, S = 0, I = 0, R = 1, then
                                           the fill check and the pass
R = 1                                      advance, then the fill check and the pass
=========================================  ==============================================

The advance adds one sample and the step to the 40-bit position (i, f), modulo 2^40:

.. code-block:: text

   (i, f) = (i, f) + 2^32 + S

The fill check takes the new position and measures the fill F in whole samples and
the error e in units of 2^-32 sample. The constant 1,677,722 is 2^32 / 2,560 rounded
to nearest, so T times it is the fraction of a nominal period since the last write.
e is exact in 44 bits and is not clamped, and T above 2,560 simply adds more than one
sample.

.. code-block:: text

   F = (W - i) mod 256
   e = (F - 32) * 2^32 + T * 1,677,722 - f

With F from 17 to 46 the loop is updated as below, where ``>>>`` is an arithmetic
shift (rounding toward minus infinity) and both right sides use the old I. The clamp
limits to -2^22 and +2^22 inclusive (977 ppm).

.. code-block:: text

   S = clamp( I + (e >>> 10) )
   I = clamp( I + (e >>> 22) )

With F outside 17 to 46 a read would use a word not yet written or already
overwritten, so the read slips instead. S, I and f are kept and only i moves:

===========  =============  ====================================  ===========================
Fill         New i          Effect                                Outputs (cycle t + 3)
===========  =============  ====================================  ===========================
F < 17       W - 17         a word is repeated                    ``slip_o``
F > 46       W - 46         a word is dropped                     ``slip_o``, ``slip_drop_o``
===========  =============  ====================================  ===========================

W here is the count of the read cycle. A slip after a one-sample drift moves i by one,
and a codec beyond the loop's range slips again each time its fill crosses an edge.
The front end turns the slip into ``I2sSlip`` with argument 0 for a repeat and 1 for a
drop.

Interpolation
^^^^^^^^^^^^^

After the fill check, one pass computes the output for the next read at the position
(i, f) as it now stands. The top 6 bits of f pick the kernel phase m, and the 16 bits
below them are the blend fraction c. The low 10 bits of f are not used. Both phases m
and m + 1 (m + 1 can be 64) are summed exactly in 47 bits, and then

.. code-block:: text

   m    = f[31:26]                      0 .. 63
   c    = f[25:10]                      0 .. 65,535
   A(r) = sum over k = 0..31 of h[64 k + r] * x[(i + 16 - k) mod 256]
   B(r) = A(r) >>> 10                   6 guard bits below the sample LSB
   y    = saturate24( round( B(m) + ((B(m+1) - B(m)) * c >>> 16), 6 ) )

where ``round(v, 6)`` is ``(v + 32) >>> 6`` as everywhere in the audio half. The 32
words run from x[i - 15] to x[i + 16], and at an integer position (f = 0) the kernel
picks x[i] alone. The kernel h[n] is even about n = 1,024, so ``blw_resamp_rom`` holds
h[0] to h[1,024] and h[n] = h[2,048 - n] above that. Its values (18-bit signed, 16
fraction bits, h[1,024] = 65,536) are

.. code-block:: text

   t    = n / 64 - 16
   h[n] = floor( 2^16 * sinc(t) * I0(8 sqrt(1 - (t / 16)^2)) / I0(8) + 0.5 )

computed in double precision by ``scripts/gen_resamp_table.py``, which writes the ROM,
and a model should take the table from the ROM or the script rather than compute it
again. The pass takes 64 multiplier cycles plus its pipeline, and y holds the result
from cycle t + 73 on, long before the next read. At the start read the output is still
0, and the first interpolated sample comes at the read after it.

Start, stop and resets
^^^^^^^^^^^^^^^^^^^^^^

After a reset or a stop, the first push makes T 0 and H 1, and the 48th push makes H
48. The first read after that starts the resampler with i = W - 32, so at the start F
is 32 and e is T * 1,677,722, and the pass reads x[W - 47] to x[W - 16], all of them
written since the codec started.

When the codec stops, the last push in cycle p makes T reach 7,680 in cycle p + 7,681.
From that cycle on no read advances the position or starts a fill check or a pass, and
a check or pass in flight is abandoned without a slip. R, H and y clear at the end of
that cycle (H becomes 1 if a push falls in it), so a read in cycle p + 7,681 still
outputs the last result and every later read outputs 0 until 48 new words have
arrived and a read starts the resampler again. W and the buffer are kept across a
stop.

Both the block reset and the soft datapath reset put the resampler into the stopped
state of the table above (T = 7,680, H = 0, W = 0), together with the receiver, so the
first word after the reset is x[0] and the resampler starts at the first read after 48
words.

Loop behaviour
^^^^^^^^^^^^^^

The gains make the loop critically damped with a time constant of about 2,000 samples
(85 ms), so a codec 300 ppm off settles well within one second. Because of the clamp,
the read position moves by 1 - 2^-10 to 1 + 2^-10 samples per read outside a slip. The read
interval is whatever the timebase makes it (2,559 to 2,563 cycles, or 2,560 + G after a
step), and the loop treats a longer slot like a slower tick.

The unit testbench (``make test-unit TESTS=i2s_resamp``) drives a codec with a 128-cycle
period, so that seconds of samples run quickly. It compares every output with the tone
at the read position that the unit used, computed in double precision, and separately
with the tone at the codec's own time less one fixed delay (the mean over the settled
part of the run), which also counts the loop's jitter. The second figure is taken from
one second after the start. The errors below are error power relative to the power of
a tone at -1 dBFS.

=====================  =======  ==========  ================  ================  ===========
Codec                  Tone     Duration    At the position   Against time      Bound
=====================  =======  ==========  ================  ================  ===========
300 ppm fast           10 kHz   3 s         -78.9 dB          -76.0 dB          -66 dB
300 ppm slow           10 kHz   3 s         -79.0 dB          -76.7 dB          -66 dB
300 ppm fast           8 kHz    2 s         -81.8 dB          -78.7 dB          -70 dB
300 ppm slow           1 kHz    2 s         -92.6 dB          -91.4 dB          -70 dB
on the tick            10 kHz   2 s         -80.0 dB          -81.2 dB          -66 dB
=====================  =======  ==========  ================  ================  ===========

None of these runs slipped, the fill stayed within 31 to 33 samples, and the delay
stayed within 0.0002 samples of its mean after the first second. A codec 3,000 ppm fast
slipped 35 times in one second, each reported as a drop, and one 3,000 ppm slow slipped
34 times without a drop. Every slip moved the read position by exactly one sample. A
codec within the range that stops gives silence within three periods and no slip, and
the resampler starts again after it returns. Four sample periods lengthened by almost
a period each, as a follower's step lengthens its slot, left the fill within 31 to 33
samples without a slip. A full-scale square wave overshoots between its samples and
the output saturates at both rails without wrapping. The bounds come from the kernel
alone. Its worst error at any fixed position, which the generator prints, is -75.3 dB
for tones up to 8 kHz and -69.2 dB up to 10 kHz.

Microphone health
~~~~~~~~~~~~~~~~~

The monitor evaluates every check once per slot, on the samples the front end delivers
at phase 424. Every check is off while the map view is not valid, and each one is
also off while its threshold field is zero.

=====================  ==========================================================================
Check                  Condition at the evaluation
=====================  ==========================================================================
stuck (per mic)        the PDM bits of that microphone have shown no transition for at least
                       ``mic_stuck_clocks`` periods (a saturating count of equal successive bits)
saturated (per mic)    the last ``mic_sat_count`` samples in a row all had
                       abs(x) >= 128 * ``mic_sat_level``
mismatch (pair)        neither microphone carried a stuck or saturated flag before this
                       evaluation, and the coarse levels have differed by more than
                       ``mic_mismatch`` for ``mic_mismatch_hold`` evaluations in a row
=====================  ==========================================================================

The stuck count of a microphone is 16 bits and 0 after reset. Every PDM bit of that
microphone adds one to it (saturating at 65,535) when it equals the bit before, and
clears it otherwise. The bit before the first one after reset counts as 0. An
evaluation uses the count of the bits taken before the cycle in which the samples are
delivered, and the condition is a count of at least ``mic_stuck_clocks``.

The coarse level of a microphone is taken from a smoothed magnitude
``a <= a - (a >> 8) + abs(x)`` (32 bits unsigned, starting at zero). With p the index of
the leading one of a, the coarse level is ``16 p`` plus the 4 bits below the leading
one, so one step is 1/16 of a log2 unit (0.38 dB) and ``mic_mismatch`` is in those
steps. When the mismatch flag sets, we record which microphone has the lower level
(rear when its level is strictly lower), and the mismatch flag excludes only that one.

A stuck or saturated flag sets at the evaluation where its condition holds. The flags
of one microphone clear together at the ``mic_recovery_hold``-th evaluation in a row
without a stuck or saturated condition on it (a hold of 0 or 1 clears at the first
one). The mismatch flag clears the same way after ``mic_recovery_hold`` evaluations
without the mismatch condition.

A microphone is excluded (``mic_excluded_o``, bit 0 front, bit 1 rear) while it is stuck
or saturated, or while it is the quieter one of a mismatch. The flags change two cycles
after the samples are delivered, and the beamformer takes the exclusions in the cycle the
samples arrive, so a flag set by the samples of one slot acts from the next slot's
sample on. Every change of the six
flags raises ``MicFlags`` with the flags in bits 5:0 and the exclusions in bits 7:6.
The front end holds one pending ``MicFlags`` and one ``I2sSlip`` besides the event on its
port. A change that finds its pending place taken is dropped and counted in
``EVENT_COUNT.DROPPED``, so the log keeps the first flags of a burst (the interface
specification, Event log).

Beamformer
----------

``blw_beamformer`` runs a fixed micro-sequence on one 26 x 24 signed multiplier each
time the front and rear samples arrive, and outputs one sample 67 cycles later. Its
mode is fixed for the whole sample when it arrives:

=============================  ===========================================================
Condition                      Mode and output
=============================  ===========================================================
both microphones excluded      omni on zero, ``MicsBothOut`` when this state begins
front excluded                 omni on the rear sample
rear excluded                  omni on the front sample
``bf_mode`` 1                  fixed, output c_f
``bf_mode`` 2                  adaptive, output y
otherwise                      omni on the front sample
=============================  ===========================================================

Histories f[k], r[k] and b[k] hold the last 8 front, rear and backward-cardioid samples
(k = 0 is the current one). B[k] is ``bf_fir[k]`` in signed Q1.15, and the NLMS taps
W[k] are 24-bit signed Q2.22, starting at zero. Every sample computes all of the
following, whatever the mode.

.. code-block:: text

   c_f  = saturate24( round( (f[0] << 15) - sum_k B[k] * r[k], 15 ) )
   b[0] = saturate24( round( (r[0] << 15) - sum_k B[k] * f[k], 15 ) )
   y    = saturate24( round( (c_f << 22) - sum_k W[k] * b[k], 22 ) )

   E    = sum_k b[k]^2 + 2^28
   p    = index of the leading one of E           (28 .. 51)
   R    = RecipTable[ 4 bits below the leading one of E ]
   G    = round( R * bf_mu * y, 22 )
   W[k] = saturate24( W[k] + round( G * b[k], p - 21 ) )     adaptive mode only

RecipTable[i] is round(2^15 / (1 + (i + 0.5) / 16)), from 31,775 down to 16,644, so
R * 2^-(p+15) approximates 1 / E and the update is ``bf_mu / 256`` times
y * b[k] / E in tap units. There is no divide. The offset 2^28 of E stands for 2^16 on the 18-bit
scale, and the shifts of G and of the update absorb the 6 bits between the two scales,
so G stays below 2^24 for any mu.

The divergence guard then keeps two power estimates of 31 bits, starting at zero,

.. code-block:: text

   P_y <= P_y - (P_y >> 6) + (y^2 >> 22)
   P_f <= P_f - (P_f >> 6) + (c_f^2 >> 22)

and the sample is a power hit when

.. code-block:: text

   M = mantissa of blw_exp2(bf_div_margin[11:0])       Q1.15, 32,768 to 65,535
   (P_y >> 6) << 15  >  ((P_f >> 6) * M) << bf_div_margin[15:12]

which is "output power above forward-cardioid power by ``bf_div_margin`` log2 units".
The margin is Q4.12, and its fraction goes through the library's ``blw_exp2`` (the
library description gives the exact table and rounding), so 2^m is taken from the
same table as everywhere else. For example a margin of 0x0800 (0.5) gives M = 46,341,
and 0x1C00 (1.75) gives M = 55,109 and a shift of 1. The exp2 runs every cycle on the
map field, and the map view changes only at a compute tick, long after the guard step
of a sample. In adaptive mode the taps are cleared, and ``BfReset`` is raised, when either

* ``bf_tap_bound`` is not zero and some abs(W[k]) exceeds ``bf_tap_bound`` read as Q1.15
  (``bf_tap_bound << 7`` in tap units), which sets bit 0 of the argument, or
* ``bf_div_hold`` is not zero and this is the ``bf_div_hold``-th power hit in a row, which
  sets bit 1.

The run of power hits restarts after a reset of the taps, after a sample without a hit
and after any sample that is not adaptive. Outside adaptive mode the taps are held at
zero, so a return from a fallback starts from cleared taps.

Wherever the taps are cleared, at the end of the sample, the output estimate restarts
from the forward one (P_y <= P_f): at a guard reset of either kind and after every
sample that is not adaptive. The next sample then runs with zero taps, so y equals c_f,
both estimates take the same values and no power hit can come until the adapted taps
move the output away from the forward cardioid. One divergence therefore gives exactly
one ``BfReset``, and the filter adapts normally after it. Without the restart the
output estimate keeps the diverged power and decays with a time constant of 64 samples,
so the guard fires again at every hold time while it decays (seven resets after the
forced divergence of the beamformer testbench). P_f does not depend on the taps and
keeps its history. Clearing both estimates to zero instead would let the first few
samples after the restart decide the guard, and with a small margin and a short hold
the first transient of the adaptation could fire it again.

AGC
---

``blw_agc`` takes the beamformer output (``mic``) and the last auxiliary sample, and
starts on every ``mic`` sample. The auxiliary sample arrives with the front and rear
samples, 67 cycles before the ``mic`` sample of the same slot, so the AGC always mixes
the two samples of one slot. The auxiliary register is 0 after reset.

.. code-block:: text

   x = mic                                                    input_src 0 or 3
   x = aux                                                    input_src 1
   x = (mic * (256 - mix_aux_weight) + aux * mix_aux_weight + 128) >>> 8    input_src 2

   L      = max(0, blw_log2(abs(x)) - 24,576)    Q6.12, 0 for abs(x) < 64
   D      = track(D, L << 16)                    per detector, Q6.28, starts at 0
   excess = max(0, (D >>> 16) - agc_threshold) * agc_slope
   g      = -min(round(excess, 8), 2^17)         the smaller of the two detector gains
   (m, s) = blw_exp2(g)                          m in Q1.15, s the integer part (s <= 0)
   out    = saturate24( round( x * m, 15 - s ) ) 15 - s limited to 42

The offset of 24,576 (6.0) takes the level to the 18-bit scale, on which the map's
threshold is set, and a sample smaller than one LSB of that scale reads as level 0. The
subtraction acts on the integer bits of the level only, so it
adds no adder to the detector step.

``track`` moves the detector state D toward the target T by ``(T - D) >>> k``, with the
attack shift k of the detector (``agc_fast_attack`` or ``agc_slow_attack``) when T > D
and its release shift otherwise. ``agc_threshold`` is signed Q6.12 and ``agc_slope`` is
Q0.8, the fraction of the excess above the threshold that is removed (a slope of 128 is
a 2:1 compression). The exact ``blw_log2`` and ``blw_exp2`` functions are given in the
library document. The output follows the ``mic`` sample by exactly 17 cycles.

Each wide add sits in a pipeline stage of its own. The AGC runs once per slot, so the
extra stages cost only latency, and every output stays bit-equal to the formulas above.

=====  ===========================================================  ==================
Cycle  Stage                                                        Wide operation
=====  ===========================================================  ==================
0      input select and mix, registered                             mix multiply-add
1-4    ``blw_log2`` of the magnitude                                (library)
5      T - D for both detectors                                     subtract
6      D + ((T - D) >>> k), k chosen by the sign of T - D           add
7      (D >>> 16) - ``agc_threshold``                               subtract
8      excess = over x ``agc_slope``, 0 when over <= 0              multiply
9      min(round(excess, 8), 2^17) for both detectors, and the      add, compare
       compare of the two excesses beside it
10     own A to the link, applied attenuation chosen and negated    compare, negate
11-13  ``blw_exp2``                                                 (library)
14     x * m and the shift 15 - s                                   multiply
15     add 2^(shift - 1)                                            add
16     arithmetic shift, saturate to 24 bits                        none
=====  ===========================================================  ==================

Rounding keeps the order of two values, so choosing the detector by comparing the raw
excesses in cycle 9 gives the same attenuation as comparing the rounded ones. In cycle
10 the compare of H with A runs beside the three negations (of the linked value, of H
and of A), and the choice only selects one of them.

The AGC hands its own attenuation A = -g of every sample to the binaural link on
``blw_bin_if`` (``own_valid``, ``own_atten``) in cycle 10, together with the map's
``agc_link`` bit, which the link puts into the ``state`` of its frames. While the link
pairs our sample (``link_active``), we apply the link's ``linked_atten`` instead of A.
It is the larger of the two decoded codes of sample j - K and so the same value on both
sides. We apply it whatever our map's ``agc_link`` says at that sample, because the link
decided from frames sent K - 1 slots earlier and the far side applies it too. The link
changes it only at the slot tick, so it is steady when our sample arrives.

When the pairing ends with ``agc_link`` set, we keep H, the last linked value, and for
every later sample apply the larger of H and A. Each held sample then lowers H by
``H >> agc_slow_release``, but by at least one, so H keeps falling after the shift has
run out and reaches 0 within 2^17 samples. The hold ends at the first sample whose own
attenuation is at least H, which then gets A, so the gain never steps up. With
``agc_link`` at 0 the hold is dropped and A is applied at once, as in release 1.0.

.. code-block:: text

   A = -g
   paired:            applied = linked_atten,        H = linked_atten
   else H > A, held:  applied = H,                   H = H - max(H >> agc_slow_release, 1)
   otherwise:         applied = A,                   hold ends
   g' = -applied                                     into blw_exp2 in place of g

For example, with ``agc_slow_release`` = 9, a last linked value of 448 (7/64 of a log2
unit) and a quiet input whose own attenuation stays 0, H falls by one per sample from
the first held sample, because 448 >> 9 is 0, and the hold ends 448 samples later.

The bound checker asserts both latencies and, for every sample after a paired or held
one that is not paired itself, that the applied attenuation is at most one decay step
below the previous one.

Events and timing summary
-------------------------

================  ====================  ===============  =====================================
Unit              Output                Latency          Event codes
================  ====================  ===============  =====================================
front end         front, rear, aux      phase 424        ``MicFlags``, ``I2sSlip``
beamformer        out                   67 cycles        ``MicsBothOut``, ``BfReset``
AGC               out                   17 cycles        none
================  ====================  ===============  =====================================

Every event source holds its events until the control unit takes them, and counts
the ones it has to drop (the interface specification, Event log). The front end and
the beamformer run their event places and event port on the block reset input
``blk_rst_ni`` and the rest of their logic on the datapath reset ``rst_ni``. An event
raised before a soft reset is therefore still logged after it. The microphone health
monitor registers its flag strobe, so flags found in the cycle before a datapath reset
raise ``MicFlags`` in the reset's first cycle. No other event is raised while
``rst_ni`` is low, and a slip that the resampler would decode in a reset cycle does
not happen. Every sample
stream carries at most one sample per slot, and its receiver takes every sample (the
bound checkers assert both).

Verification
------------

Each testbench compares the RTL with a model written from this document, in Python for
the decimator, beamformer and AGC and in behavioural SystemVerilog for the others. The
figures were measured with ``make test-unit`` (the simulator) and also pass with
``make test-unit-verilator``.

============  ===========================================================  =====================================
Testbench     What it checks                                               Result
============  ===========================================================  =====================================
timebase      every strobe in every cycle against a cycle-count model,     22 compute ticks, 9.4 million strobe
              compute spacing for F = 6 (no map), 48, 6, 17 (mid-frame     checks, pass
              change), 9 (change one cycle after the tick) and 2 (taken
              as 6), playout ticks, both counters
decimator     a second-order sigma-delta PDM stream (1 kHz at -6 dBFS      720 samples per microphone bit-exact
              front, 3 kHz at -12 dBFS rear) through ``blw_frontend``,     on seeds 1 and 2, tone SNR 86.0 dB
              every sample bit-exact, tone SNR over the last 480 samples   front and 82.0 dB rear (limit 70 dB)
beamformer    5,040 samples through omni, fixed, adaptive, tap-bound and   every sample and event matches on
              power divergence, front, rear and both excluded, and full-   seeds 1 to 3, and the forced
              scale noise, with a stalling event port, then a forced       divergence gives exactly one
              divergence (taps trained on an interferer at 30 degrees,     ``BfReset`` (power) in 600 samples
              which then jumps to 180), whose guard resets are counted     and none before it
agc           4,860 samples with level steps, aux, mix (weights 200 and    every sample, own attenuation and
              0), instant and slowest detectors, extreme threshold and     latency (10 and 17 cycles) matches
              slope with full-scale noise, noise within a few LSBs of      on seeds 1 to 3
              the 18-bit scale, where the level clamps at zero, and the
              linked AGC: pairing, pairing with ``agc_link`` cleared in
              the map, holds that our own attenuation reaches, holds
              that run down to zero one step at a time, and a hold
              dropped by the map
i2s           ``blw_frontend`` with the timebase, and the receiver alone   720 words, 746 reads and 28 slips
              on the same pins. A codec one cycle a frame slow (its last   (15 drops, 13 repeats) match on seeds
              edge walks across the read cycle), 300 ppm fast and slow,    1 and 2, with pushes in and just
              twice and half the rate, a stop and restart, and a soft      before a read cycle, three starts
              datapath reset under a running codec. Every push, every      and 89 saturated outputs
              auxiliary sample and every ``I2sSlip`` against a
              behavioural model of the receiver and the resampler
mic_health    stuck front, saturated rear, dead front capsule with a       5,800 slots and 10 flag events match
              toggling modulator, quiet rear, both stuck, map withdrawn,   on seeds 1 and 2
              exclusions and every event against a behavioural model
============  ===========================================================  =====================================

The 70 dB SNR limit of the decimator test is the 70 dB input range of the accuracy
target. The microphone-health testbench drives ``blw_mic_health`` alone, and inside
``blw_frontend`` it only sees quiet inputs (the decimator and I2S tests keep the map
view invalid). The I2S test resets the front end while the timebase keeps running,
but no test covers the decimators or the rest of the audio half after a soft datapath
reset.
