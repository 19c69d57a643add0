==========================
Julier-VPU Architecture
==========================

1 Overview
==========

Julier-VPU (``jv_array``) is an array of RV64 vector tiles on a mesh of
``MESH_COLS`` by ``MESH_ROWS`` nodes, 4 by 4 in the full build and 2 by 2 in
the small one. Every node holds one tile, one 128 KiB shared-memory bank, one
mesh stop and two routers, one for requests and one for responses. A tile
contains an RV64IMA scalar core, a vector unit (sequencer, four lanes,
cross-lane unit, load-store unit and 64 KiB TCM) and a network interface. The
partition controller, the synchronization unit and the system port are single
instances. The whole block runs on one 400 MHz clock.

1.1 Units
---------

Each unit below has its own folder under ``rtl/`` with its own file list. The
table also gives the state of the RTL. Every unit is present in the array. The
last column names what a unit does not yet do as specified.

.. list-table:: Units
   :header-rows: 1
   :widths: 20 18 10 16 36

   * - Unit
     - Module
     - Instances
     - State
     - Open
   * - Router and stop
     - ``jv_router``, ``jv_mesh_stop``
     - 32, 16
     - Built
     -
   * - Scalar core
     - ``jv_core``
     - 16
     - Built
     -
   * - Network interface
     - ``jv_ni``
     - 16
     - Built
     -
   * - TCM
     - ``jv_tcm``
     - 16
     - Built
     -
   * - Shared-memory bank
     - ``jv_smem_bank``
     - 16
     - Built
     -
   * - System port
     - ``jv_sys_port``
     - 1
     - DRAM path, register map and four DMA channels built
     - Overlapping DMA transfers run one after the other as a whole
   * - Partition controller
     - ``jv_part_ctrl``
     - 1
     - Built
     -
   * - Vector sequencer
     - ``jv_vseq``
     - 16
     - Built
     - One relayout per register group and instruction
   * - Vector lanes
     - ``jv_vlane``
     - 64
     - Built
     -
   * - Cross-lane unit
     - ``jv_vxlane``
     - 16
     - Built
     - Gathers and compresses at one element per cycle
   * - VLSU engine
     - ``jv_vlsu``
     - 16
     - Built
     - Strided and indexed segments at one element per cycle
   * - Synchronization unit
     - ``jv_sync``
     - 1
     - Built
     -

2 Nodes and Power Domains
=========================

Node (x, y) has id ``y*MESH_COLS + x``. A destination is a node id and a 2-bit
endpoint: ``EP_TILE`` and ``EP_BANK`` at every node, ``EP_SYS`` (system port)
at node 0 and ``EP_SYNC`` (synchronization unit) at the last node. The stop
joins the local ports of both routers to the endpoints of its node. It
arbitrates injection per network and per VC. On each VC the endpoints take
turns by packet, and a packet is never split within its VC, but flits of
packets on the two VCs interleave on the router link. A packet stalled on one
VC therefore never holds the link for the other. Every endpoint (NI, bank,
system port, synchronization unit) has its own buffer per VC at the stop. The
stop steers each ejected packet to the endpoint named in its head, with a
buffer per endpoint so that one stalled endpoint does not block another. The
buffers exist only on the VCs an endpoint can use: requests to the bank and
the synchronization unit use VC 0 and requests to the system port VC 1.

Each tile is one power domain, gated as a whole. The node domain (routers,
stop, bank) is always on, because traffic for other tiles crosses the node and
the bank belongs to the shared memory. Isolation cells clamp the tile's
outputs while it is off, and an integrated clock gate stops its clock. The
stop owns the credit counters of the tile endpoint and reloads them when the
tile domain leaves reset.

The partition controller is not on the mesh. It reaches every tile, bank, the
synchronization unit and the system port through point-to-point sideband
interfaces with level handshakes, registered at both ends, so pipeline stages
can be added on long wires without changing behaviour.

3 Address Map and Interleave
============================

The tile address map, its access rules and its faults are given in section 4
of the interface specification. A partition owns 1, 2, 4, 8 or 16 banks,
listed in its table entry as ``bank_list`` with count ``2^bank_log2``. The
shared window is interleaved over them in 64-byte words. For window offset
``o`` the word is ``w = o[20:6]``, the bank is ``bank_list[w mod n]`` and the
row is ``w >> bank_log2`` (``n = 2^bank_log2``). The bank-local address sent
in the request head is ``{row, o[5:0]}`` in bits 16:0 of the address field,
with the upper bits zero. A 64-byte aligned access touches exactly one bank.

A DRAM-window offset ``o`` below ``2^dram_log2`` is sent to the system port
with the 40-bit AXI address ``dram_base + o``. A synchronization access
carries its offset from 0x0300_0000 in the low 16 address bits.

4 Networks
==========

4.1 Links and routers
---------------------

Requests and responses travel on two physical networks built from the same
router. A link (``jv_link_if``) carries per flit a valid bit, the VC, head and
tail flags, the destination and a payload, and returns one credit pulse per
VC. A flit is transferred in every cycle in which ``valid`` is high. The
sender must hold a credit for the flit's VC, and it holds as many credits per
VC as the receiver buffers after reset. The depths are given in the table
below. The receiver returns one credit when it frees a buffer entry. A
one-flit packet has both ``head`` and ``tail`` set, and the destination is
repeated in every flit.

.. list-table:: Receiver buffers per VC
   :header-rows: 1
   :widths: 34 22 12 32

   * - Receiver
     - Parameter
     - Flits
     - Reason
   * - Request router input
     - ``LINK_DEPTH``
     - 3
     - Credit round trip of three cycles
   * - Response router input
     - ``RSP_DEPTH``
     - 4
     - Longest response packet
   * - Stop, bank, NI, system port, synchronization unit
     - ``VC_DEPTH``
     - 4
     -

Routers have five ports, two VCs per port, XY routing, credit flow control
and wormhole switching within a VC. A flit takes two cycles per hop, and
allocation completes in the first of them. The same ``jv_router`` serves both
networks, and its ``RESPONSE`` parameter selects the VC rule of the response
network. A router builds switch paths only for the turns that XY routing
takes, so a flit from north or south never leaves east or west, and the bound
checkers flag a head that would need such a turn.

On the request network a router never changes a packet's VC. The VC is
``jv_pkg::req_vc(dst)``, 1 for the system port and 0 for every other
destination, so every request of one source and destination follows one path
in FIFO order and an AXI stall never blocks shared-memory or synchronization
traffic.

