===========================================
Julier-VPU Partitioning and Reconfiguration
===========================================

The partition controller (``jv_part_ctrl``) owns the active partition table of
the array and is the only block that changes it. It reaches every tile, every
bank, the synchronization unit and the system port through point-to-point
sideband interfaces. The host reads and writes its registers through the
AXI4-Lite block of the system port. This chapter specifies the table, the
commit sequence that changes it, the gate handshakes, the tile control
registers, the rules the synchronization unit applies at a switch, and the
protocol models behind these rules. Port lists and the register map of the
other blocks are in the Julier-VPU Interface Specification, the block
structure in the Julier-VPU Architecture Specification.

1 Partition table
=================

1.1 Contents
------------

The table has ``N_PARTITIONS`` entries (8 at 4x4, 4 at 2x2) of type
``part_cfg_t`` and a record per tile. The fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The entry describes a partition.
   * - ``part``
     - 3
     - Partition number, equal to the entry index.
   * - ``bank_log2``
     - 3
     - Log2 of the bank count (0 to log2 of the node count).
   * - ``bank_list``
     - 16 x 4
     - Banks in interleave order. Entries at and above ``1 << bank_log2`` are ignored.
   * - ``dram_en``
     - 1
     - The partition has a DRAM window.
   * - ``dram_base``
     - 40
     - AXI address of the window, aligned to its size.
   * - ``dram_log2``
     - 5
     - Log2 of the window size in bytes (6 to 31).
   * - tile member
     - 1 + 3
     - Per tile, whether it belongs to a partition and to which.
   * - tile power
     - 2
     - Per tile, ``PWR_ON``, ``PWR_CLOCK`` (clock-gated) or ``PWR_POWER`` (power-gated).
   * - tile action
     - 1
     - Per tile, resume or stay halted after the tile is released by a commit.

1.2 Reset table
---------------

After array reset the active table holds the values below, and the controller
drives them with epoch 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reset value
   * - Partition 0
     - Valid, every tile a member, ``bank_log2`` = log2 of the node count,
       ``bank_list[i]`` = i, DRAM window enabled at ``RESET_DRAM_BASE`` with
       size ``1 << RESET_DRAM_LOG2``.
   * - Partitions 1 and up
     - Invalid, every other field 0 except ``part``.
   * - Tiles
     - Powered on, action resume, halted (tile control, section 5).
   * - Banks
     - Owned by partition 0.
   * - Epoch
     - 0.

1.3 Epochs and acknowledges
---------------------------

Every configuration sent to a receiver carries the epoch. A receiver applies
the configuration it holds on its inputs and returns the epoch of what it has
applied on ``ack_epoch``. Every receiver also resets ``ack_epoch`` to 0, so the
controller keeps these rules:

* Epoch 0 is the reset epoch. An accepted commit advances the epoch by one,
  and the counter goes from 255 to 1, never back to 0. A receiver held in
  reset or just out of reset therefore never acknowledges a live epoch by
  accident.
* The reset configuration counts as acknowledged when every registered
  ``ack_epoch`` reads 0 after ``ACK_SETTLE`` (4) cycles out of reset. The
  settle time covers the input and output registers of the sideband, so a
  value read after it reflects the driven configuration.
* At the switch the next epoch is the first value after the current one,
  skipping 0, that no awaited receiver reports on its ``ack_epoch``. A
  receiver left out of many commits still reports the epoch of its last
  configuration, and once the counter wraps to that value it would otherwise
  acknowledge a configuration it has not taken. With 255 live values and at
  most two receivers per node plus two a free value always exists. The search
  takes one cycle per skipped value.
* The controller ignores the acknowledge of a tile while it holds that tile in
  reset.
* While acknowledges are awaited, the driven configuration does not change.

The receivers that must acknowledge a commit are the affected powered tiles,
the banks whose owner changes, the synchronization unit and the system port.

2 Commit sequence
=================

2.1 Overview
------------

The host writes the shadow table (section 6) and then writes ``COMMIT``. The
steps below are the only way the active table changes. Each commit ends with
exactly one interrupt pulse: ``irq_o[0]`` when the new table is in force,
``irq_o[1]`` when the commit was rejected or aborted.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Step
     - Name
     - Action
   * - 1
     - Validate
     - Check the shadow table (section 2.2). On failure: result ``INVALID``,
       nothing changes.
   * - 2
     - Classify
     - Mark affected tiles and DMA channels (section 2.3).
   * - 3
     - Power-up
     - For every tile going from ``PWR_POWER`` to on: keep isolation, hold the
       tile domain in reset, drop ``tile_pwr_req_o``, wait for
       ``tile_pwr_ack_i`` low. On timeout: raise the request again, result
       ``PWR_TIMEOUT``, nothing else changes.
   * - 4
     - Quiesce
     - Raise ``quiesce`` to affected powered tiles, set the draining mark of
       every affected tile in the synchronization unit, hold new starts on
       affected DMA channels.
   * - 5
     - Drain
     - Wait until every affected powered tile reports ``quiesced`` and every
       affected DMA channel reports idle. On timeout: abort (section 2.5).
   * - 6
     - Switch
     - Advance the epoch, make the shadow table active, send the new
       configurations and wait for their acknowledges (section 2.6).
   * - 7
     - Release
     - Release the affected tiles that stay powered, clear the draining marks,
       release the DMA holds.
   * - 8
     - Gate
     - Run the gate handshakes of the tiles that leave ``PWR_ON``
       (section 3). Then report the result.

