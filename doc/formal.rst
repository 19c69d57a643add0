==============================
Julier-VPU Formal Proofs
==============================

1 Proof Setup
=============

The router and the shared-memory bank are proved with SymbiYosys on the
unchanged RTL. Each unit has a harness in ``dv/formal/<unit>`` that
instantiates it at a small size, drives its ports from free inputs, constrains
those inputs with assumptions that model legal neighbours, and states the
properties as immediate assertions or as a clocked ``assert property`` of one
expression. Yosys reads the SystemVerilog with ``read_slang``. The harness
reaches internal state (credit counters, FIFO pointers, pipeline stages) by
hierarchical name, so no RTL carries proof code.

``make formal`` runs ``dv/bin/run_formal``, which starts every task of every
``.sby`` file under ``dv/formal`` at once, each in its own folder of the build
tree, and prints one line per task. A task passes only when SymbiYosys
reports PASS. A failure, an error, an undecided induction or a task that runs
past its time limit fails the target. ``make formal`` gives each task 1,800 s.

Reset is applied in the first cycle only. Every harness tracker resets with
the unit. Storage that the RTL does not reset (FIFO entries, switch registers,
stage data) starts from any value.

Every unit has three kinds of task, described in the table below.

.. list-table:: Task kinds
   :header-rows: 1
   :widths: 14 22 64

   * - Task
     - Engine
     - Result when it passes
   * - ``prove``
     - ``smtbmc yices``, k-induction
     - The properties hold in every reachable state, for any trace length.
       The set includes helper invariants that make it inductive, and each of
       them is itself asserted.
   * - ``bmc``
     - ``abc bmc3`` or ``smtbmc yices``
     - No trace of up to the stated number of cycles from reset violates a
       property. Longer traces are not covered.
   * - ``progress``
     - ``abc bmc3`` or ``smtbmc yices``
     - A wait counter never reaches its bound in a trace of up to the stated
       number of cycles.

2 Router
========

2.1 Configuration
-----------------

The harness ``jv_router_formal`` holds one ``jv_router`` at the position
given below. The ``prove``, ``bmc`` and ``progress`` tasks check the request
router and the ``response_`` tasks the response router (``RESPONSE`` 1),
each at its shipped buffer depth.

.. list-table:: Router proof configuration
   :header-rows: 1
   :widths: 30 20 50

   * - Parameter
     - Value
     - Note
   * - ``MESH_COLS`` x ``MESH_ROWS``
     - 2 x 2
     -
   * - ``X``, ``Y``
     - 0, 0
     - Corner: local, south and east ports built, north and west tied off
   * - ``PAYLOAD_W``
     - 6
     - Carries the flit identity below, never read by the router
   * - ``N_VC``, ``VC_DEPTH``
     - 2, 4
     - From ``jv_pkg``, ``VC_DEPTH`` at the local output
   * - Input depth
     - 3 or 4
     - ``LINK_DEPTH`` for requests, ``RSP_DEPTH`` for responses

The payload of every flit holds its input port, its input VC, a parity bit
that toggles with each packet of that input VC, and a mark bit. The harness
writes these fields itself, so the router sees ordinary data.

2.2 Environment
---------------

Each built input port is driven by a sender model and each built output port
feeds a receiver model.

* A sender starts with as many credits per VC as the input buffers and sends
  a flit only with a credit held or arriving in that cycle.
* On each VC a sender opens a packet with a head, sends body flits without a
  head, closes it with a tail and keeps the destination fixed inside it. A
  response packet is one flit or four.
* A head names a node inside the mesh. Its XY route never leaves by the port
  it came in, and a head from north or south never turns east or west.
* A receiver frees a buffered flit at any time, including one that arrives in
  that cycle, and returns its credit in the next cycle.
* One arbitrary flit of one arbitrary input VC carries the mark. The port and
  VC are free constants.

2.3 Properties
--------------

