Saverne-L2 Design Review
========================

The architecture was reviewed before design work by reviewers who had no part in it and were
given only the requirements and the plan. They worked concrete cases through the plan step by
step, with operations meeting on the same state, full queues, and errors and resets in
mid-operation, and they recomputed its budgets. Each row below is a case that failed in the plan
as it stood, with its severity, the fix now in the architecture or the reason for none, and the
test or run that covers it. Rows R1 to R15 come from the first review. Rows S1 to S6 come from a
second review of the plan with those fixes in, and their fixes are part of the Saverne-L2
Interface Specification and the Saverne-L2 Architecture Reference. Rows T1 to T3 come from
reviews of later changes to the microarchitecture, and rows U1 to U9 from a review of the plan
with the maintenance operations, the io slave, the port bound and the write-back buffer RAM in.
Rows R16 to R21 come from a review of the revision of the RAM pins and the miss path.
A row whose fix is "none yet" is also a known issue in the README. Tests are named as in
``dv/tests/cases/tests.txt``, io tests as in ``dv/tests/cases/tests_io.txt``, and other runs by
their make target.

.. list-table:: Findings
   :header-rows: 1
   :widths: 5 33 11 31 20

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - Core 0's E grant for X is still in its response staging when core 1's ReadUnique X snoops
       core 0. Core 0, still in I, answers I and then installs E beside core 1. An ACK without
       an ID cannot tell which grant it closes when grants leave out of order.
     - Coherence
     - Grants carry a grant ID. Each bank keeps a grant table per core, written in S4 when it
       grants and cleared by the ACK, and a snoop waits while the target core's table holds its
       line.
     - ``grant_order_small``
   * - R2
     - A partition 3 miss is refused because the free MSHRs only cover partition 0's unused
       minimum. Only partitions 1 and 2 free MSHRs later, so partition 3 never gets a CREDIT and
       core 3 hangs. A retry for a full wait pool or an all-pinned set hangs the same way.
     - Deadlock
     - Each bank has a credit arbiter that picks, round-robin over partitions, a pending retry
       whose partition now passes admission and for which a wait entry is free, and reserves
       before it credits. A miss whose allowed ways are all pinned waits on a pinning MSHR.
     - ``retry_starvation_small``, ``retry_starvation_full`` and ``make unit-credit``
   * - R3
     - The wait pool has one free entry. Operation A takes it in S4 while operation B, on
       another set, sees it free in S3 and also decides to wait. The pool overflows.
     - Lost request
     - S3 counts every pooled resource that S4 takes or frees in the same cycle (MSHRs, wait
       entries, tokens and credit reservations).
     - ``wait_pool_small``, ``random_small_1`` to ``random_small_4`` and
       ``make unit-tagpipe``
   * - R4
     - Fill A replaces victim V's tag while core 1's SnpInv V is unanswered, so V's presence is
       recorded nowhere. The MSHR is then taken over by a waiter on A and sends a snoop with the
       same snoop ID, so core 1's dirty V can be taken for A.
     - Data corruption
     - The MSHR's victim record is V's directory state until the victim lock releases, and no
       MSHR is freed or taken over before that. The snoop ID carries a victim bit.
     - ``victim_fill_small`` and ``make unit-mshr``
   * - R5
     - Core 1's ReadUnique X receives core 0's dirty data through SnpInv and forwards it, but
       the L2 keeps the old X. Core 1 drops X silently and core 2 then reads stale data. An io
       read that downgrades an owner loses data the same way.
     - Data corruption
     - Dirty snoop data that is not a victim eviction is always written into the L2 with dirty
       set, in the pass that answers the request.
     - ``dirty_forward_small`` and ``random_small_3``, and for the io read ``io_owned_read_small``
       and ``io_owned_read_full``
   * - R6
     - A WriteBack that meets a full wait pool is answered RETRY, and a maintenance step refused
       for quota starves because freed MSHRs are reserved for cores.
     - Deadlock
     - WriteBack and Evict are never answered RETRY. The maintenance sequencer is a requester in
       the credit scheme.
     - ``cmo_quota_small`` and ``cmo_quota_full`` for the maintenance steps, and
       ``wait_pool_small`` for the WriteBack
   * - R7
     - A WriteBack of victim X is answered as stale while SnpInv X is still on its way to the
       same core. The L1 frees its buffer on the completion, answers the snoop with I and no
       data, and the dirty data is lost.
     - Data corruption
     - The L1 keeps a WriteBack's buffer until its completion. A write that meets a pending
       snoop to its own core is parked, as in S2.
     - ``wb_race_small`` and ``wb_race_full``
   * - R8
     - The accelerator writes 16 bytes into a line whose fill returned SLVERR. The full-line
       write that merges them clears the poison, and core 2 reads 48 bytes of garbage as good
       data. SNPRSP and WriteBack had no poison field, so an L1's write into a poisoned line
       cleaned it too.
     - Data corruption
     - Poison is kept per 64-bit word as a reserved check pattern, travels on RSP, WriteBack and
       SNPRSP, and is cleared only when a whole word is written with good data.
     - ``poison_small``, and for the io half ``io_poison_small`` and ``io_poison_full``
   * - R9
     - A dirty victim's write-back gets SLVERR. A later read of the line fetches the old copy
       from memory with OKAY and delivers stale data without poison.
     - Data corruption
     - A failed or poisoned write-back enters a failed-write table per bank, and a later fill of
       the line is installed poisoned. Overflow sets a sticky error.
     - ``wb_error_small`` and ``make unit-mem``
   * - R10
     - Core 1's request is retried for partition 1, and software then moves core 1 to partition
       2. The credited resend is stamped partition 2, so it either exceeds partition 2's ceiling
       or leaks partition 1's reservation.
     - Isolation, deadlock
     - RETRY names the partition charged, the resend carries it as its override, and a credited
       request is charged to the reserved partition.
     - ``port_part_change_small``, ``quota_small``, ``quota_full``, ``reg_traffic_small``,
       ``reg_traffic_full`` and ``make unit-credit``
   * - R11
     - Write-back buffers held until B live about 55 cycles. At 0.25 dirty victims per cycle
       per bank that needs 14 buffers, and with 8 a write stream reaches 58% of the port.
     - Target missed
     - A write-back buffer holds data only until its last W beat, and the address waits for B in
       a pending-write table. An MSHR waits for a buffer without holding the pipe.
     - ``stream_dirty_full``, a known issue at 0.444 lines per cycle against the limit of 0.5
   * - R12
     - With tokens 64:32:16:16 and four reserved MSHRs each, throttled partitions park MSHRs
       while they wait for tokens, and the shares come out 36/32/16/16% instead of
       50/25/12.5/12.5%.
     - Target missed
     - A miss takes its token at admission, so a throttled partition holds no MSHR. The
       fairness test sets ceilings that cover each partition's rate times the miss lifetime.
     - ``fairness_weighted_full``, ``fairness_equal_full`` and ``make unit-credit``.
       ``fairness_weighted_deep_full`` is a known issue at 11.2% from its share against 5%.
   * - R13
     - A credited miss holds a reserved MSHR idle through the credit round trip, about 66 cycles
       in all, which gives 16/66 = 0.485 lines per cycle against 0.5.
     - Performance
     - No change. The loss is small and is measured. If the measurement falls short, a credit
       can be sent as soon as the freeing MSHR's fill data has arrived.
     - ``stream_retry_full``, a known issue at 0.328 lines per cycle against 0.5
   * - R14
     - The S3 quota decision chains an add, a max, a seven-input sum and a compare, about
       3.45 ns against 2.8 ns.
     - Timing
     - The admission inputs are registers updated by one step on each allocation and release,
       and recomputed after a PART_MSHR write while admission pauses.
     - ``make synth-timing``
   * - R15
     - The 128 KiB pnr build keeps full-size buffers in flops, about 57,000 cells, past the
       40,000-cell limit for a whole-block layout.
     - Area
     - The pnr build cuts MSHRs, write-back buffers and wait entries. If it is still too large,
       layout runs unit by unit from the same configuration and SDC.
     - ``make pnr`` and ``make pnr-report``
   * - S1
     - Dirty line V with no L1 holder is picked as a victim, and its lock releases once its data
       is in a write-back buffer. Before the fill replaces V's tag, core 1 hits V and is granted
       E, and after the fill the L2 no longer tracks that copy, so a second core can also own V.
       A read of V after the fill, with AWREADY low, goes to memory before V has reached the
       pending-write table and returns old data.
     - Coherence, data corruption
     - The S4 pass that allocates the MSHR writes the victim way invalid and moves the victim's
       directory state into the MSHR's victim record. A line enters the pending-write table
       when its write-back buffer is granted and stays until B, and no read of it is issued
       meanwhile.
     - ``victim_reaccess_small`` and ``make unit-mem``
   * - S2
     - Core 0 holds a spinlock in line X and evicts X with a WriteBack, while cores 1 to 3 spin
       on X with ReadUnique. The WriteBack waits for X's lock, and each waiter takes over the
       MSHR before the list empties, so the lock never releases. Core 0 may not request X again
       and cannot free the spinlock.
     - Deadlock
     - A WriteBack or Evict never waits in the wait pool. It is parked only while the line's
       transaction has an unanswered snoop to the writer's own core, and otherwise it is
       processed at once against the tag row. A parked write waits for one snoop response of
       its own core.
     - ``wb_progress_small``
   * - S3
     - Line X is dirty in core 0 and the accelerator writes bytes 0 to 15 of X. The bridge
       recalls and merges X, and before its separate full-line write core 0 reads X again and
       stores to byte 32. The full-line write then invalidates core 0 and installs the merged
       line with the old byte 32.
     - Data corruption
     - The recall, the merge and the write are one transaction that keeps the line's MSHR lock
       from the recall until the merged data is in the L2.
     - ``io_write_race_small``, ``io_write_race_full`` and ``io_random_small_2``
   * - S4
     - Core 0 sends eight misses to bank 0 while its grant table is empty, so all are admitted.
       The fills return while its ACKs are delayed, and the fifth grant finds every entry in
       use while S4 cannot stall. Holding entries from admission instead limits a core to 8
       misses in flight, 41 lines per 256 cycles at 50 cycles of latency, below the 48 and 64
       that the partition examples need.
     - Coherence, target missed
     - Grant entries and response slots are reserved when an operation enters S1 and never
       held across a miss. A fill without a reservation installs the line and leaves the grant
       to a later grant pass, so another core's completion can pass a blocked one.
     - ``grant_entries_small`` and ``grant_entries_full``
   * - S5
     - The tag RAM is 1R1W, but the platform was taken to have only one-port macros, which
       would halve the pipe rate and miss the 0.9 lines per cycle target. Flops for the 572,000
       tag bits are no way out.
     - Target missed, as claimed
     - Not a fault. The platform has 1R1W register-file macros (fakeregfile), and the tag and
       directory RAM maps onto them. Only the data RAM is single-port, with one access per
       cycle.
     - ``make synth`` and ``throughput_full``
   * - S6
     - Partitions 0 to 3 have minimums of 4, which add up to 16 and are accepted. Partition 4
       has minimum 0. When it misses in an idle cache, its use is not below its minimum and the
       16 free MSHRs do not exceed the 16 unused minimums, so it is retried and never credited.
     - Deadlock
     - A PART_MSHR write is refused with PSLVERR when the minimums would add up to more than the
       MSHRs per bank minus one, so one MSHR always stays unreserved.
     - ``mshr_limits_small``, ``quota_small``, ``quota_full`` and ``make unit-credit``
   * - T1
     - A poisoned word is stored with its check bits inverted (syndrome 8'hff), which is the sum
       of a weight-3 and a weight-5 column. A single-bit error in the stored word then gives the
       syndrome of a column or a check bit in 16 of the 72 positions and is corrected into a
       clean word without poison.
     - Data corruption
     - Poison inverts check bits 0 to 6 (syndrome 8'h7f), an odd-weight pattern that is neither
       a column nor a check bit. Poison with any single-bit error has an even nonzero syndrome
       and reads as an uncorrectable error, and no double-bit error reads as poison.
     - ``make unit-data`` (every position of a clean and a poisoned word) and ``poison_small``
   * - T2
     - Core 0's miss in partition 1, whose only way is pinned by line X, waits for X's MSHR.
       Cores 1 to 3 keep storing to X, and each replayed waiter takes the MSHR over before the
       list empties, so the MSHR never frees and the miss waits as long as the stores go on.
     - Progress
     - An MSHR with a pinned waiter is not taken over and takes no new waiters on its line.
       New requests for the line and waiters that need a transaction, maintenance steps and
       the waiters of a maintenance entry included, queue behind the pinned miss, which waits
       for one transaction and one replay of each earlier waiter at most.
     - ``pinned_chain_full``, ``cmo_pinned_*``, ``cmo_pinned_takeover_*``,
       ``io_cmo_pinned_*``, ``make unit-mshr``, ``make unit-tagpipe`` and the assertions
       ``pinned_no_takeover_a`` and ``pinned_no_line_waiter_a`` in every test
   * - T3
     - Fills, replays and credit passes of three streaming cores win S1 of a bank in most
       cycles, and the port's request loses to each of them, so its wait in S1 has no bound.
     - Progress, latency
     - After ``PortLossLimit`` (4) internal passes in a row the port goes first when it offers
       an operation, so an offered port operation loses S1 at most four times in a row.
     - ``make unit-tagpipe``, ``isolation_full`` and the assertion ``port_loss_bound_a`` in
       every test
   * - U1
     - A CLEAN_INV's SnpInv (victim bit low) brings core 1's dirty line into the step's
       write-back buffer in the same cycle in which the data unit writes another MSHR's dirty
       victim into a different buffer. The buffer RAM has one write port, and the port held
       back only dirty responses with the victim bit set, so one of the two lines was lost.
     - Data corruption
     - The port holds every dirty snoop response while the data unit announces a victim line for
       the next cycle. The assertion ``one_buffer_write_a`` checks the RAM's single write.
     - ``cmo_race_small_1`` to ``cmo_race_small_4``, ``cmo_race_full`` and the assertion in
       every test
   * - U2
     - Lines L0 to L3 form a 256-byte block. A WRAP write of sixteen 16-byte beats at L0+48
       keeps L0's slot in Collect until its last beat. A WRAP read of sixteen beats at L2+32
       keeps L2's slot until its last segment, takes L3 and waits for L0. The write fills L1
       and waits for L2 with WREADY low, and neither burst moves.
     - Deadlock
     - Of the bursts that come back to their first line, one read and one write, only one
       holds its first slot at a time. The other allocates its first slot only when the read
       has been split or the write's last beat is in, and holds its W beats until then.
     - ``io_wrap_cross_small`` and the assertion ``one_revisit_hold_a`` in every io test
   * - U3
     - Cores 0 and 1 take turns with ReadUnique on line L, and each replayed waiter takes the
       MSHR over, so L stays locked. An io write of L is answered RETRY on the lock, and its
       credited resend is answered RETRY again, so its B never comes.
     - Progress
     - Fixed. An io write that meets a lock or a fully pinned set waits in the wait pool as a
       core request does, in arrival order, and takes the MSHR over when its turn comes. The
       pool keeps no line data, so the replay reads the write's line and strobes again from
       the bridge slot in S2. A credited io write now always has its wait entry, and the
       assertion ``credited_never_retried_a`` covers io writes.
     - ``io_write_locked_small`` and ``io_write_locked_full``, and ``credited_never_retried_a``
       in every test
   * - U4
     - Two io writes with one AWID go to lines A and B. B needs no snoop and is written at S4,
       A waits for a SnpInv to core 1, so a core can see the new B before the new A.
     - Ordering
     - The io slave keeps the AXI ordering model for normal memory: same-ID writes to one line
       take effect in AW order, and B responses come in order per ID. The Interface
       Specification no longer promised order between same-ID writes to different lines.
     - ``io_order_small`` and ``io_order_full`` (B order per ID and one request per line)
   * - U5
     - Core 0 holds L in M in bank 0, and core 1's ReadShared L snoops core 0. Core 0 sends a
       WriteBack of L and answers the snoop from its write-back buffer, and the bank takes the
       answer in the cycle the WriteBack is in S3, so S3 still sees the snoop pending and S4
       parks the write. If the link waited for a later ``snprsp_seen`` pulse, none would come,
       and core 0's writes to the bank would wait forever.
     - Deadlock, as claimed
     - Not a fault. The link records every ``snprsp_seen`` pulse of its core from the cycle the
       write enters S1 until its outcome, and offers a write parked after one again at once.
       The Saverne-L2 Architecture Reference, section Port unit, now says so.
     - ``wb_park_race_small``, which hangs if the link waits for a later pulse
   * - U6
     - Core 0's ReadUnique takes MSHR m0 on line L and snoops cores 1 and 2. A CLEAN_INV step
       of L waits on m0, and core 3's ReadShared of L waits behind it. The step takes m0 over,
       and if the maintenance flow freed m0 without replaying the rest of the request-line list,
       core 3's request would never be answered.
     - Lost request, if confirmed
     - Not a fault. A maintenance entry passes through the replay phase after its victim lock
       releases, which replays the rest of the request-line list, and core 3 reads core 0's data
       from memory after the step's write-back.
     - ``cmo_takeover_small``, with the snoops of cores 1 and 2 held until the step and the read
       wait on m0
   * - U7
     - The pending-write table of bank 0 is full, and core 1's miss evicts dirty line L, whose
       way is written invalid while its MSHR waits for a write-back buffer. A CLEAN by address
       of L misses in the tag and is answered at once, and the operation ends after copying the
       pending-write entries, which do not yet hold L, so DONE is set while memory holds the
       old L. A step by set and way on that way and an ALL operation have the same hole.
     - Data corruption (stale memory after DONE)
     - At the end of an operation the sequencer also copies each bank's MSHRs that hold a victim
       lock on a line needing a write-back buffer, and copies the pending-write table again
       until all of them have released their locks. A released victim already holds its
       pending-write entry, so DONE waits for its B response.
     - ``cmo_evicting_addr_small``, ``cmo_evicting_set_way_small``, ``cmo_evicting_all_small``
       and ``cmo_evicting_clean_inv_all_small``. Each fails on a copy whose sequencer ignores
       the locked victims, with DONE read while the target's write-back is held at AW
   * - U8
     - The grant bound of N = 40 cycles depends on a write-back's B response, because a read of
       a line whose write-back is pending waits for that B, and the assumptions did not limit B.
     - Documentation
     - The assumptions of the progress bound now include a B response within M cycles of the
       last W beat.
     - ``make formal`` (``bank_bound_prove.bound``, not closed by induction so far)
   * - U9
     - Partition 5 has TOKENS 0 and a balance below one token. A CLEAN_ALL charged to it has a
       step refused for its MSHR ceiling and answered RETRY to the maintenance sequencer. The
       credit arbiter credits only a partition that has a token, so the step never gets its
       CREDIT, CMO_STATUS stays BUSY and ignores every new command until reset.
     - Progress
     - A maintenance step never reads memory, so the credit arbiter offers a credit to a
       pending retry of the maintenance sequencer without the token condition and reserves no
       token for it, and the credited step gives none back. Core and io retries still wait for
       a token, since their resend may be a miss.
     - ``cmo_token_small``, ``make unit-credit`` and the assertion ``credit_token_a`` in every
       test
   * - R16
     - Core 0 has three misses in one bank, which has two grant entries for it. Their fills are
       forwarded two cycles apart before the first ACK, so the third grant reuses a grant ID
       that is still in use and a snoop can overtake it. With one RSP credit the second fill
       cannot go out at all, and R cannot be stalled.
     - Coherence
     - Not built (a known issue in the README, written twice and left out). Planned: a forwarded grant takes its grant entry and response slot when its first beat arrives,
       and otherwise it is deferred to the install pass. An io write's COMP is never forwarded.
     - ``grant_snoop_small`` and ``grant_snoop_full``, with one RSP credit, ACKs of core 0
       delayed by 10 to 60 cycles and a ReadUnique of every line by core 1, sent when the
       line's read goes to memory or when core 0's grant arrives. The L1 model fails on a snoop
       of a line whose grant it has not acknowledged
   * - R17
     - An early CREDIT reserves MSHR m3 while core 3's waiter on m3's line takes m3 over after
       the install. Core 2's credited resend finds no MSHR and is answered RETRY, and the
       credit is lost.
     - Lost request
     - Not built (a known issue in the README, written twice and left out). Planned: an early CREDIT names its MSHR, which is then closed to takeover, and the resend waits
       on it in its reserved wait entry.
     - ``credit_takeover_small`` and ``credit_takeover_full``, where two cores stream misses at
       a ceiling of two or four MSHRs while two more cores wait on the lines being filled. The
       L1 models fail on a RETRY of a credited resend and on a CREDIT without its RETRY, and
       the test fails on a RETRY left without its CREDIT
   * - R18
     - Core 0 gets spinlock line X by forwarding, writes it and evicts it. Its WriteBack waits
       for the line's lock, and cores 1 to 3 spinning on X take the MSHR over one after
       another, so the lock never releases and core 0 cannot free the spinlock.
     - Deadlock
     - Not built (a known issue in the README, written twice and left out). Planned: the WriteBack waits only until its grant's install has left S4, which a bit in the grant
       table entry records, and then follows the usual rule for a locked line.
     - ``spinlock_small`` and ``spinlock_full``, where core 0 writes back a line just filled
       for it while cores 1 and 2 have spun on it since its read went to memory and core 3
       starts spinning as core 0's store completes. The WriteBack must have its COMP within 300
       cycles of entering the core's queue
   * - R19
     - The old line of a partial io write and a fill for another MSHR of the bank arrive in the
       same cycles, and a single write port cannot take four beats in two cycles. Dirty SNPRSP
       beats collide with R in the same way.
     - Data corruption
     - The MSHR line data is held in one RAM per beat. R takes a beat's write port whenever it
       arrives, and the old line and the snoop data wait in their staging until the port is
       free. Snoop data arriving for an entry drops its staged old line, which it replaces.
     - ``io_merge_stream_small`` and ``io_merge_stream_full``, with partial io writes and
       dirty snoops of modified lines while two cores stream misses at 50 cycles of memory
       latency (0.37 memory lines per cycle in the full run)
   * - R20
     - A scrub chosen from a candidate registered a cycle earlier writes the old line after an
       io write has merged the line in S4 in that cycle, and the io bytes are lost.
     - Data corruption
     - A scrub keeps its entry until its S3 and is dropped there if a write to its line
       cancelled it. Every operation chosen early is checked again where it writes.
     - ``ecc_merge_small`` and ``ecc_merge_full``, where a line with an injected single-bit
       error is read by a core or by the io slave and written in part by the io slave 0 to 11
       cycles apart. The io bytes must be read back and no later read may find the error. These
       runs are not known to reach the window itself (SCRUB_DROP_COUNT stays 0), which
       ``make unit-data`` reaches with a scrub chosen while a write to its line is in S4 and
       written one or two cycles after its choice. The assertion ``scrub_not_overwritten_a``
       runs in every test
   * - R21
     - With a dirty victim the victim read runs before the AR, so the MSHR is released near
       a+68. When every MSHR is busy, the credit round trip comes after the release and a slot
       is reused near a+69, which gives 0.46 lines per cycle.
     - Target missed
     - Not built (a known issue in the README, written twice and left out). Planned: the AR goes out at allocation, and only the install waits for the victim read. An early
       credit lets the resend allocate just after the install.
     - ``stream_dirty_full`` and ``stream_retry_full``, which also report the miss latency from
       REQ to the first RSP beat at the 50th and 99th percentiles
