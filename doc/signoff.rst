Sign-off of the netlists
========================

A release of ``blw_top`` is laid out whole by ``make pnr``. Synthesis runs at the slow
corner, the stock OpenROAD flow places and routes the netlist, and a final check reads
the slack at the slow and fast corners, the router's DRC count, opens and the power grid.
Three more checks tie the netlists back to the RTL. The equivalence checker proves the
synthesized netlist equal to the RTL and the routed netlist equal to the synthesized
one. The synthesized netlist is started with every register unknown and must leave the
block reset with every control output known. Finally the top-level harness runs one
test on the synthesized netlist. ``make pnr`` passes only if every one of these passes. The tools
behind each step and their versions are listed in ``tools/README.rst``.

Results
-------

Every figure below comes from one ``make pnr`` on the design files of commit 3b40c2d,
which finishes the binaural link: the linked AGC paired from the state of both frames,
the AGC with one wide add per pipeline stage, the I2S path read through the fractional
resampler, the shared chip decoder of both receivers and the event log's records behind
the RAM wrapper. The later changes to ``rtl/`` until this release add bound checkers and
formal checkers only, which synthesis does not read. The run passed as a whole. The
synthesized netlist has 234,044 cells, 31,277 of them registers (4.16 mm² of cells), plus
the two SRAM macros. Release 1.1 had 218,858 cells and 29,004 registers. Most of the
growth is in the front end (46,997 cells against 31,264), which now holds the resampler's
64-word buffer in flops, its two multipliers and its loop.

==================================  =================================================  =======
Check (make target)                 Figure                                             Result
==================================  =================================================  =======
Synthesis (``synth``)               setup slack 0.070 ns by the layout estimate        pass
Layout (``pnr``)                    setup slack 3.462 ns slow, 7.296 ns fast           pass
                                    hold slack 0.318 ns slow, 0.155 ns fast
                                    0 router DRC violations, 0 wiring faults
Synthesized = RTL (``equiv``)       equivalent                                         pass
Routed = synthesized                equivalent register by register in 18.3 s         pass
(``equiv-layout``)
Reset from X (``gate-reset``)       10,243 checks over 4 slots, seed 1                 pass
``boot_commit_run`` on the          every frame equal to the reference model,          pass
synthesized netlist (``gate-top``)  150 s
Routed = RTL, direct                not run in this sign-off, see below                not in
(``pnr-signoff-direct``)                                                                the pass
==================================  =================================================  =======

The latest path of the synthesis estimate in this run goes from the valid flag of the
rear half-band decimator's product stage into its accumulator (``u_rear_hb.acc_q``), at
0.070 ns. A separate ``make synth`` on the RTL with the split AGC, before the resampler
was wired, gave 0.012 ns, with the latest path from the map swap's bank select through
the map view, the variable shift of the AGC's slow detector and its add into
``u_agc.slow_q``. The AGC's old latest path (variable shift, rounding add and saturation
in one stage, 0.257 ns in release 1.1) is gone, because each of those operations now has
its own stage. The estimate is pessimistic against the layout, which closes with 3.462 ns
at the slow corner. On a build machine shared with other jobs the whole of ``make pnr``
took 16 minutes.

Hold repair
-----------

The layout repairs hold at the fast corner with 0.2 ns kept in hand
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), the flow's usual margin. Release 1.0 kept
0.3 ns, because routed wires took up to 0.22 ns off the repaired slack of four paths
from ``pwdata_i`` into the map banks. The host port now loads the request into a
register in the setup cycle, so no input port reaches a map bank or register flop
through logic, and the 0.2 ns margin holds.

The repair still inserts many buffers (both repair passes counted). We ran the layout
four times on the way to this release:

===========================================  =========  ==============  ============
Layout                                       Margin     Hold buffers    Of the cells
===========================================  =========  ==============  ============
Wider samples and registered host port       0.3 ns     27,187          12.9 %
Same RTL                                     0.2 ns     18,997          9.0 %
Release 1.1, with the binaural link          0.2 ns     20,917          9.6 %
This release                                 0.2 ns     22,130          9.5 %
===========================================  =========  ==============  ============

Before repair the router's timer finds about 21,600 endpoints short of the margin. The
largest shortfall (0.91 ns) is at the I2S pin synchronizer behind its input port, and
the total of 21 ns over 26,000 endpoints means that nearly all of them are flop-to-flop
paths a few picoseconds short of the margin at the fast corner. The hold buffers stay
above the aim of 5 % of the cells, and the known issues in the README list this.

Equivalence
-----------

The reference is the RTL as synthesis reads it, written out unoptimized and without the
assertions. The checker compares the 39 output bits and the 604 input pins of the two
SRAM macros, which are compared at their pins and not looked into. Registers are matched
freely, not one to one, because synthesis merges and removes them (on the previous
release 27,006 bits in the reference against 26,214 in the netlist). The claim is one way: every power-up state of
the netlist behaves as some power-up state of the RTL. This also covers the registers
that no reset sets and that synthesis turned into constants.