On the response network the sender may use either VC, and at every hop a head
flit takes the lowest output VC that is free and has a credit. The rest of the
packet follows on that VC as credits return, so a four-flit response that
blocks may hold buffers in several routers. A packet whose VC is taken can use
the other one. Responses of one source may overtake each other, which every
requester allows because it reorders by tag. A response packet is one flit or
four (``jv_pkg::rsp_flits``), and the bound checkers reject any other length.
The stop's ejection buffers and the bank's input queue are bypassed when
empty.

A rule that let a head take a VC only with room downstream for its whole
packet was built and measured, and then dropped. At four flits per VC it
admits a read response only into an empty buffer. In the 4x4 mesh alone
(``mesh_saturation_4x4``) it delivered 58.4% of peak bank bandwidth on commit
``00d4a88``, against 68.9% for the one-credit rule on commit ``afb88c2``. On
the array (``smem_bw_uniform``) the figures were 50.9% and 59.8% on the same
commits. The whole-packet rule reached 69.8% in the mesh only at eight flits
per VC, which the cell budget of the router does not allow. The full sweep is
in Julier-VPU Implementation, section 3.5.1.

The networks cannot deadlock. XY routing has no cyclic channel dependency
within a network, and a response that changes VC moves only to a later link
of its XY path, so the response network stays acyclic over both VCs. A
requester reserves reorder space before it sends a request, so the response
network always drains. Banks and the system port stall request input only
while waiting for their own response output or for AXI. The system port also
stalls while a DMA claim on a DRAM line waits for its bank read. That read
goes from the system port to a bank on request VC 0, and the stop at node 0
always lets it out, because it interleaves VCs and a DRAM write stalled on
VC 1 holds only VC 1. The bank answers on the response network, which drains,
so the claim completes and releases the line. The synchronization unit never
stalls its request input.

4.2 Packet formats
------------------

A request packet is a head flit followed by 0, 1 or 4 data flits
(``jv_pkg::req_data_flits``). The payload is ``req_pl_t``, a 16-bit byte mask
above 128 data bits. The head flit carries ``req_head_t`` in its data bits,
with the fields in the table below.

.. list-table:: Request head (``req_head_t``)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``op``
     - 4:0
     - ``op_e``: read, write, LR, SC or one of nine AMOs
   * - ``size``
     - 7:5
     - log2 of the access size, 1 to 64 bytes
   * - ``addr``
     - 47:8
     - Bank-local address, 40-bit AXI address or synchronization offset
   * - ``src``
     - 53:48
     - Requester node (53:50) and endpoint (49:48)
   * - ``tag``
     - 58:54
     - Requester's tag, unique among its outstanding requests
   * - ``part``
     - 61:59
     - Partition of the requester
   * - ``epoch``
     - 69:62
     - Epoch of the requester's configuration
   * - ``rsvd``
     - 127:70
     - Zero

Accesses of up to 16 bytes are naturally aligned. Accesses of 32 and 64 bytes
are aligned to 32 and 64 bytes. The data flits of each request kind are given
below. Every mask bit marks a byte to write, and the head's mask is zero.

.. list-table:: Request data flits
   :header-rows: 1
   :widths: 30 14 56

   * - Request
     - Data flits
     - Content
   * - Read, LR
     - 0
     -
   * - Write of 1 to 16 bytes
     - 1
     - Data in its natural byte lanes (``addr[3:0]``), mask on the written bytes
   * - Write of 32 or 64 bytes
     - 4
     - Flit k holds bytes 16k to 16k+15 of the 64-byte word. Any mask bits may
       be set, including none in a flit
   * - AMO, SC
     - 1
     - Operand in its natural byte lanes, mask on its 4 or 8 bytes

A response is one flit or four (``jv_pkg::rsp_flits``) with payload
``rsp_pl_t``: tag, status, beat and 128 data bits. Its destination is the
request's ``src`` and its tag the request's tag. The response kinds are given
below.

.. list-table:: Responses
   :header-rows: 1
   :widths: 30 10 60

   * - Request
     - Flits
     - Data
   * - Read of 64 bytes, status OK
     - 4
     - Beat k holds bytes 16k to 16k+15 of the 64-byte word
   * - Read of 32 bytes, status OK
     - 4
     - As for 64 bytes. Only the two beats holding the 32 bytes read carry data
   * - Read of up to 16 bytes, LR
     - 1
     - The 16-byte chunk holding the address, beat 0
   * - AMO
     - 1
     - Old value in its natural lanes, beat 0
   * - SC
     - 1
     - 0 for success, 1 for failure, in the SC's natural lanes, beat 0
   * - Write
     - 1
     - Acknowledge. Beat and data carry nothing
   * - Any request, status ERR or RETRY
     - 1
     - Beat and data carry nothing

In a response of up to 16 bytes, only the bytes of the access carry data. The
other bytes of the chunk are unspecified. Status ``ST_ERR`` reports an
ownership error, an AXI error or an unanswerable synchronization access.
``ST_RETRY`` is used only by the synchronization unit.

5 Tile
======

5.1 Scalar core
---------------

The core is an in-order RV64IMA pipeline with Zicsr, M and U modes and six
stages: F1 (PC select, BHT read, tag compare, instruction RAM read), F2 (way
select), D (decode, register read, hazards, static and BHT prediction, branch
target), X (ALU, address add, branch resolve), M (PMP and window checks in
parallel with the TCM read, NI request) and W (write-back, traps and CSR
commit, vector dispatch). A faulting access in M has no side effect. The
multiplier has three stages and the divider is iterative. Misaligned accesses
trap. There is no data cache. Remote loads block until their response arrives
and remote stores are posted with an acknowledge that fences and the drain
count.

The instruction cache has 16 KiB in two ways of 128 sets with 64-byte lines
and pseudo-LRU replacement. A miss sends one 64-byte read. ``fence.i`` and a
configuration change of partition, bank list or DRAM window invalidate it.
The tags of both ways share one row of a 128 by 64 RAM. The row is read with
the next PC in the cycle before F1, so F1 compares the RAM output and a hit
still delivers one instruction per cycle. A refill reads the row of its set
once and writes it back with the new tag, because the RAM has no write mask.
Each of these two accesses holds F1 for one cycle. The valid and replacement
bits stay in flip-flops, so a flush clears them in one cycle.
The BHT holds 512 two-bit counters. The CSR set covers M and U mode, eight PMP
entries (OFF, TOR, NA4, NAPOT, L bit), the vector CSRs and the bus-error CSRs
of section 4.3 of the interface specification. Interrupts are machine timer,
machine software, machine external (synchronization unit and host doorbell)
and the bus-error local interrupt 16.