The router properties and their results are listed below. A bound is in
cycles of ``clk_i``.

.. list-table:: Router properties
   :header-rows: 1
   :widths: 24 50 12 14

   * - Assertion
     - Statement
     - Task
     - Result
   * - ``a_credit_bound``
     - Every output credit counter stays at or below the depth of its
       receiver.
     - ``prove``
     - Proved
   * - ``a_credit_no_underflow``
     - A grant consumes a credit only when the counter is non-zero or a credit
       arrives in that cycle.
     - ``prove``
     - Proved
   * - ``a_credit_conserved``
     - Per output VC, counter plus flits in the switch and output stages plus
       flits held downstream plus credits on the way back equals the depth
       of the receiver.
     - ``prove``
     - Proved
   * - ``a_input_credit_conserved``
     - Per input VC, sender credits plus buffered flits plus credits on the
       way back equals the input depth.
     - ``prove``
     - Proved
   * - ``a_no_flit_without_credit``
     - No flit reaches a receiver whose buffer is full.
     - ``prove``
     - Proved
   * - ``a_vc_kept``
     - Every request flit leaves on the VC it arrived on.
     - ``prove``
     - Proved
   * - ``a_flits_conserved``
     - Per input VC, flits in minus flits out equals the flits in its buffer,
       the switch stage and the output stage.
     - ``prove``
     - Proved
   * - ``a_vc_flits_conserved``
     - The same count per input VC over all ports.
     - ``prove``
     - Proved
   * - ``a_order_older``, ``a_order_mark``
     - No flit of the marked input VC that arrived after the marked flit
       leaves before it, and the marked flit leaves only after every older
       flit of its VC.
     - ``prove``
     - Proved
   * - ``a_edge_quiet``
     - A tied-off port never sends and never holds a flit.
     - ``prove``
     - Proved
   * - ``a_head_opens``
     - On each output VC a flit is a head exactly when no packet is open.
     - ``bmc``
     - Bounded, 12 (10 for responses)
   * - ``a_no_interleave``
     - Inside an open packet on an output VC every flit has the input port,
       input VC, packet parity and destination of its head.
     - ``bmc``
     - Bounded, 12 (10 for responses)
   * - ``a_head_lowest_vc``
     - A response head is granted output VC 1 only while VC 0 of that output
       is owned or has no credit.
     - ``response_bmc``
     - Bounded, 10
   * - ``a_progress``
     - A head at the front of an input VC is granted within 8 cycles while it
       has an output VC it may take. For a request that is its own VC, free
       and with a credit. For a response it is either VC, free and with a
       credit.
     - ``progress``
     - Bounded, 15

Every property of the ``prove``, ``bmc`` and ``progress`` rows is checked
again by the ``response_`` task of the same mode, except ``a_vc_kept``, which
holds on the request network only. A response flit keeps its identity but
may change VC, so the counts and the order of an input VC follow the input
VC written in its payload.

The helper invariants of the ``prove`` set state that buffer slots, switch
registers and output registers hold flits of the right port and VC, that the
crossbar select is one-hot and names an XY turn, that each stage holds at
most one flit of each input, that buffer pointers agree with the count and
that the mark is found exactly once, at the position its count of older
flits gives. The router keeps only the output VC of a flit in its switch
stage, so the harness records the input VC of each grant beside it.

The progress bound was chosen from counterexamples. With the bound set to 6
a trace of 12 cycles reaches it: three inputs contend for the local output
while the input VC arbiter of the waiting port switches to its other VC, so
a wait of 6 cycles is reachable at this corner. With the bound set to 7 no
trace of up to 15 cycles reaches it. The input VC arbiter advances only on a
grant and re-picks whenever eligibility changes, so the bound is not a plain
round-robin figure, and a longer wait in a trace past 15 cycles is not
excluded.

2.4 Not Covered
---------------

