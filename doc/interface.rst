Saverne-L2 Interface Specification
==================================

Saverne-L2 is the shared L2 cache of a cluster of four application cores. It is inclusive and
holds 1 MiB in two banks of 512 sets and 16 ways, with 64-byte lines. It is also the coherence
directory of the cluster. Every line that an L1 holds is held by the L2 as well, and the L2 tag
entry records the line's directory state and a presence bit for each core. The block talks to
each core over a credited link of five channels, to memory through a 256-bit AXI4 master and to
software through 32-bit APB registers. The io build adds a 128-bit AXI4 slave through which a
vision accelerator reads and writes coherently.

One clock, ``clk_i``, runs the whole block at 333 MHz, APB included. Every input is sampled and
every output changes at the rising edge of ``clk_i``. One active-low asynchronous reset,
``rst_ni``, resets the whole block.

This document specifies what is seen at the ports and registers, completely enough to build a
reference model and tests without reading the RTL. The internal design is described in the
Saverne-L2 Architecture Reference.

Configuration
-------------

The top-level parameter ``Cfg`` of type ``svl2_cfg_t`` sets every size. Package ``svl2_pkg``
defines the builds below. The cpu build is ``CfgFull`` and the io build is ``CfgFullIo``, which
differs from it only in ``io_enable``. ``CfgDefault`` is ``CfgPnr`` when the macro ``SVL2_PNR``
is defined, ``CfgFullIo`` when ``SVL2_IO`` is defined (file list ``rtl/svl2_io.f``) and
``CfgFull`` otherwise (``rtl/svl2_cpu.f``). ``CfgPnr`` is the build taken through layout, and the
layout flow defines ``SVL2_PNR``, which takes precedence over ``SVL2_IO``. ``CfgSmall`` is a
simulation build small enough to force evictions, races and full pools, and ``CfgSmallIo`` is
the same build with ``io_enable`` set. ``CfgFormal`` is the size of the formal proofs.

.. list-table:: Configuration fields
   :header-rows: 1
   :widths: 18 34 12 9 9 9

   * - Field
     - Meaning
     - CfgFull, CfgFullIo
     - CfgPnr
     - CfgSmall
     - CfgFormal
   * - ``cores``
     - Core links
     - 4
     - 4
     - 4
     - 2
   * - ``banks``
     - Banks
     - 2
     - 2
     - 2
     - 1
   * - ``sets``
     - Sets per bank
     - 512
     - 128
     - 4
     - 2
   * - ``ways``
     - Ways per set
     - 16
     - 8
     - 4
     - 2
   * - ``mshrs``
     - MSHRs per bank
     - 16
     - 4
     - 4
     - 2
   * - ``wbufs``
     - Write-back buffers per bank
     - 8
     - 2
     - 2
     - 1
   * - ``wait_entries``
     - Wait entries per bank
     - 16
     - 4
     - 2
     - 2
   * - ``grant_entries``
     - Grant entries per core in each bank
     - 4
     - 2
     - 2
     - 1
   * - ``rsp_slots``
     - Response slots per core in each bank
     - 4
     - 1
     - 1
     - 1
   * - ``rd_req_slots``
     - Read-class REQ credits per core
     - 4
     - 2
     - 2
     - 1
   * - ``wr_req_slots``
     - Write-class REQ credits per core
     - 2
     - 1
     - 1
     - 1
   * - ``snprsp_slots``
     - SNPRSP credits per core
     - 2
     - 1
     - 1
     - 1
   * - ``ack_slots``
     - ACK credits per core
     - 4
     - 2
     - 2
     - 1
   * - ``partitions``
     - Partitions
     - 8
     - 8
     - 8
     - 2
   * - ``pa_bits``
     - Physical address bits
     - 40
     - 40
     - 40
     - 16
   * - ``failed_wr_entries``
     - Failed-write entries per bank
     - 4
     - 2
     - 2
     - 1
   * - ``scrub_entries``
     - Scrub queue entries per bank
     - 2
     - 1
     - 1
     - 1
   * - ``io_enable``
     - io slave present
     - 0 in CfgFull, 1 in CfgFullIo
     - 0
     - 0
     - 0

The following sizes follow from these fields.

.. list-table:: Derived sizes
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Size
     - CfgFull, CfgFullIo
     - CfgPnr
     - CfgSmall
     - CfgFormal
   * - Capacity
     - 1 MiB
     - 128 KiB
     - 2 KiB
     - 256 bytes
   * - Bank bits of the line address
     - 1
     - 1
     - 1
     - 0
   * - Set bits of the line address
     - 9
     - 7
     - 2
     - 1
   * - Tag bits
     - 24
     - 26
     - 31
     - 9
   * - Misses in flight in the block (MSHRs)
     - 32
     - 8
     - 8
     - 2

Addresses and data layout
-------------------------

A physical address has ``pa_bits`` bits. Bits 5 to 0 are the byte offset in the line and the
bits above them form the line address, which is what every message carries. The line address
field is 34 bits wide in every build, and its bits from ``pa_bits - 6`` upwards must be zero.
The lowest bank bits of the line address select the bank, the next set bits select the set and
the remaining bits form the tag. At full size the bank is line address bit 0, the set is bits
9 to 1 and the tag is bits 33 to 10. An address on an AXI port is the line address followed by
six zero bits.

A line travels as two 256-bit beats, beat 0 first. Byte ``k`` of the line (0 to 63) is in beat
``k / 32``, in data bits ``8j + 7`` down to ``8j`` where ``j = k mod 32``. Each beat carries a
poison bit per 64-bit word, and poison bit ``i`` covers data bits ``64i + 63`` down to ``64i``.
Poison bit ``i`` of beat ``b`` therefore belongs to word ``4b + i`` of the line. The memory port
uses the same beat order, with beat 0 at the line's address and beat 1 at that address plus 32.

Top-level parameters and ports
------------------------------

The top module is ``svl2_top``.

.. list-table:: Parameters of svl2_top
   :header-rows: 1
   :widths: 20 30 50

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``svl2_pkg::CfgDefault``
     - Build configuration
   * - ``req_t``
     - ``svl2_pkg::svl2_req_t``
     - REQ flit type
   * - ``rsp_t``
     - ``svl2_pkg::svl2_rsp_t``
     - RSP beat type
   * - ``snp_t``
     - ``svl2_pkg::svl2_snp_t``
     - SNP message type
   * - ``snprsp_t``
     - ``svl2_pkg::svl2_snprsp_t``
     - SNPRSP beat type
   * - ``ack_t``
     - ``svl2_pkg::svl2_ack_t``
     - ACK message type

The core link signals are packed arrays with one element per core, and element ``c`` belongs to
core ``c``.

