Filterbank
==========

The filterbank (``blw_filterbank``) splits the 24 kHz output of the AGC into 24 complex
band-pass channels once per analysis frame. A half-band tree keeps three versions of the
input in a two-port history RAM, at 24, 12 and 6 kHz bandwidth, and one shared complex
MAC evaluates a 128-tap filter per channel from a SECDED-protected coefficient RAM. Low
channels read the 6 kHz stream at stride 4, so their 128 taps span 21 ms, while high
channels read the full-band stream at stride 1.

The filters are linear phase. Tap 127 - j of every channel is the complex conjugate of
tap j, so the RAM holds taps 0 to 63 only, and the MAC handles the two taps of a
conjugate pair in one cycle. It reads both history samples that share the stored tap,
one on each port of the history RAM, adds them for the real part and subtracts them for
the imaginary part, and multiplies each by its half of the tap. A channel takes 64
cycles and a whole pass about 1,540.

The block is split into one module per job:

=====================  ===============================================================
Module                 Job
=====================  ===============================================================
``blw_fb_tree``        half-band tree, writes all three streams at every sample
``blw_fb_mac``         pass sequencer, pre-add, complex MAC, rounding and output FIFO
``blw_fb_hist``        history RAM ports, arbitration, SECDED encode and decode
``blw_fb_coef``        coefficient RAM port, arbitration, SECDED encode and decode
``blw_fb_access``      host and scrub ports, scrub write-back
``blw_fb_fit``         fitted feedback paths: canceller reads, bad marks, path flags
``blw_fb_event``       correction and double-error events
``blw_fb_init``        zero-codeword sweep after reset
=====================  ===============================================================

Ports
-----

==================  =========================================  ==========================
Port                Type                                       Use
==================  =========================================  ==========================
``clk_i``           in                                         61.44 MHz clock
``rst_ni``          in                                         datapath reset (block reset
                                                               and soft reset)
``blk_rst_ni``      in                                         block reset alone
``tick``            ``blw_tick_if.dst``                        ``compute_tick`` only
``sample``          ``blw_sample_if.rx``                       24 kHz AGC output
``out``             ``blw_chan_if #(fb_result_t).tx``          one record per channel
``host``            ``blw_mem_if.rsp_side``                    coefficient access
``scrub``           ``blw_mem_if.rsp_side``                    scrubber reads, both RAMs
``fit``             ``blw_fit_if.ram``                         canceller reads of the
                                                               fitted paths
``stream_sel_i``    in, ``[NumChannels-1:0][1:0]``             stream of each channel
``running_i``       in                                         passes allowed, host refused
``init_busy_o``     out                                        RAM sweep in progress
``pass_busy_o``     out                                        a pass is running
``events``          ``blw_event_if.src``                       RAM events and faults
==================  =========================================  ==========================

``pass_busy_o`` rises in the cycle after the accepted ``compute_tick`` and falls in the
cycle after the record of channel 23 has been taken. The control unit uses it for the
overrun rule (see Scheduling and pulse checks in :doc:`../interface`).

Number formats
--------------

================================  ===========================================================
Quantity                          Format
================================  ===========================================================
Samples, all three streams        24-bit signed, full scale +/-2^23
Tree taps (``TreeHb``)            18-bit signed Q1.17, 47 taps, 25 of them nonzero
Band-pass taps, stored            16-bit signed Q1.15 each for re and im, word ``{im, re}``
Pre-added samples                 25-bit signed sum and difference
Products                          41-bit signed, one real and one imaginary per cycle
Tree accumulator                  48 bits, cannot overflow
MAC accumulators                  48 bits each for re and im, cannot overflow
Results                           31-bit signed re and im with 2 fraction bits
                                  (``fb_result_t``)
History word                      24 data bits and 6 SECDED check bits in one 32-bit word
================================  ===========================================================

In the formulas below ``>>`` is an arithmetic shift right (toward minus infinity) and
``sat(v, w)`` clamps v to the range of a w-bit signed number.

Half-band tree
--------------

Sample n of the 24 kHz input is x24[n]. With h the 47 taps of ``TreeHb`` from the
generated package ``blw_coef_pkg``, the tree computes:

.. code-block:: text

   x12[n] = sat((sum(k = 0..46) h[k] * x24[n - k]     + 2^16) >> 17, 24)
   x6[n]  = sat((sum(k = 0..46) h[k] * x12[n - 2k]    + 2^16) >> 17, 24)

Samples before the last datapath reset count as zero. The second line is the same
filter with its taps dilated by two, so x12 is band-limited below 6 kHz and x6 below
3 kHz, and both stay at the 24 kHz rate. The tree writes x24[n] in the cycle after the
sample's ``valid``, then reads the 25 nonzero taps' samples one per cycle for x12, writes
x12[n], does the same for x6 and writes x6[n] in the 61st cycle after the sample's
``valid``, when the write index moves on. The tree uses port a of the history RAM only
in cycles in which the MAC does not read, so a sample that arrives during a pass waits
and is written in the cycles the MAC leaves free (in normal operation none arrives,
because a pass ends within the slot of its compute tick). A sample that arrives during
the sweep or while the tree still works on the previous one is dropped, which the timing
contract never allows (one sample per 2,560 cycles).

The history RAM holds the streams as circular buffers:

=========  ==================  =================
Stream     Words               Word of sample n
=========  ==================  =================
24k (0)    0 to 255            n mod 256
12k (1)    256 to 511          256 + n mod 256
6k (2)     512 to 1023         512 + n mod 512
=========  ==================  =================

Pass
----

A pass starts on a ``compute_tick`` while ``running_i`` is high, the sweep has finished
and no pass is busy. A tick at any other time starts nothing. A tick that meets a busy
pass means that pass runs late, and the overrun rule outside the filterbank reports it.
At the start we latch p, the index of the newest sample whose three words are all
written, and ``stream_sel_i``. For channel c = 0 to 23 in order, with s its stream and
stride 1, 2 or 4 for 24k, 12k and 6k (code 3 is read as 24k), the result is the full
128-tap sum:

.. code-block:: text

   acc_re = sum(j = 0..127) re[c][j] * x_s[p - stride * j]
   acc_im = sum(j = 0..127) im[c][j] * x_s[p - stride * j]
   re     = sat((acc_re + 2^13) >> 14, 31)
   im     = sat((acc_im + 2^13) >> 14, 31)

For j from 0 to 63, re[c][j] and im[c][j] come from coefficient word c * 64 + j. For j
from 64 to 127 the taps are the conjugates of the stored ones, re[c][j] = re[c][127 - j]
and im[c][j] = -im[c][127 - j]. Note that a stored imaginary part of -32,768 mirrors to
+32,768, one more than a stored tap can hold, and the sum uses that exact value. The
record of channel c carries ``chan = c``, ``last`` on channel 23 and ``data = {re, im}``.
A pass reads the newest 128, 255 or 509 samples of a stream, and a sample written during
a pass goes to the word after p, which no tap of that pass reads.

The MAC computes the same sums with the taps paired. Tap j and tap 127 - j meet the
samples a = x_s[p - stride * j] and b = x_s[p - stride * (127 - j)], and

.. code-block:: text

   re[c][j] * a + re[c][j] * b     = re[c][j] * (a + b)
   im[c][j] * a - im[c][j] * b     = im[c][j] * (a - b)

so for j = 0 to 63 the MAC adds re[c][j] * (a + b) to ``acc_re`` and im[c][j] * (a - b)
to ``acc_im``. The sum and the difference take 25 bits, and no step rounds, so the
accumulators hold exactly the 128-tap sums above and the results are bit for bit the
same. For example, for a 24k channel with p = 300 the first cycle pairs samples 300
and 173 with stored tap 0, and the last pairs 237 and 236 with stored tap 63.

Each cycle the MAC reads one coefficient word and two history words, the near tap
(p - stride * j) on port a and the far tap (p - stride * (127 - j)) on port b. The two
addresses are never equal. The pipeline has one register stage after each step: RAM
read, decode, pre-add, multiply, accumulate, and the rounding feeds the output FIFO.
A pass therefore takes 1,536 issue cycles plus the fill. The results go through a
two-entry FIFO, and a channel's first tap is issued only when a FIFO entry is reserved
for its result. Backpressure on ``ready`` therefore stops the MAC between channels and
never inside one. With ``ready`` always high a record leaves every 64 cycles and the
last one is taken 1,542 cycles after the tick (``make test-unit``, unit test
``filterbank``, which prints the longest pass and checks it against 1,592 cycles, the
share of the latency budget left to the pass in :doc:`../design`). A scrub write-back
can take one issue cycle from the MAC (see below).