5.2 Core and vector contract
----------------------------

The core decodes vector instructions in D and reads their scalar operands.
Illegal encodings, ``vill`` and misaligned register groups trap there as
illegal instructions. A vector instruction is dispatched from W once every
older instruction has completed without a trap, with vtype, vl, vstart, vxrm
and the scalar operands. ``vsetvl``, ``vsetvli`` and ``vsetivli`` execute in
the core. Vector arithmetic cannot trap after dispatch and retires at
dispatch.

A unit-stride access is checked by the core as one byte range. The range
passes only if both ends match the same PMP entry with the needed permission,
no lower-numbered PMP entry overlaps it, it neither wraps nor leaves the low
4 GiB, and both ends lie in one window. A passing unit-stride access retires
at dispatch. Every other vector memory instruction holds back younger
instructions until the VLSU reports that all its elements passed, or reports
the first faulting element. The VLSU applies the range rule to strided
accesses and otherwise checks element by element. The report follows the
address checks and does not wait for the responses, so the core is not held
for a round trip through the mesh. An error response that returns before
the report is a precise fault at its element, and one that returns later
finds its instruction retired.

On a fault at element i, elements below i are completed, later elements are
untouched, and the core traps with ``vstart = i``, ``mepc`` at the instruction
and ``mtval`` at the faulting address. An error that returns after its
instruction retired raises the bus-error interrupt, and failed load elements
are written as zero so that chained consumers finish. The core dispatches a
vector memory instruction only while the VLSU holds fewer than 64 committed
remote requests not yet sent. The ordering rules inside a tile are those of
section 5.1 of the interface specification.

Decode follows the reference model. An instruction is illegal in D when
``mstatus.VS`` is Off, when its encoding is reserved in Zve64x (floating-point
forms, ``vmulh`` variants and ``vsmul`` at SEW 64, widening at SEW 64 or LMUL 8),
when ``vill`` is set (except for whole-register moves, loads and stores), when a
register group is misaligned for its EMUL or overlaps another group in a way
RVV 1.0 reserves, and for every OP-V arithmetic instruction while ``vstart`` is
not zero. Decode reads vtype and vl, so a vector instruction waits in D while a
``vset`` is in X, M or W. A ``vset``, a completed vector instruction and a
write of a vector CSR set ``mstatus.VS`` to Dirty. ``vstart`` holds 8 bits.

The unit-stride range starts at the base address and covers vl elements of
every field (``nf * 32`` bytes for whole-register forms, ``ceil(vl / 8)`` bytes
for mask forms), whatever the mask and ``vstart``. The base must also be
aligned to the element width. A range that fails is not a trap, because the
VLSU then checks the elements itself. The table below gives how a dispatched
instruction completes.

.. list-table:: Completion of a dispatched instruction
   :header-rows: 1
   :widths: 40 60

   * - Instruction
     - Completion in the core
   * - Arithmetic, or memory with ``range_ok``
     - Retires in the dispatch cycle
   * - ``vmv.x.s``, ``vcpop.m``, ``vfirst.m``
     - Stays in W until ``xres_valid``, then writes rd and retires
   * - Other memory instruction
     - Stays in W until ``mem_done`` (retire), ``mem_trim`` (vl set to
       ``mem_new_vl``, retire and refetch the next instruction) or
       ``mem_fault`` (trap)

The vector unit may lower ``idle`` and raise ``vload_unsent`` and
``vstore_unsent`` one cycle after it accepts an instruction, but not later.
A completion pulse comes in the cycle after acceptance or later. The core
registers ``mem_done``, ``mem_fault`` and ``mem_trim`` with their fields
before W acts on them, so an instruction that waits for its check leaves W
one cycle after its pulse. It also registers both unsent flags before they
hold a scalar access in W or a TCM load in M, so a falling flag releases such
an access one cycle later. ``remote_below_limit`` is registered in the core
too, and a memory instruction is never dispatched in the cycle after another.
An interrupt is taken only once ``idle`` is high, and a stop request reports
the tile stopped one cycle after that. CSR accesses to ``vxsat`` and ``vcsr``
and every ``fence`` also wait for ``idle``, which stays low until a pending
``vxsat_set`` has been written. Scalar stores leave the core when they
retire, which satisfies the store-buffer rule for vector memory instructions.

5.3 Vector sequencer
--------------------

The sequencer implements the Zve64x subset of RVV 1.0 at VLEN 256 and ELEN 64,
LMUL 1/8 to 8, masking, agnostic policies (agnostic elements are left
undisturbed), segment, whole-register, mask and fault-only-first memory
instructions. ``vmulh`` variants and ``vsmul`` are not provided at SEW 64. It
queues at least four dispatched instructions and issues in order to three
groups: load, store and arithmetic. Each group is pipelined across
instructions. The arithmetic group issues the next instruction's first element
group in the cycle after the last element group of the previous one. The load
and store groups are bounded by the 16 remote requests of section 5.5, not by
instruction slots, so a stream of one-request loads (``vle64.v`` at LMUL 2 is
one 64-byte request) keeps 16 requests in flight.

An element group is the 64-bit word of one register in every lane. The
scoreboard has eight entries. Each keeps, for an instruction in flight, its
register groups and a count of element groups written. A consumer may process
element group g once its producer has written g, which gives chaining at
element-group granularity and also resolves WAR and WAW hazards.

Instructions get identifiers 0 to 31 in dispatch order, and identifier i uses
entry ``i mod 8``. An instruction is accepted from the core only once its
identifier has come back, and allocated only once its entry is free.
Identifiers come back in program order.

A remote unit-stride load that passed the core's range check and has one
field (including whole-register and mask loads) gives up its entry once its
command is sent and keeps only its identifier. A load from the TCM needs no
remote request and keeps its entry, so that it is sent early and each of its
register writes waits for its own grant, which the FIR kernel needs. Its destination registers are then
held by one pending-write bit per register, which is counted with every
entry's own pending writes. The following rules keep the hazards that the
entry kept:

* Such a load is sent only when no older instruction in flight still reads or
  writes its destination registers. At most one sent load therefore owes a
  register, and every instruction that meets a pending-write bit is younger
  than its load, so the load itself needs no grant.