.. list-table:: Clock, reset and core links
   :header-rows: 1
   :widths: 28 8 24 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1 bit
     - Clock
   * - ``rst_ni``
     - in
     - 1 bit
     - Asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``core_req_valid_i``
     - in
     - ``cores`` bits
     - A REQ flit is present
   * - ``core_req_i``
     - in
     - ``req_t`` per core
     - REQ flit
   * - ``core_req_rd_credit_o``
     - out
     - ``cores`` bits
     - One read-class REQ credit returned
   * - ``core_req_wr_credit_o``
     - out
     - ``cores`` bits
     - One write-class REQ credit returned
   * - ``core_rsp_valid_o``
     - out
     - ``cores`` bits
     - An RSP beat is present
   * - ``core_rsp_o``
     - out
     - ``rsp_t`` per core
     - RSP beat
   * - ``core_rsp_credit_i``
     - in
     - ``cores`` bits
     - One RSP credit given by the L1
   * - ``core_snp_valid_o``
     - out
     - ``cores`` bits
     - A snoop is present
   * - ``core_snp_o``
     - out
     - ``snp_t`` per core
     - Snoop
   * - ``core_snp_credit_i``
     - in
     - ``cores`` bits
     - One SNP credit given by the L1
   * - ``core_snprsp_valid_i``
     - in
     - ``cores`` bits
     - An SNPRSP beat is present
   * - ``core_snprsp_i``
     - in
     - ``snprsp_t`` per core
     - SNPRSP beat
   * - ``core_snprsp_credit_o``
     - out
     - ``cores`` bits
     - One SNPRSP credit returned
   * - ``core_ack_valid_i``
     - in
     - ``cores`` bits
     - An ACK is present
   * - ``core_ack_i``
     - in
     - ``ack_t`` per core
     - ACK
   * - ``core_ack_credit_o``
     - out
     - ``cores`` bits
     - One ACK credit returned

The memory master drives constant values on several signals. They are listed here and are not
repeated in section Memory master.

.. list-table:: AXI4 memory master
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Bits
     - Value or meaning
   * - ``m_axi_awid_o``
     - out
     - 5
     - Bit 4 is the bank, bits 3 to 0 the write-back buffer
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Address of the line
   * - ``m_axi_awlen_o``
     - out
     - 8
     - 1 (two beats)
   * - ``m_axi_awsize_o``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awcache_o``
     - out
     - 4
     - 4'b0011 (bufferable, modifiable)
   * - ``m_axi_awprot_o``
     - out
     - 3
     - 3'b000
   * - ``m_axi_awvalid_o``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready_i``
     - in
     - 1
     - Write address ready
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data beat
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - All ones
   * - ``m_axi_wlast_o``
     - out
     - 1
     - High on beat 1
   * - ``m_axi_wvalid_o``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready_i``
     - in
     - 1
     - Write data ready
   * - ``m_axi_bid_i``
     - in
     - 5
     - Write response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``m_axi_bvalid_i``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready_o``
     - out
     - 1
     - Write response ready
   * - ``m_axi_arid_o``
     - out
     - 5
     - Bit 4 is the bank, bits 3 to 0 the MSHR
   * - ``m_axi_araddr_o``
     - out
     - 40
     - Address of the line
   * - ``m_axi_arlen_o``
     - out
     - 8
     - 1 (two beats)
   * - ``m_axi_arsize_o``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_arcache_o``
     - out
     - 4
     - 4'b0011 (bufferable, modifiable)
   * - ``m_axi_arprot_o``
     - out
     - 3
     - 3'b000
   * - ``m_axi_arvalid_o``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready_i``
     - in
     - 1
     - Read address ready
   * - ``m_axi_rid_i``
     - in
     - 5
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - 256
     - Read data beat
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response of the beat
   * - ``m_axi_rlast_i``
     - in
     - 1
     - High on beat 1
   * - ``m_axi_rvalid_i``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready_o``
     - out
     - 1
     - Read data ready

The master has no lock, QoS, region or user signals. A memory that has them sees normal
accesses with QoS 0 and region 0.

The io slave ports are present in every build. They are used only in the io build (section io
slave).

.. list-table:: AXI4 io slave
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Bits
     - Meaning
   * - ``s_axi_awid_i``
     - in
     - 4
     - Write address ID
   * - ``s_axi_awaddr_i``
     - in
     - 40
     - Write byte address
   * - ``s_axi_awlen_i``
     - in
     - 8
     - Burst length minus one
   * - ``s_axi_awsize_i``
     - in
     - 3
     - Beat size, at most 4 (16 bytes)
   * - ``s_axi_awburst_i``
     - in
     - 2
     - INCR or WRAP
   * - ``s_axi_awlock_i``
     - in
     - 1
     - Exclusive access, completed as a normal access
   * - ``s_axi_awvalid_i``
     - in
     - 1
     - Write address valid
   * - ``s_axi_awready_o``
     - out
     - 1
     - Write address ready
   * - ``s_axi_wdata_i``
     - in
     - 128
     - Write data beat
   * - ``s_axi_wstrb_i``
     - in
     - 16
     - Byte strobes
   * - ``s_axi_wlast_i``
     - in
     - 1
     - Last write beat
   * - ``s_axi_wvalid_i``
     - in
     - 1
     - Write data valid
   * - ``s_axi_wready_o``
     - out
     - 1
     - Write data ready
   * - ``s_axi_bid_o``
     - out
     - 4
     - Write response ID
   * - ``s_axi_bresp_o``
     - out
     - 2
     - Write response
   * - ``s_axi_bvalid_o``
     - out
     - 1
     - Write response valid
   * - ``s_axi_bready_i``
     - in
     - 1
     - Write response ready
   * - ``s_axi_arid_i``
     - in
     - 4
     - Read address ID
   * - ``s_axi_araddr_i``
     - in
     - 40
     - Read byte address
   * - ``s_axi_arlen_i``
     - in
     - 8
     - Burst length minus one
   * - ``s_axi_arsize_i``
     - in
     - 3
     - Beat size, at most 4 (16 bytes)
   * - ``s_axi_arburst_i``
     - in
     - 2
     - INCR or WRAP
   * - ``s_axi_arlock_i``
     - in
     - 1
     - Exclusive access, completed as a normal access
   * - ``s_axi_arvalid_i``
     - in
     - 1
     - Read address valid
   * - ``s_axi_arready_o``
     - out
     - 1
     - Read address ready
   * - ``s_axi_rid_o``
     - out
     - 4
     - Read data ID
   * - ``s_axi_rdata_o``
     - out
     - 128
     - Read data beat
   * - ``s_axi_rresp_o``
     - out
     - 2
     - Read response of the beat
   * - ``s_axi_rlast_o``
     - out
     - 1
     - Last read beat
   * - ``s_axi_rvalid_o``
     - out
     - 1
     - Read data valid
   * - ``s_axi_rready_i``
     - in
     - 1
     - Read data ready

.. list-table:: APB and interrupt
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Bits
     - Meaning
   * - ``apb_psel_i``
     - in
     - 1
     - Select
   * - ``apb_penable_i``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write when high, read when low
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte offset of the register
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pready_o``
     - out
     - 1
     - Transfer complete
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pslverr_o``
     - out
     - 1
     - Transfer refused
   * - ``irq_o``
     - out
     - 1
     - Error interrupt, active high, level

Core port
---------

Each core has five channels. The L1 sends requests on REQ, snoop responses on SNPRSP and
acknowledges on ACK. The L2 sends responses on RSP and snoops on SNP.

.. list-table:: Channels
   :header-rows: 1
   :widths: 12 14 20 26 28

   * - Channel
     - Direction
     - Struct
     - Credits given by
     - Flits per message
   * - REQ
     - L1 to L2
     - ``svl2_req_t``
     - L2, one pool for the read class and one for the write class
     - 2 for WriteBack, 1 otherwise
   * - RSP
     - L2 to L1
     - ``svl2_rsp_t``
     - L1
     - 2 for a grant with data, 1 otherwise
   * - SNP
     - L2 to L1
     - ``svl2_snp_t``
     - L1
     - 1
   * - SNPRSP
     - L1 to L2
     - ``svl2_snprsp_t``
     - L2
     - 2 with dirty data, 1 otherwise
   * - ACK
     - L1 to L2
     - ``svl2_ack_t``
     - L2
     - 1

Flits and beats
~~~~~~~~~~~~~~~