Unaffected tiles, banks, partitions and DMA channels see no change at any
step: their quiesce, clock enable, isolation, reset and configuration stay as
they were. A ``COMMIT`` written while a sequence runs is answered normally on
the register bus, leaves the running sequence alone and sets the result
``BUSY`` with an error interrupt once the running sequence has ended. The
running sequence still sets its own result and interrupt first, and the
``BUSY`` result and its pulse follow two cycles later. Several ``COMMIT``
writes during one sequence give one ``BUSY`` result. The epoch in
``PART_STATUS`` shows whether the running commit took effect.

The host can end a sequence with ``ABORT`` (section 6). An ``ABORT`` written
after validation and before the switch takes effect in the drain step and
ends the commit as a drain timeout does, with result ``ABORTED``. An
``ABORT`` written while no sequence runs, during validation or after the
switch has no effect, and the running commit completes.

The time a commit spends outside the drain is at most 64 cycles. It is
counted from the cycle in which the AXI4-Lite transfer that completes the
``COMMIT`` write is received to the cycle of the interrupt pulse, less the
cycles in which the drain waits for ``quiesced`` or ``dma_idle`` after the
round trip of section 2.4 and the cycles spent waiting for power
acknowledges. The pulse comes two cycles before ``irq_o`` of the array rises
when its cause is enabled. The bound holds when every receiver acknowledges
within 8 cycles and no epoch value is skipped, and it includes the 16-cycle
reset of a tile reset or power-up.

2.2 Validation rules
--------------------

A commit is rejected when any of these holds in the shadow table:

* Two valid partitions list the same bank, a bank list holds a bank twice
  within its first ``1 << bank_log2`` entries, or lists a bank at or above the
  node count.
* ``bank_log2`` exceeds log2 of the node count, or a valid partition owns no
  bank.
* A tile is a member of an invalid partition.
* A tile is a member of two partitions.
* A DRAM window is not aligned to its size, or ``dram_log2`` is outside 6 to 31.
* A tile has power state 3, or a reset is requested for a tile that is not
  powered on in the active or the shadow table.

The DRAM rule applies only to valid partitions with ``dram_en`` set. A
rejected commit leaves the active table, the epoch and every sideband output
unchanged. It sets the result and clears the reset requests of the shadow
table.

2.3 Affected tiles and channels
-------------------------------

A tile is affected when its partition, power state or reset request changes,
or when the bank set or DRAM window of its old or new partition changes. A
tile that stays gated and only changes partition is affected but is neither
quiesced nor asked to acknowledge, because the controller keeps its
configuration and sends it at power-up. A DMA channel is affected when the
bank set or DRAM window of its partition changes or the partition becomes
invalid. A change of members alone affects no DMA channel.

Two entries of a partition are compared on ``valid``, ``bank_log2``, the
first ``1 << bank_log2`` entries of ``bank_list``, ``dram_en``,
``dram_base`` and ``dram_log2``. The bank list is compared in order, because
the order sets the interleave. A DMA channel is classified by the
``dma_part`` it reports when the commit passes validation.

2.4 Quiesce and drain
---------------------

A quiesced tile stops fetching at the next instruction boundary, lets its
dispatched instructions finish and reports ``quiesced`` once no tag is
outstanding, posted store acknowledges included. The draining mark makes the
synchronization unit withdraw the parked operation of the tile and answer it
with retry, and answer every new request of the tile with retry at once.

Both the quiesce level and the quiesced report pass through the registered
sideband. After raising ``quiesce`` the controller ignores ``quiesced`` for
``QUIESCE_RT`` (6) cycles, the sideband round trip plus one, and likewise
ignores ``dma_idle`` after raising ``dma_hold``. A report older than that may
still show the state from before a previous release, when the tile was idle.

A tile that is clock-gated or power-gated keeps ``quiesce`` raised from the
commit that gated it until the release step of the commit that wakes it.

2.5 Abort
---------

The drain timeout is ``DRAIN_TIMEOUT`` cycles from the end of step 4. The
round trip of section 2.4 counts towards it, so a value below ``QUIESCE_RT``
always ends in a timeout. On
timeout, or on a host ``ABORT`` that reaches the drain step, the controller lowers ``quiesce`` on the affected tiles that are
powered in the active table, clears the draining marks, releases the DMA holds,
powers down again any tile it powered up in step 3 (request raised, no wait),
keeps the old epoch and table, and sets the result ``DRAIN_TIMEOUT`` or
``ABORTED``. A tile powered down again this way is left isolated and in reset
with its clock stopped, so it is power-gated as before. Nothing was withdrawn
that a retry does not restore.

