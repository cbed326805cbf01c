# Saverne-L2

Saverne-L2 is a 1 MiB, 16-way, two-bank inclusive L2 cache in SystemVerilog. It is also the MESI
coherence directory for four application cores, keeps 32 misses in flight, isolates eight
hardware partitions by way, miss slot and memory bandwidth, and talks to memory through a
256-bit AXI4 master. Software configures it and runs cache maintenance through a 32-bit APB
register file. The io build adds a 128-bit I/O-coherent AXI4 slave for an accelerator.

```
             core 0..3 links (REQ, RSP, SNP, SNPRSP, ACK)      io AXI4 slave (io build)
                               |                                       |
                     +---------+---------------------------------------+--------+
                     |                         svl2_port                          |
                     |  credits, read and write buffers, per-bank arbiters,       |
                     |  response and snoop muxes, svl2_io_bridge (io build)       |
                     +-------------+-------------------------------+--------------+
                                   |                               |
                 +-----------------+-----------+   +---------------+-------------+
                 | svl2_bank 0                 |   | svl2_bank 1                 |
                 |  svl2_tagpipe + svl2_repl   |   |  (same units)               |
                 |  svl2_mshr   svl2_snoop     |   |                             |
                 |  svl2_data   svl2_credit    |   |                             |
                 |  svl2_quota                 |   |                             |
                 +-----------------+-----------+   +---------------+-------------+
                                   |                               |
                     +-------------+-------------------------------+--------------+
                     |                          svl2_mem                          |
                     |   AXI4 master, write-back buffers, pending-write and       |
                     |   failed-write tables          svl2_tokens (per partition) |
                     +-------------------------------+----------------------------+
                                                     |
                                              AXI4 memory, 256 bit
       APB --- svl2_csr (registers, counters, error status, irq_o) --- svl2_cmo_seq
```

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, core port protocol, request outcomes, maintenance, io slave, AXI4 and APB behaviour, errors, reset |
| doc/registers.rst | register map |
| doc/architecture.rst | microarchitecture reference, protocol models |
| doc/design_review.rst | design review findings and the tests that cover them |
| include/svl2_regs.h | register offsets and fields for software |

## Building and testing

The tools are Verilator 5, slang, Yosys with its slang front end, SymbiYosys, rumur and the
OpenROAD flow with the ASAP7 platform. `.ci/run` installs the Debian packages it needs.