Every channel is a valid bit and a struct per core, with no ready signal. A flit is transferred
in each cycle in which its valid is high, and a channel carries at most one flit per cycle per
core. A message with data is two flits, beat 0 with ``last`` low and then beat 1 with ``last``
high. Idle cycles may separate them, but no flit of another message on the same channel comes
between them. A message without data is a single flit with ``last`` high. The data and poison
fields of a flit without data carry no meaning, and neither does any field that the tables below
leave undefined for a message.

Credits
~~~~~~~

A sender sends a message only while it holds a credit for it, and a message costs one credit
whatever its number of flits. A credit is returned as a pulse of one cycle on the credit signal,
and each credit signal pulses at most once per cycle.

.. list-table:: Credits per core
   :header-rows: 1
   :widths: 26 22 12 14 26

   * - Signal
     - Messages
     - Given by
     - Credits
     - Returned when
   * - ``core_req_rd_credit_o``
     - ReadShared, ReadUnique, CleanUnique
     - L2
     - ``rd_req_slots``
     - The bank has accepted the request
   * - ``core_req_wr_credit_o``
     - WriteBack, Evict
     - L2
     - ``wr_req_slots``
     - The bank has queued the write's COMP
   * - ``core_snprsp_credit_o``
     - SNPRSP
     - L2
     - ``snprsp_slots``
     - The response has been passed to its bank
   * - ``core_ack_credit_o``
     - ACK
     - L2
     - ``ack_slots``
     - The ACK has been passed to its bank
   * - ``core_rsp_credit_i``
     - RSP
     - L1
     - 1 to 15
     - The L1 has taken the whole message
   * - ``core_snp_credit_i``
     - SNP
     - L1
     - 1 to 15
     - The L1 has taken the snoop

After reset the L2 returns its initial credits, one pulse per cycle on each of its four credit
signals of every core, until each core holds the number in the table. The first pulses come no
earlier than the cycle after the invalidation walk of both banks ends (section Reset) and no later
than 4 cycles after it. The L1 gives its RSP and SNP credits in the same way after its own reset,
and the L2 counts those pulses from the first cycle after reset. The L1 must return an RSP or SNP
credit as soon as it has taken the message, without waiting for any other message, because the L2
makes progress only while it can send responses and snoops.

Message fields
~~~~~~~~~~~~~~

Bit positions are those of the packed structs in ``svl2_pkg``, with the first field at the top.

.. list-table:: REQ flit, svl2_req_t, 309 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 308:306
     - Request opcode, ``req_op_e``
   * - ``txn``
     - 305:300
     - Transaction ID chosen by the L1. The L2 returns it unchanged in the response and needs no
       uniqueness.
   * - ``line``
     - 299:266
     - Line address
   * - ``part_valid``
     - 265
     - The partition override is valid
   * - ``part``
     - 264:262
     - Partition override
   * - ``credited``
     - 261
     - The request is a resend that uses a retry credit
   * - ``last``
     - 260
     - Last flit of the message
   * - ``poison``
     - 259:256
     - Poison per 64-bit word of the beat, WriteBack only
   * - ``data``
     - 255:0
     - Data beat, WriteBack only

The L1 drives the same ``op``, ``txn``, ``line``, ``part_valid``, ``part`` and ``credited`` on
both flits of a WriteBack.

.. list-table:: RSP beat, svl2_rsp_t, 278 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 277:275
     - Response opcode, ``rsp_op_e``
   * - ``txn``
     - 274:269
     - ``txn`` of the request answered. Undefined in CREDIT.
   * - ``grant.bank``
     - 268
     - Bank part of the grant ID. Defined in grants only.
   * - ``grant.entry``
     - 267:266
     - Entry part of the grant ID, below ``grant_entries``. Defined in grants only.
   * - ``part``
     - 265:263
     - Partition charged by a RETRY or offered by a CREDIT. Undefined in other responses.
   * - ``bank``
     - 262
     - Bank that sent the message. A CREDIT applies to this bank.
   * - ``beat``
     - 261
     - Beat number, 0 in a one-flit message
   * - ``last``
     - 260
     - Last flit of the message
   * - ``poison``
     - 259:256
     - Poison per 64-bit word of the beat, grants with data only
   * - ``data``
     - 255:0
     - Data beat, grants with data only

.. list-table:: SNP message, svl2_snp_t, 41 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 40
     - SnpShared (0) or SnpInv (1)
   * - ``line``
     - 39:6
     - Line address
   * - ``id.bank``
     - 5
     - Bank that sent the snoop
   * - ``id.mshr``
     - 4:1
     - MSHR of the transaction that needs the snoop
   * - ``id.victim``
     - 0
     - The snoop evicts the victim line of a miss. Maintenance snoops have it low.

.. list-table:: SNPRSP beat, svl2_snprsp_t, 269 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 268:263
     - Snoop ID copied from the snoop
   * - ``final_state``
     - 262
     - State of the L1's copy after the snoop, I (0) or S (1)
   * - ``dirty``
     - 261
     - The response carries modified data in two beats
   * - ``last``
     - 260
     - Last flit of the message
   * - ``poison``
     - 259:256
     - Poison per 64-bit word of the beat, dirty responses only
   * - ``data``
     - 255:0
     - Data beat, dirty responses only

.. list-table:: ACK message, svl2_ack_t, 3 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``grant.bank``
     - 2
     - Bank part of the grant ID being acknowledged
   * - ``grant.entry``
     - 1:0
     - Entry part of the grant ID being acknowledged

Opcodes
~~~~~~~

.. list-table:: Request opcodes, req_op_e
   :header-rows: 1
   :widths: 8 24 10 8 50

   * - Value
     - Request
     - Class
     - Flits
     - Possible responses
   * - 0
     - ReadShared
     - read
     - 1
     - GRANT_S, GRANT_E, RETRY
   * - 1
     - ReadUnique
     - read
     - 1
     - GRANT_E, RETRY
   * - 2
     - CleanUnique
     - read
     - 1
     - GRANT_E_DATALESS, GRANT_E, RETRY
   * - 3
     - WriteBack
     - write
     - 2
     - COMP
   * - 4
     - Evict
     - write
     - 1
     - COMP
   * - 5, 6
     - ``REQ_IO_READ``, ``REQ_IO_WRITE``
     -
     -
     - Used inside the block by the io bridge. An L1 never sends them.

.. list-table:: Response opcodes, rsp_op_e
   :header-rows: 1
   :widths: 8 26 8 8 50

   * - Value
     - Response
     - Flits
     - ACK
     - Meaning
   * - 0
     - GRANT_S
     - 2
     - yes
     - The line is granted in S, with its data
   * - 1
     - GRANT_E
     - 2
     - yes
     - The line is granted in E, with its data
   * - 2
     - GRANT_E_DATALESS
     - 1
     - yes
     - The requester's S copy becomes E. No data is sent.
   * - 3
     - COMP
     - 1
     - no
     - The WriteBack or Evict has completed
   * - 4
     - RETRY
     - 1
     - no
     - The request was refused and must be resent with a retry credit
   * - 5
     - CREDIT
     - 1
     - no
     - One retry credit for the bank ``bank`` and the partition ``part``
   * - 6
     - ``RSP_IO_DATA``
     -
     -
     - Used inside the block by the io bridge. Never sent on a core link.

The L1 states are MESI. The L2 grants S or E and never M, and an L1 that holds a line in E may
write it without telling the L2.

Rules for the L1
~~~~~~~~~~~~~~~~

The L2 relies on the following rules, and assertions in the L2 check those that its ports can
see.

1. A core has at most one transaction per line. It sends a request for a line only after the
   previous request for that line has its final response. RETRY is not a final response, so a
   retried request stays outstanding until its resend is granted.
