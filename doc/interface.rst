Billow-CI interface specification
=================================

Billow-CI is the sound processor of a 24-electrode cochlear implant. It takes two
PDM microphones and an I2S auxiliary stream, turns them into one stimulation pulse
list per analysis frame, and sends one 64-bit Manchester-coded frame per 41.67 us
slot to the RF modulator. A host microcontroller loads the patient map and reads
status over APB4 and takes one interrupt. Everything runs on one 61.44 MHz clock, and
the PDM clock, the link chips and the back-telemetry sampling are enables derived
from it.

This document gives everything that can be seen at the ports and registers. The
internal structure is described in :doc:`design`, and each unit has its bit-true
description (:doc:`units/audio`, :doc:`units/filterbank`, :doc:`units/frame`,
:doc:`units/link`, :doc:`units/control` and :doc:`units/library`). The acoustic path
has three more: :doc:`units/canceller`, :doc:`units/acoustic` and :doc:`units/receiver`.

Ports
-----

The block has flat ports. Every input is sampled on the rising edge of ``clk_i``. The
APB inputs go only into the host port's request register, and every output is driven
from registers, with no combinational path from any input (`Transfers`_).

=================  =====  =====  ==========================================================
Port               Dir    Width  Function
=================  =====  =====  ==========================================================
``clk_i``          in     1      61.44 MHz system clock (period 16.276 ns)
``rst_ni``         in     1      block reset, active low, synchronized inside
``psel_i``         in     1      APB4 select
``penable_i``      in     1      APB4 enable (access phase)
``pwrite_i``       in     1      APB4 write
``paddr_i``        in     12     APB4 byte address
``pwdata_i``       in     32     APB4 write data
``pstrb_i``        in     4      APB4 write strobes
``pprot_i``        in     3      APB4 protection type (ignored)
``prdata_o``       out    32     APB4 read data
``pready_o``       out    1      APB4 ready
``pslverr_o``      out    1      APB4 error response
``irq_o``          out    1      interrupt, active high, level
``pdm_clk_o``      out    1      PDM clock, 3.072 MHz
``pdm_data_i``     in     1      shared PDM data line of both microphones (asynchronous)
``i2s_sck_i``      in     1      I2S bit clock from the codec (asynchronous)
``i2s_ws_i``       in     1      I2S word select from the codec (asynchronous)
``i2s_sd_i``       in     1      I2S serial data from the codec (asynchronous)
``link_tx_o``      out    1      Manchester chip stream to the RF modulator
``mute_o``         out    1      stimulation muted, active high
``bt_rx_i``        in     1      back-telemetry chips from the RF receiver (asynchronous)
``bin_tx_o``       out    1      binaural link chips to the modem (`Binaural link`_)
``bin_rx_i``       in     1      binaural link chips from the modem (asynchronous)
``rcv_pdm_o``      out    1      one-bit sigma-delta stream at the PDM rate to the
                                 receiver's class-D driver (`Acoustic path`_)
``rcv_en_o``       out    1      receiver driver enable, low while the acoustic path is off
                                 or the receiver is muted
=================  =====  =====  ==========================================================

The asynchronous inputs pass through two-stage synchronizers. APB inputs are
synchronous to ``clk_i``.

Resets
------

Block reset
~~~~~~~~~~~

``rst_ni`` is the block reset. It is asserted into the logic at the first clock edge
at which it is low and is released two cycles after it rises, through the reset
synchronizer. The block reset clears all registers of the block. While it is
asserted the outputs are ``pready_o = 0``, ``pslverr_o = 0``, ``prdata_o = 0``,
``irq_o = 0``, ``pdm_clk_o = 0``, ``link_tx_o = 0``, ``bin_tx_o = 0``,
``rcv_pdm_o = 0``, ``rcv_en_o = 0`` and ``mute_o = 1``.

A transfer that meets the block reset is held with ``pready_o`` low until the reset
is released, and then completes one cycle later than it would otherwise, because its
address is decoded again in the first access cycle after the release. This holds both
for a transfer started during the reset and for one whose access phase the reset cuts.
The first setup phase may also fall in the first cycle after the release and is served
normally. After the release the filterbank writes zero codewords into every word of
both SECDED RAMs (the coefficient RAM and the history RAM). While it clears the filter
words (0 to 1,535) and the history RAM, ``STATUS.INIT_BUSY`` reads 1 and ``COEF_DATA``
accesses end with an error response. That clearing ends 1,536 cycles after the reset is
released, and a coefficient access in the next cycle is served. The 128 fitted-path
words (`Fitted feedback paths`_) are cleared after the filter words, in cycles that the
MAC and the host leave free. An access to a fitted word before they are cleared waits
with ``pready_o`` low, and with no other traffic a fitted word can first be reached
1,664 cycles after the release. The acoustic path clears its alignment RAM in the same
way, in 256 cycles (`Acoustic faults and receiver mute`_).

After the block reset there is no map, ``RUN`` is 0, the link state is lost and the
block is muted. The timebase makes a compute tick every six slots.

Soft datapath reset
~~~~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.SOFT_RESET`` starts the soft datapath reset. It lasts 16 cycles,
during which ``CTRL.SOFT_RESET`` reads 1, and then clears itself. The soft reset and
the block reset are combined into the datapath reset, which covers the audio half
(front end, beamformer, AGC), the frame half (filterbank datapath, envelope, noise
reduction, loudness, selector), the scheduler, the framer and the link supervisor.
The table lists what each reset does.

==================================================  ===========  ================
State                                               Block reset  Soft reset
==================================================  ===========  ================
Registers of the control unit                       cleared      kept
Map banks and derived values                        cleared      kept
Map swap state (pending swap, views)                cleared      kept
Event log and dropped count                         cleared      kept
Events that a unit holds for the log                cleared      kept
Sticky faults and fault timestamps                  cleared      kept
Impedance registers, auto-disable mask              cleared      kept
Timebase, slot and frame counters                   cleared      kept
Stream selects                                      cleared      kept
Coefficient RAM, filter words                       zeroed       kept
History RAM contents                                zeroed       zeroed
I2S resampler buffer                                kept         kept
Audio and frame-half state                          cleared      cleared
Pulse lists (scheduler)                             flushed      flushed
Framer (frame in progress)                          cleared      cleared
Supervisor (link state, command queue)              cleared      cleared
``AC_CTRL``, ``AC_VOLUME``, ``AFC_TAP_ADDR``        cleared      kept
``AC_FAULT`` and ``AC_COUNTS``                      cleared      kept
Fitted-path bad marks (``AC_STATUS.PATH_VALID``)    cleared      kept
Coefficient RAM, fitted-path words                  zeroed       kept
Canceller taps and fitted copies                    zeroed       zeroed
Acoustic path, interpolator, modulator              cleared      cleared
Alignment RAM contents                              zeroed       zeroed
Receiver mute                                       set          set
``rcv_pdm_o`` and ``rcv_en_o``                      0            0
==================================================  ===========  ================

After either reset the cancellers start again from the fitted paths. ``AFC_TAP_DATA``
reads 0 until a canceller has loaded its path, which happens at its first sample with
``ac.enable`` set in the compute-side map (:doc:`units/canceller`). The receiver stays
muted until the alignment RAM has been cleared, 256 cycles after the reset, and then
unmutes with the volume ramp of `Acoustic faults and receiver mute`_ if nothing else
mutes it. Until then ``AC_STATUS.ALIGN_INIT`` reads 1 and ``AC_STATUS.RCV_ENABLED``
reads 0. After a block reset there is no map, so the receiver stays muted until a map
with ``ac.enable`` set is in use and ``RUN`` is 1. A soft reset keeps the map, ``RUN``,
``AC_CTRL`` and ``AC_FAULT``, so a receiver that played before it plays again once the
alignment RAM has been cleared.

The I2S resampler counts its words again from zero after either reset and reads no
entry of its buffer before writing it again, so the kept contents never reach the
auxiliary sample. A codec that runs on through a soft reset is taken up from its next
left word, and the auxiliary sample is 0 until the resampler has started again
(`I2S input`_).

A frame that is being sent when the soft reset starts is cut short and
``link_tx_o`` goes to 0. Because the supervisor restarts in the lost state, the
link-loss fault is raised, the block mutes, and stimulation comes back only after a
re-lock (`Link supervisor`_). The supervisor's sequence counter restarts at 0, and the
re-lock clears the number that the implant remembers, so a new command is not taken
for a repeat of an old one.

Every loss of the locked state raises exactly one ``LinkLost``, whichever cycle the
soft reset falls in. When the supervisor ends the lock itself (silence timeout, a
status frame with the locked bit 0, or the 15th failed command in a row) in the access
cycle of the ``SOFT_RESET`` write or earlier, the supervisor raises ``LinkLost`` and
keeps the event through the reset. A lock that is still held when the datapath reset
starts is ended by the reset, and the control unit raises its ``LinkLost``. A soft reset
that finds the link not locked raises none.

A coefficient access that is in progress when ``SOFT_RESET`` is written completes
first, and the datapath reset starts after it has ended.

No port accepts a transfer while the logic behind it is in reset:

* ``COEF_DATA`` reads and writes end with ``PSLVERR`` while the datapath is in reset
  and while the history RAM is being cleared (1,024 cycles after the soft reset ends).
* ``CMD_PUSH`` ends with ``PSLVERR`` while the datapath is in reset.
* ``pdm_clk_o`` and ``link_tx_o`` stay low, and the audio inputs are ignored.
* ``rcv_pdm_o`` and ``rcv_en_o`` are 0.
* Back-telemetry chips on ``bt_rx_i`` are ignored.

All other registers stay accessible during the soft reset.

Every unit keeps the events that it holds for the log, and its event port, on the block
reset alone. An event that is still waiting when the soft reset starts is therefore
logged after it, or counted in ``DROPPED`` as any other, and a fault among them sets its
``FAULT_STATUS`` bit and ``FAULT_TIME`` when it is logged.

A unit raises an event for every cause that it found before the datapath reset, and
none for a cause that arises while it is in reset. With no coefficient access in
progress, the reset starts in the cycle after the access cycle of the ``SOFT_RESET``
write. The strobes in the table below are
registered one cycle after their cause, so a cause found in the write's access cycle
shows in the first cycle of the reset. Such a strobe raises its event in that cycle,
and the event is logged after the reset or counted in ``DROPPED`` like any other. From
the second cycle of the reset until its end, a unit in reset raises nothing.

==============  ===============================  ========================================
Unit            Registered strobe                Events
==============  ===============================  ========================================
front end       microphone health flags          ``MicFlags``
filterbank      RAM error found by a read        ``FaultRamDed``, ``RamCorrected``
supervisor      back-telemetry CRC error         ``BtCrcError``
canceller       fitted-path load failure         ``FaultAcPath``
canceller       guard reset                      ``AcGuardReset``
acoustic path   alignment RAM error              ``FaultAcRam``, ``RamCorrected``
receiver        MPO excess                       ``FaultAcMpo``
receiver        modulator overload               ``AcOverload``, ``FaultAcOverload``
==============  ===============================  ========================================

``AC_COUNTS`` and ``AC_FAULT`` take the same strobes in the same cycle. Every overload and
guard reset that ``AC_COUNTS`` counts, and every ``AC_FAULT`` bit that a cause sets,
therefore has its record in the log or a count in ``DROPPED``. For example, a guard
reset found in the write's access cycle strobes in the first cycle of the reset, adds
one to ``AC_COUNTS.GUARD_RESETS`` and is logged as ``AcGuardReset`` after the reset.
``AcRestart`` has no registered strobe, because it is raised when a load applies. A
restart that would fall in the reset does not happen and raises nothing.

Host port (APB4)
----------------

Transfers
~~~~~~~~~

The host port is an APB4 completer with a 12-bit byte address. Registers are 32 bits
wide and word aligned. In the setup cycle the completer captures ``paddr_i``,
``pwdata_i``, ``pstrb_i`` and ``pwrite_i`` into its request register, and the access
phase decodes, checks and writes from that register alone. ``psel_i`` and
``penable_i`` only load it. ``prdata_o``, ``pready_o`` and ``pslverr_o`` come from the
request register and the block's own state, so none of them depends on an input in the
same cycle.

===================================  ==============  =====================================
Transfer                             Access cycles   Effect
===================================  ==============  =====================================
write to any register but            1               the register changes at the end of
``COEF_DATA``                                        the access cycle, and a read whose
                                                     setup cycle follows it returns the
                                                     new value
read of any register but             2               ``prdata_o`` holds the value the
``COEF_DATA``                                        register had in the first access
                                                     cycle, and ``EVENT_DATA`` pops at the
                                                     end of that cycle
``COEF_DATA`` read or write          3 or more       see below
===================================  ==============  =====================================

``pready_o`` is high in the last access cycle only, and ``pslverr_o`` can be high only
together with it. Every error case is decided in the first access cycle, from the
captured request and the state of the block in that cycle. A write that fails still
completes in one access cycle, and a read that fails in two. A transfer whose setup
cycle fell in the block reset is captured in its first access cycle after the reset and
then runs as in the table, one cycle later. ``pready_o`` and ``pslverr_o`` are low
while the block reset is asserted. A transfer may start in the cycle after the last
access cycle of the one before.

A ``COEF_DATA`` access holds ``pready_o`` low until the coefficient RAM has been read
or written through the filterbank's host port. When the RAM is free this takes a few
cycles. The scrubber can add a cycle, and a pass that was still running when ``RUN`` was
cleared holds the access until the pass ends (about 1,540 cycles). An access to a
fitted-path word while ``RUN`` is 1 is served in a cycle that the MAC leaves free, so it
can wait for a whole pass. It completes within 1,600 access cycles
(`Fitted feedback paths`_). ``pprot_i`` is ignored. ``prdata_o`` is 0 on a read that
ends with an error.

A write must set all four strobes, and a read returns all four bytes.

Error responses
~~~~~~~~~~~~~~~

An access ends with ``pslverr_o = 1`` in the cases below. A write that ends with an
error changes nothing, and a read that ends with an error has no side effect (in
particular it does not pop the event log).

==  ==================================================================================
#   Case
==  ==================================================================================
1   The address is not one of the registers of `Register map`_, or is not word aligned.
2   A write to a read-only register.
3   A write with ``pstrb_i`` other than ``4'hF``.
4   A write to ``MAP_COMMIT`` with a value other than ``0x434D4954``.
5   A write to ``WDOG_KICK`` with a value other than ``0x4B49434B``.
6   A write to ``MAP_STAGING`` while a map check runs or a swap is pending.
7   A ``COEF_DATA`` read or write while ``CTRL.RUN`` is 1 and ``COEF_ADDR`` holds an
    address below 1,536. Fitted-path words (1,536 to 1,663) are open while running.
8   A ``COEF_DATA`` read or write while the RAMs are being cleared or the datapath is
    in reset.
9   A ``COEF_DATA`` read or write while ``COEF_ADDR`` holds an address of 1,664 or
    more.
10  A write to ``STREAM_SEL0`` or ``STREAM_SEL1`` while ``CTRL.RUN`` is 1.
11  A write to ``STREAM_SEL0`` or ``STREAM_SEL1`` with any two-bit field equal to 3.
    Bits 31:16 of ``STREAM_SEL1`` hold no field and are not checked.
12  A write to ``CMD_PUSH`` when the command queue holds four entries, or when the
    previous push has not yet been taken into the queue.
13  A write to ``CMD_PUSH`` with an opcode other than ``STATUS_POLL`` (2) and
    ``MEAS_SETUP`` (3). This covers ``NOP`` (0), ``RELOCK`` (1) and the undefined
    opcodes 4 to 15.
14  A write to ``CMD_PUSH`` while the datapath is in reset.
15  A write to ``BIN_TIMING`` while ``BIN_CTRL.ENABLE`` is 1, or one with
    ``MODEM_DELAY`` above 2,560 or ``OFFSET`` outside -1,280 to 1,280.
16  A write to ``BIN_CTRL`` that keeps ``ENABLE`` at 1 and changes ``ROLE`` or
    ``DOWN_SLOTS``.
17  A write to ``BIN_MAIL_TX`` while ``BIN_MAIL_STATUS.TX_BUSY`` is 1 or
    ``BIN_CTRL.ENABLE`` is 0.
==  ==================================================================================

A read of a write-only register returns 0 without an error.

Register map
------------

Access types are RW (read and write), RO (read only), WO (write only, reads 0) and W1C
(write 1 to clear). Bits not listed read 0 and are ignored on write. Reset values are
those after the block reset.

============  =========================  ======  ==========  ====================================
Offset        Name                       Access  Reset       Function
============  =========================  ======  ==========  ====================================
0x000         ``ID``                     RO      0x424C5731  block identifier ("BLW1")
0x004         ``CTRL``                   RW      0           run, host mute, soft reset, options
0x008         ``STATUS``                 RO      see fields  block state
0x00C         ``IRQ_STATUS``             W1C     0           pending interrupt causes
0x010         ``IRQ_ENABLE``             RW      0           interrupt enables
0x014         ``FAULT_STATUS``           RO      0x20        fault classes
0x018         ``FAULT_CLEAR``            WO      0           clears sticky faults
0x01C         ``MAP_COMMIT``             WO      0           checks and commits the staging bank
0x020         ``MAP_STATUS``             RO      0           map check result and bank state
0x024         ``ELEC_DISABLE``           RW      0           run-time electrode disable
0x028         ``ELEC_AUTO_DISABLE``      W1C     0           electrodes disabled by impedance
0x02C         ``WDOG_LOAD``              RW      0           watchdog period
0x030         ``WDOG_KICK``              WO      0           watchdog kick
0x034         ``TIMESTAMP``              RO      0           slot counter
0x038         ``FRAME_COUNT``            RO      0           compute-tick counter
0x040         ``COEF_ADDR``              RW      0           coefficient address
0x044         ``COEF_DATA``              RW      0           coefficient data
0x048         ``STREAM_SEL0``            RW      0           stream of channels 0 to 15
0x04C         ``STREAM_SEL1``            RW      0           stream of channels 16 to 23
0x050         ``EVENT_COUNT``            RO      0           event log level and drops
0x054         ``EVENT_TIME``             RO      0           timestamp of the oldest entry
0x058         ``EVENT_DATA``             RO      0           oldest entry, popped by the read
0x060..0x074  ``FAULT_TIME[0..5]``       RO      0           first-occurrence timestamps
0x080         ``LINK_STATUS``            RO      0           link state
0x084         ``CMD_PUSH``               WO      0           queues a host command
0x088         ``CMD_STATUS``             RO      0           command queue state
0x08C         ``SCRUB_CTRL``             RW      0           scrubber enable and interval
0x090         ``SCRUB_STATUS``           RO      0           scrubber counters
0x0A0         ``BIN_CTRL``               RW      0           binaural enable, role, down count
0x0A4         ``BIN_TIMING``             RW      0           modem delay and interaural offset
0x0A8         ``BIN_STATUS``             RO      0           binaural link state
0x0AC         ``BIN_SHARED_COUNT``       RO      0           shared slot count
0x0B0         ``BIN_MAIL_TX``            WO      0           sends a mailbox word
0x0B4         ``BIN_MAIL_RX``            RO      0           received mailbox word
0x0B8         ``BIN_MAIL_STATUS``        RO      0           mailbox state and lost count
0x0BC         ``BIN_COMMIT_SLOT``        RW      0           shared slot of a timed commit
0x0C0         ``BIN_COMMIT_CTRL``        RW      0           timed commit arm, cancel, state
0x0D0         ``AC_CTRL``                RW      0           receiver mute, canceller freeze
                                                             and restart
