Filterbank
==========

The filterbank (``blw_filterbank``) splits the 24 kHz output of the AGC into 24 complex
band-pass channels once per analysis frame. A half-band tree keeps three versions of the
input in a two-port history RAM, at 24, 12 and 6 kHz bandwidth, and one shared complex
MAC evaluates a 128-tap filter per channel from a SECDED-protected coefficient RAM. Low
channels read the 6 kHz stream at stride 4, so their 128 taps span 21 ms, while high
channels read the full-band stream at stride 1.

The block is split into one module per job:

=====================  ===============================================================
Module                 Job
=====================  ===============================================================
``blw_fb_tree``        half-band tree, writes all three streams at every sample
``blw_fb_mac``         pass sequencer, complex MAC, rounding and the output FIFO
``blw_fb_hist``        history RAM ports, arbitration, SECDED encode and decode
``blw_fb_coef``        coefficient RAM port, arbitration, SECDED encode and decode
``blw_fb_access``      host and scrub ports, scrub write-back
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
``stream_sel_i``    in, ``[NumChannels-1:0][1:0]``             stream of each channel
``running_i``       in                                         passes allowed, host refused
``init_busy_o``     out                                        RAM sweep in progress
``evt``             ``blw_event_if.src``                       RAM events and faults
==================  =========================================  ==========================

Number formats
--------------

================================  ===========================================================
Quantity                          Format
================================  ===========================================================
Samples, all three streams        18-bit signed, full scale +/-2^17
Tree taps (``TreeHb``)            18-bit signed Q1.17, 47 taps, 25 of them nonzero
Band-pass taps                    16-bit signed Q1.15 each for re and im, word ``{im, re}``
Tree accumulator                  42 bits, cannot overflow
MAC accumulators                  42 bits each for re and im, cannot overflow
Results                           30-bit signed re and im (``fb_result_t``)
================================  ===========================================================

In the formulas below ``>>`` is an arithmetic shift right (toward minus infinity) and
``sat(v, w)`` clamps v to the range of a w-bit signed number.

Half-band tree
--------------

Sample n of the 24 kHz input is x24[n]. With h the 47 taps of ``TreeHb`` from the
generated package ``blw_coef_pkg``, the tree computes:

.. code-block:: text

   x12[n] = sat((sum(k = 0..46) h[k] * x24[n - k]     + 2^16) >> 17, 18)
   x6[n]  = sat((sum(k = 0..46) h[k] * x12[n - 2k]    + 2^16) >> 17, 18)

Samples before the last datapath reset count as zero. The second line is the same
filter with its taps dilated by two, so x12 is band-limited below 6 kHz and x6 below
3 kHz, and both stay at the 24 kHz rate. The tree writes x24[n] in the cycle after the
sample's ``valid``, then reads the 25 nonzero taps' samples one per cycle for x12, writes
x12[n], does the same for x6 and writes x6[n] in the 61st cycle after the sample's
``valid``, when the write index moves on. A sample that arrives during the sweep or while the tree
still works on the previous one is dropped, which the timing contract never allows (one
sample per 2,560 cycles).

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
and no pass is busy. A tick at any other time is ignored, and the checker flags a tick
that meets a busy pass, because that frame's results are lost. At the start we latch p,
the index of the newest sample whose three words are all written, and ``stream_sel_i``.
For channel c = 0 to 23 in order, with s its stream and stride 1, 2 or 4 for 24k, 12k and
6k (code 3 is read as 24k), the MAC computes:

.. code-block:: text

   acc_re = sum(j = 0..127) re[c][j] * x_s[p - stride * j]
   acc_im = sum(j = 0..127) im[c][j] * x_s[p - stride * j]
   re     = sat((acc_re + 2^9) >> 10, 30)
   im     = sat((acc_im + 2^9) >> 10, 30)

where re[c][j] and im[c][j] come from coefficient word c * 128 + j. The record of channel
c carries ``chan = c``, ``last`` on channel 23 and ``data = {re, im}``. A pass reads the
newest 128, 255 or 509 samples of a stream, and the one sample that arrives during a
pass goes to the word after p, which no tap of that pass reads.

The MAC issues one coefficient and one history read per cycle, so a pass takes 3,072
issue cycles plus the pipeline (read, decode, multiply, accumulate, round). The results
go through a two-entry FIFO, and a channel's first tap is issued only when a FIFO entry
is reserved for its result. Backpressure on ``ready`` therefore stops the MAC between
channels and never inside one. With ``ready`` always high the last record is taken
3,077 cycles after the tick, against the limit of 3,200 (``make test``, unit test
``filterbank``, which prints the longest pass). A scrub write-back can take one issue cycle
from the MAC (see below).

Coefficients
------------

The committed set (``dv/tests/cases/fb_coefs.hex`` and ``fb_streams.hex``) is designed by
``scripts/blw_coeffs.py``, which also writes the half-band tables of ``blw_coef_pkg``. The
24 bands are log-spaced from 250 Hz to 8 kHz. Each filter is a Kaiser-windowed low-pass
of half the band width, shifted to the band centre. The taps carry a gain of 4, and the
analytic filter passes half of a real tone. The shift by 10 drops only 10 of the taps' 15
fraction bits, a further gain of 32, so a real tone of amplitude A at a band centre gives
a result of magnitude 64 A. A full-scale tone therefore gives about 2^23 (an envelope of
about 23.0), which leaves 6 bits of headroom in the 30-bit result. We keep these low
bits because rounding re and im to integers is the largest error of the level chain at
small outputs. With 30 bits that error stays within the budget down to 73 dB below a
full-scale tone (see Error budget in :doc:`../design`). Each channel uses the slowest
stream whose passband holds its band:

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