* An instruction that writes a register issues only when no older load or
  store still owes a read of it. Every load or store that owes a read (store
  data, index registers) keeps its entry until the load-store unit reports it
  done. v0 of a masked access is taken with the command.
* The load-store unit releases each destination register of such a load in
  the cycle its data is written, and every register left unwritten (below
  ``vstart``, past the tail, fully masked) when the instruction ends.
* A load that keeps its entry and has one field writes its registers in
  element order, and the grant to write register k releases the registers
  below k. Segment loads fill their registers out of order, so they release
  them only when they end. The unit reports an instruction done when it
  retires, which releases every register still held, also after a trap, a
  fault-only-first trim or a fully masked register. A fault is held until
  then, so the core takes the trap after the release.

The load-store unit names each load write, store-data read and index read
one cycle ahead, and the sequencer grants it from a register in the next
cycle. A register that is free of older accesses stays free, so a grant
decided a cycle early still holds. A load write that is refused is asked for
again by the sequencer from its own copy of the name, while the load-store
unit holds the write.

An instruction with no body element (vl of zero, or
``vstart`` not below vl) passes through the lanes as one empty micro-op, so its
completion is seen like that of any other. A masked instruction never reads v0
as data or index, because such an encoding reads v0 at two element widths and
is illegal in D. v0 is rearranged to the mask layout before a masked memory
command goes to the VLSU, which takes the mask with the command.

5.4 Vector lanes and cross-lane unit
------------------------------------

Each of the four lanes holds 64 bits of every vector register. Element i lives
in lane ``i mod 4``, so widening and narrowing stay in the lane. A lane holds
its VRF slice in flip-flops (32 by 64 bits, with ports for one arithmetic, one
load and one store instruction per cycle), a 64-bit SIMD ALU for SEW 8 to 64,
two 32-bit multiply-accumulate slices, an iterative divider and the
fixed-point unit (saturating add and subtract, averaging add and subtract,
``vsmul``, ``vssrl``, ``vssra``, ``vnclip`` and ``vnclipu`` with the four
``vxrm`` modes, setting ``vxsat``). The MAC unit completes two element MACs per
lane per cycle for SEW up to 32, so the peak is 8 MACs per cycle per tile.

Because element i sits in lane ``i mod 4``, the bytes of a register are placed
differently at each element width. The sequencer keeps a 3-bit layout tag per
vector register, set to the width of the last instruction that wrote the whole
register. Besides the four element widths there is a mask layout, in which
mask bit i sits in lane ``i mod 4`` at bit ``i / 4`` of the lane word. The mask
of element i is therefore always in the lane that computes element i, so
masking, compares, carries, merges and mask logic stay inside a lane. When an
instruction reads a register in a layout other than its tag, or writes only
part of it (masked, tail-undisturbed or ``vstart`` above zero) in another
layout, the sequencer first passes the register through the cross-lane unit,
which rearranges it and updates the tag. Whole-register moves, loads and
stores use the tag of their source.

RVV 1.0 lets a destination register also be a source of another element
width: the top registers of a widening or extension destination over its
narrow source, and the lowest registers of a narrowing or mask destination
over its wide source. Such a register is kept in the source layout while the
instruction reads it. Before the instruction issues, the cross-lane unit
passes the register through a relayout that also writes its value in the
destination layout to a save slot in every lane. Each lane has four save
slots of 64 bits, selected by the register number modulo 4, which covers the
four registers that can overlap at most. A micro-op that writes such a
register takes its accumulator from the slot, and writes every bit from its
first slot upward, taking the bits of inactive and tail elements from the
slot. The register is therefore complete in the destination layout once the
instruction has written it, and consumers chain on it as usual. The slots
hold one instruction at a time, so a second instruction of this kind waits
in dispatch until the first has retired.

The cross-lane unit (``jv_vxlane``) handles slides, ``vrgather``,
``vrgatherei16``, ``vcompress``, reductions, ``vmv.x.s`` and ``vmv.s.x``,
``vcpop``, ``vfirst``, ``vmsbf``, ``vmsif``, ``vmsof``, ``viota``,
whole-register moves and the layout rearrangement. It runs one instruction at
a time through one VRF read and one VRF write port into the lanes. Each lane
returns read data from a register one cycle after the read.

Slides, whole-register moves and relayouts stream through a byte rotator
(``jv_vxlane_slide``). Every cycle one source register is read, turned into
memory byte order and rotated by the offset within its 32 bytes. A
destination register takes its lower bytes from the rotated register read
before and its upper bytes from the current one, and it is written in the
next cycle with byte enables for the body, the mask and the offset. Source
bytes at or past VLMAX read as zero, and the scalar of ``vslide1up`` and
``vslide1down`` is put in at its element. Destination registers are written
in ascending order, each after the sources it needs have been read, so a
``vslidedown`` whose destination is its source is correct. A whole-register
move or relayout has no offset, so it skips the set-up cycle of a slide and
reads its first register in the cycle after the command is taken. Each
destination register then comes from one source register.

Integer reductions (``jv_vxlane_reduce``) read vs1 and the old destination,
then one source register per cycle. Each lane folds its 64-bit word into an
accumulator of its own in SIMD at the destination width, with inactive and
tail elements replaced by the identity of the operation. A widening sum
extends both halves of the word and adds them to the accumulator through a
carry-save row, so that a cycle holds one carry chain. After the last
register the accumulators are folded, one step per cycle: lanes 2 and 3 onto
lanes 0 and 1, lane 1 onto lane 0, then the upper half of the word onto the
lower half down to the element width. Element 0 of vs1 starts the accumulator
of lane 0. A reduction or ``vmv.s.x`` reads its old destination in the layout
it holds and writes the whole register back in the new layout, so a
destination that is also part of a source group needs no rearrangement of its
own.

Gathers and ``vcompress`` produce one element per cycle. The register that
holds the source element is read in the element's cycle. In the next cycle
the byte rotator of the slide path turns the read data so that the element
sits in its lowest bytes, and the element is put into an output register, which is written to the VRF when a result for another destination
register arrives and at the end. ``vrgather.vv`` and ``vrgatherei16`` keep
one index register in the unit and take the index of the next element from
it while the current element is read. Each new index register costs three
cycles. The mask instructions (``vcpop``, ``vfirst``, ``vmsbf``, ``vmsif``,
``vmsof``, ``viota``) load their source mask register and go through it one
element per cycle.

