Saverne-L2 Architecture Reference
=================================

Saverne-L2 is built around two bank pipelines. Each bank owns the lines whose line address bit
0 selects it, and its tag pipe reads and writes the tag and directory row of one set per cycle.
Around the pipe sit the bank's MSHRs, snoop unit, replacement unit and data unit. One port unit
links the cores to both banks, one memory unit drives the AXI4 master, one register unit
holds the APB registers, and the maintenance sequencer walks lines through both pipes. All of it runs on ``clk_i`` at 333 MHz
with the active-low asynchronous reset ``rst_ni``.

Every size and every rule seen at the ports is given in the Saverne-L2 Interface Specification.
This document describes how the block meets it.

::

        core links 0..3                     io slave (io build)
              |                                     |
   +----------+-------------------------------------+-----------+
   |                          svl2_port                          |
   +---------------+-------------------------------+-------------+
                   |                               |
   +---------------+---------------+   +-----------+---------------+
   | svl2_bank 0                   |   | svl2_bank 1               |
   | svl2_tagpipe   svl2_repl      |   | svl2_tagpipe   svl2_repl  |      APB, irq_o
   | svl2_mshr      svl2_snoop     |   | svl2_mshr      svl2_snoop |          |
   | svl2_data                     |   | svl2_data                 |      svl2_csr
   |                               |   |                           |      svl2_cmo_seq
   +---------------+---------------+   +-----------+---------------+
                   |                               |
   +---------------+-------------------------------+-------------+
   |                          svl2_mem                           |
   +------------------------------+------------------------------+
                                  |
                          AXI4 memory master

Units
-----

.. list-table:: Units and instances
   :header-rows: 1
   :widths: 20 12 68

   * - Unit
     - Instances
     - Contents
   * - ``svl2_port``
     - one
     - Wrapper of a link per core (``svl2_port_link``) with REQ queues, credit counters, the
       RSP and SNP merge and the SNPRSP and ACK buffers, an input arbiter per bank
       (``svl2_port_bank_arb``), the SNPRSP and ACK arbiters per bank with their output
       registers and the write outcome decode (``svl2_port_fwd``), and the io bridge in the io
       build
   * - ``svl2_bank``
     - per bank
     - Wrapper of the seven units below
   * - ``svl2_tagpipe``
     - per bank
     - Tag and directory RAM, stages S1 to S4 and the reset walk. Its parts are the S1 input
       arbiter (``svl2_tagpipe_arb``), the S3 admission checks
       (``svl2_tagpipe_admit``), the decision logic (``svl2_tagpipe_decide``), the S4 commands
       to the other units (``svl2_tagpipe_cmd``) and the grant-entry and response-slot counters
       (``svl2_tagpipe_slots``)
   * - ``svl2_repl``
     - per bank
     - Victim choice by tree PLRU within the way mask and the pins, occupancy counts
   * - ``svl2_mshr``
     - per bank
     - MSHRs with their fill and install sequencing, line locks and pins. Its parts are the
       wait pool (``svl2_wait_pool``), the choice of the next internal pass
       (``svl2_mshr_pick``), the victim records with the write-back buffer requests
       (``svl2_mshr_victim``) and the free entries with the age order (``svl2_mshr_free``)
   * - ``svl2_quota``
     - per bank
     - MSHR use per partition, the end of a charge when the MSHR unit's free flag of the entry
       rises, and the registered PART_MSHR admission flags
   * - ``svl2_credit``
     - per bank
     - Pending retries per partition and requester, retry gate, credit arbiter, credit offer
       queue and the MSHR and wait-entry reservations
   * - ``svl2_snoop``
     - per bank
     - Snoop state per MSHR, snoop issue, response collection, grant tables
   * - ``svl2_data``
     - per bank
     - Data RAM, SECDED encode and decode, response slots, scrub queue
   * - ``svl2_mem``
     - one
     - Read issue and fill return (``svl2_mem_rd``), write-back buffers with the pending-write
       and failed-write tables (``svl2_mem_wbuf``)
   * - ``svl2_tokens``
     - one
     - Token buckets of PART_BW, write-back charges and the PART_BW_STALL flags
   * - ``svl2_csr``
     - one
     - APB registers, counters, error status and interrupt
   * - ``svl2_cmo_seq``
     - one
     - Maintenance sequencer, its step walkers, retry queues and end-of-operation wait

The common parts are ``svl2_fifo``, ``svl2_rr_arb``, the RAM wrappers ``svl2_sram_sp`` and
``svl2_sram_1r1w``, and ``svl2_secded_enc`` and ``svl2_secded_dec``. Every module takes the
configuration struct ``Cfg`` and, where it carries a message, the message type as a type
parameter. The file lists ``rtl/svl2_cpu.f`` and ``rtl/svl2_io.f`` select the build through
``svl2_pkg::CfgDefault``.

Port unit
---------

Each core link decodes REQ flits and resolves the request's partition from its override or
PORT_PART. Read-class requests go into a FIFO per bank of ``rd_req_slots`` entries. Write-class
requests are collected whole, with the WriteBack's two beats, in ``wr_req_slots`` line slots per
core and queued per bank. Only the head write of a core in each bank is in flight. A bank that
parks it (``WR_PARK``) leaves it at the head, and the link offers it again after the bank's
next ``snprsp_seen`` pulse for that core. The link also records any such pulse from the cycle
the write enters S1 until its outcome, and offers a write parked after one at once, because S3
may have read the pending-snoop mask in the cycle that the response cleared it. The link keeps the count of RSP and
SNP credits that the L1 has given, in 4-bit counters.

Each bank has its own input arbiter over the heads of the cores' queues. A head is eligible
when its set is not among the bank's busy sets (the sets in S1 to S3) and the bank reports
``grant_ok`` and ``rsp_ok`` for the core, or only ``rsp_ok`` for a write. The arbiter takes a
head that has waited more than 32 cycles first, oldest first, then a write before a read, and
otherwise uses weighted round-robin with a budget of PORT_WEIGHT turns per core and round. The
busy sets and the two flags are registers of the bank, so the pick depends only on registered
state. The pick is offered to the bank in the same cycle, and the bank's ready does not depend
on it. The round-robin order and the budgets move only when the bank takes the pick. A request
spends two cycles before S1, the first as its flit is written into its queue and the second in
the choice cycle of the tag pipe.

In the io build the io bridge is one more read-class requester of each bank's arbiter, after
the cores, with the weight PORT_WEIGHT[4]. Its head is eligible when the bank reports
``io_rsp_ok``, the bridge's own response slot, and its set is free. Its requests carry the line
and the byte strobes of a write.

Responses and snoops leave each bank through per-core queues. For each core the port picks between
the two banks' heads round-robin, a whole message at a time, and sends one or two beats against the
core's RSP or SNP credits. RSP leaves through one output register per core. The port sets the RSP
``bank`` field from the bank it took the message from. Snoop responses are buffered whole,
``snprsp_slots`` per core, and passed to their bank one per cycle per bank, round-robin over cores
(``svl2_port_fwd``).
A dirty snoop response waits in its slot while the data unit writes a victim line into a
write-back buffer of its bank, because the write-back buffer RAM has one write port. It also waits
while the bank's MSHR unit stages the snoop data of an earlier response (section MSHR line data).
ACKs are
buffered, ``ack_slots`` per core, and routed by the bank bit of the grant ID. A bank accepts a
snoop response and an ACK in every cycle.

