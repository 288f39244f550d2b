Mutation testing
================

We check the strength of the unit testbenches by planting one-line faults in the
RTL and running each against the test that should catch it. These are deliberate
test faults. Each one is applied to a copy of the source tree in the build folder,
and the shipped RTL is never changed.

Draw and table
--------------

``scripts/mutants.py draw`` lists every logic line of the files named in
``dv/mutants/units.csv``, shuffles the control and the datapath lines separately with
``shuf`` from a fixed seed, and adds rows of each kind until it holds half of the 46
rows. The first operator of a fixed list that changes a line gives its fault (for
example ``==`` to ``!=``, ``<`` to ``<=``, ``1'b0`` to ``1'b1``, or a dropped ``!``).
A line whose text stands more than once in its file is skipped, because it could not
be found again after an edit. The rows go into ``dv/mutants/mutants.csv`` with the
old text, the new text and the test, and the table is committed before any run. A
draw never changes or drops a row that is already there.

The first 30 rows were drawn over the units of release 1.0. The binaural link added
its own share of six rows, three in control logic and three in datapath logic, drawn
from the link's files once its unit testbench first passed (rows 34 to 39). The draw
for that share named only the link's units, so the rows of release 1.0 stayed as they
were. Its control rows fell in the timed commit and the link's register block, which
the control testbench checks, and its datapath rows in the I2S resampler, so none of
them lay in ``rtl/bin``. Two control and two datapath rows were then drawn from the
files of ``rtl/bin`` alone (rows 40 to 43), so that the binaural link's own testbench
is measured too, and the table holds 40 rows.

The acoustic path added its share the same way, once the unit testbenches of the
canceller, the forward path and the receiver output passed. A prune first removed row
10, whose line in the map checker now stands four times, and a draw over the units of
release 1.2 brought the table back to 40 with row 44 in the framer. The draw for the
acoustic share then named only the units whose test is ``afc``, ``ac_path`` or
``rcv_out`` and sized the table at 46. Its three control rows fell in the canceller's
loader and event files (rows 45 to 47) and its three datapath rows in the receiver's
modulator and the band compressors (rows 48 to 50). Each of the three new testbenches
therefore holds rows of its own, and no further rows were drawn.

The RTL changes under the table, so ``scripts/mutants.py prune`` runs before a draw.
A row whose text has moved gets its new line number. A row whose line is gone moves
to ``dv/mutants/removed.csv`` with the reason, and the next draw brings the table
back to 40. ``make mutants`` refuses a table of any other size.

=====  =============  ===========================================================
Id     File           Why it left the table
=====  =============  ===========================================================
1      blw_bt_rx.sv   The chip phase now restarts on an edge of the
                      majority-voted line instead of the raw sample, so the
                      line is gone. Row 31 was drawn in its place.
6      blw_apb_regs   The address decode now reads the request register
       .sv            captured in the setup cycle, not ``paddr_i``, so the line
                      is gone. Row 32 was drawn in its place.
26     blw_envelope   The envelope gained a register stage for the fraction
       .sv            offset, and the row's reset line now stands seven times in
                      the file, so it cannot be placed. Row 33 was drawn in its
                      place.
10     blw_map        The checker gained the acoustic rules, and the row's reset
       _checker.sv    line now stands four times in the file. Row 44 was drawn in
                      its place.
=====  =============  ===========================================================

Run
---

``make mutants`` copies ``rtl``, the testbenches, the SRAM models, the test inputs
and the scripts into one folder per row, replaces the line and runs the row's unit
test with every seed in the simulator. Every unit simulation ends at its first error
report, so a checker that fails in every cycle leaves a log of a few lines. A row ends
in one of these states:

===================  ==============================================================
State                Meaning
===================  ==============================================================
killed               the test failed, and its simulation log holds the
                     simulator's report of an error, an assertion or the cycle
                     watchdog, with no compiler error in the logs
proved equivalent    the test passed and the proof named in
                     ``dv/mutants/equivalent.csv`` passed on this copy
waived               the test passed and ``dv/mutants/waivers.csv`` gives a reason
SURVIVED             the test passed, with no proof and no waiver
PROOF FAILED         the proof did not pass, did not run or did not finish
BUILD ERROR          the copy did not compile, which is never a kill
TIMED OUT            the test reached the runner's wall-clock limit of 900 s
NO VERDICT           the test failed without any report of a failed check (a
                     crash or a stop from outside)
===================  ==============================================================

The run fails on any survivor, failed proof, build error, time-out or run without a
verdict, and when more than two rows are waived. ``--only`` reruns a few rows by id.

A proof is an ``eqy`` script in ``dv/mutants/equiv``, run from the mutant's folder.
Its gold design is read from an untouched copy of ``rtl`` in the same folder and its
gate design from the mutated one, both with ``read_slang``. The unit is the top of
both, and a unit with interface ports is wrapped in a flat-port shell
(``noise_red_flat.sv``). Registers are matched by name and every partition is
proved by SAT induction, of depth 2 unless the script asks for more. A script can
leave a few registers unmatched, and then both copies of each sit inside the
partitions that read them (``39.eqy``). Only a run that prints a pass and leaves
eqy's ``PASS`` file counts, and a proof is stopped after 30 minutes and then fails.