2.6 Switch
----------

The epoch advances and the shadow table becomes the active table in one cycle.
The controller then drives:

* to every affected tile that is powered in the new table, its partition entry
  and the epoch;
* to every bank whose owner changes, the new owner and the epoch;
* to the synchronization unit, ``tile_valid`` (member of a valid partition and
  powered on), ``tile_part``, the draining marks (still set) and the epoch;
* to the system port, every partition entry and the epoch.

A tile that belongs to no valid partition receives the entry of partition 0
with ``valid`` cleared. The sideband to a tile carries its own epoch, so an
unaffected tile keeps the configuration and epoch of the last commit that
affected it. Banks whose owner does not change likewise keep their epoch.

A tile that is reset or powered up by the commit is held in reset for 16
cycles with its clock running, then released. A powered-up tile leaves
isolation in the same cycle as reset, because the isolation cells also clamp
its acknowledge. It comes out halted, takes its configuration and
acknowledges. A tile that wakes from ``PWR_CLOCK`` gets its clock back at the
switch, keeps ``quiesce`` and acknowledges without a reset. The controller waits for every acknowledge of
section 1.3. A powered receiver out of reset acknowledges within 8 cycles, and
the controller has no timeout for this wait.

2.7 Release and result
----------------------

Release comes before any gate handshake, so a slow power switch never holds
the other tiles. Affected tiles that stay powered leave quiesce. With action
0 (resume) the ``halt`` level of the tile is left as it was, so a running
tile runs on and a halted tile stays halted. With action 1 the controller
raises ``halt``. A tile that was reset or powered up stays halted until the
host writes ``START``, and ``RESUME`` has no effect on it. The reset requests
are cleared when the sequence ends. The result is set after the gate
handshakes of step 8, in the cycle of the interrupt pulse. ``OK`` pulses
``irq_o[0]``, and every other result pulses ``irq_o[1]``.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Result
     - Meaning
   * - 0
     - ``OK``
     - The new table is in force.
   * - 1
     - ``INVALID``
     - Rejected by validation. Nothing changed.
   * - 2
     - ``BUSY``
     - Written while a sequence ran. Nothing changed.
   * - 3
     - ``DRAIN_TIMEOUT``
     - Aborted in step 5. The old table and epoch are in force.
   * - 4
     - ``PWR_TIMEOUT``
     - A power-up acknowledge did not come in step 3. Nothing changed.
   * - 5
     - ``GATE_TIMEOUT``
     - A power-down acknowledge did not come in step 8. The new table is in
       force, the tile is isolated with its clock stopped and its power
       request raised.
   * - 6
     - ``ABORTED``
     - Aborted by the host in step 5. The old table and epoch are in force.

3 Gate handshakes
=================

Clock gating requires the tile to be quiesced. The controller drops
``clk_en`` and the tile keeps its state. Power gating follows clock gating:
the controller raises ``iso`` and holds the tile domain in reset, raises ``tile_pwr_req_o[t]`` one
cycle later, and waits up to ``PWR_TIMEOUT`` cycles for ``tile_pwr_ack_i[t]``.
The tiles gated by one commit run their handshakes together, and a missing
acknowledge of one of them ends the wait at the timeout. A tile that goes from
``PWR_CLOCK`` to ``PWR_POWER`` starts at the isolation step. Power-up is step 3 of a
commit: the controller drops the request and waits for the acknowledge to
fall, with the tile isolated and in reset. The switch and release steps then
run the 16-cycle reset with the clock on, deliver the configuration and drop
isolation. The controller keeps the configuration of a gated tile and sends it
at power-up. A gated tile is never a member for the synchronization unit
(``tile_valid`` is 0), so no barrier waits for it.

No response can reach a gated tile, because gating needs the tile quiesced
and quiesce waits for every tag.

A tile whose ``tile_pwr_ack_i[t]`` is still high when the array leaves reset
is held in reset and isolated, as a power-gated tile, until the acknowledge
falls. Reset and isolation end in the same cycle, and the tile comes out
halted with the reset configuration. After the acknowledge falls, the tile
stays in reset with its clock running for one cycle, against at least 16
cycles for a power-up by a commit (Julier-VPU Interface Specification,
section 7). Once the acknowledge has fallen, a later rise does not hold the
tile again.

4 Synchronization membership
============================

The synchronization unit registers ``tile_valid``, ``tile_part``, ``draining``
and ``epoch``. It applies a new configuration in one cycle, two cycles after
the registered epoch changes, so a table that settles one cycle after the
epoch is still taken whole. It then returns the epoch on ``ack_epoch``. A
request handled in the cycle of the switch already sees the new membership.
At that cycle:

* The participants of the open generation of every barrier of a partition
  become the powered members of the partition. A joining tile is a
  participant of the open generation, whether or not arrivals are waiting,
  and a partition that receives its first members starts every barrier with
  all of them.
* No arrival of a tile that is not a participant remains, because every
  affected tile was draining and its arrival was withdrawn.
* A barrier whose participants have all arrived, with at least one
  arrival, completes once.
* A parked access of a tile that is no longer a powered member of the same
  partition is withdrawn and answered with retry. With correct sequencing
  there is none, because such a tile was draining.
* When a completion and a withdrawal meet in one cycle, the completion wins
  and the tile's load completes normally.

Mailbox contents stay with their partition. A withdrawn send was not
enqueued, and a withdrawn receive took nothing.

5 Tile control registers
========================

Each tile has a block of four registers at ``0x1000 + 32 * t`` on the host
register bus. Accesses to the other offsets of a block, to blocks of tiles
beyond the node count and to any address from ``0x2000`` to ``0x2FFF`` not
listed in section 6 are answered with an error and have no effect.

.. list-table::
   :header-rows: 1
   :widths: 10 15 10 65

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - ``START_LO``
     - RW
     - Start address bits 31:0, byte strobes honoured. Reset 0.
   * - 0x04
     - ``START_HI``
     - RW
     - Start address bits 63:32. Reset 0.
   * - 0x08
     - ``CTRL``
     - W1
     - Bit 0 ``START``: the tile loads the start address and runs
       (one-cycle ``start`` with ``start_pc``, ``halt`` dropped). Bit 1
       ``HALT``: raise ``halt``. Bit 2 ``RESUME``: drop ``halt``, the pc is
       kept. Reads return 0.
   * - 0x0C
     - ``STATUS``
     - RO
     - Bit 0 halted (``halt`` raised and the tile reports ``stopped``), bit 1
       quiesced, bit 2 in reset, bits 5:4 power state of the active table.
       Bits 0 and 1 read as 1 while the tile is in reset or gated. Writes
       answer without error and are ignored.

A ``CTRL`` write is refused with an error and no effect when ``HALT`` is
combined with ``START`` or ``RESUME``, when the tile is in reset or gated, or
when a running commit holds ``quiesce`` on it (a tile being moved or reset).
``START`` is also refused on a tile that is not halted. A write whose byte 0
is not strobed does nothing and answers without error. After array reset
every tile is halted.

The register bus accepts one request at a time and answers it in the next
cycle with exactly one response. ``req_ready`` is low during reset and in the
first cycle after it.

6 Partition registers
=====================

The partition registers hold the shadow table and the commit control. The
shadow table is what the next ``COMMIT`` makes active. After array reset it
equals the reset table of section 1.2, and ``SHADOW_LOAD`` copies the active
table into it at any later time. The registers are listed below. Access types
are those of the register map in the Julier-VPU Interface Specification
(section 3.2), and every address is a byte offset on the AXI4-Lite port.

.. list-table::
   :header-rows: 1
   :widths: 24 18 8 14 36

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x2000 + 0x40 p
     - ``PART_CTRL``
     - RW
     - p = 0: 0x001F_0141 (4x4), 0x001F_0121 (2x2). Others: 0
     - Bit 0 ``valid``, bits 6:4 ``bank_log2``, bit 8 ``dram_en``, bits
       20:16 ``dram_log2``
   * - 0x2004 + 0x40 p
     - ``PART_MEMBERS``
     - RW
     - p = 0: every tile (0xFFFF at 4x4, 0x000F at 2x2). Others: 0
     - Bit t: tile t is a member
   * - 0x2008 + 0x40 p
     - ``PART_BANKS0``
     - RW
     - p = 0: 0x7654_3210 (4x4), 0x0000_3210 (2x2). Others: 0
     - ``bank_list`` entries 0 to 7, entry i in bits 4i+3:4i
   * - 0x200C + 0x40 p
     - ``PART_BANKS1``
     - RW
     - p = 0: 0xFEDC_BA98 (4x4), 0 (2x2). Others: 0
     - ``bank_list`` entries 8 to 15
   * - 0x2010 + 0x40 p
     - ``PART_DRAM_LO``
     - RW
     - 0
     - ``dram_base`` bits 31:0
   * - 0x2014 + 0x40 p
     - ``PART_DRAM_HI``
     - RW
     - 0
     - ``dram_base`` bits 39:32 in bits 7:0
   * - 0x2400 + 4 t
     - ``TILE_CFG``
     - RW
     - 0
     - Bits 1:0 power state, bit 4 action (1 stay halted), bit 8 reset
       request
   * - 0x2800
     - ``COMMIT``
     - W1A
     - 0
     - Bit 0 starts a commit
   * - 0x2804
     - ``PART_STATUS``
     - RO
     - 0
     - Bit 0 ``BUSY``, bit 1 ``ACK_WAIT``, bits 6:4 ``RESULT``, bits 15:8
       ``EPOCH``
   * - 0x2808
     - ``DRAIN_TIMEOUT``
     - RW
     - 4096
     - Drain timeout in cycles, bits 15:0
   * - 0x280C
     - ``PWR_TIMEOUT``
     - RW
     - 1024
     - Power acknowledge timeout in cycles, bits 15:0
   * - 0x2810
     - ``SHADOW_LOAD``
     - W1A
     - 0
     - Bit 0 copies the active table into the shadow table
   * - 0x2814
     - ``ABORT``
     - W1A
     - 0
     - Bit 0 aborts the running commit (section 2.1)