The table below gives the occupancy of the unit per instruction, from the
cycle the command is taken to the cycle of its completion. R is the number of
registers of the source group (1 for fractional LMUL), n the number of
elements from ``vstart`` (0 for ``vcompress`` and the mask instructions) to
vl, and k the number of index registers read.

.. list-table:: Cross-lane unit occupancy
   :header-rows: 1
   :widths: 44 20 36

   * - Instruction
     - Rate
     - Cycles
   * - ``vslideup``, ``vslidedown``, ``vslide1up``, ``vslide1down`` (all
       operand forms)
     - 1 register per cycle
     - R + 6
   * - ``vmv<nr>r.v``, relayout (also with a save slot write)
     - 1 register per cycle
     - R + 4
   * - ``vredsum``, ``vredand``, ``vredor``, ``vredxor``, ``vredminu``,
       ``vredmin``, ``vredmaxu``, ``vredmax``, ``vwredsumu``, ``vwredsum``
     - 1 register per cycle
     - R + 11 at a 64-bit destination, one more for each halving of the
       destination width
   * - ``vrgather.vx``, ``vrgather.vi``, ``vcompress.vm``
     - 1 element per cycle
     - n + 6 (``vcompress.vm``: n + 7)
   * - ``vrgather.vv``, ``vrgatherei16.vv``
     - 1 element per cycle
     - n + 6 + 3 k
   * - ``viota.m``, ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``
     - 1 element per cycle
     - n + 7
   * - ``vcpop.m``, ``vfirst.m``
     - 1 element per cycle
     - n + 6
   * - ``vmv.x.s``, ``vmv.s.x``
     - single element
     - 5

The sequencer adds one cycle between two cross-lane instructions. Measured
by ``make test`` (``vec_rate_group``, 2x2), eight ``vredsum.vs`` at LMUL 8
and SEW 16, each reading the result of the one before, take 183 cycles and
eight such ``vslidedown.vx`` at LMUL 8 take 122 cycles, with a fence and two
counter reads. In ``vec_rate_seg_reduce_slide`` a ``vredsum.vs`` takes 33.0
cycles because its timed loop also holds the relayouts of both source groups
from SEW 8, one register at a time, and a ``vslidedown.vx`` takes 15.4
cycles.

5.5 Vector load-store unit and TCM
----------------------------------

The TCM has eight banks of 256 rows by 256 bits, interleaved on address bits
7:5. The RAMs have no write mask, so partial writes are read-modify-write. The
TCM serves the VLSU and the scalar LSU with per-bank arbitration. The scalar
port takes a request whenever its ready flip-flop is set. A request whose
bank is held by a read-modify-write waits in a skid register for at most two
cycles, which closes the scalar port and keeps the vector port off that bank,
so each bank sees both ports in acceptance order. A scalar request is
answered two cycles after it reaches its bank, which is two to four cycles
after acceptance. Unit-stride accesses move 32 bytes per cycle from any
element-aligned address. Strided and indexed accesses move up to four
elements per cycle, fewer on bank conflicts.

A unit-stride segment access that passed the core's range check moves as one
stream of 32-byte chunks, like a unit-stride access. The stream is cut into
windows of nf + 1 chunks, which hold exactly one register of every field. A
load collects a window and then writes its field registers, one per cycle,
while the next window is read. A store reads the field registers of a window,
one per cycle, and writes the chunks of the window before while it reads the
next one. Its first window is therefore read before any chunk is written, and
its last window is written after all reads. Every other segment access moves
one element per cycle, and a checked segment store first checks every field
of a segment (a probe) before it writes the segment. The rate of each access
as built is given in the table below. The TCM figures assume no bank conflict
with the scalar port.

.. list-table:: Load-store rates
   :header-rows: 1
   :widths: 46 54

   * - Access
     - Rate
   * - Unit-stride, whole-register and mask access with the range check passed
     - 32 bytes per cycle, one aligned 32-byte chunk per cycle plus one chunk
       when the base is not 32-byte aligned
   * - Unit-stride segment load with the range check passed
     - 32 bytes per cycle, one chunk and one field register write per cycle
   * - Unit-stride segment store with the range check passed
     - 32 bytes per cycle after the first window, nf + 1 cycles of reads
       before the first chunk is written
   * - Unit-stride access with one field and no range check
     - up to four elements per cycle
   * - Mask access with no range check
     - one byte of mask bits per cycle
   * - Strided and indexed access with one field
     - up to four elements per cycle
   * - Strided and indexed segment load, and unit-stride segment load with no
       range check
     - one element per cycle
   * - Strided and indexed segment store, and unit-stride segment store with
       no range check
     - one element per cycle after a probe of every field of the segment, so
       one element every two cycles

Eight back-to-back ``vlseg2e16.v`` at LMUL 4 from the TCM (64 element groups)
take 158 cycles and eight ``vsseg2e16.v`` 183 cycles, measured by
``vec_rate_group`` with ``make test``. A mask load that writes only some bits
of a lane byte (``vl`` not a multiple of 32) reads the register first through
the store data port, which adds one cycle to its last write.

An indexed load whose destination shares registers with its index group
(the lowest registers of a wider index group, or a narrower index group in
the highest registers of the destination) finds those registers in the index
layout, while the sequencer tags them with the data layout. Every write to
such a register is therefore a whole register. The bytes the load keeps
(inactive, tail, below ``vstart``) are read through the store data port and
moved from the index layout to the data layout. A shared register that the
load does not reach at all is rewritten in the same way before the load
ends, so a trap, a full mask or a short ``vl`` also leave it consistent with
its tag.