* The other mesh positions. An interior node of a 4x4 mesh has five inputs,
  and no progress bound is established for it. The simulation checker
  applies the bound of 8 cycles at every position, and the mesh tests pass
  with it, which is evidence but not proof.
* Response buffers deeper than ``RSP_DEPTH``. The mesh bench runs 6 and 8
  flits in simulation only.
* A reset after the first cycle.
* The mesh stop (``jv_mesh_stop``) and the injection and ejection logic.
* Routing correctness beyond the legal-arrival assumption. The route table is
  read from the router itself.
* Framing and progress past the stated depths.

3 Shared-Memory Bank
====================

3.1 Configuration
-----------------

``jv_smem_bank`` has no size parameter, so the harness
``jv_smem_bank_formal`` holds it at its real size with the storage cut out.
The file ``jv_smem_array_free.sv`` replaces ``jv_smem_array`` and leaves its
read data undriven, so the solver picks any word on every read. The control
properties below hold for every read value, which makes the cut sound for
them. The data path (merge, AMO results, read data) is not checked.

.. list-table:: Bank proof configuration
   :header-rows: 1
   :widths: 30 20 50

   * - Parameter
     - Value
     - Note
   * - ``NODE``
     - 5
     - Any node; only the request destination depends on it
   * - ``HDR_DEPTH``, ``WDATA_DEPTH``, ``RSP_DEPTH``
     - 16, 4, 4
     - From ``jv_smem_pkg``
   * - Rows
     - 2,048
     - Real size, storage cut out

3.2 Environment
---------------

* A request sender keeps credits and packet state per VC as the router
  sender does, and sends on VC 0 only, the one VC that the stop delivers to
  a bank. The number of data flits follows from the head's opcode and
  size, and head and tail flags are set to match. Opcodes, sizes, addresses,
  partitions and data are free, including illegal ones.
* A response receiver frees slots at any time and returns each credit in the
  next cycle.
* The bank configuration input is free on every cycle.
* One request is tracked by a source node and tag that are free constants.
  No other request uses that pair.
* One word (row) is tracked as a free constant.

The ``progress`` task adds three assumptions: the receiver frees every flit
in the cycle it arrives, the sender sends the next flit of an open packet as
soon as it holds a credit, and the configuration input does not change.

3.3 Properties
--------------

The bank properties and their results are listed below.

.. list-table:: Bank properties
   :header-rows: 1
   :widths: 24 50 12 14

   * - Assertion
     - Statement
     - Task
     - Result
   * - ``a_req_credit_bound``
     - The bank never returns more request credits than its buffer holds.
     - ``prove``
     - Proved
   * - ``a_rsp_credit_bound``
     - Each response credit counter stays at or below ``VC_DEPTH``.
     - ``prove``
     - Proved
   * - ``a_rsp_no_underflow``
     - A response flit is sent only with a credit on its VC.
     - ``prove``
     - Proved
   * - ``a_rsp_credit_conserved``, ``a_rsp_no_overflow``
     - Credits held plus flits held downstream plus credits on the way back
       equals ``VC_DEPTH``, and no flit reaches a full receiver.
     - ``prove``
     - Proved
   * - ``a_taken_queued``
     - Requests taken from the flit buffers minus requests issued equals the
       header queue count.
     - ``prove``
     - Proved
   * - ``a_issued_answered``
     - Requests issued minus responses completed equals the requests in
       stage A, stage R and the response queue, so each issued request gets
       one response.
     - ``prove``
     - Proved
   * - ``a_rmw_read_first``
     - Between the issue and the write-back of a read-modify-write or
       whole-word write of the tracked word, the SRAM sees no other access
       to that word.
     - ``prove``
     - Proved
   * - ``a_rmw_kind``
     - Every owned partial write and AMO takes the read-modify-write path.
     - ``prove``
     - Proved
   * - ``a_star_no_write``, ``a_star_no_writeback``
     - A request whose partition does not own the bank writes the SRAM
       neither at issue nor three cycles later at write-back.
     - ``prove``
     - Proved
   * - ``a_star_bad_r``
     - Such a request leaves stage R with an error response.
     - ``prove``
     - Proved
   * - ``a_rsp_has_request``
     - No response completes without a request outstanding.
     - ``bmc``
     - Bounded, 7
   * - ``a_star_issue_once``
     - The tracked request issues once, after its head arrived.
     - ``bmc``
     - Bounded, 7
   * - ``a_star_one_rsp``
     - Every response flit to the tracked source and tag belongs to one
       response, sent after the request issued.
     - ``bmc``
     - Bounded, 7
   * - ``a_star_error``
     - The tracked request gets an error status on the response link when
       its partition did not own the bank at issue.
     - ``bmc``
     - Bounded, 7
   * - ``a_egress_progress``
     - With credits returned at once, a response flit never waits.
     - ``progress``
     - Bounded, 14
   * - ``a_idle_answer``
     - With credits returned at once, a request whose head reaches an idle
       bank has its last response flit on the link at most 7 cycles after
       the head.
     - ``progress``
     - Bounded, 14