The MAC stalls in any cycle in which the signal ``hold`` inside ``blw_filterbank`` is
high. In the design that is only the cycle of a scrub write-back. Testbenches force it
high to make a pass run past its deadline. The pass then simply takes longer, keeps
``pass_busy_o`` high, ignores compute ticks, and lets the tree write a waiting sample in
the stalled cycles. Its results still belong to the pointer p it latched, as long as at
most one sample is written while it runs. That is the case unless the pass is held for
more than a slot.

Coefficients
------------

The coefficient RAM holds 1,664 words. Words 0 to 1,535 are the filter taps described
here, and words 1,536 to 1,663 hold the canceller's fitted feedback paths (see Fitted
feedback paths below). The MAC only ever reads the filter taps.

The committed set (``dv/tests/cases/fb_coefs.hex``, word c * 64 + j for taps 0 to 63,
and ``fb_streams.hex``) is designed by ``scripts/blw_coeffs.py``, which also writes the
half-band tables of ``blw_coef_pkg``. The 24 bands are log-spaced from 250 Hz to 8 kHz.
Each filter is a symmetric Kaiser-windowed low-pass of half the band width, modulated to
the band centre about n - 63.5, the middle of the filter. That makes tap 127 - j the
conjugate of tap j. It changes only the phase of the response, by a constant, so every
filter has a group delay of 63.5 samples of its stream. The script quantizes taps 0 to
63 and mirrors them for its report. The taps carry a gain of 4, and the analytic filter
passes half of a real tone. A full-scale tone at a band centre (2^23 at the sample)
therefore sums to about 2^38 in the accumulator, and the shift by 14 leaves 2^25, which
is 2^23 in whole results once the 2 fraction bits are counted (an envelope of about
23.0). The 31-bit result keeps 5 bits of headroom above that. The envelope stage takes
the fraction bits off in the log domain (:doc:`frame`), so the envelope scale is the
same as with the 18-bit samples of release 1.0 and no map field changes meaning.

The fraction bits are there for weak bands. Rounding re and im to quarters adds at most
0.18 of a whole result to the magnitude, and the samples' own rounding, at the
decimator output and at the 12 and 6 kHz streams of the tree, reaches the results as
0.08 to 0.16 whole-result LSB RMS. The error budget (``make budget``) takes four times
that RMS plus the result rounding and finds the level at the loudness slope bound within
0.30 of a step over the whole 70 dB range below a full-scale tone, against a third of a
step. Without fraction bits the same budget gives 0.38 steps at the bottom of the range,
and with one bit 0.33, too close to the limit to keep. The accuracy tests measure the
design against the double-precision chain (:doc:`../interface`, Resolution).
Each channel uses the slowest stream whose passband holds its band:

=========  ==========  ================================
Channels   Stream      Centres (Hz)
=========  ==========  ================================
0 to 14    6k          269 to 2,034
15 to 19   12k         2,350 to 4,188
20 to 23   24k         4,839 to 7,462
=========  ==========  ================================

The script prints each filter's centre and -3 dB bandwidth. Channels 0 to 3 (below
about 450 Hz) come out wider than their nominal band, because 128 taps at 6 kHz cannot
resolve less than about 60 Hz. The others are a little narrower than nominal at -3 dB,
since neighbouring bands cross near -6 dB.

RAM protection and events
-------------------------

Every read of either RAM is decoded on the cycle after the read, and a single flipped
bit is corrected before the data is used, so it changes no result. We never write the
corrected word back from the datapath. Only the scrubber does that.

==================  ========================  =============================================
Event               When                      Argument
==================  ========================  =============================================
``EvFaultRamDed``   double error, any read    ``[23:22]`` ``ram_id_e``, ``[11:0]`` word
                    of a filter tap or
                    history word
``EvAcPathError``   double error found in a   ``[6:0]`` mic * 64 + tap
                    fitted-path word not
                    already marked bad
``EvRamCorrected``  single error, MAC, tree   ``[23:22]`` ``ram_id_e``, ``[11:0]`` word
                    or canceller read