Outcome
-------

The table below gives the state of every row in one run of the whole table with the
command of ``make mutants`` and ``--jobs 2``, on the RTL with the binaural link, its AGC
pairing and the I2S resampler. It took 14 minutes of wall-clock time.

====  =============  ==============================================================
Id    Test           Outcome
====  =============  ==============================================================
2     link_super     killed
3     map_checker    waived (see below)
4     scheduler      killed
5     map_checker    proved equivalent by ``equiv/5.eqy``
7     chan_select    killed
8     link_super     killed
9     scheduler      killed
10    map_checker    killed
11    control        killed
12    filterbank     killed
13    framer         killed
14    map_checker    killed
15    map_checker    killed
16    agc            killed
17    envelope_nr    killed
18    beamformer     killed
19    agc            killed
20    filterbank     killed by the idle checks of the MAC in reset and in the RAM sweep
21    filterbank     killed
22    decimator      proved equivalent by ``equiv/22.eqy``
23    lib_exp2       killed
24    loudness       killed
25    filterbank     killed by the result spacing check of an always-ready pass
27    decimator      killed
28    beamformer     killed
29    filterbank     killed
30    envelope_nr    proved equivalent by ``equiv/30.eqy``
31    scheduler      killed
32    control        killed
33    agc            waived (see below)
34    control        killed
35    control        killed
36    control        killed
37    i2s_resamp     killed
38    i2s_resamp     proved equivalent by ``equiv/38.eqy``
39    i2s_resamp     proved equivalent by ``equiv/39.eqy``
40    bin_link       killed
41    bin_link       killed
42    bin_link       proved equivalent by ``equiv/42.sby``
43    bin_link       killed by the check of the link's logged events against the model
====  =============  ==============================================================

Rows 40 to 43 were drawn after that run and have so far been run alone, with
``--only`` and the same command. The whole table has not been run since.

Rows 44 to 50 were run alone with ``--only`` and ``--jobs 3`` once they were drawn,
and each took no more than a few minutes of wall-clock time. Rows 45 to 47 were run
again with ``--only 45,46,47`` and ``--jobs 1`` after the two changes described below,
which took 83 s of wall-clock time, and rows 44 and 49 alone once their proofs were
written.

====  =============  ==============================================================
Id    Test           Outcome
====  =============  ==============================================================
44    framer         proved equivalent by ``equiv/44.sby``
45    afc            proved equivalent by ``equiv/45.eqy``
46    afc            killed by the event holder's checker of the extra place
47    afc            killed by the testbench's event count
48    rcv_out        killed
49    ac_path        proved equivalent by ``equiv/49.sby``
50    ac_path        killed
====  =============  ==============================================================

Row 44 sets the framer's ``check_done_q`` instead of clearing it when a slot's content
is taken. The flag is only read together with ``check_ok_q``, which the same capture
clears and which is set only in the cycle that also sets ``check_done_q``, so the
pulse decision cannot change at the framer's ports. ``equiv/44.sby`` is a miter of both
copies (``equiv/44_miter.sv`` around the flat shell ``equiv/framer_flat.sv``). Both
copies start in the same state, and the miter asserts that the ports and every
register but ``check_done_q`` agree and that neither copy holds ``check_ok_q`` without
``check_done_q``. The table of the current is mapped to logic first, because a ROM left
as a memory is free in the induction step. These assertions are inductive in one step,
so the proof runs k-induction of length 1, where the base case is the common start
state. It passes in about a minute. A base case of depth 3 had no verdict after ten
minutes, because it unrolls the two copies' charge multipliers. Run against a real
fault (``check_ok_q`` set instead of cleared at the capture), the proof fails on the
``check_ok_q`` comparison.

Row 45 lets the loader's loop run one step past the two microphones. That step only
writes one past the pending and ended flags, which does nothing, and the proof shows
that the loader's ports do not change. Run against a real fault in the same loop (the
ended flag set by an apply), the proof fails.

Row 46 builds one event holder too many in the canceller's event port. The copy
compiles, and the extra place reads its raise and take bits past the end of their
vectors, which gives x. Its checker then fails in every cycle from the first clock
after reset. Before the change to the unit runs, seed 1 kept the simulation going
with one report per cycle and wrote a log of 27 GB, and the runner ran out of memory
reading it. Now every seed ends at 45 ns with that one report, and the runner also
reads logs line by line.

Row 47 never marks an event as found, so the port offers no events. All three seeds of
``afc`` fail on the testbench's own event count ("0 events, expected 158" on seed 1).
The testbench used to print its failures with ``$display`` and end as a pass to the
simulator, which left the runner no error report to find. Every failure of the
canceller testbench now goes through ``$error``, as do a missed closed-loop target and
a skipped half of the test, so the run ends with the simulator's error line.