The ``prove`` set also carries helper invariants on the queue counts and
pointers, the response slot counter and the stage flags of a foreign
request. The answer bound is tight: with the last response flit allowed only
6 cycles after the head, the ``progress`` task fails.

3.4 Not Covered
---------------

* Data: read data, merged write data, AMO results and SC results, because
  the storage is cut out.
* LR/SC reservations and the clearing of reservations on a write or an owner
  change.
* The answer bound under load. The bound is proved only for a request that
  finds the bank idle, and only to 14 cycles.
* A reset after the first cycle.
* The link-level tracked-request properties past 7 cycles. Their issue-level
  counterparts are proved (``a_issued_answered``, ``a_star_bad_r``).

4 Simulation Counterparts
=========================

Each property above except the bank answer bound also runs as concurrent
SVA in the bound checkers, so every unit and mesh test checks it in
Verilator. The answer bound holds only under the environment of the
``progress`` task, which the testbenches do not follow. The table below lists
where each property lives.

.. list-table:: Checker assertions
   :header-rows: 1
   :widths: 34 66

   * - Checker assertion
     - Formal property
   * - ``jv_router_chk.a_count_bound``
     - ``a_credit_bound``
   * - ``jv_router_chk.a_no_credit_no_grant``
     - ``a_credit_no_underflow``
   * - ``jv_link_chk.a_credit_held``, ``a_credit_bound``
     - ``a_no_flit_without_credit``, ``a_input_credit_conserved``
   * - ``jv_router_chk.a_head_claims_free_vc``, ``a_body_follows_owner``,
       ``jv_link_chk.a_head_first``, ``a_no_interleave``
     - ``a_head_opens``, ``a_no_interleave``
   * - ``jv_router_chk.a_vc_kept``, ``a_request_vc_fixed``, ``a_flit_intact``
     - ``a_vc_kept``
   * - ``jv_router_chk.a_head_lowest_vc``
     - ``a_head_lowest_vc``
   * - ``jv_router_chk.a_buffer_matches``, ``a_flits_conserved``
     - ``a_flits_conserved``, ``a_vc_flits_conserved``
   * - ``jv_router_chk.a_take_oldest``, ``a_flit_intact``
     - ``a_order_older``, ``a_order_mark``
   * - ``jv_router_chk.a_edge_quiet_out``
     - ``a_edge_quiet``
   * - ``jv_smem_bank_chk.a_req_in_credit``, ``a_req_credit_owed``
     - ``a_req_credit_bound``
   * - ``jv_smem_bank_chk.a_rsp_credit_bound``, ``a_rsp_needs_credit``,
       ``a_rsp_credit_return``
     - ``a_rsp_credit_bound``, ``a_rsp_no_underflow``,
       ``a_rsp_credit_conserved``
   * - ``jv_smem_bank_chk.a_rsp_slots``, ``a_rsp_per_request``
     - ``a_taken_queued``, ``a_issued_answered``, ``a_rsp_has_request``,
       ``a_star_one_rsp``
   * - ``jv_smem_bank_chk.a_rmw_word_held``
     - ``a_rmw_read_first``
   * - ``jv_smem_bank_chk.a_owner_no_write``, ``a_owner_no_writeback``,
       ``a_rsp_error``
     - ``a_star_no_write``, ``a_star_no_writeback``, ``a_star_bad_x``,
       ``a_star_error``
   * - ``jv_smem_bank_chk.a_rmw_kind``
     - ``a_rmw_kind``
   * - ``jv_smem_bank_chk.a_rsp_no_stall``
     - ``a_egress_progress``
   * - ``jv_router_chk.a_progress``
     - ``a_progress``, with the same bound of 8 cycles and the same rule per
       network


