# Saverne-L2

Saverne-L2 is a 1 MiB, 16-way, two-bank inclusive L2 cache in SystemVerilog. It is also the MESI
coherence directory for four application cores, keeps 32 misses in flight, and talks to memory
through a 256-bit AXI4 master. Software configures it through a 32-bit APB register file.

```
             core 0..3 links (REQ, RSP, SNP, SNPRSP, ACK)      io AXI4 slave (io build)
                               |                                       |
                     +---------+---------------------------------------+--------+
                     |                         svl2_port                          |
                     |  credits, read and write buffers, per-bank arbiters,       |
                     |  response and snoop muxes                                  |
                     +-------------+-------------------------------+--------------+
                                   |                               |
                 +-----------------+-----------+   +---------------+-------------+
                 | svl2_bank 0                 |   | svl2_bank 1                 |
                 |  svl2_tagpipe + svl2_repl   |   |  (same units)               |
                 |  svl2_mshr   svl2_snoop     |   |                             |
                 |  svl2_data                  |   |                             |
                 +-----------------+-----------+   +---------------+-------------+
                                   |                               |
                     +-------------+-------------------------------+--------------+
                     |                          svl2_mem                          |
                     |   AXI4 master, write-back buffers, pending-write and       |
                     |   failed-write tables                                      |
                     +-------------------------------+----------------------------+
                                                     |
                                              AXI4 memory, 256 bit
       APB --- svl2_csr (registers, counters, error status, irq_o)
```

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, core port protocol, request outcomes, AXI4 and APB behaviour, errors, reset |
| doc/registers.rst | register map |
| doc/architecture.rst | microarchitecture reference |
| doc/design_review.rst | design review findings and the tests that cover them |
| include/svl2_regs.h | register offsets and fields for software |

## Building and testing

The tools are Verilator 5, slang, Yosys with its slang front end, SymbiYosys, rumur and the
OpenROAD flow with the ASAP7 platform. `.ci/run` installs the Debian packages it needs.

