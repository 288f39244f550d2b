Sign-off of the netlists
========================

A release of ``blw_top`` is laid out whole by ``make pnr``. Synthesis runs at the slow
corner, the stock OpenROAD flow places and routes the netlist, and a final check reads
the slack at the slow and fast corners, the router's DRC count, opens and the power grid.
Three more checks tie the netlists back to the RTL. The equivalence checker proves the
synthesized and the routed netlist equal to the RTL. The synthesized netlist is started
with every register unknown and must leave the block reset with every control output
known. Finally the top-level harness runs one test on the synthesized netlist. The tools
behind each step and their versions are listed in ``tools/README.rst``.

Results
-------

Every figure below comes from one commit of the RTL (7fbff1f). We synthesized it, laid it
out and ran each check on that same commit. The only RTL change since then folds the two
single-macro branches of the 1P RAM wrapper into one, and the block instantiates neither
of them. The synthesized netlist has 198,543 cells, 25,984 of
them registers, plus the three SRAM macros. The routed netlist has 239,963 cells without
the fill cells.

==================================  =================================================  =======
Check (make target)                 Figure                                             Result
==================================  =================================================  =======
Layout (``pnr``)                    setup slack 0.630 ns slow, 2.381 ns fast           pass
                                    hold slack 0.219 ns slow, 0.159 ns fast
                                    0 router DRC violations, 0 wiring faults
Synthesized = RTL (``equiv``)       equivalent in 267 s, 4.0 GB                        pass
Routed = synthesized                equivalent register by register in 27 s, 1.0 GB    pass
(``equiv-layout``)
Routed = RTL, direct (``equiv``)    no answer within 900 s, 22,913 points open         fail
Reset from X (``gate-reset``)       10,243 checks over 4 slots, seeds 1, 2 and 3       pass
Reset from X, 16-cycle reset        10,258 checks                                      pass
Reset from X, routed netlist        10,243 checks                                      pass
``boot_commit_run`` on the          1,231,404 cycles, 481 frames (401 STIM), 61        pass
synthesized netlist (``gate-top``)  playing frames scored, 782 checks, 0 errors
==================================  =================================================  =======

The make targets are those of the sign-off make files in ``tools/``, started on the
results of ``make pnr``. The layout took 12 minutes and ``boot_commit_run`` 85 s
after a build of about 30 s.

Equivalence
-----------

The reference is the RTL as synthesis reads it, written out unoptimized and without the
assertions. The checker compares the 38 output bits and the 890 input pins of the three
SRAM macros, which are compared at their pins and not looked into. Registers are matched
freely, not one to one, because synthesis merges and removes them (26,790 bits in the
reference against 25,984 in the netlist). The claim is one way: every power-up state of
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

The direct proof of the routed netlist against the RTL did not finish within 900 s. The
layout adds about 41,000 buffers and resized cells, so the search has more to undo. A
second run that also took the synthesized netlist as a hint left 768 points open after
900 s, which is still a failure. We
prove the routed netlist in two steps instead. The routed netlist equals the synthesized
one register by register, because the layout moves no register, and the synthesized
netlist equals the RTL as above. Together the two steps make the same one-way claim for
the routed netlist. The direct proof stays in the flow and is listed as a known issue.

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
the synthesized netlist. It is not part of the design.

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
* The other top-level tests on the netlist. Each takes about as long as
  ``boot_commit_run`` and can be run by the same build with ``TOP_TEST``.
* Equivalence at reduced sizes or unit by unit. The whole block fitted in one run.