2. ReadShared and ReadUnique are sent for a line that the L1 does not hold, and CleanUnique for
   a line that it holds in S.
3. A snoop is answered whatever the L1's own outstanding requests, from the line's current
   state. SnpInv leaves the line in I. SnpShared leaves it in S or I. When the L1's copy is
   modified the response carries it with ``dirty`` high, otherwise it is one flit with
   ``dirty`` low. A line whose WriteBack is in flight counts as modified and is answered from
   the write-back buffer with final state I. A line that the L1 does not hold is answered with
   final state I and no data.
4. Clean lines may be dropped silently or with Evict. Modified lines leave only by WriteBack.
   A line whose CleanUnique is outstanding is kept in S until the grant or a snoop, because
   GRANT_E_DATALESS relies on the L1's copy.
5. Every grant is acknowledged on ACK, with its grant ID, as soon as the whole grant has been
   received. The L1 sends no other ACK.
6. A RETRY is kept. Each CREDIT is used by exactly one resend of a request that was retried for
   the same bank and partition. The resend has ``credited`` and ``part_valid`` high and ``part``
   equal to the CREDIT's partition. A request that was not retried never has ``credited`` high.
7. A WriteBack's buffer is kept until its COMP arrives, so a snoop that meets it is answered
   with the data.
8. Opcodes 5 to 7 are never sent, and line addresses respect ``pa_bits``.

Grants and acknowledges
~~~~~~~~~~~~~~~~~~~~~~~

Every grant carries a grant ID made of the bank that sent it and an entry below
``grant_entries``. No two unacknowledged grants to one core have the same ID, and a bank never
has more than ``grant_entries`` unacknowledged grants to one core. The L2 never sends a snoop
for a line to a core that has an unacknowledged grant of that line. It sends a core a grant of
a line only after that core has answered every snoop of the line that the L2 sent it. A core
therefore never has a grant and a snoop of one line outstanding together, and a snoop never
overtakes a grant.

Request outcomes
~~~~~~~~~~~~~~~~

The outcome of a request depends on the L2's directory record of the line. The record holds
valid, dirty (the L2 copy is newer than memory), exclusive (one core holds E or M) and a
presence bit per core. Exclusive implies exactly one presence bit. Because clean lines may be
dropped silently, presence bits are a superset of the holders, and a snoop can reach a core
that has no copy. For ReadShared and ReadUnique the requester's own presence bit is ignored,
since rule 2 says that the requester holds no copy. In the table, ``c`` is the requester and
the other present cores are those with a presence bit other than ``c``'s.

.. list-table:: Outcomes of core requests
   :header-rows: 1
   :widths: 14 24 20 20 22

   * - Request
     - Condition
     - Snoops
     - Response
     - Record afterwards
   * - ReadShared
     - Hit, and no core other than ``c`` is exclusive
     - None
     - GRANT_E with L2 data if no other core is present, else GRANT_S
     - ``c`` present, exclusive if granted E
   * - ReadShared
     - Hit, another core ``o`` is exclusive
     - SnpShared to ``o``
     - GRANT_S if ``o`` answered S, GRANT_E if ``o`` answered I
     - ``o`` present if it answered S, ``c`` present, exclusive if granted E
   * - ReadUnique
     - Hit, no other core present
     - None
     - GRANT_E with L2 data
     - ``c`` alone present and exclusive
   * - ReadUnique
     - Hit, other cores present
     - SnpInv to each other present core
     - GRANT_E
     - ``c`` alone present and exclusive
   * - CleanUnique
     - Hit, ``c`` present, no other core present
     - None
     - GRANT_E_DATALESS
     - ``c`` alone present and exclusive
   * - CleanUnique
     - Hit, ``c`` present, other cores present
     - SnpInv to each other present core
     - GRANT_E_DATALESS
     - ``c`` alone present and exclusive
   * - CleanUnique
     - ``c`` not present, hit or miss
     - As ReadUnique
     - GRANT_E with data, as ReadUnique
     - As ReadUnique
   * - ReadShared, ReadUnique
     - Miss
     - SnpInv for the victim line to every core present for it
     - GRANT_E with the line read from memory
     - Line installed clean in the request's partition, ``c`` alone present and exclusive
   * - WriteBack
     - Hit, ``c`` alone present and exclusive
     - None
     - COMP
     - Data written, dirty set, ``c`` no longer present or exclusive
   * - WriteBack
     - Any other case, miss included
     - None
     - COMP
     - Unchanged, data dropped as stale
   * - Evict
     - Any
     - None
     - COMP
     - ``c`` no longer present, and no longer exclusive if it was
   * - ReadShared, ReadUnique, CleanUnique
     - Refused for want of an MSHR, a wait entry, MSHR quota or memory token, or by the retry
       gate
     - None
     - RETRY naming the partition charged
     - Unchanged

A grant with data carries the newest copy of the line. It is the dirty data of a snoop response
when one came, otherwise the L2's data. Dirty data from the snoops of a request is written into
the L2 with dirty set in the same step that grants the request, whatever the request type. A
line installed by a fill has dirty clear and the poison that the fill delivered. WriteBack and
Evict are never answered RETRY. A read-class request that meets a line under another
transaction waits (section Requests that meet) and then has the outcome of the table, taken
from the record as the earlier transaction left it.

Snoops
~~~~~~

The L2 snoops for four reasons. A ReadShared or an io read sends SnpShared to the exclusive
owner. A ReadUnique, a CleanUnique, an io write or an INV or CLEAN_INV maintenance step sends
SnpInv to the other present cores. A CLEAN maintenance step sends SnpShared to the exclusive
owner. A miss that evicts a line sends SnpInv to every core present for the victim, and such a
snoop has ``id.victim`` high. Every other snoop, maintenance snoops included, has it low.

A core has at most one outstanding snoop per line, and its outstanding snoops have distinct IDs.
Dirty data in the response to a request's snoop is written into the L2 and forwarded to the
requester. Dirty data in the response to a victim's snoop goes to memory in place of the L2's
copy. The L2 accepts every snoop response at once and never depends on the order in which a
core answers its snoops.

Order and arbitration
~~~~~~~~~~~~~~~~~~~~~

All messages about a line come from the line's bank. A bank's responses to one core leave in
the order in which the bank produced them, and so do its snoops to one core. The port merges the
two banks' messages to a core whole, round-robin, and the order between the banks is free. There
is no order between RSP and SNP other than the grant rule above.

Each bank takes at most one core request per cycle. Each core has a read queue and a write
queue per bank, filled in arrival order. The head of a read queue is eligible when its core has
a free grant entry and a free response slot in the bank and no operation on its set is in the
bank's pipe. The head of a write queue needs only the free response slot and the free set.
Among eligible heads, the bank takes:

1. a head that has waited more than 32 cycles at the head of its queue, the longest-waiting
   first,
2. otherwise a write before a read,
3. otherwise by weighted round-robin over the cores. In each round core ``c`` can be taken up
   to PORT_WEIGHT[c] times, and a new round starts when no competing core has turns left.

The bank's own operations (MSHR passes, retry credits, maintenance steps and scrubs) go into its
pipe ahead of core requests, with one limit. After 4 of its own operations in a row, a bank takes
the core request that the port offers next before any of its own, so an offered core request is
passed over at most 4 times in a row. A core's read-class requests to
one bank enter the pipe in the order sent and may complete in any order. Its writes to one bank are
processed one at a time, in the order sent, so they complete in that order.

Guarantees
~~~~~~~~~~

When the L1s follow the rules above and the memory answers every request, the L2 guarantees the
following.