0x0D4         ``AC_VOLUME``              RW      0           receiver volume
0x0D8         ``AC_STATUS``              RO      see fields  acoustic path state
0x0DC         ``AC_FAULT``               W1C     0           sticky acoustic faults
0x0E0         ``AFC_TAP_ADDR``           RW      0           canceller tap index
0x0E4         ``AFC_TAP_DATA``           RO      0           canceller tap at the index
0x0E8         ``AC_COUNTS``              RO      0           modulator overloads and guard
                                                             resets
0x100..0x15C  ``IMPEDANCE[0..23]``       RO      0           last impedance report per electrode
0x200..0x3FC  ``MAP_STAGING[0..127]``    RW      0           staging map bank
0x400..0x5FC  ``MAP_ACTIVE[0..127]``     RO      0           compute-side map bank
============  =========================  ======  ==========  ====================================

All other addresses are unmapped. ``ELEC_AUTO_DISABLE`` is read-only apart from its
write-1-to-clear bits.

CTRL (0x004)
~~~~~~~~~~~~

=====  ====================  ======  ==================================================
Bits   Field                 Access  Function
=====  ====================  ======  ==================================================
0      ``RUN``               RW      enables stimulation and the filterbank passes
1      ``HOST_MUTE``         RW      mutes stimulation while 1
2      ``SOFT_RESET``        RW      write 1 starts the 16-cycle datapath reset, reads 1
                                     while it lasts, writing 0 has no effect
3      ``IMP_AUTO_DISABLE``  RW      lets an out-of-range impedance report disable its
                                     electrode
4      ``WDOG_ENABLE``       RW      enables the watchdog
=====  ====================  ======  ==================================================

STATUS (0x008)
~~~~~~~~~~~~~~

=====  =================  ==================================================================
Bits   Field              Meaning
=====  =================  ==================================================================
0      ``MAP_VALID``      a map has been committed and is in use
1      ``SWAP_PENDING``   an accepted map waits for its compute or playout switch
2      ``MUTED``          ``mute_o`` is high
3      ``LINK_LOCKED``    the link supervisor is in the locked state
4      ``INIT_BUSY``      the filterbank is clearing its RAMs
5      ``CMD_WAITING``    a host command waits for an idle slot
6      ``RELEASE_ARMED``  every release condition except the list holds (`Mute and release`_)
7      ``ACTIVE_BANK``    bank used by the compute side
8      ``PLAYOUT_BANK``   bank used by the playout side
9      ``CHECK_BUSY``     the map checker runs
=====  =================  ==================================================================

After the block reset ``STATUS`` reads with ``INIT_BUSY`` set while the RAMs are
cleared and every other bit 0 except ``MUTED``.

IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two registers have the same bits. ``irq_o`` shows, one cycle later, the OR over the
bits that are pending and enabled. A pending bit is set by its cause and cleared by
writing 1 to it.
When a cause and a clear of the same bit fall in one cycle, the bit stays set.

====  ================  ====================================================================
Bit   Field             Set by
====  ================  ====================================================================
0     ``EVENT``         the event log is not empty (a level, not cleared by writing)
1     ``FAULT``         a new fault of any class, including link loss
2     ``MAP_DONE``      the end of a map check (accepted or rejected)
3     ``WDOG``          the first watchdog expiry
4     ``CMD_DONE``      the end of a host command (acknowledged or failed)
5     ``LINK_CHANGE``   a change of ``LINK_STATUS.STATE``
6     ``IMP_REPORT``    a new impedance report
7     ``BIN_CHANGE``    a change of ``BIN_STATUS.STATE``, or ``ROLE_MISMATCH`` rising
8     ``MAIL_RX``       a delivered mailbox message
9     ``MAIL_TX_DONE``  the last byte of our mailbox message has been sent
10    ``TIMED_DONE``    the compute-side swap of a timed commit, or its cancel
11    ``AC_FAULT``      a new acoustic fault, one of the four strobes that set ``AC_FAULT``
12    ``AC_EVENT``      a canceller guard reset, or an ``AcPathError`` record taken by the
                        event log
====  ================  ====================================================================

FAULT_STATUS (0x014), FAULT_CLEAR (0x018) and FAULT_TIME (0x060)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FAULT_STATUS`` has one bit per fault class (`Faults`_). Bits 0 to 4 are sticky, set
by the fault and cleared only by writing 1 to the same bit of ``FAULT_CLEAR``. Bit 5
shows the current link-loss state and follows the supervisor. It is 1 after the block
reset, because the link starts lost. That initial lost state is not a new fault, so it
sets no ``IRQ_STATUS.FAULT`` and logs nothing.

``FAULT_TIME[f]`` at 0x060 + 4f holds ``TIMESTAMP`` at the first occurrence of class
f since its last clear. Writing 1 to bit f of ``FAULT_CLEAR`` clears sticky bit f (bits
0 to 4) and re-arms ``FAULT_TIME[f]`` (bits 0 to 5), so the next occurrence is recorded.
``FAULT_TIME[f]`` keeps its value until then. A watchdog fault is stamped with the
``TIMESTAMP`` of the slot that its expiring tick starts.

An occurrence of the link-loss class is the link leaving the locked state, for any
cause including a soft reset, and it is stamped in the cycle in which
``FAULT_STATUS.LINK_LOSS`` rises. Being lost is not an occurrence. A clear of bit 5
while the link is lost therefore records nothing, and ``FAULT_TIME[5]`` stays 0 after
the block reset until the link has locked and been lost again. For example, if the
link locks while ``TIMESTAMP`` reads 40 and is lost while it reads 90, a clear while it
reads 95 leaves 90, and the next loss after a later lock is recorded.

MAP_STATUS (0x020)
~~~~~~~~~~~~~~~~~~

======  ==================  ================================================================
Bits    Field               Meaning
======  ==================  ================================================================
0       ``CHECK_BUSY``      the map checker runs
1       ``LAST_ACCEPTED``   the last finished check accepted its map
6:2     ``LAST_REASON``     reason code of the last finished check (0 when accepted)
15:8    ``REASON_INDEX``    channel, electrode or table point of the reported failure
16      ``COMPUTE_BANK``    bank used by the compute side
17      ``PLAYOUT_BANK``    bank used by the playout side
18      ``SWAP_PENDING``    as ``STATUS.SWAP_PENDING``
19      ``MAP_VALID``       as ``STATUS.MAP_VALID``
======  ==================  ================================================================

Electrode disable (0x024, 0x028)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 23:0 of ``ELEC_DISABLE`` are a mask written by the host. Bits 23:0 of
``ELEC_AUTO_DISABLE`` are set by impedance reports when ``CTRL.IMP_AUTO_DISABLE`` is 1
and cleared by writing 1. An electrode is disabled at run time when its bit is set in
either register. A disabled electrode is left out of selection, and a pulse already in
a list for it is dropped at issue (`Scheduling and pulse checks`_).

Watchdog (0x02C, 0x030)
~~~~~~~~~~~~~~~~~~~~~~~

``WDOG_LOAD[15:0]`` is the watchdog period in slots (0 counts as 1). While
``CTRL.WDOG_ENABLE`` is 1 the watchdog counts slot ticks. A write of ``0x4B49434B`` to
``WDOG_KICK`` restarts the count and clears the first-expiry state. When the count
reaches the period without a kick, the first expiry sets ``IRQ_STATUS.WDOG``, logs
``WatchdogFirst`` and restarts the count. A second expiry without a kick in between
raises the watchdog fault, after which the watchdog stops until it is kicked or
disabled. Setting ``WDOG_ENABLE`` starts the count from zero. A period written at or
below the count expires at the next slot tick.

Counters (0x034, 0x038)
~~~~~~~~~~~~~~~~~~~~~~~

``TIMESTAMP`` is the 32-bit slot counter, incremented at every slot tick.
In slot s, ``TIMESTAMP`` reads s + 1 from the cycle after the slot's tick.
``FRAME_COUNT`` is the 32-bit compute-tick counter. Both wrap and are cleared only by
the block reset.

Coefficient access (0x040, 0x044)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  =====  ======================  ==============================================
Register     Bits   Field                   Function
===========  =====  ======================  ==============================================
COEF_ADDR    11:0   ``ADDRESS``             coefficient word, channel * 64 + tap, 0 to
                                            1,535, or a fitted-path word, 1,536 to 1,663
COEF_ADDR    31     ``AUTO_INCREMENT``      adds 1 to ``ADDRESS`` after every successful
                                            ``COEF_DATA`` access
COEF_DATA    15:0   ``RE``                  filter word: real part, signed Q1.15
COEF_DATA    31:16  ``IM``                  filter word: imaginary part, signed Q1.15
COEF_DATA    23:0   ``TAP``                 fitted-path word: tap, signed Q1.23
===========  =====  ======================  ==============================================

Every channel's filter has 128 taps and is linear phase: tap 127 - j is the complex
conjugate of tap j. The host loads taps 0 to 63 of each channel, 1,536 words in all, and
the filterbank takes taps 64 to 127 as the conjugates (real part kept, imaginary part
negated). For example, channel 3 tap 10 is word 202, and it also gives tap 117 of
channel 3. A whole set is loaded by writing ``COEF_ADDR`` with ``AUTO_INCREMENT`` set
and address 0, and then 1,536 words to ``COEF_DATA``. ``ADDRESS`` holds any value from 0
to 4,095, but an access at 1,664 or above ends with an error (case 9 of
`Error responses`_). Filter words are open only while ``RUN`` is 0 (case 7), and the
fitted-path words at any time.

An access that ends with an error does not increment the address. Reading a word whose
stored codeword has a single-bit error returns the corrected value. Reading a filter word
with a double-bit error returns the uncorrected data bits and raises the RAM fault.
Reading a fitted-path word with a double-bit error returns the uncorrected data bits and
marks the word bad instead (`Fitted feedback paths`_).

Fitted feedback paths
~~~~~~~~~~~~~~~~~~~~~

Words 1,536 to 1,663 hold the fitted feedback paths of the two cancellers, word
1,536 + 64m + k for tap k of microphone m (0 front, 1 rear). ``COEF_DATA[23:0]`` is the
tap in signed Q1.23. Bits 31:24 are stored, protected and read back, but the canceller
ignores them. For example, tap 5 of the rear canceller is word 1,605. The fitting
software writes both paths with ``AUTO_INCREMENT`` from address 1,536, 128 words in all.

The host may read and write these words while ``RUN`` is 1. The filterbank then serves
the access in a cycle in which the MAC does not read the coefficient RAM, under the same
rule as the scrubber: the host goes first, the scrubber and the canceller loads wait,
and a scrub write-back of a word that the host wrote after the scrub read it is
cancelled. The access waits at most for the pass in progress (at most 1,592 cycles from
its compute tick) and one RAM read already granted, and completes within 1,600 access
cycles. With ``RUN`` at 0 it takes a few cycles as any other coefficient access.

The filterbank keeps one bad mark per fitted-path word. A double-bit error found in a
fitted-path word, by the scrubber, by a canceller load or by a host read, marks the word
bad and logs ``AcPathError`` with the index 64m + k. A host write to a word clears its
mark. ``AC_STATUS.PATH_VALID[m]`` is 1 while no word of path m is marked. A double-bit
error in a fitted-path word is never the RAM fault (``FaultRamDed``), so the electric
path does not notice it. The canceller reads its path only when it starts, on
``AFC_RESTART`` and at a guard reset, and only then does an invalid path matter: the
canceller raises ``FaultAcPath``, which mutes the receiver (`Acoustic faults and
receiver mute`_). The marks are cleared by the block reset and kept by the soft reset.
A path that turned invalid is repaired by writing its bad words again (or the whole
path) and then writing ``AC_FAULT`` and ``AC_CTRL.AFC_RESTART``.

