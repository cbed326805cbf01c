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
| partition 0 hit latency p99 while cores 1 to 3 stream, eight hits in flight | 20 cycles or fewer | 26 cycles (13 solo) | `make test`, isolation_pipelined_full |
| partition 0 evictions by other partitions, misses against the solo run | none, equal | none, 1024 = 1024 | `make test`, isolation_full |
| memory lines per partition, weights 4:2:1:1, 16 misses in flight per core | within 5% of share | 1.45% | `make test`, fairness_weighted_full |
| the same with 24 misses in flight per core | within 5% of share | 6.1% | `make test`, fairness_weighted_deep_full |
| memory lines per partition, equal weights | within 3% of share | 0.01% | `make test`, fairness_equal_full |
| streaming dirty misses, four cores | 0.5 lines per cycle | 0.444 | `make test`, stream_dirty_full |
| streaming misses with retries | 0.5 lines per cycle | 0.371 | `make test`, stream_retry_full |
| full build, standard cells and macros | | 550,838 cells, 192 macros | `make synth` |
| full build, worst setup slack at 333 MHz, slow corner, before placement | 0 ps or more | -895 ps | `make synth` |
| pnr build, standard cells | under 40,000 for a whole-block layout | 214,154 | `make synth SYN_BUILD=pnr` |

The synthesis figures come from one run on a snapshot of the tree taken while the partition units
were being added, with `SYNTH_MEMORY_MAX_BITS=8320` (see the known issues). Layout was run on svl2_csr alone to
check the flow: every net routed, no router DRC violation, and setup and hold slack positive
at both corners (`make pnr SYN_TOP=svl2_csr`). The whole block has not been laid out.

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
free and steady, the minimums are zero and every way is allowed to both partitions.

| property | proof | method | depth | result |
|---|---|---|---|---|
| single writer: no other core holds a line that a core holds in E or M (`single_writer_a`), and the E or M holder is the recorded exclusive owner or has its victim snoop due (`owner_recorded_a`) | bank | abc bmc3 | 24 | pass |
| inclusion: every line an L1 holds has its presence bit or an MSHR victim record with its snoop due (`inclusion_a`), and the directory is consistent (`dir_consistent_a`) | bank | abc bmc3 | 24 | pass |
| one transaction per line: no two MSHRs lock one line, request or victim (`one_transaction_per_line_a`) | bank | abc bmc3 | 24 | pass |
| nothing duplicated: every grant, RETRY and COMP answers an open request of its core, so none is answered twice, every CREDIT answers one RETRY of its partition, and a write outcome only a write in the bank (`response_expected_a`, `outcome_expected_a`); that nothing is lost is the grant bound below | bank | abc bmc3 | 24 | pass |
| a snoop never overtakes an unacknowledged grant (`snoop_after_ack_a`) | bank | abc bmc3 | 24 | pass |
| MSHRs charged to a partition never above its ceiling (`mshr_ceiling_a`) | bank | abc bmc3 | 24 | pass |
| grant within N = 40 cycles (`grant_bound_a`, assumptions below) for every request | bank_bound_prove | abc pdr, 900 s | unbounded | undecided after 900 s (fails) |
| grant within 22 cycles under the same assumptions, for the requests taken in the first cycles after the invalidation walk | bank_bound | abc bmc3 | 28 | pass |

The grant bound assumes what section Guarantees of the Interface Specification states: the
memory finishes each read within M = 2 cycles and grants a waiting write-back buffer within M
cycles, each L1 takes a response or snoop within K = 1 cycle and answers a snoop or sends an
ACK within K cycles, and tokens and ceilings never refuse.

Each `bank_reach` task removes the invariants, asserts that one corner case never happens and
passes when that assertion fails within the depth of the bank proof. A case that is not
reached there fails `make formal`.

