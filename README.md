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
| doc/verification.rst | test flow, coverage, planted faults, proofs, synthesis and layout runs behind the figures below |
| doc/netlist.rst | the netlist checks of the pnr build |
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
| `make model` | rumur models of the message protocol with maintenance operations and the io bridge, and of the tag pipe, twelve runs (outside CI, run times in the known issues) |
| `make model-faults` | applies each planted fault of `model/faults.tsv` to a copy of its run's model, and every copy must fail its run (outside CI) |
| `make synth` | synthesis and timing of the full build on ASAP7, with a check that a flop drives every RAM macro pin; `SYN_VARIANT=io` takes the io build and `SYN_BUILD=pnr` the layout build (outside CI) |
| `make pnr` | layout of the 128 KiB, 8-way build unit by unit, from the units of `PNR_UNITS` in `syn/syn.mk`, failing when any unit's layout fails or is not clean (outside CI) |
| `make netlist-check` | an Icarus run of the synthesized netlist of the pnr build from X that checks every control output after reset (`make netlist-xstart`), and the smoke test on that netlist in Verilator (`make netlist-test`), outside CI |

The test command is `make ci`, which `.ci/run` calls after installing its Debian packages. It
ends with the line that counts the top-level tests of both builds. The flow behind each command
is described in doc/verification.rst.

## Features