Remote unit-stride accesses, segment streams included, are split into
aligned 64-byte requests of two chunks each. Remote
strided and indexed accesses send one request per element and merge
neighbours in one 64-byte word. At most 16 remote requests are outstanding per
tile. They are one pool shared by loads and stores (the NI's 16 VLSU tags),
taken by as many consecutive memory instructions as they come from. The unit
holds 16 instructions, each from acceptance until its last response is
written (loads) or its last request is sent (stores). Responses return in
order and are written to the VRF in element order, segment streams window by
window.

5.6 Network interface
---------------------

The NI accepts requests on three requester ports (``jv_mem_if``): the
instruction cache (``icache_mem``, ``DATA_W`` 64, reads only), the scalar LSU
(``lsu_mem``, ``DATA_W`` 64) and the VLSU (``vlsu_mem``, ``DATA_W`` 512). A
request is taken when ``req_valid`` and ``req_ready`` are both high.
``req_ready`` comes from a flip-flop in the NI and can be high without a
request, and it is low in reset and in the first cycle after it. Write data
and operands sit in their natural byte lanes of the ``DATA_W``-wide aligned
block holding the address, and ``req_wmask`` marks the bytes to write. Each
response beat is passed to the requester with the network's beat, data and
status, and ``rsp_last`` marks its last beat. The requester may hold
``rsp_ready`` low.

The NI checks each request against the tile's configuration. A failing request
gets one ``ST_ERR`` response in its turn and sends no packet. A passing one
gets the bank and row or the DRAM address (section 3), the partition id, the
epoch and a tag, and reorder space is allocated before it is sent. The NI has
16 tags for the VLSU, two for the instruction cache and four for the scalar
LSU. Requesters that present requests in the same cycle are taken round
robin. Each request VC has its own injection queue, and requests of one VC are
injected in the order the NI accepted them, whichever requester they came
from. A request on one VC never waits for a request on the other. The VC is a
function of the destination (VC 1 for the system port, VC 0 for the banks and
the synchronization unit), so requests to one destination keep their
acceptance order. A request is taken only while its VC can hold the whole
packet in its credits and free queue entries, less the flits that the
packetizer still owes that VC, because the packetizer is shared and must never
wait on a VC that the network holds back. The packetizer then waits at most
three cycles for a queue entry. Responses are reordered by tag and returned
to each requester in its issue order, the oldest bypassing the buffer when it
arrives in order. Synchronization accesses are non-posted and a tile has at
most one outstanding.

The injection queues of ``jv_ni_req`` have the depths below, in flits. A flit
bypasses its queue when the queue is empty and no other queue sends.

.. list-table:: NI injection queues
   :header-rows: 1
   :widths: 16 24 14 46

   * - VC
     - Parameter
     - Depth
     - Traffic
   * - 0
     - ``VC0_QUEUE``
     - 3
     - Banks and synchronization unit
   * - 1
     - ``VC1_QUEUE``
     - 1
     - System port (DRAM window)

The NI holds the tile's configuration (partition, bank count and list, DRAM
base and size, epoch) loaded by the partition controller. A configuration that
changes the partition, bank list or DRAM window invalidates the instruction
cache before the epoch is acknowledged. The NI reports quiesced when the core
has stopped at an instruction boundary, the vector unit is idle, no tag is
outstanding and every buffer is empty.

5.7 Unit boundaries
-------------------

Inside the tile a path between registers may cross at most one unit
boundary, which needs a register on at least one side of every interface.
The table below gives that register for each interface. A request into the NI passes a
skid buffer (``jv_ni_slice``) whose ``req_ready`` is a flip-flop that is set
while its one entry is empty and the port has a tag free for the next cycle.
A request goes straight through the empty buffer and waits in it only when
the NI's arbiter does not take it, so the buffer adds no cycle and a requester
can still send one request per cycle. A waiting request goes to the arbiter
ahead of every request on its VC taken after it, so the requests of each VC
are still injected in the order the ports took them. Requests taken in the
same cycle are ordered by the arbiter.

.. list-table:: Registered side of each tile interface
   :header-rows: 1
   :widths: 34 22 44

   * - Interface
     - Registered side
     - Register
   * - Instruction cache request (``icache_mem``)
     - Both
     - Refill state and line address in the cache, ``req_ready`` from the
       NI skid buffer
   * - Scalar LSU request (``lsu_mem``)
     - NI
     - ``req_ready`` from the NI skid buffer
   * - Scalar TCM request (``tcm``)
     - TCM
     - ``req_ready`` from a flip-flop, cleared while a request waits in the
       scalar skid register or a vector request that lost its bank to the
       scalar port waits
   * - VLSU request (``vlsu_mem``)
     - Both
     - Request register in the VLSU issue stage, ``req_ready`` from the NI
       skid buffer
   * - Responses of all three requester ports
     - NI
     - Output queue of each reorder buffer drives ``rsp_valid`` and the
       response fields, ``rsp_ready`` ends in its counters
   * - VRF write port of the VLSU (``vlsu_ld``)
     - Both
     - Write register in the VLSU, loaded with the sequencer's grant, and the
       VRF flip-flops
   * - VRF write side of ``vxl``
     - Lane
     - VRF flip-flops
   * - VRF read ports of the VLSU (``vlsu_st``, ``vlsu_ix``)
     - Both
     - ``rd_en`` and ``rd_reg`` from flip-flops in the VLSU, ``rd_data``
       from a read register in the lane
   * - VRF read port of the cross-lane unit (read side of ``vxl``)
     - Lane
     - ``rd_data`` register in each lane, loaded when ``rd_en`` is high,
       one cycle after ``rd_reg``
   * - Register names of ``vmem`` (``lw_req``, ``ix_req``, ``sr_req`` with
       their ids and registers)
     - Both
     - Name registers of the load write and the store data read in the
       VLSU, and grant registers in the sequencer, which take the busy state
       of the named register. The index name is formed in the VLSU from
       registers of address generation.
   * - Register grants of ``vmem`` (``lw_gnt``, ``ix_gnt``, ``sr_gnt``)
     - Sequencer
     - Flip-flops, each for the name of the cycle before
   * - Check report of ``vmem`` (``chk_*``)
     - VLSU
     - Report register, loaded a cycle after the check or the retire
   * - Vector dispatch (``vdisp``), ``ready``
     - Sequencer
     - Acceptance flag of the dispatch buffer
   * - Vector dispatch (``vdisp``), completion (``mem_*``)
     - Both
     - Registers in the sequencer loaded from ``vmem.chk_*``, and registers
       in the core ahead of W
   * - Vector dispatch (``vdisp``), ``xres``, ``vxsat_set`` and ``bus_err``
       with its kind and second-error flags
     - Sequencer
     - Registers loaded from the cross-lane unit, the lanes and the VLSU
   * - Vector dispatch (``vdisp``), ``idle`` and unsent flags
     - Both
     - The VLSU's ``idle``, ``ld_unsent`` and ``st_unsent`` are registered
       in the sequencer before they join its own state. The core samples
       both unsent flags before the W-stage and M-stage order holds
   * - Vector dispatch (``vdisp``), ``remote_below_limit``
     - Both
     - Room flag of the sequencer, sampled again in the core
   * - Tile stop report (``tcfg.stopped``)
     - Core
     - The vector unit's ``idle`` is sampled in the core