5 Results
=========

The table below gives the result of each task. The bank rows come from one
run of ``dv/bin/run_formal``, the command behind ``make formal``, with all six
tasks of that time in parallel on the shared project machine, which took 44 s
in all. The router rows come from a later run of the six router tasks, one
after another with ``sby -f jv_router.sby TASK`` on commit ``863329e`` while
the machine carried a load of about 13. Times are wall clock and depend on the
load of the machine.

.. list-table:: Task results
   :header-rows: 1
   :widths: 34 34 12 20

   * - Task
     - Reach
     - Result
     - Time
   * - ``router/jv_router:prove``
     - Proof, k-induction depth 3
     - PASS
     - 16 s
   * - ``router/jv_router:bmc``
     - Bounded, 12 cycles
     - PASS
     - 51 s
   * - ``router/jv_router:progress``
     - Bounded, 15 cycles
     - PASS
     - 4 s
   * - ``router/jv_router:response_prove``
     - Proof, k-induction depth 3
     - PASS
     - 31 s
   * - ``router/jv_router:response_bmc``
     - Bounded, 10 cycles
     - PASS
     - 49 s
   * - ``router/jv_router:response_progress``
     - Bounded, 15 cycles
     - PASS
     - 6 s
   * - ``smem/jv_smem_bank:prove``
     - Proof, k-induction depth 3
     - PASS
     - 5 s
   * - ``smem/jv_smem_bank:bmc``
     - Bounded, 7 cycles
     - PASS
     - 20 s
   * - ``smem/jv_smem_bank:progress``
     - Bounded, 14 cycles
     - PASS
     - 43 s

The depths are set by run time. The framing check of the request router
grows about twofold per cycle past 12 cycles. That of the response router
stops at 10 cycles. A run of it at 12 cycles on ``863329e`` finished its
eleventh cycle after 396 s and had not finished its twelfth when its time
limit of 1,200 s ran out. The
tracked-request check of the bank did not finish its eighth cycle within five
minutes. None of them goes deeper.

6 Partition Controller
======================

6.1 Configuration
-----------------

``jv_part_ctrl`` is proved at 2x2 (four tiles) with two partitions
(``PART_LIMIT`` = 2) and a tile reset of two cycles (``RESET_CYCLES`` = 2)
instead of 16. The four DMA channels, the 8-bit epoch, the sideband round
trip of 6 cycles and the acknowledge settle time of 4 cycles keep their
array values. The harness is ``dv/formal/partctrl/jv_part_ctrl_formal.sv``.

6.2 Environment
---------------

The register bus offers writes only, one per cycle when the harness chooses,
to ``PART_CTRL``, ``PART_MEMBERS`` and ``PART_BANKS0`` of both partitions,
every ``TILE_CFG``, ``COMMIT``, ``ABORT``, ``DRAIN_TIMEOUT`` and
``PWR_TIMEOUT``, with any data and strobes. Reads, ``PART_BANKS1``, the DRAM
registers and ``SHADOW_LOAD`` are not offered.