* Single writer. While a core holds a line in E or M, no other core holds it.
* Data. Every grant with data and every io read returns, for each byte, the value of the last
  write of that byte in the coherence order.
* Inclusion. A line leaves the L2 only after every core present for it has answered SnpInv.
* One transaction per line. The L2 works on at most one transaction per line at a time, and the
  memory sees at most one read or one write of a line outstanding.
* Nothing lost or duplicated. Every read-class request gets exactly one grant, after zero or
  more RETRY and resend rounds. Every WriteBack and Evict gets exactly one COMP. Every RETRY is
  followed by exactly one CREDIT for the same bank and partition.
* Progress. Every request is answered within a bounded time, and the MSHR use of a partition
  never exceeds its ceiling.

The progress bound is stated at the formal configuration (``CfgFormal``), with an environment
that answers within two limits. The memory returns the last R beat of every read within M = 2
cycles of the read request and the B response of every write within M cycles of its last W
beat. Each L1 takes every RSP and SNP message within K = 1 cycle of its offer, answers every
snoop within K cycles of taking it and returns the ACK of every grant within K cycles. Tokens and
MSHR ceilings are assumed not to refuse. Under these assumptions a read-class request taken into
a bank has its grant or RETRY within N = 40 cycles, every RETRY has its CREDIT within N cycles,
and a WriteBack or Evict taken into a bank has its COMP within N cycles. A write parked behind a
snoop (section Requests that meet) counts again from the cycle in which the bank takes it again.
A miss whose allowed ways are all pinned waits as section Way masks and victims states.

Partitions
----------

The block has eight partitions. They divide ways, MSHRs and memory bandwidth so that one
partition's traffic cannot take another's lines or slots.

A request belongs to the partition given by its override when ``part_valid`` is high and
otherwise to PORT_PART of its port (core 0 to 3, io bridge 4). A maintenance operation belongs
to the partition named in CMO_CTRL. A partition is charged for the MSHR of its transaction, for
the line that its miss fills (PART_OCC) and for the memory lines of its misses (PART_MISS and
tokens). An io write of a whole line that misses reads no memory line, so it takes no token and
is not counted in PART_MISS, although it allocates a line and is charged an MSHR. A partial io
write that misses is a miss like a read. A line keeps the partition that allocated it for as long as it stays in the L2, and a
hit from another partition does not change it.

MSHR quotas
~~~~~~~~~~~

PART_MSHR[p] gives partition ``p`` a minimum and a maximum of MSHRs in each bank. A bank admits
an allocation for ``p`` when ``p`` uses fewer than its maximum, and either ``p`` uses fewer than
its minimum or the bank's free MSHRs exceed the sum of the unused minimums of the other
partitions. An unused minimum is the minimum less the use, or zero if the use is larger. MSHRs
reserved for retry credits count as used by their partition. The sum of the minimums must stay
at most ``mshrs - 1``, so one MSHR is never reserved, and a PART_MSHR write that breaks this is
refused. Admission pauses for 2 cycles after reset and after each accepted PART_MSHR write while
the bank recomputes its limits. MSHRs already in use are never taken back. A partition is charged
for an MSHR from its allocation until the entry is free again. When a waiter takes over an MSHR,
the charge moves to the waiter's partition.

Retry and retry credit
~~~~~~~~~~~~~~~~~~~~~~

A read-class request refused for an MSHR, a quota, a token or a full wait pool is answered
RETRY, which names the partition charged. The bank counts pending retries per partition and
requester (cores, io bridge and maintenance sequencer). In every cycle a bank's credit arbiter
picks, round-robin over partitions and then over the requesters of the chosen partition, a
pending retry whose partition passes admission and has a token and for which a wait entry is
free. It reserves an MSHR, a token and a wait entry for it and sends CREDIT to the requester.
A retry of the maintenance sequencer needs no token, because a maintenance step never reads
memory, so its credit neither waits for a token nor reserves one. A maintenance operation
charged to a partition with a zero TOKENS rate or a balance below one token therefore still
ends. The retries of cores and of the io bridge wait for a token whatever the request, because
the resend that uses the credit may be a miss, so with TOKENS 0 even a retried io write of a
whole line waits until software raises TOKENS. The resend that uses the CREDIT is charged to
the reserved partition and is always admitted. A reservation that the
resend does not need, for example because it hits, is released. A credited request that meets a
line under a transaction keeps its MSHR and token reservation while it waits in the wait pool,
and it is replayed as a credited request, so it is never answered RETRY.

A retry gate keeps new requests from overtaking retries that wait for a credit. The gate of a
partition in a bank closes when the partition has had retries pending in that bank and no credit
there for 32 cycles in a row, and opens with its next credit there. While it is closed, the bank
gives no MSHR, wait entry or token to that partition's new requests without a credit, and
answers them RETRY. A new request also gets no wait entry while the credit arbiter is held only by a full
wait pool.

Way masks and victims
~~~~~~~~~~~~~~~~~~~~~

A miss allocates only in the ways allowed by PART_WAYS of its partition, and every partition hits
in every way. The victim is chosen among the allowed ways of the set that no MSHR has pinned. A
way is pinned while a transaction works on its line or while its old line is being evicted. The
lowest such way that holds no valid line is taken first, and otherwise tree PLRU restricted to
those ways chooses. The PLRU order itself is not part of this interface. When every allowed way
of the set is pinned, the miss waits for the lowest-numbered MSHR that pins a way of the set and
is then replayed as a new request. With no wait entry free it is answered RETRY.

From the moment a pinned miss waits for an MSHR until it is replayed, that MSHR is not taken
over and takes no new waiters on its line. A request that meets the MSHR's line lock in this
time, and a waiter of the line that would need a transaction of its own, wait behind the pinned
miss instead and are replayed after it as new requests. The wait of a pinned miss is therefore
bounded by the rest of the MSHR's current transaction, the answers to its victim snoops, and one
replay of each waiter that was queued on its line before the miss. Each of these waiters belongs
to a different requester, because a requester has at most one transaction per line.

Memory bandwidth
~~~~~~~~~~~~~~~~

Each partition has a token bucket for the whole block, set by PART_BW[p]. One token is one line
of memory traffic. The bucket gains TOKENS / 256 tokens per cycle, accumulated with the
fraction kept, and holds at most BURST tokens. A miss is admitted only while its partition has
at least one token, and takes one token at admission, so a throttled partition holds no MSHR.
A victim write-back takes a token from the partition whose miss evicted it and a maintenance
write-back from the partition of the line. The token is charged in the cycle in which the
write-back is queued for sending with dirty data. Write-backs never wait, so the balance can fall
below zero, down to minus BURST, where it stops.

Isolation
~~~~~~~~~

A line is evicted only by a miss that allocates into its way or by a maintenance operation.
With PART_WAYS masks that do not overlap, no partition evicts a line of another, and a
partition's minimum MSHRs are available to it whatever the other partitions do.

Maintenance operations
----------------------

Software starts a maintenance operation by writing CMO_CTRL, after setting CMO_ADDR_LO and
CMO_ADDR_HI where the operation needs them. The operation is CLEAN, INV or CLEAN_INV, applied
by address to one line, by set and way to one way of one bank, or to every way of every set in
both banks (ALL).

.. list-table:: Maintenance operations on one line
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Effect
   * - CLEAN
     - An exclusive owner is snooped with SnpShared. If the line is dirty in the L2 or the owner
       returned modified data, the line is written to memory. The line stays valid and clean in
       the L2, and the cores keep their copies in S or I as they answered. A core that answered
       S stays present, and the modified data is also written into the L2.
   * - INV
     - Every present core is snooped with SnpInv and the line is invalidated in the L2. Dirty
       data, in the L2 or returned by a core, is discarded, so a later read returns memory's copy.
   * - CLEAN_INV
     - Every present core is snooped with SnpInv, dirty data is written to memory and the line
       is invalidated in the L2.

