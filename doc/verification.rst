Saverne-L2 Verification and Implementation
==========================================

The block is verified by unit testbenches of its hardest units, a top-level testbench with MESI
L1 models, an AXI4 memory model, an io AXI4 master and a transaction-level reference model,
coverage of the RTL and of the test plan, planted faults, SymbiYosys proofs at the formal build
and rumur models of the protocol. It is implemented with the OpenROAD flow on the ASAP7
platform. This chapter gives the method of each step and the runs behind the figures of the
README.

Test flow
---------

The test command is ``make ci``. It runs lint and elab, then the unit tests, then the top-level
lists of both builds side by side, then the coverage report and the planted faults, and ends with
the line that counts the top-level tests of both builds. The unit and top-level tests of ``make ci``
are built with Verilator's line, branch and cover-point coverage, so the coverage report comes
from the tests that CI runs anyway. ``make test`` builds the same tests without coverage.

The top-level testbench is built once per configuration, and every test of that configuration
runs on the one binary. Verilator's split files are compiled ungrouped (``--output-groups 0``), so
that every make job has work. The test sequences are initial processes that Verilator emits as
one coroutine of about 100,000 lines, which it cannot split, so ``dv/run_tests.py`` compiles the
files that hold only initial processes at -O0 and the rest of the model at Verilator's -Os. On
CfgSmall that file took more than 850 s of CPU at -Os and 45 s at -O0. When ccache is installed,
make hands it to every Verilator build with the tree as its base directory, so the unit builds,
the top-level builds and the planted faults share one cache, and a planted fault recompiles only
the generated files whose text it changes.

A row of a top-level list gives the test's name, configuration, seed, plusargs and expected
outcome. The outcome is ``pass``, or ``known <metric>: <reason>`` for a row whose named metric
misses its limit, with the figures of the Known issues section of the README. A run of a known
row counts as a known issue only when it ends with its TEST FAILED line and exit status 0, the
METRIC line of the named metric reads FAIL, and every error of the run is a miss of that metric.
Any other error, a bank checker finding, an assertion or simulator stop, a run with no verdict, a
time-out or a missing binary fails the row. A known row that passes counts as passed, and known
issues are counted apart from the passed and failed tests.

``python3 dv/run_tests.py --seeds 1011-1100`` runs every row that ``--filter`` selects once per
seed, in place of the seed of its row, and names each run ``row@seed``. CI runs the rows with their
own seeds, so a seed sweep adds no row to the lists.

The random rows were swept on CfgSmall and CfgSmallIo with ``--jobs 2``. Every checker failure of the io
rows was a gap of the reference model, each where the design kept to the Interface Specification:
io writes whose bytes fell into poisoned words, stores into the bytes of a pending io write, io
writes that an INV dropped with the line, and lines whose failed write-back was not recorded. The
model was fixed and the failing runs were repeated on it. Four of those seeds are now rows of the
io list. The io rows on seeds 1001 to 1040 ran before the fixes, and the runs that passed then were
not repeated. The io_mix_small_2 runs that fail only on their reach count of
``command_with_error`` show that its write error rate leaves some seeds without such a command,
and they are not failures of the design or the model.

.. list-table:: Seed sweep
   :header-rows: 1

   * - rows
     - configuration
     - seeds
     - runs
     - result
   * - random_small_1 to 4, random_errors_small
     - CfgSmall
     - 1001 to 1100
     - 500
     - all pass (seeds 1001 to 1010 before the fixes)
   * - io_random_small_1 to 4, io_mix_small_1 to 4, random_small_1, random_errors_small
     - CfgSmallIo
     - 1001 to 1040
     - 400
     - 20 failures on the model gaps, all passing on the fixed model (io_random_small_4 has the
       arguments of io_random_small_3, so four of them are repeats), and 3 io_mix_small_2 runs
       (seeds 1008, 1016 and 1022) that never reach a maintenance command with a write-back error
   * - io_random_small_1 to 3, io_mix_small_1 to 4, random_small_1, random_errors_small
     - CfgSmallIo
     - 1041 to 1055
     - 135
     - 132 pass, and 3 io_mix_small_2 runs (seeds 1045, 1047 and 1055) that never reach a
       maintenance command with a write-back error
   * - cmo_pinned_random
     - CfgSmall, CfgFull
     - 1 to 24 (CfgSmall), 1 to 6 (CfgFull)
     - 30
     - all pass. Before the fix of the maintenance steps below, 6 of the 24 CfgSmall seeds and
       every CfgFull seed tried stopped on an MSHR assertion. Seed 24 never reaches a step on
       the pinned way, so the rows use seeds 5, 15 and 16, which reach it and failed before

Two faults were found on this tree by probes and fixed. Each has tests that fail on the tree
before its fix and pass after it.

