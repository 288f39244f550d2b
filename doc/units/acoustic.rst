Acoustic path
=============

The acoustic path drives a hearing-aid receiver in the ear canal from the same
microphones and map as the electric path. Three units carry it, all on the 24 kHz
sample of the slot:

================  ================================================================
Unit              Job
================  ================================================================
``blw_afc``       two 64-tap NLMS feedback cancellers, one per microphone, between
                  the health monitor and the beamformer, with the receiver sample
                  as their reference
``blw_ac_path``   forward path from the beamformer output to the 24 kHz receiver
                  sample: alignment delay, four bands with gain and compression,
                  frequency shift, volume, limiter and the MPO clamp
``blw_rcv_out``   interpolation by 128 and the one-bit sigma-delta modulator on
                  ``rcv_pdm_o``, with the MPO comparator and ``rcv_en_o``
================  ================================================================

The receiver sample that ``blw_ac_path`` sends out is the one the modulator plays and
the one the cancellers take as their reference, so a mute zeroes both at once. The rest
of this page describes ``blw_ac_path``.

Forward path
------------

The forward path takes the beamformer output (``beam``), before the AGC, and returns
exactly one receiver sample (``rcv_sample``) for each beam sample, a fixed number of
cycles later. The steps are, in order:

#. alignment delay of 0 to 240 samples in a SECDED RAM,
#. three fourth-order Linkwitz-Riley crossovers that split the signal into four bands,
#. a gain and a log-domain compressor per band,
#. the band sum,
#. a frequency shift of 0 to 20 Hz (a Hilbert FIR and an oscillator),
#. the host volume with its ramp,
#. a fast limiter,
#. the MPO clamp and the mute.

Each step runs once per sample and finishes long before the next sample arrives,
so the crossovers and the frequency shift each sequence one multiplier over a few
dozen cycles, and the other steps are short pipelines with one multiply or one wide add
per stage. The unit is split into ``blw_ac_align``, ``blw_ac_xover``, ``blw_ac_comp``,
``blw_ac_shift`` and ``blw_ac_limit``, with the generated constants in ``blw_ac_rom_pkg``.
The crossovers and the frequency shift each use their own copy of ``blw_ac_mac``, a
multiply, accumulate, round and saturate pipeline.

Map fields and the sample's own copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the cycle of every ``beam.valid`` we copy ``fields.ac`` of the compute-side map view
into a register, and every step of that sample uses this copy. A map swap therefore
changes the forward path between two samples, never within one. The unit does not look
at ``ac.enable`` or at the view's ``valid``. Control folds both into ``rcv_mute``, and with
the path off the unit keeps running on whatever the fields hold and sends zeros.

==================  ==================================================================
Field               Used by
==================  ==================================================================
``align_delay``     alignment delay, 0 to 240 samples
``xover[0..2]``     crossover codes into the frequency table
``band[b]``         gain, threshold, slope, attack and release of band b
``shift_hz``        frequency shift, 0 to 20 Hz
``lim_release``     limiter release shift
``mpo``             limit and clamp level
==================  ==================================================================

The alignment delay's range is enforced by the map checker (``RejAcDelay``), and the
shift's range is the one the map defines. The unit itself checks neither and takes every
value its field can hold. An ``align_delay`` of 241 to 255 delays by that many samples,
because the RAM has 256 words, but the checker refuses such a map with the path on, so
the receiver never plays it. The checker does not bound ``shift_hz``, so a value of 21
to 31 can reach the receiver, and it shifts by that many hertz because the phase step
table holds all 32 codes. The Hilbert FIR and the oscillator work the same at every code.

From ``blw_ac_ctrl_if`` the unit takes ``rcv_mute`` and ``volume`` and returns
``ramping``, ``limiting``, ``align_init`` and the one-cycle strobe ``fault_align_ram``.

Number formats
~~~~~~~~~~~~~~

The beam sample is 24-bit signed with full scale at 2^23. From the crossovers on we
carry wider words with four fraction bits below the sample's LSB, so full scale reads
2^27:

=============  ======  ===============  ==========================================
Word           Bits    Full scale       Where
=============  ======  ===============  ==========================================
sample         24      2^23             beam input, aligned sample, receiver
                                        output
crossover      30      2^27             crossover input, states and bands (12 dB
                                        of headroom)
wide           32      2^27             gained bands, sum, shifted signal,
                                        limiter (24 dB of headroom)
log            18      0 at 1           log2 in Q6.12 from ``blw_log2``
=============  ======  ===============  ==========================================