Tag pipe
--------

Each bank's pipe starts at most one operation per cycle and never stalls past S1.

Input arbiter
~~~~~~~~~~~~~

The arbiter chooses the operation for S1 one cycle ahead of S1, in the choice cycle, which is
also the cycle in which the port picks its request. The port's pick and the internal
candidates are merged in that cycle and the result is loaded into the S1 register and the tag
RAM read address, so the row is read at the end of S1 and is in S2 as if the choice were made
in S1. A port request therefore takes no extra cycle. An internal pass offered by a registered
candidate takes one cycle more from its offer to S2 than a choice made in S1 would take.

The candidates, in priority order, are:

1. an MSHR pass from ``svl2_mshr`` (fill, snoop completion, grant, victim read or replay),
2. a maintenance step from ``svl2_cmo_seq``, at most one in eight cycles,
3. a scrub from ``svl2_data``,
4. the port's request.

A candidate whose set is held by an operation in S1, S2 or S3 in the choice cycle is skipped,
because the tag RAM has no bypass. The operation in S4 writes its row at the end of the choice
cycle, one cycle before the chosen operation reads it, so S4 does not block. A scrub is the
exception and also waits while its set is in S4. Its line data was read from the data RAM
before the choice, and a data write in S4 cancels the scrub in that cycle. Every set held in S1
to S4 is therefore distinct (``one_op_per_set_a``). A retry credit pass, which holds no set,
competes between the MSHR pass and the maintenance step.

The port is never starved by internal passes. A counter in the pipe counts the internal passes that
enter S1 since the port last entered, and once it reaches ``PortLossLimit`` (4 in ``svl2_pkg``) the
port goes first whenever it offers an operation. The port checks its own set and slots, so the
pipe's ready to the port depends only on the internal candidates and the counter. An offered port
operation loses S1 at most ``PortLossLimit`` times in a row (``port_loss_bound_a``). When an
operation that may grant is chosen for S1 it reserves a grant entry and a response slot of its core
in the choice cycle. The pipe keeps a counter of each per core. A grant-entry counter starts at
``grant_entries`` and regains an entry on each ACK, and a response-slot counter starts at
``rsp_slots`` and regains a slot each time the port takes a response. S4 returns a reservation that
the operation did not use. ``grant_ok`` and ``rsp_ok`` are the counters' non-zero flags.
Reservations are never held across a miss. A fill whose requester has no free entry or slot goes
through with no reservation, installs the line and leaves the grant to a later grant pass. An
operation of the io bridge reserves a response slot from a separate counter of ``rsp_slots`` and no
grant entry, because the bridge holds no presence bit and sends no ACK. Maintenance steps reserve
nothing.

A partial io write from the port, and every io write replayed from the wait pool, is kept out of
S1 while the old line of an earlier one may still be on its way to the MSHR unit. The hold lasts
for six cycles after such an operation enters S1 (it reaches S4 three cycles later, and the data
unit returns the old line two cycles after that) and while the MSHR unit's old-line staging is
occupied. At most one old line is therefore in flight per bank, and the staging never overflows.
A whole-line io write from the port reads no old line and is never held.

Stages
~~~~~~

.. list-table:: Tag pipe stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Read of the set's row from the tag and directory RAM
   * - S2
     - Tag compare and hit way, directory decode, pin lookup of the set and victim choice by
       ``svl2_repl``
   * - S3
     - Lock lookup against the MSHRs, pending snoops of the lock holder, admission (MSHR, wait
       entry, quota, token) and the decision
   * - S4
     - Row write, data command, MSHR command, snoop command, grant-table write, response, write
       outcome to the port and counter updates

Every operation reads the whole row in S1 and writes it whole in S4, so the RAM needs no write mask.
Every macro pin of the tag RAM is driven by a flop with no logic after it. The read address and
enables are loaded from the choice, and the write address, enables and row are built in S3 and
loaded at the end of S3, so the row is written at the end of S4. The wrapper keeps one copy of the
address and enable flops per macro column, and each copy drives only the macros of its column.

Two bypasses exist inside the pipe. S3 counts every pooled resource that S4 takes or frees in the
same cycle (MSHRs, wait entries, tokens and credit reservations), so two operations never both take
the last one. A waiter that S4 enqueues on a lock that has released since its S3 check is replayed
at once.

For timing, S3 does one compare per admission test. The admission inputs (each partition's
below-minimum and below-ceiling flags, the sum of unused minimums of the other partitions and
the free count) are registers that move by one step on each allocation and release. After a
PART_MSHR write they are recomputed while admission pauses.

Tag row
~~~~~~~

The RAM holds one row per set with every way and the PLRU bits of the set.

.. list-table:: Tag row
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Field
     - Full
     - Pnr
     - Small
     - Formal
     - Per
   * - Tag
     - 24
     - 26
     - 31
     - 9
     - way
   * - Valid, dirty, exclusive
     - 3
     - 3
     - 3
     - 3
     - way
   * - Presence, one bit per core
     - 4
     - 4
     - 4
     - 2
     - way
   * - Allocating partition
     - 3
     - 3
     - 3
     - 3
     - way
   * - Bits per way
     - 34
     - 36
     - 41
     - 17
     - way
   * - PLRU bits
     - 15
     - 7
     - 3
     - 1
     - set
   * - Row
     - 559
     - 295
     - 167
     - 35
     - set

Dirty means that the L2 copy is newer than memory. Exclusive means that one core holds E or M,
and it implies exactly one presence bit. The row carries no check code.

Decision
~~~~~~~~

S3 decides from the operation kind, the row and the lock lookup. Below, ``c`` is the requester
and the others are the present cores other than ``c``. The request outcomes seen at the ports
are tabulated in the interface specification, section Request outcomes.