An x in the RTL (two are reported, both in ``blw_top``) is not taken as a don't-care, so
the netlist has to agree whatever value the x takes. Only the checker's exit 0 counts as
a pass. A run that ends without an answer within its budget of 900 s fails like a
difference does.

Synthesis writes its intermediate stages next to the netlist, and the checker reads them
as hints. They guide the search and nothing in them is taken as proved. They are needed
in practice, because the same proof of the synthesized netlist without them ended with
74 points open after 900 s. The stages do not change the netlist. A run with them and a
run without them gave the same netlist, byte for byte.

The direct proof of the routed netlist against the RTL is not part of the pass of
``make pnr``. On the previous release it ended with no answer after its 900 s budget
(22,913 points open), because the layout adds tens of thousands of buffers and resized
cells and the search has more to undo. A second run that also took the synthesized
netlist as a hint left 768 points open after 900 s. An undecided proof is a failure, not
a pass, so we prove the routed netlist in two steps instead. The routed netlist equals
the synthesized one register by register, because the layout moves no register, and the
synthesized netlist equals the RTL as above. Together the two steps make the same
one-way claim for the routed netlist. The direct proof can still be run on its own with
``make signoff-direct``, and its outcome is not counted.

Note what these proofs leave out. The block has one clock, so the checker's guard
against clock-domain crossings has nothing to check, and the asynchronous inputs are
compared as plain inputs ahead of their synchronizers. The SRAM macros are trusted at
their pins.

Reset from unknown state
------------------------

The testbench ``dv/gate/tb_gate_reset.sv`` runs the synthesized netlist with the kit's
cell models, with timing off and with every flip-flop at x. The clock runs for eight
cycles before ``rst_ni`` falls, and the outputs are still unknown then. The reset is held
for one clock edge, which is the shortest block reset that :doc:`interface` allows
(section "Block reset"). A longer one can be set with ``RESET_CYCLES``. All inputs stay
quiet, with no APB transfer and the PDM, I2S and back-telemetry lines low.

The testbench checks two things against the specification:

* During the reset and the two cycles of the reset synchronizer, the outputs hold their
  reset values (``pready_o``, ``pslverr_o``, ``prdata_o``, ``irq_o``, ``pdm_clk_o`` and
  ``link_tx_o`` at 0, ``mute_o`` at 1).
* For four slots after the release (10,240 cycles), ``mute_o``, ``irq_o``, ``pready_o``,
  ``pslverr_o``, ``link_tx_o`` and ``pdm_clk_o`` are 0 or 1 in every cycle, and
  ``mute_o`` stays 1 because no map has been loaded.

No output stayed unknown, so no unreset register had to be traced. The four-state cell
models are pessimistic about x, so a known output here is not an artifact of the
simulation. The SRAM models start with random words drawn from the seed, not with x.
This run therefore does not show what a read of an uncleared word would do. The
filterbank clears both RAMs after every reset before it reads them.

To make sure that both checks can fail, a deliberate test bug was planted in a copy of
the synthesized netlist of the previous release. It is not part of the design, and it
was not repeated on this release.

=========================================  ==============================================
Deliberate test bug (copy of the netlist)  Outcome
=========================================  ==============================================
The mute register takes its own output as  ``gate-reset``: ``mute_o`` stays x and all
its next value, so no reset reaches it     10,243 checks fail.
                                           ``equiv-layout``: not equivalent, at the mute
                                           register's data input.
                                           ``equiv`` against the RTL: not
                                           equivalent, at ``mute_o``.
=========================================  ==============================================

Top-level test on the netlist
-----------------------------

The top-level harness of :doc:`verification` builds on the synthesized netlist with the
kit's cell models in place of the RTL. The bound checkers and the testbench probe are not
part of a netlist build, so their assertions do not run, and the audio samples and pass
stages that the probe reports are not compared. Every forward frame is still checked by
the implant model and the scoreboard and compared with the reference model. A netlist
build also leaves out the VPI access to the map banks, which only fault tests use.

``boot_commit_run`` loads the coefficients and a CIS map of eight channels, commits it,
and runs 400 slots with the implant's checks and the scoreboard on. This simulation is
two-state and starts from random register values, as the harness does on the RTL. The
reset from unknown values is covered by the testbench above.

What was not run
----------------

* Netlist simulation with timing (SDF back-annotation). The static timing of the layout
  at both corners stands for it.
* The reset from X on the routed netlist, with a 16-cycle reset and with seeds 2 and 3.
  The previous release passed each of them, and this release ran seed 1 on the
  synthesized netlist only.
* The direct proof of the routed netlist against the RTL (``make signoff-direct``).
* The other top-level tests on the netlist. Each takes about as long as
  ``boot_commit_run`` and can be run by the same build with ``TOP_TEST``.
* Equivalence at reduced sizes or unit by unit. The whole block fitted in one run.