Rounding is round half up, ``(v + 2^(s-1)) >>> s``, and "saturate" clamps to the range
of the result's width. The unit uses ``blw_log2`` and ``blw_exp2`` from the common
library, so their tables and interpolation hold here too. exp2(g) returns a Q1.15
mantissa m and an integer shift e with 2^g close to (m / 2^15) x 2^e.

Alignment delay
~~~~~~~~~~~~~~~

The delay line is a 256-word RAM on the ``RM_IHPSG13_1P_256x32_c2_bm_bist`` macro
behind ``blw_ram_1p``. Each word holds the 24-bit sample and its six SECDED check bits
(``blw_secded_enc``) in bits 29:0, and bits 31:30 are written as zero. A write pointer w
starts at 0 after reset and steps by one (modulo 256) after each sample.

For each sample we first write it at address w and then, in the next cycle, read
address (w - d) mod 256, where d is ``align_delay``. With d = 0 the read returns the
sample just written. The read word goes through ``blw_secded_dec``:

===================  ==========================================  ========================
Decoder result       Aligned sample                              Report
===================  ==========================================  ========================
no error             the stored sample                           none
single error         the corrected sample                        ``EvRamCorrected``, arg
                                                                 23:22 = ``RamAlign``,
                                                                 7:0 = address
double error         zero                                        ``EvFaultAcRam``, arg
                                                                 7:0 = address, and a
                                                                 ``fault_align_ram``
                                                                 strobe
===================  ==========================================  ========================

The corrected word is never written back, so a single error is reported on every read
of that word until the sample is overwritten 256 samples later.

After every reset the unit writes the zero codeword to all 256 words, one per cycle
from the first cycle after reset, and ``align_init`` is high until the last of them is
written (256 cycles). A sample that arrives meanwhile does not touch the RAM, its
aligned sample is zero, and the write pointer still steps. Control keeps the receiver
muted while ``align_init`` is high, so the zeros are never heard, and a delay that
reaches back past the reset reads zeros.

Crossovers
~~~~~~~~~~

The aligned sample a enters the crossovers as x = a << 4 in the crossover word. Three
crossovers at the frequencies f0, f1, f2 of the codes ``xover[0..2]`` split it as a
tree:

.. code-block:: text

   L  = LP(f1, LP(f1, x))          H  = HP(f1, HP(f1, x))
   L' = AP(f2, L)                  H' = AP(f0, H)
   band 0 = LP(f0, LP(f0, L'))     band 2 = LP(f2, LP(f2, H'))
   band 1 = HP(f0, HP(f0, L'))     band 3 = HP(f2, HP(f2, H'))

LP and HP are second-order Butterworth sections, so two in a row make the fourth-order
Linkwitz-Riley low and high pass. The low and high pass of one crossover add up to the
second-order all-pass AP with the section's own poles, and each branch passes through
the other branch's all-pass, so the four bands at equal gain add up to
AP(f0) AP(f1) AP(f2) x, which has a flat magnitude. The codes select:

====  =====  ====  =====  ====  =====  ====  =====
Code  Hz     Code  Hz     Code  Hz     Code  Hz
====  =====  ====  =====  ====  =====  ====  =====
0     200    4     500    8     1,250  12    3,150
1     250    5     630    9     1,600  13    4,000
2     315    6     800    10    2,000  14    5,000
3     400    7     1,000  11    2,500  15    6,300
====  =====  ====  =====  ====  =====  ====  =====

Every section is a direct-form I biquad on the crossover word,

.. code-block:: text

   acc = b0 x(n) + b1 x(n-1) + b2 x(n-2) + c1 y(n-1) + c2 y(n-2)
   y(n) = saturate30( round(acc, 22) )

with the products summed exactly. The coefficients are 24-bit signed with 22 fraction
bits, and c1 = -a1, c2 = -a2 of the usual form. For each frequency f the generator
``scripts/gen_ac_tables.py`` designs the Butterworth low and high pass of order two by
the bilinear transform with the edge prewarped to f at 24 kHz (``scipy.signal.butter``),
takes the all-pass as b = (a2, a1, 1) over the same a, and rounds each of the 15 values
to the nearest multiple of 2^-22 on its own. The table is in ``blw_ac_rom_pkg``. Each of the
14 sections keeps its own x(n-1), x(n-2), y(n-1) and y(n-2), all zero after reset. The
sections are computed in the order of the tree above, each from the output its input
section produced for the same sample.

Band compressors
~~~~~~~~~~~~~~~~

