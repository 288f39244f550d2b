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

The block is far past 40,000 cells, and we still lay it out whole at full size from the
one config and SDC in ``syn/``, because the whole layout finishes in about 40 minutes on
a shared build machine. The acoustic units are therefore placed and routed together with
the rest of the block and get no runs of their own.

Results
-------

The figures below come from the design files of commit 146aa35, which raises the events
of registered strobes that fall in the first cycle of a soft reset and logs one
``LinkLost`` for a lock that ends in the access cycle of the ``SOFT_RESET`` write. It was
laid out anew rather than patched, so there are no ECO scripts. The block passes
``make pnr`` as a whole. The layout meets timing at both corners with no router DRC
violation, the synthesized netlist is proved equal to the RTL and the routed netlist to
the synthesized one, and the synthesized netlist leaves reset from X and passes
``boot_commit_run``. The whole ``make pnr`` took 12 minutes on an otherwise quiet machine
with 8 cores.

=====================================  ==============================================  =======
Check (make target)                    Figure                                          Result
=====================================  ==============================================  =======
Elaboration (``elab``)                 no latch, loop, undriven or multiply driven     pass
                                       net
Synthesis (``synth``)                  setup slack 0.014 ns by the layout estimate     pass
                                       at the slow corner
Layout (``pnr``)                       setup slack +2.408 ns slow, +6.923 ns fast      pass
                                       hold slack +0.359 ns slow, +0.254 ns fast
                                       0 router DRC violations, 0 wiring faults,
                                       power grid connected
Synthesized = RTL (``equiv``)          equivalent, 799 compare points, in 108 s        pass
Routed = synthesized                   equivalent register by register in 9.4 s        pass
(``equiv-layout``)
Reset from X (``gate-reset``)          10,243 checks over 4 slots, seed 1              pass
``boot_commit_run`` on the             every frame equal to the reference model,       pass
synthesized netlist (``gate-top``)     158 s
Routed = RTL, direct                   no answer within the 900 s budget               not in
(``pnr-signoff-direct``)                                                               the pass
=====================================  ==============================================  =======

``make synth`` was run on its own on commits a033f3d and 8206ef2, and as the first step
of the layout on 4b11bb2, 0e280c7 and 146aa35. Between a033f3d and 4b11bb2, the shift
and the crossovers of the forward path came to share one multiply-accumulate module. The
netlists before 0e280c7 have 49,900 registers, that of 0e280c7 has 49,901, and that of
146aa35 has 49,902, the new one being the control unit's record that the datapath reset
was already asserted in the cycle before.

=========================  ==============  ==============  ==============  ==============  ==============  ============
Figure (``make synth``)    a033f3d         4b11bb2         8206ef2         0e280c7         146aa35         Release 1.2
=========================  ==============  ==============  ==============  ==============  ==============  ============
Cells                      360,522         360,164         360,227         360,007         360,917         234,044
Area, macros included      6.124 mm²       6.127 mm²       6.121 mm²       6.115 mm²       6.123 mm²       4.16 mm²
Setup slack, estimate      0.045 ns        0.040 ns        0.002 ns        0.009 ns        0.014 ns        0.070 ns
=========================  ==============  ==============  ==============  ==============  ==============  ============

The latest path of the estimate on 146aa35 runs from the compute bank select of the map
swap (``u_control.u_swap.compute_bank_q``) into the noise reduction's attenuation product
(``u_noise_red.atten_product_q``). On 0e280c7 it ran inside the shared multiply-accumulate
of the frequency shift, from ``u_shift.u_mac.product_first_q`` into ``acc_q``, as on
4b11bb2.
On 8206ef2, which was not laid out, it ran in the envelope unit, from ``re_square_q``
into ``energy_q``, with only 2 ps to spare by the estimate. As in earlier releases the
estimate is pessimistic against the layout.

Synthesis times the slow corner only. The fast corner is timed after layout. The new
units account for most of the growth (cells and area of 4b11bb2):

=================  ========  ===========  =============================================
Unit               Cells     Area (mm²)   Note
=================  ========  ===========  =============================================
``blw_afc``        59,187    0.975        taps and fitted copies of both cancellers and
                                          the 128-word reference history in flops
