===============================
System Port (``jv_sys_port``)
===============================

1 Design
========

The system port is the mesh endpoint ``EP_SYS`` at node 0. Tile requests to
the DRAM window arrive on ``req_in`` and become AXI4 transactions. Their
answers leave on ``rsp_out``. The AXI4-Lite subordinate serves the host
registers and forwards the tile control and partition range to the partition
controller over ``part_reg``. The external behaviour is specified in the
interface specification, sections "AXI4 Manager" and "Register Map". This
document records the structure and the choices that the interface
specification leaves to the design.

The block is split into the modules below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Content
   * - ``jv_sys_req_rx``
     - ``VC_DEPTH`` flits of buffer per VC, credit return, packet assembly
   * - ``jv_sys_dram``
     - Issue, order table, eight read and eight write slots, AXI channels
   * - ``jv_sys_wait``
     - Wait buffer of four tile requests and their order conditions
   * - ``jv_sys_rsp_tx``
     - Round-robin choice of completed slots, response flits, credits
   * - ``jv_sys_regs``
     - AXI4-Lite subordinate, ``ID``, ``CONFIG``, interrupt registers
   * - ``jv_sys_dma_regs``
     - DMA channel registers, bounds check, step choice, ``dma_idle``
   * - ``jv_sys_dma_move``
     - Four DMA burst slots, their order checks and AXI channels
   * - ``jv_sys_dma_bank``
     - Burst buffer RAM, bank packets on ``req_out``, responses on ``rsp_in``, W data
   * - ``jv_sys_dma_axi``
     - Merge of tile and DMA traffic into the AXI4 output registers
   * - ``jv_sys_port``
     - Top level and epoch acknowledge

2 Tile requests
===============

2.1 Issue
---------

Packets are assembled one at a time. The receiver stays on one VC from head
to tail and alternates between the VCs at packet boundaries, so the order of
packets within a VC is kept. The issue stage takes one request per cycle at
most, either the oldest waiting request that may leave the wait buffer
(section 2.3) or the packet at the head of the receiver, in that order of
preference. A read needs a free read slot and a free AR register. A write
needs a free write slot, the AW register and the W beat registers. A request
that lacks one of these resources stalls the input until it is free.

Reads use AXI IDs 0 to 7 (the read slot) and writes IDs 0 to 7 (the write
slot). An ID is never reused while its transaction is outstanding. Every
transaction carries ``AxCACHE`` 0011 and ``AxPROT`` 000. A 64-byte access is a
two-beat burst at the 64-byte aligned address. Any other access is one beat at
the 32-byte aligned address, with strobes from the request's byte masks.

The tile AR and AW registers feed the AXI merge (section 4.3), whose ready
toward them depends on flip-flops only. The order-table lookup of a DMA burst
therefore never reaches the tile issue stage.

2.2 Order table
---------------

Each slot holds the 64-byte line of its transaction. A read slot is
outstanding from issue until its last R beat, a write slot from issue until
its B response. A tile request enters the table in the cycle it is placed in
the AR or AW register, before the subordinate sees it, and this is the point
at which it is ordered against DMA transfers and other tile requests. A read
must wait while a write slot on the same line is outstanding. A write must
wait while any slot on the same line is outstanding.

DMA transfers take part in the same table through the claims of sections 4.1
and 4.2. A tile read must wait while a DMA transfer or burst toward DRAM
claims its line, and a tile write must wait while any DMA transfer or burst
claims it. The port holds at most 16 transactions outstanding. A tile request
issues only while fewer than 16 are counted, and a DMA burst only while at
most 13 are counted, because one cycle can issue a tile request, a DMA read
and a DMA write together.

2.3 Wait buffer
---------------

A tile read or write that must wait (section 2.2) does not hold up the
requests behind it. It is moved from the receiver into one of four wait
entries, and later requests to other lines issue past it. A request also
waits when an entry already holds a request to its line, whatever the types
of the two, so requests to one line always issue in the order they arrived
and same-source same-address order is kept. AMO, LR, SC and malformed
requests never wait, because they are answered with an error and touch no
DRAM.