==================  ========================  =============================================

A double error in a fitted-path word is never ``EvFaultRamDed``, whoever reads it, so it
never sets ``FAULT_STATUS.RAM_DED`` or mutes the link. Faults go into a four-entry queue
and always leave first, then a waiting path error, then a waiting correction. A path
error and a correction each wait in a single slot. The event on the port stays unchanged until it is
taken. A double error on a host read also raises the fault, besides the
``uncorrectable`` flag on the host port. A double error on a scrub read only sets
``uncorrectable`` on the scrub port, and the scrubber in control logs the fault, so one
error gives one record. Up to three reads are decoded in one cycle (the
coefficient word and both history ports during a pass), and only one fault and one
correction of them can be kept, the coefficient RAM first, then port b, then port a of
the history RAM. Every error that is not kept, because it met another of its kind in
that cycle or found the queue or its slot full, is counted on ``events.lost``
in that cycle, so it reaches ``EVENT_COUNT.DROPPED``. A burst that finds the queue full
is therefore counted rather than logged word by word. The first fault of a burst always
gets through, so the sticky fault is always set.

Reset and sweep
---------------

After the block reset both RAMs are swept with zero codewords, which are valid
codewords of zero data: the history RAM in 1,024 cycles and, in parallel, the filter
taps of the coefficient RAM in 1,536 cycles. After a soft datapath reset alone only the
history RAM is swept and the coefficients stay. ``init_busy_o`` is high during the reset
and until the sweep has finished, which is 1,536 cycles after the block reset is
released and 1,024 cycles after a soft reset, counting the cycle of the release. While
it is high no pass starts, samples are dropped, and host, scrub and canceller requests
get no grant. A host request held across the sweep is granted in the first cycle after
it.

The 128 fitted-path words are swept after the filter taps, one word in every cycle that
the MAC and the host leave free, so ``init_busy_o`` and the host's first access keep
their release 1.2 timing. Until that second sweep ends, host and scrub requests for
fitted words and all canceller requests get no grant. With no other traffic a fitted
word can first be reached 1,664 cycles after the block reset is released, counting the
cycle of the release as for ``init_busy_o``. A soft reset keeps the fitted words,
their bad marks and the path flags.

The host and scrub logic and the event queue sit on the block reset, so a transfer
already granted completes during a soft reset, and a queued fault survives it. The
error flags of each decoded read are registered before the queue and the correction
slot, so an error decoded in the cycle before a datapath reset is raised in the reset's
first cycle and logged or counted like any other. The tree, the MAC and the sweep of the
history RAM sit on the datapath reset.

Host port
---------

The host port reaches the coefficient RAM only (``host.ram`` is ignored), at word
addresses 0 to 1,663. The control unit refuses higher addresses before they reach the
port. A request for a filter tap (below 1,536) is granted in the same cycle (``gnt``
depends on ``req``) unless ``running_i`` is high, a pass is busy, the sweep runs, the
datapath is in reset, or a scrub write-back takes the RAM. A request for a fitted word
is also granted while running and during a pass, in any cycle in which the MAC does not
read and no write-back takes the RAM, once the fitted words are swept. With ``ready``
held high the MAC reads in the 1,536 cycles after the accepted compute tick, so such a
request is granted at the latest 1,537 cycles after the tick. Backpressure on ``ready``
stalls the MAC between channels, which lengthens the pass and leaves free cycles inside
it. A write is done at the grant and has no response. A read
returns ``rvalid`` for one cycle, two cycles after its grant, with ``rdata`` (the
corrected word, ``{im, re}``) and the ``corrected`` and ``uncorrectable`` flags.
Back-to-back requests are granted every cycle.

Scrub port
----------

The scrub port takes reads only, of either RAM, one at a time. A read is granted under
the same conditions as a host read of a filter tap except ``running_i``, so the scrubber
runs between passes while the block is running and never during a pass. Fitted words
are scrubbed like the filter taps, once their sweep has ended. The host and the
canceller win when they ask for the coefficient RAM in the same cycle. A history read is also refused in any cycle in
which the tree writes the same word, and it is granted as soon as that cycle has passed.
The answer comes two cycles after the grant, with ``rdata`` (the corrected data, a
history word zero-extended from 24 bits), ``corrected`` and ``uncorrectable``. The next
read can be granted one cycle after the answer.