``blw_ac_path``    52,539    0.787        includes the 256x32 macro (0.049 mm²)
``blw_rcv_out``    10,290    0.159
=================  ========  ===========  =============================================

In the canceller, the tap and fitted-copy arrays (2 x 64 words of 24 bits each) and the
history (128 x 24 bits) account for about three quarters of the unit's gates. They are
flops because a finished load is applied to all 64 taps of a microphone in one cycle.

The elaboration check printed one warning on both commits: the modulator of the receiver
reads its feedback table with a two-bit weight code, and code 3 lies past the table's
three columns. Code 3 is never loaded after reset, but simulation gives x there and the
netlist may give any value. The RTL has since been changed to map every other code to the
nominal column, and ``make elab`` prints no warning on 8206ef2 and 0e280c7.

Die size and layout attempts
----------------------------

The acoustic path took the block from 4.16 to 6.13 mm² of cells and macros, so the die
grew from 2.8 mm to 3.5 mm on a side (``DIE_AREA`` in ``syn/config.mk``). This keeps
the placement at about 49 % utilization, close to that of release 1.2. The three macros
still sit in one row under the top edge of the core, and the 256x32 macro is placed to
the right of the other two, with the same 60 µm gap and its own power straps.

The acoustic path needed two layouts, and 0e280c7 and 146aa35 were each laid out once
with the settings of the second:

======================  ========  =============  =============  ================  ========
Layout                  Hold      Setup slack    Hold slack     Hold buffers      Result
                        margin    slow / fast    slow / fast
======================  ========  =============  =============  ================  ========
a033f3d                 0.2 ns    +2.620 /       -0.003 /       36,871            fail
                                  +6.797 ns      +0.121 ns
4b11bb2                 0.3 ns    +1.437 /       +0.152 /       48,802            pass
                                  +6.765 ns      +0.259 ns
0e280c7                 0.3 ns    +1.841 /       +0.301 /       48,851            pass
                                  +6.573 ns      +0.238 ns
146aa35                 0.3 ns    +2.408 /       +0.359 /       49,006            pass
                                  +6.923 ns      +0.254 ns
======================  ========  =============  =============  ================  ========

The first layout missed hold by 3 ps at the slow corner, from ``paddr_i[5]`` into the
address register of the host port (``u_control.u_regs.addr_q[5]``). The clock reaches that
register 1.64 ns after the port at the slow corner, against a minimum input delay of
0.5 ns, so the repair has to add about 1.2 ns of data delay behind the port. Repair left
0.200 ns after global routing, and the detailed routes took all of it. The next two
address bits were at +0.09 and +0.21 ns. Release 1.0 saw the same loss on the write-data
inputs (up to 0.22 ns), so the second layout keeps 0.3 ns in hand
(``HOLD_SLACK_MARGIN``). The load enable in front of the register stays, because it is the
request capture of the host port, and a register with no logic in front of it would
still need the same delay.

Hold repair
-----------

The layout repairs hold at both corners with 0.3 ns kept in hand (``HOLD_SLACK_MARGIN``
in ``syn/config.mk``). On 146aa35, after clock tree synthesis 48,064 endpoints were short
of the margin, and the repair inserted 47,825 buffers. After global routing it inserted
1,181 more, for 2,347 endpoints that the routes had pushed back under the margin. The
routed netlist has 434,980 cells besides the macros (fill cells are not in it), so the
49,006 hold buffers are 11.3 % of it. The earlier rows count the cells of the routed
block besides the fill cells and the macros:

===========================================  =========  ==============  ============
Layout                                       Margin     Hold buffers    Of the cells
===========================================  =========  ==============  ============
Release 1.2                                  0.2 ns     22,130          9.5 %
a033f3d, acoustic path                       0.2 ns     36,871          8.7 %
4b11bb2, acoustic path                       0.3 ns     48,802          11.1 %
0e280c7                                      0.3 ns     48,851          11.1 %
146aa35                                      0.3 ns     49,006          11.3 %
===========================================  =========  ==============  ============