A waiting request may leave once its own conditions of section 2.2 are
cleared and no older entry holds a request to its line. Among the entries
that may leave, the oldest issues first, and it needs the same resources as
a request from the receiver. The conditions of an entry are evaluated from
the table and the claims of the previous cycle, which is safe for the reasons
below.

* A request from the receiver to the line of an entry waits, so nothing new
  enters the table on that line except from the entry itself.
* An entry does not leave in the cycle after it was written, nor in the
  cycle after an older entry on its line left, so it sees the table with
  that older request in it.
* No entry leaves in a cycle in which a DMA transfer is accepted, because
  the new claim is not yet in the evaluated conditions.
* A burst claim starts only on lines that its channel claimed in the cycle
  before, so the hand-over of a step adds no new claim.

The receiver stalls on a wait only when all four entries are in use and the
request at its head must wait as well. A fifth request that must wait at the
same time, for a claim, an older transaction or an entry on its line,
therefore stops the input, and later requests to other lines wait behind it
in the receiver until an entry leaves.

2.4 Responses
-------------

A read slot stays allocated until its response has been sent, so R data
always has a place and ``rready`` is high in every cycle outside reset.
Responses are sent in the order the round-robin arbiter picks completed slots,
on the VC with more credits at the head flit. The response formats are listed
below.

.. list-table:: Responses
   :header-rows: 1
   :widths: 30 16 54

   * - Request
     - Flits
     - Content
   * - Read of 1 to 16 bytes
     - 1
     - The 16-byte chunk holding the address, ``beat`` 0
   * - Read of 32 bytes
     - 4
     - The 64-byte word, beats outside the 32 bytes read carry zeros
   * - Read of 64 bytes
     - 4
     - The 64-byte word, beat k holds bytes 16k to 16k+15
   * - Write
     - 1
     - Acknowledge after the B response, data zero
   * - AXI ``SLVERR`` or ``DECERR``
     - 1
     - ``ST_ERR``, data zero
   * - AMO, LR, SC, or a size above 64 bytes
     - 1
     - ``ST_ERR`` without an AXI transaction

An R or B transfer whose ID has no outstanding slot is dropped.

3 Host registers
================

AW, W and AR each have a holding register, and each ready is the inverse of
its own register's valid bit, so no ready depends on a valid input. One
access executes at a time. A write starts when AW and W are both held and the
B register is free, a read when AR is held and the R register is free. A write
and a read that are both able to start take turns, and the holding registers
are freed at the start, so the next access of a channel can be taken while the
previous one executes. A completed access loads its B or R register, which
keeps its value until the manager takes it. Writes to ``ID``
and ``CONFIG`` answer ``OKAY`` and change nothing. The partition range goes
to the partition controller over ``part_reg``, the mailbox range to the
synchronization unit over ``mbox_reg`` and the DMA range to
``jv_sys_dma_regs`` over an internal ``jv_reg_if``, which answers in the
cycle after the request. A forwarded access with ``rsp_err`` set answers ``SLVERR`` with
read data zero.

4 DMA engine
============

4.1 Channels and steps
----------------------

``jv_sys_dma_regs`` holds the registers and state of the four channels. A
start moves a channel to a wait state. In the first cycle in which its
registered hold is low, the block is checked against the bound partition entry
and the channel either ends at once (bounds error or zero words) or starts
running. A running channel is cut into steps of up to eight words that never
cross a 4 KiB page of the DRAM address. Steps are chosen among the running
channels that are neither held nor stopped by an error, with a round-robin
arbiter (``jv_rr_arb``), and each step is handed to a free slot of the mover.
A channel can have steps in several slots at once. It ends once no step is
left to hand out, or an error was reported, and none of its slots is busy.
The first error reported by a slot is kept and shown in ``DMA_STATUS`` and
``DMA_ERR_ADDR`` at the end. A step in a slot counts as in flight, so a held
channel completes the steps it has already handed out. ``dma_idle`` of a
channel is low while any slot holds a step of it, and ``dma_part`` is the
``PART`` field of ``DMA_CONFIG``.