A step on an invalid way or on a line that the L2 does not hold does nothing. A line that is
being filled is not yet held, and a line whose eviction has started is no longer held. The
sequencer walks the lines through the pipes and uses at most one pipe slot in eight in each
bank, so an ALL operation takes at least ``8 * sets * ways`` cycles. The limit counts the
steps that the sequencer sends. The replay of a step that waited on a line and the passes of
a step's own transaction (snoop completion and the read into the write-back buffer) go with
the bank's other MSHR passes. The steps of an ALL operation walk the ways of set 0 first, in
both banks at once. A step meets other requests as any transaction does, and the order between
a step and a core or io request on one line is free. An ALL operation acts on each line as the
line is at the time of its own step, so a line brought in after its step stays.

A step that must snoop or write back takes an MSHR of the partition named in CMO_CTRL, under
that partition's quota, and needs no memory token. A step refused for an MSHR, a quota or a
full wait pool is answered RETRY inside the block and resent after its retry credit, as a core
request is. Such refusals count in PART_RETRY of the partition named in CMO_CTRL. Each
maintenance write-back takes a token from the partition that allocated the line.

.. list-table:: Commands
   :header-rows: 1
   :widths: 30 70

   * - Command written to CMO_CTRL
     - Outcome
   * - OP or BY value 3
     - Refused with PSLVERR. Nothing changes.
   * - Accepted command
     - BUSY is set and DONE is cleared. The operation starts at once, or when the invalidation
       walk ends if it has not yet ended.
   * - Command while BUSY
     - Ignored, and CMO_CTRL keeps its value. ERROR is set, and the operation in progress
       continues.
   * - Set or way out of range
     - BY SET_WAY with a set at or above ``sets``, a way at or above ``ways`` or a bank at or
       above ``banks``, or BY ADDR with a line address that has bits set from ``pa_bits - 6``
       upwards. CMO_CTRL takes the written value. The command does nothing, BUSY is not set,
       and DONE and ERROR are set together.

CMO_STATUS shows BUSY from the write of CMO_CTRL until every step has finished and every
write-back it caused has its B response, and then DONE. The block ends an operation when every
step is answered and no MSHR works for it, and then waits for the B response of every write-back
that is pending in either bank at that moment. A step finds a line whose eviction has started
invalid and does nothing to it. When such a line is dirty or exclusive and still waits for a
write-back buffer as the operation ends, the block waits until that write-back is pending and
then for its B response as well. This covers all write-backs of the operation and may include
write-backs of core traffic that were pending at the same time. DONE and ERROR stay set until
they are written with 1 or, for DONE, until the next command is accepted.

ERROR is set by a command written while BUSY, by a set or way out of range, and by a
maintenance write-back answered SLVERR or DECERR while BUSY. A maintenance write-back is one
that a step caused, from the L2 or from a core's dirty data. A write-back of core traffic that
fails while BUSY leaves ERROR clear, even when the operation waits for it, and is reported as
WB_RESP only. Each event that sets ERROR also reports error type CMO in the error status, with the
line address held in CMO_ADDR_LO and CMO_ADDR_HI as ERR_ADDR. A maintenance write-back error is
also reported as WB_RESP, and the error status keeps whichever of the two it saw first.

Requests that meet
------------------

Two requests can meet on one line or on one resource. The tables give the outcome of every
such meeting, or say that the order is free. Where an outcome depends on pipe order, the earlier
operation in a bank's pipe is the one that passed its stage S3 first, and two operations on one
set are never in the pipe together.

.. list-table:: Meetings on one line
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Read-class requests of two cores for one line
     - The bank serves them one at a time in the order in which it takes them, which is free
       within the arbitration rules. The second sees the record as the first left it.
   * - Read-class request for a line under a transaction
     - The request joins the transaction's wait list if a wait entry is free, otherwise it is
       answered RETRY. Waiters are served in arrival order after the transaction's grant, each
       seeing the record as its predecessor left it. A waiter that needs a transaction of its
       own takes over the MSHR after the admission check of a new allocation, and is answered
       RETRY if it fails. While a pinned miss waits for the MSHR, new requests and waiters that
       need a transaction wait behind that miss instead (see Way masks and victims).
   * - Read-class request for a line being evicted as a victim
     - The request waits as above and is replayed when every victim snoop is answered and the
       victim data is safe. It then misses, and its memory read is issued after the victim's
       write-back has its B response.
   * - Two CleanUniques for one line held in S by both cores
     - The first taken gets GRANT_E_DATALESS after SnpInv to the other core. The second is
       replayed with its requester no longer present, so it is served as a ReadUnique. The
       winner is snooped with SnpInv and the loser gets GRANT_E with data.
   * - WriteBack or Evict from core ``c`` for a line whose transaction has a snoop to ``c`` not
       yet answered
     - The write is parked at the head of ``c``'s write queue for that bank. It is offered
       again each time the bank takes a snoop response from ``c``, and is processed once no
       such snoop is pending. Later writes of ``c`` to that bank wait behind it. Reads of ``c``
       do not.
   * - WriteBack or Evict for a line under a transaction, with no snoop to the writer pending
     - Processed at once against the record, with the outcome of the table in section Request
       outcomes.
   * - Snoop to a core whose WriteBack of the line is in flight
     - The core answers from its write-back buffer with the data and final state I. The
       WriteBack then completes as stale, unless it was processed first as a write of the
       exclusive owner, in which case both carry the same data.
   * - Snoop to a core with an unacknowledged grant of the line
     - The snoop is held until the ACK is taken. It is sent no earlier than the cycle after.
   * - Snoop to a core whose own request for the line is outstanding
     - The core answers from the line's current state. Its request is served after the
       snooping transaction.
   * - Fill of a line while the back-invalidation of its victim is pending
     - The fill is installed and granted. The MSHR stays busy until the victim's snoops are all
       answered. Waiters on the new line that need no transaction are served, and one that
       needs a transaction waits for the victim to finish.
   * - Read of a line whose write-back to memory is pending
     - The AR is issued only after the write-back's B response.
   * - Two write-backs of one line
     - The second AW is issued only after the first write's B response.
   * - Fill answered SLVERR or DECERR while requests wait on the line
     - The line is installed with every word poisoned and granted with the poison. Every waiter
       is replayed and sees the poisoned data. The line stays poisoned until its words are
       overwritten whole.
   * - Scrub of a way and a write to that way
     - A write before the scrub cancels the scrub. A scrub of a way that is no longer valid
       writes nothing.
   * - Shrinking PART_WAYS while lines are resident
     - Nothing is evicted. The lines still hit. New allocations follow the new mask.
   * - PORT_PART changed while retries are pending
     - The resends carry the partitions of their CREDITs and are charged to them.
   * - Maintenance step and core or io request on one line
     - The first in pipe order holds the line and the other waits for it. The order is free. A
       step that meets a partial io write waits until the merged line is in the L2, so it acts
       on the line either without the written bytes or with all of them.
   * - io request and core request on one line (io build)
     - They meet as two core requests do. The io bridge keeps at most one request per line in
       the pipe.