In the ``bmc`` task every receiver input is free in every cycle: each
acknowledge epoch, ``quiesced``, ``stopped``, ``dma_idle``, ``dma_part`` and
``tile_pwr_ack_i``. Isolation clamps the tile outputs to zero, as the node
does. In the ``progress`` task the receivers are fair: every acknowledge
returns the epoch sent one cycle earlier, a tile reports ``quiesced`` two
cycles after it sees ``quiesce`` (both reset by the tile reset and frozen
while its clock is off), every DMA channel is idle and the power switch
answers in one cycle.

6.3 Properties
--------------

The properties are listed in the table below.

.. list-table:: Partition controller properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_switch_drained``
     - When the epoch changes, two cycles earlier (the drain check) every
       tile the commit quiesces had ``quiesce`` raised for at least 6 cycles
       and reported ``quiesced``, and every affected DMA channel had its hold
       raised for at least 6 cycles and reported idle.
   * - ``a_release_acked``
     - In the cycle before the release step (the acknowledge check) every
       awaited tile, every bank whose owner changes, the system port and the
       synchronization unit report the new epoch, and no awaited tile is held
       in reset.
   * - ``a_abort_old_table``
     - The cycle after an abort (drain timeout or ``ABORT``) the epoch and
       the partition entries equal those at the start of the sequence, and
       no draining mark or DMA hold is left.
   * - ``a_reject_old_table``
     - When an error interrupt reports ``INVALID``, ``DRAIN_TIMEOUT``,
       ``PWR_TIMEOUT`` or ``ABORTED``, the epoch and the partition entries
       equal those at the start of the sequence.
   * - ``a_unaffected_no_quiesce``
     - ``quiesce`` rises only on a tile the running commit marks affected.
   * - ``a_unaffected_stable``
     - A tile that is not affected in the current and the previous cycle
       keeps its clock enable, isolation, reset and configuration.
   * - ``a_progress``
     - ``progress`` task only: a sequence is busy for fewer than 42 cycles.

The same statements run as concurrent assertions in
``dv/checkers/jv_part_ctrl_chk.sv`` in every simulation that contains the
controller: ``a_switch_drained``, ``a_release_acked``,
``a_abort_old_table``, ``a_reject_old_table``, ``a_unaffected_no_quiesce``
and ``a_unaffected_stable``. ``a_progress`` has no simulation counterpart,
because its bound holds only under the fair environment. The unit tests
measure the time of a move and a tile reset against 64 cycles instead.

6.4 Results
-----------

The results below are from runs of ``sby`` on ``jv_part_ctrl.sby`` on the
shared project machine while it was short of memory, so the times are upper
bounds. ``dv/bin/run_formal`` picks the file up as it does every ``.sby``
under ``dv/formal``. The table gives the result of ``make formal`` on the
current RTL, run by ``.ci/run`` side by side with the test builds.

.. list-table:: Partition controller task results
   :header-rows: 1
   :widths: 34 34 12 20

   * - Task
     - Reach
     - Result
     - Time
   * - ``partctrl/jv_part_ctrl:bmc``
     - Bounded, 36 cycles
     - PASS
     - 89 s
   * - ``partctrl/jv_part_ctrl:progress``
     - Bounded, 46 cycles
     - PASS
     - 662 s

Before two harness timing fixes the ``bmc`` task found counterexamples at
steps 20 (epoch switch) and 27 (release step), so both steps are reached
within the depth.

6.5 Not covered
---------------

The proof does not cover the DRAM registers, ``PART_BANKS1``,
``SHADOW_LOAD`` and register reads, more than two partitions, the 16-cycle
tile reset (two cycles here) or the epoch wrap from 255, which needs more
commits than the depth allows. The harness keeps every power acknowledge low
during reset, so the hold in reset of a tile whose acknowledge is still high
after array reset is tested only in simulation. No induction proof was attempted, so every
result holds only for traces up to the stated depth.