Bits not named above read as 0 and ignore writes. ``TILE_CFG`` exists for
tiles below the node count, and the partition blocks for p below
``N_PARTITIONS``. The ``part`` field of an entry always equals its index. A
partition block holds six registers, and its offsets 0x18 to 0x3C are
unmapped. Every other address from 0x2000 to 0x2FFF that is not listed, and
every partition block or ``TILE_CFG`` beyond the built size, answers with an
error, returns zero and has no effect.

The fields of ``PART_STATUS`` are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - A sequence runs, from the cycle after its ``COMMIT`` is accepted to
       the cycle of its last interrupt pulse (the ``BUSY`` pulse included)
   * - 1
     - ``ACK_WAIT``
     - Acknowledges of the current epoch are awaited, after array reset or
       in the switch step
   * - 6:4
     - ``RESULT``
     - Result code of the last commit (section 2.7), 0 after array reset
   * - 15:8
     - ``EPOCH``
     - Epoch of the active table

The following rules apply while ``BUSY`` is set:

* A write to ``PART_CTRL``, ``PART_MEMBERS``, ``PART_BANKS0/1``,
  ``PART_DRAM_LO/HI``, ``TILE_CFG``, ``SHADOW_LOAD``, ``DRAIN_TIMEOUT`` or
  ``PWR_TIMEOUT`` answers with an error and has no effect. Reads are
  answered normally.
* A ``COMMIT`` write answers without error and leads to the ``BUSY``
  result of section 2.1.
* An ``ABORT`` write answers without error and acts as section 2.1 states.

A ``COMMIT``, ``SHADOW_LOAD`` or ``ABORT`` write whose bit 0 is zero, or
whose byte 0 is not strobed, has no effect. ``SHADOW_LOAD`` clears every reset
request. The reset request of a tile is cleared when the commit that reads it
ends, whatever its result. A timeout value of 0 expires in the first cycle
the counter is checked, so the step fails unless its condition already
holds.

7 Protocol models
=================

7.1 Models
----------

Two Murphi models were written before the controller RTL and are run by
``make model`` (``dv/bin/run_murphi``), which compiles each with rumur and
fails unless the verifier finishes within five minutes without error. A
message or event that a state does not expect is an error in both.

``jv_reconfig.m`` is the message model. It holds two tiles (one moves, is
gated or is reset, one stays in partition 0), two partitions, two banks with
one word each, one barrier and one mailbox of depth one per partition, and
one DMA channel bound to partition 0, which a move leaves unaffected and a
bank swap affects. Requests travel in a FIFO per source and destination,
responses in a slot per tag delivered in any order, and every sideband level
is sampled by its receiver after an arbitrary delay. It checks:

* no request, response, sync answer or AMO lost or duplicated, and no access
  overtaking an older store of the same tile to the same bank;
* the ownership check of a bank never fires, for tiles and for DMA;
* an SC succeeds only if the tile's latest LR was to that bank and no write or
  owner change came since;
* every sync request gets exactly one answer, and a barrier completes with
  exactly the powered members of its partition;
* mailbox contents match the sends and receives that were answered;
* unaffected tiles and channels are never quiesced, held or reset;
* no flit is in flight to or from a tile that is gated or in reset;
* progress: once the host stops committing, every powered tile can run
  freely again, the controller returns to idle and DMA can proceed (rumur
  liveness, in the move run only), and no state is without a successor (every
  run).

``jv_bank_rmw.m`` models bank 0 cycle by cycle: input queue, SRAM read stage
(the queue is bypassed when empty), merge stage with the AMO unit, write-back
stage on the single SRAM port, one response flit per cycle with
backpressure, a younger request to a word waiting while an RMW to it is in
the merge or write-back stage, and per-tile LR reservations set in the read
stage and cleared by any write as it reaches the SRAM and by an owner change.
Bank 1 holds one scratch word as an atomic server. Each core keeps the single
reservation address and valid bit of section 8. Every response is compared
with a reference memory updated in arrival order, every SC result with the
reservation rules, and every successful SC with the ISA rule that the hart's
latest LR was to the same word with no write since.

7.2 Results
-----------

The reconfiguration model is checked in five runs, each with a subset of the
commits and of the traffic, and the bank model in one. Every run keeps the
sizes of section 7.1, at which two requests to one word or one barrier can
still collide. The runs differ in the settings below.