Stream selects (0x048, 0x04C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Channel c uses bits 2c+1:2c of ``STREAM_SEL0`` for c below 16, and bits 2(c-16)+1:2(c-16)
of ``STREAM_SEL1`` otherwise. The value is the stream of the half-band tree that feeds
its filter: 0 for 24 kHz, 1 for 12 kHz and 2 for 6 kHz. A channel on the 12 kHz stream
reads every second history sample and one on the 6 kHz stream every fourth, so its
128 taps span 256 or 512 samples at 24 kHz. Because the filters are linear phase, every
filter delays its band by 63.5 samples of its stream, which is 63.5, 127 or 254 samples
at 24 kHz.

Event log (0x050 to 0x058)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ======  ============  ===============================================================
Reg     Bits    Field         Meaning
======  ======  ============  ===============================================================
COUNT   5:0     ``LEVEL``     entries in the log, 0 to 32
COUNT   31:16   ``DROPPED``   events dropped by the log or at their source, saturating at 65,535
TIME    31:0    ``TIME``      ``TIMESTAMP`` of the oldest entry (0 when empty)
DATA    31:24   ``CODE``      event code of the oldest entry
DATA    23:0    ``ARG``       argument of the oldest entry
======  ======  ============  ===============================================================

A read of ``EVENT_DATA`` returns the oldest entry and removes it. It returns 0 and
removes nothing when the log is empty. Software reads ``EVENT_TIME`` first and then
``EVENT_DATA``.

Link registers (0x080 to 0x088)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ======  =================  ==========================================================
Reg     Bits    Field              Meaning
======  ======  =================  ==========================================================
LINK    1:0     ``STATE``          0 lost, 1 relocking, 2 locked
LINK    7:4     ``LAST_SEQ``       as ``CMD_STATUS.LAST_SEQ`` (a RELOCK does not change it)
LINK    15:8    ``VALID_FRAMES``   consecutive valid back frames, saturating at 255
PUSH    23:0    ``ARG``            command argument
PUSH    27:24   ``OPCODE``         command opcode (`Command frames`_)
STATUS  2:0     ``LEVEL``          commands in the queue, 0 to 4
STATUS  4       ``WAITING``        the head command waits for an idle slot
STATUS  5       ``LAST_DONE``      the last finished host command was acknowledged
STATUS  6       ``LAST_FAILED``    the last finished host command ran out of retries
STATUS  11:8    ``LAST_SEQ``       sequence number of the last finished host command
======  ======  =================  ==========================================================

``VALID_FRAMES`` counts every valid back frame of any kind. A back frame with a CRC
error or a Manchester violation sets it to 0, and so does a missing frame, which is
the slot tick that makes 8 slot ticks without a valid frame. The count is 0 after any
reset, and it does not take part in the lock rules.

Scrubber (0x08C, 0x090)
~~~~~~~~~~~~~~~~~~~~~~~

======  ======  ================  ===========================================================
Reg     Bits    Field             Meaning
======  ======  ================  ===========================================================
CTRL    0       ``ENABLE``        enables the SRAM scrubber
CTRL    31:16   ``INTERVAL``      idle cycles before each scrub read
STATUS  15:0    ``CORRECTED``     words found with a single-bit error, saturating
STATUS  31:16   ``SWEEPS``        completed sweeps over both RAMs, wrapping
======  ======  ================  ===========================================================

The scrubber reads coefficient words 0 to 1,663 (the fitted paths included) and then
history words 0 to 1,023. It waits ``INTERVAL`` cycles before each read, and the read
is granted in a cycle that the MAC leaves free. A word takes ``INTERVAL`` + 5 cycles
when the MAC leaves the RAM free. A word with a single-bit error is written back
corrected and logged (``ScrubCorrected``). A double-bit error in a filter word or a
history word raises the RAM fault and logs one ``FaultRamDed``, as a double-bit error
found by any other read does, so each read that finds one gives exactly one record. A
double-bit error in a fitted-path word gives no ``FaultRamDed``. The filterbank marks
the word bad and logs ``AcPathError`` instead (`Fitted feedback paths`_). A sweep
covers 2,688 words.

Acoustic path registers (0x0D0 to 0x0E8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  ==================  ======  ===============================================
Register       Bits   Field               Access  Function
=============  =====  ==================  ======  ===============================================
AC_CTRL        0      ``RCV_MUTE``        RW      mutes the receiver while 1
AC_CTRL        1      ``AFC_FREEZE``      RW      stops the adaptation of both cancellers while 1
AC_CTRL        2      ``AFC_RESTART``     WO      write 1: both cancellers load their fitted
                                                  paths again, reads 0
AC_VOLUME      15:0   ``VOLUME``          RW      receiver volume, Q1.15, values above 32,768
                                                  act as 32,768 (unity)
AC_STATUS      0      ``RCV_ENABLED``     RO      the value of ``rcv_en_o``
AC_STATUS      1      ``RCV_MUTED``       RO      ``ac.enable`` is 1 in the compute-side map and
                                                  the receiver is muted for any cause
AC_STATUS      2      ``RAMPING``         RO      the applied volume is below its target
AC_STATUS      3      ``LIMITING``        RO      the limiter gain is below unity
AC_STATUS      5:4    ``PATH_VALID``      RO      bit 4 + m: fitted path of microphone m holds
                                                  no word marked bad
AC_STATUS      7:6    ``ADAPTING``        RO      bit 6 + m: the canceller of microphone m adapts
AC_STATUS      8      ``ALIGN_INIT``      RO      the alignment RAM is being cleared
AC_FAULT       0      ``MPO``             W1C     an interpolated sample exceeded the MPO
AC_FAULT       1      ``OVERLOAD``        W1C     a modulator overload came within
                                                  ``ovl_window`` samples of the one before
AC_FAULT       2      ``ALIGN_RAM``       W1C     double-bit error in the alignment RAM
AC_FAULT       3      ``PATH``            W1C     a canceller load needed a fitted path that is
                                                  not valid
AFC_TAP_ADDR   6:0    ``INDEX``           RW      canceller tap 64m + k (microphone m, tap k)
AFC_TAP_ADDR   31     ``AUTO_INCREMENT``  RW      adds 1 to ``INDEX`` after every
                                                  ``AFC_TAP_DATA`` read, 127 wraps to 0
AFC_TAP_DATA   31:0   ``TAP``             RO      the present tap at ``INDEX``, signed Q1.23,
                                                  sign-extended to 32 bits
AC_COUNTS      15:0   ``OVERLOADS``       RO      modulator overloads, saturating at 65,535
AC_COUNTS      31:16  ``GUARD_RESETS``    RO      canceller guard resets, saturating at 65,535
=============  =====  ==================  ======  ===============================================

Every acoustic register reads and writes in the usual one or two access cycles, also
while ``RUN`` is 1 and during the soft reset. ``AC_CTRL`` and ``AC_VOLUME`` act from
the cycle after the write. A write of 1 to ``AFC_RESTART`` is a request to the
cancellers, and each one loads its fitted path at its next sample
(:doc:`units/canceller`). A write of 0 there does nothing.

An ``AC_FAULT`` bit is set at the end of the cycle in which its unit raises the fault,
also when the event log is full and the fault record is dropped, and it is cleared only by
writing 1 to it. ``AC_COUNTS`` counts every overload and every guard reset, including
those whose events are dropped, and is cleared only by the block reset.

``AFC_TAP_DATA`` gives a snapshot of one tap, taken in the first access cycle of the
read. A read with ``AUTO_INCREMENT`` set steps ``INDEX`` at the end of that cycle, so
128 reads from ``INDEX`` 0 return tap 0 to 63 of the front canceller and then tap 0 to 63
of the rear one. The taps can be read while the cancellers adapt, and the snapshots of two reads
then come from different samples.

Impedance (0x100 + 4e)
~~~~~~~~~~~~~~~~~~~~~~

``IMPEDANCE[e]`` holds the last report for electrode e: bits 9:0 the impedance in
units of 100 ohm, bit 10 compliance ok and bit 11 valid (a report has been received
since the block reset).

Map banks (0x200, 0x400)
~~~~~~~~~~~~~~~~~~~~~~~~

``MAP_STAGING[i]`` at 0x200 + 4i reads and writes word i of the staging bank, the bank
that is not in use. ``MAP_ACTIVE[i]`` at 0x400 + 4i reads word i of the bank used by
the compute side. Before the first swap ``MAP_ACTIVE`` reads the other bank, which is
all zero after the block reset.

The map image
-------------

A map is 128 words of 32 bits. Word 127 holds the CRC-32 of words 0 to 126. Fields are
unsigned unless marked signed. Log-domain values are in log2 units with 12 fraction
bits (4,096 = 1.0 = 6.02 dB). Bits that are not listed are reserved. They are covered by
the CRC, ignored by the datapath, and should be written as 0.

Global words
~~~~~~~~~~~~

========  =====  =====================  ===================================  =======================
Word      Bits   Field                  Unit                                 Range
========  =====  =====================  ===================================  =======================
0         0      ``strategy``           0 CIS, 1 n-of-m                      0, 1
0         5:1    ``n_select``           pulses per frame (n)                 1 to m for n-of-m
0         11:6   ``frame_slots``        slots per frame (F)                  6 to 48, at least P
0         13:12  ``input_src``          0 mic, 1 aux, 2 mix, 3 as 0          0 to 3
0         15:14  ``bf_mode``            0 omni, 1 fixed, 2 adaptive, 3 as 0  0 to 3
0         23:16  ``phase_width``        chips (0.326 us)                     2 w + g + 8 at most 128
0         31:24  ``phase_gap``          chips                                see ``phase_width``
1         15:0   ``agg_rate_limit``     pulses per second                    any
1         23:16  ``min_interval``       slots                                any
2         17:0   ``agc_threshold``      log2, signed Q6.12                   any
2         25:18  ``agc_slope``          Q0.8                                 0 to 255
2         26     ``agc_link``           AGC linking on (`Linked AGC`_)       0, 1
3         4:0    ``agc_fast_attack``    shift (coefficient 2^-k)             0 to 31
3         12:8   ``agc_fast_release``   shift                                0 to 31
3         20:16  ``agc_slow_attack``    shift                                0 to 31
3         28:24  ``agc_slow_release``   shift                                0 to 31
4         15:0   ``env_alpha``          Q0.16 smoother coefficient           0 to 65,535
4         23:16  ``mix_aux_weight``     Q0.8 weight of aux in mix            0 to 255
5         15:0   ``nr_knee``            log2, Q4.12                          any
5         31:16  ``nr_rise``            log2 per frame, Q4.12                any
6         15:0   ``nr_floor``           log2, Q4.12 (attenuation)            any
6         24:16  ``nr_slope``           dB per dB, Q1.8                      0 to 256
7         15:0   ``nr_slew_up``         log2 per frame, Q4.12                any
7         31:16  ``nr_slew_down``       log2 per frame, Q4.12                any
8         17:0   ``win_base``           log2, signed Q6.12                   any
9         15:0   ``win_width``          log2, Q4.12                          8,192 to 65,535
9         31:16  ``win_recip``          round(2^28 / win_width)              rule 12
10        15:0   ``mic_stuck_clocks``   PDM clock periods                    any (0 is off)
10        31:16  ``mic_sat_level``      128 sample LSBs (2^-16 full scale)   any (0 is off)
11        15:0   ``mic_sat_count``      slots                                any (0 is off)
11        23:16  ``mic_mismatch``       1/16 log2 (0.38 dB)                  any (0 is off)
12        15:0   ``mic_mismatch_hold``  slots                                any
12        31:16  ``mic_recovery_hold``  slots                                any
13        7:0    ``bf_mu``              NLMS step, Q0.8                      any
13        23:8   ``bf_tap_bound``       Q1.15 tap magnitude                  any (0 is off)
14        15:0   ``bf_div_margin``      log2, Q4.12                          any
14        31:16  ``bf_div_hold``        samples in a row                     any (0 is off)
15        7:0    ``bt_timeout``         link loss timeout, slot ticks        1 to 36, else 36
15        15:8   ``cmd_timeout``        slots from transmission              32 to 255, rule 18
15        19:16  ``cmd_retries``        retries after the first              0 to 15
16 to 19  31:0   ``bf_fir[0..7]``       signed Q1.15, tap t in word          any
                                        16 + t/2, bits 16(t mod 2) + 15:0
20        15:0   ``imp_low``            100 ohm                              any
20        31:16  ``imp_high``           100 ohm                              any
127       31:0   CRC-32                 see `Map CRC`_
========  =====  =====================  ===================================  =======================

The exact use of the audio fields (AGC, microphone monitor and beamformer) is given in
:doc:`units/audio`, and that of the envelope, noise-reduction and window fields in
:doc:`units/frame`.

In adaptive mode the beamformer's divergence guard clears the NLMS taps and logs
``BfReset`` when a tap exceeds ``bf_tap_bound`` or when the output power has stayed
above the forward-cardioid power by ``bf_div_margin`` for ``bf_div_hold`` samples in a
row. A guard reset also restarts the output power estimate from the forward-cardioid
estimate, and so does every sample outside adaptive mode. One divergence therefore logs
exactly one ``BfReset``, and the filter then adapts from cleared taps. A second
``BfReset`` comes only when the restarted filter diverges again, at the earliest
``bf_div_hold`` samples later.

Channel and electrode words
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word 32 + c describes channel c (0 to 23). Words 56 + e and 80 + e describe electrode e
(0 to 23).

========  ======  ================  ==================================  =====================
Word      Bits    Field             Unit                                Range
========  ======  ================  ==================================  =====================
32 + c    4:0     ``electrode``     electrode index                     0 to 23, distinct
32 + c    5       ``enable``        channel enabled                     0, 1
32 + c    7:6     ``div_code``      rate divider D = 1 << div_code      1, 2, 4, 8
32 + c    10:8    ``div_phase``     frame phase p of the divider        0 to D - 1
32 + c    15:11   ``order``         position in the stimulation order   0 to m - 1, distinct
32 + c    31:16   ``gain_offset``   log2, signed Q4.12                  any
56 + e    7:0     ``t_level``       clinical steps (T)                  0 to C
56 + e    15:8    ``c_level``       clinical steps (C)                  T to 255
56 + e    31:16   ``rate_limit``    pulses per second on the electrode  any
80 + e    23:0    ``charge_limit``  current code x chips                rule 17
80 + e    24      ``enable``        electrode enabled                   0, 1
========  ======  ================  ==================================  =====================

The loudness growth table has 33 points of 16 bits. Point p is at word 104 + p/2, bits
16(p mod 2) + 15:0 (words 104 to 120, and the upper half of word 120 is reserved). A
point is unsigned Q1.15 with 32,768 = 1.0.

A channel with divider D and phase p is a candidate in list k when ``k mod D == p``.
The list number k is the value that ``FRAME_COUNT`` takes at the compute tick that
starts the pass (the count after that tick). A ``div_phase`` of D or more does not
match, and the checker rejects it.

The current code of a level comes from a constant table of 15-bit values in units of
0.1 uA, geometric from 10 uA at level 0 to 1,750 uA at level 255. The code of level l
is floor(100 x 175^(l/255) + 0.5), so level 0 has code 100 and level 255 code 17,500.
The charge per phase of a pulse is its current code times ``phase_width``, and
``charge_limit`` is in the same unit (0.1 uA x 0.326 us, 32.6 fC). For example, level
120 (code 1,136) with a phase width of 25 chips needs a limit of at least 28,400.

Acoustic words
~~~~~~~~~~~~~~

The acoustic path uses words 21 to 28 and 121 to 124. Words 29 to 31, 125 and 126 stay
reserved. With ``ac.enable`` at 0 every other acoustic field is ignored, the checker
applies none of rules 20 to 23, and the block behaves exactly as it does without an
acoustic path. Maps written before the acoustic path have zeros in these words and
therefore keep it off. Band b is 0 to 3, from the lowest band up.

=========  ======  ============================  ====================================  ====================
Word       Bits    Field                         Unit                                  Range
=========  ======  ============================  ====================================  ====================
21         0       ``ac.enable``                 acoustic path on                      0, 1
21         1       ``ac.afc_adapt``              cancellers adapt (0: they keep the    0, 1
                                                 fitted paths)
21         6:2     ``ac.shift_hz``               frequency shift, Hz                   0 to 20
21         11:8    ``ac.xover[0]``               crossover code, low                   rule 23
21         15:12   ``ac.xover[1]``               crossover code, middle                rule 23
21         19:16   ``ac.xover[2]``               crossover code, high                  rule 23
21         25:20   ``ac.afc_bulk``               canceller bulk delay, samples         1 to 63, rule 22
21         30:26   ``ac.lim_release``            limiter release shift (2^-k)          0 to 31
22         7:0     ``ac.align_delay``            alignment delay, samples              0 to 240, rule 22
22         15:8    ``ac.afc_mu``                 canceller step, Q0.8                  0 to 255
22         31:16   ``ac.mpo``                    MPO, 2^-16 of full scale              1 to 46,341, rule 20
23         15:0    ``ac.afc_tap_bound``          guard bound on the distance of a tap  any (0 is off)
                                                 from its fitted value, Q1.15
23         31:16   ``ac.afc_guard_margin``       guard power margin, log2 Q4.12        any
24         15:0    ``ac.afc_guard_hold``         guard power rule, samples in a row    any (0 is off)
24         31:16   ``ac.ovl_window``             overload fault window, samples        any (0 counts as 1)
25 + b     15:0    ``ac.band[b].gain``           band gain, log2, signed Q4.12         at most 27,213,
                                                                                       rule 21
25 + b     31:16   ``ac.band[b].threshold``      compressor threshold, log2, signed    any
                                                 Q4.12, relative to full scale
121 + b    7:0     ``ac.band[b].slope``          fraction of the excess removed, Q0.8  0 to 255
                                                 (128 = 2:1)
121 + b    12:8    ``ac.band[b].attack_shift``   detector attack shift (2^-k)          0 to 31
121 + b    20:16   ``ac.band[b].release_shift``  detector release shift (2^-k)         0 to 31
=========  ======  ============================  ====================================  ====================

The crossover codes select from a fixed table of 16 frequencies:

====  ====  ====  ====  ====  ====  ====  ====  =====  =====  =====  =====  =====  =====  =====  =====
0     1     2     3     4     5     6     7     8      9      10     11     12     13     14     15
====  ====  ====  ====  ====  ====  ====  ====  =====  =====  =====  =====  =====  =====  =====  =====
200   250   315   400   500   630   800   1000  1250   1600   2000   2500   3150   4000   5000   6300
====  ====  ====  ====  ====  ====  ====  ====  =====  =====  =====  =====  =====  =====  =====  =====

The values are in Hz. Each crossover is a fourth-order Linkwitz-Riley pair, and the
four bands at equal gain sum to an all-pass. For example, word 21 = 0x001C_8403 turns
the path on with adaptation, no frequency shift, crossovers at 500, 1,250 and 3,150 Hz
(codes 4, 8 and 12 are 0x4, 0x8, 0xC) and a bulk delay of 1 sample. The MPO of a 24-bit
sample is ``ac.mpo`` << 7, so the ceiling of 46,341 is 1/sqrt(2) of full scale
(-3.01 dBFS), and 27,213 is a gain of 40 dB. ``ac.shift_hz``, ``ac.lim_release``, the
compressor fields and the guard fields are used as :doc:`units/acoustic` and
:doc:`units/canceller` give. The checker does not bound ``ac.shift_hz``, and a value
above 20 is taken as :doc:`units/acoustic` describes.

Map CRC
~~~~~~~

Word 127 holds the standard reflected CRC-32 (polynomial 0x04C11DB7, reflected, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF) of words 0 to 126, each taken as four
little-endian bytes. This is the value of Python's ``zlib.crc32`` over the 508 bytes of
the words in order. For example, words 0 to 126 all zero give the CRC 0x0FBB6D54, and
the same words with word 0 set to 0x12345678 give 0x5CC2771E.

Checker rules
~~~~~~~~~~~~~

A commit runs the checker over the staging bank. The map is accepted only when all
rules below hold. Here m is the number of enabled channels, P the pulses per frame (n
for n-of-m and m for CIS), F is ``frame_slots`` and, for a channel, D its divider and
e its electrode. Rules about a channel apply to enabled channels, and rules about an
electrode apply to electrodes whose ``enable`` bit is set.

====  ====  ==================  ================================================================
Pri   Code  Reason              Rule that fails
====  ====  ==================  ================================================================
1     1     ``RejCrc``          word 127 differs from the CRC-32 of words 0 to 126
2     2     ``RejChanCount``    m is below 4 or above 24
3     3     ``RejElectrode``    a channel's electrode is 24 or more, is not enabled, or is used
                                by an earlier enabled channel
4     4     ``RejNRange``       n-of-m with n = 0 or n > m
5     5     ``RejOrder``        a channel's order is m or more, or equals an earlier channel's
6     16    ``RejDivPhase``     a channel's ``div_phase`` is D or more
7     8     ``RejFrameLen``     F below 6, above 48 or below P
8     9     ``RejPulseWidth``   2 x ``phase_width`` + ``phase_gap`` + 8 exceeds 128
9     10    ``RejElecRate``     ``rate_limit`` of e x F x D is below 24,000
10    11    ``RejInterval``     CIS with F x D below ``min_interval``, or n-of-m with
                                F x D + 1 below ``min_interval`` + P
11    12    ``RejAggRate``      n-of-m with P x 24,000 above ``agg_rate_limit`` x F, or CIS
                                with the sum over channels of 192,000 / D above
                                ``agg_rate_limit`` x F x 8
12    13    ``RejWindow``       ``win_width`` below 8,192, or ``win_width`` x ``win_recip``
                                differs from 2^28 by more than ``win_width``
13    14    ``RejNrSlope``      ``nr_slope`` above 256 (1.0 dB per dB)
14    15    ``RejLoudTable``    a point above 32,768, or a point below the one before it
15    6     ``RejTAboveC``      an electrode with T above C
16    7     ``RejSlope``        an electrode with (C - T) x S x 2,048 above
                                ``win_width`` x 16 x 3,083, S the largest step between two
                                neighbouring table points
17    18    ``RejChargeFloor``  an electrode of an enabled channel with ``charge_limit`` below
                                100 x ``phase_width``, the charge of level 0
18    19    ``RejCmdTimeout``   ``cmd_timeout`` below 32
19    20    ``RejCommitSlot``   a timed commit whose slot is out of range, or without a valid
                                shared count (`Timed commit`_)
20    21    ``RejAcMpo``        ``ac.mpo`` is 0 or above 46,341
21    22    ``RejAcGain``       a band's ``gain`` is above 27,213 (compared as signed)
22    23    ``RejAcDelay``      ``ac.afc_bulk`` is 0, or ``ac.align_delay`` is above 240
23    24    ``RejAcXover``      the crossover codes are not in strictly rising order
                                (``xover[0]`` < ``xover[1]`` < ``xover[2]``)
====  ====  ==================  ================================================================

Rules 20 to 23 apply only when ``ac.enable`` is 1. A map with ``ac.enable`` at 0 passes
them whatever its acoustic words hold.

When several rules fail, ``LAST_REASON`` gives the one with the highest priority (the
smallest number in the first column) and ``REASON_INDEX`` the first item at which that
rule failed: the channel for rules 3, 5, 6, 9 and 10, the table point for rule 14, the
electrode for rules 15, 16 and 17, the band for rule 21, and 0 for the global rules.
For example, a map with ``ac.enable`` = 1, band 2 at a gain of 27,214 and band 3 at
30,000 is rejected with reason 22 and index 2, unless a rule of a higher priority fails.
A timed commit whose slot is out of range is reported with reason 20 even when one of
rules 20 to 23 fails as well. The rates are
compared by multiplication, so the rules are exact. In rule 11, 192,000 / D is an
integer for every divider.

Rule 16 bounds the loudness slope at 16 clinical steps per dB. The steepest level slope
is (C - T) times the steepest table segment over the window width. A table segment is
1/32 of the window, so with S in Q1.15 and ``win_width`` in Q4.12 the slope in steps
per dB is (C - T) x S x 4 / (``win_width`` x 6.0206). The checker uses 3,083 / 512 =
6.0215 for 20 log10(2), which is just above the true value, so a map exactly at the
bound passes.

For every electrode the checker also derives the charge-limited level, the highest
level whose current code times ``phase_width`` is at most ``charge_limit`` (0 when no
level qualifies). It is found by an eight-step binary search of the current table and
is kept beside the bank. Rule 17 makes sure that level 0 fits on every electrode that a
channel uses, so no pulse of an accepted map can fail the charge check at its lowest
level. For example, with a phase width of 25 chips the limit must be at least 2,500. An
electrode that no enabled channel uses may have a lower limit, and its charge-limited
level is then 0.

Rule 18 keeps the command timeout longer than the slowest acknowledgement, which can
take 31 slots (`Command frames`_).

Reason code 17 (``RejBusy``) is not a checker rule. It is reported for a commit that
arrives while a check runs or a swap is pending (`Requests that meet`_).

Map commit and swap
-------------------

The host writes the staging bank through ``MAP_STAGING`` and then writes ``0x434D4954``
to ``MAP_COMMIT``. The checker runs (``CHECK_BUSY`` reads 1) and ends by setting
``IRQ_STATUS.MAP_DONE`` and logging ``MapAccepted`` or ``MapRejected``. The check
takes the same time for every map: its verdict comes in the 649th cycle after the cycle
in which the ``MAP_COMMIT`` write completes (``pready_o`` high). A rejected map changes
nothing else. An accepted map makes the swap pending from the next cycle, so the swap
takes the first compute tick that comes 650 or more cycles after the write:

1. At the next compute tick the compute side switches to the new bank. Units that work
   on list k read the new map from the cycle after that tick. The old bank now only
   serves the playout side. ``SwapCompute`` is logged.
2. At the playout boundary of that list, the next slot tick, the playout side switches
   as well, ``SwapPlayout`` is logged and the swap is no longer pending. The old bank
   becomes the staging bank and keeps the old map.

The list that is playing while the compute side switches was computed with the old map
and plays out under it, so each playing frame is F slots of a single map. The playout
side switches on the clock edge that ends the boundary cycle. The first entry of the
new list leaves the scheduler in that cycle and is checked there against the compute
side, which already holds the new map, and the framer checks it from the next cycle on
against the new playout side. A swap that raises a C level or enables an electrode
therefore applies from the first pulse of the new list.
With no map, the first accepted commit switches both sides at the next compute tick.
Both switches are logged, ``SwapCompute`` and ``SwapPlayout`` with the same new bank,
and both are offered to the log in the cycle after that tick.

Both banks in use are read continuously by a CRC-32 sweep. A sweep that does not match
word 127 raises the map CRC fault. The sweep starts only once a map is in use.

The sweep reads one word a cycle and restarts at every bank switch and at every write to
``FAULT_CLEAR`` with a bit set. Take r as the cycle of the restart, which is the
compute tick or playout boundary of the switch, or the access cycle of the write. The
sweep counts as clean for release (`Mute and release`_) from cycle r + 132 when both
sides use the same bank, and from r + 262 when they use different banks, provided that
no word mismatches. From cycle r + 1 until then it does not count as clean, so
``STATUS.RELEASE_ARMED`` reads 0.

Audio inputs
------------

PDM microphones
~~~~~~~~~~~~~~~

Both microphones share ``pdm_data_i`` and are clocked by ``pdm_clk_o``. One PDM clock
period is 20 system cycles, and the PDM clock is aligned to the slot. ``pdm_clk_o`` is
a register output that is high in the cycles whose slot phase modulo 20 is 1 to 10 and
low in the cycles 11 to 19 and 0. The microphones share the line by clock phase.

==========  ======================================  ======================================
Microphone  Drives the line while ``pdm_clk_o`` is  Value taken from ``pdm_data_i``
==========  ======================================  ======================================
Front       high                                    at the ``clk_i`` edge that ends phase 9
                                                    (mod 20), one cycle before
                                                    ``pdm_clk_o`` falls
Rear        low                                     at the ``clk_i`` edge that ends phase
                                                    19 (mod 20), one cycle before
                                                    ``pdm_clk_o`` rises
==========  ======================================  ======================================

Each microphone must therefore have valid data on the line no later than nine system
cycles (146 ns) after the ``pdm_clk_o`` edge that starts its half period, and keep it
until the edge that ends it. The line passes a two-stage synchronizer, and the front end
accounts for its delay by reading the synchronizer output two cycles after the strobe.
A level that changes within one system cycle of a sampling edge may be taken at either
value. Each microphone is decimated by 128 to 24 kHz, and the decimated samples are
aligned to the slot (`Timebase`_).

I2S input
~~~~~~~~~

The codec is the I2S master and drives ``i2s_sck_i``, ``i2s_ws_i`` and ``i2s_sd_i``.
The block oversamples all three on ``clk_i`` through synchronizers and detects the
rising edges of SCK. The format is standard I2S: ``i2s_ws_i`` low marks the left slot,
each slot has 32 bit clocks, data changes on the falling SCK edge and is taken on the
rising edge, and the MSB follows the WS transition by one bit clock. The block uses the
left slot and takes its first 24 bits whole as a signed sample. The codec runs at
24 kHz frames (SCK at 1.536 MHz, 40 system cycles per bit), frequency-locked to the block's clock source. Every SCK level must
last at least four system cycles.

The codec need not be locked to the slot. A follower's slots follow the leader's
crystal (`Binaural link`_), so a codec on the follower's own crystal runs up to
200 ppm off the sample tick, and the I2S path accepts a codec within 300 ppm of it. The
samples are written into a 64-entry buffer and read at phase 424 of every slot,
together with the microphone samples (`Timebase`_), through a fractional resampler.
The resampler interpolates with a 32-tap windowed sinc at a read position that moves
by a ratio near one, and the ratio is steered by the buffer fill so that the fill
settles at 32 samples. For a codec within 300 ppm the fill never leaves 17 to 46
samples once settled, so no sample is repeated or dropped. For a full-scale tone up to
8 kHz the resampled output stays within -70 dB of the tone (the RMS difference from
ideal band-limited resampling of the same input). The buffer adds 32 samples (1.33 ms)
of delay to the auxiliary input.

After the reset, or when the codec starts, the auxiliary sample stays 0 until 48
words have arrived. The first read after that starts the resampler and still delivers
0. The next read delivers the first resampled sample, which is the word 32 places
behind the word count at the start, unchanged. The count is normally 48, so that is
the 17th word after the start, and the words before it enter the output only through
the interpolation kernel. The sample returns to 0 once the codec has sent nothing for
three sample periods (7,680 cycles). A fill that leaves the window all the same,
because the codec is outside the range or jumped, makes the resampler repeat or drop
a sample:

=========================  ===========================  ====================
Fill at a read             Effect                       ``I2sSlip`` argument
=========================  ===========================  ====================
below 17 samples           a sample is repeated         0
above 46 samples           a sample is dropped          1
=========================  ===========================  ====================

A codec within the range that stops raises no ``I2sSlip``. The exact arithmetic, from
the cycle in which a word is written to the rounding of the output, is given in
:doc:`units/audio`.

Resolution
~~~~~~~~~~

The microphone and I2S samples are 24 bits wide with full scale at +/-2^23. The
decimators round once, at their output, and the I2S word is taken without rounding.

The filterbank results keep 2 fraction bits below the unit of the envelope, and the
envelope stage takes them off after the log2 (:doc:`units/frame`), so a full-scale tone
at a band centre gives an envelope of 23.0 as before and no map field changes meaning.

For tones and speech-shaped noise over a 70 dB input range, every envelope lies within
0.5 dB of the double-precision model of the chain, and every current level on the link
lies within one clinical step of the level that model gives. The model starts from the
same PDM bits and computes the decimators, the tree, the filters, the log2 and the
smoother in double precision. The accuracy tests of ``make test-top`` score every
channel, not only the one at the tone, while every output in the smoother's memory is
at least 38 (an envelope of 5.25, about 107 dB below a full-scale tone at the band
centre). With the 24-bit samples they measured:

======================  =========  ===============  ======  ==============
Test                    Envelopes  Worst envelope   Levels  Worst level
======================  =========  ===============  ======  ==============
``accuracy_tone_6k``    1,595      0.015 dB         929     0.50 steps
``accuracy_tone_12k``   1,686      0.015 dB         929     0.50 steps
``accuracy_tone_24k``   1,639      0.015 dB         929     0.50 steps
``accuracy_noise``      1,738      0.021 dB         929     0.50 steps
``accuracy_bound_low``  329        0.018 dB         529     0.53 steps
``accuracy_resolved``   2,352      0.002 dB         1,529   0.50 steps
======================  =========  ===============  ======  ==============

A level is an integer and the model's level is not, so half a step of every level error
is the level's own rounding.

Timebase
--------

All timing is counted in slot phases 0 to 2,559 of ``clk_i`` (one slot, one 24 kHz
sample). The PDM clock is an enable of the timebase, so the decimation is aligned to the
slot as well. The last PDM bit of each 24 kHz sample is taken at a fixed phase L = 259,
as late in the slot as the compute budget allows, and the list computed from that sample
starts playing at phase 8 of the next slot. The table gives the fixed points of a slot.

=====  ===================================================================================
Phase  Event
=====  ===================================================================================
0      slot tick, the scheduler presents the slot's content to the framer, playout
       boundary when due
8      forward frame of the slot starts (first chip on ``link_tx_o`` from phase 9)
249    last front PDM bit of the slot's sample taken from ``pdm_data_i``
259    last rear PDM bit of the slot's sample taken from ``pdm_data_i`` (L)
424    decimated front and rear samples and the I2S sample delivered
600    compute tick when due
=====  ===================================================================================

The first cycle after the block reset is phase 0 of slot 0. The first decimated samples
arrive at phase 424 of slot 0, from the PDM bits taken since the reset, and one sample
follows at phase 424 of every slot. The first compute tick falls at phase 600 of slot 0.
The compute tick then comes every F slots, with F read from the compute-side map in the
cycle after the tick (six slots with no map).

The pass of compute tick k starts from the sample delivered at phase 424 of the same
slot, which is already in the history RAM of all three streams. The playout boundary of
list k is the first slot tick after compute tick k, and the first frame of list k starts
at phase 8 of that slot. The list must be complete before that slot tick
(`Scheduling and pulse checks`_). The time from the last PDM bit of a list's newest sample
to the start of the list's first frame is

    D = 2,560 - 259 + 8 = 2,309 cycles (37.6 us),

counted from the clock edge that ends phase 259 to the clock edge that ends phase 8 of
the next slot. D must not exceed 2,400 cycles.

A binaural follower lengthens or shortens some slots, which changes the slot length
but none of the phases above (`Slot length`_).

``TIMESTAMP`` and ``FRAME_COUNT`` increment on the clock edge that ends the slot tick or
compute tick. Both run on through a soft datapath reset, and so do the compute ticks and
playout boundaries.

Forward link
------------

Chip timing
~~~~~~~~~~~

The forward link runs at 1.536 Mbit/s Manchester, 3.072 Mchip/s, so a chip lasts 20
cycles and a slot holds 128 chips. The frame of slot s starts at phase 8 of slot s.
Chip j (0 to 127) of the frame is driven on ``link_tx_o`` from phase 9 + 20j to phase
28 + 20j, and the last chip stays on the line until phase 8 of the next slot, so the
frames follow one another without a gap. After a reset the line is low until the first
frame, which starts at phase 8 of the first slot after the reset. Each frame starts 9
cycles after its slot tick, well within one link bit (40 cycles).

Frame format
~~~~~~~~~~~~

A frame is 64 bit times, sent MSB first:

===========  =====  ==========================================================================
Field        Bits   Coding
===========  =====  ==========================================================================
Sync         8      16 raw chips 1110 0011 0101 0101 (0xE355), sent as they are
Type         4      ``{first_slot, 0, kind[1:0]}``, Manchester
Body         36     by kind, Manchester
CRC-16       16     over type and body (40 bits), Manchester
===========  =====  ==========================================================================

Manchester coding sends bit 1 as chips 1 then 0 and bit 0 as chips 0 then 1. Data chips
never hold three equal chips in a row, so the runs 111 and 000 in the sync pattern are
Manchester violations and the sync pattern cannot occur within the data.

``first_slot`` is 1 in the slot of every playout boundary, also when that frame plays
idle, and 0 in the others. The kinds are:

====  ========  ================================================================================
Kind  Name      Sent
====  ========  ================================================================================
0     IDLE      in a slot without a pulse or command, body all zero
1     STIM      for a pulse that passed all checks
2     CMD       for a command of the supervisor, only in a slot without a pulse
3     (none)    never sent
====  ========  ================================================================================

STIM body, MSB first:

=====  ===============  ========================================================
Bits   Field            Meaning
=====  ===============  ========================================================
35:31  ``electrode``    electrode 0 to 23
30:23  ``level``        clinical step 0 to 255
22:15  ``phase_width``  chips, from the playing map
14:7   ``phase_gap``    chips, from the playing map
6      ``polarity``     0, cathodic phase first (the only value in this version)
5:0    reserved         0
=====  ===============  ========================================================

CMD body, MSB first:

=====  ==========  ============================================
Bits   Field       Meaning
=====  ==========  ============================================
35:32  ``seq``     command sequence number
31:28  ``opcode``  0 NOP, 1 RELOCK, 2 STATUS_POLL, 3 MEAS_SETUP
27:4   ``arg``     argument
3:0    reserved    0
=====  ==========  ============================================

Opcodes 4 to 15 are not defined in this version, and ``CMD_PUSH`` refuses them with
an error response, as it does ``NOP`` and ``RELOCK``. The supervisor's own RELOCK frame
carries ``arg`` 0.

The CRC-16 has polynomial 0x1021 and initial value 0xFFFF, takes the 40 bits of type
and body MSB first, and has no reflection and no final XOR (the CRC-16/CCITT-FALSE
parameters, whose check value over the ASCII string "123456789" is 0x29B1). The CRC is
sent MSB first.

A STIM frame for slot s drives the pulse after the frame ends. Both phases, the gap and
8 guard chips must fit in 128 chips, which is checker rule 8, so a pulse always ends
before the next frame ends and pulses do not overlap.

Example frame
~~~~~~~~~~~~~

Take a STIM frame in the first slot of a frame, for electrode 5 at level 120 with a
phase width of 25 chips and a gap of 8 chips. The type nibble is 1001 (``first_slot``
= 1, kind 1). The body is 00101 01111000 00011001 00001000 0 000000, which is
0x2BC0C8400. Type and body together are the 40 bits 0x92BC0C8400, and their CRC-16 is
0x6FDB. The 56 data bits are therefore 0x92BC0C84006FDB, and the 128 chips on the link
are, in groups of 16::

    1110001101010101 1001011001011001 1001101010100101 0101010110100101
    1001010101100101 0101010101010101 0110100110101010 1010011010011010

For reference, the CRC of an IDLE frame is 0x110C, or 0x33DC with ``first_slot`` set.

Back telemetry
--------------

The implant sends back frames back to back on ``bt_rx_i``, one every 250 us. A back
frame is 48 bit times at 192 kbit/s Manchester, so a chip lasts 160 cycles and a frame
96 chips (15,360 cycles). The receiver samples the synchronized line every 10 cycles,
16 samples per chip, and follows the chip edges, so the implant's clock need not be
locked to ours. The chip phase restarts at every edge of the median of the last three
samples, which comes one sample after an edge of the line and never follows a
one-sample glitch. A chip is 1 when more than four of the eight samples of its middle
half (samples 4 to 11 after the line edge) are 1, and 0 otherwise. A glitch of one
sample anywhere in a chip therefore changes neither the chip nor the phase. The frame
is:

===========  =====  ==========================================================================
Field        Bits   Coding
===========  =====  ==========================================================================
Sync         8      16 raw chips 1110 0011 0101 0101, as on the forward link
Kind         4      Manchester, MSB first
Seq          4      Manchester
Payload      16     Manchester
CRC-16       16     over kind, seq and payload (24 bits), same CRC as the forward link
===========  =====  ==========================================================================

====  ================  ====================================================================
Kind  Name              Payload
====  ================  ====================================================================
0     status            bit 0 is 1 when the implant is locked (see `States`_), others 0
                        (heartbeat)
1     ack               acknowledges the command numbered ``seq``, bits 3:0 echo its opcode
2     impedance report  bits 15:11 electrode, bit 10 compliance ok, bits 9:0 impedance in
                        100 ohm
3     relock ack        acknowledges the RELOCK numbered ``seq``
====  ================  ====================================================================

A back frame is valid when its sync was found, it has 40 Manchester-valid data bits
and its CRC matches. The receiver decides at the end of the middle half of the last
chip. Let c be the cycle in which the last chip starts on ``bt_rx_i`` (the edge in the
middle of the last bit) and d, from 0 to 9, the number of cycles from cycle c + 2 to the
next ``bt_sample_en`` (slot phase a multiple of 10). The frame's valid or error strobe
is then high in cycle c + 113 + d. The supervisor's state and its counts change at the
end of that cycle, and ``IMPEDANCE[e]``, ``ELEC_AUTO_DISABLE`` and
``IRQ_STATUS.IMP_REPORT`` at the end of the next. A Manchester violation gives the
error strobe at the decision point of the second chip of the bad pair. A frame with a
CRC error or a Manchester violation in its data logs ``BtCrcError``. Other kinds are
ignored but count as valid frames. For example, a status heartbeat with seq 0 and
payload 0x0001 has the CRC 0xDCBD.

The implant measures impedance and compliance on the regular stimulation pulses and
reports them without being asked. A report updates ``IMPEDANCE[e]`` and sets
``IRQ_STATUS.IMP_REPORT``. When ``CTRL.IMP_AUTO_DISABLE`` is 1 and the impedance is
below ``imp_low`` or above ``imp_high``, the electrode's bit in ``ELEC_AUTO_DISABLE`` is
set and ``ImpDisable`` is logged, provided a map is in use (the limits come from the
map) and the bit was not set already. A report for an electrode number of 24 or more is
ignored.

Link supervisor
---------------

States
~~~~~~

The supervisor keeps the link state shown in ``LINK_STATUS.STATE``.

===========  ===================================================================================
State        Behaviour
===========  ===================================================================================
lost         After any reset, when no valid back frame has arrived for the link loss timeout,
             or when a status frame says that the implant is not locked. The link-loss
             fault is active. RELOCK commands are sent in idle slots.
relocking    A relock ack with the sequence number of the last RELOCK has arrived. The
             supervisor counts consecutive valid back frames.
locked       Four consecutive valid back frames have followed the relock ack. The link-loss
             fault clears and host commands may go out.
===========  ===================================================================================

The state changes at the end of the cycle of the receiver's strobe that causes it
(`Back telemetry`_), or at the end of the slot tick at which a timeout runs out. With
the valid strobe of the fourth frame after the relock ack in cycle v, the link is locked
from cycle v + 1: ``LINK_STATUS.STATE`` reads locked, ``FAULT_STATUS.LINK_LOSS`` reads
0, ``STATUS.RELEASE_ARMED`` can read 1, and a list whose compute tick falls in cycle
v + 1 or later can be armed for release (`Mute and release`_).

The implant reports itself locked (status bit 0) while it receives valid forward
frames. A valid status frame with the locked bit 0 in the relocking or the locked state
means the implant has missed our frames, and it returns the supervisor to lost at once,
as a timeout would. In the lost state such a frame counts as a valid frame like any
other. Every other kind carries no locked bit.

The supervisor reads ``bt_timeout``, ``cmd_timeout`` and ``cmd_retries`` from the
playout-side map, the map of the list now playing, at every slot tick. A swap changes
them at the end of its boundary tick, which still uses the old map's values, and the
new values apply at once to a silence or a command timeout already being counted.

The link loss timeout is ``bt_timeout`` slot ticks, an unsigned count. Values 1 to 36
are used as they are, and 0, values above 36 and the absence of a map give 36, so the
timeout is at most 1.5 ms, and with the mute that follows within one slot a coil taken
off the head is muted within 2 ms. The supervisor counts the slot ticks since the cycle
of the last valid strobe of a back frame. The link is lost at the ``bt_timeout``-th of
them, unless a valid strobe falls in that same cycle, which restarts the count instead.
The loss therefore comes between ``bt_timeout`` - 1 slots plus one cycle and
``bt_timeout`` slots after the last valid frame. A back frame with a CRC error or a
Manchester violation in its data does not restart the count.

For example, with ``bt_timeout`` = 12 and the last valid strobe at phase 1,000 of slot
100, the link is lost at the slot tick of slot 112, 11 slots and 1,560 cycles later.

The implant sends a back frame every 6 slots, so a timeout below 7 slots loses the link
between two good frames and one below 12 loses it on a single bad frame. Maps should
use 12 to 36. The checker accepts the smaller values, because a short timeout can only
mute sooner, never later.

After any reset the supervisor stays quiet for 36 slots before it sends its first
RELOCK, so that replies the implant queued before the reset have arrived or been lost.
It counts the slot ticks from its first cycle out of reset, that cycle included, and
offers the first RELOCK at the 37th. After the block reset the first cycle is the slot
tick of slot 0, so the first RELOCK goes in slot 36. The soft reset ends in the cycle
in which ``CTRL.SOFT_RESET`` first reads 0 again. When that cycle falls inside slot su
(not at its slot tick), the first RELOCK goes in slot su + 37.
While the link is lost it sends a RELOCK frame in the next idle slot, with a new number,
and repeats it every 36 slots until a relock ack carrying the number of the last RELOCK
arrives while that RELOCK still waits for its answer. That ack moves the supervisor to
relocking. A relock ack with another number, or one that arrives in another state,
counts as a valid frame and is otherwise ignored. In the relocking state a CRC error, the
timeout or a status frame with the locked bit 0 returns to lost. The relock ack itself is not one of the four valid frames
that lead to the locked state.

Leaving the locked state for any cause, a soft reset included, raises the link-loss
fault, sets ``IRQ_STATUS.FAULT`` and ``LINK_CHANGE``, and logs one ``LinkLost``. At a
soft reset the record comes from the supervisor or from the control unit, as
`Soft datapath reset`_ gives. Reaching the locked state logs ``LinkLocked`` and sets
``LINK_CHANGE``. Stimulation resumes at a later playout boundary under the release rules
(`Mute and release`_), with a list computed after the lock. In the worst case a RELOCK
goes out just before the implant can hear it, and the next one follows 36 slots later
(1.5 ms). The relock ack can take up to 31 slots when the implant's reply queue is full,
the four back frames take 24 slots more, and the next compute tick and its playout
boundary at most 49 slots, so stimulation resumes within about 140 slots (5.8 ms) of
the link coming back, inside the 20 ms target.

Command frames
~~~~~~~~~~~~~~

The supervisor numbers each command frame with a 4-bit counter that starts at 0 after
reset and counts up by one for each new command, RELOCK included. A retry of a command
repeats its number. The implant executes a command whose number equals the last one it
executed only once, and acknowledges it again. RELOCK is exempt from this check and
clears the number the implant remembers, so after any reset of either side the first
host command cannot be taken for a repeat.

Host commands are written to ``CMD_PUSH`` and wait in a four-entry queue. The head of
the queue is sent only in the locked state, after the relock ack, and only in a slot
that carries no pulse. No host command goes out in the slot whose tick ends the locked
state, whatever the cause. That includes a status frame with the locked bit 0 whose
valid strobe falls in the cycle of the slot tick. The command stays in the queue and
goes out after the re-lock with a new number. While every slot carries a pulse (P equal
to F) the command
waits and ``CMD_STATUS.WAITING`` and ``STATUS.CMD_WAITING`` read 1. It goes out once a
slot is idle, for instance after the host sets ``HOST_MUTE``. RELOCK never waits,
because it is sent while the block is muted and every slot is idle.

A push whose access cycle is a enters the queue at the end of cycle a + 1, and
``CMD_STATUS.LEVEL`` counts it from cycle a + 2. A read in the next transfer therefore
sees it, and a push in the next transfer never finds the previous push still waiting
(error case 12). The head can go out from the first slot tick in cycle a + 2 or later.
When a command ends, the next one in the queue can go out from the first slot tick after
the cycle of the end. A command acknowledged in slot s is followed in slot s + 1 at the
earliest, and so is one that fails at the slot tick of slot s.

A command is done when an ack with its number and opcode echo arrives in the locked
state. An ack with another number or opcode is ignored. The timeout counts slot ticks,
and the slot in which the frame was sent is the first of the ``cmd_timeout`` slots. A
command sent in slot s therefore times out at the slot tick of slot s + ``cmd_timeout``,
unless the valid strobe of its ack falls in that cycle or earlier. At that tick the
command is sent again with the same number if it has had fewer than ``cmd_retries``
retries, in the first slot without a pulse from slot s + ``cmd_timeout`` + 1 on, and
its timeout then counts from that slot. Otherwise it fails at that tick. An ack that
arrives after the timeout still completes the command. The retry is taken at its slot
tick, so when the ack's valid strobe falls in that cycle or later, the retry frame
still goes out with the same number. The implant acknowledges it again without
executing it, and the supervisor ignores that second ack.
For example, with ``cmd_timeout`` = 40 and ``cmd_retries`` = 1, a command sent in slot
100 and never answered is sent again in slot 141 at the earliest, and then fails at the
slot tick of slot 181.
At the end the command leaves the queue, ``CMD_STATUS`` shows ``LAST_DONE`` or
``LAST_FAILED`` and ``LAST_SEQ`` from the next cycle, ``IRQ_STATUS.CMD_DONE`` is set,
and ``CmdDone`` or ``CmdFailed`` is logged. A command carries no stimulation current.

A command that has been sent and waits for its ack, or for the slot of its retry, fails
in the cycle in which the link leaves the locked state, whatever the cause. Its
``CmdFailed`` is offered by the supervisor after the ``LinkLost`` of the same cycle.
Such a failure does not count toward the 15 failures in a row below, because the
re-lock clears the implant's number. A command that has not been sent yet stays in the
queue and goes out after the re-lock.

``cmd_timeout`` must be at least 32 slots, and the map checker rejects a smaller value
(rule 18). The implant answers within 31 slots even with a full reply queue, so a
shorter timeout could retry a number whose first ack is still on its way, and after the
number comes round again an old ack could complete the wrong command. With no map the
timeout is 36 slots and no retry is made.

After 15 host commands in a row have failed, the supervisor drops to the lost state and
re-locks. Otherwise the sixteenth number would come round while the implant still
remembers it from the last command it executed, and a new command would be taken for a
repeat.

Binaural link
-------------

A bilateral user wears two of these blocks, one per ear, each on its own crystal, so
their clocks can differ by up to 200 ppm. The binaural link joins them through an
external modem on ``bin_tx_o`` and ``bin_rx_i``, which adds a fixed delay of at most
one slot. One side is set as the leader and the other as the follower. The follower
moves its slot grid onto the leader's grid plus a set interaural offset, both sides
count slots with the leader's count, the two AGCs apply the same attenuation, a map
commit can be timed for one shared slot on both sides, and the two hosts can exchange
32-bit mailbox messages. Nothing that arrives on the link can raise a level, and a loss
of the link is logged but never mutes.

With ``BIN_CTRL.ENABLE`` at 0, its reset value, ``bin_tx_o`` stays low, ``bin_rx_i``
is ignored, every slot lasts 2,560 cycles, no binaural event or interrupt is raised,
and the block behaves exactly as it does without the link.

Binaural frame
~~~~~~~~~~~~~~

While enabled, the block sends one frame per slot on ``bin_tx_o`` with the chip timing
of the forward link (`Chip timing`_). The frame of slot s starts at phase 8 of slot s
and holds 16 sync chips and 56 Manchester-coded bits (40 data bits and the CRC-16).
The sync pattern, the Manchester rule and the CRC-16 are those of `Frame format`_, and
the CRC covers the 40 bits between the sync and the CRC, MSB first.

===============  =====  ===================================================================
Field            Bits   Meaning
===============  =====  ===================================================================
Sync             8      16 raw chips 1110 0011 0101 0101 (0xE355)
``role``         1      sender's ``BIN_CTRL.ROLE``: 0 leader, 1 follower
``state``        2      sender's link state: 0 down, 1 up, 2 locked, 3 locked with linking on
``count_low``    4      bits 3:0 of the sender's count c
``count_piece``  7      bits 4 + 7j + 6 to 4 + 7j of c, where j is c mod 4
``atten``        11     sender's AGC attenuation of the sample of slot c - 1
``mail_valid``   1      the frame carries a mailbox byte
``mail_num``     4      message number
``mail_pos``     2      byte position in the message, 0 to 3
``mail_byte``    8      mailbox byte
CRC-16           16     over the 40 bits from ``role`` to ``mail_byte``
===============  =====  ===================================================================

The count c is the sender's shared slot count of the slot in which the frame starts
when its ``BIN_STATUS.COUNT_VALID`` is 1, and its ``TIMESTAMP`` otherwise. Four
frames of consecutive slots with j running from 0 to 3 carry the whole 32-bit count:
bits 3:0 in each of them, bits 10:4 in the first, 17:11 in the second, 24:18 in the
third and 31:25 in the fourth.

The attenuation code a is taken from the AGC attenuation A of the sample delivered at
phase 424 of slot c - 1 (unsigned Q6.12, 0 to 2^17, `Linked AGC`_):
a = min(ceil(A / 64), 2,047). A code decodes to 64a, except 2,047, which decodes to
2^17, so a decoded code is never smaller than the attenuation it was taken from. A
frame without a mailbox byte has ``mail_valid``, ``mail_pos`` and ``mail_byte`` at 0.
The ``mail_num`` of every frame is given in `Mailbox`_.

The ``state`` field is the sender's ``BIN_STATUS.STATE`` at the frame start, except that
a sender sends 3 in place of 2 when, at the frame start, its shared count is the
leader's and the map that its AGC uses has ``agc_link`` set. The count is the leader's
on a leader while it is locked, and on a follower once it has learned its offset since
it last locked (`Shared slot count`_). A receiver takes 3 as locked in every rule of
`Link states and roles`_ and `Shared slot count`_, and only `Linked AGC`_ tells 3 from 2.

For example, a leader with shared count 0x00012345 (j = 1), state locked, attenuation
A = 1,000 (a = 16) and no mailbox byte since its reset sends the 40 bits 0x4A90080000
(``count_piece`` holds bits 17:11 of the count, 0x24), and their CRC-16 is 0x29F4.

Receiver
~~~~~~~~

``bin_rx_i`` passes a two-stage synchronizer and is sampled in every cycle. The chip
phase follows the edges of the line, as on the back-telemetry receiver, and each chip is
decided by a majority over its middle half, so a glitch of one cycle changes neither a
chip nor the phase. The receiver takes chips of 19 to 21 cycles, the range that the far
side's slot adjustments produce (`Slot length`_), and the implant must take the same
range on the forward link. A frame is good when its sync was found, its 56 bits are
Manchester-valid and its CRC matches. Any other frame is bad. The receiver gives one
good or bad strobe for every frame.

A chip is decided 16 cycles after the cycle in which it starts on ``bin_rx_i`` (two
synchronizer stages, one cycle of the median that follows the edges, and 13 cycles to
the end of the chip's middle half). Let c be the cycle in which the frame's last chip
starts on ``bin_rx_i``, which is the edge in the middle of its last bit. The good
strobe, or the bad strobe of a frame whose CRC does not match, is high in cycle c + 17.
The sync is decided in cycle s + 16, where s is the cycle in which the last sync chip
starts, which is also an edge. With chips of 20 cycles the sync is decided 316 cycles
and the strobe given 2,557 cycles after the frame's first chip starts on ``bin_rx_i``.
A Manchester violation gives the bad strobe one cycle after the decision of the second
chip of the bad pair.

Link states and roles
~~~~~~~~~~~~~~~~~~~~~

``BIN_STATUS.STATE`` is one of three states.

==========  ========================================================================
State       Condition
==========  ========================================================================
down        After the reset and after the link is enabled, and when ``DOWN_SLOTS`` + 1
            frames in a row have been missed (below).
up          Four good frames in a row have arrived, each with ``count_low`` one above
            that of the good frame before it (modulo 16) and no bad frame between them,
            and the link has not gone down since.
locked      Up, the far side's role differs from our own, and the grid is aligned. On a
            follower aligned means that the last good frame came from a leader whose
            ``state`` is up or locked and that ``PHASE_ERROR`` lies in the lock window,
            -32 to 32 (`Follower alignment`_).
            On a leader it means that the last good frame came from a follower whose
            ``state`` is locked.
==========  ========================================================================

The down rule counts slot ticks from the good strobe of the last good frame. With n
equal to ``DOWN_SLOTS``, the link goes down at the (n + 2)-th slot tick after that
strobe, unless a good strobe falls in that cycle. Because one frame arrives per slot,
this is n + 1 missed frames. For example, with ``DOWN_SLOTS`` = 3 and the last good
strobe at phase 1,900 of slot 40, the link goes down at the slot tick of slot 45. Bad
frames do not restart the count, and a bad frame in the up or locked state changes
nothing else. The count is in our own slot ticks whatever the length of the slot, so a
stepped slot of up to 5,119 cycles counts as one, and across a step the link can take
up to one slot longer to go down.

With two crystals a strobe can fall in the cycle of a slot tick. Such a strobe counts as
coming after that tick, in the slot that the tick starts. The rule applies to the good
and bad strobes and to the sync decision, and to every binaural rule that counts slot
ticks or places a frame in a slot. For the down rule, the tick in the cycle of the last
good strobe is therefore not one of the ticks after it. For example, with
``DOWN_SLOTS`` = 1 and the last good strobe in the cycle of the tick of slot 40, the
link goes down at the tick of slot 43. With that strobe one cycle earlier, at phase
2,559 of slot 39, it goes down at the tick of slot 42. Two strobes have between them
the ticks after the first and up to the second, so a tick in the cycle of the second
strobe is counted and one in the cycle of the first is not.

``ROLE`` and ``DOWN_SLOTS`` change only while ``ENABLE`` is 0, because the register
block refuses a write that keeps ``ENABLE`` at 1 and changes either field (case 16 of
`Error responses`_). To change the role, the host clears ``ENABLE``, writes the new
role and sets ``ENABLE`` again. The link then starts from down with ``COUNT_VALID`` at
0, as after any enable.

A good frame changes ``STATE``, ``FAR_ROLE``, ``ROLE_MISMATCH``, ``PHASE_ERROR``,
``COUNT_VALID`` and ``BIN_SHARED_COUNT`` by the eighth cycle after its strobe at the
latest.

Locked falls back to up as soon as a good frame breaks its condition, and the state
then moves again as the table says. Two leaders or two followers never lock. While
the link is up with equal roles, ``ROLE_MISMATCH`` reads 1, ``BinMismatch`` is logged
once when the mismatch starts, and neither side adjusts its grid. The leader never
moves its grid.

Every change of ``STATE`` logs ``BinState`` and sets ``IRQ_STATUS.BIN_CHANGE``,
except the fall to down when ``ENABLE`` is cleared, which the host caused and which is
neither logged nor signalled. A change of ``ROLE_MISMATCH`` from 0 to 1 sets
``BIN_CHANGE`` too.

Follower alignment
~~~~~~~~~~~~~~~~~~

A follower measures where each good frame of the leader arrives in its own slot. Let
t_L be the cycle in which the leader's frame of a slot starts on the leader's
``bin_tx_o`` and t_F the cycle in which the follower's frame of the same shared slot
starts on its own ``bin_tx_o``. The grid error is E = t_F - t_L - ``OFFSET``, so a
positive E means that the follower is late.

The follower dates the leader's frame start as the cycle in which it decides the sync,
less ``MODEM_DELAY`` and its own fixed receive latency, and estimates E of that frame's
slot s from it. The estimate is taken in cycles, with held cycles counted as cycles, so
a sync that arrives while the timebase holds a phase (during a step, for instance) is
measured as any other. A sync decided in the cycle of a slot tick has phase 0 of the
slot that this tick starts, so the estimate runs on without a step across the tick.
``PHASE_ERROR`` shows the estimate for the last good frame from a
leader, plus every cycle that the follower's timebase has held since its own frame of
slot s started and less every cycle it has skipped since then, wrapped to -1,280 to
1,279. It therefore follows each adjustment as the timebase makes it, and after a step
it reads close to 0 at once. When ``MODEM_DELAY`` equals the modem's true delay in
cycles, ``PHASE_ERROR`` is within 3 cycles of E of slot s plus those moves. This differs
from the grid error of the current slot only by the drift since slot s, at most 0.52
cycles per slot at 200 ppm. On the leader ``PHASE_ERROR`` reads 0.

The lock window is -32 to 32 cycles of ``PHASE_ERROR``, 8 cycles inside one link bit.
We test the estimate, not the true error, so the window leaves 3 cycles for the
estimate and 5 for the drift since slot s. A frame is decided at most 2.7 slots after
the follower's own frame of its slot and is used until the next one, so in steady state
``PHASE_ERROR`` is at most 3.7 slots old and about six frames in a row can be missed
before a locked follower's true error could pass 40 cycles.

The follower adjusts its grid only while the link is up and the last good frame came
from a leader. In the cycle of every slot tick it asks the timebase for at most one
adjustment of the slot that this tick starts, chosen from E = ``PHASE_ERROR`` in that
cycle in this order:

1. Not stimulating and E outside the lock window: one step, which lengthens the slot by
   G = (-E) mod 2,560 cycles. After a step the follower waits for a good frame that
   started after the step before it steps again.
2. Stimulating and E outside the lock window: pull-in, which lengthens the slot by
   min(3, G) cycles.
3. Locked: tracking, which lengthens the slot by one cycle when E is below 0 and
   shortens it by one cycle when E is above 0.

A side stimulates while ``mute_o`` is low or ``rcv_en_o`` is high, because a step would
drop receiver bits as well as pulses. A step holds phase 2,559 for G extra cycles,
so the frames of both links keep their chips and only the gap before the next frame
grows. The timebase refuses a step asked in a slot tick cycle in which the block
stimulates, and it ends the hold in the first cycle in which the block stimulates, so a
stimulating side never has a slot longer than 2,563 cycles. The grid then moves by fewer
than G cycles, and ``PHASE_ERROR`` shows what is left. ``BinStep`` is logged with G in
the slot tick cycle in which the timebase takes the step, and not for a refused step.

Pull-in and tracking hold phases 100, 140 and 180 for one extra cycle each (the first,
second and third extra cycle of the slot), and a shortened slot skips phase 120. Each of
these phases falls in a different PDM clock period and a different chip of both links,
between the frame start at phase 8 and the decimation phase L = 259, so a held phase
makes one PDM period and one chip 21 cycles long and a skipped one makes them 19 cycles
long. The strobes of a held phase fire only in its first cycle. The phases of
`Timebase`_ are otherwise unchanged, and so is D.

Pull-in never shortens a slot, so a stimulating follower never runs faster than the
leader to catch up. Against 200 ppm of drift it closes 2.49 cycles per slot. The largest
gap is at E = 33 (G = 2,527), and it takes 2,495 cycles and 1,002 slots (41.8 ms) to
reach the lock window. The targets are alignment within 40 cycles within 60 ms (1,440
slots) of the link going up while stimulating, and within 1 ms (24 slots) while not
stimulating.

Slot length
~~~~~~~~~~~

A stimulating follower's slot lasts 2,559 to 2,563 cycles, and a leader's slot always
lasts 2,560. A slot of 2,559 cycles occurs only while locked, where one-cycle tracking
keeps the follower's mean slot equal to the leader's, so the follower's pulse rate over
any second equals the leader's and no interval between two pulses on one electrode is
shorter, in the leader's cycles, than the map allows plus one cycle per slot of the
interval. The worst latency of `Budgets` in :doc:`design` grows to 47 slots of 2,563
cycles plus D, 122,861 cycles, which is still within two frames of 24 slots.

A step happens only while the block is muted. That slot can last up to 5,119 cycles,
and the next forward frame starts up to 2,559 cycles late, so the implant sees one long
gap between two frames.

The back-telemetry receiver's sample enable does not follow the held and skipped
phases. It keeps its own count of 10 cycles, so its sampling of ``bt_rx_i`` is never
stretched, skipped or stopped by an adjustment. Once a follower has adjusted its slots,
the enable no longer falls on slot phases that are multiples of 10.

Shared slot count
~~~~~~~~~~~~~~~~~

The shared slot count is the leader's ``TIMESTAMP``. On the leader ``BIN_SHARED_COUNT``
equals ``TIMESTAMP``. A follower learns an offset to its own ``TIMESTAMP`` when it
locks, and ``BIN_SHARED_COUNT`` is its ``TIMESTAMP`` plus that offset. The offset is the
leader's count c of a frame less the follower's ``TIMESTAMP`` of the slot that lines up
with the leader's slot c, the one whose frame starts nearest to t_L + ``OFFSET``, not
the slot in which the frame arrives. The follower's slot that starts within 40 cycles of
the leader's slot plus ``OFFSET`` therefore has the leader's count from the lock on.
The lined-up slot does not depend on where in our slot the sync is decided. A sync in
the cycle of a slot tick belongs to the slot that this tick starts, although
``TIMESTAMP`` shows that slot's value only from the next cycle, and a frame whose sync
falls one cycle before, on or one cycle after a tick is lined up with the same slot.

While it is locked with ``COUNT_VALID`` at 1, a follower checks every good frame from
the leader against its shared count of the slot lined up with that frame. The link is
no longer locked when the frame's ``count_low`` differs from bits 3:0 of that shared
count, or when the frame completes a whole count c (below) that differs from it. For
either check ``STATE`` reads up from the fifth cycle after the frame's good strobe, and
the next lock learns the offset again. The checks start with the frame after the one at
which the present lock has learned its offset, so a lock that still waits for a whole
count checks no frame. The checks catch a leader that was reset while
its new grid fell inside the lock window and all of its frames while down were lost
(:doc:`protocol`, reset_in_window). ``count_low`` shows such a restart at the first good
frame after the gap, unless the new count is a multiple of 16 away from the old one.
The whole count shows that case at the fourth good frame after the gap, because the
first three do not complete one.

For example, let ``DOWN_SLOTS`` be 15 and the follower locked on a leader whose block
reset falls late in its slot of count 884,000. The leader's count restarts on a grid 3
cycles after the old one, so each of its new slots lines up with a follower slot whose
shared count is 884,000 higher, and its frames of the first six slots after the reset
are lost. The first three good frames after the gap agree with the follower's shared
count in ``count_low``. The fourth completes a whole count that is 884,000 below the
follower's shared count of its slot, and ``STATE`` reads up from the fifth cycle after
its strobe. The fifth good frame brings the follower back to locked. It completes a
whole count too, so the offset is learned at once and ``BinCountJump`` is logged with
-884,000 (0xF282E0 in bits 23:0). When the new count is not a multiple of 16 away from
the old one, the first good frame after the gap already differs in ``count_low`` and
``STATE`` falls at that frame.

The whole 32-bit count c comes from a frame and the three good frames before it. These
four must have ``count_low`` rising by one from frame to frame, with no bad frame
between them and at most two slot ticks between two of their strobes, counted as in
`Link states and roles`_. A follower learns
at the good frame that brings it to locked, which has such a count in normal operation.
If it has none, the follower learns at the first later good frame that has one while
the link stays locked. ``COUNT_VALID`` rises, and ``BIN_SHARED_COUNT`` takes the new
offset, in the cycle in which the follower learns. On the leader ``COUNT_VALID`` rises
in the first cycle in which ``STATE`` reads locked.

``COUNT_VALID`` stays 1 from the first lock after the link was enabled. After a loss the
count goes on with the last offset (holdover), and ``COUNT_VALID`` stays 1. Every new
lock learns the offset again. When that moves the shared count by more than one slot,
``BinCountJump`` is logged with the change in its argument (signed, bits 23:0) and a
pending timed commit swaps at once (`Timed commit`_). A change of one slot is expected
after a step and is not logged. The first offset learned while ``COUNT_VALID`` is 0
logs no ``BinCountJump``. ``COUNT_VALID`` is cleared by the block reset and by
clearing ``ENABLE``. The event log keeps stamping its entries with ``TIMESTAMP``.

Linked AGC
~~~~~~~~~~

With map bit ``agc_link`` set on both sides and the link locked, both sides apply, to the
sample of shared count j, the larger of the two decoded attenuations of sample j - K,
where K = 4. Each side takes its own attenuation through the same code as the link, so
both sides compute the same maximum from the same two codes, and the linked attenuation
is never smaller than either side's own attenuation of sample j - K.

The codes of sample i travel in the two frames of count i + 1, one sent by each side. At
the slot tick that starts a slot, a side takes the frame that it sent K - 1 slots
earlier, of count c, and the far frame of the same count c. It pairs the sample of the
slot that starts when both frames have ``state`` 3, and it then applies the decoded
larger of their two ``atten`` codes to that sample. Otherwise it does not pair it.
While the shared count runs on, c = j - K + 1 for the slot of count j, so sample j gets
the pair of sample j - K. Both sides decide from the same two frames, so they pair the
same samples, the first and the last of every pairing included, and apply the same value
to each of them. For example, when the follower's frames show 3 from count 101 on and
the leader's from count 104 on, both sides pair from sample 107 on, whose pair
travelled in the frames of count 104. A slot in which a side sent no frame counts as a
frame without ``state`` 3.

The frames, not the shared count at the tick, decide, so a pairing whose frames were
sent before a step, a new offset or a change of ``ROLE`` still pairs the same codes on
both sides in its last K - 1 samples, even though the lock may be gone by then. Two
sides with equal roles never lock, so their frames never show 3 and they start no
pairing.

A side applies the linked attenuation to every sample that it pairs, whatever the
``agc_link`` bit of the map in use when that sample arrives, because the bit was taken
when the frame was sent. Clearing ``agc_link`` on one side therefore ends the pairing on
both sides at the same sample, the sample of the slot K - 1 slots after the first frame
without 3. ``AGC_LINKED`` reads 1 while the slot's sample is paired, from the slot tick that
decides it to the next slot tick.

Missing far frames
^^^^^^^^^^^^^^^^^^

A far frame counts for the tick when it arrived good with ``count_low`` equal to bits
3:0 of c, after the slot tick sixteen ticks earlier and before this one. With the modem
delay and the offset within their limits every good frame does. When the far frame of
count c is bad or missing, the side uses in its place the far ``atten`` and ``state``
that it used at the previous slot tick, as if that frame had come again. A slot tick
without a frame of our own from K - 1 slots back reads no far frame and pairs nothing. After a
run of missing frames it therefore keeps the code and state of the last far frame that
counted. After ``ENABLE`` is set no far frame from before counts, and until one does the
side uses state 0. Our own frame is never missing while the link is enabled.

A missing far frame on one side only makes the two sides differ in one sample, j, and
only by the change of the far attenuation that the repeated code hides. With o our own
code of sample j - K, r the far code that was lost and r' the code repeated in its
place, the two sides apply dec(max(o, r)) and dec(max(o, r')), which differ by at most
abs(dec(r) - dec(r')). For one missing frame r' is the far code of sample j - K - 1.

The AGC's rates bound that change. With k the smallest of the far side's four detector
shifts (``agc_fast_attack``, ``agc_fast_release``, ``agc_slow_attack`` and
``agc_slow_release``), a detector moves by at most 2^-k of the level range per sample,
and the level on the 18-bit scale is at most 69,632 (17.0 in Q6.12). The far side's own
attenuation of two consecutive samples therefore differs by less than 69,632 x 2^-k + 2,
and its decoded codes by less than 69,632 x 2^-k + 129. For one missing frame the two
sides differ by at most 69,632 x 2^-k + 130 in Q6.12 units, so k = 2 gives 17,538
(4.3 log2 units) and k = 6 gives 1,218 (0.3 log2 units). A map swap or a soft datapath
reset on the far side between the two samples can change its attenuation by any amount,
and the bound does not cover that sample.

The decisions of the two sides differ only when the missing frame carried another
``state`` than the one repeated in its place, which needs the far side to start or stop
sending 3 in exactly that slot. That sample is then paired on one side and not on the
other, and the second side applies its hold or its own attenuation. While frames are
missing in both directions each side goes on pairing with the last far code until its
own frames stop showing 3, and the two sides can end the pairing at different samples.

End of the pairing
^^^^^^^^^^^^^^^^^^

When a side stops pairing while the map of the sample has ``agc_link`` set, it keeps H,
the linked attenuation of the last paired sample. For every later sample it applies the
larger of H and its own undelayed attenuation A. After each sample in which H > A, H is
lowered by max(H >> ``agc_slow_release``, 1). The hold ends at the first sample in which
A >= H, and that sample gets A. It also ends as soon as the map of the sample has
``agc_link`` at 0, or when the pairing starts again. The side then applies its own
attenuation with no delay, as in release 1.0.

Once H < 2^``agc_slow_release`` the shift gives 0, so H falls by exactly one per sample
from there on, and with ``agc_slow_release`` of 17 or more it does so from the start.
H therefore reaches 0, and the hold always ends, within 2^17 samples of the last paired
sample. For example, with ``agc_slow_release`` = 11 and H = 2^17 the decay takes 9,682
samples to bring H below 2,048 and 2,047 more to reach 0, 11,729 samples in all. The
applied attenuation falls by at most max(H >> ``agc_slow_release``, 1) from one sample
to the next, at the end of the hold included, and it does not fall at all when the
pairing ends, so the gain never jumps up. With ``agc_link`` at 0 or no pairing since the
last hold ended, each side applies its own attenuation with no delay.

Pairing delay
^^^^^^^^^^^^^

K covers the longest time from the frames of count i + 1, which carry the codes of
sample i, to the slot tick of sample i + K. Our own code of sample i is ready at phase
501 of slot i, when the AGC takes its attenuation to the link, and our frame of slot
i + 1 starts at phase 8. The far frame of the same count starts at most 1,280 + 40 cycles
after ours, passes the modem in at most 2,560 cycles, lasts 2,560 cycles and is decided
and decoded within 40 more. It is therefore available 9,048 cycles after the start of
slot i at the latest, which is phase 1,368 of slot i + 3, and K = 4 leaves 1,192 cycles
to the slot tick of slot i + 4, less one cycle for each shortened slot of a follower.

Timed commit
~~~~~~~~~~~~

A timed commit swaps a map on both sides at the first compute tick at or after one
shared slot S. The host writes S to ``BIN_COMMIT_SLOT``, sets ``BIN_COMMIT_CTRL.ARM``
and writes the commit key. The two hosts agree on S through the mailbox while
``COUNT_VALID`` is 1. The check runs as in `Map commit and swap`_, and when every rule
of `Checker rules`_ passes, the verdict also looks at S, with C the shared count in
the verdict cycle and d = (S - C) mod 2^32:

==================================  ==========================================================
Case                                Outcome
==================================  ==========================================================
``COUNT_VALID`` is 0                rejected, ``RejCommitSlot`` with index 1
d below 65,536                      accepted, pending until the first compute tick whose shared
                                    count is S or later
d at 2^32 - 65,536 or above         accepted late: swaps at the next compute tick, ``LATE`` set,
                                    ``TimedLate`` logged with argument 0
any other d                         rejected, ``RejCommitSlot`` with index 0
==================================  ==========================================================

``RejCommitSlot`` comes after every checker rule in priority. "S or later" means
(count - S) mod 2^32 below 2^31, so a shared count that skips S by one slot after a step
still swaps at the next compute tick. At the compute tick that swaps, ``PENDING``
clears and ``IRQ_STATUS.TIMED_DONE`` is set, and the swap then goes on as any other
(``SwapCompute``, then ``SwapPlayout`` at the next slot tick). Both sides therefore
change program within one analysis frame of each other while locked. While the timed
commit is pending, ``SWAP_PENDING`` reads 1, the staging bank refuses writes and a
further commit is busy (``RejBusy``).

A pending timed commit swaps at the next compute tick and sets ``LATE`` when the shared
count jumps by more than one slot (``TimedLate`` with argument 1) or ``COUNT_VALID``
falls (``TimedLate`` with argument 2). A loss of the link alone changes nothing,
because the count goes on in holdover. Writing 1 to ``CANCEL`` while ``PENDING`` is 1
drops the pending commit. The old map stays, the banks are free from the next cycle,
``CANCELLED`` is set, ``TimedCancel`` is logged and ``TIMED_DONE`` is set. A cancel in
the cycle of the compute tick that swaps is ignored, and a cancel with nothing pending
does nothing. ``LATE`` and ``CANCELLED`` clear when the next timed commit is accepted.
S is taken at the commit write, so a later write to ``BIN_COMMIT_SLOT`` does not move a
pending commit. With ``ARM`` at 0 a commit behaves as in `Map commit and swap`_.

Mailbox
~~~~~~~

Writing a word to ``BIN_MAIL_TX`` while ``TX_BUSY`` is 0 sets ``TX_BUSY``. The message
starts in the first frame that begins while our ``STATE`` is up or locked and the far
side's last good frame showed up or locked, and it goes out in the frames of four
consecutive slots with ``mail_pos`` 0 to 3, position p carrying bits 8p + 7 to 8p of the
word. Once started it is sent whole, whatever the link does. ``TX_BUSY`` clears when the
last chip of the fourth frame has been sent, and ``IRQ_STATUS.MAIL_TX_DONE`` is set.

A message takes its number when its first byte goes out, not at the write. In the cycle
in which the frame with byte 0 starts, ``TX_NUM`` advances to the next number (1 to 15
in turn, 1 first after the reset). ``TX_NUM`` therefore names the last message started,
and it reads 0 until the first message after the reset starts. Every frame carries as
``mail_num`` the value that ``TX_NUM`` has from the cycle after the frame's start, so a
frame without a byte names the last message started, or 0 before any. A message that
waits for the link is never announced, and the far side cannot count it as lost before
it starts. A message abandoned before its first byte (by clearing ``ENABLE``) takes no
number and is not counted anywhere. One abandoned after its first byte is counted as
lost by the far side.

The receiver delivers a message only from four good frames of consecutive slots with one
``mail_num``, ``mail_pos`` 0 to 3 in order, each with ``count_low`` one above the one
before it. It then writes the word to ``BIN_MAIL_RX`` and its number to ``RX_NUM``, sets
``RX_VALID`` and ``IRQ_STATUS.MAIL_RX``. Any other byte is discarded. A read of
``BIN_MAIL_RX`` clears ``RX_VALID``. A message delivered while ``RX_VALID`` is still 1
replaces the unread word, which counts as one lost message.

The receiver keeps e, the number of the next message it has neither delivered nor
counted, and counts every lost message once, in ``LOST`` and in one ``BinMailLost``
event per good frame that counts any, with the number in its argument. Numbers advance
1 to 15 in turn, and k numbers after e are counted as k. On a good frame with number n:

* n = 0 (the sender was reset): the numbers from e up to the last number seen since the
  previous n = 0 are lost, and e becomes 1.
* ``mail_valid`` = 1: the numbers from e to n - 1 are lost and e becomes n. When the
  frame completes message n, it is delivered and e becomes n + 1.
* ``mail_valid`` = 0: the numbers from e to n are lost and e becomes n + 1.

The numbers from e to n are (n - e + 1) mod 15 numbers, none when e = n + 1. For
example, with e = 14 a frame without a byte and number 2 counts 14, 15, 1 and 2 as
four lost messages and sets e to 3, while with e = 3 the same frame counts none.

The first good frame after the receiver's reset or enable only sets e (n for a frame
with a byte, n + 1 otherwise), so messages sent before it are not counted. Every
message started by the far side is therefore delivered once, in order and whole, or
counted as lost at the first good frame after its last byte. The hold rule keeps the
numbers from wrapping: while we cannot hear the far side, it starts at most
(``DOWN_SLOTS`` + 1 + 2) / 4 + 1, at most 6, messages before it sees our state go down,
fewer than 15. A message that the far side started and whose sender was reset before
we saw any frame of it is neither delivered nor counted, and its sender's host sees
its own reset. A byte continues a message only if the frame before it came at most two
slot ticks earlier, the same limit as for a whole far count, so the first bytes of an
old message and the last bytes of a new one with the same number are never joined
(:doc:`protocol`, unseen_sender_reset). When we miss every frame with number 0 after a
sender's reset, the restarted numbers are still counted as lost. The hosts' own
protocol retries.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

The interrupt causes are bits 7 to 10 of `IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)`_.

The link holds one pending event of each of its codes (``BinState``, ``BinMismatch``,
``BinCountJump``, ``BinStep``, ``BinMailLost``), like the other sources of `Event log`_,
and the control unit logs ``TimedLate`` and ``TimedCancel`` itself. The link's events
come after the supervisor's in the fixed order, and the control unit's two new events
come last. A disabled link raises no event.

The arguments are those of the event table. ``BinCountJump`` carries the new shared
count less the old one, and ``BinStep`` the G that the timebase took, even when the
hold was then ended early. The argument of ``BinMailLost`` is the number of messages
that one good frame counted, 1 to 15, including an unread word that a delivery
replaced.

Resets and enable
~~~~~~~~~~~~~~~~~

============================  ===================================================================
Event on one side             Effect
============================  ===================================================================
Block reset                   All binaural registers return to 0: the link is disabled,
                              ``bin_tx_o`` is low, the count is not valid, the mailbox numbers
                              restart and a pending timed commit is gone with the map. The far
                              side goes down after its ``DOWN_SLOTS`` + 1 missed frames, holds
                              its shared count and swaps its own pending timed commit at S.
Soft datapath reset           The link, its registers, the shared count, the mailbox and a
                              pending timed commit are kept, because the timebase runs on. The
                              AGC restarts, so the attenuations sent in the next samples are
                              those of a fresh AGC, and the pairing continues.
Clearing ``ENABLE``           ``bin_tx_o`` goes low after the frame being sent, the state goes
                              down without ``BinState``, ``COUNT_VALID`` clears (a pending
                              timed commit swaps late), a message being sent is abandoned and
                              ``TX_BUSY`` clears without ``MAIL_TX_DONE``, and the receiver
                              forgets e. ``LOST``, ``TX_NUM`` and ``BIN_MAIL_RX`` are kept.
Setting ``ENABLE``            A frame starts at phase 8 of every slot in whose phase 8 cycle
                              ``ENABLE`` reads 1, so a write whose access cycle is at phase 7
                              or earlier sends a frame in the same slot. The state starts at
                              down.
============================  ===================================================================

No binaural register accepts a write while the block reset is asserted. A write in the
first cycle after the reset is served as usual. While the datapath is in soft reset, all
binaural registers stay writable and readable.

Registers
~~~~~~~~~

=================  =====  ===================  ======  ===========================================
Register           Bits   Field                Access  Function
=================  =====  ===================  ======  ===========================================
BIN_CTRL           0      ``ENABLE``           RW      runs the link
BIN_CTRL           1      ``ROLE``             RW      0 leader, 1 follower
BIN_CTRL           11:8   ``DOWN_SLOTS``       RW      n: the link is down after n + 1 slots
                                                       without a good frame (1 to 16)
BIN_TIMING         11:0   ``MODEM_DELAY``      RW      modem delay in cycles, 0 to 2,560
BIN_TIMING         27:16  ``OFFSET``           RW      interaural offset in cycles, signed,
                                                       -1,280 to 1,280 (follower minus leader)
BIN_STATUS         1:0    ``STATE``            RO      0 down, 1 up, 2 locked
BIN_STATUS         2      ``FAR_ROLE``         RO      role in the last good frame
BIN_STATUS         3      ``ROLE_MISMATCH``    RO      up with equal roles on both sides
BIN_STATUS         4      ``COUNT_VALID``      RO      ``BIN_SHARED_COUNT`` is valid
BIN_STATUS         5      ``AGC_LINKED``       RO      the AGC applies the linked attenuation
BIN_STATUS         27:16  ``PHASE_ERROR``      RO      follower's grid error estimate in
                                                       cycles, signed (0 on the leader)
BIN_SHARED_COUNT   31:0   ``COUNT``            RO      shared slot count
BIN_MAIL_TX        31:0   ``WORD``             WO      word to send, starts a message
BIN_MAIL_RX        31:0   ``WORD``             RO      last delivered word, the read clears
                                                       ``RX_VALID``
BIN_MAIL_STATUS    0      ``TX_BUSY``          RO      a message is being sent
BIN_MAIL_STATUS    1      ``RX_VALID``         RO      ``BIN_MAIL_RX`` holds an unread word
BIN_MAIL_STATUS    7:4    ``TX_NUM``           RO      number of the last message started,
                                                       0 before any
BIN_MAIL_STATUS    11:8   ``RX_NUM``           RO      number of the last message delivered
BIN_MAIL_STATUS    31:16  ``LOST``             RO      lost messages, saturating at 65,535
BIN_COMMIT_SLOT    31:0   ``SLOT``             RW      shared slot S
BIN_COMMIT_CTRL    0      ``ARM``              RW      the next commits are timed at S
BIN_COMMIT_CTRL    1      ``CANCEL``           WO      write 1 cancels a pending timed commit
BIN_COMMIT_CTRL    8      ``PENDING``          RO      a timed commit waits for S
BIN_COMMIT_CTRL    9      ``LATE``             RO      the last timed commit swapped late
BIN_COMMIT_CTRL    10     ``CANCELLED``        RO      the last timed commit was cancelled
=================  =====  ===================  ======  ===========================================


Writes that these registers refuse are cases 15 to 17 of `Error responses`_.

Faults
------

========  ==================  =====================================================  ======
Class     Name                Raised by                                              Sticky
========  ==================  =====================================================  ======
0         ``FaultRamDed``     a double-bit error in the coefficient or history RAM,  yes
                              found by any read (MAC, tree, scrubber or host)
1         ``FaultMapCrc``     a CRC sweep of a bank in use that does not match       yes
2         ``FaultLoudness``   the two loudness datapaths disagree on a channel's     yes
                              electrode or level
3         ``FaultFramer``     the framer's final check of a pulse against the        yes
                              playing map fails (electrode not enabled in the map,
                              level above C, or charge above the limit)
4         ``FaultWatchdog``   the second watchdog expiry                             yes
5         ``FaultLinkLoss``   the link is not locked                                 no
========  ==================  =====================================================  ======

On a new fault the control unit sets the class bit of ``FAULT_STATUS``, records
``FAULT_TIME`` if it is armed, sets ``IRQ_STATUS.FAULT``, logs the fault record and
mutes. ``mute_o`` rises within one slot (2,560 cycles) of the fault being detected.
From that cycle on no STIM frame starts, the scheduler flushes both pulse lists and
every slot is idle. A frame already being sent completes. A list that sees a fault
between its compute tick and its playout boundary is poisoned and does not play
(``ListPoisoned``). A
single-bit RAM error is corrected on the fly, changes no output and only logs
``RamCorrected`` or ``ScrubCorrected``.

The acoustic faults are not classes of this table. They have their own register
(``AC_FAULT``), set no ``FAULT_STATUS`` bit, record no ``FAULT_TIME`` and never raise
``mute_o`` (`Acoustic faults and receiver mute`_).

Mute and release
----------------

The block is muted (``mute_o`` = 1) after reset and whenever any of these holds: a
sticky fault is set, the link is not locked, ``HOST_MUTE`` is 1, ``RUN`` is 0, or no map
is in use. Mute releases only at a playout boundary (the first slot tick after a compute
tick), when all of the following hold:

* every sticky fault has been cleared by the host,
* the link is locked,
* ``HOST_MUTE`` is 0 and ``RUN`` is 1,
* a map is in use,
* a full CRC sweep of the banks in use has completed without error since the last
  fault clear,
* the list about to play is clean, which means that the conditions above already held
  at its compute tick, no fault occurred between that tick and its playout boundary,
  and it was complete at that boundary.

The first five conditions are sampled in the cycle of the list's compute tick and
again at its boundary. ``STATUS.RELEASE_ARMED`` shows them, and a list is armed for
release exactly when it is 1 in the cycle of the list's compute tick. The link counts
as locked from the cycle after the strobe that locks it (`States`_). The clean sweep
also restarts at every bank switch of a swap.

Arming matters only for a release. While ``mute_o`` is 0 a complete list plays. While
it is 1 a list that is not armed plays idle, and a later list can release. At the
boundary where the last condition is met, that list plays and ``mute_o`` falls in the
next cycle.

A host mute or a cleared ``RUN`` mutes within one slot like a fault, but is not logged
as one. It flushes the lists only when it raises ``mute_o``, and poisons no list.

Acoustic path
-------------

For users who keep some acoustic hearing, the block also drives a hearing-aid receiver
from the same microphones and map. Two feedback cancellers, one per microphone, remove
the receiver's sound from the microphone samples before the beamformer, so the electric
and the acoustic path both see cancelled signals. The acoustic forward path takes the
beamformer output (ahead of the AGC), delays it by ``ac.align_delay`` samples, splits it
into four bands with gain and compression, shifts it by ``ac.shift_hz``, applies the
volume, limits it and clamps it to the MPO. The result is one receiver sample per slot.
The receiver output interpolates it by 128 and drives ``rcv_pdm_o`` with a fourth-order
one-bit sigma-delta modulator at the PDM rate. :doc:`units/canceller`,
:doc:`units/acoustic` and :doc:`units/receiver` give the arithmetic bit for bit. With
``ac.enable`` at 0 the cancellers pass the microphones unchanged, ``rcv_pdm_o`` and
``rcv_en_o`` stay 0, and every other output is the same as without the acoustic path.

A map swap changes the acoustic fields at the same compute tick as the rest of the map.
The cancellers keep their taps through a swap, unless the host wrote a word of their
fitted path since they last loaded it. They then load the new path.

Receiver output
~~~~~~~~~~~~~~~

``rcv_pdm_o`` and ``rcv_en_o`` are driven from flops. ``rcv_en_o`` enables the external
driver and changes only at the receiver's sample boundary, once per slot, at the phase
that :doc:`units/receiver` gives. The one exception is the path being switched off. When
a swap brings a map with ``ac.enable`` at 0 to the compute side, ``rcv_en_o`` and
``rcv_pdm_o`` are 0 from the second cycle after that compute tick, so the driver never
plays the cleared modulator.
While ``rcv_en_o`` is 0 the modulator input is zero. The limiter and the clamp keep every
24 kHz receiver sample at or below ``ac.mpo`` << 7 x 43,690 / 65,536 in magnitude, which
leaves room for the interpolator's overshoot of at most 1.5. A comparator that is
independent of the clamp checks every interpolated sample against ``ac.mpo`` << 7 and
raises the MPO fault on an excess. For the interpolator's length after a map swap it
checks against the larger of the old and the new MPO, so a swap to a lower MPO in loud
sound is not a fault.

``AC_VOLUME`` sets the target of the applied volume. The applied volume moves toward
its target by at most 128 (Q1.15) per sample, so a step from 0 to unity takes 256
samples (10.7 ms), and ``AC_STATUS.RAMPING`` is 1 while the applied volume is below
the target. A lower volume is approached in the same steps. A volume write during a
ramp only moves the target, and the ramp turns toward it from where it is.

Acoustic faults and receiver mute
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Faults are split by what they touch. The acoustic faults mute only the receiver, faults
that make the map or the whole block untrustworthy mute both outputs, and the other
electric faults and the link leave the receiver playing, because a user whose coil has
fallen off still needs the acoustic hearing.

==========================================  ========  ========  ======================
Fault                                       Receiver  Electric  Recorded in
==========================================  ========  ========  ======================
MPO comparator excess                       muted     goes on   ``AC_FAULT.MPO``
Modulator overload within ``ovl_window``    muted     goes on   ``AC_FAULT.OVERLOAD``
Alignment RAM double-bit error              muted     goes on   ``AC_FAULT.ALIGN_RAM``
Load of a fitted path that is not valid     muted     goes on   ``AC_FAULT.PATH``
Map CRC (``FaultMapCrc``)                   muted     muted     ``FAULT_STATUS``
Second watchdog expiry (``FaultWatchdog``)  muted     muted     ``FAULT_STATUS``
Coefficient or history RAM double error     plays     muted     ``FAULT_STATUS``
Loudness mismatch, framer check             plays     muted     ``FAULT_STATUS``
Link loss, coil off                         plays     muted     ``FAULT_STATUS``
Fitted-path word double error (no load)     plays     goes on   ``PATH_VALID``
==========================================  ========  ========  ======================

A single modulator overload clears the modulator's integrators, counts in
``AC_COUNTS.OVERLOADS`` and logs ``AcOverload``, and it becomes a fault only when the next
one follows within ``ac.ovl_window`` samples. A fitted-path word with a double-bit error
only clears ``PATH_VALID`` until a load needs the path (`Fitted feedback paths`_).

The control unit computes the receiver mute. The receiver plays when all of the
following hold, and is muted otherwise:

* the compute-side map is valid and has ``ac.enable`` = 1,
* ``CTRL.RUN`` is 1,
* ``AC_CTRL.RCV_MUTE`` is 0,
* ``AC_FAULT`` is 0,
* ``FAULT_STATUS.MAP_CRC`` and ``FAULT_STATUS.WATCHDOG`` are 0,
* the datapath is not in reset (block or soft reset),
* the alignment RAM has been cleared (``AC_STATUS.ALIGN_INIT`` is 0).

The mute is a flop that follows these terms one cycle later, and ``AC_STATUS.RCV_MUTED``
shows it while the compute-side map has ``ac.enable`` = 1. ``AC_STATUS.ALIGN_INIT`` is 1
from the first cycle after either reset until the alignment RAM has been cleared, so
the receiver stays muted without a gap between the reset and the clearing.

An acoustic fault raised by a unit in cycle t sets its ``AC_FAULT`` bit at the end of t
and the mute at the end of t + 1. A write of ``RCV_MUTE``, ``RUN`` or an ``AC_FAULT``
clear moves the mute at the end of the cycle after its access cycle. From then on the
receiver sample is zero within one sample (2,560 cycles): the modulator input is forced
to zero, the cancellers' reference takes the same zero so that their estimates die out
with the real feedback, adaptation stops, and ``rcv_en_o`` falls at the next sample
boundary. A host mute, a cleared ``RUN`` and a map with ``ac.enable`` at 0 mute the same
way.

When the last term is met again, ``rcv_en_o`` rises at a sample boundary and the applied
volume starts from 0 and ramps to ``AC_VOLUME`` as above, so the user hears no click.
The acoustic mute needs no release at a playout boundary and no clean CRC sweep, unlike
``mute_o``. After the host clears an acoustic fault the receiver plays again at the next
sample boundary. The host should first remove the cause, for example by rewriting a bad
fitted path, because an excess or an overload can recur at once.

A playing receiver counts as stimulating for a binaural follower, so the follower steps
its grid only while both the receiver and the electrodes are silent (`Slot length`_).

Scheduling and pulse checks
---------------------------

The scheduler plays one list entry per slot from the playout boundary on, and slot
positions F and above stay idle. As each entry issues it is checked again, in this
order: the list must have been computed with the map now playing, the electrode must be
enabled in that map and not disabled at run time, the slots since its last issued pulse
must be at least ``min_interval``, it must have had no other pulse in this frame, and
the frame must not exceed P pulses. An entry that fails becomes an idle slot and logs
``PulseDropped`` with the number of the failed check. With a valid map, only a map swap
or a run-time disable can make an entry fail.

Each list must be complete before its playout boundary. A list is late when its compute
tick arrives while the filterbank pass of the previous list is still running (its own
pass is then skipped), or when it is not complete at its boundary. A late list is
poisoned and never plays. Its whole frame is idle, the list before it stops at that
boundary too, and ``ListOverrun`` is logged once, at the late list's boundary, with
``FRAME_COUNT`` bits 23:0 as read at that boundary (the count already includes the list's
own compute tick). An overrun is an event and not a fault class. It sets no
``FAULT_STATUS`` bit and does not mute. Within the budgets of :doc:`design` it cannot
happen, so it marks a hardware fault. A pass that overruns by more than F slots makes
the next list late as well, and each late list logs its own ``ListOverrun``.

The overrun rule is armed only for a list whose pass started after the last soft
datapath reset, mute flush and map-less state, and after the RAM clearing that follows a
reset (a pass started means the filterbank accepted the compute tick). A list whose pass
was skipped, or that was flushed by a mute, or computed without a map, plays idle
without an event. A late list whose own pass was skipped is armed if the pass that ran
into its compute tick was. A soft reset or a mute in mid-pass therefore logs its own
events and no ``ListOverrun``.

A poisoned list (one that saw a fault) plays idle and logs ``ListPoisoned``. The rules
at a boundary apply in this order: a list poisoned by a fault logs ``ListPoisoned``, a
flushed list or one without a map plays idle silently, a late list plays idle and logs
``ListOverrun`` if armed, and a complete list plays if the mute state allows it
(`Mute and release`_).

A soft datapath reset flushes both lists and clears their marks, the poisoned mark
included. A list that was poisoned before the reset therefore plays idle at its
boundary without ``ListPoisoned``, like any flushed list, and a fault between the reset
and that boundary poisons it again and logs ``ListPoisoned`` there. The list cannot
play either way, because the reset left it without entries and without a map. Its fault
record stays in the log, and the sticky fault keeps the block muted until the host
clears it and a list computed after the clear is released (`Mute and release`_).

The framer checks each pulse once more against the playing map before its STIM frame
starts (electrode enabled in the map, level at most C, current code times
``phase_width`` at most ``charge_limit``). A pulse that fails goes out as an IDLE frame
and raises the framer fault. A pulse whose electrode was disabled at run time after the
scheduler issued it also goes out as IDLE, but raises no fault, because a host write can
land between the two checks. The framer also starts no STIM frame while ``mute_o`` is
high.

Event log
---------

The event log is a 32-entry FIFO. Each entry holds the slot timestamp, an 8-bit code
and a 24-bit argument. The control unit takes at most one event per cycle. Fault
events go first, but when a fault was taken in the previous cycle and another event
waits, that event goes first. Within each of the two classes the sources take turns,
starting after the source that class served last. Of the 24 sources, 9 can offer a
fault (filterbank, loudness, framer, canceller, acoustic path, receiver output, watchdog
fault, map CRC and scrub double error), so an event on a source's port in cycle t is
taken by cycle t + 47 at the latest, and a fault event by cycle t + 17. A flood of fault events therefore delays each other event
by at most one cycle per fault taken ahead of it. The last four entries are kept for
fault records, the acoustic ones (0x85 to 0x88) included. A non-fault event that arrives with 28 or more entries in the log is
dropped, and a fault record is dropped only when the log holds 32. A dropped event is
still taken from its source and adds one to ``EVENT_COUNT.DROPPED``. A dropped fault is
still recorded in ``FAULT_STATUS`` and ``FAULT_TIME``, and an acoustic fault in
``AC_FAULT``, which its unit sets directly.

Each source holds its events until the control unit takes them, in the places the table
gives. An event that finds its place taken is dropped at the source and adds one to
``EVENT_COUNT.DROPPED``, and the held event keeps its argument. An event raised in the
cycle in which its place is emptied takes the place. Events that arise in the same cycle
for one place count the same way: one is kept and every other one is counted. A burst
from one source therefore leaves its first events in the log and the number of the
others in ``DROPPED``, and nothing is merged or lost without being counted. For example,
three back frames with CRC errors while the control unit does not take the supervisor's
events log one ``BtCrcError`` and add two to ``DROPPED``.

==========  ========================================================================
Source      Places
==========  ========================================================================
front end   one ``MicFlags``, one ``I2sSlip``, and the event on the port, which is
            loaded from them (``MicFlags`` first) whenever the port is free
beamformer  one ``MicsBothOut``, one ``BfReset``, and the event on the port, loaded
            (``MicsBothOut`` first) in a cycle in which the port is empty, outside the
            last step of a sample
filterbank  four ``FaultRamDed`` in a queue, one ``RamCorrected``, and the event on
            the port (faults first)
loudness    one ``FaultLoudness``
scheduler   one event of any of its three codes
framer      one ``FaultFramer``
supervisor  one of each of its five codes
binaural    one of each of its five codes
canceller   one of each of its three codes
acoustic    one ``RamCorrected`` and one ``FaultAcRam``
receiver    one of each of its three codes
control     one of each of its own events, as listed below
==========  ========================================================================

The control unit takes every event that a unit offers within a few cycles, so a source
drops an event only when several arise within those cycles.

====  ====================  ===================  =============================================
Code  Event                 Source               Argument
====  ====================  ===================  =============================================
0x01  ``MapAccepted``       control              0
0x02  ``MapRejected``       control              reason code in 12:8, index in 7:0
0x03  ``SwapCompute``       control              new compute bank in bit 0
0x04  ``SwapPlayout``       control              new playout bank in bit 0
0x10  ``MicFlags``          front end            exclusions in 7:6 (rear, front), flags in 5:0
0x11  ``MicsBothOut``       beamformer           0
0x12  ``I2sSlip``           front end            0 repeat, 1 drop
0x13  ``BfReset``           beamformer           bit 1 power divergence, bit 0 tap bound
0x20  ``PulseDropped``      scheduler            failed check in 11:8, electrode in 4:0
0x21  ``ListOverrun``       scheduler            ``FRAME_COUNT`` bits 23:0
0x22  ``ListPoisoned``      scheduler            ``FRAME_COUNT`` bits 23:0
0x30  ``LinkLost``          supervisor, control  0
0x31  ``LinkLocked``        supervisor           0
0x32  ``CmdDone``           supervisor           sequence in 7:4, opcode in 3:0
0x33  ``CmdFailed``         supervisor           sequence in 7:4, opcode in 3:0
0x34  ``BtCrcError``        supervisor           0
0x35  ``ImpDisable``        control              electrode in 4:0
0x40  ``RamCorrected``      filterbank           RAM in 23:22, address in 11:0
0x41  ``ScrubCorrected``    control              RAM in 23:22, address in 11:0
0x50  ``WatchdogFirst``     control              0
0x60  ``BinState``          binaural link        old state in 3:2, new state in 1:0
0x61  ``BinMismatch``       binaural link        our role in bit 0
0x62  ``BinCountJump``      binaural link        change of the shared count, signed
0x63  ``BinStep``           binaural link        step length G in cycles
0x64  ``BinMailLost``       binaural link        messages counted lost by one frame
0x65  ``TimedLate``         control              0 S passed at the check, 1 count jump,
                                                 2 count no longer valid
0x66  ``TimedCancel``       control              0
0x70  ``AcOverload``        receiver             ``AC_COUNTS.OVERLOADS`` after this overload
                                                 in 15:0
0x71  ``AcPathError``       filterbank           fitted-path index 64m + k in 6:0
0x72  ``AcGuardReset``      canceller            microphone in bit 0, cause in bit 1 (0 tap
                                                 distance, 1 power)
0x73  ``AcRestart``         canceller            microphone in bit 0
0x80  ``FaultRamDed``       filterbank, control  RAM in 23:22, address in 11:0
0x81  ``FaultMapCrc``       control              bank in bit 0
0x82  ``FaultLoudness``     loudness             channel
0x83  ``FaultFramer``       framer               electrode in 12:8, level in 7:0
0x84  ``FaultWatchdog``     control              0
0x85  ``FaultAcMpo``        receiver             magnitude of the interpolated sample in 23:0
0x86  ``FaultAcOverload``   receiver             ``AC_COUNTS.OVERLOADS`` after this overload
0x87  ``FaultAcRam``        acoustic             alignment RAM address in 7:0
0x88  ``FaultAcPath``       canceller            microphone in bit 0
====  ====================  ===================  =============================================

Codes from 0x80 up are fault records. Codes 0x85 to 0x88 are the acoustic faults. They
set ``AC_FAULT`` bits and never ``FAULT_STATUS`` bits, and they do not raise ``mute_o``.
The RAM identifier is 0 for the coefficient RAM, 1 for the history RAM and 2 for the
alignment RAM, whose address is in bits 7:0. ``AcRestart`` is logged each time a
canceller has loaded its fitted path, whatever started the load.

The failed checks of ``PulseDropped`` are 1 (map bank), 2
(electrode disabled), 3 (minimum interval), 4 (second pulse on the electrode in this
frame) and 5 (pulse count). The microphone flags are, from bit 0 up: front stuck, front
saturated, rear stuck, rear saturated, mismatch, and rear quieter. The unit documents
give the exact conditions.

The sources take their turns in this order: front end, beamformer, filterbank,
loudness, scheduler, framer, supervisor, binaural link, canceller, acoustic path,
receiver output, and then the control unit's
own events (map verdict, busy commit, compute swap, playout swap, watchdog first
expiry, watchdog fault, map CRC, scrub correction, scrub double error, impedance
disable, link loss by a soft reset, late timed commit, timed commit cancel). After a
reset each class starts with the front end.

Requests that meet
------------------

This section gives the outcome wherever two requests can meet on one address or
resource in the same cycle or while one of them is in progress.

APB write against a pending swap
    A ``MAP_STAGING`` write while ``SWAP_PENDING`` or ``CHECK_BUSY`` reads 1 ends with
    an error and writes nothing. The decision is made in the access cycle, so a write
    whose access phase falls in the cycle after the playout-side switch is performed.
    Writes to other registers are not affected by a swap.

Commit while a check runs
    A write of the commit key while a check runs or a swap is pending completes without
    an error but starts nothing. It is reported like a rejected check with reason 17
    (``RejBusy``) and index 0. ``MAP_STATUS`` shows ``LAST_ACCEPTED`` = 0 and
    ``LAST_REASON`` = 17, ``IRQ_STATUS.MAP_DONE`` is set and ``MapRejected`` is logged.
    The check or swap in progress goes on unchanged, and a check that finishes later
    writes its own result into ``MAP_STATUS``. When the busy commit falls in the cycle in
    which the check ends, the check's result is recorded first and the busy rejection
    one cycle later, so ``MAP_STATUS`` then shows reason 17 and the check's own result
    is found in the event log.

Host against the scrubber on one RAM word
    The host and the scrubber share the filterbank's port to the RAMs and are served one
    at a time. The host goes first, and the scrubber waits. If the host writes a word
    between the scrubber's read of that word and its corrected write-back, the write-back
    is cancelled, so older data cannot overwrite a host write. The scrubber
    reads the word again in its next sweep.

Scrub read against a tree write on one history word
    The filterbank does not let a scrub read of a history word happen in the cycle in which
    the half-band tree writes the same word on the other port. The scrub read is held off
    and granted in the next cycle, so it cannot return a mix of old and new data or
    raise a false double-bit fault. A scrub read granted one cycle before the tree
    writes the word returns the older word, and its write-back is dropped because the
    word has changed. A write-back takes the cycle from the tree, which writes one cycle
    later, so the tree never writes a word in the cycle of its write-back either. The
    RAM wrapper's checker asserts that the two ports never access one address in one
    cycle when either of them writes, and that no write-back lands on a word that the
    tree wrote after the scrub read it. During a pass the MAC reads both ports of the
    history RAM, so scrub accesses wait for the end of the pass and the tree for a
    cycle in which the MAC does not read.

Several event sources in one cycle
    One event is taken per cycle by the rule of `Event log`_. The
    others stay pending at their sources and are taken in later cycles, so nothing is
    lost and the log order follows the order in which events were taken. Their
    timestamps are the slot counter at the time they are taken.

Full event log
    See `Event log`_. Faults always reach ``FAULT_STATUS`` and ``FAULT_TIME``. A read of
    ``EVENT_DATA`` and a new entry in the same cycle are both performed.

Command queue against re-lock
    Host commands stay in the queue while the link is lost or relocking. A command that
    is waiting for its ack when the link is lost is not retried after the re-lock. It
    fails, because the implant may have executed it and the re-lock clears the number
    that would have caught a repeat. RELOCK frames do not enter the host queue, so a full
    queue does not delay a re-lock.

Run-time electrode disable in the same frame as a map swap
    A write to ``ELEC_DISABLE`` (or a new bit in ``ELEC_AUTO_DISABLE``) applies to both
    map views from the next cycle, whatever the swap state. The selector reads the mask
    once per pass, in the cycle after the last channel record. That cycle is 1,611
    cycles after the compute tick (phase 2,211), plus one cycle for each cycle in which
    a scrub write-back held the pass. A write whose access cycle comes before it leaves
    the electrode out of the list, and a write in that cycle or later does not. A list
    that was already being ranked may still hold it, and the scheduler drops any entry
    for it that issues later (``PulseDropped``, check 2), whichever map the entry came
    from. In n-of-m such a slot stays idle rather than going to the next channel in
    rank. The electrode's map enable bit is taken from the map the list was computed
    with for selection, and from the playing map at issue and in the framer. No STIM
    frame for a run-time disabled electrode starts from the slot after the write on.

Run-time disable against a pulse being issued
    The scheduler checks the disable mask at the slot tick and the framer one cycle
    later. When a write to ``ELEC_DISABLE`` or a new ``ELEC_AUTO_DISABLE`` bit lands
    between the two, the framer sends IDLE for that slot without a fault. A write that
    lands before the slot tick stops the pulse at the scheduler, which logs
    ``PulseDropped``.

Soft reset during a coefficient access
    The control unit holds the soft reset until a coefficient access has ended, so the
    access completes and the RAM word is written or read whole. A ``COEF_DATA`` access
    that starts while the soft reset or the history clearing runs ends with an error.

Fault in the same cycle as a host clear
    The fault wins. The sticky bit stays set, and because the clear re-armed
    ``FAULT_TIME``, it records the timestamp of this new occurrence. The clean CRC sweep
    required for release restarts.

Interrupt cause against a clear
    A cause and a write of 1 to the same ``IRQ_STATUS`` bit in one cycle leave the bit
    set. The same holds for ``ELEC_AUTO_DISABLE``.

Watchdog kick against expiry
    A kick in the cycle in which the count expires restarts the count, and the expiry is
    not counted.

Commit against a compute tick
    A check that finishes in the cycle of a compute tick makes its swap pending for the
    next compute tick, not this one.

Timed commit cancel against its swap
    A write of 1 to ``BIN_COMMIT_CTRL.CANCEL`` in the cycle of the compute tick that
    swaps the timed commit is ignored, and the swap goes on. A cancel in an earlier
    cycle wins, and that tick swaps nothing.

Mailbox read against a delivery
    When a message is delivered in the cycle of a read of ``BIN_MAIL_RX``, the read
    returns the old word, which counts as read and not as lost, and ``RX_VALID`` stays
    1 for the new word.

Mailbox write against the end of a message
    A write to ``BIN_MAIL_TX`` is decided on ``TX_BUSY`` in its access cycle. A write
    whose access cycle is the one in which ``TX_BUSY`` clears still sees 1 and ends
    with an error.

Host write of a fitted-path word against a canceller load
    The filterbank serves the host and the canceller's reads of the fitted paths one at
    a time, in cycles that the MAC leaves free, and the host goes first. When the write
    is served before the load reads the word, the canceller takes the new value. When
    the load read the word first, the canceller keeps the old value, and the new one
    takes effect at the next load of that path, which ``AFC_RESTART`` starts. A write
    always clears the word's bad mark. Because a load reads each word once, a load never
    sees a mix of old and new bits in one tap.

Acoustic fault against an ``AC_FAULT`` clear
    A fault strobe and a write of 1 to the same ``AC_FAULT`` bit in one cycle leave the
    bit set, and ``IRQ_STATUS.AC_FAULT`` is set as well. The receiver stays muted.

``AFC_RESTART`` against a guard reset
    Both ask the canceller to load the same fitted path. When they fall in the same
    sample, or the restart arrives while the guard reset's load runs, the canceller
    loads once. The guard reset is still logged (``AcGuardReset``), counted in
    ``AC_COUNTS`` and sets ``IRQ_STATUS.AC_EVENT``, and the load logs one ``AcRestart``.

Volume write during a ramp
    The applied volume turns toward the new value from where it is, by at most 128 per
    sample. A write during the unmute ramp does the same.

Guard reset or overload against its count
    ``AC_COUNTS`` counts a guard reset or an overload in the cycle of its strobe, also
    when it comes in the cycle of a read of ``AC_COUNTS``. The read then returns the
    count before it.