| command | what it does |
|---|---|
| `make ci` | lint, elab, unit tests, planted faults and top-level tests; `.ci/run` runs the same steps |
| `make lint` | Verilator -Wall and slang on the cpu and io builds |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make unit` | unit testbenches of the tag pipe, MSHR and snoop units, data unit, RAM wrappers, memory unit and credit units |
| `make test VARIANT=cpu` | top-level tests of `dv/tests/cases/tests.txt`, ending in `N passed, N failed` |
| `make mutants` | runs each planted fault of `dv/mutants/mutants.tsv` against its test (the faults are deliberate test bugs applied to a copy) |
| `make formal` | SymbiYosys proofs at the formal build (outside CI) |
| `make model` | rumur models of the message protocol and the tag pipe (outside CI) |
| `make synth` | synthesis and timing of the full build on ASAP7 (outside CI) |
| `make pnr` | layout of the 128 KiB, 8-way build (outside CI) |

The test command is `make ci`. On an 8-core machine it takes about 21 minutes, most of it in the
planted-fault runs and the top-level tests.

## Features

| feature | state |
|---|---|
| four credited core links with read and write buffers, weighted round-robin with a 32-cycle age bound | built, tested at the top level |
| per-bank four-stage tag pipe over a 1R1W tag and directory RAM, MESI directory with presence bits | built, unit and top-level tests |
| 16 MSHRs per bank, request and victim locks, in-order wait lists, takeover by a waiter | built, unit and top-level tests |
| snoops with grant IDs and grant tables, dirty data forwarding, WriteBack races | built, unit and top-level tests |
| tree PLRU restricted to the partition's way mask and unpinned ways, occupancy counts | built, top-level tests |
| data RAM with SECDED per 64 bits, scrub of corrected lines, poison per word | built, unit and top-level tests |
| AXI4 master with write-back buffers, pending-write and failed-write tables | built, unit and top-level tests |
| retry credits, MSHR quotas per partition and token buckets | built, unit and top-level tests |
| APB register file, counters, error status and interrupt | built except the maintenance registers |
| cache maintenance operations | not built |
| io build with the 128-bit I/O-coherent AXI4 slave | not built |

## Measured results

| figure | target | measured | source |
|---|---|---|---|
| unloaded hit latency, REQ flit to first RSP beat | 12 cycles or fewer | 9 cycles | `make test`, hit_latency_full |
| aggregate throughput under random hits, four cores | at least 0.9 lines per cycle | 1.41 lines per cycle | `make test`, throughput_full |
| partition 0 hit latency p99 while cores 1 to 3 stream, one hit at a time | 20 cycles or fewer | 13 cycles (9 solo) | `make test`, isolation_full |
| partition 0 hit latency p99 while cores 1 to 3 stream, eight hits in flight | 20 cycles or fewer | 25 cycles (13 solo) | `make test`, isolation_pipelined_full |
| partition 0 evictions by other partitions, misses against the solo run | none, equal | none, 1024 = 1024 | `make test`, isolation_full |
| memory lines per partition, weights 4:2:1:1, 16 misses in flight per core | within 5% of share | 1.14% | `make test`, fairness_weighted_full |
| the same with 24 misses in flight per core | within 5% of share | 6.1% | `make test`, fairness_weighted_deep_full |
| memory lines per partition, equal weights | within 3% of share | 0.01% | `make test`, fairness_equal_full |
| streaming dirty misses, four cores | 0.5 lines per cycle | 0.444 | `make test`, stream_dirty_full |
| streaming misses with retries | 0.5 lines per cycle | 0.375 | `make test`, stream_retry_full |
| full build, standard cells and macros | | 550,838 cells, 192 macros | `make synth` |
| full build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | -895 ps | `make synth` |
| pnr build, standard cells | under 40,000 for a whole-block layout | 214,154 | `make synth SYN_BUILD=pnr` |

The synthesis figures come from one run on a snapshot of the tree taken while the partition units
were being added, with `SYNTH_MEMORY_MAX_BITS=8320` (see the known issues). Layout was run on svl2_csr alone to
check the flow: every net routed, no router DRC violation, and setup and hold slack positive
at both corners (`make pnr SYN_TOP=svl2_csr`). The whole block has not been laid out.

## Known issues

| item | reason |
|---|---|
| cache maintenance operations | not built; CMO_CTRL, CMO_ADDR_LO, CMO_ADDR_HI and CMO_STATUS answer PSLVERR, so reset_regs_small and reset_regs_full fail and are listed as known |
| io build | the io slave bridge is not built; its ports hold ready low and `make test VARIANT=io` fails because no io test exists |
| isolation_pipelined_full | partition 0's hit latency p99 is 25 cycles against 20 when core 0 keeps eight hits in flight while cores 1 to 3 stream. The test's stage printout puts the extra wait in the port queue (18 cycles at p99 from REQ to the offer at S1, 7 solo), while S1 arbitration adds at most 4 and the response path at most 3. PORT_WEIGHT[0] = 8 gives 24 cycles, and a port loss limit of 1 with that weight gives 22, so the stream cores' write-class requests, which go ahead of reads, and their aged heads are the likely cause; no fix has been made |
| fairness_weighted_deep_full | with 24 misses in flight per core, partition 0 sends too few lines (6.1% from its share against 5%), because its link carries a RETRY and a CREDIT for most misses |
| stream_dirty_full | 0.444 lines per cycle against 0.5; the MSHR lifetime of about 72 cycles at 50 cycles of memory latency limits a clean stream to the same figure |
| stream_retry_full | 0.375 lines per cycle against 0.5 with retries in the loop |
| timing | `make synth` misses 333 MHz by 895 ps; the worst paths are the S2 compare and victim choice in the tag pipe, the APB PSLVERR decode of the minimum-sum check, the S3 to quota chain, unbuffered macro nets, and the scrub drop pulse into the register file counter; no fix has been made yet |
| synthesis memory limit | the write-back buffer data array of svl2_mem is 8,320 bits, over the flow's 4,096-bit limit, so `make synth` needs `SYNTH_MEMORY_MAX_BITS=8320` |
| area of the pnr build | 214,154 cells, so neither a whole-block layout nor the 40,000-cell limit is met; layout unit by unit is not set up |
| coverage | the coverage target (90% of lines and branches) is not built |
| protocol models | `make model` does not finish: svl2_protocol explored 11.6 million states with 1.8 million still queued at its limit and found no error, and svl2_pipe also reached its limit; both must be cut down to finish within five minutes |
| formal | `make formal` passes eight proofs (six unbounded, the bank invariants to depth 24, a response bound to depth 28) but is not yet part of CI; the depth-24 bank proof does not reach a WriteBack completion, a dataless CleanUnique grant or a dirty victim write-back, the depth-28 bound covers only requests taken in the first cycles after the invalidation walk, so a grant within a bound is not proved in general, and there is no proof of the whole top |
| CI time | `.ci/run` takes about 21 minutes on 8 cores, over the ten-minute aim |