When the answer reports a single error, we write the corrected word back in the answer
cycle, on port b for the history RAM. The write-back is dropped if another writer (host,
sweep or tree) stored to that word in the cycle between the read and the write-back,
because that word is newer than the corrected one. A history write-back also takes port
a from the tree for that cycle, and any write-back holds the MAC for that cycle. Taken
together, the tree never writes a word in the cycle in which the scrubber reads or
writes it back, and a tree write between the read and the write-back always cancels
the write-back. Two examples:

* A read of history word 75 is granted in the cycle in which sample n = 331 arrives.
  The tree writes x24[331] to word 75 in the next cycle, and the answer returns the old
  corrected word without writing it back.
* A read of word 75 is granted one cycle before sample 331 arrives. Its write-back falls
  in the cycle in which the tree would write x24[331], so the tree waits one cycle and
  its write lands after the write-back.

The checker of the RAM wrapper (``blw_ram_2p_chk``, with ``WritebackB`` set for the
history RAM) asserts that no port b write lands on a word that port a wrote in either
of the two cycles before.

For a fitted word the scrub answer never sets ``uncorrectable``. The filterbank marks
the word and logs ``EvAcPathError`` itself (see below), so the scrubber's own rule, which
turns an uncorrectable answer into ``EvFaultRamDed``, never sees it. A single error in a
fitted word is corrected and written back as for any other word.

Fitted feedback paths
---------------------

Word 1,536 + m * 64 + k holds tap k of the fitted feedback path of microphone m (0 front,
1 rear), a signed Q1.23 value in bits 23:0. The host writes the paths through the
coefficient port, and the canceller (``blw_afc``) reads a path at a start or a guard
reset through ``fit``. Both share the coefficient RAM with the MAC, and the arbiter gives
them only the cycles the MAC leaves free, so a pass runs cycle for cycle as it would
without them. The RAM's order of priority is: tap sweep, scrub write-back, MAC, host,
fitted-path sweep, canceller, scrubber.

Canceller reads
~~~~~~~~~~~~~~~

``req_valid`` with ``req_index`` (m * 64 + k) asks for one word. ``req_ready`` is the
grant and depends on ``req_valid`` in the same cycle. It is given when the MAC does not
read, no write-back and no host access takes the RAM, the sweeps have ended and the
datapath is out of reset. Every granted read is answered exactly two cycles later with
``rsp_valid`` for one cycle, ``rsp_tap`` (bits 23:0 of the corrected word) and ``rsp_ded``
(the word holds a double error, and ``rsp_tap`` must not be used). Responses come in
request order, and back-to-back grants give back-to-back responses. The response sits on
the datapath reset, so a read granted in the cycle before a soft reset is not answered.

Between passes the canceller gets a grant in every cycle, so a whole path of 64 words
loads in 66 cycles. During a pass with ``ready`` held high the MAC reads in all but the
last few cycles, so a load that starts early in a pass waits for its end. A canceller
that needs its path only at a start or a guard reset can afford that.

Bad marks and path flags
~~~~~~~~~~~~~~~~~~~~~~~~

We keep one bad mark per fitted word, 128 in all, on the block reset. A double error
that any reader (host, scrubber or canceller) finds in a fitted word sets its mark, and
any write of the word (in practice a host write) clears it. When a word is newly marked
we log ``EvAcPathError`` with its index. A word that is already marked logs nothing
when it is read again, so a bad word costs one record, not one per scrub sweep.

The decode and the mark are a cycle apart, and a host write can land between the read
and the mark. Such a write is newer than the error, so it wins. For example, the
canceller reads word 1,540 (front path, tap 4), which holds a double error, and the host
writes word 1,540 in the next cycle. The canceller gets ``rsp_ded`` for the old word, but
the word is not marked and nothing is logged, because the RAM now holds the new value.

====================  ========================================================================
Flag                  Meaning
====================  ========================================================================
``path_valid[m]``     no word of path m is marked bad
``path_written[m]``   the host wrote a word of path m since the canceller's last load of it
====================  ========================================================================