Each band X (crossover word) has a level detector in the log2 domain and a gain in
the log2 domain, all in log2 units with 12 fraction bits unless noted:

.. code-block:: text

   level  = log2(|X|) - 27                       log2(0) counts as 0, so silence is -27
   diff   = level x 2^8 - D                      D has 20 fraction bits
   D     <= D + (diff >>> attack_shift)          if diff > 0
   D     <= D + (diff >>> release_shift)         otherwise
   over   = (D_new >>> 8) - threshold            using the updated D
   R      = round(max(over, 0) x slope, 8)
   G      = gain - R
   (m, e) = exp2(G)
   Y      = saturate32( round(X x m, 15 - e) )

``threshold`` and ``gain`` are the band's signed Q4.12 map fields, so a threshold of 0
sits at full scale and -2,048 is 3 dB below it. ``slope`` is the fraction of the excess
removed, so 128 gives 2:1 above the threshold and 0 leaves the band linear at its gain.
The magnitude of the most negative crossover word counts as 2^29. D starts at -27 x 2^20 after reset, the
level of silence, so the bands start at their full gain. Y is a wide word.

For example, a band gain of 8,192 (two log2 units, 12 dB) with a threshold of -8,192
(-12 dBFS) and slope 128 lets a steady level of -24 dBFS out at -12 dBFS, and a level
of -6 dBFS comes out 3 dB lower than the linear gain would give, at +3 dBFS. The detector
follows log2 of the magnitude sample by sample, so for a steady tone it settles between
the peak and the average of log2 of the magnitude, where its attack and release shifts put it. The
double-precision model runs the same detector, and its static curve is the reference.

Band sum and frequency shift
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four gained bands are added exactly and the sum is saturated to a wide word S.

The frequency shift raises every frequency by ``shift_hz`` hertz, so the receiver
never plays exactly what the microphones picked up and the cancellers do not learn
to cancel a steady tone. S(n) goes into a 47-word history H (H[0] = S(n), H[46] =
S(n-46), all zero after reset). The in-phase signal is the centre word I = H[23], and
the quadrature signal comes from a 47-tap Hilbert FIR whose even taps are zero:

.. code-block:: text

   Q = saturate32( round( sum over k = 1, 3, ..., 23 of h(k) x (H[23+k] - H[23-k]), 22 ) )

The 12 taps h(k) are 24-bit signed with 22 fraction bits. The generator designs the
FIR with ``scipy.signal.remez`` (47 taps, Hilbert type, pass band 300 Hz to 11.7 kHz
at 24 kHz) and takes h(k) as the design's tap k places after the centre, with the sign
chosen so that h(1) is positive like the ideal 2 / (pi k). The exchange leaves the even
taps at a few 1e-5 where the ideal has zeros, and we drop them (the generator stops if
one exceeds 2e-4). Products and the pair differences are exact. Below about 300 Hz the
FIR gain falls, so a low tone is shifted with a weaker image rejection than a tone in
the pass band.

The oscillator is a 24-bit phase accumulator p. For a sample, with cos and sin
computed from p as below,

.. code-block:: text

   out = saturate32( round(I x cos(p) - Q x sin(p), 22) )
   p  <= (p + inc(shift_hz)) mod 2^24,     inc(f) = round(f x 2^24 / 24,000)

With ``shift_hz`` = 0 we send out = I unchanged and hold p at 0, so the shift off is
a plain delay of 23 samples (0.96 ms), the same as the shift on, and the oscillator
restarts from phase 0 when the shift is turned on.

sin and cos come from a quarter-wave table T(i) = round(2^22 sin(pi i / 512)) with
linear interpolation. ``blw_ac_rom_pkg`` holds T(i) and S(i) for i = 0 to 255 and the
last point T(256) = 2^22 on its own, for which r is always 0. The top two bits of p are the quadrant q and
the lower 22 bits the position u. For odd q we mirror the position to u' = 2^22 - u,
otherwise u' = u. With i = u' >> 14 and the 14-bit remainder r,

.. code-block:: text

   s = T(i) + round( S(i) x r, 14 )      S(i) = T(i+1) - T(i)
   sin(p) = s for q = 0 and 1, and -s for q = 2 and 3
   cos(p) = sin(p + 2^22)

so both are signed with 22 fraction bits and sin at a quarter turn is exactly 2^22.

Volume and mute
~~~~~~~~~~~~~~~

The target volume is ``volume`` from control (AC_VOLUME), with values above 32,768
taken as 32,768 (unity). The applied volume V (0 to 32,768, zero after reset) is
updated once per sample, in the cycle the sample reaches the volume step:

==================================  ==========================================
Condition (``rcv_mute`` first)      New V
==================================  ==========================================
``rcv_mute`` high                   0
V below the target                  min(V + 128, target)
V above the target                  max(V - 128, target)
otherwise                           V
==================================  ==========================================

The sample then becomes U = round(S x V, 15), which needs no saturation because V is at
most unity. A mute therefore drops the volume to zero at once, and the unmute ramps it
up by ``AcVolStep`` = 128 per sample, which takes 256 samples (10.7 ms) from zero to
unity. A volume change ramps the same way
in either direction. ``ramping`` is high while V is below the target.

Limiter
~~~~~~~

The limit is the clamp level C of the next step, in wide units L = C x 2^4. The limiter
keeps a reduction state Rs (log2 units with 20 fraction bits, zero after reset):

.. code-block:: text

   r   = max(log2(|U|) - log2(L), 0)              both through blw_log2
   Rs <= r x 2^8                                  if r x 2^8 > Rs (instant attack)
   Rs <= Rs - ((Rs - r x 2^8) >> lim_release)     otherwise
   (m, e) = exp2( -(Rs >> 8) )
   Z   = round(U x m, 15 - e)                     (m / 2^15) x 2^e <= 1, so |Z| <= |U|

The attack takes the whole reduction in the same sample, so the limiter never lets a
sample through at more than the limit, apart from the small errors of the log2 and exp2
tables, which the clamp takes. Release moves Rs toward the reduction that the present
sample needs by a fraction 2^-lim_release per sample. ``limiting`` is high while Rs is
not zero.

MPO clamp
~~~~~~~~~

The MPO field gives the largest sample that may reach the modulator, ``mpo`` << 7 in
sample units. Interpolation to the PDM rate may overshoot the 24 kHz samples by up to
1.5, so we hold the 24 kHz samples at two thirds of that:

.. code-block:: text

   C   = (mpo x AcClampScale) >> 9           AcClampScale = 43,690, so C = mpo x 2^7 x 43,690 / 2^16
   out = min( max( round(Z, 4), -C ), C )    then zero while rcv_mute is high

With ``mpo`` at its ceiling of 46,341, C = 3,954,371 (-6.54 dBFS), and ``mpo`` = 1 gives
C = 85. ``rcv_mute`` is looked at twice for each sample: in the cycle the sample reaches
the volume step (cycle 159 after its ``beam.valid``) and in the cycle before it leaves
(cycle 178). A mute that arrives between the two therefore still zeroes that sample, and
no sample that leaves while the mute is high carries sound.
No sample leaving the clamp has a magnitude above C, for every input and every ``mpo``.

Timing
~~~~~~

Every beam sample gives its receiver sample exactly 179 cycles later. The steps take:

=================================  ======  ==================================================
Step                               Cycles  Note
=================================  ======  ==================================================
sample and map copy                1
alignment delay                    3       write, read, decode
crossovers                         113     14 sections of 8 cycles, then the band register
band compressors                   20      the four bands one cycle apart
band sum and frequency shift       22
volume, limiter and clamp          20
total                              179
=================================  ======  ==================================================

The path holds one sample at a time, so beam samples must be at least 180 cycles apart,
which the slot of 2,560 cycles gives with room to spare. The signal delay is d + 23
samples plus the group delay of the crossovers, whether the shift is on or off. With
d = 0 the largest sample of an impulse response leaves 24 samples after the impulse for
the crossovers at 315, 800 and 3,150 Hz (``make test-unit TESTS=ac_path``).

Resets
~~~~~~

The unit runs on the datapath reset, so the block reset and the soft reset do the
same here: every filter, detector, history and limiter state, the applied volume, the
phase and the write pointer go to their reset values, and the alignment RAM is cleared
again before use. A beam sample in the first cycle after reset is taken and gives its
receiver sample (zero, because the RAM is being cleared).

The two event places and the port run on ``blk_rst_ni``, so an event that waits when a
soft reset starts is offered after it. The decoder's error flags are registered, so an
error that it finds in the cycle before a datapath reset shows in the reset's first
cycle. The unit raises ``EvFaultAcRam`` or ``EvRamCorrected`` there, and the
``fault_align_ram`` strobe reaches control in the same cycle. Nothing is raised in a
later cycle of the reset.

Events and checks
~~~~~~~~~~~~~~~~~