.. list-table:: Faults fixed on this tree
   :header-rows: 1
   :widths: 34 33 33

   * - fault
     - before the fix
     - tests
   * - A read of FAILED_WR_CLEAR completed with PSLVERR, because the register file's read
       decode had no arm for it and its default refused the read.
     - reg_map_small fails at the first read of 0x024, in the invalidation walk (PSLVERR 1,
       PRDATA 0), and at each later read of it. Every other offset of the register map reads
       as the map gives.
     - ``reg_map_small`` and ``reg_map_full`` in both lists. They read every offset and index
       of the register map during and after the walk and check holes, read-back and refused
       writes.
   * - A maintenance step broke the rule of section Way masks and victims of the Interface
       Specification. A step that met a closed lock joined it as a line waiter, and a replayed
       step took over its closed holder. A maintenance entry has no request lock, so its
       closed flag was never seen, and a line waiter that it replayed took it over while a
       pinned miss waited for it. The tag pipe now takes the closed flag of every entry from
       the MSHR unit.
     - Every ``cmo_pinned`` row stops on ``pinned_no_line_waiter_a`` or
       ``pinned_no_takeover_a``. ``cmo_pinned_takeover_small`` stops on
       ``pinned_no_takeover_a`` with only the first half of the fix. Run past the assertion,
       core 3's read went to memory ahead of the pinned miss. No wrong data was seen.
     - ``cmo_pinned_*`` and ``cmo_pinned_takeover_*`` in the cpu list, ``io_cmo_pinned_*`` in
       the io list, and the maintenance step episodes of ``make unit-tagpipe``, which check
       each outcome of a step in S3 against the unit test's model

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the tree in ``build/mutant_work`` and runs the row's test, which has to fail. A row is found by its text, and
its line number only chooses among equal lines. A row that survives, runs past the time limit,
no longer finds its text or does not build fails the run. A unit makefile prints a build FAIL
line when its build fails, and a top-level build that fails runs no test, so neither counts as a
kill. A survivor is proved equivalent by its scripts in ``dv/mutants/equiv/`` (eqy, or a SymbiYosys
miter for a reset value), which compare the unit as shipped with the copy and must pass in the
same run, or waived by a line of ``dv/mutants/waivers.tsv`` that gives the reason why it is
equivalent. The rows M31 to M48 were drawn with
``python3 dv/mutants/draw.py --per-unit 2 --seed 2026`` over the register file, credit, quota, token, replacement, maintenance and io units, as ``dv/mutants/README.md`` records.

``make ci``, run by ``.ci/run`` on a clean clone with an empty HOME and an empty compiler cache,
took 1,996 s (33.3 minutes) on an eight-core machine that was also running one layout route and
the full build's synthesis: 603 s up to the top-level tests, most of it the unit tests on
coverage models (496 s), 616 s for the two top-level lists side by side, then the coverage report
and the 48 planted faults (44 killed, 2 proved equivalent, 2 waived). The planted faults build with the coverage flags of the CI tests, so that
they find the objects of the CI builds in the compiler cache.

Synthesis and layout
--------------------

``make synth JOBS=2`` of the full build gives 472,733 cells and 240 macros (120 data RAM, 72 tag
RAM, 48 write-back buffer and MSHR line RAM macros) in 1,910 s, with a worst setup slack of
314.0 ps before placement and no failing endpoint, and every macro input pin is driven by a flop
or tied. The worst path is the write PSLVERR, decoded from PADDR in the APB access phase. Inside
the block the worst paths run in the MSHR unit's wait pool and from the tag pipe's S3 op register
into the token buckets, with more than 580 ps of slack. ``make synth SYN_BUILD=pnr JOBS=2`` gave
239,127 cells, 34 macros and 178.1 ps in 3,212 s, and ``make synth SYN_VARIANT=io JOBS=2`` of
the io build 635,747 cells, 240 macros and 259.8 ps in 6,012 s, with the io write replay path
from the bridge's slots through the port into S3 inside it. These two runs were made on the tree
before the write-back buffer and MSHR line RAMs took their pins from flops.

The earlier runs of the full build missed the clock. The tree before the storage moves and
timing fixes gave 553,343 cells and -1,079 ps with ``SYNTH_MEMORY_MAX_BITS=8320``. The integrated
tree with maintenance and io and with the MSHR line data in flops gave 564,482 cells, 216 macros
and -1,071.3 ps with 2,656 failing endpoints, on two unbuffered macro nets: from the S1 arbiter
into the tag RAM read address (36 macros per bank) and from ``s4_valid_q`` into the data RAM
enables (60 macros). A second attempt registered both at the macro pins in a new stage and reached
-8.6 ps, but it lengthened every access by two cycles and failed fairness_weighted_full, so it was
not kept. The revision of the RAM pins and the miss path replaced it.