.. list-table::
   :header-rows: 1
   :widths: 22 48 12 18

   * - Run
     - Commits and traffic
     - Live epochs
     - Progress check
   * - ``reconfig_move``
     - Tile moves, DMA, AMO, LR/SC, barriers, stores
     - 6
     - Yes
   * - ``reconfig_swap``
     - Bank swaps, DMA, AMO, LR/SC, barriers
     - 2
     - No
   * - ``reconfig_reset``
     - Moves of tile 0 and resets of tile 1, mailboxes, barriers, stores
     - 3
     - No
   * - ``reconfig_abort``
     - Resets of tile 0 with drain timeouts, mailboxes, barriers, stores
     - 3
     - No
   * - ``reconfig_gating``
     - Clock gating, power gating, wake, barriers, stores
     - 4
     - No
   * - ``bank_rmw``
     - Two tiles, every access kind, one data bit per word
     - none
     - Yes

Each run has few live epoch values, but enough that a switch always finds a
free one, which the model asserts. A bank swap awaits every receiver, so all
of them report the current epoch at the next commit and two values are
enough. Fewer values make the counter wrap sooner, which tests the skip rule
of section 1.3 harder. The results below were reported by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 15 35

   * - Run
     - States
     - Time
     - Result
   * - ``reconfig_move``
     - 159,112
     - 22 s
     - No error
   * - ``reconfig_swap``
     - 361,368
     - 23 s
     - No error
   * - ``reconfig_reset``
     - 3,690,589
     - 105 s
     - No error
   * - ``reconfig_abort``
     - 101,783
     - 1 s
     - No error
   * - ``reconfig_gating``
     - 718,023
     - 33 s
     - No error
   * - ``bank_rmw``
     - 966,764
     - 55 s
     - No error
   * - ``plan_join_next_gen``
     - 8,863
     - under 1 s
     - Counterexample D2, as expected
   * - ``plan_pwrup_at_switch``
     - 984
     - under 1 s
     - Counterexample D3, as expected
   * - ``plan_no_round_trip``
     - 9,524
     - under 1 s
     - Counterexample D4, as expected
   * - ``plan_epoch_plus_one``
     - 253,119
     - 2 s
     - Counterexample D5, as expected
   * - ``plan_bank_only_resv``
     - 57,122
     - 1 s
     - Counterexample D6, as expected
   * - ``plan_no_word_wait``
     - 182
     - under 1 s
     - Counterexample D7, as expected

The runs were made on a shared machine under heavy load (load average 25 to
60 on eight cores), several at a time, so the times are upper bounds.
Every run reported its result well within the five-minute limit, so
``make model`` passes. A counterexample variant runs with the settings of the
run it modifies, except that ``plan_epoch_plus_one`` has two live epoch values,
at which D5 appears after three commits (move, reset of tile 1, move). The states of a counterexample variant
are those explored when the error was found, and they vary a little with the
thread schedule. Before these cuts the swap run took 491 s and the reset,
gating and bank runs gave no verdict within 20 minutes.

7.3 What the models leave out
-----------------------------

The progress check is rumur's liveness check, whose final pass runs on one
thread. With it the swap run, already at the size above, was still in that
pass after the five-minute limit with 360,000 states unproved, proving about
100 a second, and the gating run at its earlier size gave no liveness verdict
within 20 minutes. The check is therefore kept only in ``reconfig_move`` and
``bank_rmw``. A sequence
that stops without reaching idle in the other runs is therefore not found
unless it leaves a state without a successor or breaks an invariant. Those
runs also leave out the host stop that the check needs.

Sequences that mix commits of different runs are not explored. Drain timeouts
are explored only with resets of tile 0, so an abort that meets a gated tile
(D1) was found but is not explored after its fix, and aborts of a move or of a
reset of tile 1 are not explored at all. A reset of tile 0 is not explored
together with moves, and resets of both tiles are not explored in one run.
AMOs, LR/SC and DMA appear only in the move and swap runs, where tile 0 makes
AMOs and tile 1 makes LR/SC. Tile 0 posts stores in every run except the swap
run, and the host serves a mailbox only to release a parked tile.
Also left out are DRAM window changes (classified like bank set changes),
invalid commits and commits written while busy (they change no state), host
halt and the halt action after a move, moves of a gated tile, more than one
DMA channel, mailboxes deeper than one, routers and virtual channels (the
network is a FIFO per source and destination), and the exact sideband latency
(a receiver may sample late, and may skip a value). The epoch counter has at
most six live values instead of 255.

The bank model has one access outstanding per tile, two words in bank 0 and
an atomic bank 1. A word holds one data bit, so full and partial stores write
the same value, and a byte merge that takes the wrong lanes from the read data
is not found (an AMO still reads the data through the same path). An owner
change clears the reservations, but the owner itself is not held, because
nothing else depends on it.

8 Decisions forced by the models
================================