``path_written[m]`` is set by a host write of a word of path m and cleared by the
canceller's ``load_done[m]`` pulse, so the canceller can tell at a map swap whether its
fitted path changed. A load runs from the first grant for path m to that pulse, and a
soft reset ends it. A host write that lands while a load runs may come after the
canceller read that word, so it keeps ``path_written[m]`` set across the pulse, and the
next load clears it. ``path_written`` comes from flops and ``path_valid`` is decoded
from the mark flops. Both keep their values over a soft reset and clear on the block
reset.

Verification
------------

The unit testbench (``dv/tb/filterbank``) runs a schedule written by ``gen.py``, which
also holds a NumPy bit-true model of the tree and the MAC written from this page. The
model keeps each stream as a plain array indexed by sample number, independent of the
RAM layout, mirrors the stored taps to 128 and evaluates the full 128-tap sums of the
Pass section without any pairing, and the testbench compares every result of every
checked pass bit for bit. The schedule covers:

* power-up from the random contents of the RAM models with no event at all, and a host
  read held across every sweep that must be granted in the first cycle after it
* the designed coefficients with two tones, random coefficients with random input, and
  a channel at saturation (all stored taps -32,768 for re and im against a -2^17 input)
* passes with ``ready`` always high, whose length is checked against 1,592 cycles and
  whose records must leave exactly 64 cycles apart, and passes with random backpressure
  including stalls of up to 400 cycles
* a sample arriving during most passes
* two passes held late by forcing ``hold`` for 1,900 cycles: ``pass_busy_o`` must still
  be high at the deadline (the next slot tick, 1,960 cycles after the compute tick), a
  second compute tick during the hold must start nothing, the sample that arrives during
  the hold must be written while the pass is busy, and the 24 results must be exact
* single-bit flips in each RAM (results unchanged, a correction event naming the word)
  and double-bit flips in each RAM (a fault event naming the word), among them six
  coefficient words read back to back while the event port is held, of which every
  fault must be either logged or counted on ``events.lost`` (5 and 1 in every seed),
  then a host read of one of them, which must log the fault, and scrub reads of a
  coefficient and a history word with double errors, which must raise no event
* scrub reads that correct and write back in both RAMs, a host write between a scrub
  read and its write-back, the scrubber forced onto the tree's address one cycle ahead
  (write-back dropped), in the tree's write cycle (read delayed) and two cycles ahead
  (tree write deferred behind the write-back), and a scrub sweep of every word of both
  RAMs checked against the model
* a soft datapath reset after a history double error (history cleared, coefficients
  kept), a soft reset in the middle of a pass, and a block reset in mid-traffic (both
  RAMs cleared)
* passes run while a model of the canceller loads both fitted paths and the host
  rewrites random fitted words in the background. The results, the pass length and
  the 64-cycle spacing of the records must be as without that traffic, an access
  granted during a pass with ``ready`` high must come more than 1,536 cycles after its
  tick, and every canceller response must match, in order, the word the testbench's
  image of the RAM holds at its grant
* a canceller read held across every reset, which must be granted exactly 1,665 cycles
  after the block reset is released (tap sweep, the host's probe read, fitted sweep)
  and 1,025 cycles after a soft reset, with the path flags cleared by the block reset
  and kept by the soft reset
* with the block running, the host fills both paths and the canceller loads them,
  then a double error found first by a scrub read (not reported to the scrubber), by a
  canceller read and by a host read, each logging one ``EvAcPathError``, clearing
  ``path_valid`` of its microphone and no ``EvFaultRamDed``, and each repaired by a host
  write, a single error corrected on a canceller read and written back by the scrubber,
  a host write in the cycle after the canceller read a bad word (no mark, no event),
  ``path_written`` kept across the done pulse of a load the host wrote into, and a host
  write of a fitted word between a scrub read and its write-back

The bound checker ``blw_filterbank_chk`` checks the channel stream handshake, the channel
order and ``last``, pass starts, that the tree and the write-backs never meet a MAC read,
the grant conditions and answer timing of the host, scrub and canceller ports, that the
canceller and host accesses to fitted words take only cycles the MAC leaves free, that
the path flags change only for their causes, that no ``EvFaultRamDed`` names a fitted
word, the scrub rule against tree writes, and the event handshake. It covers a compute
tick that meets a busy pass, a canceller grant during a pass, a canceller request that
waits for the MAC, a host write of a fitted word while running and a host write while
the canceller reads.
