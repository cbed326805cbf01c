Register map
------------

The register file is a 32-bit APB slave on ``clk_i``. ``PREADY`` is low while ``rst_ni`` is
asserted and in the first cycle after its release. After that, every read and every write to
a PART_MSHR register has exactly one wait state and completes in the second cycle of its access
phase. A read registers its data and error in the wait state, and a PART_MSHR write checks the
sum of minimums in it. Every other write completes in the first cycle of its access phase.
``PRDATA`` and ``PSLVERR`` of a read are driven from flops, and both are zero in every cycle
except the one that completes a read or a refused write. Offsets are byte offsets from the
block's APB base, and every register is word aligned. An access to an offset that is not in the
table, a write to a read-only register and a write with a refused value complete with
``PSLVERR`` high and change nothing. Reserved bits read as zero and ignore writes. APB is
available before the invalidation walk ends.

The index ``p`` runs over the eight partitions and the index ``c`` over the ports, where ports
0 to 3 are the cores and port 4 is the io slave. PORT_PART[4] and PORT_WEIGHT[4] exist in every
build.

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5356_4C32
     - Block identifier.
   * - 0x004
     - CONFIG
     - RO
     - build
     - [3:0] cores, [7:4] banks, [15:8] ways, [23:16] MSHRs per bank, [27:24] log2 of the sets
       per bank, [28] io slave present.
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, set when both banks have finished the invalidation walk.
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - [0] raises ``irq_o`` while any sticky error bit is set.
   * - 0x014
     - ERR_STATUS
     - RW1C
     - 0
     - [2:0] TYPE of the first error, [8] VALID, [23:16] STICKY, one bit per error type.
       Writing 1 to VALID clears it, and the next error is then captured. Writing 1 to a
       STICKY bit clears that bit. TYPE, ERR_ADDR_LO and ERR_ADDR_HI keep their values until
       the next error is captured.
   * - 0x018
     - ERR_ADDR_LO
     - RO
     - 0
     - Bits 31:0 of the byte address of the first error's line (bits 5:0 read zero).
   * - 0x01C
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] bits 39:32 of that address.
   * - 0x020
     - ECC_CORR_COUNT
     - RW
     - 0
     - Corrected single-bit errors in both banks, saturating. Any write clears it.
   * - 0x024
     - FAILED_WR_CLEAR
     - WO
     - 0
     - Writing 1 to bit 0 empties the failed-write tables of both banks. Reads return zero.
   * - 0x028
     - SCRUB_DROP_COUNT
     - RW
     - 0
     - Scrubs dropped because the scrub queue was full, saturating. Any write clears it.
   * - 0x02C
     - ECC_INJECT
     - RW
     - 0
     - [0] ARM, [1] TWO_BITS, [2] CHECK, [3] BANK, [6:4] WORD, [13:8] BIT. While ARM is set, the
       next data RAM write of bank BANK flips bit BIT of word WORD, or check bit BIT[2:0] when
       CHECK is set, and TWO_BITS flips the next bit up as well. ARM then clears (section Data
       integrity).
   * - 0x030
     - CMO_CTRL
     - RW
     - 0
     - [1:0] OP (0 CLEAN, 1 INV, 2 CLEAN_INV), [3:2] BY (0 ADDR, 1 SET_WAY, 2 ALL), [6:4]
       PART charged. A write starts the operation. A value with OP or BY equal to 3 is
       refused. A write while BUSY is ignored (section Maintenance operations).
   * - 0x034
     - CMO_ADDR_LO
     - RW
     - 0
     - For ADDR, [31:6] bits 31:6 of the line's byte address, in place, with bits 5:0
       ignored. For SET_WAY, [15:0] set, [23:16] way, [24] bank.
   * - 0x038
     - CMO_ADDR_HI
     - RW
     - 0
     - [7:0] bits 39:32 of the line's byte address.
   * - 0x03C
     - CMO_STATUS
     - RW1C
     - 0
     - [0] BUSY (read-only), [1] DONE, [2] ERROR. Writing 1 to DONE or ERROR clears it. ERROR
       is set by a command ignored while BUSY or out of range and by a maintenance write-back
       answered SLVERR or DECERR, but not by a failed write-back of core traffic.
   * - 0x040 + 4c
     - PORT_PART[c]
     - RW
     - 0
     - [2:0] default partition of port ``c``. A request's valid override takes precedence.
   * - 0x060 + 4c
     - PORT_WEIGHT[c]
     - RW
     - 1
     - [3:0] weight of port ``c`` in the per-bank input arbiter. A weight of 0 counts as 1.
   * - 0x100 + 4p
     - PART_WAYS[p]
     - RW
     - all ways
     - [15:0] ways in which partition ``p`` may allocate. Bits above the last way read as
       zero and ignore writes. A value with no existing way set is refused.
   * - 0x120 + 4p
     - PART_MSHR[p]
     - RW
     - min 0, max MSHRs
     - [7:0] MIN reserved MSHRs per bank, [15:8] MAX MSHRs per bank. A write is refused when
       MIN exceeds MAX, MAX exceeds the MSHRs per bank, MAX is zero, or the sum of the minimums
       of all partitions would exceed the MSHRs per bank minus one.
   * - 0x140 + 4p
     - PART_BW[p]
     - RW
     - 256, 64
     - [8:0] TOKENS, memory lines per 256 cycles (0 to 256), [31:16] BURST, the bucket's
       capacity in lines (at least 1). A value with TOKENS above 256 or BURST 0 is refused.
       With TOKENS 0 the partition's misses and the credits of its core and io retries wait
       until TOKENS is raised; its maintenance steps do not.
   * - 0x180 + 4p
     - PART_OCC[p]
     - RO
     - 0
     - [15:0] lines of both banks allocated by partition ``p``.
   * - 0x1A0 + 4p
     - PART_MISS[p]
     - RO
     - 0
     - Misses charged to partition ``p`` (memory reads), saturating.
   * - 0x1C0 + 4p
     - PART_BW_STALL[p]
     - RO
     - 0
     - Cycles in which partition ``p`` had a retry pending in either bank and less than one
       whole token, saturating.
   * - 0x1E0 + 4p
     - PART_RETRY[p]
     - RO
     - 0
     - RETRY responses charged to partition ``p``, saturating.

The error types in ERR_STATUS.TYPE and the bit positions in STICKY are the same.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Type
     - Name
     - Cause
   * - 1
     - ECC_UNCORR
     - An uncorrectable error in the data RAM. The word is poisoned on the response.
   * - 2
     - FILL_SLVERR
     - A fill was answered SLVERR. The line is installed poisoned.
   * - 3
     - FILL_DECERR
     - A fill was answered DECERR. The line is installed poisoned.
   * - 4
     - WB_RESP
     - A write-back was answered SLVERR or DECERR. The line enters the failed-write table.
   * - 5
     - WB_POISON
     - A write-back carried poisoned words. The line enters the failed-write table.
   * - 6
     - FAILED_WR_OVF
     - A failed-write table was full, so a failed line could not be recorded.
   * - 7
     - CMO
     - A command was ignored while BUSY or out of range, or a maintenance write-back was
       answered SLVERR or DECERR.