Each decision below came from a counterexample. D1 and D5 were found by the
model itself before the fix was made. The others are reproduced by a variant
of a model that restores the rule of the original plan, run by
``dv/bin/run_murphi --plan``, and the variant's name is given.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - No.
     - Counterexample
     - Decision
   * - D1
     - A tile is clock-gated, a bank swap aborts on its drain timeout and
       lowers quiesce on every affected tile, then a wake turns the clock on
       and the tile runs and issues a sync request before its configuration
       is acknowledged.
     - An abort lowers quiesce only on tiles powered in the active table. A
       gated tile keeps quiesce until the release of the commit that wakes it
       (section 2.4).
   * - D2
     - With the plan's rule that a joining tile takes part from the next
       generation: tile 0 moves to partition 1 and back while barrier 0 of
       partition 0 has no arrivals. Tile 1 arrives alone and the barrier
       completes without tile 0, a member (``plan_join_next_gen``).
     - A joining tile is a participant of the open generation of every
       barrier (section 4).
   * - D3
     - With power-up inside the switch: tile 0 is power-gated with a missing
       power-down acknowledge, then woken, and the power-up acknowledge
       times out after the epoch has switched. The sequence ends with
       quiesce and draining marks left on a tile that no commit is handling,
       while the new table counts the failed tile as a powered member
       (``plan_pwrup_at_switch``).
     - Power-up runs before quiesce and a timeout rejects the commit with the
       old table (step 3). For the same reason release comes before the gate
       handshakes (step 7), a choice the model has no variant for.
   * - D4
     - Without the round-trip wait: tile 0 is moved and released, and a
       second move is written before its quiesced report has fallen. The
       drain completes on the stale report while tile 0 runs, and its
       configuration changes under it (``plan_no_round_trip``).
     - The quiesced and idle reports are ignored for the sideband round trip
       after quiesce or hold rises (section 2.4).
   * - D5
     - With two live epoch values in the model: tile 0 is reset, then tile 1
       is reset, then tile 0 is moved. Tile 0
       was left out of the second commit and still reports the epoch of the
       first, which the counter has wrapped back to, so the switch is taken
       as acknowledged and tile 0 is released before it loads its new
       partition. The same happens to a tile woken after many commits.
     - The next epoch skips every value an awaited receiver reports
       (section 1.3).
   * - D6
     - With reservations only in the banks: tile 0 makes an LR to the
       scratch word in bank 1, then an LR to a word in bank 0, then an SC to
       the scratch word. Bank 1 still holds the first reservation and the SC
       succeeds, although the hart's latest LR was to another word
       (``plan_bank_only_resv``).
     - One reservation in the core, set by every LR and cleared by every SC.
       An SC whose address differs fails in the core and never reaches a bank.
   * - D7
     - Without the word wait: a partial store of tile 1 to word 1 is
       followed in the queue by an LR of tile 0 to word 1. The LR reads and
       sets its reservation while the store is in the merge stage, and the
       store's write-back then clears it, although in arrival order the LR
       came after the store (``plan_no_word_wait``).
     - A younger access to a word waits while an RMW to that word is in the
       merge or write-back stage. An LR sets its reservation in the read stage.

9 Implementation status
=======================

The RTL of ``jv_part_ctrl`` builds the partition registers of section 6 and
the commit sequence of sections 2 and 3. It is split into the register block
(``jv_part_regs``), the validator (``jv_part_check``), the sequencer with the
active table (``jv_part_seq``) and the acknowledge and epoch search unit
(``jv_part_ack``).

A bank applies an owner change once its read, merge and write-back stages are
empty. Ownership is decided as the head of each request arrives on the link,
so a request of the old owner still in the VC buffers or the header queue
completes under the old owner after the change, while a request that arrives
later is checked against the new owner. With correct sequencing no such
request exists, because the drain waits for every tag of the old owner. The
unit tests ``smem_owner_change`` and ``smem_owner_change_full`` cover the
queued cases.

The tests are listed in section 10 and the proofs in the Julier-VPU Formal
Proofs, section 6.

10 Test plan
============

10.1 Unit tests
---------------