Setup slack at the slow corner fell from +2.620 to +1.437 ns between the two layouts,
which differ in the margin and in the forward path's shared multiply-accumulate. We did
not run them apart to tell which change cost the slack. The worst setup path of the
second layout ends in the map sweep (``u_control.u_sweep.clean_q``), that of 0e280c7
in the read data register of the host port (``u_control.u_regs.rdata_q[1]``), and that of
146aa35 in the CRC register of the map sweep (``u_control.u_sweep.u_crc.state_q[24]``). The hold
buffers stay well above the aim of 5 % of the cells, and the known issues in the README
list this.

Equivalence
-----------

The reference is the RTL as synthesis reads it, written out unoptimized and without the
assertions. The checker compares the 41 output bits and the 758 input pins of the three
SRAM macros, which are compared at their pins and not looked into. Registers are matched
freely, not one to one, because synthesis merges and removes them (51,449 bits in the
reference against 49,900 in the netlist). The claim is one way: every power-up state of
the netlist behaves as some power-up state of the RTL. This also covers the registers
that no reset sets and that synthesis turned into constants.

An x in the RTL (three are reported, two in ``blw_top`` and one in the event log's
granted event) is not taken as a don't-care, so the netlist has to agree whatever value
the x takes. Only the checker's exit 0 counts as a pass. A run that ends without an
answer within its budget of 900 s fails like a difference does.

Synthesis writes its intermediate stages next to the netlist, and the checker reads them
as hints. They guide the search and nothing in them is taken as proved.

The proof of the synthesized netlist with the acoustic path first did not finish. We
ran it four times on a033f3d and 4b11bb2, with the stages as hints, while the layout or
the netlist simulation used the other cores, and once each on 0e280c7 and 146aa35 with
the machine to itself:

==========  ==========  =========  ============  ======================================
Netlist     Threads     Wall       CPU           Outcome
==========  ==========  =========  ============  ======================================
a033f3d     1           900 s      257 s or      no answer, 49,312 compare points open
                                   less
a033f3d     3           888 s      647 s         no answer, 49,230 compare points open
4b11bb2     3           891 s      1,359 s       no answer, 49,226 compare points open
4b11bb2     3           1,369 s    2,221 s       no answer, no relation between the
                                                 registers found (budget raised to
                                                 1,380 s, outside the pass)
0e280c7     8           98 s       331 s         equivalent, all 799 compare points,
                                                 7.1 GB at most
146aa35     8           108 s      not kept      equivalent, all 799 compare points
==========  ==========  =========  ============  ======================================

None of the three runs on a shared machine whose reports were kept had started comparing
points when its budget ran out. The netlists of 4b11bb2 and 0e280c7 differ in a few
small RTL changes (157 cells in the count), so the earlier misses most likely came from
the shared machine rather than the netlist. We have not run 4b11bb2 again on a quiet
machine to show it. A run on a shared machine can still end without an answer within the
900 s budget, and it then fails.

The routed netlist is proved equal to the synthesized one register by register, because
the layout moves no register. The floorplan step of the flow removes unused instances,
and with the acoustic path that took out two registers whose outputs nothing reads (a
valid flag of the log2 in the forward path's limiter and one of the beamformer's margin
exp2), so the routed netlist of 146aa35 has 49,900 registers against 49,902 (0e280c7 had
49,899 against 49,901). The proof paired all the others and passed. Together with a proof of the synthesized netlist against
the RTL, this makes the same one-way claim for the routed netlist. Without the first
proof the second one shows only that the layout did not change the logic.

The direct proof of the routed netlist against the RTL is not part of the pass of
``make pnr``, and it runs on its own as ``make signoff-direct``. On 0e280c7 it ended
with no answer after 894 s of its 900 s budget (1,373 s of processor time on 8 threads,
while a CI run shared the machine), having found no relation between the registers, as
on release 1.1. The two proofs above make the same claim for the routed netlist.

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
quiet, with no APB transfer and the PDM, I2S, back-telemetry and binaural lines low.

The testbench checks two things against the specification:

* During the reset and the two cycles of the reset synchronizer, the outputs hold their
  reset values (``pready_o``, ``pslverr_o``, ``prdata_o``, ``irq_o``, ``pdm_clk_o``,
  ``link_tx_o``, ``bin_tx_o``, ``rcv_pdm_o`` and ``rcv_en_o`` at 0, ``mute_o`` at 1).