``dma_hold`` arrives late in the cycle from the partition controller, so the
channels see it through a register, one cycle after the input. A channel can
therefore still hand out a step or be accepted in the first cycle of a hold,
and its ``dma_idle`` is held low in that cycle. The cycle relation is the
following. If ``dma_hold`` of a channel was high in cycle t-1, the channel
hands out no step and is not accepted in cycle t. If ``dma_idle`` is
high in a cycle t in which ``dma_hold`` is high, no slot holds a step of the
channel in cycle t, and the channel hands out no step in cycle t or later
until ``dma_hold`` falls. An idle report is therefore never early. A release
reaches the channels one cycle after ``dma_hold`` falls. The partition
controller ignores ``dma_idle`` for ``QUIESCE_RT`` (6) cycles after raising
``dma_hold`` (Julier-VPU Reconfiguration, section 2.4), which covers the
extra cycle.

A transfer is accepted by the port in its first running cycle. From then on
the channel claims the DRAM lines it has not yet handed to a slot, from the
line of its next step to its last line, counted at the AXI address. The claim
is a write claim for a move to DRAM and a read claim otherwise, and it ends
when the last step is handed out or an error stops the channel. A tile
request issued after the acceptance waits behind the claim (sections 2.2
and 2.3), and one issued before it is older, so the bursts of the transfer
wait for it at AR and AW. A tile request still in the receive buffer or in
the wait buffer at the acceptance counts as later.

Two transfers are ordered by acceptance. When a channel is accepted, every
running channel whose transfer overlaps it becomes a predecessor, and the
new channel hands out no step until all its predecessors have ended. Two
transfers overlap when they share a DRAM line and at least one moves to DRAM,
or when they share a shared-memory word of the same partition and at least
one moves to shared memory. Channels accepted in the same cycle are ordered
by channel number. Overlapping transfers therefore run one after the other
as a whole, even when they share a single line, while transfers that do not
overlap keep running side by side. This is the specified behaviour and not a
limitation, because overlapping transfers on one DRAM range are rare and a
finer order would cost a comparison per burst and channel pair.

4.2 Burst slots
---------------

``jv_sys_dma_move`` has four slots, each with eight 64-byte words of buffer,
so up to four bursts of any mix of channels are in progress. A step that
moves DRAM to shared memory waits in its slot until its AXI read may issue,
fills its buffer from R and then sends one 64-byte write packet per word on
VC 0. A step that moves shared memory to DRAM sends one 64-byte read packet
per word, fills its buffer from the responses and then issues its AXI write
burst with all strobes high. Bank packets use tag ``{slot, word}``. Slots
take turns on ``req_out`` at packet boundaries and on AR and AW with
round-robin arbiters.

The buffers of the four slots share one single-port RAM of 64 rows of 256
bits (``jv_sram_sp``, a ``fakeram7_64x256`` macro in ASAP7). Row
``{slot, word, half}`` holds one AXI beat, which is half of a 64-byte word.
The RAM serves one access per cycle in the priority order below.

.. list-table:: Buffer RAM access priority
   :header-rows: 1
   :widths: 8 30 62

   * - Priority
     - Access
     - Behaviour when refused
   * - 1
     - Write of a registered R beat
     - Never refused, so ``rready`` stays high
   * - 2
     - Write of two bank response beats
     - The odd beat stays in its VC buffer and its credit is held back
   * - 3
     - Read for a bank write data flit
     - The flit is not sent in this cycle
   * - 4
     - Read of a W beat
     - ``wvalid`` drops once the two-entry W queue is empty