The unit testbench (``dv/partctrl``) surrounds the controller with models of
the tiles, banks, system port and synchronization unit that register their
configuration and acknowledge after random delays. The tests are run by
``dv/bin/run_tests --bench partctrl``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``partctrl_reset_table``
     - Reset. Every tile, bank, the system port and the synchronization unit
       hold the reset table of section 1.2 with epoch 0, before and after the
       acknowledges are collected.
   * - ``partctrl_ack_wait``
     - One tile, bank, the system port or the synchronization unit reports a
       stale epoch. The controller keeps waiting with its configuration
       unchanged, and stops waiting once the receiver acknowledges. The wait
       lasts at least the settle time after reset.
   * - ``partctrl_tile_ctrl``
     - Start address read back and byte strobes, ``START`` pulses
       ``start`` once with the address and drops ``halt``, ``HALT`` and
       ``RESUME``, ``STATUS`` halted and quiesced bits.
   * - ``partctrl_unmapped``
     - Unused tile offsets, tiles beyond the node count and the unmapped
       offsets of the partition range answer with an error. Writes to
       ``STATUS`` answer without error and change nothing. Refused ``CTRL``
       writes have no effect.
   * - ``partctrl_reset_traffic``
     - Reset lands while a register access waits or its response is due. No
       response comes in reset, the table returns to its reset state, and an
       access presented in the first cycle after reset is answered once.
   * - ``partctrl_random_regs``
     - Random register accesses checked against a register reference.
   * - ``partctrl_part_regs``
     - Reset values and read back of every partition register, refusal of
       shadow writes while busy, ``SHADOW_LOAD`` after a commit.
   * - ``partctrl_validate``
     - One commit per validation rule of section 2.2. Each ends with
       ``INVALID`` and an error pulse, and no sideband output changes.
   * - ``partctrl_move``
     - Tiles move between partitions with unchanged bank sets. Only the moved
       tiles see ``quiesce``, no DMA channel is held, the epoch advances by
       one, the new configurations are acknowledged before release, and the
       time outside the drain is at most 64 cycles.
   * - ``partctrl_bank_swap``
     - Two partitions exchange banks. Every member and the DMA channels of
       both are affected, the banks that change owner receive it, and the
       switch waits for every affected tile and channel.
   * - ``partctrl_drain_timeout``
     - A member never reports ``quiesced``. The commit ends with
       ``DRAIN_TIMEOUT`` after the programmed time, with the old table and
       epoch, quiesce released and the draining marks cleared.
   * - ``partctrl_abort``
     - ``ABORT`` during the drain ends the commit with ``ABORTED`` and the
       old table. ``ABORT`` while idle has no effect.
   * - ``partctrl_commit_busy``
     - ``COMMIT`` during a sequence. The running commit completes, then the
       result is ``BUSY`` with one error pulse.
   * - ``partctrl_tile_reset``
     - A reset request holds the tile domain in reset for at least 16
       cycles with its clock on while no other tile sees a change, and the
       tile comes out halted with its configuration acknowledged.
   * - ``partctrl_power_cycle``
     - Power-gate, clock-gate and wake tiles. The handshakes follow
       section 3, release of a moved tile comes before the gate handshake,
       and a woken tile is reset, configured and left halted.
   * - ``partctrl_pwrup_timeout``
     - Wake a power-gated tile with the power acknowledge held high. The
       commit ends with ``PWR_TIMEOUT`` before any tile is quiesced, with the
       old table and epoch (D3).
   * - ``partctrl_gate_timeout``
     - Power-gate a tile together with a move of another tile, with the
       power acknowledge withheld. The moved tile is released before the gate
       handshake ends, and the result is ``GATE_TIMEOUT`` (D3).
   * - ``partctrl_pwr_ack_reset``
     - The power acknowledge of a tile stays high through array reset. The
       tile is held in reset and isolated with its STATUS reset bit set and
       START refused. Once the acknowledge falls, reset and isolation end in
       the same cycle and the tile is released halted with epoch 0.

10.2 Tests from counterexamples
-------------------------------

Each counterexample becomes a test of the commit sequence.
``partctrl_abort_gated``, ``partctrl_stale_quiesced`` and
``partctrl_epoch_wrap`` run in the unit testbench, and
``partctrl_join_barrier`` at the array level. ``partctrl_pwrup_timeout`` and
``partctrl_gate_timeout`` (D3) are in section 10.1.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``partctrl_abort_gated``
     - Clock-gate tile 1, then commit a bank change of its partition with a
       drain timeout of a few cycles while another member holds a long
       access, then wake tile 1. Tile 1 keeps ``quiesce`` raised through the
       abort and leaves it only in the release step of the wake (D1).
   * - ``partctrl_join_barrier``
     - Tile 4 joins a partition whose barrier 0 has no arrivals. The old
       members arrive. The barrier completes only after tile 4 arrives, once,
       with every member (D2). A second case joins while arrivals wait.
   * - ``partctrl_stale_quiesced``
     - Commit, release, and commit again within the sideband round trip while
       the tile model issues a request in between. The drain waits for the
       new ``quiesced`` (D4).
   * - ``partctrl_epoch_wrap``
     - Run 300 commits that reset tile 1, with tile 0 left out, then move
       tile 0 with its acknowledge delayed. The epoch goes from 255 to 1,
       skips the value tile 0 still reports, and the controller never takes
       the reset acknowledge of 0 (section 1.3, D5). A second run of 254
       commits wraps the epoch again and the move skips the same value.
   * - ``smem_stale_sc`` (bank and core)
     - LR to a lock word in bank 0, SC to a scratch word in bank 1, another
       tile writes the lock word, LR and SC from a second thread on the same
       hart are interleaved. The stale SC fails in the core (D6).
   * - ``smem_rmw_same_word``
     - A partial write or AMO followed at once by a read, LR or SC to the same
       word from another tile, with the response port stalled. Every result
       matches the arrival order (D7).