| feature | state |
|---|---|
| four credited core links with read and write buffers, weighted round-robin with a 32-cycle age bound | built, tested at the top level |
| per-bank four-stage tag pipe over a 1R1W tag and directory RAM, MESI directory with presence bits, S1 op chosen a cycle ahead from registered candidates, port bound of four internal passes in S1 | built, unit and top-level tests |
| 16 MSHRs per bank, request and victim locks, in-order wait lists, takeover by a waiter, bounded wait of a miss whose ways are all pinned, line data in one RAM per beat with staging | built, unit and top-level tests |
| snoops with grant IDs and grant tables, dirty data forwarding, WriteBack races | built, unit and top-level tests |
| tree PLRU restricted to the partition's way mask and unpinned ways, occupancy counts | built, top-level tests |
| data RAM with SECDED per 64 bits, scrub of corrected lines, poison per word, a fill with an error on either beat poisoned whole | built, unit and top-level tests |
| every pin of the tag, data, write-back buffer and MSHR line RAMs driven straight by a flop, one copy per macro column, checked in the netlist by `make synth` | built |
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
| partition 0 hit latency p99 while cores 1 to 3 stream, eight hits in flight, read in sequence, four in each bank | 20 cycles or fewer | 26 cycles (14 solo) | `make test`, isolation_pipelined_full |
| partition 0 evictions by other partitions, misses against the solo run | none, equal | none, 1024 = 1024 | `make test`, isolation_full |
| maintenance steps per bank, CLEAN of everything on an idle full build | at most one pipe slot in eight | one step in 8.06 cycles, 65,540 cycles for 8,192 steps per bank | `make test`, cmo_full and cmo_rate_full |
| core request slots of bank 0 lost while a CLEAN of everything runs under hits | at most one in eight | 0.124 per cycle | `make test`, cmo_rate_full |
| memory lines per partition, weights 4:2:1:1, 16 misses in flight per core | within 5% of share | 0.011% | `make test`, fairness_weighted_full |
| the same with 24 misses in flight per core | within 5% of share | 0.013% | `make test`, fairness_weighted_deep_full |
| memory lines per partition, equal weights | within 3% of share | 0.008% | `make test`, fairness_equal_full |
| streaming dirty misses, four cores with 8 in flight each, each core stores to every line it reads and keeps it until the L2 recalls it | 0.5 lines per cycle | 0.438 | `make test`, stream_dirty_full |
| streaming misses with retries, clean reads, 32 in flight per core | 0.5 lines per cycle | 0.381 | `make test`, stream_retry_full |
| miss latency from REQ to the first RSP beat in the dirty stream, 50 cycles of memory latency, p50 / p99 | | 71 / 71 cycles | `make test`, stream_dirty_full |
| the same in the stream with retries, from the granted request / from its first send | | 74 / 86 cycles, 361 / 657 cycles | `make test`, stream_retry_full |
| WriteBack of a line just filled while three cores spin on it, core queue to COMP | 300 cycles (the test's bound) | 39 cycles | `make test`, spinlock_small and spinlock_full |
| full build, standard cells and macros | | 472,733 cells, 240 macros | `make synth` |
| full build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | 314.0 ps, no failing endpoint, every RAM macro pin from a flop or tied | `make synth` |
| pnr build, standard cells and macros | under 40,000 for a whole-block layout | 239,127 cells, 34 macros, on the tree before the write-back buffer and MSHR line RAM pin flops | `make synth SYN_BUILD=pnr` |
| pnr build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | 178.1 ps, no failing endpoint, on the same tree | `make synth SYN_BUILD=pnr` |
| io build, standard cells and macros, and worst setup slack at 333 MHz before placement, the io replay path included | 0 ps or more | 635,747 cells, 240 macros, 259.8 ps, no failing endpoint, on the tree before the write-back buffer and MSHR line RAM pin flops | `make synth SYN_VARIANT=io` |
| units laid out clean at the pnr build: every signal net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit | 12 of 13 (unit rows below; svl2_mem on the tree before the hold repair margin), svl2_data without a finished layout | `make pnr` |
| svl2_tagpipe laid out: signal nets routed, router DRC violations, worst setup / hold slack at WC and at BC | every net, none, 0 ps or more | 23,140 of 23,140, none, 83.1 / 71.2 ps and 542.7 / 4.8 ps (21,074 cells, 5 macros) | `make pnr-unit SYN_TOP=svl2_tagpipe` |
| svl2_mshr laid out, the same figures | every net, none, 0 ps or more | 26,698 of 26,698, none, 14.2 / 75.4 ps and 502.5 / 28.2 ps (25,428 cells) | `make pnr-unit SYN_TOP=svl2_mshr` |
| svl2_port_bank_arb laid out, the same figures | every net, none, 0 ps or more | 9,035 of 9,035, none, 141.3 / 87.4 ps and 537.3 / 32.9 ps (6,255 cells) | `make pnr-unit SYN_TOP=svl2_port_bank_arb` |
| svl2_port_fwd laid out, the same figures | every net, none, 0 ps or more | 16,899 of 16,899, none, 392.7 / 79.6 ps and 692.2 / 29.8 ps (14,808 cells) | `make pnr-unit SYN_TOP=svl2_port_fwd` |
| svl2_tokens, svl2_credit, svl2_snoop, svl2_quota and svl2_cmo_seq laid out, the same figures | every net, none, 0 ps or more | every net, none, worst 136.4 / 73.3 ps at WC and 583.3 / 27.2 ps at BC (svl2_credit) | `make pnr-unit SYN_TOP=<unit>` |
| svl2_csr laid out, the same figures | every net, none, 0 ps or more | 12,594 of 12,594, none, 222.0 / 76.1 ps and 609.3 / 27.6 ps (12,219 cells) | `make pnr-unit SYN_TOP=svl2_csr` |
| svl2_port_link laid out, the same figures | every net, none, 0 ps or more | 12,283 of 12,283, none, 403.1 / 68.3 ps and 696.0 / 24.3 ps (10,606 cells) | `make pnr-unit SYN_TOP=svl2_port_link` |
| control outputs of the pnr netlist started from X, reset and 600 cycles after it | every one known | every one known, INIT_DONE read 132 cycles after reset, on a netlist of an earlier tree | `make netlist-xstart` |
| smoke test on the pnr netlist, standard cells as gates from their Liberty functions | passes | passes in 4,369 cycles, as on the RTL, on a netlist of an earlier tree | `make netlist-test` |
| io reads of resident lines | | 0.249 lines per cycle (the slave's limit is 0.25) | `make test VARIANT=io`, io_throughput_full |
| io whole-line writes of resident lines | | 0.250 lines per cycle | `make test VARIANT=io`, io_throughput_full |
| io reads that miss, 40 cycles of memory latency | | 0.191 lines per cycle | `make unit-io`, full build |
| io whole-line writes that miss | | 0.246 lines per cycle | `make unit-io`, full build |
| longest wait of an io write on a line that cores 0 and 1 take in turn with ReadUnique | | 62 cycles (CfgSmallIo), 570 cycles (CfgFullIo) | `make test VARIANT=io`, io_write_locked_small and io_write_locked_full |
| RTL line points hit, both builds | 90% per file and for the block | 99.9% (815 of 816), every file at least 96.4% | `make ci` (coverage report) |
| RTL branch points hit, both builds | 90% per file and for the block | 99.9% (977 of 978), every file at least 98.5% | `make ci` (coverage report) |
| test plan cover points hit | every point | 130 of 130 | `make ci` (coverage report) |
| RTL lines and branches, cpu build alone / io build alone | | 99.5% and 97.1% / 99.9% and 99.4% | `make ci` (build reports) |

## Known issues

| item | reason |
|---|---|
| isolation_pipelined_full | partition 0's hit latency p99 is 26 cycles against 20 when core 0 keeps eight hits in flight while cores 1 to 3 stream (14 solo). Core 0 reads its resident lines in sequence, alternating banks, so four of its hits are in flight in each bank. The figure holds for that pattern only. With hits drawn at random, more than four can fall in one bank, and the later ones also wait for a grant entry (four per core and bank), which no listed test measures. The test's stage printout puts the extra wait in the port queue (16 cycles at p99 from REQ to the offer, 3 solo) and 4 cycles at p99 from the offer to S1, and counts 1,433 cycles in which core 0's read head lost the port's pick to another core's read and 574 in which its pick was not taken by S1. It was 23 cycles before the S1 choice moved a cycle ahead of S1. Earlier attempts gave 24 cycles (PORT_WEIGHT[0] = 8), 22 (with a port loss limit of 1) and, for an arbiter that takes a core's write or read in one weighted turn, no change; four response slots per core and bank brought it from 27 to 23. The remaining wait is S1's share between the port and the MSHR and credit passes of the streams, and the port's weighted turn among the reads of four cores |
| stream_dirty_full | 0.438 lines per cycle against 0.5 after two attempts, with each core storing to every line it reads and keeping it until the L2 recalls it (0.444 before the S1 choice moved a cycle ahead of S1, which gives every MSHR pass one more cycle from its offer to S2). Each core keeps 8 transactions open, so the rate is 32 lines over a miss round trip of about 71 cycles at 50 cycles of memory latency. Fill forwarding, written twice and left out of this tree, gave 0.394 and 0.380: the MSHR keeps its lock until the install, so forwarding does not shorten the MSHR's life and only brings each core's next misses earlier, into a bank whose MSHRs are all busy (2,871 RETRYs against none) |
| stream_retry_full | 0.381 lines per cycle against 0.5 after two attempts (0.392 before the S1 choice moved a cycle ahead of S1). An MSHR reserved for a credit stays unused for about 15 cycles while the CREDIT goes to the L1 and the resend comes back, on top of the round trip of stream_dirty_full. Early credits that name a busy MSHR whose fill has arrived, written twice with the AR of a miss at allocation and left out of this tree, gave 0.400 with an MSHR life of 69 cycles at p50 (64 would carry 0.5), raised isolation_pipelined_full to 31 cycles and failed two io tests with memory errors |
| io ordering | the io slave returns R bursts and B responses in the order their addresses were accepted, so a burst that misses holds back later bursts of other IDs |
| io read misses | 0.191 lines per cycle at 40 cycles of memory latency against the slave's 0.25, because the bridge's line slots are held through the miss and the R return (no target is set) |
| maintenance slot count | the one-in-eight limit counts the steps that the sequencer sends; replays of waiting steps and a step's own MSHR passes are arbitrated with the other MSHR passes |
| maintenance end wait | BUSY waits for every write-back pending in either bank when the last step ends, and for victims still waiting for a write-back buffer, core traffic included. A core write-back of a line that a CLEAN met while it was being evicted is tagged as core traffic, so if it fails the operation ends with DONE alone and the failure shows only as WB_RESP |
| timing | `make synth` of the full build meets 333 MHz before placement (figures above); the io build's figure is from the tree before the write-back buffer and MSHR line RAMs took their pins from flops. The MSHR unit alone gives -318.8 ps at the full build (106 failing endpoints, -601.7 ps before its pass pick was restructured), on paths from its inputs through the pass pick to its outputs, which the unit's port delays leave a third of the cycle (`make synth SYN_TOP=svl2_mshr`), and the memory unit alone 445.9 ps. The worst path of the block is the write PSLVERR, decoded from PADDR in the access phase. Layout runs unit by unit at the pnr build, so the wire delay of the paths that cross units, such as the port's pick from its queue heads into the tag pipe's S1 choice and the tag RAM pin flops, has not been measured after placement |
| RAM pins and miss path | of the revision in the Architecture Reference, this tree has every RAM pin from a flop, the S1 choice a cycle ahead of S1 merged with the port's pick, the MSHR line data in one RAM per beat with staging, the APB read flop with one wait state and the scrub check in S3. Fill forwarding (R16, R18), the AR of a miss at allocation with a dirty victim (R21) and early credits that name an MSHR (R17) are not built. Each was written twice and left out of this tree, for the figures and failures given in the two stream rows (Saverne-L2 Verification and Implementation, section Synthesis and layout) |
| layout | `make pnr` fails, because svl2_data has no finished layout. The pnr build has 239,127 cells, so `make pnr` lays it out unit by unit, with port delays measured from a flop of the unit (Saverne-L2 Verification and Implementation, section Synthesis and layout). svl2_data reached global routing with every setup path met and hold repaired to -1.6 ps at the fast corner on one data RAM write data pin, after 1,430 hold buffers. On the worst path the macro's clock pin is 76 ps later than its pin flop's, because the clock tree gives the macros a branch of their own with one leaf buffer for four macros. Its detailed routing reached 17.6 GB in its first iteration and was stopped by the out-of-memory killer while the tag pipe's route ran beside it, and it was not run again, because it cannot share the machine with another layout. svl2_mem was laid out clean on the tree before the 20 ps hold repair margin and has not been run again since; its RTL has not changed. The snoop response hold of each bank (an OR of three terms in svl2_bank) and the wires between units are outside every unit layout, and the paths that cross units are timed only by `make synth` of the full build, before placement |
| netlist test | `make netlist-test` simulates the standard cells as generic gates taken from their Liberty functions, because Verilator did not finish elaborating the netlist with the platform's cell models in 80 minutes, so it covers synthesis and mapping but not the cells' own Verilog models, which only the X start uses. No fault has been planted in the gate netlist to show the test failing. The conversion and build take about 50 minutes. Both netlist checks were run on an earlier tree and not again after this tree's changes to the bank arbiter, the MSHR pass pick, the port's snoop response unit and the quota |
| coverage, lines not reached | the io bridge's default arm of its response case is unhit, because only a grant sent to the bridge would reach it, and no exclusion covers it. The register file's counter saturation arm is reached only by ecc_count_saturation_small, which presets the counter through the hierarchy with a force because software cannot preset it, so it is not reached from the ports |
| formal | `make formal` fails and runs outside CI. On the formal build (2 cores, 2 sets, 2 ways, 2 MSHRs) all nine bank invariants are proved unbounded by k-induction at depth 3: single writer, recorded owner, inclusion, responses expected once, one transaction per line, directory consistency, write outcome, snoop after ACK and MSHR ceiling. The write half of the grant bound is proved the same way. The proofs assume two abstract L1s and an abstract memory written from the Interface Specification, cut the data path, hold no bit errors in the RAM and have no maintenance steps or io requests. The read and credit halves of the N = 40 grant bound end with an induction counterexample (`lemma_hold_phase_a`), because the MSHR wait, grant, hold and replay phases and the reads that went through the wait pool have no proved bounds, and the bound's memory assumption is placed at the bank's write-back buffer, not at the AXI B response. The losing CleanUnique is not reached by step 31 of its search, nor by step 46 of a stopped deeper one. Nothing is proved above the bank. `bank_prove` took 1,140 to 1,694 s on a loaded machine |
| protocol models | each run must finish within 200 s on a loaded machine. Run one at a time at a load of 21 to 35, every run passed within 138 s. `svl2_protocol_evict` (62 s of CPU) and `svl2_protocol_clean_unique` (54 s) are kept whole and can pass 200 s at a load of 45. `svl2_protocol_clean_unique_evict` leaves out ReadUnique and silent drops, so no run has ReadUnique, CleanUnique and Evict together, and `svl2_protocol_cmo_cores` sends maintenance steps by address only. The maintenance runs are cut to one core with two lines, or several cores on one line, so no run has victims together with several cores and maintenance. The models leave out PART_RETRY counts, ERROR on a failed write-back and the one-in-eight step rate, and the pipe model has neither maintenance steps nor io requests |
| planted faults | M02 and M10 stay waived as equivalent. M10 has no finished equivalence proof at CfgSmall or CfgFull (eqy did not finish its 3,770 partitions, and the miter's pdr search was stopped at frame 4), and M02 is proved only at the 200x34 and 256x32 tile shapes, not at 16x576. The rows M01 to M30 were drawn before the drawing command was recorded |
| formal outside CI | `make formal`, which belongs in CI, runs outside it because it fails, and `bank_prove` alone takes 19 to 28 minutes. `make ci`, run by `.ci/run` on a clean clone with an empty HOME and an empty compiler cache on an eight-core machine shared with one layout route and the full build's synthesis, took 1,996 s (33.3 minutes) without it, above the 30 minutes that CI is allowed: 603 s up to the top-level tests, 616 s for the two top-level lists side by side, then the coverage report and the 48 planted faults (44 killed, 2 equivalent, 2 waived). The run before, on a machine shared with one layout, took 1,632 s |