* For four slots after the release (10,240 cycles), ``mute_o``, ``irq_o``, ``pready_o``,
  ``pslverr_o``, ``link_tx_o``, ``pdm_clk_o``, ``bin_tx_o``, ``rcv_pdm_o`` and
  ``rcv_en_o`` are 0 or 1 in every cycle. ``mute_o`` stays 1 because no map has been
  loaded, and ``rcv_pdm_o`` and ``rcv_en_o`` stay 0 because the acoustic path is off.

Up to release 1.2 the testbench left the binaural and receiver ports unconnected, so
``bin_rx_i`` floated and those outputs were not checked. This release connects and checks
all of them. The netlists of a033f3d, 4b11bb2 and 0e280c7 passed with seed 1. No output
stayed unknown, so no unreset register had to be traced. The SRAM models start with
random words drawn from the seed, not with x, so this run does not show what a read of an
uncleared word would do. The filterbank and the acoustic path clear their RAMs after
every reset before they read them.

To make sure that the checks can fail, deliberate test bugs were planted in copies of the
synthesized netlists. They are not part of the design.

===========================================  ==============================================
Deliberate test bug (copy of the netlist)    Outcome
===========================================  ==============================================
The mute register takes its own output as    ``gate-reset``: ``mute_o`` stays x and all
its next value, so no reset reaches it       10,243 checks fail.
(release 1.1)                                ``equiv-layout``: not equivalent, at the mute
                                             register's data input.
                                             ``equiv`` against the RTL: not
                                             equivalent, at ``mute_o``.
The receiver enable register takes its own   ``gate-reset``: ``rcv_en_o`` stays x and all
output as its next value (4b11bb2)           10,243 checks fail.
===========================================  ==============================================

Top-level test on the netlist
-----------------------------

The top-level harness of :doc:`verification` builds on the synthesized netlist with the
kit's cell models in place of the RTL. The bound checkers and the testbench probe are not
part of a netlist build, so their assertions do not run, and the audio samples and pass
stages that the probe reports are not compared. Every forward frame is still checked by
the implant model and the scoreboard and compared with the reference model. A netlist
build also leaves out the VPI access to the map banks, which only fault tests use.

``boot_commit_run`` loads the coefficients and a CIS map of eight channels, commits it,
and runs 400 slots with the implant's checks and the scoreboard on. On the netlists of
4b11bb2 and 0e280c7 it ran 1,228,884 cycles and compared 480 frames (401 of them STIM)
with the reference model, with no mismatch, and matched all 778 host responses (245 s
and 132 s). This
simulation is two-state and starts from random register values, as the harness does on
the RTL. The reset from unknown values is covered by the testbench above.

The harness of 4b11bb2 did not build on a netlist. Its acoustic tests found the alignment
RAM's model through a table of scopes that only the lint and coverage simulator
provides. The harness now names that RAM by its scope, as the other fault tests do, so
the run above used the harness of the later commit ba3592e with the netlist of 4b11bb2.

``boot_commit_run`` keeps the acoustic path off. To see the new units working in gates we
also ran ``ac_latency`` on the same build, outside the pass. At the ports the receiver
output reached half its amplitude 2.786 ms after the sound started (the target is 4 ms),
and ``rcv_pdm_o`` and ``rcv_en_o`` equalled the acoustic model in all 942,096 cycles
compared. The test still fails, because its two checks on the receiver samples need the
testbench probe and found no samples to compare.

What was not run
----------------

* Other top-level tests on the netlist. Each takes about as long as
  ``boot_commit_run`` and can be run by the same build with ``TOP_TEST``.
* Netlist simulation with timing (SDF back-annotation). The static timing of the layout
  at both corners stands for it.
* The reset from X on the routed netlist, with a 16-cycle reset and with seeds 2 and 3.
* Equivalence at reduced sizes or unit by unit, which the whole-block proof no longer
  needs on a quiet machine.
* A layout of the RTL after 0e280c7. Later changes to ``rtl/`` are not covered by these
  figures.