The lane loads the read register of a VLSU port with the register named by
``rd_reg`` in every cycle in which ``rd_en`` is asserted, so the data arrives
one cycle after the read. An item that needs store data waits in a read
queue of two entries between the check and issue stages of the VLSU. Its
read is named from the name register in the cycle after it enters the
queue, is granted and read by the lanes in the next cycle, and the item
moves to issue in the cycle of its grant, where it finds its data at the
lane outputs. An item that cannot move then keeps its data in its queue
entry. Names leave one per cycle, so a store keeps one item per cycle and
takes one cycle longer than with a name formed in the check stage. Items
that need no store data skip the queue unless an older item waits in it.

The sequencer asks again for a refused read from its own copy of the name
for as long as ``sr_req`` stays high, and the names the VLSU makes meanwhile
are not taken. Merge reads of the return stage go before store reads,
because the return stage may hold the oldest instruction. A store read that
is refused while a merge read waits may be waiting for that very load, so
the VLSU withdraws it by holding ``sr_req`` low for one cycle and names the
merge read next.

Address generation keeps its own copy of the command it works on, loaded when
the command starts. It moves the indices of a group of four elements into its
own queue of two groups, one group ahead of the addresses it forms, so the
index select and the address add fall in different cycles. The queue is filled
without regard to the mask, and it costs each indexed access one cycle at its
start.

Index registers are read by the lanes in the cycle after they are named,
which is the cycle of the grant, and the data is kept only if the grant is
high. Address generation takes its indices from three entries in the VLSU or
from the lane outputs in the cycle the data arrives. While it asks for
register r, registers r + 1 and r + 2 are named when they are neither held
nor on their way, so a register that serves one item per cycle is ready in
time.

A load write moves from the return stage into the name register, which
names it to the sequencer, then into the grant register, where its grant
arrives in the next cycle, and leaves the VLSU from its write register one
cycle after the grant. A load write therefore reaches the VRF three cycles
after it leaves the return stage. The release of a register that a
unit-stride load completes (``wr_rel``) travels with its write. The end of a
load follows its last write through the name register as a marker that names
nothing, and the load is done in the cycle that its last write reaches the
lanes.

The check report (``chk_*``) leaves a register one cycle after the check
stage decides it, and a fault one cycle after its instruction retires.

One open point remains. The index name (``ix_req``, ``ix_id``, ``ix_reg``)
is formed in the VLSU through the index window logic and is not yet a
register.

The status that the VLSU, the cross-lane unit and the lanes send to the core
crosses the sequencer, and the core's own inputs from the sequencer reach its
fetch stage, its TCM request and the NI. Each such path is cut by a register,
which delays the event by one cycle. The table below gives the cycles added
against the same design without these registers, not counting the registers
that the VLSU places on its own outputs.

.. list-table:: Cycles added by the boundary registers
   :header-rows: 1
   :widths: 34 12 12 42

   * - Register
     - Unit
     - Cycles
     - Delayed event
   * - Check result (``mem_*``)
     - Sequencer
     - 1
     - Retirement, trap or trim of a memory instruction dispatched without
       ``range_ok``
   * - Check result ahead of W
     - Core
     - 1
     - The same, so such an instruction leaves W two cycles later in all
   * - ``xres_valid`` and ``xres``
     - Sequencer
     - 1
     - Retirement of ``vmv.x.s``, ``vcpop.m`` and ``vfirst.m``
   * - ``vxsat_set`` and ``bus_err`` with its flags
     - Sequencer
     - 1
     - The ``vxsat`` write and the bus-error interrupt, and with them ``idle``
   * - VLSU ``idle``, ``ld_unsent`` and ``st_unsent``
     - Sequencer
     - 1
     - Release of scalar accesses, fences, interrupts and stops after the
       VLSU's last request or last activity
   * - ``vstore_unsent`` ahead of the M-stage hold
     - Core
     - 1
     - A TCM load behind a vector store
   * - ``remote_below_limit``
     - Core
     - 1
     - Dispatch of a vector memory instruction once the room flag rises
   * - ``idle`` ahead of ``tcfg.stopped``
     - Core
     - 1
     - The stop report to the NI

Because the VLSU's flags now reach the sequencer's output a cycle late, the
sequencer counts a load or store as unsent, and itself as busy, for the two
cycles after it sends the command. This covers the VLSU whether it raises its
flags one or two cycles after it takes a command.

One open point remains. The store-data name (``sr_id``, ``sr_reg``) is
selected in the VLSU with ``sr_gnt``, because a refused read is named again
from the read stage, so that path starts and ends in the sequencer and
crosses the boundary twice. The load write avoids this with the sequencer's
own copy of the name, which the store-data read does not yet have.

6 Shared-Memory Bank
====================

A bank holds 2048 words of 512 bits in sixteen 8 KiB RAMs. One RAM access
serves a 64-byte read or write. Partial writes, AMOs and successful SCs are
read-modify-write. The bank processes requests in arrival order through an
input queue of 16 request heads, with the write data of four requests held
separately. Requests reach a bank on VC 0 only, and the bank buffers four
flits of that VC. The response port sends one flit per cycle, so a bank peaks
at 16 bytes per cycle and the array at 256.

Every request passes the five stages below. The oldest request issues in
stage I when its write data is complete, a response slot is free, no write to
its word is in stage A or R and no write-back holds the RAM port in stage X.
A head that arrives while the input queue is empty issues in the cycle it
leaves the router's output register, so an unloaded read sends its first
response flit into the router input two cycles after it reaches the bank.

.. list-table:: Bank pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - I
     - Decode of the oldest request, hazard and slot checks, reservation
       update, and the RAM access register loaded for a read
   * - A
     - RAM read from the access register
   * - R
     - Row select on the RAM output, response formed and sent or queued, word
       registered for stage X
   * - X
     - AMO or merge of the write data into the word, and the access register
       loaded with the write
   * - W
     - RAM write from the access register

Every RAM pin is driven by a flip-flop of the access register, which holds
one enable per RAM row, the write enable, the address and the 512-bit word.
Every write, including a write of the whole word, is formed in stage X and
performed in stage W, so a younger request to a word waits while a write of
it is in stage A or R and then reads the written word. The issue of a request to another word
continues beside it, except in the cycle in which stage X takes the access
register. The response is formed from the RAM output without a register,
through the row select and the response multiplexers into the response queue
or through the stop into the router's input buffer. This path is timed in the
node runs (Julier-VPU Implementation, section 4.2).

