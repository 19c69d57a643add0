==========================
Julier-VPU Interface
==========================

1 Ports
=======

``jv_array`` is the top level of the block. Its mesh size is set by the
parameters ``MESH_COLS`` and ``MESH_ROWS`` (4 and 4 in the full build, 2 and 2
in the 2x2 build), and ``N_TILES`` is their product. Every port is listed in
the table below.

Every input is sampled on the rising edge of ``clk``. Every output is driven
directly from a flip-flop, so there is no combinational path from an input to
an output. Reset values apply from the first rising edge after ``rst_ni`` falls
(section 9.1).

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function and reset value
   * - ``clk``
     - in
     - 1
     - 400 MHz clock, the only clock of the block
   * - ``rst_ni``
     - in
     - 1
     - Array reset, active low, synchronized inside the block
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - AXI4 write address handshake. ``awvalid`` resets low
   * - ``m_axi_awid``
     - out
     - 4
     - Write ID (section 2.2)
   * - ``m_axi_awaddr``
     - out
     - 40
     - Byte address, aligned to 32 bytes
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - Always ``3'b101`` (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always ``2'b01`` (INCR)
   * - ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 3
     - Always ``4'b0011`` and ``3'b000``
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake. ``wvalid`` resets low
   * - ``m_axi_wdata``, ``m_axi_wstrb``
     - out
     - 256, 32
     - Write data and byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake. ``bready`` is low in reset and high otherwise
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - Write response ID and status
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake. ``arvalid`` resets low
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``
     - out
     - 4, 40, 8
     - Read ID, address and length, as for writes
   * - ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 3, 2
     - Always ``3'b101`` and ``2'b01``
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - Always ``4'b0011`` and ``3'b000``
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - Read data handshake. ``rready`` is low in reset and high otherwise
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 256, 2, 1
     - Read data beat
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - AXI4-Lite write address handshake. ``awready`` is low in reset
   * - ``s_axil_awaddr``, ``s_axil_awprot``
     - in
     - 16, 3
     - Register byte address (section 3). ``awprot`` is ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake. ``wready`` is low in reset
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake. ``bvalid`` resets low
   * - ``s_axil_bresp``
     - out
     - 2
     - ``OKAY`` or ``SLVERR``
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake. ``arready`` is low in reset
   * - ``s_axil_araddr``, ``s_axil_arprot``
     - in
     - 16, 3
     - Register byte address. ``arprot`` is ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake. ``rvalid`` resets low
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - Read data and status (``OKAY`` or ``SLVERR``)
   * - ``tile_pwr_req_o``
     - out
     - ``N_TILES``
     - Level request to remove power from tile t. Resets low
   * - ``tile_pwr_ack_i``
     - in
     - ``N_TILES``
     - Level acknowledge from the power switch, follows the request.
       Synchronous to ``clk``. An acknowledge from an unclocked switch must
       be synchronized before the port
   * - ``irq_o``
     - out
     - 1
     - Host interrupt, level, active high. Resets low

2 AXI4 Manager
==============

2.1 Transfers
-------------