.. list-table:: Meetings on one resource
   :header-rows: 1
   :widths: 24 76

   * - Resource
     - Outcome
   * - Bank pipe slot
     - MSHR passes (fills, snoop completions, grants, victim reads and replays), then
       maintenance steps (at most one slot in eight), then scrubs, then core requests by the
       arbitration rules.
   * - MSHR
     - The last free MSHR goes to the earlier operation in pipe order, and the later one is
       answered RETRY. Which free MSHR is taken is not specified.
   * - Wait entry
     - The last free wait entry goes to the earlier operation in pipe order, and the later one
       is answered RETRY.
   * - Write-back buffer
     - MSHRs that need a buffer wait for one without holding the pipe. The order among them is
       free. A miss's memory read waits until its victim's L2 data is in the buffer.
   * - Token
     - Within a bank the earlier miss in pipe order takes the last token and a later one is
       answered RETRY. When misses of one partition in both banks want a token in the same cycle
       and only one is left, the bank with priority takes it and the other bank's miss is
       answered RETRY. The banks take turns at priority, one cycle each.
   * - Retry credit
     - Round-robin over partitions, then round-robin over the requesters of the partition.
   * - Grant entry and response slot
     - A bank's own operations reserve them before core requests. A read-class request waits
       in its queue until its core has both in that bank. Which entry a grant uses is not
       specified.
   * - Data RAM slot
     - A bank starts at most one data RAM access per cycle, so they never conflict.
   * - RSP and SNP output of a core
     - The two banks alternate, a whole message at a time.
   * - SNPRSP and ACK input of a bank
     - One per cycle per bank, round-robin over cores. A bank never refuses one.
   * - Pending-write entry
     - A write-back buffer is granted only with a free pending-write entry, so a full table
       delays write-backs and the misses behind them.
   * - Failed-write entry
     - With the table full, a new failure sets the overflow error and is not recorded.
   * - Scrub queue entry
     - With the queue full, the scrub is dropped and counted in SCRUB_DROP_COUNT.
   * - AXI ID
     - One read per ARID is outstanding. An AWID may be reused before its B, and B responses of
       one AWID come in AW order.

Performance targets
-------------------

.. list-table:: Targets
   :header-rows: 1
   :widths: 22 22 56

   * - Quantity
     - Target
     - Conditions
   * - Unloaded hit latency
     - 12 cycles or fewer
     - Cycles from the REQ flit to the first RSP beat, counted as the difference of their cycle
       numbers, for a hit that needs no snoop, with no other traffic and an RSP credit held
   * - Loaded hit latency
     - 20 cycles or fewer at the 99th percentile
     - Core 0 in partition 0 with ways 0 to 3, 4 minimum MSHRs per bank and 25% of the memory
       tokens, while cores 1 to 3 in partitions 1 to 3 share ways 4 to 15 and stream misses
       over a 4 MiB footprint
   * - Isolation
     - No line of partition 0 evicted by another partition, and partition 0's miss count equal
       to its solo run
     - The loaded hit latency test
   * - Fairness
     - Each partition's memory lines over 100,000 cycles within 5% of its share, or 3% with
       equal weights
     - Token rates in the ratio 4:2:1:1, every core missing
   * - Throughput
     - 0.9 lines per cycle or more in aggregate
     - Random hits from all four cores

Memory master
-------------

The memory master reads a line for each miss and writes a line for each dirty eviction and each
maintenance write-back. Every burst is one whole line.

Read IDs name the bank and the MSHR, so at most one read per ARID is outstanding and at most
``mshrs`` reads per bank. Write IDs name the bank and the write-back buffer.
A buffer holds its line only until the last W beat, so an AWID can be reused before the B
response of its earlier write, and the memory must return the B responses of one AWID in AW
order, as AXI4 requires. Reads with different IDs may complete in any order.

The memory must not interleave read data. Once it has returned beat 0 of a read, its next R
beat is beat 1 of the same read, so the read-data interleaving depth is one. RLAST must be high
on beat 1. RRESP is given per beat. RRESP and BRESP must be OKAY, SLVERR or DECERR, and EXOKAY
is not expected, since the L2 issues no exclusive access.

W beats follow the order of their AW, and WVALID may rise before, with or after its AWVALID.
WSTRB is all ones. The write data is the newest copy of the line, and a dirty snoop response
from an L1 takes the place of the L2's copy. The data of a poisoned word is undefined on W,
and such a write enters the failed-write table (section Errors and poison).

Reads are issued in the order in which the memory master accepted them from the banks, bank 0
first when both banks' reads were accepted in the same cycle. Write-backs are issued from the
oldest buffer that is ready to send, across both banks. Buffers of the same age go in order of
``bank * wbufs + index``, the lower first.

Each bank has a pending-write table of ``2 * wbufs`` entries. A line enters it in the cycle
after a write-back buffer is granted for it and leaves it one cycle after the B handshake of its
write, or in the cycle in which the buffer is reported done without dirty data. While a line is
in the table, the L2 issues no read of it. A later write of the line waits until every older
write of that line has left the table, so at most one write of a line is in flight. Because a
fill is installed before its line can be evicted, the memory never has a read and a write of one
line outstanding together.

RREADY and BREADY are high in every cycle from the first clock edge after reset, so the L2
never stalls R or B.

io slave
--------

This section describes the io build (``io_enable`` = 1). In the cpu build the slave holds
AWREADY, WREADY and ARREADY low and never raises BVALID or RVALID.

The slave takes AXI4 bursts of 128-bit beats with INCR or WRAP bursts and beat sizes up to 16
bytes, and splits each into requests of whole lines. It keeps at most one request per line in
the L2 at a time, so the rules for the L1 hold for it as well. Its requests belong to
PORT_PART[4] and are arbitrated with weight PORT_WEIGHT[4]. It handles its own RETRY and
CREDIT, which are not visible on the AXI port. Exclusive accesses (AWLOCK or ARLOCK high) are
completed as normal accesses with OKAY.

.. list-table:: io accesses
   :header-rows: 1
   :widths: 22 78

   * - Access
     - Outcome
   * - Read
     - An exclusive owner is snooped with SnpShared. Its dirty data is written into the L2 with
       dirty set and returned. A miss is filled and allocated in the io partition. The bridge
       holds no presence bit.
   * - Write of a whole line
     - Every present core is snooped with SnpInv, and the line is installed dirty without a fill.
   * - Partial write of a line
     - One transaction recalls the line with SnpInv (or fills it on a miss), merges the written
       bytes by strobe and writes the merged line into the L2. It keeps the line locked from the
       recall until the merged data is in the L2, so no core can take the line in between.

An io request meets locks, pinned sets and admission as a core request does. An io write that
meets a line under a transaction, a line being evicted or a set whose allowed ways are all pinned
waits in the bank like a core request, and is answered RETRY only when no wait entry is free.
The slave keeps the write's data, and the bank reads it again when it replays the write. The
write is replayed in arrival order with the other waiters of its line, and one that needs a
transaction takes the MSHR over or waits behind a pinned miss under the rules of section Way
masks and victims, so its wait has the same bound as a core request's. A credited resend of an
io write, as of any request, is never answered RETRY.

Read data and write responses are returned in order per ID, and responses with different IDs may
come in any order. Two writes with the same ID to one line take effect in AW order, as the AXI
ordering model requires for normal memory. Writes with the same ID to different lines may take
effect in any order, so a master that needs them ordered waits for the first B. R beats of
different bursts are not interleaved. A read beat returns SLVERR when a byte that it transfers lies
in a poisoned word, and OKAY otherwise. The bytes of a poisoned word carry no meaning, and the
other bytes of the beat carry their values. A B response is sent when every line of the burst is in
the L2, and it is OKAY. A write into a poisoned word leaves it poisoned unless the burst writes all
eight of its bytes. A beat size above 16 bytes is taken as 16 bytes, a FIXED burst is taken as
INCR, and a beat whose strobes are all low writes nothing.