The bank holds four response slots. A slot is taken at issue and freed when
the last flit of its response has left, which covers the two stages before
the response queue and keeps one flit per cycle leaving at the two-cycle
latency of stages A and R.

All RV64A AMOs in ``.w`` and ``.d`` form execute at the bank, with ``.w``
chosen by size 4. The bank keeps one reservation per tile on a 64-byte word
(section 5.2 of the interface specification). It compares the partition of
each request with its owner when the request's head arrives at the bank, so
a request already queued when the owner changes completes under the old
owner. A mismatch, or any request that arrives while the bank has no owner,
is answered with ``ST_ERR`` and no effect. The epoch in the head is not
compared. An assertion flags an ownership error, because correct sequencing
never causes one.

7 Partitioning
==============

The partition table has 8 entries at 4x4 and 4 at 2x2. An entry holds a valid
bit, the member tiles, the bank count and list, and the DRAM base and size.
Per tile the table also holds a power state and an action after a move. The
host writes a shadow copy and commits it, and every accepted commit starts a
new epoch. The commit sequence validates, classifies the affected tiles,
quiesces them, waits for their drain, switches the epoch and then gates or
releases them. Unaffected tiles, partitions and DMA channels see no stall.
The registers, the sequence, the gate handshakes and their bounds are
specified in "Partitioning and live reconfiguration".

After array reset the active table holds partition 0 with every tile, every
bank in node order and a DRAM window at AXI address 0 of 2 GiB.

8 Synchronization Unit
======================

Each partition has four barriers and four mailboxes of eight 64-bit words. A
barrier's participants default to every member of the partition. A tile
arrives with a load from its barrier address, and the load returns the
barrier's generation count when the last participant arrives. A receive from
an empty mailbox or a send to a full one parks in a pending table with one
entry per tile. The partition of a request is taken from the unit's own copy
of the table. Every request gets exactly one answer, done or retry for a
draining tile. Membership changes only at the switch, and a barrier that loses
a member completes then if every remaining participant has arrived. When a
completion and a withdrawal meet in one cycle, the completion wins.

The unit takes a request flit in every cycle and returns its credit in the
next, so its request input never stalls. A parked access holds only the entry
of its own tile, and the requests of other tiles are executed while it waits.
Requests of every partition pass one execution stage, one per cycle. The word
of a parked send that a receive has released is written to the mailbox RAM in
the next cycle in which no send or receive uses the RAM, and its answer
follows. Answers leave through one response output, which sends one answer in
every cycle in which the response link has a credit. It chooses in round-robin
order among the tiles whose answers are ready, so a ready answer lets at most
``N_TILES - 1`` answers to other tiles go first.

9 System Port
=============

The system port is an endpoint at node 0. Tile requests to the DRAM window
become AXI4 transactions (section 2 of the interface specification). A table
of outstanding transactions keeps same-address order between the independent
read and write channels. Read data has buffer space reserved before the read
is issued, so ``rready`` is never low. The DMA engine has four channels, each
bound to a partition, moving 64-byte words between that partition's DRAM and
shared windows with bounds checked before start. The AXI4-Lite subordinate
holds the identification, configuration, interrupt, tile control, partition,
DMA and host mailbox registers.

10 Clock and Reset
==================

There is one clock. ``rst_ni`` is synchronized by ``jv_rst_sync`` and every
flip-flop has a synchronous reset. The array reset resets every domain. A tile
reset, applied only by the partition controller, resets one tile domain.
While logic is in reset, the port in front of it accepts nothing. Control
state is reset and RAM contents are not. Section 9 of the interface
specification gives the details.

11 Budgets
==========

The budgets below are the architecture's design targets. They are not
measured figures.

.. list-table:: Unloaded 64-byte read from the farthest bank (tile (0,0) to node (3,3))
   :header-rows: 1
   :widths: 70 30

   * - Segment
     - Cycles
   * - NI and stop to router input
     - 2
   * - Request network, 7 routers
     - 14
   * - Stop to bank, RAM read, head flit to router input
     - 3
   * - Response network, 7 routers, head flit
     - 14
   * - Three more data flits
     - 3
   * - Stop and NI to requester, last beat
     - 2
   * - Total (target 40)
     - 38

At 70% of peak bank bandwidth under uniform random reads each bank sends 0.7
flits per cycle and the busiest response links run at 70%. Each tile must
deliver 11.2 bytes per cycle. With 256 reads in flight at 2.8 reads per cycle
a loaded round trip of 91 cycles is allowed, against an unloaded mean of about
24. This is why the load group keeps 16 reads per tile in flight even when each
load instruction is one 64-byte read. Four instruction slots would cap such a
stream at four reads per tile, 33% of peak at the 49-cycle round trip measured
under this load.

The 64-tap int16 FIR issues one ``vle16`` and one ``vwmacc.vx`` per tap at
LMUL 4 (8 MAC cycles), and the 85% target allows 1.4 idle MAC cycles per tap.

A move of four tiles is budgeted at 800 cycles of drain (320 element requests
at 16 outstanding) plus 64 cycles of sequence, against the 2,000-cycle target,
for tiles that hold memory work only. Queued arithmetic adds to the drain of a
tile. At most seven arithmetic instructions are committed on a tile: two in
the dispatch buffer, four in the operand queue and one executing. The longest
is a divide at LMUL 8 and SEW 8, whose 8 element groups take 80 cycles each
(eight elements of 10 cycles in the iterative divider), 640 cycles in all.
Gathers and compresses at LMUL 8 produce one element per cycle, at most 256
cycles. The drain of a tile is therefore bounded by 7 x 640 = 4,480 cycles of
arithmetic followed by 800 cycles of memory requests, 5,280 cycles. The move
target is met only for the workload of the requirements.

The cell budgets for ASAP7 after synthesis, macros excluded, are given below.

.. list-table:: Cell budgets
   :header-rows: 1
   :widths: 60 40

   * - Block
     - Cells
   * - Scalar core
     - 60,000
   * - Vector sequencer
     - 30,000
   * - One vector lane
     - 40,000
   * - Cross-lane unit
     - 30,000
   * - VLSU with TCM control (16 outstanding 64-byte responses, segment
       windows)
     - 120,000
   * - NI
     - 30,000
   * - One router
     - 30,000
   * - Bank
     - 20,000
   * - Partition controller
     - 20,000
   * - Synchronization unit
     - 20,000
   * - System port
     - 40,000
