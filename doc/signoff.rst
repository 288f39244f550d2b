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

Every figure below comes from one commit of the RTL (6924e63), the first with the
paired-tap filterbank, the next-slot playout and a clock with separate setup (0.25 ns)
and hold (0.05 ns) uncertainty. We synthesized it, laid it out and ran each check on
that same commit with ``make pnr``. The synthesized netlist has 201,058 cells, 26,214 of
them registers (3.65 mm² of cells), plus the two SRAM macros. The routed netlist has
233,386 cells without the fill cells. The layout added 18,393 hold buffers, against
some 27,000 when the setup uncertainty also applied to hold.

==================================  =================================================  =======
Check (make target)                 Figure                                             Result
==================================  =================================================  =======
Synthesis (``synth``)               setup slack 0.025 ns by the layout estimate        pass
Layout (``pnr``)                    setup slack 0.778 ns slow, 2.384 ns fast           pass
                                    hold slack 0.257 ns slow, 0.137 ns fast
                                    0 router DRC violations, 0 wiring faults
Synthesized = RTL (``equiv``)       equivalent in 243 s, 4.1 GB                        pass
Routed = synthesized                equivalent register by register in 19 s, 0.9 GB    pass
(``equiv-layout``)
Reset from X (``gate-reset``)       10,243 checks over 4 slots, seed 1                 pass
``boot_commit_run`` on the          still running after 30 minutes when this was       open
synthesized netlist (``gate-top``)  written, see below
Routed = RTL, direct                not run in this sign-off, see below                not in
(``pnr-signoff-direct``)                                                                the pass
==================================  =================================================  =======

``make synth`` and the synthesis step of ``make pnr`` run the same recipe, and the
figure above is from the latter. The other make targets are those of the sign-off make
files in ``tools/``, started by ``make pnr``. On a build machine shared with other jobs
(a load of 40 to 65 on 8 cores) synthesis took 2.5 minutes, the layout 19 and its
check 5, and the two equivalence proofs 4.5 minutes together.

The top-level test on the synthesized netlist had not finished when this sign-off was
written. On the previous release it took 85 s, and here it ran for more than 30 minutes
on the loaded machine without a result, so ``make pnr`` has not yet passed as a whole on
this commit. Every other step of it passed.

Equivalence
-----------

The reference is the RTL as synthesis reads it, written out unoptimized and without the
assertions. The checker compares the 38 output bits and the 604 input pins of the two
SRAM macros, which are compared at their pins and not looked into. Registers are matched
freely, not one to one, because synthesis merges and removes them (27,006 bits in the
reference against 26,214 in the netlist). The claim is one way: every power-up state of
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
kit's cell models in place of the RTL. Only the design files change. The bound checkers
are not part of the netlist, so their assertions do not run here.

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