An io write takes effect in each line that it writes at one point between its AW handshake and
its B response. An io read returns for each line the value that the line held at one point
between its AR handshake and the R beat that carries the last of its bytes in that line. A WRAP
burst that starts inside a line and covers more than one line comes back to that line in its
last beats. Both parts in that line are one request with one point, so a write that covers the
line in its two parts is a write of the whole line. While the slave accepts the beats of such a
WRAP write, it splits no such WRAP read, and while it splits such a read, it takes no beat of
such a write, so the two cannot wait for each other. Between an io access and a core access to
one line, the order is free within these bounds.

APB
---

The register file is an APB slave with the signals of the table above and no PSTRB or PPROT.
A transfer has a setup phase with PSEL high and PENABLE low, then an access phase with both
high. A write takes effect at the end of its access phase, and read data is valid in the cycle
with PREADY high that ends the access phase. A read returns the register as it was in the first
cycle of its access phase. Wait states, error responses and the offsets are given with the
register map.

.. include:: registers.rst

Errors and poison
-----------------

Data integrity
~~~~~~~~~~~~~~

Each 64-bit data word in the data RAM carries an 8-bit SECDED code. A single-bit error is corrected
in the data returned, counted in ECC_CORR_COUNT and repaired by rewriting the line, unless a write
to the way comes first or the scrub queue is full. A double-bit error, or any other error that the
code cannot correct, poisons the word in the data returned, sets the error type ECC_UNCORR and is
not repaired, so every read of the word reports it again. The tags and the directory carry no code.

Poison marks a 64-bit word whose value is lost. It travels with the data on RSP, WriteBack,
SNPRSP, the io slave and within the block. A poisoned word is stored with check bits 0 to 6 of
its code inverted, so its syndrome is 8'h7f. It stays poisoned until the whole word is written
with data that is not poisoned, and a byte write into it leaves it poisoned. The pattern has odd
weight and is neither a data column nor a single check bit. A single-bit error in a poisoned word
therefore gives an even, nonzero syndrome and reads as an uncorrectable error, so the word is
returned poisoned and ECC_UNCORR is reported. No double-bit error reads as poison.

Error injection
~~~~~~~~~~~~~~~

Software tests the code, the counters and the error reporting by writing ECC_INJECT. With ARM
set, the next write into the data RAM of the bank that BANK selects stores one word of the line
with one or two bits inverted, and ARM clears in the cycle after that write. Any data RAM write
of the bank takes the flip, whether it comes from a fill, a WriteBack, an io write, a snoop's
dirty data or a scrub. Software that wants the flip in a given line keeps the bank idle and then
causes a write of that line, for example a miss on it.

.. list-table:: Injected flips
   :header-rows: 1
   :widths: 16 16 68

   * - CHECK
     - TWO_BITS
     - Stored word
   * - 0
     - 0
     - Data bit BIT inverted. A read corrects it and counts it in ECC_CORR_COUNT, and the line
       is scrubbed.
   * - 0
     - 1
     - Data bits BIT and BIT + 1 modulo 64 inverted. A read returns the word poisoned and
       reports ECC_UNCORR with the line's address.
   * - 1
     - 0
     - Check bit BIT[2:0] inverted. A read corrects it as a single-bit error.
   * - 1
     - 1
     - Check bits BIT[2:0] and BIT[2:0] + 1 modulo 8 inverted. A read reports it as a double-bit
       error.

The flip is applied to the code that is stored, after encoding, so a poisoned word with one
injected flip reads as an uncorrectable error. A write to ECC_INJECT in the cycle in which the
flip is written takes effect, and the flip that was written does not clear the new ARM. BANK
selects bank 1 only in builds with two banks.

Memory errors
~~~~~~~~~~~~~

A fill with SLVERR or DECERR on either beat installs the line with all eight words poisoned and
grants it with poison. The error is reported once per burst, with the type of its first failing
beat. A write-back answered SLVERR or
DECERR, or carrying a poisoned word, puts the line into the failed-write table of its bank,
because memory may now hold stale data for it. A write-back that has both a response error and a
poisoned word reports WB_RESP.

.. list-table:: Failed-write table
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Effect
   * - A line enters
     - B response SLVERR or DECERR, or a write of poisoned data, for a line not in the table.
       Error type WB_RESP or WB_POISON is reported.
   * - A line in the table is filled
     - The line is installed with every word poisoned, though memory answered OKAY. No error is
       reported again.
   * - A line leaves
     - A later write-back of the line is answered OKAY with no poisoned word, or software writes
       FAILED_WR_CLEAR, which empties the tables of both banks. A line that enters in the cycle
       of the FAILED_WR_CLEAR write stays in the table.
   * - The table is full
     - The failure reports its own error type (WB_RESP or WB_POISON) and FAILED_WR_OVF as well.
       The line is not recorded, so a later read of it returns memory data without poison.

Each bank's table has ``failed_wr_entries`` entries.

Error status
~~~~~~~~~~~~

ERR_STATUS holds the type of the first error since it was last cleared, and a sticky bit per
error type. ERR_ADDR_LO and ERR_ADDR_HI hold the address of the first error's line. ``irq_o``
is high while IRQ_ENABLE is set and a sticky bit is set.

.. list-table:: Error events
   :header-rows: 1
   :widths: 22 40 38

   * - Type
     - Event
     - Data outcome
   * - ECC_UNCORR
     - Double-bit error on a data RAM read
     - Word poisoned where it is delivered, also in a victim's write-back
   * - FILL_SLVERR
     - Fill answered SLVERR
     - Line installed poisoned
   * - FILL_DECERR
     - Fill answered DECERR
     - Line installed poisoned
   * - WB_RESP
     - Write-back answered SLVERR or DECERR
     - Line enters the failed-write table
   * - WB_POISON
     - Write-back carrying a poisoned word
     - Line enters the failed-write table
   * - FAILED_WR_OVF
     - Failure with the failed-write table full
     - Line not recorded
   * - CMO
     - Maintenance command refused or write-back error during it
     - See section Maintenance operations

Reset
-----

``rst_ni`` resets every control flop of the block at once. The block has one clock domain, so
there is no partial reset. A reset drops every transaction in flight, together with the
directory, so the L1s, the memory and the io master must be reset with the L2. A reset of the
L2 alone would leave L1 copies that no directory entry tracks, and memory responses with no
request.

After reset each bank walks its sets and writes every way invalid, one set per cycle, so the
walk takes ``sets`` cycles, starting in the first cycle after reset. STATUS.INIT_DONE is set
when both banks have finished. The data RAM is not cleared, because no way is read before it has
been written.

No port accepts a transfer while the logic behind it is in reset. While ``rst_ni`` is low every
valid, ready and credit output of the block is low, APB PREADY included, ``irq_o`` is low, and
every input is ignored. The outputs go low as soon as ``rst_ni`` falls.

.. list-table:: First transfers after reset
   :header-rows: 1
   :widths: 20 80

   * - Port
     - First transfer accepted
   * - Core links
     - The L2 returns its initial credits after the walk, as section Credits says. A core can
       send its first request in the cycle after it receives a credit. RSP and SNP credit
       pulses from the L1 are counted from the first cycle after reset.
   * - Memory master
     - Requests start with the first miss. RREADY and BREADY rise at the first clock edge after
       reset, although no response can be due.
   * - io slave
     - AWREADY, WREADY and ARREADY stay low until the walk has ended.
   * - APB
     - The first cycle after reset. Registers written during the walk take effect at once.