Row 49 narrows the cast of the band gain in the compressor from ``ReductionW + 1`` to
``ReductionW - 1`` bits. The gain is a 16-bit signed field, so the 26-bit cast keeps it
whole, and only the low 18 bits of the difference reach ``gain_q`` in any case. An eqy
proof of the whole compressor did not finish within ten minutes on the partition of
its multiplier, which the row does not touch. ``equiv/49.sby`` therefore cuts both
copies at the reduction stage, feeds them the same reduction, band and valid, and
proves by k-induction of depth 3 that ``gain_q`` and its valid agree, in about two
seconds. No bound from the map checker is assumed. Run against a real fault (the gain
cast to ``GainW - 1`` bits, which drops its sign), the base case fails at step 2.

The table of 46 rows has not been run whole, and ``make mutants`` therefore has no
result on it yet.

Rows 5, 22 and 30 turn a loop bound ``<`` into ``<=``. The extra step only reads
and writes one element past the end of an array, and an out-of-range write does
nothing in SystemVerilog, so the proofs show that the unit's ports do not change.

Row 38 narrows the constant that folds the resampler's kernel index about the middle
of its ROM. Twice the half length is 2048, and the folded index keeps only its low
eleven bits, in which 2048 and the narrowed constant (0) are the same. The proof
shows that the ROM index does not change.

Row 39 sets the reset value of the resampler's first-tap flag in the fetch stage. The
flag only matters to the accumulator together with the valid beside it, and the same
reset clears that valid, so a changed reset value is never used. The proof leaves the
first-tap flags and their valids of both stages unmatched and needs induction of
depth 5 to reach back past the two stages. Run against a real fault in the same
stages (the product valid reset to one), the proof fails, as it should.

Row 42 fills the low end of the link transmitter's shift register with ones
instead of zeros. The payload is shifted 39 times before the CRC replaces it, which
leaves the fill bits below the lowest payload bit, and the CRC is shifted 16 times
before the frame ends, which leaves them below the zeros loaded under the CRC. A frame
start reloads the whole register, so no fill bit is ever sent or taken by the CRC.
The partitioned check cannot show this. With the registers matched one to one, SAT
induction fails, because the chip enable can stall the index in a state that no frame
reaches, and PDR on the ports alone gave no verdict in 20 minutes. The proof is
therefore a SymbiYosys miter of both copies (``equiv/42.sby`` and
``equiv/42_miter.sv``). It asserts that the outputs, the chip index, the frame flag
and the CRC register agree, and that while a frame runs the two shift registers differ
in exactly the fill bits that the shifts since the last load brought in, a number
that follows from the chip index. With that invariant k-induction of depth 3 passes
in under a second. Run against a real fault (the first chip of a pair taken from the
second bit of the register), the proof does not pass. The runner takes a ``.sby``
proof the same way as an ``eqy`` one, and only its ``PASS`` counts.

Row 43 lets the binaural link raise ``BinMailLost`` in every cycle while it is
enabled, with an argument of 0. The testbench only counted the link's events, so it
passed. Every ``BinMailLost`` that the link logs must now carry a nonzero argument,
and at the end of a run the arguments of the logged events must appear, in order,
among the losses of the model's mail receiver. The same is checked for ``BinState``
against the changes of the link's ``STATE`` while enabled. An event that finds its kind
pending is dropped, and ``lost`` does not say which kind, so each drop on a side may
stand for one missing event of either kind. Both lists start again at a reset of
their side. ``BinMismatch``, ``BinCountJump`` and ``BinStep`` are still only counted.

Row 20 sets the reset value of the MAC's first pipeline valid. The filterbank
masks it at its own ports, because the history sweep after every reset holds off
any pass for far longer than the three cycles the false valid lasts. The MAC's
``busy_o`` is high in reset and for those cycles, though, so the filterbank
testbench now checks that the MAC is idle throughout the reset and the sweep.

Row 25 lets a channel start its first tap without a reserved output slot. Results
stay correct, because the channel then waits for a credit at its second tap, but
every channel loses a few cycles. The filterbank testbench now checks that an
always-ready pass with no sample written during it delivers results exactly one
channel length (64 cycles) apart. The testbench also runs two passes with the
output ready held low for 512 cycles from the tick, which use up the MAC's credits.

Row 33 is waived. It widens the negative saturation value of the AGC's output, so
that the value would read 0. The AGC only attenuates, because its applied log gain is
the negated attenuation, so the gain never scales a sample beyond its own magnitude and
the rounded product never falls below the most negative sample. The saturation value is
never returned, and no test can reach it. The partitioned equivalence check cannot carry
the exp2 unit's bound on its mantissa and shift across the pipeline registers.

Row 3 is waived. It sets the reset value of ``elec_enable_q`` in the map checker to
one, but the register is only read in the second half of an electrode step, and
the first half always loads it, so no test can see the change. The equivalence
check matches the register one to one with its gold copy, and its reset value
differs, so the partitioned proof cannot pass. A sequential proof that carries the
load-before-read ordering as an invariant has not been written.