In this tree every pin of the data RAM is driven by a flop loaded from the S3 decision at the edge
into S4, one copy per macro column and one enable flop per macro, kept apart by ``keep``
attributes, so the RAM still works at the end of S4 and the hit latency stays at 9 cycles. The
tag pipe chooses its S1 op a cycle ahead of S1, on the port's pick from its registered queue heads
and on the registered internal candidates, and loads the choice into per-column pin flops of the
tag RAM at the edge into S1. Every op chosen that way is checked again against S1 to S3, and a
scrub against S4 as well. The MSHR line data is held in one RAM per beat with staging for the old
line and the snoop data, and the APB read data comes from a flop after one wait state. ``make
synth SYN_TOP=svl2_data JOBS=2`` gives 788.0 ps (-717.1 ps before the pin flops), ``SYN_TOP=
svl2_tagpipe`` 288.1 ps with the tag RAM pins reached 125 to 135 ps after the clock, and
``SYN_TOP=svl2_csr`` 330.8 ps.

The write-back buffer RAMs and the MSHR line RAMs take every pin from the pin flops of the 1R1W
wrapper as well, and the wrapper keeps its enable flops inverted, as the single-port one does, so
that the QN output of the platform's resettable flop drives the pin. The timing step of ``make
synth`` lists every RAM and macro kind with its input pins (clocks left out), those driven straight
by a flop, those tied and those driven by logic, and the most macros on the net of one flop. It
fails when a pin is driven by logic.

.. list-table:: Units with the write-back buffer and MSHR line RAM pins from flops (full build)
   :header-rows: 1

   * - command
     - cells, macros
     - macro pins (flop, tied, logic), most macros on one flop
     - worst setup slack, failing endpoints
   * - ``make synth SYN_TOP=svl2_mshr JOBS=2``
     - 35,520, 12
     - 1,248 (640, 608, 0), 1
     - -601.7 ps, 106
   * - ``make synth SYN_TOP=svl2_mem JOBS=2``
     - 50,205, 24
     - 2,496 (1,232, 1,264, 0), 1
     - 445.9 ps, 0

Every failing endpoint of the MSHR unit is an output port. The paths run from the unit's inputs
(``pipe_set_i``, ``rsp_ok_i``) through the pass pick to ``op_o`` without a flop, and the SDC gives
each side a third of the cycle. No path into a macro pin fails in either unit.

The rest of the revision of the RAM pins and the miss path was written in a first version that is
not part of this tree, because with it a test that passes here failed.

The rest of the revision was written twice on branches and left out of the tree, because a
figure did not improve or a test that passes here failed.