.. list-table:: Decisions in S3
   :header-rows: 1
   :widths: 14 30 56

   * - Kind
     - Condition
     - Action in S4
   * - ``OP_REQ``
     - Line locked by another MSHR
     - With a free wait entry, join the holder's list as ``WAIT_LINE`` for a request lock or
       ``WAIT_VICTIM`` for a victim lock. Otherwise answer RETRY. A replay ignores the lock of
       its own MSHR. A request lock whose holder has a ``WAIT_PINNED`` list (``lock_closed``,
       which counts the list that S4 starts in the same cycle) is joined as ``WAIT_PINNED``.
   * - ``OP_REQ``
     - Hit, no snoop needed
     - Grant from the RAM: data read with the response, row update, grant-table write and PLRU
       touch.
   * - ``OP_REQ``
     - Hit, snoop needed
     - Allocate an MSHR (a replay takes over its holder) and send the snoop command. A replay
       whose holder has a ``WAIT_PINNED`` list joins that list instead, or is answered RETRY if
       no wait entry is free. The MSHR unit gives that flag per entry (``closed``), so it also
       holds the replays of a maintenance entry, which has no request lock.
   * - ``OP_REQ``
     - Miss with a victim way
     - Allocate an MSHR with a fill, write the victim way invalid, move the victim's line,
       presence, dirty, exclusive and partition into the MSHR's victim record and pin the way.
       Victim snoops go to the snoop unit, held until the write-back buffer is granted.
   * - ``OP_REQ``
     - Miss, every allowed way pinned
     - Wait as ``WAIT_PINNED`` on the lowest-numbered pinning MSHR, or answer RETRY if no wait
       entry is free.
   * - ``OP_REQ``
     - Needs an MSHR that admission refuses
     - Answer RETRY naming the partition charged.
   * - ``OP_WRITE``
     - Line locked by an MSHR with a snoop to ``c`` decided and unanswered
     - Report ``WR_PARK``. No other effect.
   * - ``OP_WRITE``
     - Otherwise, locked or not
     - WriteBack from the sole exclusive owner writes the data, sets dirty and clears presence
       and exclusive. Any other WriteBack, and any write that misses, is stale. Evict clears
       ``c``'s presence and exclusive bit. Answer COMP and report ``WR_DONE``.
   * - ``OP_REQ``
     - ``REQ_IO_READ``
     - Decided as a ReadShared from a requester with no presence bit. A hit with no exclusive
       owner answers ``RSP_IO_DATA`` from the RAM and changes no presence. An exclusive owner is
       snooped with SnpShared, and a miss fills. The io partition allocates the line.
   * - ``OP_IO_WRITE``
     - Line locked, or a miss with every allowed way pinned
     - Wait as ``OP_REQ`` does, or answer RETRY when no wait entry is free. A credited resend
       always has its reserved wait entry.
   * - ``OP_IO_WRITE``
     - Whole-line write, hit, no core present
     - Write the line dirty and answer COMP. No MSHR is used.
   * - ``OP_IO_WRITE``
     - Any other hit, or a miss with a victim way
     - Allocate an MSHR that holds the line and strobes. SnpInv goes to every present core. A
       partial write that hits reads the old line from the RAM into the MSHR, and one that
       misses fills. A whole-line write that misses needs no fill and takes no token. A miss
       writes the victim way invalid as ``OP_REQ`` does.
   * - ``OP_FILL``
     - With reservation
     - Install the line in the MSHR's way (valid, clean, the request's partition, the fill's
       poison), grant E and forward the data while writing it.
   * - ``OP_FILL``
     - Without reservation
     - Install the line with no presence and write the data. The grant is deferred.
   * - ``OP_SNPDONE``
     - Request snoops all answered
     - Keep the presence of cores that answered S, clear the other snooped cores and exclusive,
       write dirty snoop data with dirty set. Grant if reserved, forwarding snoop data when
       dirty and reading the RAM otherwise, else defer.
   * - ``OP_GRANT``
     - Deferred grant
     - Grant from the current row, which never needs a snoop, and read the RAM.
   * - ``OP_VREAD``
     - Dirty victim
     - Read the victim way into the MSHR's write-back buffer. The row is unchanged.
   * - ``OP_SCRUB``
     - Corrected line queued
     - Write the corrected line if the way is still valid.
   * - ``OP_CMO``
     - Maintenance step
     - As section Maintenance sequencer describes.

Every grant writes a grant-table entry, at the lowest free entry of the core, and touches the
PLRU bits. A grant to the io bridge writes no grant-table entry and leaves presence and
exclusive as the other cores left them. For an io read it is ``RSP_IO_DATA`` with the line. For
an io write, ``OP_FILL`` and ``OP_SNPDONE`` write the MSHR's merged line with dirty set, and the
grant is COMP with no data.

An io write waits in the wait pool as a read-class request does, with the same lock, pin and
admission rules, and a waiter that needs a transaction takes its holder over in the same way.
The pool keeps the request without its line. The bridge holds the line and strobes in the write's
slot until COMP. In every cycle the pipe sends the ``txn`` of the offered MSHR pass to the bridge,
which registers that slot's line and strobes. When the pass enters S1, the registered copy is
therefore in front of S2 in the next cycle. A replayed io write is marked ``io_fetch``, and S2
takes its strobes for the whole-line test and its line and strobes into S3. The completion pass
of an io write (``OP_FILL`` or ``OP_SNPDONE``) takes them into S3 in the same way, and S3 merges
them over the MSHR line (section MSHR line data). The slot multiplexer and the S2 logic thus sit
in separate cycles.

MSHRs
-----

Each bank has ``mshrs`` MSHRs. An entry holds the request, its way, the victim record (line,
presence, dirty, exclusive, partition), the index of its write-back buffer and a row of the MSHR
line RAM. Free entries are allocated lowest first. An io write that installs without a fill moves
to its completion only after its dirty victim has been read, since the completion overwrites the
way.

An MSHR locks its request line for its whole life, and its victim line from allocation until
every victim snoop is answered and the victim's dirty L2 data is in the write-back buffer. The
lock lookup is a CAM over the busy entries, read in S3. The pin lookup returns, for the set in
S2, the ways pinned by busy entries and the lowest-numbered pinning MSHR. Once the victim way is
written invalid, the victim record is the victim's directory state, and the inclusion check
counts it. An MSHR is neither freed nor taken over while its victim lock is held.

.. list-table:: MSHR phases
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Work
   * - Victim
     - If the victim is dirty or has an exclusive owner, request a write-back buffer from
       ``svl2_mem`` and wait for it without holding the pipe. Then issue ``OP_VREAD`` if the
       victim is dirty in the L2 and release the victim snoops. When the snoops are answered and
       the read is done, release the victim lock and tell ``svl2_mem`` whether the buffer holds
       dirty data.
   * - Memory read
     - Queue the read in age order to ``svl2_mem`` once the victim's L2 data is safe. The read
       also waits while its line is in the pending-write table.
   * - Fill
     - Write both beats into the line RAM, then issue ``OP_FILL``.
   * - Snoop completion
     - When the snoop unit reports the request snoops done, issue ``OP_SNPDONE``.
   * - Grant pending
     - Issue ``OP_GRANT`` when the requester has a free grant entry and response slot.
   * - Replay
     - Replay the request-line waiters one at a time in order, as ``OP_REQ`` with the replay
       flag and a reservation. A waiter that needs a transaction takes over the entry, unless
       the entry has a ``WAIT_PINNED`` waiter. Such an entry is never taken over, so a pinned
       miss waits for one transaction and one replay of each earlier line waiter at most.
   * - Free
     - Release the request lock. ``WAIT_PINNED`` waiters of the entry are replayed as ordinary
       requests. ``WAIT_VICTIM`` waiters were replayed when the victim lock released.

The MSHR unit issues a pass with a reservation only for a core whose ``grant_ok`` and ``rsp_ok``
are set, so one core's completion can pass another's that is blocked.

MSHR line data
~~~~~~~~~~~~~~

The line data of the MSHRs sits in ``svl2_mshr_line``, in two 1R1W RAMs per bank, one per beat,
each ``mshrs`` rows of 260 bits (256 data bits and the poison bits of four words). Rows are
written whole, so no RAM needs a write mask. Three sources write a row:

* a fill beat from AXI R, which cannot wait and takes its beat's RAM in the cycle it arrives,
* the dirty data of a request snoop (both beats),
* the old line of a partial io write that hits, read from the data RAM in S4 and returned by the
  data unit two cycles later (both beats).

Snoop data and the old line each have a staging register of one line with a pending bit per beat.
A staged beat is written in the first cycle in which no fill beat takes that beat's RAM, the old
line ahead of snoop data. Because the two beats of a burst arrive in consecutive cycles, each RAM
is free at least every other cycle. The port holds the bank's dirty snoop responses in the cycle
after a dirty response arrives and while snoop data is staged, so one staged line is enough. The
tag pipe keeps a second old line from arriving while one is staged (section Input arbiter).

A flag per entry and beat records that the entry's snoop data has arrived. Snoop data is newer
than the old line, which was read when the entry was allocated, so a staged old line of a flagged
beat is dropped, and an old line that arrives after the snoop data is not staged. A new
transaction in the entry clears its flags. An entry leaves its waiting phase only when no beat
of it is staged, so its completion pass never reads a row that is still to be written.

The RAMs register their pins. The tag pipe reads the row of the MSHR in S1, with the RAM address
taken from the S1 register of an ``OP_FILL`` or ``OP_SNPDONE`` pass, and the line arrives in S3.
A read sees every write presented before the cycle of the read. The entry left its waiting phase
at least two cycles before S1, so every write of its line has reached the row. S3 passes it to S4 for the data RAM write and the grant data of
``OP_FILL`` and ``OP_SNPDONE``. The read does not depend on the cycle in which the input arbiter
chose the pass. For an io write, the bridge's bytes and strobes arrive in S3 as well (section
Decision), and S3 merges them over the line under the strobes. A written byte always wins, a word
whose eight bytes were all written is unpoisoned, and any other word keeps the poison of the MSHR
line, so a byte merge into a poisoned word leaves it poisoned.

.. list-table:: MSHR line checks (assertions in ``svl2_mshr_line`` and ``svl2_mshr``)
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``base_no_overflow_a``, ``snp_no_overflow_a``
     - A line arrives only when its staging is empty or is emptied in that cycle.
   * - ``base_beat_kept_a``, ``snp_beat_kept_a``
     - A staged beat stays, unchanged, until it is written or, for the old line, dropped for
       newer snoop data.
   * - ``no_start_while_staged_a``
     - No transaction starts in an entry that has a staged beat.
   * - ``line_newest_a``
     - The line read for a pass equals, beat by beat, the newest copy that arrived for the
       entry, computed from the arrival order alone.
   * - ``read_not_behind_write_a``, ``no_write_under_read_a``
     - No row is written in the cycle of its read or in the two cycles until its line is out, so
       no read meets a write still in the pin flops.

Wait pool
~~~~~~~~~

The wait pool has ``wait_entries`` entries per bank, shared by all MSHRs. An entry holds a whole
request. The entries form singly linked FIFO lists, one per MSHR and wait kind. A request that
waits on a lock or on a pinned set is appended to the tail of its holder's list in S4. WriteBack
and Evict never enter the pool.

Quotas, retry credits and tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``svl2_quota`` keeps, per partition, the MSHRs in use and the admission registers described for
S3. It charges a partition when S4 allocates an MSHR for it, moves the charge on a takeover and
ends it on the rising edge of the entry's free flag from ``svl2_mshr``.

``svl2_credit`` counts the RETRY answers of the bank per partition and requester (cores 0 to 3,
io bridge 4, maintenance sequencer 5). Its credit arbiter looks at one pending retry per cycle,
chosen round-robin over partitions and then over requesters. When that partition passes
admission with the reservations counted, has a token, and a wait entry and a response slot of
the requester are free, it reserves an MSHR and a wait entry and queues a credit pass in a
two-entry offer queue, and ``svl2_tokens`` takes the token. A retry of requester 5 skips the
token condition and takes no token (``rsv_token`` low), and S4 marks its credited step
``no_token`` so that no token is given back. The credit pass (``OP_CREDIT``) goes
through the tag pipe after MSHR passes and ahead of scrubs and core requests, holds no set and
sends CREDIT in S4. A credited resend uses the reservation and is charged to the reserved
partition. A credited request that waits in the wait pool gives its reserved wait entry to the
wait and reserves one again when it is replayed. S4 releases a reservation that the resend does
not need. The retry gate of a partition closes when its pending retries have waited 32 cycles
without a credit and opens with the next credit to it. ``wait_hold`` is raised when the
arbiter is held only for want of a wait entry.

``svl2_tokens`` holds each partition's bucket for the whole block. Its balance is a signed
fixed-point number with 8 fraction bits, which gains TOKENS/256 each cycle up to BURST. A miss
is admitted only with a balance of at least one token and takes one at admission. The banks
take turns at priority, one cycle each, and the check of the other bank counts a token that the
miss of the bank with priority takes in the same cycle. A write-back takes one from its
partition without waiting, down to a floor of minus BURST.

Snoop unit
----------

For every MSHR the snoop unit holds a request snoop (operation, targets, pending cores, cores
that kept S, dirty flag) and a victim snoop (targets, pending cores, released flag). It issues
at most one snoop per core per cycle into a per-core queue towards the port. A snoop for line
``L`` to core ``c`` is held while ``c``'s grant table in the bank holds ``L``. The pending
masks (decided and unanswered snoops per MSHR and core) go to S3 for the parking check.

Snoop responses come one per cycle and are always accepted. Dirty data of a request snoop is
written into the MSHR's line buffer. Dirty data of a victim snoop is written into the victim's
write-back buffer and takes the place of the L2 copy, and a later victim read into the same
buffer is dropped. When a request snoop set completes, the unit reports it to the MSHR with the
cores that kept S and the dirty flag. When a victim set completes, it reports whether an L1
returned data. Each accepted response pulses ``snprsp_seen`` for its core.

The grant tables hold, per core, ``grant_entries`` entries of a valid bit and a line. S4 writes
an entry when it grants, the entry index is the grant ID, and an ACK clears it and returns the
entry to the tag pipe's counter. The lowest free entry of each core is exported to S4.

Replacement unit
----------------

``svl2_repl`` chooses the victim from the row's valid bits and PLRU bits, the allowed mask
PART_WAYS of the request's partition and the pinned mask of the set. Among allowed and unpinned
ways the lowest invalid way wins. Otherwise tree PLRU descends towards the less recently used
half at each node, taking the other half when the preferred one has no allowed and unpinned
way. A touch points every node on the way's path away from it. The unit also keeps the
occupancy count of each partition, raised on an install and lowered on an invalidation or
eviction, which PART_OCC reads.

Data unit
---------

The data RAM of a bank has ``sets * ways`` rows of 576 bits, 512 data bits and 64 check bits,
at row ``set * ways + way``. It is single-ported, and the tag pipe starts at most one data slot
per cycle, in S4 order, so accesses never conflict. The command is a read, a write, or a write
that also forwards its data to the response.