| command | what it does |
|---|---|
| `make ci` | lint, elab, the unit tests and the top-level tests of both builds on coverage models, the coverage report, and the planted faults; `.ci/run` runs the same steps |
| `make lint` | Verilator -Wall and slang on the cpu and io builds |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make unit` | unit testbenches of the tag pipe, MSHR and snoop units, data unit, RAM wrappers, memory unit, register file, credit units (cpu and io builds) and io slave |
| `make test VARIANT=cpu` | top-level tests of `dv/tests/cases/tests.txt` on CfgSmall and CfgFull, ending in `N passed, N failed` |
| `make test VARIANT=io` | top-level tests of `dv/tests/cases/tests_io.txt` on CfgSmallIo and CfgFullIo, io tests and a few cpu tests |
| `make mutants` | runs each of the 48 planted faults of `dv/mutants/mutants.tsv` against its test (the faults are deliberate test bugs applied to a copy), and proves a survivor equivalent with its scripts in `dv/mutants/equiv/` |
| `make formal` | SymbiYosys proofs at the formal build (outside CI) |
| `make coverage` | the unit tests and the top-level tests of both builds with Verilator line, branch and cover-point coverage, merged and reported per RTL file; the steps of `make ci` without lint, elab and planted faults |
| `make model` | rumur models of the message protocol with maintenance operations and the io bridge, and of the tag pipe, twelve runs of 4 s to about 4 minutes each (outside CI) |
| `make model-faults` | applies each planted fault of `model/faults.tsv` to a copy of its run's model, and every copy must fail its run (outside CI) |
| `make synth` | synthesis and timing of the full build on ASAP7 (outside CI) |
| `make pnr` | layout of the 128 KiB, 8-way build unit by unit, from the units of `PNR_UNITS` in `syn/syn.mk` (outside CI) |

The test command is `make ci`. It runs lint and elab, then the unit tests, then the top-level
lists of both builds side by side, then the coverage report and the planted faults, and ends with
the line that counts the top-level tests of both builds. The unit and top-level tests of `make ci`
are built with Verilator's line, branch and cover-point coverage, so the coverage report comes
from the tests that CI runs anyway. `make test` builds the same tests without coverage.

The top-level testbench is built once per configuration, and every test of that configuration
runs on the one binary. Verilator's split files are compiled ungrouped (`--output-groups 0`), so
that every make job has work. The test sequences are initial processes that Verilator emits as
one coroutine of about 100,000 lines, which it cannot split, so `dv/run_tests.py` compiles the
files that hold only initial processes at -O0 and the rest of the model at Verilator's -Os. On
CfgSmall that file took more than 850 s of CPU at -Os and 45 s at -O0. When ccache is installed,
make hands it to every Verilator build with the tree as its base directory, so the unit builds,
the top-level builds and the planted faults share one cache, and a planted fault recompiles only
the generated files whose text it changes.

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the tree in
`build/mutant_work` and runs the row's test, which has to fail. A row is found by its text, and
its line number only chooses among equal lines. A row that survives, runs past the time limit,
no longer finds its text or does not build fails the run. A unit makefile prints a build FAIL
line when its build fails, and a top-level build that fails runs no test, so neither counts as a
kill. A survivor is proved equivalent by its scripts in `dv/mutants/equiv/` (eqy, or a SymbiYosys
miter for a reset value), which compare the unit as shipped with the copy and must pass in the
same run, or waived by a line of `dv/mutants/waivers.tsv` that gives the reason why it is
equivalent. The rows M31 to M48 were drawn with
`python3 dv/mutants/draw.py --per-unit 2 --seed 2026` over the register file, credit, quota,
token, replacement, maintenance and io units, as `dv/mutants/README.md` records.

`make ci`, run by `.ci/run` on a clean clone with an empty HOME and an empty compiler cache,
took 2,893 s (48.2 minutes) on eight cores shared with one layout run: 789 s up to the top-level
tests, most of it the unit tests on coverage models (623 s), 694 s for the two top-level lists
side by side, then the coverage report and about 1,400 s for the 48 planted faults. The planted
faults' top-level builds are built without coverage, so they no longer find the objects of the
top-level builds in the compiler cache.

## Features

| feature | state |
|---|---|
| four credited core links with read and write buffers, weighted round-robin with a 32-cycle age bound | built, tested at the top level |
| per-bank four-stage tag pipe over a 1R1W tag and directory RAM, MESI directory with presence bits, port bound of four internal passes in S1 | built, unit and top-level tests |
| 16 MSHRs per bank, request and victim locks, in-order wait lists, takeover by a waiter, bounded wait of a miss whose ways are all pinned | built, unit and top-level tests |
| snoops with grant IDs and grant tables, dirty data forwarding, WriteBack races | built, unit and top-level tests |
| tree PLRU restricted to the partition's way mask and unpinned ways, occupancy counts | built, top-level tests |
| data RAM with SECDED per 64 bits, scrub of corrected lines, poison per word | built, unit and top-level tests |
| AXI4 master with write-back buffers in RAM, pending-write and failed-write tables | built, unit and top-level tests |
| retry credits, MSHR quotas per partition and token buckets | built, unit and top-level tests |
| APB register file, counters, error status and interrupt | built, top-level tests |
| error injection through ECC_INJECT: one or two data or check bits flipped on the next data RAM write of a chosen bank | built, top-level tests |
| cache maintenance: CLEAN, INV and CLEAN_INV by address, set and way, or all, at one pipe slot in eight per bank | built, top-level tests |
| io build with the 128-bit I/O-coherent AXI4 slave: INCR and WRAP bursts, io reads of owned lines, full and partial writes with poison kept per word, io writes waiting on a locked line in the wait pool | built, unit and top-level tests |

## Measured results

| figure | target | measured | source |
|---|---|---|---|
| unloaded hit latency, REQ flit to first RSP beat | 12 cycles or fewer | 9 cycles | `make test`, hit_latency_full |
| aggregate throughput under random hits, four cores | at least 0.9 lines per cycle | 1.76 lines per cycle | `make test`, throughput_full |
| partition 0 hit latency p99 while cores 1 to 3 stream, one hit at a time | 20 cycles or fewer | 13 cycles (9 solo) | `make test`, isolation_full |
| partition 0 hit latency p99 while cores 1 to 3 stream, eight hits in flight | 20 cycles or fewer | 23 cycles (14 solo) | `make test`, isolation_pipelined_full |
| partition 0 evictions by other partitions, misses against the solo run | none, equal | none, 1024 = 1024 | `make test`, isolation_full |
| maintenance steps per bank, CLEAN of everything on an idle full build | at most one pipe slot in eight | one step in 8.0 cycles, 65,538 cycles for 8,192 steps per bank | `make test`, cmo_full and cmo_rate_full |
| core request slots of bank 0 lost while a CLEAN of everything runs under hits | at most one in eight | 0.042 per cycle | `make test`, cmo_rate_full |
| memory lines per partition, weights 4:2:1:1, 16 misses in flight per core | within 5% of share | 0.013% | `make test`, fairness_weighted_full |
| the same with 24 misses in flight per core | within 5% of share | 0.016% | `make test`, fairness_weighted_deep_full |
| memory lines per partition, equal weights | within 3% of share | 0.000% (9,376 lines each) | `make test`, fairness_equal_full |
| streaming dirty misses, four cores | 0.5 lines per cycle | 0.438 | `make test`, stream_dirty_full |
| streaming misses with retries | 0.5 lines per cycle | 0.381 | `make test`, stream_retry_full |
| full build, standard cells and macros | | 564,482 cells, 216 macros (374,624 and 240 with the MSHR line RAMs) | `make synth` |
| full build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | -1,071.3 ps, 2,656 failing endpoints (-915.5 ps with the MSHR line RAMs) | `make synth` |
| pnr build, standard cells and macros | under 40,000 for a whole-block layout | 237,862 cells, 34 macros | `make synth SYN_BUILD=pnr` |
| pnr build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | 84.6 ps, no failing endpoint | `make synth SYN_BUILD=pnr` |
| io reads of resident lines | | 0.249 lines per cycle (the slave's limit is 0.25) | `make test VARIANT=io`, io_throughput_full |
| io whole-line writes of resident lines | | 0.250 lines per cycle | `make test VARIANT=io`, io_throughput_full |
| io reads that miss, 40 cycles of memory latency | | 0.191 lines per cycle | `make unit-io`, full build |
| io whole-line writes that miss | | 0.246 lines per cycle | `make unit-io`, full build |
| longest wait of an io write on a line that cores 0 and 1 take in turn with ReadUnique | | 62 cycles (CfgSmallIo), 569 cycles (CfgFullIo) | `make test VARIANT=io`, io_write_locked_small and io_write_locked_full |
| RTL line points hit, both builds | 90% per file and for the block | 99.9% (748 of 749), every file at least 96.4% | `make ci` (coverage report) |
| RTL branch points hit, both builds | 90% per file and for the block | 100% (908 of 908) | `make ci` (coverage report) |
| test plan cover points hit | every point | 130 of 130 | `make ci` (coverage report) |
| RTL lines and branches, cpu build alone / io build alone | | 99.1% and 96.6% / 99.2% and 98.9% | `make ci` (build reports) |

The full build was synthesized three times with `make synth JOBS=2` or `JOBS=4`. On the tree before
the storage moves and timing fixes, with `SYNTH_MEMORY_MAX_BITS=8320`, it gave 553,343 cells, 192
macros and a worst slack of -1,079 ps with 4,067 failing endpoints. With the write-back buffer
lines and the MSHR line data in RAM wrappers and the PART_MSHR, scrub drop and quota fixes, at the
flow's limit of 4,096 bits and before the maintenance and io units were merged, it gave the 374,624
cells, 240 macros and -915.5 ps in the table, and the paths below. The MSHR line data is back in
flops in the tree as it stands (see the known issues). The integrated tree, with maintenance and io
and with the MSHR line data in flops, was synthesized once with `make synth JOBS=4
SYNTH_MEMORY_MAX_BITS=8320` before the last review fixes: 564,482 cells, 216 macros and a worst
slack of -1,071.3 ps with 2,656 failing endpoints in 3,744 s. Its worst paths are the same two
unbuffered macro nets, into the tag RAM read address from the S1 arbiter (-1,071.3 ps) and from
s4_valid_q into the data RAM enables (-293.9 ps), and the MSHR units are 180,128 cells of it,
because of the line data in flops. Each synthesis run of the full build takes 45 to 95 minutes.
No synthesis has been run since the full builds went from two to four response slots per core and
bank, which adds 16 response slots of one response message each over the two banks, nor since
the tag pipe and MSHR units were split into smaller modules.
The pnr figures come from `make synth SYN_BUILD=pnr JOBS=2` on the integrated tree before the io
write wait, the maintenance fixes and error injection were added (974 s). Layout was run once on
svl2_csr alone, on an earlier tree, to check the flow: every net routed, no router DRC violation,
and setup and hold slack positive at both corners. `make pnr PNR_UNITS=svl2_tokens` laid out the
token unit on the same tree as the pnr figures: 7,554 cells, all 7,806 signal nets routed, no
router DRC violation, and setup and hold slack of 222.6 ps and 18.8 ps at the slow corner and
624.1 ps and 39.0 ps at the fast corner. `make pnr PNR_UNITS="svl2_quota svl2_credit svl2_snoop"`
laid out the quota, credit and snoop units on the tree before the tag pipe and MSHR split, with
every signal net routed, no router DRC violation and positive setup and hold slack at both
corners.

| unit | cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) |
|---|---|---|---|---|---|
| svl2_quota | 2,275 | 424.7 | 27.6 | 712.8 | 31.7 |
| svl2_credit | 3,633 | 136.4 | 15.8 | 583.7 | 27.2 |
| svl2_snoop | 7,122 | 463.4 | 15.9 | 710.9 | 32.2 |

No other unit has been laid out on this tree.

The ten worst endpoints of the full build, one per register, are these. The step column is the
largest single delay on the path. Before placement a net into many macro pins has no buffers,
and that one net then costs 1.2 to 1.9 ns.

| rank | slack (ps) | step (ps) | from | to |
|---|---|---|---|---|
| 1 | -915.5 | 1,180 | u_tagpipe, S1 input arbiter | u_tagpipe, s2_op_q, through the tag RAM read address (36 macros) |
| 2 | -522.7 | 1,180 | u_tagpipe, S1 input arbiter | u_tagpipe, tag RAM read address |
| 3 | -519.0 | 1,936 | u_tagpipe, s4_valid_q | u_data, data RAM enable (60 macros) |
| 4 | -275.5 | 1,936 | u_tagpipe, s4_valid_q | u_data, scrub_entry_q |
| 5 | -269.3 | 1,936 | u_tagpipe, s4_valid_q | u_data, scrub_line_o |
| 6 | -269.1 | 1,936 | u_tagpipe, s4_valid_q | u_data, scrub_way_o |
| 7 | -269.1 | 1,936 | u_tagpipe, s4_valid_q | u_data, scrub_set_o |
| 8 | -197.3 | 1,936 | u_tagpipe, s4_valid_q | u_data, scrub_live_q |
| 9 | -179.4 | 1,936 | u_tagpipe, s4_valid_q | u_csr, scrub_drop_q |
| 10 | 80.0 | 69 | port apb_paddr_i | port apb_prdata_o |

By unit, 2,256 failing endpoints are in u_data (worst -519.0 ps), 374 in u_tagpipe (worst
-915.5 ps) and 2 in u_csr (worst -179.4 ps). The worst path of each of these units crosses one
of the two unbuffered macro nets. The S2 tag compare and victim choice meet timing with 684 ps to
spare at s3_entry_q, measured on the netlist before the changes.

The cells and flops of the pnr build by unit, banks summed, are these. A logic cell counts for
the unit whose flops, macros or output ports it feeds, and as shared when it feeds several units
(`make synth SYN_BUILD=pnr`, report step of `syn/synth_timing.tcl`).

| unit | cells | flops |
|---|---|---|
| u_port | 46,936 | 9,084 |
| u_mshr, two banks | 43,967 | 5,730 |
| u_data, two banks | 43,033 | 7,672 |
| u_tagpipe, two banks | 31,246 | 5,240 |
| u_mem | 21,800 | 4,453 |
| u_snoop, two banks | 14,257 | 2,108 |
| u_csr | 5,626 | 1,369 |
| u_tokens | 5,073 | 269 |
| u_credit, two banks | 4,913 | 908 |
| u_cmo_seq | 2,704 | 583 |
| u_quota, two banks | 2,659 | 186 |
| shared by several units | 11,013 | 0 |
| output ports only | 4,412 | 0 |
| svl2_bank wrapper | 8 | 8 |
| no load | 249 | 0 |
| total, macros included | 237,896 | 37,610 |

The block is more than five times the 40,000 cells of one layout run, and the port and both
data units are above it as well, so `make pnr` lays out svl2_csr, svl2_tokens, svl2_quota,
svl2_credit, svl2_snoop, svl2_mshr, svl2_tagpipe, svl2_data, svl2_mem, svl2_port_bank_arb and
svl2_port_link one at a time at the pnr sizes, from the one config and SDC. The glue of
svl2_port, svl2_bank and svl2_top is not laid out.

The coverage figures count Verilator's line points (one per statement block) and branch points
over the RTL files, merged over every configuration and instance, from the unit testbenches and
the whole top-level lists of both builds, known issues included. `make coverage` writes a report
of the cpu build, one of the io build and one of the block over both builds, and only the block
report decides. It fails when a file or the block is below 90% of its lines or of its branches,
when a cover point is not hit, when an exclusion matches no point, when a test or unit run fails,
and when a test of either list leaves no data file. The build reports give the same figures for
one build and are not held to the target, because the io arms of shared files cannot be reached
in the cpu build and the io cover points have no instance there. The exclusions are listed with
their reasons in `dv/coverage/exclusions.txt`. They are assertion-only code, unreachable defaults
of full cases, the RAM wrappers' elaboration-time macro choice, and arms that only a build
parameter of no simulated configuration reaches (one bank, an odd number of partitions). The
cover points are cover properties in `dv/tb/svl2_tb_cover.sv`, bound by module type into the tag
pipe, MSHR, memory, write-back buffer, token, data, maintenance sequencer and io bridge units, and
`build/coverage/report.txt` lists each with its count.

The figures in the table come from the coverage report of the final `make ci` run of this tree
(figure in Building and testing). The one line point left unhit is the io bridge's default arm of
its response case, which only a grant sent to the bridge would reach. The register file's counter
saturation arm is reached only by `ecc_count_saturation_small`, which presets the counter through
the hierarchy with a force, because software cannot preset it. The cpu build report alone has
three files below 90% (the tag pipe arbiter, the decision unit and the MSHR unit), whose missing
points the runs of the io build reach, and 101 of the 130 cover points, because the io cover
points have no instance in the cpu build.

## Formal verification

`make formal` runs the SymbiYosys proofs at the formal build (`CfgFormal`: 2 cores, 1 bank,
2 sets, 2 ways, 2 MSHRs, 2 wait entries, 2 partitions). It prints one line per proof with its
result and its depth, then the total time, and fails on any failed, undecided or unreached
result.

The bank proofs drive one `svl2_bank` (tag pipe, replacement, MSHRs, wait pool, snoop unit,
data unit, quota and credit units) from `formal/svl2_fv_bank.sv`. Two abstract L1s with their
port queues and an abstract memory close it. They follow the Interface Specification (sections
Rules for the L1, Grants and acknowledges, Snoops and Memory master). Lines come from six
addresses, three per set, so that two ways overflow. Each L1 keeps at most one read-class and
one write transaction open, may drop a clean line or write an E line silently at any time, and
answers snoops from the line's state, with a WriteBack in flight counted as modified. The
memory answers only reads that it took, may answer a fill with an error, and has one
write-back buffer. The port offers an operation only when the bank's busy-set, grant-entry and
response-slot rules allow it. The data path is cut: the data RAM output is a free input and
the RAM holds no bit errors, so no scrub is queued. Tokens are free inputs, the ceilings are
free and steady between one and two MSHRs, as PART_MSHR allows, the minimums are zero and every
way is allowed to both partitions. The bank's maintenance step input is tied low and the formal
build has no io slave, so no proof includes maintenance steps or io requests. Every
proof reads its sources with slang's unconnected-input-port warning turned into an error, so
that a port added to a unit stops the proof instead of becoming a free input.

| property | proof | method | depth | result |
|---|---|---|---|---|
| one transaction per line: no two MSHRs lock one line, request or victim (`one_transaction_per_line_a`) | bank_prove | smtbmc yices, k-induction with 37 lemmas | unbounded (k = 3) | pass |
| the directory is consistent (`dir_consistent_a`) | bank_prove | smtbmc yices, k-induction | unbounded (k = 3) | pass |
| a write outcome only for a write in the bank (`outcome_expected_a`) | bank_prove | smtbmc yices, k-induction | unbounded (k = 3) | pass |
| a snoop never overtakes an unacknowledged grant (`snoop_after_ack_a`) | bank_prove | smtbmc yices, k-induction | unbounded (k = 3) | pass |
| MSHRs charged to a partition never above its ceiling (`mshr_ceiling_a`) | bank_prove | smtbmc yices, k-induction | unbounded (k = 3) | pass |
| single writer: no other core holds a line that a core holds in E or M (`single_writer_a`), and the E or M holder is the recorded exclusive owner or has its victim snoop due (`owner_recorded_a`) | bank | abc bmc3 | 28 | pass, bounded only |
| inclusion: every line an L1 holds has its presence bit or an MSHR victim record with its snoop due (`inclusion_a`) | bank | abc bmc3 | 28 | pass, bounded only |
| nothing duplicated: every grant, RETRY and COMP answers an open request of its core, and every CREDIT one RETRY of its partition (`response_expected_a`) | bank | abc bmc3 | 28 | pass, bounded only |
| every write has its outcome and COMP within 5 cycles (`grant_bound_write_a`), with seven phase lemmas | bank_bound_prove.closed | smtbmc yices, k-induction | unbounded (k = 3) | pass |
| every read-class request is granted and every RETRY credited within N = 40 cycles (`grant_bound_read_a`, `grant_bound_credit_a`) | bank_bound_prove.bound | smtbmc yices, k-induction | unbounded (k = 3) | induction counterexample, not proved (fails) |
| grant within 22 cycles for the requests taken in the first cycles after the invalidation walk, with the invariants above also asserted | bank_bound | abc bmc3 | 28 | pass |

`bank` asserts all nine bank invariants to depth 28, and `bank_prove` proves the five in the
table unbounded. The lemmas of `formal/svl2_fv_bank_lemmas.sv` are assertions proved by the same
induction, never assumptions on design state: the tag pipe's stage rows against the tag RAM,
MSHRs against the tag RAM and each other, the wait pool, credit reservations and partition
charges, each core's open transactions, slot and grant entry counts, snoops queued and answered,
and the abstract memory. The other four invariants need lemmas that tie each line's state in an
L1 to the snoop answers, keep bits and grants in flight, and the drafted set does not yet close.

The grant bound assumes what section Guarantees of the Interface Specification states: the
memory finishes each read within M = 2 cycles and grants a waiting write-back buffer within M
cycles, each L1 takes a response or snoop within K = 1 cycle and answers a snoop or sends an
ACK within K cycles, and tokens and ceilings never refuse. `formal/bound.f` gives M, K and N to
both bound proofs. Each core has a wait counter for its open read-class request, its RETRY and
its write, and each counter stops only at the answer to its own request. The phase lemmas of
`formal/svl2_fv_bound_lemmas.sv` bound the age of an operation in each stage of the pipe and of
an MSHR pass. The bounds of the MSHR wait, grant, hold and replay phases are not yet proved, and
neither are reads that went through the wait pool, so the read and credit halves of the bound
stay open. The write counter counts the time in the bank, not the wait of a parked write for its
snoop answer before it is offered again.

Each `bank_reach` task removes the invariants, asserts that one corner case never happens and
searches up to depth 32 for the trace that breaks it. Every search uses prompt L1s
(`SVL2_FV_PROMPT`), which take every response and snoop in the cycle of its offer and answer as
soon as the port can carry the answer, and L1 lines from set 0 only (`SVL2_FV_SET0_LINES`). All
but the fill error search also use a prompt memory (`SVL2_FV_PROMPT_MEMORY`) and clean fills
(`SVL2_FV_NO_FILL_ERROR`), and all but the RETRY search no refusals (`SVL2_FV_NO_REFUSAL`). The
bank proof allows all of these choices, so each trace is a run of the bank proof. A task passes
only when the step of its trace lies within the depth of the bank proof, and a case reached later
or not at all fails `make formal`. The reset walk and the memory latency are already at their
minimum, so the step counts come from the bank's own latencies.

| corner case | bank_reach task | reached in step |
|---|---|---|
| a WriteBack completion | writeback_completion | 27 |
| a WriteBack racing a snoop | writeback_snoop_race | 21 |
| a dataless CleanUnique grant | dataless_grant | 38 in a search to depth 44, beyond depth 28 (fails) |
| a CleanUnique that loses and becomes a ReadUnique | clean_unique_lost | not by step 43 of a search to depth 44 (fails) |
| a dirty victim write-back | dirty_victim_writeback | 29, beyond depth 28 (fails) |
| a fill with SLVERR while a secondary miss waits | fill_error_with_waiter | 12 |
| a RETRY followed by its CREDIT | retry_then_credit | 18 |

The unit proofs are unbounded: the snoop unit (grant ordering, grant table, one snoop per
target), the MSHR unit (free counts, victim lock, one transaction per request line, waiter
replay), the wait pool (order, no loss or duplicate), the memory master (one write per line in
flight, no read of a pending line, by k-induction over 12 cycles), the core link (credit
conservation, nothing lost or duplicated) and the quota unit (MSHRs and reservations of a
partition never above its ceiling). The snoop proof holds the maintenance victim input low and
leaves the write-back buffer request of each victim free.

On this tree, `make formal JOBS=2 FORMAL_PROOFS="snoop mshr wait_pool mem port_link quota"`
passed the six unit proofs in 42 s, and `make formal JOBS=2 FORMAL_PROOFS="bank_prove
bank_bound_prove.closed"` passed both in 118 s and 120 s. The other bank tasks were run on their
own with `formal/run_proof.sh` on the tree just before the tag pipe and MSHR units were split, on
a machine loaded to 15 to 18 by other builds. Each further step of `bank` about doubles its time:
depth 24 took 322 s, 26 took 1,173 s and 28 took 3,974 s, so depth 30, which the dirty victim
needs, would take about four hours. `bank_bound_prove.bound` took 38 s to its counterexample,
`bank_bound` 394 s and the searches 93 to 339 s each. The whole `make formal` was not run and
would take well over an hour at JOBS=2, most of it the depth-28 `bank` run.