| corner case | bank_reach task | reached in step |
|---|---|---|
| a WriteBack completion | writeback_completion | not reached (step 27 in a deeper search) |
| a WriteBack racing a snoop | writeback_snoop_race | 21 |
| a dataless CleanUnique grant | dataless_grant | not reached (not by step 28 either) |
| a CleanUnique that loses and becomes a ReadUnique | clean_unique_lost | not reached |
| a dirty victim write-back | dirty_victim_writeback | not reached |
| a fill with SLVERR while a secondary miss waits | fill_error_with_waiter | 12 |
| a RETRY followed by its CREDIT | retry_then_credit | 18 |

The unit proofs are unbounded: the snoop unit (grant ordering, grant table, one snoop per
target), the MSHR unit (free counts, victim lock, one transaction per request line, waiter
replay), the wait pool (order, no loss or duplicate), the memory master (one write per line in
flight, no read of a pending line, by k-induction over 12 cycles), the core link (credit
conservation, nothing lost or duplicated) and the quota unit (MSHRs and reservations of a
partition never above its ceiling).

`make formal JOBS=2` took 2,088 s (34.8 minutes) for its 16 runs on a machine loaded by other
builds, and failed on the four unreached corner cases and the undecided `bank_bound_prove`. On
that machine `bank` took 568 s, `bank_bound` 1,056 s and each reach task 100 to 250 s.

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
| cache maintenance operations | not built; CMO_CTRL, CMO_ADDR_LO, CMO_ADDR_HI and CMO_STATUS answer PSLVERR, so reset_regs_small and reset_regs_full fail and are listed as known |
| io build | the io slave bridge is not built; its ports hold ready low and `make test VARIANT=io` fails because no io test exists |
| isolation_pipelined_full | partition 0's hit latency p99 is 26 cycles against 20 when core 0 keeps eight hits in flight while cores 1 to 3 stream |
| fairness_weighted_deep_full | with 24 misses in flight per core, partition 0 sends too few lines (6.1% from its share against 5%), because its link carries a RETRY and a CREDIT for most misses |
| stream_dirty_full | 0.444 lines per cycle against 0.5; the MSHR lifetime of about 72 cycles at 50 cycles of memory latency limits a clean stream to the same figure |
| stream_retry_full | 0.371 lines per cycle against 0.5 with retries in the loop |
| timing | `make synth` misses 333 MHz by 895 ps; the worst paths are the S2 compare and victim choice in the tag pipe, the APB PSLVERR decode of the minimum-sum check, the S3 to quota chain, unbuffered macro nets, and the scrub drop pulse into the register file counter; no fix has been made yet |
| synthesis memory limit | the write-back buffer data array of svl2_mem is 8,320 bits, over the flow's 4,096-bit limit, so `make synth` needs `SYNTH_MEMORY_MAX_BITS=8320` |
| area of the pnr build | 214,154 cells, so neither a whole-block layout nor the 40,000-cell limit is met; layout unit by unit is not set up |
| coverage | the coverage target (90% of lines and branches) is not built |
| pinned waiters | a miss that waits because every allowed way of its set is pinned is replayed only when the pinning MSHR frees; a long chain of takeovers on that MSHR can delay it without a bound |
| protocol models | `make model` does not finish: svl2_protocol explored 11.6 million states with 1.8 million still queued at its limit and found no error, and svl2_pipe also reached its limit; both must be cut down to finish within five minutes |
| formal | `make formal` fails. The bank invariants (single writer, inclusion, one transaction per line, nothing duplicated, MSHR ceiling) are proved to depth 24 only, and a run of abc pdr on them (with fill errors tied off) stopped undecided after 1,200 s. Four of the seven corner cases are not reached within depth 24: a WriteBack completion (first reached in step 27 in a deeper search), a dataless CleanUnique grant (not reached by step 28, where that search was stopped), a CleanUnique that loses and a dirty victim write-back. The bank proof took 147 s to depth 24 in one run and 568 s on a loaded machine, and each further step takes about twice as long as the one before, so a run to depth 28 was stopped in step 22 after four minutes. The grant bound is checked to depth 28 for the first requests only, and bank_bound_prove ends undecided after 900 s, so a grant within a bound is not proved. Nothing is proved above the bank |
| CI time | `.ci/run` takes about 21 minutes on 8 cores, over the ten-minute aim |