The RAM command (read or write, set, way and write data) is formed from the S3 decision and is
loaded into the pin flops of the RAM wrapper at the edge into S4, so the RAM still works at the
end of S4 and every macro pin is driven straight from a flop. The wrapper keeps one copy of the
address, write enable and write data flops per macro column and one enable flop per macro, 15
and 60 per bank in the full build, and synthesis keeps the copies apart. Write data is encoded
in S3, one (72,64) Hsiao SECDED code per 64-bit word, with the columns in
``svl2_pkg::SecdedColumns``, and an armed ECC_INJECT flip is applied there. A poisoned word is
stored with check bits 0 to 6 inverted (``PoisonSyndrome``, 8'h7f). The rest of the data
command (response header, write-back buffer, io merge MSHR and line address) comes from S4.
Assertions check that the RAM works on exactly the command of S4 in each cycle, so the order
of data slots (a write before a later read of the line, a victim read before the install, a
snoop data write, a scrub) is the order of S4. A read passes D1 (RAM read) and D2 (syndrome decode and correction). A
zero syndrome is clean and 8'h7f is poison. A syndrome that matches a data column or a single check
bit is corrected. Any other syndrome is an uncorrectable error, which poisons the word and raises an
error event with the line address that S4 supplied. Responses without data pass through D1 and D2
too, so a bank's responses to one core stay in S4 order. They are then written into the core's
response slots, ``rsp_slots`` deep. Victim reads go to the write-back buffer named in the command.

A corrected read raises a count pulse and queues the set, way and corrected line in the scrub
queue of ``scrub_entries`` entries. A data write to that set and way in S4 cancels a waiting
entry, and a write while the read is still in D1 or D2 stops it from being queued. The queue
offers its oldest entry to the tag pipe as a scrub pass. The chosen entry stays in the queue
until the pass reaches S3, and a data write to its line from the cycle of the choice on marks
it cancelled. This matters when the pass is chosen from a candidate registered a cycle earlier,
because a write to its line can then still be in S4. In S3 the pass removes the entry and drops
its data write if the entry was cancelled, so a scrub never writes back a line that was written
after its read (assertion ``scrub_not_overwritten_a``). One scrub per bank is in flight, and a
full queue drops a new scrub and counts the drop.

Memory unit
-----------

``svl2_mem`` serves both banks. Its read side takes each bank's read requests, picks the oldest
across banks and issues AR with the ID of the bank and MSHR. It refuses a read whose line is in
the bank's pending-write table. R beats go straight to the MSHR's line buffer, with an error flag
for SLVERR or DECERR and a poison flag when the line is in the failed-write table. RREADY and
BREADY stay high once the unit is out of reset.

Its write side holds ``wbufs`` write-back buffers per bank. A buffer is granted to an MSHR that
asks for one if a pending-write entry is free, and the line enters the pending-write table in the
next cycle, marked when a maintenance entry asked. The buffer takes the victim's L2 data and any dirty snoop data, the snoop data winning.
The lines are kept in a 1R1W RAM per bank with one row per buffer, which takes one line per cycle.
The bank never writes both kinds in one cycle, because the port holds every dirty snoop response
while the data unit announces a victim line for the next cycle. The RAM registers its pins, so a
write reaches the row a cycle after it is presented, and a read returns the row two cycles after
it. When the MSHR reports it done, a buffer with dirty data joins the send queue, and
one without is freed and its pending entry dropped. Buffers are sent oldest first, with AWID from
the bank and buffer, and a buffer whose line has an older pending write of the same line waits for
it. The buffers follow in AW order through a short queue. Each line is read once from the RAM into
one of two line slots, from which W sends its two beats, and a beat held by WREADY stays in its
slot. A read starts only while a slot is free for it, counting the lines still in the read and the
slot that the last W beat of the cycle frees, so W streams back to back while lines are queued.
A buffer is read only after it has left the filling state, so its last write has reached the row
first. The buffer is freed after its last W beat. Its address stays in the pending-write table until B. Because an AWID can be reused before
its B, each entry counts the earlier writes of its ID that are still unanswered, and a B response
retires the oldest one.

The failed-write table has ``failed_wr_entries`` entries per bank. A B response with an error,
or a write that carried poison, enters the line and raises an error event, and the overflow
event as well when the table is full. A later write-back of the line answered OKAY without
poison removes it, and FAILED_WR_CLEAR empties both tables.

Register unit and maintenance sequencer
---------------------------------------

``svl2_csr`` decodes APB and holds the registers of the register map. A read takes one wait
state, in which the read multiplexer output and its error are registered, so that ``PRDATA``
and ``PSLVERR`` of a read come from flops and no path runs from ``PADDR`` to ``PRDATA``. A
PART_MSHR write takes one wait state for its minimum-sum check, and other writes none. It
drives the way masks, port partitions, port weights, MSHR quotas and token rates to the banks,
collects counters and error events, keeps the first error and the sticky bits, and drives
``irq_o``. It also holds ECC_INJECT and sends its fields to the data unit of the selected bank,
which inverts the chosen bits of the code on its next RAM write and reports the write back, so
that ARM clears. The inversion is an XOR after the encoder, on fields that stay still while ARM
is set.

Maintenance sequencer
~~~~~~~~~~~~~~~~~~~~~

``svl2_cmo_seq`` sits beside ``svl2_csr`` in the top. The register unit decodes CMO_CTRL,
CMO_ADDR_LO, CMO_ADDR_HI and CMO_STATUS and passes each CMO_CTRL write to the sequencer, which
holds BUSY, DONE and ERROR. An accepted command loads a walker per bank. ADDR loads one step into
the line's bank, SET_WAY one step into the named bank, and ALL every set and way of both banks,
ways inner, so the banks walk in parallel. No step is offered before the invalidation walk ends.

Each bank has a registered step output (``svl2_cmo_step_t``) held until the tag pipe takes it.
After a step is taken the bank's output stays empty for seven cycles, so a bank takes at most one
step in eight cycles. A resend with a retry credit goes before the next new step. At most four
steps per bank are open, that is sent and not yet answered COMP, which bounds the queue of
refused steps to four entries.

The bank answers each step once on ``svl2_cmo_rsp_t`` from S4. COMP means that the step is done
in the pipe or has been handed to an MSHR. RETRY carries the step's operation and line, because
a step that waited on a lock can be refused after later steps were sent, and the sequencer queues
it. CREDIT, from the credit pass of requester 5, releases the oldest queued step, which is resent
by address with ``credited`` set. Each bank also reports ``cmo_active`` while any MSHR works for a
maintenance step or still owes its write-back buffer report.

The operation ends in two phases. When every walker is done, no step is open or offered, no
response is in flight and neither bank is active, the sequencer copies the valid bits of both
pending-write tables of ``svl2_mem`` and each bank's ``cmo_victim_wb``, the MSHRs that hold a
victim lock on a line that needs a write-back buffer. A step that meets such a victim, by address
or by way, finds the line invalid and answers COMP, while its write-back may still wait for a
buffer and a pending-write entry. While any copied MSHR still holds its victim lock, the sequencer
copies the pending-write valid bits again in every cycle. An MSHR releases the lock only after its
buffer was granted, which is also when the line enters the pending-write table, so the last copy
holds the entry. The sequencer then clears each copied bit once that entry has been empty for a
cycle, and drops BUSY and sets DONE when none is left. Every maintenance write-back enters its
pending-write entry before its MSHR reports the buffer done, so the copy holds all of them that
have not yet had their B response, and the wait is bounded by the write-backs pending at that
moment.

Each pending-write entry records whether a maintenance entry asked for its buffer. A B response
with SLVERR or DECERR on such an entry raises ``wr_resp_err`` to the sequencer, which sets ERROR
while BUSY. An error on a write-back of core traffic goes only to the error status as WB_RESP,
also when the operation waits for it.

Maintenance steps in the bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step is ``OP_CMO`` in the pipe and a request of requester 5 in the wait pool. Its ``txn``
field carries the operation (``svl2_cmo_txn_t``), so a step that waits is replayed through the
MSHR pass like a core request and enters S1 as ``OP_CMO`` again. The arbiter takes a step after
MSHR passes and before the credit pass, scrubs and core requests. A step by set and way takes
the tag of its way in S2, from then on is a step by address, and hits when the way is valid.

S3 decides as follows. A step that misses is answered COMP and changes nothing. A step on a
locked line waits on the lock holder, or is answered RETRY when no wait entry is free. It waits
as ``WAIT_PINNED`` when the lock is closed, as a request does. A step with nothing to do is
answered COMP. For INV and CLEAN_INV that also invalidates the way in the row write. Otherwise
the step takes an MSHR after the admission check of a request, needs no token, is answered
COMP and starts one of the flows below. A replayed step takes over its holder's MSHR as a
replayed request does, and joins the holder's ``WAIT_PINNED`` list instead when the holder is
closed.

.. list-table:: Work of a maintenance step on a held line
   :header-rows: 1
   :widths: 16 28 56

   * - Operation
     - Needs an MSHR when
     - Flow
   * - CLEAN
     - exclusive or dirty
     - SnpShared to the owner as a request snoop. ``OP_SNPDONE`` writes the owner's dirty data
       into the L2, clears exclusive and keeps the cores that answered S. ``OP_VREAD`` then
       reads the line into the write-back buffer and clears dirty in the same row write.
   * - INV
     - any core present
     - The way is invalidated in S4. SnpInv goes to the present cores as victim snoops, and
       their dirty data is dropped because no buffer is held.
   * - CLEAN_INV
     - any core present, or dirty
     - The way is invalidated in S4, and the line is evicted as a victim: a buffer when dirty
       or exclusive, ``OP_VREAD`` when dirty, SnpInv to the present cores with their dirty data
       overwriting the buffer.

The MSHR unit reuses its victim machinery for all three. The step's line is the entry's victim
record, and the entry locks it through the victim lock alone, so waiters on it are victim
waiters and replay when it releases. The request lock is not used, and the way stays pinned
until the entry is free. The entry starts in the hold phase, except for a CLEAN that snoops an
owner. That one runs the snoop completion first, and its ``OP_VREAD`` and victim release wait
for the hold phase, so that the buffer gets the data written by ``OP_SNPDONE``. The snoop unit drops
victim snoop data when the entry holds no buffer (``victim_keep``). It sends the victim snoops
of INV and CLEAN_INV with ``id.victim`` low, because no miss evicts the line, and routes their
responses to the victim set by the entry (``victim_cmo``). A maintenance write-back is
charged to the line's partition, which the entry keeps for its buffer request.

io bridge
---------

In the io build ``svl2_port`` holds ``svl2_io_bridge``, an AXI4 slave of 128-bit beats. The
bridge works on line slots, ``mshrs`` of them. It keeps the slots, their allocation, the bank
request heads and the responses, and holds two units. ``svl2_io_read`` splits read bursts into
line segments and returns their beats on R, and ``svl2_io_write`` keeps the write burst table,
steers W beats into slots and sends B. Their shared burst type and address functions are in
``svl2_io_pkg``. A slot holds one line request (its line, read or
write, the partition of its last RETRY and whether it is a credited resend) and a line buffer
with byte strobes. A slot is allocated only for a line that no other slot holds, so at most one
request per line is in the banks, and the rules for an L1 hold for the bridge.

.. list-table:: io slot states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Free
     - Not in use
   * - Collect
     - A write segment is taking W beats into the line buffer
   * - Ready
     - Waiting to be latched by its bank's request head
   * - Sent
     - In the bank's request head or in the bank, waiting in the bank's wait pool included
   * - Retry
     - Answered RETRY, waiting for a CREDIT for its bank and partition
   * - Data
     - Read data has arrived and waits to be returned on R

A write waiting in a bank's wait pool stays Sent, and the bank reads its line and strobes from
the slot when it replays it. A write in an MSHR also stays Sent, and its completion pass reads the
line and strobes again to merge them over the MSHR line, so the bank's COMP, which frees the
slot, is never sent before that pass. The bridge registers the slot it is asked for, one per
bank, and returns it in the next cycle.

Reads enter a four-entry AR queue. A splitter walks the head burst one line segment per cycle
(the run of beats of the burst that falls in one line) and allocates a slot per segment. A WRAP
burst of 64 bytes or less is one segment. A longer WRAP burst that starts inside a line comes
back to that line at its end. Its last segment takes no new slot and returns its beats from the
first segment's slot, which is kept until then, so every byte of the line comes from one read.
Each segment goes into an order queue, and the returner sends its beats on R in burst order once
its slot holds the data, through a two-entry output queue. R beats therefore leave in the order
in which AR was accepted, which the per-ID order allows.

Writes enter a four-entry burst table. W beats are taken for the oldest burst that still has
beats to come. The first beat in a line allocates a slot in state Collect, each beat writes its
bytes and strobes, and the segment becomes Ready at its last beat in the line. The first line of
a WRAP burst that comes back to it stays in Collect until the burst's last beat, so that line is
written by one request and the burst takes effect in it at one point. Such a read or write
burst holds its first slot while it waits for slots for its other lines, so a read and a write
of this kind could each wait for a line that the other holds. Only one of them holds a first
slot at a time: the first segment of the other waits, and its W beats are held, until the
splitter has left the read burst or the write burst's last beat is in. The table counts the
segments of each burst and their COMP responses, and B is sent from the oldest burst when its
last beat is in and every segment has completed. B responses leave in AW order.

Each bank has a request head register that latches a Ready slot, round-robin over the slots,
and holds it until the arbiter takes it. A fresh request is charged to PORT_PART[4], and a
credited resend to the partition that its RETRY named. Responses are taken from the bank's io
response queue at once: ``RSP_IO_DATA`` fills the line buffer, COMP frees a write slot, RETRY
moves the slot to Retry, and CREDIT moves the lowest retried slot of that bank and partition
back to Ready with ``credited`` set.

AWLOCK and ARLOCK are ignored, so exclusive accesses complete as normal ones with OKAY. A read
beat's response is SLVERR when a word holding one of its bytes is poisoned. Assertions at the
end of the bridge check AXI handshake stability, one slot per line, that every response names a
slot in the bank, and that every CREDIT finds a retried slot.

Hit latency budget
------------------

.. list-table:: Unloaded hit, cycle by cycle
   :header-rows: 1
   :widths: 10 25 65

   * - Cycle
     - Place
     - Work
   * - 0
     - Core link
     - REQ flit on ``core_req_i``
   * - 1
     - Port
     - Flit register, request at the head of its read queue
   * - 2
     - Port and bank
     - Choice cycle: the port's pick and the tag pipe's choice, loaded into S1
   * - 3
     - S1
     - Tag RAM read
   * - 4
     - S2
     - Compare
   * - 5
     - S3
     - Decision, data RAM command loaded into the RAM pin flops
   * - 6
     - S4
     - Row write, data RAM read at the end of the cycle, rest of the data command
   * - 7
     - D1
     - Data RAM read
   * - 8
     - D2
     - Correction, response slot written
   * - 9
     - Port
     - Response picked and registered
   * - 10
     - Core link
     - RSP beat 0 on ``core_rsp_o``, beat 1 in cycle 11

The first beat leaves 10 cycles after the flit, or 11 cycles counting the flit's own cycle,
against the limit of 12.

RAM mapping
-----------

The RAM wrappers keep an array of 4,096 bits or fewer in flops, because the synthesis flow refuses
larger flop memories, and build a larger one from ASAP7 macros when ``SVL2_ASAP7`` is defined. Each
wrapper chooses the macro kind with the smallest footprint, counting a 2 µm halo and a fixed
allowance per tile, and tiles the array by depth and width. The tag and directory RAM and the
write-back buffer lines and the MSHR line data are 1R1W on the fakeregfile macros, which have one
read and one write port. Their write mask is not used, since rows are written whole. The data RAM is single-port on the
fakeram7 macros, which have no write mask, and a line is written whole in one data slot.

Both wrappers have an option for input flops (``PinFlops`` in the 1R1W wrapper, ``InputFlops`` in
the single-port one), which every RAM of the design uses. The inputs are then registered a cycle ahead of the RAM, so an access takes effect one cycle
after it is presented. The 1R1W wrapper keeps one copy of the address and enable flops per macro
column, marked to be kept, so that synthesis does not merge the copies into one net that drives
every macro. The single-port wrapper decodes the enable per macro before its flop and copies the
other pins per column, so that no logic sits between a flop and a macro pin. A reset clears the
registered enables, so an access presented in the cycle before a reset is dropped.

.. list-table:: RAM arrays per bank
   :header-rows: 1
   :widths: 16 10 18 24 32

   * - Array
     - Build
     - Rows by bits
     - Macro
     - Tiles per bank
   * - Tag and directory
     - Full
     - 512 by 559
     - ``fakeregfile_128x64``
     - 4 deep by 9 wide, 36
   * - Tag and directory
     - Pnr
     - 128 by 295
     - ``fakeregfile_128x64``
     - 1 deep by 5 wide, 5
   * - Data
     - Full
     - 8,192 by 576
     - ``fakeram7_2048x39``
     - 4 deep by 15 wide, 60
   * - Data
     - Pnr
     - 1,024 by 576
     - ``fakeram7_256x256``
     - 4 deep by 3 wide, 12
   * - Write-back buffer lines
     - Full
     - 8 by 520
     - ``fakeregfile_32x46``
     - 1 deep by 12 wide, 12
   * - Write-back buffer lines
     - Pnr
     - 2 by 520
     - flops
     -
   * - MSHR line data, one RAM per beat
     - Full
     - 16 by 260, twice
     - ``fakeregfile_32x46``
     - 1 deep by 6 wide, twice, 12
   * - MSHR line data, one RAM per beat
     - Pnr
     - 4 by 260, twice
     - flops
     -

The small and formal builds are simulated and proved with the wrappers' flop model. The staging
of the MSHR line data, the wait pool, grant tables, response slots and queues are register arrays
outside the RAM wrappers.

Reset
-----

Every control flop resets asynchronously on ``rst_ni``. Payload storage that is written before
it is read (RAM contents, FIFO payloads, line buffers) is not reset. After reset each tag pipe
writes an invalid row with cleared PLRU bits to one set per cycle, from set 0 upwards, and
accepts no operation until the walk is done. It then raises ``init_done``. The port returns the
initial credits and the io bridge raises its ready signals only when both banks are done, and
the maintenance sequencer starts no step before then. APB works from the first cycle after
reset. The data RAM needs no walk, because no way is read before a fill or a write has filled
it.

Protocol models
---------------

Two Murphi models in ``model/`` are checked with rumur by ``make model``. ``svl2_protocol.m``
holds the messages between the L1s, the io bridge, the maintenance sequencer and one bank, with
each tag pipe pass taken as one atomic step. A message that its receiver does not expect in its
current state is an error.
``svl2_pipe.m`` holds one bank's tag pipe cycle by cycle, with the S3 decision made from the
state before each edge, the grant and response reservations, the wait pool and the MSHR unit's
victim release and free.

Both models check a single writer, inclusion, one transaction per line and freedom from
deadlock. The protocol model also checks the data value of every valid L1 copy (tracked as
fresh or stale, with every store and io write making its own copy the only fresh one), that no
snoop overtakes a grant of its line, that a grant ID is not reused before its ACK, that no two
memory writes of a line are in flight, that an io write leaves no L1 copy, and that no write is
lost, that is, in every state some copy of each line holds its last written value. The pipe model
also checks the grant and response slot counts, that no request is lost or duplicated, that no
waiter sits on a released lock and that two operations of a set are never in the pipe at once.
Each model lists cover statements for the races it must reach, and a run fails when one is not
hit.

The protocol model runs one maintenance operation at a time when ``CmoEnable`` is set. Its step,
by address or by set and way, is a request that needs no grant entry or response slot, and the
pass decides it as section Maintenance steps in the bank describes. A miss does nothing, a
locked line waits or is refused, and a line with nothing to do is kept or invalidated. Otherwise
the step takes an MSHR whose victim record is its own line, and a CLEAN that finds an owner
snoops it first. A refused step is resent once the bank has a free MSHR and a free wait entry.
When no MSHR works for the operation, it waits for the write-backs pending at that moment and
for the victims still owed a buffer, and then ends, as BUSY drops.

The model checks the line as the operation leaves it when the step's MSHR releases it. After CLEAN
the line is valid, clean and not exclusive, no core holds it in E or M, and the newest copy on the
memory side (write-back buffer, write in flight or memory) holds the last written value. After INV
and CLEAN_INV neither the L2 nor any L1 holds the line, and after CLEAN_INV the memory side holds
the last written value. INV drops dirty data, so its memory side copy becomes the line's value
from then on, and the no-lost-write check is not made while an INV works on the line. When a CLEAN
or CLEAN_INV ends, memory holds the last value written before the step, or the line was written
since.

Deadlock freedom is an invariant in the protocol model. In every state either the bank is
quiescent or a rule other than a new core or io request is enabled, so cores that stop issuing
can always drain. The pipe model checks the same by a draining flag, after which cores send
nothing new. A run fails on any error, on a state with no enabled rule, on an unreached cover,
and when it passes five minutes or 4 GB. A run should finish within 200 s on a loaded machine, to
stay clear of that limit.

Every run is a model with some of its constants changed by ``model/model.mk``. The protocol runs
have one bank with one set of one way, two lines (one for ``svl2_protocol_cmo_cores`` and
``svl2_protocol_cmo_io``), one MSHR, one wait entry, one write-back buffer, one memory write in
flight, one response slot and one snoop slot per core, and one grant entry per core (two for the
io runs). The pipe runs have two sets of one way.

``make model-faults`` applies each planted fault of ``model/faults.tsv`` to a copy of its run's
model and fails unless every copy fails its run. The nine faults are in the maintenance steps: an
INV that keeps its dirty data, with and without an MSHR, a CLEAN that drops the owner's data or
reads the line out before the snoop, a CLEAN_INV without a buffer for an owned clean line, an INV
that snoops no core, a step that ignores request locks, and an end that waits neither for pending
writes nor for victims owed a buffer.

.. list-table:: Model runs (``make model``, two threads)
   :header-rows: 1
   :widths: 22 32 11 7 7 21

   * - Run
     - Size and features
     - States
     - Wall
     - CPU
     - Left out
   * - ``svl2_protocol_clean_unique``
     - Two cores, ReadShared, ReadUnique, CleanUnique, stores and WriteBack
     - 974,536
     - 126 s
     - 53 s
     - Evict and silent drops
   * - ``svl2_protocol_evict``
     - Two cores, as above with Evict in place of CleanUnique
     - 1,058,917
     - 138 s
     - 62 s
     - CleanUnique and silent drops
   * - ``svl2_protocol_drop``
     - Two cores, as above with silent drops of clean lines in place of CleanUnique
     - 930,991
     - 101 s
     - 51 s
     - CleanUnique and Evict
   * - ``svl2_protocol_clean_unique_evict``
     - Two cores with ReadShared, CleanUnique, Evict, stores and WriteBack
     - 818,786
     - 102 s
     - 45 s
     - ReadUnique and silent drops
   * - ``svl2_protocol_io``
     - One core with every request, and the io bridge with reads, full-line and partial writes
     - 946,972
     - 130 s
     - 42 s
     - Snoops between two cores
   * - ``svl2_protocol_cmo``
     - One core with every request, and CLEAN, INV and CLEAN_INV by address and by set and way
     - 248,407
     - 29 s
     - 10 s
     - Snoops between two cores
   * - ``svl2_protocol_cmo_cores``
     - Three cores with every request, and CLEAN, INV and CLEAN_INV by address, on one line
     - 883,655
     - 98 s
     - 44 s
     - Victims, pinned ways, a core's second transaction, and steps by set and way
   * - ``svl2_protocol_cmo_io``
     - One core and the io bridge with every request, and the maintenance operations, on one line
     - 55,685
     - 6 s
     - 2 s
     - Victims, pinned ways, a core's second transaction, and snoops between two cores
   * - ``svl2_pipe``
     - Two cores, two MSHRs, one wait entry, one line per set
     - 329,072
     - 80 s
     - 36 s
     - Victims and pinned ways
   * - ``svl2_pipe_mshr1``
     - As ``svl2_pipe`` with one MSHR
     - 187,420
     - 36 s
     - 17 s
     - Victims and pinned ways
   * - ``svl2_pipe_wait2``
     - As ``svl2_pipe`` with two wait entries
     - 322,662
     - 81 s
     - 41 s
     - Victims and pinned ways
   * - ``svl2_pipe_victim``
     - One core, three lines with two sharing set 0
     - 40,838
     - 8 s
     - 5 s
     - Snoops between two cores

Each run was measured alone with ``make model-run-<run>`` on a machine shared with other builds
and tests, at a load of 21 to 35 on eight cores. The CPU time is the sum over both threads. The
wall time grows with the load much faster than the CPU time, so a run that needs clearly more
than 60 s of CPU is cut down. ``svl2_protocol_clean_unique`` took 53 s to 60 s of CPU and
``svl2_protocol_evict`` 57 s to 65 s in three runs each, and both are kept whole, so at a load
of 45 they can pass 200 s (``svl2_protocol_clean_unique`` took 217 s at a load of 45 to 50).
``svl2_protocol_clean_unique_evict`` with ReadUnique as well reached 2,408,125 states and took
124 s of CPU (219 s wall), and it had taken 975 s wall at a load of about 45. It now leaves out
ReadUnique, so ownership is taken by CleanUnique or by a ReadShared that finds no other holder.
A ReadUnique still meets CleanUnique in ``svl2_protocol_clean_unique`` and Evict in
``svl2_protocol_evict``, but no run has ReadUnique, CleanUnique and Evict together.
``svl2_protocol_cmo_cores`` with steps by set and way as well reached 1,130,057 states and took
59 s and 66 s of CPU in two runs (146 s and 190 s wall), so its steps are by address only. With
one line and one way, a step by set and way differs from one by address only in ending at once
when the way is empty, and steps by set and way are checked with one core in
``svl2_protocol_cmo`` and ``svl2_protocol_cmo_io``.

The two-core run with CleanUnique, Evict and silent drops together reached 4,556,692 states and
took 177 s to 244 s at a load of 15 to 19, so it is not run, and silent drops are checked on
their own by ``svl2_protocol_drop``. The maintenance run with the io bridge had two cores,
reached 3,505,224 states and took 126 s and 203 s, so it is cut to one core. A version with two
cores and maintenance by address only passed 1.2 million states in 238 s at a load of 45 to 50
without finishing, so it is not run either.

The maintenance runs are cut in three ways. ``svl2_protocol_cmo`` keeps two lines, so a step
meets victims, pinned ways and write-backs of the other line, but its one core has no other core
to snoop. ``svl2_protocol_cmo_cores`` has one line and steps by address only, so a step meets
the snoops, WriteBacks, Evicts and CleanUniques of three cores, but no miss evicts a line, and a
core never has a second transaction open. ``svl2_protocol_cmo_io`` has one line and one core, so
a step meets io reads and io writes and the snoops that they and the step send to that core, but
never two cores at once. Covers that need a victim, a second transaction or a second core are
met by construction in these runs. Two cores with two lines and maintenance passed 10 million
states in ten minutes without finishing, and one core with two lines, the io bridge and
maintenance passed 10 million states in seven minutes, so neither is run.

Every protocol run leaves out what one bank with one way and one MSHR cannot show. No two
transactions hold locks at once, every miss evicts the other line, and the victim is never chosen
among ways. The pipe runs check two MSHRs and two wait entries with pass timing, but their cores
send only ReadUnique and WriteBack, and data, write-back buffers and the memory side are left to
the protocol model. Neither model holds partitions, quotas, tokens, SECDED errors, AXI error
responses or reset, and the pipe model holds no maintenance steps. A maintenance operation's
PART_RETRY count, its ERROR on a failed write-back and the one-in-eight step rate are not modeled.
CREDIT is abstracted in both. A retried request is resent once the bank has a free MSHR and a free
wait entry, so the credit counts and the order of CREDIT messages are not checked here. The two
banks are independent, since a line belongs to one bank, and only one is modeled.

No run has found a counterexample at these sizes.