.. list-table:: Parts of the revision left out of the tree
   :header-rows: 1

   * - change
     - first attempt
     - second attempt
   * - fill forwarding with the grant at the first beat, deferred to the install without a grant
       entry and response slot
     - stream_dirty_full 0.394, isolation_pipelined_full 26 cycles; io_mix_full_2 lost a
       poison, which a reference-model gap explained
     - stream_dirty_full 0.380 against 0.438 without it (2,871 RETRYs against none, because the
       MSHR keeps its lock until the install and the cores' next misses come earlier),
       isolation_pipelined_full 24 cycles; io_mix_small_2 failed
   * - AR of a miss at allocation with a dirty victim, early credits that name a busy MSHR whose
       fill has arrived
     - stream figures unchanged (0.444, 0.392), the early credits never fired
     - stream_retry_full 0.400 (MSHR life 69 cycles at p50), stream_dirty_full 0.438,
       isolation_pipelined_full 31 cycles; io_random_small_4 and io_mix_small_2 failed

``make pnr`` lays out the pnr build one unit at a time. Each unit of ``PNR_UNITS`` in
``syn/syn.mk`` is its own top at the pnr parameters, with the one flow configuration
(``syn/config.mk``) and the one SDC (``syn/constraints.sdc``), and
``make pnr-unit SYN_TOP=<unit> JOBS=2`` runs one of them. ``make pnr-report`` reads the routed
database, its parasitics, the router's DRC report and the step logs. It prints the cells, the
routed signal nets, the router DRC violations, the flow run time (the sum of the elapsed times of
the steps) and the worst setup and hold slack at the slow (WC) and fast (BC) corners with
propagated clocks, and a missing report or log stops it. A unit is clean when every signal net
is routed, no DRC violation is left and no endpoint has negative setup or hold slack at either
corner. A unit that is not clean fails ``make pnr-report`` and ``make pnr-unit`` after both
reports are written, and ``make pnr`` runs every unit and then fails, naming the units that
failed or are not clean.

Every port has a maximum delay of a third of the cycle, and a minimum delay of 100 ps at inputs
and 0 ps at outputs. These delays are measured from the clock pin of one flop of the unit
(``-reference_pin``), not from the ideal clock. In the block the flops on the other side of a
port are on the same balanced tree as the unit's own, so with propagated clocks they see about
the unit's insertion delay at each corner. Measured from the ideal clock, every input arrives
early by that delay, which stopped an earlier layout of ``svl2_mem``: 3,255 endpoints fed from
inputs missed hold by up to 123 ps at the fast corner, and hold repair stopped at its limit after
5,776 buffers. The skew inside a unit is left to the 100 ps minimum input delay.

Hold is repaired after clock tree synthesis and after global routing on estimated wires, and the
repair aims 20 ps above zero (``HOLD_SLACK_MARGIN`` of the flow). Without the margin the tag
pipe's routed paths from the tag RAM pin flops to the macro pins came out up to 5.0 ps short of
the macro's 50 ps hold time at the fast corner on 35 endpoints, because the repair had found no
violation on the estimated wires.

The units of the block and the parts they hold are listed in the Architecture Reference. The port
is above the 40,000 cells of one layout run, so it is laid out as its core links
(``svl2_port_link``), its bank arbiters (``svl2_port_bank_arb``) and its snoop response and
acknowledge unit (``svl2_port_fwd``), and ``svl2_port`` holds only their instances and wiring.
``svl2_bank`` and ``svl2_top`` hold instances and wiring, and the one piece of logic outside every
laid-out unit is the snoop response hold of each bank (``snprsp_hold_o`` of ``svl2_bank``, an OR
of three terms). Paths that cross units, and that hold, are timed only by ``make synth`` of the
full build, before placement.

The links and bank arbiters have 4,102 ports each, the snoop response and acknowledge unit 3,238
and the tag pipe 4,828, more than the edge of a die sized by their cells can hold at the pin
spacing of the IO placer, so their die is sized by the ports: 110 um square for the link, 90 um
for the snoop response unit and 130 um for the tag pipe, with pins on M4 at the sides and M5 at
the top and bottom. The bank arbiter's die is 70 um square, with pins on M4 and M6 at the sides
and M5 and M7 at the top and bottom at the same spacing of two tracks (4,976 places). Macros are
placed with a halo of 5 um. With 2 um, the data unit's macros were stacked with rows of 1.1 um
between the halos of the power grid, which no strap reached.

The bank arbiter takes its winner straight from the eligibility and a mask per candidate of the
candidates picked before it. The masks are decoded from the age order, the budgets and the
round-robin pointer, which are all flops, so the set compare from ``busy_set_i`` passes one
and-or level before the select of the 634-bit op instead of the class choice, the budget refill
and the round robin. The MSHR unit's pass pick prepares the fields of each entry's pass from its
flops beside the grant and gathers ``op_o`` by AND-OR over a one-hot grant, instead of encoding
the winner's index and muxing by it and by the head of its wait list. Both are cycle-exact with
the logic they replace. The arbiter was checked by Yosys (``equiv_make``, ``equiv_simple``,
``equiv_induct``) with the state flops matched at CfgPnr, CfgFull, CfgSmall and CfgFullIo, and
the pick by a combinational miter of every output and the next state with the pointer flop cut,
unsatisfiable in ABC at CfgPnr, CfgSmall and CfgFull. The moves of the port's and the bank's own
logic into ``svl2_port_fwd`` and ``svl2_quota`` were checked the same way, with the unchanged
units as black boxes, at every configuration of the package.

.. list-table:: Worst setup slack at WC on ``op_o`` before and after the restructured picks
   :header-rows: 1

   * - unit
     - before placement (ps)
     - after placement (ps)
     - after clock tree synthesis (ps)
     - routed (ps)
   * - ``svl2_port_bank_arb`` before the new pick (8460839), 110 um die
     - 133.1
     - -153.9
     - -99.9
     - -83.2
   * - ``svl2_port_bank_arb`` with the new pick, 110 um die
     - 372.2
     - -56.0
     - 5.4
     - not routed
   * - the same, 70 um die, repair 150 ps above zero
     - 372.2
     - 98.5
     - 143.7
     - 141.3
   * - ``svl2_mshr`` before the new pick (cb8458f, and 18d2600 for the layout)
     - -90.6
     - not kept
     - not kept
     - -94.4 after global routing
   * - ``svl2_mshr`` with the new pick
     - 168.5
     - 27.2
     - 26.3
     - 14.2 (0.7 after global routing)

The bank arbiter's pick lost about 430 ps to placement on the 110 um die, in the wire from the
``busy_set_i`` pins and in the spread of the winners to the 634 bits of ``op_o`` across a die
that its 2,900 cells fill thinly. On the 70 um die the same RTL gave 154 ps more after
placement. ``SETUP_SLACK_MARGIN`` of 150 ps is set for this unit alone.

The routed MSHR unit's worst setup path at WC is the recovery check of the asynchronous reset
from ``rst_ni``, which is timed as data from placement on, at 14.2 ps. Its slack after
placement and clock tree synthesis was on ``op_o``.

The layouts of this tree are below, each from ``make pnr-unit SYN_TOP=<unit> JOBS=2`` or a
resumed run of the same flow, with the commit that holds its RTL and flow files.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - cells, macros
     - signal nets routed, DRC
     - setup / hold WC (ps)
     - setup / hold BC (ps)
     - flow run time (s)
   * - ``svl2_tagpipe``
     - cb8458f
     - 21,074, 5
     - 23,140 of 23,140, none
     - 83.1 / 71.2
     - 542.7 / 4.8
     - 6,953
   * - ``svl2_mshr``
     - 4bcf675
     - 25,428, 0
     - 26,698 of 26,698, none
     - 14.2 / 75.4
     - 502.5 / 28.2
     - 5,908
   * - ``svl2_port_bank_arb``
     - bc60721
     - 6,255, 0
     - 9,035 of 9,035, none
     - 141.3 / 87.4
     - 537.3 / 32.9
     - 4,050
   * - ``svl2_port_fwd``
     - b4d209c
     - 14,808, 0
     - 16,899 of 16,899, none
     - 392.7 / 79.6
     - 692.2 / 29.8
     - 6,450
   * - ``svl2_tokens``
     - cb8458f
     - 7,234, 0
     - 7,483 of 7,483, none
     - 204.2 / 97.8
     - 616.5 / 39.6
     - 1,448
   * - ``svl2_credit``
     - cb8458f
     - 3,630, 0
     - 3,650 of 3,650, none
     - 136.4 / 73.3
     - 583.3 / 27.2
     - 823
   * - ``svl2_snoop``
     - cb8458f
     - 7,119, 0
     - 7,744 of 7,744, none
     - 462.5 / 85.6
     - 711.6 / 32.2
     - 3,331
   * - ``svl2_quota``
     - b4d209c
     - 2,286, 0
     - 2,432 of 2,432, none
     - 436.0 / 93.2
     - 718.7 / 37.1
     - 580
   * - ``svl2_cmo_seq``
     - b4d209c
     - 2,970, 0
     - 3,094 of 3,094, none
     - 627.8 / 83.7
     - 801.7 / 31.7
     - 963
   * - ``svl2_port_link``
     - 0a5a813 (``JOBS=3``)
     - 10,606, 0
     - 12,283 of 12,283, none
     - 403.1 / 68.3
     - 696.0 / 24.3
     - 1,964
   * - ``svl2_csr``
     - 0a5a813 (``JOBS=3``)
     - 12,219, 0
     - 12,594 of 12,594, none
     - 222.0 / 76.1
     - 609.3 / 27.6
     - 1,595
   * - ``svl2_mem``
     - 329bf2e, before the hold margin
     - clean in a run of ``make pnr``, whose report was not kept
     -
     -
     -
     -
   * - ``svl2_data``
     - cb8458f
     - no layout report
     -
     -
     -
     -

The RTL of ``svl2_mem`` has not changed since the run listed, and the only change to its flow
settings since then is the 20 ps hold repair margin. It was not run again with it.
``svl2_cmo_seq``, ``svl2_csr`` and ``svl2_port_link`` came out with the same figures with and
without the margin.

``svl2_data`` has no finished layout on this tree. Its run passed the power grid, placement and
clock tree synthesis with no setup violation. The repair after clock tree synthesis inserted
1,331 hold buffers, and the repair after global routing, which ran for 3,706 s, 99 more, and it
left one write data pin of a data RAM macro at -1.6 ps of hold slack at the fast corner. On that
path the macro's clock pin is 76 ps later than the pin flop's, because the clock tree gives the
macros a branch of their own with one leaf buffer for four macros and 218 ps of slew at the macro
clock pins. Its detailed routing reached 17.6 GB of memory in the first iteration and was stopped
by the kernel's out-of-memory killer while the tag pipe's route ran beside it. It was not run
again, because it cannot share the machine with another layout and the other routes were run
first. ``make pnr`` therefore fails on this tree, naming ``svl2_data``.

The ten worst endpoints of the full build, one per register, are these. The step column is the
largest single delay on the path. Before placement a net into many macro pins has no buffers,
and that one net then costs 1.2 to 1.9 ns.

.. list-table::
   :header-rows: 1

   * - rank
     - slack (ps)
     - step (ps)
     - from
     - to
   * - 1
     - -915.5
     - 1,180
     - u_tagpipe, S1 input arbiter
     - u_tagpipe, s2_op_q, through the tag RAM read address (36 macros)
   * - 2
     - -522.7
     - 1,180
     - u_tagpipe, S1 input arbiter
     - u_tagpipe, tag RAM read address
   * - 3
     - -519.0
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, data RAM enable (60 macros)
   * - 4
     - -275.5
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, scrub_entry_q
   * - 5
     - -269.3
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, scrub_line_o
   * - 6
     - -269.1
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, scrub_way_o
   * - 7
     - -269.1
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, scrub_set_o
   * - 8
     - -197.3
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_data, scrub_live_q
   * - 9
     - -179.4
     - 1,936
     - u_tagpipe, s4_valid_q
     - u_csr, scrub_drop_q
   * - 10
     - 80.0
     - 69
     - port apb_paddr_i
     - port apb_prdata_o

By unit, 2,256 failing endpoints are in u_data (worst -519.0 ps), 374 in u_tagpipe (worst
-915.5 ps) and 2 in u_csr (worst -179.4 ps). The worst path of each of these units crosses one
of the two unbuffered macro nets. The S2 tag compare and victim choice meet timing with 684 ps to
spare at s3_entry_q, measured on the netlist before the changes.

The cells and flops of the pnr build by unit, banks summed, are these. A logic cell counts for
the unit whose flops, macros or output ports it feeds, and as shared when it feeds several units
(``make synth SYN_BUILD=pnr``, report step of ``syn/synth_timing.tcl``).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
   * - u_port
     - 46,936
     - 9,084
   * - u_mshr, two banks
     - 43,967
     - 5,730
   * - u_data, two banks
     - 43,033
     - 7,672
   * - u_tagpipe, two banks
     - 31,246
     - 5,240
   * - u_mem
     - 21,800
     - 4,453
   * - u_snoop, two banks
     - 14,257
     - 2,108
   * - u_csr
     - 5,626
     - 1,369
   * - u_tokens
     - 5,073
     - 269
   * - u_credit, two banks
     - 4,913
     - 908
   * - u_cmo_seq
     - 2,704
     - 583
   * - u_quota, two banks
     - 2,659
     - 186
   * - shared by several units
     - 11,013
     - 0
   * - output ports only
     - 4,412
     - 0
   * - svl2_bank wrapper
     - 8
     - 8
   * - no load
     - 249
     - 0
   * - total, macros included
     - 237,896
     - 37,610

The block is more than five times the 40,000 cells of one layout run, so ``make pnr`` lays it
out unit by unit, as described above.

Coverage
--------

The coverage figures count Verilator's line points (one per statement block) and branch points
over the RTL files, merged over every configuration and instance, from the unit testbenches and
the whole top-level lists of both builds, known issues included. ``make coverage`` writes a report
of the cpu build, one of the io build and one of the block over both builds, and only the block
report decides. It fails when a file or the block is below 90% of its lines or of its branches,
when a cover point is not hit, when an exclusion matches no point, when a test or unit run fails,
and when a test of either list leaves no data file. The build reports give the same figures for
one build and are not held to the target, because the io arms of shared files cannot be reached
in the cpu build and the io cover points have no instance there. The exclusions are listed with
their reasons in ``dv/coverage/exclusions.txt``. They are assertion-only code, unreachable defaults
of full cases, the RAM wrappers' elaboration-time macro choice, and arms that only a build
parameter of no simulated configuration reaches (one bank, an odd number of partitions). The
cover points are cover properties in ``dv/tb/svl2_tb_cover.sv``, bound by module type into the tag
pipe, MSHR, memory, write-back buffer, token, data, maintenance sequencer and io bridge units, and
``build/coverage/report.txt`` lists each with its count.

The figures in the table come from the coverage report of the final ``make ci`` run of this tree
(figure in Building and testing). The one line point left unhit is the io bridge's default arm of
its response case, which only a grant sent to the bridge would reach. The register file's counter
saturation arm is reached only by ``ecc_count_saturation_small``, which presets the counter through
the hierarchy with a force, because software cannot preset it. The cpu build report alone has
three files below 90% (the tag pipe arbiter, the decision unit and the MSHR unit), whose missing
points the runs of the io build reach, and 101 of the 130 cover points, because the io cover
points have no instance in the cpu build.

Formal verification
-------------------

``make formal`` runs the SymbiYosys proofs at the formal build (``CfgFormal``: 2 cores, 1 bank,
2 sets, 2 ways, 2 MSHRs, 2 wait entries, 2 partitions). It prints one line per proof with its
result and its depth, then the total time, and fails on any failed, undecided or unreached
result.

The bank proofs drive one ``svl2_bank`` (tag pipe, replacement, MSHRs, wait pool, snoop unit, data unit, quota and credit units) from ``formal/svl2_fv_bank.sv``. Two abstract L1s with their
port queues and an abstract memory close it. They follow the Interface Specification (sections
Rules for the L1, Grants and acknowledges, Snoops and Memory master). Lines come from six
addresses, three per set, so that two ways overflow. Each L1 keeps at most one read-class and
one write transaction open, may drop a clean line or write an E line silently at any time
except on the line of its open read (rule 4 of the Interface Specification keeps a line whose
CleanUnique is outstanding), and answers snoops from the line's state, with a WriteBack in
flight counted as modified. The
memory answers only reads that it took, may answer a fill with an error, and has one
write-back buffer. The port follows the bank's handshake as svl2_port_bank_arb does. It offers
an operation only on a set that no op in S1 to S3 holds, a read only with a free grant entry and
response slot and a write only with a free response slot, and the operation is taken in a cycle
in which it is valid and the bank is ready. A dirty snoop answer reaches the bank only after a
cycle in which ``snprsp_hold_o`` was low, because the port registers the answer it picks. The data path is cut: the data RAM output is a free input and
the RAM holds no bit errors, so no scrub is queued. Tokens are free inputs, the ceilings are
free and steady between one and two MSHRs, as PART_MSHR allows, the minimums are zero and every
way is allowed to both partitions. The bank's maintenance step input is tied low and the formal
build has no io slave, so no proof includes maintenance steps or io requests. Every
proof reads its sources with slang's unconnected-input-port warning turned into an error, so
that a port added to a unit stops the proof instead of becoming a free input.

.. list-table::
   :header-rows: 1

   * - property
     - proof
     - method
     - depth
     - result
   * - one transaction per line: no two MSHRs lock one line, request or victim
       (``one_transaction_per_line_a``)
     - bank_prove
     - smtbmc yices, k-induction with 48 lemmas
     - unbounded (k = 3)
     - pass
   * - the directory is consistent (``dir_consistent_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - a write outcome only for a write in the bank (``outcome_expected_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - a snoop never overtakes an unacknowledged grant (``snoop_after_ack_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - MSHRs charged to a partition never above its ceiling (``mshr_ceiling_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - single writer: no other core holds a line that a core holds in E or M
       (``single_writer_a``), and the E or M holder is the recorded exclusive owner or has
       its victim snoop due (``owner_recorded_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - inclusion: every line an L1 holds has its presence bit or an MSHR victim record with
       its snoop due (``inclusion_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - nothing duplicated: every grant, RETRY and COMP answers an open request of its core,
       every CREDIT one RETRY of its partition, and a dataless grant only a CleanUnique whose
       L1 still holds the line in S (``response_expected_a``)
     - bank_prove
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - every write has its outcome and COMP within 6 cycles of its take, one cycle ahead of S1
       (``grant_bound_write_a``), with seven phase lemmas
     - bank_bound_prove.closed
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - pass
   * - every read-class request is granted and every RETRY credited within N = 40 cycles
       (``grant_bound_read_a``, ``grant_bound_credit_a``)
     - bank_bound_prove.bound
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - induction counterexample, not proved (fails)
   * - grant within 22 cycles for the requests taken in the first cycles after the
       invalidation walk, with the invariants above also asserted
     - bank_bound
     - abc bmc3
     - 28
     - pass

``bank_prove`` proves all nine bank invariants unbounded. ``formal/bank.sby`` asserts the same
nine to depth 28 with abc bmc3 and is left out of the default list of ``make formal``, because
the unbounded proof covers it and it alone takes over an hour. The lemmas are assertions proved
by the same induction, never assumptions on design state. The 40 lemmas of
``formal/svl2_fv_bank_lemmas.sv`` cover the ops of S1 to S4 and their rows against the tag RAM,
the pin flops of the tag and data RAMs against S1 and S4, MSHRs against the tag RAM and each
other, the wait pool, credit reservations and partition charges, each core's open transactions,
slot and grant entry counts, snoops queued and answered, and the abstract memory.

The eight lemmas of ``formal/svl2_fv_line_lemmas.sv`` tie each line's state in each L1 to the
directory. They take the state that the L1 will hold once the grant on its way to it is taken
(a grant counts from S4 to the response slot), and the directory row with the write of S4
applied, which is the row the tag RAM holds in the next cycle. With these, a line that an L1
holds is present in the directory or has its victim snoop due, an E or M line is recorded as
exclusively owned or has its victim snoop due, no other L1 holds it, and neither L1 holds in
E or M a victim whose snoop is due to both. A snoop answer waiting in the L1, and an answer
that the snoop unit has taken while the directory still shows the old presence (until the
completion pass of its MSHR reaches S4), leave the line I, or S when the answer kept it. The other lemmas cover the
keep bits in the snoop unit, the MSHR and the completion pass, the snoop set of each MSHR (a hit
snoops the other holders and a miss fills, never both, and the completion pass waits for every
answer), the directory between a completion pass and its deferred grant (no exclusive owner and
no holder but the kept ones), the grant table entry of a grant on its way, and the CleanUnique
line, which stays S until a snoop takes it, so that a dataless grant always finds it there.

The tag RAM registers its pins, so the last write of the reset walk reaches the array in the
first cycle of ``init_done``. The directory invariants and lemmas are checked from the cycle
after it, and no op can read the RAM earlier.

The grant bound assumes what section Guarantees of the Interface Specification states: the
memory finishes each read within M = 2 cycles and grants a waiting write-back buffer within M
cycles, each L1 takes a response or snoop within K = 1 cycle and answers a snoop or sends an
ACK within K cycles, and tokens and ceilings never refuse. ``formal/bound.f`` gives M, K and N to
both bound proofs. Each core has a wait counter for its open read-class request, its RETRY and
its write, and each counter stops only at the answer to its own request. The phase lemmas of
``formal/svl2_fv_bound_lemmas.sv`` bound the age of an operation in each stage of the pipe and of
an MSHR pass. The bounds of the MSHR wait, grant, hold and replay phases are not yet proved, and
neither are reads that went through the wait pool, so the read and credit halves of the bound
stay open. The write counter counts the time in the bank, not the wait of a parked write for its
snoop answer before it is offered again. Both bound proofs take the lemmas of
``formal/svl2_fv_bank_lemmas.sv`` only, and remove the four invariants that need the line
lemmas, which ``bank_prove`` proves.

Each ``bank_reach`` task removes the invariants, asserts that one corner case never happens and
searches for the trace that breaks it, to depth 32, or to depth 40 for the dirty victim and 48
for the dataless grant. Every search uses prompt L1s
(``SVL2_FV_PROMPT``), which take every response and snoop in the cycle of its offer and answer as soon as the port can carry the answer, and L1 lines from set 0 only (``SVL2_FV_SET0_LINES``). All but the fill error search also use a prompt memory (``SVL2_FV_PROMPT_MEMORY``) and clean fills (``SVL2_FV_NO_FILL_ERROR``), and all but the RETRY search no refusals (``SVL2_FV_NO_REFUSAL``). The
bank proof allows all of these choices, so each trace is a run of the bank proof. Because
``bank_prove`` is unbounded, a task passes at whatever step its trace is found, and a case that
is not reached fails ``make formal``. The reset walk and the memory latency are already at their
minimum, so the step counts come from the bank's own latencies.

.. list-table::
   :header-rows: 1

   * - corner case
     - bank_reach task
     - reached in step
   * - a WriteBack completion
     - writeback_completion
     - 30
   * - a WriteBack racing a snoop
     - writeback_snoop_race
     - 23
   * - a dataless CleanUnique grant
     - dataless_grant
     - 42
   * - a CleanUnique that loses and becomes a ReadUnique
     - clean_unique_lost
     - not by step 31 of a search to depth 32 (fails)
   * - a dirty victim write-back
     - dirty_victim_writeback
     - 32
   * - a fill with SLVERR while a secondary miss waits
     - fill_error_with_waiter
     - 13
   * - a RETRY followed by its CREDIT
     - retry_then_credit
     - 20

The losing CleanUnique needs two cores to hold the line in S and two snoop rounds after that. A
search of it to depth 56 was stopped after 24 minutes, with no trace up to step 46.

The unit proofs are unbounded: the snoop unit (grant ordering, grant table, one snoop per
target), the MSHR unit (free counts, victim lock, one transaction per request line, waiter
replay), the wait pool (order, no loss or duplicate), the memory master (one write per line in
flight, no read of a pending line, by k-induction over 12 cycles), the core link (credit
conservation, nothing lost or duplicated) and the quota unit (MSHRs and reservations of a
partition never above its ceiling). The snoop proof holds the maintenance victim input low and
leaves the write-back buffer request of each victim free.

The runs below were made on this tree with ``make formal`` and a list of proofs, at ``JOBS=2``
(``JOBS=1`` for bank_bound), on an eight-core machine loaded to about 25 by other builds, so
their times vary from run to run.

.. list-table::
   :header-rows: 1

   * - proof
     - result
     - time
   * - bank_prove
     - pass, unbounded (k = 3)
     - 1,694 s (1,140 s in an earlier run)
   * - bank_bound_prove.closed
     - pass, unbounded (k = 3)
     - 251 s
   * - bank_bound
     - pass, depth 28
     - 168 s
   * - bank_bound_prove.bound
     - induction counterexample at ``lemma_hold_phase_a`` (fails)
     - 38 s
   * - bank_reach searches
     - six reached, clean_unique_lost not reached (fails)
     - 48 s to 156 s each, and 537 s for the dataless grant
   * - snoop, mshr, wait_pool, mem, port_link, quota
     - pass, unbounded
     - 75 s, 25 s, 5 s, 5 s, 7 s and 7 s

Before the line lemmas, ``bank_prove`` proved five invariants in 152 s to 157 s. The bank lemmas
include ``lemma_data_pins_a``, which ties the data RAM pin flops to the S4 data command, because
without it the induction of ``lemma_victim_progress_a`` fails once the data RAM command is
formed in S3. ``bank`` was not run on this tree. It was last run on its own with
``formal/run_proof.sh`` on the tree just before the tag pipe and MSHR units were split, on a
machine loaded to 15 to 18 by other builds, and each further step about doubled its time: depth
24 took 322 s, 26 took 1,173 s and 28 took 3,974 s. Every proof of the default list of
``make formal`` was run on this tree, in four runs with lists of proofs, but the whole list was
not run at once.

In simulation, ``dv/tb/svl2_tb_checkers.sv`` binds ``svl2_tb_bank_checker`` to every ``svl2_bank`` in
the top-level testbench, so the properties above run in every Verilator test at the small and
full builds. It follows each core's state of each line from the bank's own messages (grants,
snoops and their answers, WriteBack and Evict) and mirrors the tag RAM from its write port. It
checks the single writer at each grant, inclusion at each grant, presence change and victim
release, one transaction per line and the ceiling every cycle, that every read, RETRY, CREDIT,
write outcome and COMP answers exactly one open request, and that no read or RETRY stays open
for more than 20,000 cycles, the request timeout of the L1 models (``+checker_wait_bound`` raises it for a test that holds memory on purpose). The plusarg ``+checker_trace`` prints the
events it sees.