==================  ======================  ===============================================
Event               When                    Argument
==================  ======================  ===============================================
``EvFaultRamDed``   double error, any read  ``[23:22]`` ``ram_id_e``, ``[11:0]`` word
``EvRamCorrected``  single error, MAC or    same
                    tree read
==================  ======================  ===============================================

Faults go into a four-entry queue and always leave before a waiting correction. A
correction waits in a single slot and is dropped while that slot is full. The event on
the port stays unchanged until it is taken. A double error on a host or scrub read also
raises the fault, besides the ``uncorrectable`` flag on that port. If two RAMs report a
double error in the same cycle, only the coefficient RAM's is queued, and a burst that
finds the queue full is not logged word by word. The first fault of a burst always gets
through, so the sticky fault is always set.

Reset and sweep
---------------

After the block reset both RAMs are swept with zero codewords, which are valid
codewords of zero data: the history RAM in 1,024 cycles and, in parallel, the
coefficient RAM in 3,072 cycles. After a soft datapath reset alone only the history RAM
is swept and the coefficients stay. ``init_busy_o`` is high during the reset and until
the sweep has finished, which is 3,072 cycles after the block reset is released and
1,024 cycles after a soft reset, counting the cycle of the release. While it is high no
pass starts, samples are dropped, and host and scrub requests get no grant. A host
request held across the sweep is granted in the first cycle after it.

The host and scrub logic and the event queue sit on the block reset, so a transfer
already granted completes during a soft reset, and a queued fault survives it. The
tree, the MAC and the sweep of the history RAM sit on the datapath reset.

Host port
---------

The host port reaches the coefficient RAM only (``host.ram`` is ignored). A request is
granted in the same cycle (``gnt`` depends on ``req``) unless ``running_i`` is high, a pass
is busy, the sweep runs, the datapath is in reset, or a scrub write-back takes the RAM.
A write is done at the grant and has no response. A read returns ``rvalid`` for one cycle,
two cycles after its grant, with ``rdata`` (the corrected word, ``{im, re}``) and the
``corrected`` and ``uncorrectable`` flags. Back-to-back requests are granted every cycle.

Scrub port
----------

The scrub port takes reads only, of either RAM, one at a time. A read is granted under
the same conditions as a host read except ``running_i``, so the scrubber runs between
passes while the block is running. The host wins when both ask for the coefficient RAM
in one cycle. A history read is also refused in any cycle in which the tree writes the
same word, and it is granted as soon as that cycle has passed. The answer comes two
cycles after the grant, with ``rdata`` (the corrected data, a history word
zero-extended from 18 bits), ``corrected`` and ``uncorrectable``. The next read can be
granted one cycle after the answer.

When the answer reports a single error, we write the corrected word back in the answer
cycle. The write-back is dropped if another writer (host, sweep or tree) stored to that
word in the cycle between the read and the write-back, because that word is newer than
the corrected one. For example, when a read of history word 75 is granted in the cycle
in which sample n = 331 arrives, the tree writes x24[331] to word 75 in the next cycle,
and the answer returns the old corrected word without writing it back. A history
write-back takes port a from the tree for that cycle, and any write-back holds the MAC
for that cycle, so no other access meets it on the same word.

Verification
------------

The unit testbench (``dv/tb/filterbank``) runs a schedule written by ``gen.py``, which
also holds a NumPy bit-true model of the tree and the MAC written from this page. The
model keeps each stream as a plain array indexed by sample number, independent of the
RAM layout, and the testbench compares every result of every checked pass bit for
bit. The schedule covers:

* power-up from the random contents of the RAM models with no event at all, and a host
  read held across every sweep that must be granted in the first cycle after it
* the designed coefficients with two tones, random coefficients with random input, and
  a channel at saturation (all taps -32,768 against a -2^17 input)
* passes with ``ready`` always high, whose length is checked against 3,200 cycles, and
  passes with random backpressure including stalls of up to 400 cycles
* a sample arriving during every pass
* single-bit flips in each RAM (results unchanged, a correction event naming the word)
  and double-bit flips in each RAM (a fault event naming the word)
* scrub reads that correct and write back in both RAMs, a host write between a scrub
  read and its write-back, a scrub read granted one cycle before the tree writes the
  word (write-back dropped), a scrub read asked for in the tree's write cycle (delayed),
  and a scrub sweep of every word of both RAMs checked against the model
* a soft datapath reset after a history double error (history cleared, coefficients
  kept), a soft reset in the middle of a pass, and a block reset in mid-traffic (both
  RAMs cleared)

The bound checker ``blw_filterbank_chk`` checks the channel stream handshake, the channel
order and ``last``, pass starts, the grant conditions and answer timing of both ports,
the scrub rule against tree writes, and the event handshake.