The system port is the only AXI4 manager of the block. It uses INCR bursts of
32-byte beats (``awsize`` and ``arsize`` are ``3'b101``) at 32-byte aligned
addresses. A burst never crosses a 4 KiB boundary. The transfers issued for
each kind of traffic are given in the table below.

.. list-table:: AXI4 transfers by source
   :header-rows: 1
   :widths: 34 22 44

   * - Source
     - Length
     - Address and strobes
   * - Tile read of 1 to 32 bytes
     - ``arlen`` 0
     - Address aligned down to 32 bytes
   * - Tile read of 64 bytes
     - ``arlen`` 1
     - Address aligned to 64 bytes
   * - Tile write of 1 to 32 bytes
     - ``awlen`` 0
     - ``wstrb`` from the request's byte mask
   * - Tile write of 64 bytes
     - ``awlen`` 1
     - ``wstrb`` from the byte mask. A beat may have all strobes low
   * - DMA channel
     - ``awlen``, ``arlen`` up to 15
     - Whole 64-byte words, all strobes high

The W beats of a burst are sent in the order of their AW transfers and never
before the AW transfer of the same burst is presented. Write bursts are not
interleaved.

2.2 IDs and outstanding transactions
------------------------------------

Tile traffic uses IDs 0 to 11 and DMA channel c uses ID ``12 + c``. The
subordinate may return the responses of different IDs in any order and must
return those of one ID in issue order. The system port holds at most 16
transactions outstanding, reads and writes together, and uses one ID for
several outstanding transactions only where their order does not matter to it.

2.3 Same-address order
----------------------

Two transactions overlap when they touch a common 64-byte aligned word. A read
is not issued while an older overlapping write has not received its B
response. A write is not issued while an older overlapping read has not
received its last R beat, or an older overlapping write its B response. Order
between transactions that do not overlap is free.

Older means accepted earlier by the system port. A tile request is accepted
when it is issued toward AXI. A DMA transfer is accepted as a whole in its
first running cycle, and from then on it claims every DRAM word it has not
yet issued. A tile read waits while a transfer toward DRAM claims its word,
and a tile write waits while any transfer claims it. Two DMA transfers
overlap when they share a DRAM word and at least one moves to DRAM, or share
a shared-memory word of the same partition and at least one moves to shared
memory. A transfer issues nothing until every overlapping transfer accepted
before it has ended, so overlapping transfers run one after the other.
Transfers accepted in the same cycle are ordered by channel number.

Tile requests to one 64-byte word are accepted in the order in which they
arrived at the system port, whatever their source and type. A tile read or
write that must wait for an older transaction or a DMA claim, or that arrives
while an earlier request to its word is waiting, is set aside in one of four
wait entries. Later tile requests to other words are accepted past it, so
the DRAM traffic of one partition does not stall behind a DMA transfer or
tile traffic of another. A wait stops the request input only when all
four wait entries are in use and the next request must wait as well. The
input also stops while the port has no room for the next request, which
happens when eight tile reads or eight tile writes are in progress or 16
transactions are outstanding.

2.4 Responses and errors
------------------------

``rready`` and ``bready`` are high in every cycle outside reset. An AXI read is
issued only when buffer space for its whole burst is reserved, so R and B are
never back-pressured.

An ``SLVERR`` or ``DECERR`` response is reported to the source of the request
with the error status. A tile read whose burst carries an error on any beat
gets one error response and no data. What the tile does with it is given in
section 5.3. A DMA transfer that receives an error stops its channel with an
error status. ``EXOKAY`` is treated as ``OKAY``.

3 Register Map
==============

3.1 Access rules
----------------

The AXI4-Lite subordinate has 32-bit registers at word-aligned byte offsets.
``awaddr[1:0]`` and ``araddr[1:0]`` are ignored. A byte whose strobe is low is
not written, and a write-one action or write-one-to-clear bit acts only when
its byte strobe is high. Bits that a register's table does not name read as
zero and ignore writes. An access to an unmapped offset, or to a range that is
not built yet, answers ``SLVERR``, returns zero on a read and has no effect.

The AW, W and AR channels are independent. Each has a holding register of one
transfer, and its ready is high in every cycle outside reset in which that
register is empty, so a read and a write can be taken in the same cycle. A
write is complete once both its AW and W transfers have been received, in
either order, and a read once its AR transfer has been received.

The subordinate executes one access at a time. When a complete read and a
complete write wait together, they are executed in turn, and the first is the
one whose channel was not executed last (the write after reset). The order of
a read and a write that are presented together is therefore free. A read that
must return the value of a write is issued after the write's B response.

Every access is answered within 16 cycles after the cycle of the transfer
that completes it, provided that the manager has taken the previous response
on the same channel. A channel holds at most two accesses, one waiting and
one in execution or answered.

3.2 Registers
-------------

The registers and their reset values are listed below. Access types are RO
(read only, writes answer ``OKAY`` and are ignored), RW (read and write), W1C
(write one to clear) and W1A (write one to act, reads as zero).

.. list-table:: AXI4-Lite register map
   :header-rows: 1
   :widths: 22 16 8 18 36

   * - Register
     - Offset
     - Access
     - Reset
     - Content
   * - ``ID``
     - 0x0000
     - RO
     - 0x4A56_0100
     - Identification
   * - ``CONFIG``
     - 0x0004
     - RO
     - 0x4844 (4x4), 0x4422 (2x2)
     - Build configuration
   * - ``IRQ_STATUS``
     - 0x0010
     - W1C
     - 0x0000_0000
     - Interrupt causes
   * - ``IRQ_ENABLE``
     - 0x0014
     - RW
     - 0x0000_0000
     - Interrupt enables, same bit layout as ``IRQ_STATUS``
   * - ``TILE_START_LO`` (tile t)
     - 0x1000 + 32t
     - RW
     - 0x0000_0000
     - Start address bits 31:0
   * - ``TILE_START_HI`` (tile t)
     - 0x1004 + 32t
     - RW
     - 0x0000_0000
     - Start address bits 63:32
   * - ``TILE_CTRL`` (tile t)
     - 0x1008 + 32t
     - W1A
     - 0x0000_0000
     - Tile actions
   * - ``TILE_STATUS`` (tile t)
     - 0x100C + 32t
     - RO
     - 0x0000_0003
     - Tile state
   * - Partition registers
     - 0x2000 to 0x2FFF
     - see text
     - see text
     - Specified in "Partitioning and live reconfiguration"
   * - DMA channels
     - 0x3000 to 0x3FFF
     - see text
     - see text
     - Section 3.4
   * - Host mailbox access
     - 0x4000 to 0x4FFF
     - see text
     - see text
     - Section 3.3

Offsets 0x1010 to 0x101C of each tile block, tile blocks at or above
``N_TILES`` and every offset not listed are unmapped. The fields of
``CONFIG`` are given in the table below.

.. list-table:: CONFIG fields
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Value
   * - 3:0
     - ``COLS``
     - ``MESH_COLS``
   * - 7:4
     - ``ROWS``
     - ``MESH_ROWS``
   * - 11:8
     - ``PARTITIONS``
     - 8 at 4x4, 4 at 2x2
   * - 15:12
     - ``DMA_CHANNELS``
     - 4
   * - 31:16
     - reserved
     - 0

The interrupt causes are listed below. ``irq_o`` is high while any bit of
``IRQ_STATUS`` and the same bit of ``IRQ_ENABLE`` are both set. It follows a
register change by one cycle.

.. list-table:: IRQ_STATUS and IRQ_ENABLE bits
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set when
   * - 0
     - ``PART_DONE``
     - A commit sequence completes with result ``OK``
   * - 1
     - ``PART_ERR``
     - A commit ends with any other result: rejected, written while busy,
       aborted by the host, a drain timeout or a power acknowledge timeout
   * - 2
     - ``DMA``
     - A DMA channel completes or stops on an error (section 3.4)
   * - 3
     - ``MBOX``
     - A tile rings the host doorbell (section 3.3)

When an event sets a bit in the same cycle as a write clears it, the bit stays
set. The tile actions are listed below. At most one action bit may be written
as one. A write with more than one action bit set answers ``SLVERR`` and does
nothing.

.. list-table:: TILE_CTRL actions
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Name
     - Action
   * - 0
     - ``START``
     - Load ``TILE_START_HI:LO`` into the PC and run. Only a halted tile can be
       started. On a running tile the write answers ``SLVERR`` and does nothing
   * - 1
     - ``HALT``
     - Stop the core at the next instruction boundary. No effect on a halted tile
   * - 2
     - ``RESUME``
     - Continue a halted tile at the PC where it stopped. No effect on a running
       tile or on a tile that has not been started since its last reset

A ``TILE_CTRL`` write to a tile that is in reset, clock-gated or power-gated,
or that is affected by a running commit sequence, answers ``SLVERR`` and does
nothing. A halted tile lets its outstanding accesses and dispatched vector
instructions finish. The tile state is given below.

.. list-table:: TILE_STATUS fields
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``HALTED``
     - The core is stopped at an instruction boundary
   * - 1
     - ``QUIESCED``
     - Halted, vector unit idle, no request outstanding and every NI buffer empty
   * - 2
     - ``RESET``
     - The tile domain is held in reset
   * - 5:4
     - ``PWR``
     - 0 on, 1 clock-gated, 2 power-gated
   * - 31:6, 3
     - reserved
     - 0

A tile in reset, clock-gated or power-gated reads with ``HALTED`` and
``QUIESCED`` set. After the array reset or a tile reset, ``HALTED`` reads as set
from the first cycle after the reset ends until the tile is started.

3.3 Host mailbox access
-----------------------

The host reaches every mailbox of the synchronization unit (section 4.4)
through the registers below, and it never waits on them. Mailbox ``i`` is
mailbox ``i mod 4`` of partition ``i / 4``, for ``i`` below
``4 * N_PARTITIONS`` (32 at 4x4, 16 at 2x2). Mailboxes of a partition whose
entry is not valid can be used as well. A 64-bit word is sent by writing its
high half to ``MBOX_TX_HI`` and then its low half to ``MBOX_DATA``. A word is
received by reading ``MBOX_DATA``, which returns the low half and loads the
high half into ``MBOX_RX_HI``.

.. list-table:: Host mailbox registers
   :header-rows: 1
   :widths: 22 16 8 12 42

   * - Register
     - Offset
     - Access
     - Reset
     - Content
   * - ``MBOX_TX_HI``
     - 0x4000
     - RW
     - 0x0000_0000
     - Bits 63:32 of every following host send
   * - ``MBOX_RX_HI``
     - 0x4004
     - RO
     - 0x0000_0000
     - Bits 63:32 of the word taken by the last successful host receive
   * - ``TILE_DOORBELL``
     - 0x4008
     - W1S
     - 0x0000_0000
     - Bit t is the doorbell of tile t. Bits at and above ``N_TILES`` read as
       zero and ignore writes
   * - ``HOST_DOORBELL``
     - 0x400C
     - W1C
     - 0x0000_0000
     - Bit t is set when tile t rings the host. Bits at and above ``N_TILES``
       read as zero
   * - ``MBOX_DATA`` (mailbox i)
     - 0x4100 + 8i
     - RW
     - none
     - Write sends ``MBOX_TX_HI:wdata``. Read receives and returns bits 31:0
   * - ``MBOX_STATUS`` (mailbox i)
     - 0x4104 + 8i
     - RO
     - 0x0000_0001
     - Mailbox state, fields as in section 4.4

W1S (write one to set) bits are set by a one in the written data and cleared
only by their owner. The rules below complete the table.

* A write to ``MBOX_DATA`` of a mailbox that holds eight words answers
  ``SLVERR`` and enqueues nothing. Otherwise the word is enqueued, or handed
  to a tile parked on a receive from that mailbox, and the write answers
  ``OKAY``. Bytes of the low half whose strobe is low are sent as zero.
* A read of ``MBOX_DATA`` of an empty mailbox answers ``SLVERR``, returns zero
  and leaves ``MBOX_RX_HI`` unchanged. Otherwise it takes the oldest word. If
  a tile is parked on a send to the full mailbox, its word is then enqueued.
* Every other offset from 0x4000 to 0x4FFF, and mailboxes at or above
  ``4 * N_PARTITIONS``, are unmapped.
* The tile doorbell is cleared by the tile (section 4.4). A tile doorbell set
  by the host and a clear by the tile in one cycle leave the bit set.
* A doorbell rung by a tile in the same cycle as a host clear of its
  ``HOST_DOORBELL`` bit leaves the bit set. ``IRQ_STATUS.MBOX`` is set by every
  ring, also when the ``HOST_DOORBELL`` bit was already set.

Host mailbox accesses are executed by the synchronization unit in cycles in
which no tile request enters its pipeline. While tile requests reach the unit
in every cycle, a host access therefore waits longer than the 16 cycles of
section 3.1, by at most 34 cycles at 4x4 and 8 cycles at 2x2. The figure
allows 17 cycles (4 at 2x2) for the access itself and as many for a
mailbox access of the other channel that executes before it.

3.4 DMA channels
----------------

The DMA engine has four channels. Each channel is bound to one partition and
moves a block of whole 64-byte words between the DRAM window and the shared
window of that partition, in either direction. Both addresses are window
offsets. A DRAM offset ``o`` is sent to AXI as ``dram_base + o``. A shared
offset is mapped as the network interface maps it: word ``w = o[20:6]`` is
held in bank ``bank_list[w mod n]`` at row ``w / n``, where ``n`` is
``2^bank_log2``. Channel ``c`` uses AXI ID ``12 + c`` and sends its bank
requests from node 0 with the bound partition and the current epoch.

The registers of channel ``c`` are placed at ``0x3000 + 0x40c`` and are listed
below.

.. list-table:: DMA channel registers
   :header-rows: 1
   :widths: 22 16 8 14 40

   * - Register
     - Offset
     - Access
     - Reset
     - Content
   * - ``DMA_CONFIG`` (channel c)
     - 0x3000 + 0x40c
     - RW
     - 0x0000_0000
     - Bound partition and direction
   * - ``DMA_DRAM_OFS`` (channel c)
     - 0x3004 + 0x40c
     - RW
     - 0x0000_0000
     - DRAM window offset. Bits 5:0 read as zero
   * - ``DMA_SHARED_OFS`` (channel c)
     - 0x3008 + 0x40c
     - RW
     - 0x0000_0000
     - Shared window offset. Bits 5:0 and 31:21 read as zero
   * - ``DMA_WORDS`` (channel c)
     - 0x300C + 0x40c
     - RW
     - 0x0000_0000
     - Block length in 64-byte words, bits 15:0. Bits 31:16 read as zero
   * - ``DMA_CTRL`` (channel c)
     - 0x3010 + 0x40c
     - W1A
     - 0x0000_0000
     - Bit 0 ``START``
   * - ``DMA_STATUS`` (channel c)
     - 0x3014 + 0x40c
     - RO
     - 0x0000_0000
     - Channel state
   * - ``DMA_ERR_ADDR`` (channel c)
     - 0x3018 + 0x40c
     - RO
     - 0x0000_0000
     - Window offset of the failing word
   * - ``DMA_IRQ``
     - 0x3100
     - W1C
     - 0x0000_0000
     - Bit c is set when channel c completes or stops on an error

Offsets 0x301C to 0x303C of each channel block, and every other offset from
0x3000 to 0x3FFF, are unmapped. The fields of ``DMA_CONFIG`` and
``DMA_STATUS`` are given in the table below.

.. list-table:: DMA_CONFIG and DMA_STATUS fields
   :header-rows: 1
   :widths: 22 10 18 50

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``DMA_CONFIG``
     - 2:0
     - ``PART``
     - Bound partition, reported as ``dma_part``
   * - ``DMA_CONFIG``
     - 8
     - ``DIR``
     - 0 moves DRAM to shared memory, 1 moves shared memory to DRAM
   * - ``DMA_STATUS``
     - 0
     - ``BUSY``
     - A start has been accepted and the channel has not finished
   * - ``DMA_STATUS``
     - 1
     - ``DONE``
     - The last transfer completed without error
   * - ``DMA_STATUS``
     - 2
     - ``ERR``
     - The last transfer stopped on an error
   * - ``DMA_STATUS``
     - 6:4
     - ``CAUSE``
     - 0 none, 1 bounds, 2 AXI error response, 3 bank error response
   * - ``DMA_STATUS``
     - 8
     - ``HELD``
     - ``dma_hold`` of the channel is asserted

A transfer runs as follows.

* Writing ``START`` as one to an idle channel sets ``BUSY`` and clears
  ``DONE``, ``ERR``, ``CAUSE`` and ``DMA_ERR_ADDR``. A write of ``START`` to a
  busy channel, and a write to ``DMA_CONFIG``, ``DMA_DRAM_OFS``,
  ``DMA_SHARED_OFS`` or ``DMA_WORDS`` of a busy channel, answers ``SLVERR``
  and has no effect.
* Before the first request the block is checked against the bound partition
  entry. The entry must be valid with ``dram_en`` set, ``DMA_DRAM_OFS + 64 *
  DMA_WORDS`` must not exceed ``2^dram_log2`` and ``DMA_SHARED_OFS + 64 *
  DMA_WORDS`` must not exceed ``2^bank_log2 * 128 KiB``. On a violation the
  channel moves nothing and ends with ``ERR``, ``CAUSE`` 1 and
  ``DMA_ERR_ADDR`` zero.
* A block of zero words passes the check and ends with ``DONE`` without a
  request.
* DRAM is accessed in INCR bursts of up to 16 beats (eight words) that never
  cross a 4 KiB boundary. Several bursts of one channel can be outstanding.
  The channels share the AXI port and the request network in round-robin
  order. DMA transactions enter the same-address order of section 2.3.
* Bank writes are 64-byte write packets and bank reads are 64-byte read
  packets. Bank read data has buffer space reserved before its request is
  sent.
* The channel ends with ``DONE`` once every word has been written and
  acknowledged (B response for a move to DRAM, bank write response for a move
  to shared memory).

An ``SLVERR`` or ``DECERR`` response on a DMA burst, or a bank error response,
stops the channel. Writes that would follow are not issued, transactions in
flight are completed, and the channel then ends with ``ERR`` and ``CAUSE`` 2
or 3. ``DMA_ERR_ADDR`` holds the DRAM window offset of the first word of the
failing burst for ``CAUSE`` 2 and the shared window offset of the failing word
for ``CAUSE`` 3. Only the first error of a transfer is recorded.

The end of every transfer, with ``DONE`` or ``ERR``, clears ``BUSY`` and sets
bit c of ``DMA_IRQ`` and ``IRQ_STATUS.DMA`` in the same cycle. Clearing
``DMA_IRQ`` does not clear ``IRQ_STATUS.DMA``.

While ``dma_hold`` of a channel is asserted by a commit sequence, the channel
issues no new AXI or bank request and a start waits with ``BUSY`` set.
Transactions already in flight are completed. ``dma_idle`` of the channel is
high while it has no transaction in flight and the hold has been registered,
so it is low in the first cycle of a hold, in which a step can still start.
The controller ignores ``dma_idle`` for 6 cycles after raising the hold,
which covers that cycle. When the hold is released, the
channel continues with the partition entry that is then active. The bounds
are not checked again, so a commit that shrinks the windows of a partition
must not be issued under a running transfer of that partition.

4 Tile Address Map
==================

4.1 Regions
-----------

Each tile sees the physical map below. Bits 63:32 of every address must be
zero. The shared window holds ``2^bank_log2`` banks of 128 KiB and the DRAM
window ``2^dram_log2`` bytes, both from the tile's partition entry.

.. list-table:: Tile address map
   :header-rows: 1
   :widths: 22 14 14 50

   * - Region
     - Base
     - Size
     - Allowed accesses
   * - TCM
     - 0x0001_0000
     - 64 KiB
     - Scalar and vector loads and stores, AMOs, LR/SC. No fetch
   * - Tile registers
     - 0x0200_0000
     - 4 KiB
     - Scalar loads and stores only
   * - Synchronization unit
     - 0x0300_0000
     - 64 KiB
     - Scalar loads and stores only
   * - Shared window
     - 0x1000_0000
     - banks x 128 KiB
     - Every access, including fetch, AMOs and LR/SC
   * - DRAM window
     - 0x8000_0000
     - up to 2 GiB
     - Fetch, scalar and vector loads and stores. No AMOs, no LR/SC

The tile registers are ``mtime`` (offset 0x000, 64 bits, counts every cycle
while the tile clock runs), ``mtimecmp`` (0x008, 64 bits, resets to all ones)
and ``msip`` (0x010, bit 0). Other offsets in the region read as zero and
ignore writes. Both 4-byte and 8-byte aligned accesses are allowed.

A shared-window offset ``o`` selects word ``w = o[20:6]``, bank
``bank_list[w mod 2^bank_log2]`` and bank row ``w >> bank_log2``. A DRAM-window
offset ``o`` reaches AXI address ``dram_base + o``.

4.2 Access faults
-----------------

The checks below are made at the source, and a failing access never leaves the
tile. The trap is precise and has no side effect. The causes are those of the
privileged architecture. ``mtval`` holds the faulting address.

.. list-table:: Access checks
   :header-rows: 1
   :widths: 56 44

   * - Condition
     - Result
   * - Address outside every region, past the partition's shared or DRAM window,
       or bits 63:32 not zero
     - Access fault
   * - Remote access by a tile whose partition entry is not valid, or DRAM access
       with ``dram_en`` clear
     - Access fault
   * - Fetch outside the shared and DRAM windows
     - Instruction access fault (``mcause`` 1)
   * - AMO, LR or SC outside the TCM and the shared window
     - Store/AMO access fault (``mcause`` 7), load access fault (5) for LR
   * - Vector access to the tile registers or the synchronization unit
     - Access fault at that element, ``vstart`` set to it
   * - PMP check fails (eight entries, 4-byte granularity, so NA4 is
       available)
     - Access fault (1, 5 or 7)
   * - Address not naturally aligned
     - Address-misaligned exception (0, 4 or 6)

4.3 Errors returned by the memory system
----------------------------------------

A request that has left the tile can still fail. A bank answers an ownership
error when the partition in the request is not the bank's owner at the time
the request arrives at the bank. The system
port answers an error when AXI returns ``SLVERR`` or ``DECERR``. The
synchronization unit answers an error in the cases of section 4.4. The table
below gives the result in the tile.

.. list-table:: Handling of an error response
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Result
   * - Scalar load, LR, AMO, SC, synchronization access
     - Precise access fault (``mcause`` 5 for loads and LR, 7 otherwise)
   * - Instruction fetch
     - Instruction access fault when the instruction would execute
   * - Posted scalar store
     - Bus-error interrupt
   * - Vector load or store not yet retired
     - Precise access fault at the element, ``vstart`` set to it
   * - Vector load or store already retired
     - Bus-error interrupt. Failed load elements are written as zero

The bus-error interrupt is machine local interrupt 16 (``mip`` and ``mie`` bit
16, ``mcause`` 0x8000_0000_0000_0010 when taken). Two custom M-mode CSRs hold
its state, as given below. The first error while ``mbuserrcause`` is zero
latches its address and kind. Later errors only set the overrun bit. When
errors arrive in the same cycle while it is zero, one is latched and the
overrun bit is set. A scalar store is latched ahead of a vector access.
``mip`` bit 16 reads as one while ``mbuserrcause`` is not zero, and software
clears the interrupt by writing zero to ``mbuserrcause``. An error in the
cycle of a write to ``mbuserrcause`` is applied to the written value, so a
``csrrw`` that reads the register and writes zero loses no error.

.. list-table:: Bus-error CSRs
   :header-rows: 1
   :widths: 18 10 72

   * - CSR
     - Number
     - Content
   * - ``mbuserraddr``
     - 0x7C0
     - Physical address of the failed request (64-byte aligned for vector requests)
   * - ``mbuserrcause``
     - 0x7C1
     - Bits 1:0 kind (1 scalar store, 2 vector load, 3 vector store), bit 8
       overrun, other bits zero. Read and write

4.4 Synchronization region
--------------------------

Each partition has four barriers and four mailboxes in the synchronization
unit. A tile reaches those of its own partition only. The unit takes the
partition of a request from its own copy of the partition table, so the
address carries no partition number. The offsets from 0x0300_0000 are listed
below. Every other offset, including 0x0000 to 0x0FFF, answers an error.

.. list-table:: Synchronization region
   :header-rows: 1
   :widths: 18 16 33 33

   * - Offset
     - Register
     - Load
     - Store
   * - 0x1000 + 0x40b
     - ``BARRIER`` b
     - Arrive at barrier b, return its generation count when it completes
     - Error
   * - 0x2000 + 0x40m
     - ``MBOX_DATA`` m
     - Receive from mailbox m
     - Send to mailbox m
   * - 0x2008 + 0x40m
     - ``MBOX_STATUS`` m
     - State of mailbox m, without waiting
     - Error
   * - 0x3000
     - ``DOORBELL``
     - Return this tile's doorbell in bit 0 and clear it
     - Ring the host, data ignored

Each register is 64 bits wide. An access of 1, 2, 4 or 8 bytes anywhere in
the register's eight bytes acts on the register, and a load returns the bytes
at its address from the 64-bit value (little-endian). A send enqueues the
stored bytes in their lanes and zero in the others. Every access is
non-posted, stores included, and is answered by exactly one response. Loads
and stores block the core until the response returns, and a tile has at most
one access to the region outstanding. An access that parks delays no access
of another tile, in its own partition or another.

A barrier's participants are the members of the partition that are powered
on. A tile arrives with a load, which parks until every participant has
arrived. The barrier then completes, its generation count advances by one
and every participant's load returns the new count. Each barrier has a 16-bit
generation count, which is zero after array reset and wraps from 0xFFFF to 0,
so the first completion returns 1. The value is zero-extended to 64 bits.

A mailbox is a FIFO of eight 64-bit words. Words leave a mailbox in the order
they were enqueued. A send to a mailbox with fewer than eight words enqueues
its word and returns. A receive from a mailbox that holds a word takes the
oldest word. A receive from an empty mailbox parks until a send (from a tile
or the host) hands it the word directly. A send to a full mailbox parks until
a receive takes a word, and its word is then enqueued as the newest. When
several tiles are parked on one mailbox, the next one served is chosen in
round-robin order of tile number. The fields of ``MBOX_STATUS`` are given
below, and the host sees the same fields (section 3.3).

.. list-table:: MBOX_STATUS fields
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``EMPTY``
     - The mailbox holds no word
   * - 1
     - ``FULL``
     - The mailbox holds eight words
   * - 7:4
     - ``COUNT``
     - Number of words held, 0 to 8. Words of parked sends are not counted
   * - 63:8, 3:2
     - reserved
     - 0

The doorbell of tile t drives the machine external interrupt of the tile
(``mip.MEIP``). It is set by the host through ``TILE_DOORBELL`` and cleared
by the tile's load of ``DOORBELL``. A store to ``DOORBELL`` sets bit t of
``HOST_DOORBELL`` and ``IRQ_STATUS.MBOX``. The interrupt follows the doorbell
by one cycle.

Every request of a tile that the partition controller marks as draining is
answered at once with retry and has no effect. A parked load or store of a
draining tile is withdrawn and answered with retry: its arrival is
un-counted, its send is not enqueued, and its receive takes nothing. When a
barrier completes or a mailbox serves the parked tile in the same cycle, that
wins and the access completes normally. The core executes the instruction
again after a retry. The result of each request is given below, in order of
precedence.

.. list-table:: Answers of the synchronization unit
   :header-rows: 1
   :widths: 50 14 36

   * - Request
     - Status
     - Effect
   * - From a tile marked draining
     - Retry
     - None
   * - From a tile that is not a powered member of a valid partition
     - Error
     - None
   * - To an offset not in the table, a store to ``BARRIER`` or
       ``MBOX_STATUS``, or an AMO, LR or SC
     - Error
     - None
   * - Any other
     - Done
     - As described above, possibly after parking

The response is one flit. A load's 64-bit value is placed in both halves of
the 128-bit data field, and the data of every other response is zero. An
error becomes a precise access fault in the tile (section 4.3). Membership
changes only at the switch of a commit, following the rules of the
"Partitioning and live reconfiguration" specification, section 4. An array
reset empties every mailbox, clears every arrival, doorbell and pending
operation, and sets every generation count to zero. A tile reset clears
nothing in the unit, because the tile was drained first.

5 Memory Semantics
==================

5.1 Order within a tile
-----------------------

Requests of one tile to one destination arrive there in the order the NI
accepted them, because the request VC and path depend on the destination only.
Inside a tile, the rules below order scalar and vector accesses without an
address compare, except for the range test of the first two rules.

#. A vector load accesses memory only after every older vector store has sent
   all its requests, unless both are unit-stride or strided and their byte
   ranges do not overlap.
#. A vector store accesses memory only after every older vector load has sent
   all its requests, unless both are unit-stride or strided and their byte
   ranges do not overlap.
#. A scalar store, and a scalar load of a remote address, is sent only after
   every older vector load and store has sent all its requests. A scalar load
   of the TCM waits only for older vector stores.
#. A vector memory instruction starts only after the scalar store buffer has
   sent its stores.
#. The NI injects requests in the order it accepted them within each request
   VC, whichever requester they came from, and the two VCs do not wait on each
   other. Each destination maps to one VC (VC 1 for the system port, VC 0
   otherwise), so per-destination order and the order of one tile's requests
   to one address hold, and DRAM backpressure never delays shared-memory or
   synchronization requests. Requests to different destinations are not ordered.
   A request sent to the TCM has been performed.
#. A ``fence`` of any kind completes only when every older remote store has
   been acknowledged and every older vector memory instruction has completed.

Scalar remote loads, AMOs, LR, SC and synchronization accesses block the core
until their response returns. Remote scalar stores are posted.

5.2 LR and SC
-------------

The core holds one reservation (address and valid bit). Each LR sets it, and
every SC, trap and ``mret`` clears it. An SC whose address does not equal the
reserved address, or that finds no reservation, fails in the core with result
1 and sends no request. On the TCM the core's reservation alone decides the
result.

Each bank holds one reservation per tile on a 64-byte word. An LR sets the
reservation of its tile to its word. An SC succeeds only if its tile's
reservation is set on the SC's word, and it clears that reservation whether it
succeeds or not. Every write to a word (a store, an AMO, a successful SC or a
DMA write) clears the reservations of all tiles on that word. A change of the
bank's owner clears all of its reservations. A tile reset does not touch bank
reservations.

The reservation granule is the whole 64-byte word. A store or AMO to any byte
of the word clears the reservation, even an AMO that leaves the value
unchanged. Software that polls with AMOs in the word of an LR/SC variable can
therefore make every SC of the other tiles fail, and must poll with loads or
keep the two in different words.

5.3 Requests that meet
----------------------

The table below gives the outcome wherever two requests can meet on one
address or resource.

.. list-table:: Outcome of meeting requests
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Two tiles on one shared-memory word
     - The bank performs them in arrival order, which is free. Each request is
       atomic on its 64-byte word
   * - One tile, two requests to one address
     - Performed in the order the NI accepted them
   * - AMO against LR/SC on one word
     - The AMO is a write and clears every reservation on the word. An SC after
       it fails
   * - SC of two tiles on one word
     - The first to arrive succeeds if its tile holds the reservation, and its
       write clears the other's
   * - DMA against tile access on one shared word
     - Order is free. Each 64-byte DMA word is one atomic bank access and clears
       reservations on the word
   * - DMA against tile access on one DRAM word
     - The system port keeps the order in which it accepted them (section 2.3)
   * - Scalar against vector access in one tile
     - Section 5.1
   * - Two requesters in one NI
     - Round robin among the instruction cache, the scalar LSU and the VLSU when
       they request in one cycle. Responses return to each requester in its own
       issue order
   * - Read and write of one DRAM address
     - Performed in the order the system port accepted them (section 2.3)
   * - Host register write and a tile event
     - An event that sets an ``IRQ_STATUS`` bit wins over a clear in the same
       cycle. A ``TILE_CTRL`` action and a tile stopping on its own are applied
       in that order
   * - Host register read and write in one cycle
     - Order is free. They are executed in turn (section 3.1)
   * - Host access and a tile in reset or gated
     - ``SLVERR``, no effect
   * - Request and a bank owner change
     - Ownership is decided when the request arrives at the bank. A request
       queued in the bank when the owner changes completes under the old owner
       and its response returns to its source. A later request whose partition
       is not the new owner gets an ownership error and has no effect. The
       change clears every reservation of the bank

5.4 Request networks
--------------------

Requests use VC ``jv_pkg::req_vc(dst)``: VC 1 carries only requests to the
system port (DRAM traffic), VC 0 every other request. Responses may use either
VC. A requester reserves space for a response before it sends the request.

6 Host Interrupt
================

``irq_o`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. It stays high
until software clears the status bit or the enable. It is low in reset.

7 Tile Power Handshake
======================

Power removal of tile t follows its clock gating. The partition controller
raises isolation, then raises ``tile_pwr_req_o[t]`` and waits for
``tile_pwr_ack_i[t]`` to rise. Power-up lowers the request and waits for the
acknowledge to fall, then holds the tile domain in reset for at least 16
cycles with its clock running, loads its configuration, releases isolation and
leaves the tile halted. The request does not change while it waits for the
acknowledge. An acknowledge that does not follow within the timeout of the
partition registers ends the sequence with ``PART_ERR`` and leaves the tile
isolated. A change of ``tile_pwr_ack_i[t]`` while the request is steady is
ignored.

8 Clock
=======

There is one clock. The tile clock is gated inside the block for clock-gated
and power-gated tiles. ``mtime`` of a clock-gated tile stops.

9 Reset
=======

9.1 Array reset
---------------

``rst_ni`` is synchronized inside the block. Its assertion passes the
synchronizer at once, so reset values apply from the first rising edge of
``clk`` after ``rst_ni`` falls. Its release takes two edges, so the logic
leaves reset two cycles after ``rst_ni`` is first sampled high. The array reset
resets every control flip-flop of every domain. RAM contents (shared memory,
TCM, instruction cache data, NI reorder buffers) are not reset. After reset
the active partition table holds partition 0 with every tile, every bank in
node order and a DRAM window at AXI address 0 of 2 GiB, so tile address
0x8000_0000 + x reaches AXI address x. Every tile is halted with its power
request low. A tile whose ``tile_pwr_ack_i`` is still high is held in reset
until it falls.

While the array is in reset, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``m_axi_rready`` and ``m_axi_bready`` are low, every valid
output is low and ``irq_o`` is low. Transactions on the AXI4 port that were
outstanding when reset began are abandoned, so the AXI subordinate must be
reset with the array. An AXI4-Lite access presented in the first cycle after
reset ends is accepted and completed.

9.2 Tile reset
--------------

A tile reset is applied only by the partition controller, as part of a commit
whose action for the tile is reset. The tile is quiesced first, so no request
or response of it is in flight. The reset clears the control state of the
tile domain: core, CSRs, reservation, instruction cache valid bits, BHT, NI
tags and configuration, vector unit and VLSU. TCM contents are kept. Routers,
stops, banks, the system port and every other tile keep running.

While the tile is in reset its NI refuses requests, the stop gives it no
credits and holds no flit for it, and a host access to it answers ``SLVERR``.
The stop reloads its credits for the tile when the reset ends. After the
reset the tile holds the configuration sent at the switch and is halted.

9.3 Power gating
----------------

A power-gated tile loses every state of its domain, including TCM, instruction
cache and BHT contents. Power-up leaves it as after a tile reset with its TCM
contents undefined. No flit is addressed to a gated tile.