An R beat is placed in a register as it is taken and written to the RAM in
the next cycle, because ``rdata`` arrives late in the cycle. Its row was
reserved when the step was handed to the slot, so the extra cycle costs no
throughput. A read of the row cannot come before the write, because the
slot sends its bank packets only after its last R beat has been taken and
the write of that beat blocks every other access in the following cycle.

Bank responses wait in a buffer of ``VC_DEPTH`` flits per VC, and a flit's
credit returns in the cycle after it is taken. An even data beat of a move
to DRAM is held in a staging register of its VC until its odd partner, the
next flit on the same VC, is taken, and the pair is written as one row. A
bank write data flit is read from the RAM when it is sent and leaves on
``req_out`` directly from the RAM output in the next cycle. W beats are read
up to two ahead into a queue, so a burst moves one beat per cycle while the
RAM has no other user.

Several bursts of one channel share its AXI ID. A slot counts the older
outstanding bursts of its channel when its AR or AW is taken and accepts R
beats or a B response only once that count has reached zero, which follows
the in-order return of one ID. The AW bursts of one channel are issued in
step order, so an error on B never cancels the write of an older step.

A slot claims the lines of its burst from its step onward, a read claim
until the last R beat and a write claim until the B response. Tile requests
that arrive later wait behind a claim (section 2.2). The AR or AW of a slot
waits for tile transactions outstanding on its lines and for overlapping
bursts of other slots that are already on the port: a read for writes, a
write for reads and writes. An AR also waits for an overlapping AW that is
presented in the same cycle.

An ``SLVERR`` or ``DECERR`` on any beat, an error on B, or a bank response
other than ``ST_OK`` stops the channel from the next cycle. Its slots then
start no new packet, AR or AW, transactions in flight complete, and a slot
whose step has not reached its writes ends without them. ``ST_RETRY`` from a
bank is treated as an error.

4.3 AXI merge
-------------

``jv_sys_dma_axi`` places the tile traffic of ``jv_sys_dram`` and the DMA
traffic in the AR, AW and W output registers, so every AXI4 output comes from
a flip-flop. AR and AW each keep a turn bit. A DMA request that was not loaded
in one cycle gets the next load of its register, and the tile source loads in
every other cycle in which the register can take a request. The tile ready
therefore depends on flip-flops only, and the DMA order-table lookup stays
off the tile issue path. One load is lost when a DMA request that holds the
turn is withdrawn before it is loaded. An AW is taken only while no burst holds the W channel, and its source
then holds W until its last beat. The first W beat can enter its register in
the same cycle as its AW. W beats therefore follow AW order and never reach
the port before their own AW. R and B are sent to the DMA for
IDs 12 to 15 and to ``jv_sys_dram`` otherwise.

4.4 Known limitations
---------------------

The points below are known weaknesses of the implementation.

* Bank write packets of a step are sent only after its last R beat.
* The port misses its area budget of 40,000 cells with 106,498 cells, of
  which 15,731 are flip-flops and the wait buffer takes 21,111. It meets
  400 MHz at the slow corner with a worst setup slack of +20 ps, on the path
  from the ``ctrl.part`` input through the acceptance checks of a channel to
  its predecessor mask. Both figures come from ``make synth BUILD=build/syn
  TOP=jv_sys_port FILELIST=rtl/sysport/sysport.f`` on commit 697a4d6.
* A claim of a channel held by ``dma_hold`` lasts until the hold is
  released, and the tile requests waiting on it keep their wait entries
  that long.

5 Controller sideband
=====================

``ack_epoch`` follows ``epoch`` one cycle later. ``dma_hold`` and
``dma_idle`` are described in section 4.1.

6 Reset
=======

While ``rst_ni`` is low, ``awready``, ``wready``, ``arready``, ``bready``,
``rready`` and the credits on ``req_in`` and ``rsp_in`` are low, and no VALID
output of the AXI4, AXI4-Lite or ``rsp_out`` ports is high. Flits on
``req_in`` are ignored. Requests and transactions in flight when reset is
asserted are dropped without a response.