In simulation, `dv/tb/svl2_tb_checkers.sv` binds `svl2_tb_bank_checker` to every `svl2_bank` in
the top-level testbench, so the properties above run in every Verilator test at the small and
full builds. It follows each core's state of each line from the bank's own messages (grants,
snoops and their answers, WriteBack and Evict) and mirrors the tag RAM from its write port. It
checks the single writer at each grant, inclusion at each grant, presence change and victim
release, one transaction per line and the ceiling every cycle, that every read, RETRY, CREDIT,
write outcome and COMP answers exactly one open request, and that no read or RETRY stays open
for more than 20,000 cycles, the request timeout of the L1 models (`+checker_wait_bound`
raises it for a test that holds memory on purpose). The plusarg `+checker_trace` prints the
events it sees.

## Known issues

| item | reason |
|---|---|
| isolation_pipelined_full | partition 0's hit latency p99 is 23 cycles against 20 when core 0 keeps eight hits in flight while cores 1 to 3 stream (14 solo). The test's stage printout puts the extra wait in the port queue (16 cycles at p99 from REQ to the offer at S1, 5 solo) and 3 cycles in S1 arbitration, while bank 1's S1 takes 716 MSHR passes and 531 credit passes of the streams and leaves core 0's offer waiting in 448 cycles. No write of cores 1 to 3 is taken ahead of core 0's reads. Earlier attempts gave 24 cycles (PORT_WEIGHT[0] = 8), 22 (with a port loss limit of 1) and, for an arbiter that takes a core's write or read in one weighted turn, no change; four response slots per core and bank brought it from 27 to 23. The remaining wait is S1's share between the port and the MSHR and credit passes of the streams |
| stream_dirty_full | 0.438 lines per cycle against 0.5 after two attempts (0.444 before the S1 choice moved a cycle ahead of S1, which gives every MSHR pass one more cycle from its offer to S2). Each core keeps 8 transactions open, so the rate is 32 lines over a miss round trip of about 72 cycles at 50 cycles of memory latency. 0.5 needs a round trip of 64 cycles or less, which needs the fill beats forwarded to the response ahead of the install pass |
| stream_retry_full | 0.381 lines per cycle against 0.5 after two attempts (0.375 with two response slots per core and bank, 0.392 before the S1 choice moved a cycle ahead of S1). An MSHR reserved for a credit stays unused for about 15 cycles while the CREDIT goes to the L1 and the resend comes back, on top of the round trip of stream_dirty_full. A request refused only for want of a free MSHR would have to wait in the wait pool instead of being answered RETRY, which is not built |
| io ordering | the io slave returns R bursts and B responses in the order their addresses were accepted, so a burst that misses holds back later bursts of other IDs |
| io read misses | 0.191 lines per cycle at 40 cycles of memory latency against the slave's 0.25, because the bridge's line slots are held through the miss and the R return (no target is set) |
| io replay data path | the replay of an io write that waited on a lock reads the line and strobes of its bridge slot from the bank's S2 into S3, through the port and a multiplexer over every slot. The path has not been synthesized and is a timing risk at 333 MHz |
| maintenance slot count | the one-in-eight limit counts the steps that the sequencer sends; replays of waiting steps and a step's own MSHR passes are arbitrated with the other MSHR passes |
| maintenance end wait | BUSY waits for every write-back pending in either bank when the last step ends, and for victims still waiting for a write-back buffer, core traffic included. A core write-back of a line that a CLEAN met while it was being evicted is tagged as core traffic, so if it fails the operation ends with DONE alone and the failure shows only as WB_RESP |
| synthesis memory limit | the MSHR line data array (16 lines per bank, 8,320 bits) is back in flops, because the io bridge's partial writes merge fill, snoop and old data into it byte by byte, which the beat-wide line RAMs cannot do yet; `make synth` of the full build therefore needs `SYNTH_MEMORY_MAX_BITS=8320` |
| timing | `make synth` of the full build, last run before the tag RAM pins were registered, misses 333 MHz before placement by 1,071 ps (figures above), on the unbuffered nets from the S1 arbiter into the tag RAM read address and from the S4 data command into the data RAM enables. The tag RAM now takes every pin from flops in its wrapper, one address and enable copy per macro column, loaded by a choice made a cycle ahead of S1 without a new stage. `make synth SYN_TOP=svl2_tagpipe JOBS=2` gives a worst slack of 288.1 ps with no failing endpoint (306.5 ps before), and the macro pins are reached 125 to 135 ps after the clock (the read address 2,229 ps after it before, counting the third of a cycle allowed at the port). The path from the port's queue heads through its pick into the tag pipe crosses units, and the full build has not been synthesized since. The data RAM enables are unchanged. An earlier attempt registered the tag RAM read address and the data RAM command at the macro pins (a new stage between S1 and S2, and one ahead of the data RAM) and kept the MSHR line data in RAM wrappers, one per source of line data. Synthesized with `make synth JOBS=2` at the flow's limit of 4,096 bits, it gave 397,957 cells, 264 macros and -8.6 ps with nine failing endpoints, all on the combinational APB path from PADDR to PRDATA. It lengthens every hit and miss by two cycles (hit_latency_full 11 cycles, throughput_full 1.23 lines per cycle), and with it fairness_weighted_full misses its limit (9.4% against 5%, because partition 0's 16 misses in flight no longer carry its share) and isolation_pipelined_full rises to 31 cycles, so it is not part of this tree |
| area of the pnr build | 237,862 cells, so a whole-block layout is out of reach. `make pnr` lays out the units one by one, and svl2_csr (on an earlier tree), svl2_tokens, svl2_quota, svl2_credit and svl2_snoop have been laid out clean. The MSHR, tag pipe, data, memory and port units have not |
| module size | svl2_port_link.sv and svl2_mem_wbuf.sv (about 760 lines each) are over the 600 lines of logic past which a module is split. svl2_tagpipe.sv and svl2_mshr.sv are split, with 539 and 431 lines of logic |
| coverage, lines not reached | the io bridge's default arm of its response case is unhit, because only a grant sent to the bridge would reach it, and no exclusion covers it. The register file's counter saturation arm is reached only by ecc_count_saturation_small, which presets the counter through the hierarchy with a force because software cannot preset it, so it is not reached from the ports |
| formal | `make formal` fails and runs outside CI, and its whole run was not measured. Five bank invariants (one transaction per line, directory consistency, write outcome, snoop after ACK, MSHR ceiling) and the write half of the grant bound are proved unbounded by k-induction. `single_writer_a`, `owner_recorded_a`, `inclusion_a` and `response_expected_a` are proved to depth 28 only, because their induction needs lemmas that tie each line's L1 state to the snoop answers, keep bits and grants in flight. The dirty victim write-back (step 29), the dataless CleanUnique grant (step 38) and the losing CleanUnique (not by step 43) lie beyond that depth, and each further step of the bank proof about doubles its run time. The read and credit halves of the N = 40 grant bound end with an induction counterexample, because the MSHR wait, grant, hold and replay phases and the reads that went through the wait pool have no proved bounds. The bound's memory assumption is placed at the bank's write-back buffer, not at the AXI B response. Nothing is proved above the bank, and the proofs include neither maintenance steps nor io requests |
| protocol models | `svl2_protocol_all` (CleanUnique, Evict and silent drops together, 244 s) and `svl2_protocol_cmo_io` (203 s) run close to the 300 s limit of a run and fail by time-out on a more loaded machine. The maintenance runs are cut to one core with two lines, or several cores on one line, because two cores with two lines did not finish in ten minutes, so no run has victims together with several cores and maintenance. The models leave out PART_RETRY counts, ERROR on a failed write-back and the one-in-eight step rate, and the pipe model has neither maintenance steps nor io requests |
| planted faults | M02 and M10 stay waived as equivalent. M10 has no finished equivalence proof at CfgSmall or CfgFull (eqy did not finish its 3,770 partitions, and the miter's pdr search was stopped at frame 4), and M02 is proved only at the 200x34 and 256x32 tile shapes, not at 16x576. The rows M01 to M30 were drawn before the drawing command was recorded |
| CI time | `make ci` took 48.2 minutes (figure in Building and testing), over the thirty-minute aim, and `make formal`, which belongs in CI, runs outside it because it fails and its bank proof at depth 28 alone takes over an hour. Most of the excess is the planted faults' top-level builds, which miss the compiler cache since the CI tests build coverage models; building the planted faults with the same coverage flags would let them share it, and is not done |