The unit has one event source. A fault (``EvFaultAcRam``) waits in its own place and
leaves before a waiting correction (``EvRamCorrected``), and a second event of a kind
that is still waiting is dropped and counted on ``lost``. The port is driven straight
from the two places, so when a double error arrives while a correction waits, the port
shows the fault from the next cycle with ``valid`` still high, and the correction
follows once the fault is taken. The ``fault_align_ram`` strobe reaches control in the
cycle of the double error, whether the event is taken or not.

The bound checker ``blw_ac_path_chk`` asserts the following:

* every receiver sample is within ``(mpo x 43,690) >> 9`` and within ``mpo << 7`` of the
  MPO that came with its beam sample, bounds the checker computes itself, and the unit's
  clamp level equals the first of them,
* a receiver sample after a cycle with ``rcv_mute`` high is zero,
* exactly one receiver sample leaves 179 cycles after each beam sample and none at any
  other time, and no beam sample arrives within 179 cycles of the previous one,
* the crossovers and the shift only start when idle,
* no read reaches the RAM while it is being cleared,
* an offered event stays valid until it is taken, and it stays unchanged unless a double
  error in the cycle before replaces a waiting correction with the fault,
* a double error always raises an event.

Ports
~~~~~

==============  =======================  ===============================================
Port            Type                     Use
==============  =======================  ===============================================
``clk_i``       input                    block clock
``rst_ni``      input                    datapath reset (block or soft reset), low active
``blk_rst_ni``  input                    block reset alone, for the event places and port
``tick``        ``blw_tick_if.dst``      not used, the unit runs on its own sample
``map``         ``blw_map_if.unit``      compute-side map view, ``fields.ac`` only
``beam``        ``blw_sample_if.rx``     beamformer output
``rcv_sample``  ``blw_sample_if.tx``     receiver sample to the receiver output and the
                                         cancellers' reference
``ac_ctrl``     ``blw_ac_ctrl_if.path``  mute and volume in, status and fault strobe out
``events``      ``blw_event_if.src``     ``EvRamCorrected`` and ``EvFaultAcRam``
==============  =======================  ===============================================

Verification
------------

The unit testbench (``dv/tb/ac_path``) compares every receiver sample, and ``ramping``
and ``limiting`` with it, with a bit-true model in ``gen.py`` written from this page, and
measures levels against a double-precision model of the same chain whose crossover and
Hilbert designs are computed afresh in floating point. It runs about 50,000 samples, 300
cycles apart, on two seeds: tones in each band over 70 dB, the frequency shift, impulses
at two alignment delays, a tone at a delay of 255 (which only the path off can reach),
mutes and volume ramps, overdrive at the largest band gain with five MPO and release
settings, planted RAM errors (one of them on the word the RAM still shows when the first
sample after a reset skips its read, and a correction held at a port that is not ready
while a double error in the next word replaces it), and two resets in mid-traffic, each followed by a
sample in the first cycle after it.

===================================================  ===========  ================================
Quantity                                             Target       Measured (seed 1)
===================================================  ===========  ================================
receiver samples against the bit-true model          all equal    50,220 equal, 2 lost to resets
band levels against the double-precision model,      0.5 dB       0.003 dB worst (0.005 dB on
32 tones over 70 dB in four bands                                 seed 2)
receiver samples above their clamp level             none         none, 552 at the clamp level
frequency shift, shifted tone above the input        measured     83.3 dB (10 Hz at 1 kHz),
frequency                                                         120.0 dB (20 Hz at 500 Hz)
alignment delay of 240 samples                       240          240 (peak after 24 and 264)
unmute ramp to unity, samples with ``ramping`` high  255          255 (10.6 ms)
mute, host and after the volume step                 zero         every muted sample zero
RAM errors, events as the model gives                8            8 (3 double errors)
RAM clear after each of three resets                 256 cycles   256 cycles
line and branch coverage of the unit                 90 %         100 % and 100 %
===================================================  ===========  ================================

``make test-unit TESTS=ac_path`` runs it in the team simulator (21 to 45 s for both seeds) and
``make test-unit-verilator TESTS=ac_path`` under Verilator. The line and branch figures
come from the unit's coverage build as ``make coverage`` runs it. ``make formal`` proves
on ``blw_ac_limit`` (task ``ac_clamp``) that every sample leaving it is within its clamp
level and within ``mpo << 7``, that the clamp level is ``(mpo x 43,690) >> 9`` of that
sample's MPO, and that a sample leaving after a cycle with the mute high is zero.
The proof cuts the word that enters the clamp loose, so it holds whatever the limiter
delivers.
