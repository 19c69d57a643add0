================================
Julier-VPU Verification Plan
================================

1 Strategy
==========

The block is verified against its specification (the architecture and
interface documents) with expected values that never come from the design.
Three independent sources supply them.

* A transaction-level reference model of the array's memory and partition
  state (``jv_ref_pkg`` in ``dv/model``). Its monitors watch every bank's
  request and response links and every tile's three requester ports. The model
  applies each request to its own copy of the bank in arrival order, predicts
  the response and checks the bank's answer, then checks that each requester
  receives exactly the response of each of its requests in issue order.
* Spike, run once per hart on the same program, whose commit log is compared
  with the RTL's retirement trace.
* Bus-functional models of the AXI4 and AXI4-Lite ports and a DRAM model
  behind the AXI4 port, which check protocol rules and own the DRAM contents.

Unit testbenches exist for the router, the shared-memory bank, the partition
controller, the VLSU with its TCM and the lane datapath (fixed point and MAC).
Every other unit is tested at the top level. Assertions sit in bound checker
modules in ``dv/checkers``, one per checked module, and are on in every run.
Every test starts from random initial state (``+verilator+rand+reset+2``),
runs on a fixed seed, has a cycle watchdog and passes only when it exits with
status 0 and prints ``TEST PASSED``.

The reconfiguration protocol is model-checked in Murphi before the commit
sequence RTL is written (``make model``). SymbiYosys proves the router, the
bank and the drain sequence at small sizes (``make formal``).

1.1 Structural Checks
---------------------

Latches, combinational loops, undriven nets and multiply driven nets are
found by ``make elab`` (Yosys ``check -assert`` after ``proc`` and
``flatten``) at three levels, so the 4x4 array is never flattened whole. Each
of the three node classes (system, sync, plain) is elaborated flat with its
tile, the 4x4 array level is elaborated with its nodes as boxes, and the 2x2
build is elaborated flat. A node module serves every position of its class,
because the position comes from strap inputs, so the three node runs cover
the logic of all sixteen nodes. A box keeps its port directions, so a node
input left undriven or a node output driven twice at the array level is
still reported there.

A loop can also close through a node and the array level. The node runs
therefore fail when any node output depends combinationally on a node input
other than the clock, the reset, the position straps and the inputs named by
``ELAB_PORTS`` in the Makefile. The array run fails when the combinational
input cone of any of those inputs, at any node, reaches a node output. The
two together exclude every loop through a node boundary.

The table below gives the check that covers each class of fault at each
level.

.. list-table:: Structural checks
   :header-rows: 1
   :widths: 22 26 26 26

   * - Fault
     - Node and tile
     - 4x4 array level
     - Across a node boundary
   * - Latch
     - ``make elab``, node classes
     - ``make elab``, array level
     - Not applicable, a latch lies inside one module
   * - Undriven or multiply driven net
     - ``make elab``, node classes
     - ``make elab``, array level, node pins as box ports
     - Both sides of each node port are checked
   * - Combinational loop
     - ``make elab``, node classes
     - ``make elab``, array level
     - ``make elab``, the port rule above
   * - Width, unused or undeclared signal, other lint rules
     - ``make lint``, 4x4 and 2x2 flat
     - ``make lint``, 4x4 and 2x2 flat
     - ``make lint``, 4x4 and 2x2 flat

Verilator's ``-Wall`` (``make lint``) is not relied on for loops. Its lint
reported a true loop between two instances but not a structural loop through
two multiplexers whose selects exclude each other, which Yosys reports. The
UNOPTFLAT warnings of the model builds name whole procedural blocks and do
not stop the build.

1.2 Watchdogs
-------------

Every test of the array and lane testbenches sets its cycle limit with
``+max_cycles`` in the test list. The limit is twice the test's passing
length plus 20,000 cycles, rounded up to the next 10,000. The passing lengths
are those of ``dv/tests.cost``, and a test whose length grows past half its
limit must have its limit set again by the same rule. A test marked
``known-issue`` keeps the limit it was written with.

The unit testbenches carry fixed watchdogs in their testbench files, given in
the table below with the time each takes to fire at the bench's measured
speed.

.. list-table:: Unit testbench watchdogs
   :header-rows: 1
   :widths: 16 24 30 30

   * - Bench
     - Watchdog
     - Speed, cycles per CPU second
     - Time to fire
   * - router
     - 400,000 cycles
     - about 200,000
     - 2 s
   * - partctrl
     - 200,000 cycles
     - about 130,000
     - 2 s
   * - smem
     - 400,000 cycles
     - about 165,000
     - 3 s
   * - tcm
     - 400,000 cycles
     - about 290,000
     - 2 s
   * - vlsu
     - 20,000 cycles without progress per batch
     - about 67,000
     - under 1 s per batch
   * - mesh
     - 200,000 cycles
     - about 330
     - 600 s

The mesh watchdog is the slow case. A mutant that stops the mesh is killed
only after about ten minutes, because the testbench does not read
``+max_cycles``.

The test runner's CPU-time limit is a backstop only. For each test it is
three times the CPU time the test's cycle limit takes at the test's own
measured speed (its CPU seconds times its limit over its passing cycles), and
at least 600 CPU seconds. A test without an entry in ``dv/tests.cost`` gets
1,800 CPU seconds. A CPU limit does not depend on the load of the machine, so the
watchdog always fires first. A test past the limit fails, and a mutant whose
test times out is counted as not run. The wall clock stops only a run that
does not use its CPU, after an hour or four times its CPU limit.

1.3 Continuous Integration
--------------------------

``.ci/run`` runs every check on the CPUs it may use (``nproc``, which follows
``taskset``), and every job count follows that figure: tests at once, compile
jobs (capped at one per 3 GB of free memory), proofs at once, elaboration
runs and mutants (two CPUs each). ``dv/tests.cost`` gives the CPU seconds of
each bench build, test and proof, and ``make test`` prints the same figures
for the run it made. The array benches' builds start first, because they are
the longest, and each bench's tests start, longest first, as soon as its own
model is built. Proofs, lint and elaboration start at once beside the builds.
The mutants of the unit benches start as soon as those benches are built,
the array mutants once the array benches their rows use are built, so both
reuse the compiler cache of the test build, and coverage starts when the
tests are done. A proof is limited to 1,800 CPU seconds, solvers included, and fails
past it.

2 Reference Model
=================

The model holds the shared memory as 64-byte words per bank, a DRAM image fed
by the testbench, the bank reservations per tile and word, the bank owners
and, per tile, the partition configuration in use. Its reset state is the
reset table of the interface specification.

The partition state is predicted from the host's writes at the AXI4-Lite
port. The model keeps the shadow and active tables, validates each
``COMMIT`` by the rules of the partitioning specification, classifies the
affected tiles and banks, and predicts the next epoch, the result code and
the configuration of every tile, bank, the synchronization unit and the
system port. A monitor bound to the partition controller compares what the
controller drives on its sideband outputs with that prediction. The model
takes a tile's new configuration, a bank's new owner and a tile reset at
the cycle the controller drives them, which is the only use it makes of the
sidebands. The synchronization state is kept per partition (barrier
generation counts, mailbox contents with the sender of each word, parked
receives) and updated from the tiles' requests and the host's mailbox
accesses. The checks it makes are listed below.

.. list-table:: Reference model checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Packet form
     - Head first, data flit count from ``req_data_flits``, tail on the last
       flit, response flit count from ``rsp_flits`` and status, beats in order
   * - Request VC
     - Every request uses ``req_vc(dst)``
   * - Bank response
     - Read data, AMO old value, SC result, write acknowledge or ownership
       error equal the model's prediction, matched by destination and tag
   * - Unique tags
     - No two outstanding requests of one source share a tag
   * - Translation
     - Each packet arriving at a bank equals the oldest request of its tile to
       that bank (bank, row, byte mask, data, operation, size, partition)
   * - Requester response
     - Each requester receives one response per request, in issue order, with
       the expected status, beats and data
   * - Local errors
     - A request outside the tile's windows gets ``ST_ERR`` and sends nothing
   * - DRAM
     - One response per request with the expected status. Read data is
       checked against the DRAM image when the testbench reports its writes
   * - Partition registers
     - Every read of the shadow table, the timeouts and ``PART_STATUS``
       equals the prediction. Shadow writes answer with an error exactly
       while a sequence runs
   * - Commit outcome
     - One interrupt pulse per commit with the predicted result, in order,
       the ``BUSY`` pulse after the running commit's own
   * - Sideband outputs
     - At the switch, the epoch, every affected tile's entry, every bank
       whose owner changes, the synchronization unit's membership and every
       system port entry equal the prediction. Quiesce, draining, clock,
       isolation and reset move only on affected tiles, and nothing changes
       in a commit that ends without the switch
   * - Tile drained
     - No request of a tile is outstanding when it is reconfigured, reset
       or has its clock stopped, and none is accepted or answered while its
       clock is stopped
   * - Barrier
     - A barrier load returns the next generation count of its partition's
       barrier, and the first answer of a generation comes only when every
       participant has a load outstanding
   * - Mailbox
     - A received word was sent to that mailbox and not yet taken, and is
       the oldest outstanding word of its sender. Mailbox status and host
       refusals fit the words that are surely or possibly held
   * - Retry and error
     - Retry only for a tile that was draining while its request was open.
       An error exactly for an offset not in the map, a store to a barrier
       or status register, or a tile that is not a powered member
   * - DMA against tile order
     - For a tile request taken by its requester after a transfer's
       ``START`` was answered, a read of a word the transfer writes returns
       the transfer's data or a later version, a tile write reaches DRAM
       after the transfer's write of the word, and a transfer's read never
       returns the tile's write. A transfer's read returns a version held
       since its start. The AXI monitor takes the transfers' data from the
       R and W beats of IDs 12 to 15
   * - End of test
     - No request unanswered, no packet unmatched, no commit result
       outstanding, memory equal to the expected image where the test
       compares it

3 Tests
=======

The tests below form the suite, as listed in the test list. A test marked
exists is in the list, and its result is in the known-issues list when it
fails. A test marked planned does not exist yet, and its unit may not be
built.

A program test that runs on fewer tiles than the array has (``+tiles``)
clock-gates the other tiles with one commit before it starts its own, which
roughly halves the simulation time of a single-tile program on the 2x2
array. Idle tiles with running clocks are exercised by every multi-tile test.

.. list-table:: Tests
   :header-rows: 1
   :widths: 10 24 50 16

   * - Bench
     - Test
     - Checks
     - Status
   * - tcm
     - ``tcm_random``
     - Random TCM traffic from both requesters against a byte model
     - exists
   * - tcm
     - ``tcm_amo``
     - TCM AMOs of every kind at both widths
     - exists
   * - tcm
     - ``tcm_conflict``
     - Bank conflicts between scalar and vector requesters
     - exists
   * - tcm
     - ``tcm_reset``
     - Reset under traffic and an access in the first cycle after it
     - exists
   * - smem
     - ``smem_opcodes``
     - Every operation and size at one bank
     - exists
   * - smem
     - ``smem_hazards``
     - Younger requests to a word with a read-modify-write in flight
     - exists
   * - smem
     - ``smem_lrsc``
     - Reservations per tile and word, clearing by writes
     - exists
   * - smem
     - ``smem_owner``
     - Ownership errors and owner change clearing reservations
     - exists
   * - smem
     - ``smem_owner_change``, ``smem_owner_change_full``
     - Requests queued when the owner changes complete under the old owner,
       later ones get an error, also with heads waiting behind a full header
       queue
     - exists
   * - smem
     - ``smem_backpressure``
     - Response-link credit stalls with a full input queue
     - exists
   * - smem
     - ``smem_reset``
     - Bank reset in mid-traffic
     - exists
   * - smem
     - ``smem_random``
     - Random traffic from many sources (four seeds)
     - exists
   * - smem
     - ``smem_throughput``
     - One response flit per cycle under read load
     - exists
   * - router
     - ``router_random``
     - Random traffic on every port and both VCs of the request router
       (``RESPONSE`` 0) with random credit return, nothing lost or
       duplicated, order per source and destination
     - exists
   * - router
     - ``router_adversarial``
     - Hot spot, all-to-one and five-flit packets under backpressure
     - exists
   * - router
     - ``router_full_rate``
     - One packet stream alone at one flit per cycle
     - exists
   * - router
     - ``router_reset``
     - Reset in mid-traffic and traffic in the first cycle after it
     - exists
   * - mesh
     - ``mesh_pairs_4x4``, ``mesh_pairs_2x2``
     - Every endpoint pair on both networks, two cycles per hop
     - exists
   * - mesh
     - ``mesh_random_4x4``, ``mesh_random_2x2``
     - Random traffic between all endpoints. Response heads take the lowest
       free output VC with a credit at every hop, which the router checker
       asserts.
     - exists
   * - mesh
     - ``mesh_tile_reset_4x4``, ``mesh_tile_reset_2x2``
     - Credit reload toward a tile leaving reset, isolation
     - exists
   * - mesh
     - ``mesh_vc_interleave_4x4``, ``mesh_vc_interleave_2x2``
     - A system-port bank read on request VC 0 leaves node 0 while a tile's
       5-flit DRAM writes hold VC 1 full up to the tile
     - exists
   * - mesh
     - ``mesh_saturation_4x4``, ``mesh_saturation_4x4_depth6``,
       ``mesh_saturation_4x4_depth8``
     - Every tile keeps 16 reads open to random banks served at the bank
       rate, every read answered exactly once with its tag, delivered flits
       per cycle printed for response VC depths 4, 6 and 8
     - exists
   * - partctrl
     - ``partctrl_reset_table``, ``partctrl_ack_wait``
     - Reset table and epoch-0 delivery with acknowledgement wait
     - exists
   * - partctrl
     - ``partctrl_tile_ctrl``, ``partctrl_random_regs``, ``partctrl_unmapped``
     - Tile control registers, refused writes, unmapped offsets
     - exists
   * - partctrl
     - ``partctrl_reset_traffic``
     - Reset in mid-access and an access in the first cycle after it
     - exists
   * - vlane
     - ``vlane_fxp_sew8``
     - Every operand pair of every fixed-point operation at SEW 8 in all four
       rounding modes, and ``vxsat`` of each pair of the saturating
       operations alone
     - exists
   * - vlane
     - ``vlane_clip_sew8``
     - Every 16-bit source of ``vnclip`` and ``vnclipu`` with shifts 0 to 15
       (upper shift bits random) in all four rounding modes
     - exists
   * - vlane
     - ``vlane_fxp_random``, ``vlane_mac_random``
     - Random fixed-point, multiply and multiply-add micro-ops at SEW 16 to
       64 with masks, ``vstart``, ``vl`` and scalar operands (two seeds each)
     - exists
   * - top, top2x2
     - ``axil_regs``
     - Register map, reset values, W1C, SLVERR ranges
     - exists
   * - top2x2
     - ``axil_access_corners``
     - Reads of ``COMMIT``, ``SHADOW_LOAD`` and ``ABORT`` return zero, a
       write of ``PART_STATUS`` is ignored, and a read and a write presented
       in one cycle are both answered ``OKAY``
     - exists
   * - top2x2
     - ``vec_int_arith``, ``vec_widen_narrow``, ``vec_compare_mask``,
       ``vec_mul_mac``, ``vec_divide``, ``vec_fixed_point``,
       ``vec_permute_reduce``, ``vec_loadstore``
     - One vector instruction class at every legal SEW and LMUL, masked and
       unmasked, with tails, compared with Spike (section 7)
     - exists
   * - top2x2
     - ``vec_random_1`` to ``vec_random_8``
     - Random vector programs from ``dv/bin/gen_random_vector``, free of
       reserved encodings, compared with Spike
     - exists
   * - top2x2
     - ``vec_random_9`` to ``vec_random_14``
     - Random dependent chains from ``dv/bin/gen_random_vector --mode
       groups`` with no scalar instruction inside a chain: arithmetic into a
       register stored next, load to arithmetic to store, reduction of a
       just-loaded group, slide of a just-computed group, a load into a
       register an older instruction reads or writes, and mask loads and
       stores. Accesses are unit-stride, strided and indexed, with segments
       of two to eight fields, ``vlm.v``, ``vsm.v`` and whole registers, in
       the TCM and the shared window, under random SEW, LMUL, ``vl``, masks,
       tail policy and ``vstart``. Every store is read back. Compared with
       Spike. ``vec_random_13`` and ``vec_random_14`` are generated with
       ``--no-whole-vstart``, which starts every whole-register access at
       element 0
     - exists
   * - top2x2
     - ``vec_index_low_dest``
     - Indexed loads, ordered and unordered, whose destination is the
       lowest register of a wider index group (index EEW 16, 32 and 64 under
       SEW 8 to 32, LMUL 1/8 to 4), unmasked and masked, tail undisturbed
       with ``vl`` short of VLMAX, full and one element, in the TCM and the
       shared window. The whole index group is dumped, so the kept bytes are
       compared with Spike
     - exists
   * - top2x2
     - ``vec_chain``
     - Dependent pairs back to back at every SEW and LMUL 1 to 8, loads
       from the TCM: arithmetic to unit-stride, masked and strided store,
       load to arithmetic to store, reduction and widening reduction of a
       just-loaded group, every slide form of a just-computed group, a load
       into a register an older multiply, divide or add reads or writes, a
       loaded mask used at once, a compare stored at once with ``vsm.v``,
       and segment fields written, stored, loaded and used. Run with tails
       kept and again at full ``vl`` tail and mask agnostic, compared with
       Spike
     - exists
   * - top2x2
     - ``vec_chain_xlane``
     - Pairs through the cross-lane unit back to back at every SEW and LMUL
       1 to 8, loads from the TCM: slides, gathers and compression of a
       just-loaded group, a slide read by a slide, a reduction result read
       by a reduction, a slide result stored, ``vmv.x.s``, ``vcpop.m`` and
       ``vfirst.m`` of a load, a compare used as the next mask, a store and
       a load of the same bytes, widening results stored and narrowing of a
       wide load. Run with tails kept and again at full ``vl`` tail and mask
       agnostic, compared with Spike
     - exists
   * - top2x2
     - ``vec_vstart_layout``
     - Whole-register stores of one to eight registers from a nonzero
       ``vstart`` under SEW 8 to 64, whole-register loads from a nonzero
       ``vstart`` into registers last written at another width, and
       unit-stride loads, masked and unmasked, from the same kind of state.
       Stored bytes are read back and loaded groups dumped, compared with
       Spike
     - exists
   * - top2x2
     - ``vec_seg_ff``
     - Unit, strided and indexed segment accesses and fault-only-first loads
       with and without a trim, EEW 8 to 64, masked with nonzero ``vstart``,
       compared with Spike
     - exists
   * - top2x2
     - ``vec_reserved_trap``
     - Every reserved operand overlap of RVV 1.0 section 5.2 traps as an
       illegal instruction with registers and ``vstart`` unchanged, and its
       legal neighbour does not trap (self-checking)
     - exists
   * - top2x2
     - ``vec_overlap_eew``
     - Legal overlaps of a destination and a source of another EEW
       (widening, extension, narrowing and mask results, LMUL 1/2 to 8,
       masked and with tails), compared with Spike
     - exists
   * - top2x2
     - ``vec_index_overlap``
     - Indexed loads whose destination shares registers with the index group
       (lowest registers of a wider index group, a narrower index group in
       the highest destination registers, a fractional destination), masked,
       with tails, with a shared register left unreached and fully masked,
       compared with Spike
     - exists
   * - top2x2
     - ``top_vld_slverr``
     - A DRAM error on element 5 of a strided vector load and on a
       unit-stride load over the same line give the results of the
       interface specification, section 4.3
     - exists
   * - top2x2
     - ``top_bus_error_csrs``
     - ``mbuserrcause``, ``mbuserraddr`` and ``mip`` bit 16 after two posted
       scalar stores, a retired unit-stride vector store and load, and a
       vector store while an error is held, all answered with SLVERR, as in
       the interface specification, section 4.3. Writing zero clears the
       cause and the pending bit (self-checking)
     - exists
   * - top2x2
     - ``top_vec_tile_reset``
     - A tile reset by a commit in the middle of a random vector program,
       then restarted and run to its end
     - exists
   * - top2x2
     - ``vlsu_pmp_inner_entry``, ``vlsu_pmp_na4_lmul8``
     - A no-access NAPOT guard inside the range of a U-mode ``vlse32`` and an
       NA4 entry inside an LMUL 8 unit-stride load, precise fault
     - exists
   * - top2x2
     - ``top_vec_eew_reinterpret``
     - A register written at e8 and read at e32 and e64, partial write at
       another width
     - exists
   * - top2x2
     - ``top_vec_store_after_load``, ``top_vec_scalar_order``,
       ``top_vec_order_tiles``
     - Order of vector and scalar accesses to one address on the TCM and in
       shared memory, the last with a second tile writing the word
     - exists
   * - top, top2x2
     - ``main_path``
     - A program on every tile through NI, mesh, banks and AXI, compared with Spike
     - exists
   * - top2x2
     - ``isa_alu``, ``isa_branch``, ``isa_loadstore``, ``isa_muldiv``, ``isa_amo``, ``isa_csr``, ``isa_traps``
     - Directed ISA programs on one tile, compared with Spike
     - exists
   * - top2x2
     - ``random_isa``
     - Random ISA program on one tile, compared with Spike
     - exists
   * - top, top2x2
     - ``lrsc_contention``
     - LR/SC and AMO contention from all tiles on few words
     - exists
   * - top2x2
     - ``window_fault``, ``window_fault_self``
     - Access faults outside the partition's windows
     - exists
   * - top2x2
     - ``dram_errors``
     - AXI error responses on DRAM accesses
     - exists
   * - top
     - ``reset_array``
     - Array reset in mid-program and a restart
     - exists
   * - top
     - ``latency_far_bank``
     - Unloaded 64-byte read from the farthest bank
     - exists
   * - top, top2x2
     - ``axil_regs``, ``main_path``, ``lrsc_contention``
     - The same tests on the 2x2 build
     - exists
   * - top2x2
     - ``isa_pmp``
     - PMP modes, TOR bounds, priority, locked entries in M mode, compared with Spike
     - exists
   * - top2x2
     - ``isa_icache``
     - Refills per line under LRU and ``fence.i`` after rewritten code
     - exists
   * - top2x2
     - ``isa_interrupts``
     - Timer, software and bus-error interrupts, ``wfi``, self-checking
     - exists
   * - top, top2x2
     - ``tile_ctrl``
     - Host HALT, RESUME, START and STATUS through AXI4-Lite
     - exists
   * - top2x2
     - ``tile_reset``
     - One tile reset in mid-traffic of the others, its TCM kept
     - exists
   * - top, top2x2
     - ``review_stale_sc``, ``review_stale_sc_tiles``
     - An SC after a cancelling SC to another bank fails
     - exists
   * - top2x2
     - ``review_fetch_stale``
     - No stale code after ``fence.i``
     - exists
   * - top2x2
     - ``review_pmp_inner``
     - A PMP guard entry inside a larger region faults a scalar load
     - exists
   * - top
     - ``review_dram_backpressure``
     - Shared-memory reads progress while the AXI port stalls
     - exists
   * - top, top2x2
     - ``top_move_one``, ``top_move_four``
     - One and four running tiles move from P1 to P0 and back while every
       other tile runs self-checking traffic. The longest gap between
       scalar responses of each unaffected tile during the commit stays
       within 32 cycles of its gap in the 3,000 cycles before it
     - exists
   * - top2x2
     - ``top_bank_change``
     - P0 shrinks to two banks and takes them back in another order under
       traffic, the other partitions checked for stalls
     - exists
   * - top2x2
     - ``top_clock_gate``, ``top_power_gate``
     - Clock gate and wake of a running tile, which then resumes. Power
       gate and power-up, after which the tile is halted, ``RESUME`` has no
       effect and a ``START`` runs it again with its TCM treated as lost
     - exists
   * - top2x2
     - ``top_drain_timeout``, ``top_host_abort``
     - A tile holds DRAM writes in an AXI stall. The move ends with
       ``DRAIN_TIMEOUT`` (timeout 200) or ``ABORTED`` (host ``ABORT``), the
       old table reads back through ``SHADOW_LOAD``, an idle ``ABORT`` does
       nothing and the same move then succeeds
     - exists
   * - top2x2, partctrl
     - ``partctrl_pwrup_timeout``
     - Wake of a power-gated tile with its acknowledge withheld, together
       with a bank change of P0. ``PWR_TIMEOUT``, no tile quiesced, the
       request raised again, the old table in force
     - exists
   * - top2x2
     - ``top_commit_invalid``
     - One commit per validation rule, each ``INVALID`` with the epoch and
       every sideband unchanged
     - exists
   * - top2x2
     - ``top_commit_busy``
     - Two ``COMMIT`` writes and refused shadow writes while a slow drain
       runs. The running commit takes effect, then one ``BUSY`` result
     - exists
   * - top2x2
     - ``top_tile_reset_traffic``
     - Reset of a running tile under traffic, a ``STATUS`` read in the first
       cycle after its reset ends, and a restart
     - exists
   * - top2x2
     - ``partctrl_gated_move``
     - A commit that moves a gated tile to another partition
     - exists
   * - top2x2
     - ``top_reset_dma``
     - Array reset while DMA channels and tiles move data, then an
       AXI4-Lite access and a DMA start in the first cycle after reset ends
     - exists
   * - top2x2
     - ``top_reset_mid_commit``
     - Array reset while a commit waits in its drain, reads in the first
       cycle after the reset ends, then a new layout and commit
     - exists
   * - top2x2
     - ``top_reconfig_random``
     - Twelve random tables per seed, about one in three made invalid,
       with moves, bank changes, gating, wakes and resets under traffic
       (two seeds)
     - exists
   * - top2x2
     - ``sync_barrier_sizes``
     - Barriers in partitions of one, two, four and eight tiles, with the
       generation counted by every tile
     - exists
   * - top2x2
     - ``sync_mbox``, ``sync_mbox_backpressure``
     - Mailboxes between tiles and with the host. Back-to-back sends to a
       mailbox holding six words with a slow receiver while another
       partition runs barriers, with no word lost. The barrier release
       latency (request of the last participant at its LSU port to the last
       answer) may exceed its value before the mailbox traffic by at most
       ``N_TILES`` cycles. The longest gaps between the barrier tiles'
       responses are printed but not checked, because the barrier loop's
       control words are in DRAM and those accesses queue in the system
       port's issue order behind the requests of every partition
     - exists
   * - top2x2
     - ``sync_cross_partition``
     - Barrier 0 and mailbox 0 of three partitions side by side, and every
       access the unit answers with an error
     - exists
   * - top2x2
     - ``sync_random``
     - Random layouts with barriers, mailbox pairs and host words (two
       seeds)
     - exists
   * - top2x2
     - ``sync_mbox_status``
     - Host ``MBOX_STATUS`` after every host send and receive, tile sends
       with one parked on the full mailbox, and tile receives with one
       parked on the empty mailbox. The count, ``EMPTY`` and ``FULL`` must
       equal the reference model's mailbox whenever no access to it is in
       flight
     - exists
   * - top2x2
     - ``sync_doorbell_irq``
     - The host rings each tile's doorbell with ``mie.MEIE`` clear, so only
       ``mip.MEIP`` rises and only in that tile, and the ``DOORBELL`` load
       returns 1 and then 0. With ``MEIE`` set every ring is taken once.
       Every tile rings the host, and ``HOST_DOORBELL``, ``IRQ_STATUS.MBOX``,
       ``IRQ_ENABLE`` and ``irq_o`` are checked. The cycles from a ring's
       write response to the ``DOORBELL`` load of a tile polling ``mip``,
       and to the handler's load, are printed but not checked, because the
       specified one-cycle delay of ``mip.MEIP`` cannot be observed at the
       array's ports and the rest of the path has no specified figure
     - exists
   * - top2x2
     - ``top_reset_sync_live``
     - Array reset with three tiles parked at a barrier of generation 3,
       a tile sending into a partly filled mailbox, host words in another
       mailbox and a tile doorbell set. ``MBOX_STATUS`` is read in the first
       cycle after the reset ends, then every mailbox, both doorbell
       registers and the mailbox data registers. A barrier round must
       count from generation 1 and a mailbox round must pass
     - exists
   * - top2x2
     - ``partctrl_join_barrier``, ``partctrl_drain_barrier``,
       ``top_reset_parked``, ``partctrl_leave_race``,
       ``top_drain_timeout_barrier``
     - Barriers across commits (section 5 and the design review)
     - exists
   * - top2x2
     - ``vec_fxp_tail_mask``, ``vec_fxp_csr``, ``vec_q15_fir``
     - Every fixed-point instruction at every legal SEW and LMUL with masks
       and tails, ``vxrm``, ``vxsat`` and ``vcsr`` accesses, and a Q15 filter
       with ``vsmul`` and ``vnclip``, compared with Spike
     - exists
   * - top2x2
     - ``vec_vstart``, ``top_vec_v0_two_layouts``
     - Loads and stores from a nonzero ``vstart`` at every SEW and LMUL and
       the illegal-instruction trap of arithmetic from a nonzero ``vstart``;
       a masked load and store that also use v0 as data
     - exists
   * - top2x2
     - ``isa_pmp_napot``, ``dram_fetch_error_once``
     - NAPOT regions from 8 B to 64 KiB at aligned and misaligned bases; an
       instruction fetch that fails once and succeeds when retried
     - exists
   * - top2x2
     - ``dma_basic``, ``dma_concurrent``, ``dma_bounds``, ``dma_axi_error``,
       ``dma_backpressure``, ``dma_commit_other``
     - Every channel both ways, four channels with tile traffic to the same
       banks and DRAM, bounds errors, AXI errors in mid-burst, AXI
       backpressure, and a commit of another partition while a channel runs
     - exists
   * - top2x2
     - ``dma_read_decerr``
     - A DRAM read answered ``DECERR`` stops the channel with the AXI cause
       and the failing offset, and the next transfer runs clean
     - exists
   * - top2x2
     - ``top_vec_load_behind_stores``, ``top_vec_masked_behind_stores``
     - A DRAM store and masked DRAM accesses that wait for a remote request
       slot behind 16 strided DRAM stores, followed by a TCM load into the
       store's data register and by writes of v0 and of the store data,
       compared with Spike
     - exists
   * - top2x2
     - ``top_vec_load_over_divide``
     - TCM loads into registers of both source groups of a running
       ``vdivu.vv`` or ``vremu.vv`` at SEW 64 and LMUL 8, one behind three
       queued divides, compared with Spike
     - exists
   * - top2x2
     - ``top_vec_early_end_release``, ``top_vec_early_end_commit``
     - Loads that leave destination registers unwritten (PMP fault at element
       7 of an LMUL 4 ``vlse64``, a fault-only-first trim, fully masked
       registers, segment loads), each followed by readers of every
       destination register and compared with Spike; the second runs the same
       program and moves the tile at every early end, each move completing
       within 2,000 cycles
     - exists
   * - top2x2
     - ``top_move_queued_divides``
     - A move written just after six ``vdivu.vv`` at SEW 64 and LMUL 8 are
       dispatched to the tile, against the 2,000-cycle move target
     - exists
   * - top2x2
     - ``top_move_loads_in_flight``
     - A move of two tiles that each hold 16 one-request vector loads in
       flight (model outstanding count), after which every tile goes on
       loading and the model finds no response missing
     - exists
   * - top2x2
     - ``top_gate_rsp_window``
     - 12 clock gates and wakes of a tile that streams vector loads from a
       bank of another node, each COMMIT written at a random delay once
       two loads are open. No load is open at the gate, the gated tile
       makes no progress and every wake resumes the loads
     - exists
   * - top2x2
     - ``vec_rate_seg_reduce_slide``
     - Cycles per ``vlseg2e16.v`` at LMUL 4 from the TCM, ``vredsum.vs`` and
       ``vslidedown.vx`` at LMUL 8 and SEW 16, printed as figures from a
       second tile, and access faults inside segment loads with ``vstart`` at
       the segment, compared with Spike
     - exists
   * - top2x2
     - ``vec_seg_unit``, ``vec_seg_stride_index``
     - Unit-stride, strided and indexed segment loads and stores at every
       EEW and every legal EMUL and nf (nf times EMUL at most 8), masked
       with ``vstart`` 0 to 3 and unmasked, both tail policies, vl below and
       at VLMAX, start addresses that are element-aligned but not
       group-aligned, positive, negative and zero strides, index EEW 8 to 64
       and an ordered indexed store that hits each segment twice, on the
       TCM, shared memory and DRAM, each stored block read back with vector
       loads. An arithmetic reader of the last field follows each load and
       a write of the store data follows each store. ``vec_seg_unit`` also
       runs unit-stride segments at an EEW other than SEW, eight accesses
       back to back across the three memories, scalar stores and loads of
       the words of a segment access just before and just after it, vl of
       zero, an all-zero mask and
       unmasked segment loads into v0, compared with Spike
     - exists
   * - top2x2
     - ``vec_seg_fault``
     - U-mode segment loads (unit-stride, strided, indexed, EEW 8 to 64,
       masked, from a nonzero ``vstart``, on the TCM, shared memory and
       DRAM) whose segment k crosses into a no-access NAPOT region of 256
       bytes, or of 8 bytes inside a 64-byte line. The handler checks cause,
       ``mtval`` and ``vstart`` equal to k, opens the region and returns to
       the load, which resumes at segment k, compared with Spike
     - exists
   * - top2x2
     - ``vec_seg_fault_store``
     - The same for segment stores, after which every stored byte is checked
       against the operand table with scalar loads. Seeds 804 and 805 run the
       same program from two random initial states, both compared with Spike
     - exists
   * - top2x2
     - ``vec_seg_stride_e8_e64``, ``vec_seg_stride_e16_e32``,
       ``vec_seg_index_e8_e64``, ``vec_seg_index_e16_e32``
     - One strided (or indexed) segment load and one store at every LMUL
       and nf (nf times EMUL at most 8) of the two SEWs in the name, masked
       and unmasked, from ``vstart`` 0 to 3 or higher, tail undisturbed,
       with positive, negative, zero and one-element strides, indices in
       reverse, repeated in pairs and scattered at every legal index EEW,
       ordered and unordered, on the TCM, shared memory and DRAM. A scalar
       reference in the program copies every active field between memory
       and an image of the registers, and the field registers with the one
       above them (loads) or a window around every byte the store may write
       (stores) must equal it. At most 32 field elements of each access are
       active, so ``vstart`` is raised where vl times nf is larger. Compared
       with Spike
     - exists
   * - top2x2
     - ``vec_seg_fault_fields``
     - Strided, indexed and unit-stride segment loads and stores in U-mode
       whose segment k reaches a no-access NAPOT region at field 0 or at a
       later field, masked and unmasked, on the TCM, shared memory and DRAM.
       At the trap ``vstart`` must be k. For a store, memory must hold the
       active segments below k and nothing of segment k or later. For a
       load, the registers must hold the active segments below k, and every
       element not active or below ``vstart`` its old value. After the
       resume the whole access must be done. Not compared with Spike
       (section 7.2)
     - exists
   * - top2x2
     - ``vec_slide``
     - ``vslideup``, ``vslidedown`` (``.vx``, ``.vi``), ``vslide1up`` and
       ``vslide1down`` at every SEW and LMUL with offsets 0, 1, 3, 5, vl - 1,
       vl, 31, VLMAX + 5 and all ones, scalars with the top bit set and zero,
       in-place slide-downs, masks, both tail policies, vl of zero, and the
       illegal-instruction trap from a nonzero ``vstart``, and slides between
       a producer and a consumer, compared with Spike
     - exists
   * - top2x2
     - ``vec_reduce``
     - Every integer and widening reduction at every SEW and LMUL, masked
       and unmasked, the scalar in the source group (single width), the
       destination on the source group and, masked, on v0, fully masked
       sources, vl of zero, the trap from a nonzero ``vstart`` and
       reductions between a producer and a consumer, compared with Spike
     - exists
   * - top2x2
     - ``vec_mask_ldst``
     - ``vlm.v`` and ``vsm.v`` at every SEW and LMUL with mask lengths that
       end inside a byte, from a nonzero ``vstart``, at unaligned addresses
       on the TCM, shared memory and DRAM, a loaded v0 used as a mask and
       stores of mask, compare and element-layout registers, compared with
       Spike
     - exists
   * - top2x2
     - ``vec_rate_group``
     - Cycles of eight back-to-back segment, reduction, slide and mask
       instructions against the limits of section 6, compared with Spike
     - exists
   * - top2x2
     - ``vec_rate_seg_stride``, ``vec_rate_seg_index``
     - Cycles of eight back-to-back strided and indexed segment loads and
       stores against the limits of section 6, and of two unit-stride segment
       store streams, compared with Spike
     - exists
   * - top2x2
     - ``vec_rate_seg_unchecked``
     - Cycles of eight back-to-back unit-stride segment loads and stores
       across two locked PMP entries of the TCM, so that they fail the core's
       range check, against the limits of section 6, compared with Spike
     - exists
   * - top2x2
     - ``dma_claim_no_stall``
     - A store that waits on a DMA channel's claim in one partition while the
       tiles of the others stream DRAM loads and stores, each of which must
       progress in every 500-cycle window; their mean load latency before
       and during the wait is printed
     - exists
   * - top2x2
     - ``dma_order_random``
     - Random DRAM loads and stores of every tile on the lines of four
       channels' random transfers with AXI backpressure and an ``SLVERR``
       line, checked by the model's DMA order rules (section 2). With
       ``+dma_order_probe`` the model learns of each start 2,000 cycles early
       and the run must fail
     - exists
   * - top2x2
     - ``vc_dma_claim_hang``
     - DMA channel 0 of P2 moves a block to DRAM with AXI writes stalled, so
       it still claims the block's last line when its buffer is full. Stores
       of both P2 tiles to that line fill the system port's wait entries and
       stop its VC 1 input, and a 64-byte DRAM write of tile 0 is left open on
       VC 1 of the node 0 injection link. Once the writes are released the
       channel must end within 40,000 cycles. The block, the claimed line and
       every write of tile 0 are compared in DRAM, and the model checks the
       transfer against the stores that waited on it
     - exists
   * - top2x2
     - ``vc_bank_reads``
     - Tile 0 of P0 runs four bursts of 64 strided 8-byte reads of its bank,
       each dispatched just before a jump to a return line fetched from
       DRAM. A fifth burst waits on a mailbox in its cached line while the P2
       tiles stream DRAM writes and AXI READY is held low for 8,000 cycles.
       Once VC 1 has backed up the host releases it, and its four posted
       DRAM stores leave tile 0's VC 1 without a credit ahead of its reads
       and its fetch. Every read of the fifth burst must complete while the
       fetch waits, with a latency (first presentation at the NI to the last
       beat) at most 8 cycles above the longest of the four unloaded bursts
     - exists
   * - top2x2
     - ``axil_map_random``
     - Random accesses over the whole AXI4-Lite map against a register model
     - exists
   * - vlsu
     - ``vlsu_random``, ``vlsu_bus_err``, ``vlsu_outstanding``,
       ``vlsu_tcm_stream``, ``vlsu_mask_tail``, ``vlsu_late_err``,
       ``vlsu_group_rate``, ``vlsu_index_rate``
     - The load-store unit with the TCM and an NI model: random commands with
       backpressure, error responses, 16 remote requests outstanding, a
       stream of FIR loads and one of aligned unit-stride stores (one
       register per cycle and one cycle per instruction end), mask loads
       with tails, load errors before and
       after the check report, strided and indexed groups of four elements
       per cycle, also with 64-bit indices
     - exists
   * - partctrl
     - ``partctrl_move`` and the other unit tests of the Julier-VPU
       Partitioning and Reconfiguration chapter, section 10
     - The commit sequence in the unit testbench
     - exists
   * - top
     - ``icache_move``
     - Different code at one address in two partitions after a move
     - planned

4 Coverage
==========

The goal is 90% of the RTL's lines and 90% of its branches, and every cover
point of the table below hit. The 2x2 array testbench and every unit
testbench are built with Verilator line and user coverage (their ``bench.f``
includes ``dv/coverage/coverage.f``), so the models of ``make test`` collect
it and no second set of models is built. Testbench and reference model code
is not instrumented. The 4x4 testbench collects nothing, because its RTL is
the 2x2 array's with more instances, so the tests that run only at 4x4 add
nothing to the figures.

``make coverage`` merges the coverage files of the tests that passed in the
last ``make test`` and counts a line or branch of a module as covered when
any instance reached it. Lines and branches are those Verilator instruments
with ``--coverage-line``: statement blocks, and the arms of ``if``, ``case``
and conditional operators inside procedural code. Continuous assignments
carry no line point, and expression and toggle coverage are not collected.
Lines listed in ``dv/coverage/exclusions.tsv`` are left out, each with its
reason. A goal that is missed must be listed in
``dv/coverage/known_misses.tsv`` and in the known-issues list of the README,
and a listed miss that is met fails the target until the list is updated.
The report gives lines and branches per unit and every cover point not hit,
and ``build/coverage/uncovered.txt`` lists the uncovered lines.

4.1 Cover Points
----------------

The table below gives the cover points the plan asks for.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Bins
   * - Request kind at a bank
     - Every ``op_e`` by every size it allows
   * - Bank queue occupancy
     - 0, 1 to 7, 8 to 15, 16 and full
   * - Read-modify-write hazard
     - Younger read, write, AMO and SC behind a read-modify-write
   * - Reservation outcome
     - SC success, fail without reservation, fail after another tile's write,
       fail after an AMO, fail after an owner change
   * - Response VC
     - Both VCs at every tile
   * - NI arbitration
     - Two and three requesters in one cycle
   * - Reorder
     - Response out of order, in order with bypass, requester back-pressure
   * - AXI responses
     - OKAY, SLVERR, DECERR on reads and writes, reads held behind writes and
       writes behind reads
   * - Register access
     - Every register read and written, read and write in one cycle, SLVERR
   * - Reconfiguration
     - Move, power gate, clock gate, tile reset, drain timeout, power timeout
   * - Gate handshake meets a response
     - A response arriving in each cycle of the handshake window
   * - Commit result
     - Every result code of the partitioning specification
   * - Synchronization answer
     - Done after parking, retry of a parked and of a new request, error
   * - Barrier completion
     - At the last arrival, at the switch after a leave
   * - Mailbox
     - Receive parked on empty, send parked on full, host send refused on
       full, host receive refused on empty

Every point is a ``cover property`` statement in a bound checker, and ``make
coverage`` requires each to be hit. The points of the synchronization unit,
the TCM, the lanes, the VLSU and the system port's DMA and AXI beats sit in
the checkers of those units: a parked synchronization request withdrawn, a
barrier completion, a mailbox refill, a host mailbox receive, a DMA response
held for buffer space, two-beat AXI reads and writes, a response on VC 1
(system port), a TCM bank conflict, both TCM requesters accepted in one
cycle, a TCM AMO, a long lane operation, a divide completion, four lane
micro-ops back to back, a saturated element, a stalled lane issue, a full
VLSU outstanding table and a check report.

The other rows are collected by five checkers that see only the ports and
interfaces of their unit, so they name no internal signal and stay valid
when the inside of a unit changes. Each point is named after its row and
bin, as given in the table below. Points in one generate loop are merged by
Verilator, so every bin is a statement of its own.

.. list-table:: Cover points observed at unit ports
   :header-rows: 1
   :widths: 22 18 60

   * - Row
     - Checker
     - Points and what they observe
   * - Request kind at a bank
     - ``jv_smem_bank_cov``
     - ``c_kind_<op>_<bytes>``, 36 points: the head flit of each request on
       the bank's request link, read and write at 1 to 64 bytes, LR, SC and
       the nine AMOs at 4 and 8 bytes
   * - Bank queue occupancy
     - ``jv_smem_bank_cov``
     - ``c_queue_0`` (a head reaches a bank with nothing held),
       ``c_queue_1_7``, ``c_queue_8_15``, ``c_queue_16`` (16 or more) count
       the requests that have arrived and are not yet answered. The input
       queue itself is not seen at the ports, so the count also holds up to
       four requests in the pipeline and response queue. ``c_queue_full`` is
       every request-link credit held by the bank
   * - Read-modify-write hazard
     - ``jv_smem_bank_cov``
     - ``c_rmw_then_read``, ``_write``, ``_amo``, ``_sc``: a read or LR, a
       write, an AMO or an SC arrives while an older write of under 64 bytes,
       AMO or succeeding SC to its word is not yet answered
   * - Reservation outcome
     - ``jv_smem_bank_cov``
     - ``c_resv_sc_success``, ``c_resv_fail_no_resv``, ``c_resv_fail_write``,
       ``c_resv_fail_amo``, ``c_resv_fail_owner``: the SC's own answer, with
       the cause of a failure from a reservation model fed by the request
       heads and the bank's ``ack_epoch``. An SC after its own tile's store
       counts in no bin
   * - NI arbitration
     - ``jv_ni_cov``
     - ``c_ni_arb_two``, ``c_ni_arb_three``: requests presented on two or on
       all three requester ports in one cycle. ``c_ni_arb_three`` is left out
       of the goal in ``dv/coverage/exclusions.tsv``, because the core never
       presents a scalar LSU and a VLSU request together, which
       ``a_lsu_vlsu_apart`` checks
   * - Reorder
     - ``jv_ni_cov``
     - ``c_ni_rsp_out_of_order``: a response for a tag other than the oldest
       sent, counted only while one requester has requests open, because the
       tag ranges of the requesters are not seen at the ports.
       ``c_ni_rsp_in_order_bypass``: a response for the oldest tag with a
       younger one open. ``c_ni_rsp_backpressure``: ``rsp_valid`` with
       ``rsp_ready`` low on a requester port
   * - AXI responses
     - ``jv_sys_port_cov``
     - ``c_axi_read_<code>`` and ``c_axi_write_<code>`` for ``OKAY``,
       ``SLVERR`` and ``DECERR`` on R and B beats.
       ``c_axi_read_behind_write`` and ``c_axi_write_behind_read``: a tile
       read (write) reaches the system port while an AXI write (read) of its
       64-byte word is open
   * - Register access
     - ``jv_sys_port_cov``
     - ``c_reg_read_<register>`` and ``c_reg_write_<register>``, 70 points,
       one per register of the map and direction, for an access answered
       ``OKAY`` at any tile, partition, channel or mailbox.
       ``c_reg_read_write_same_cycle`` (AR and AW taken in one cycle),
       ``c_reg_read_slverr`` and ``c_reg_write_slverr``
   * - Reconfiguration
     - ``jv_node_cov``, ``jv_part_ctrl_cov``
     - At each node's tile sideband: ``c_reconf_move`` (the partition of a
       valid configuration changes), ``c_reconf_clock_gate`` (``clk_en``
       falls), ``c_reconf_tile_reset`` (``rst`` rises without isolation) and
       ``c_reconf_drain_timeout`` (``quiesce`` falls with the epoch of its
       rise, which a host abort also does). At the controller's ports:
       ``c_reconf_power_gate`` (a power request rises) and
       ``c_reconf_power_timeout`` (a request rises again while a power-up
       waits for its acknowledge to fall)
   * - Gate handshake meets a response
     - ``jv_node_cov``
     - ``c_gate_rsp_cycle_0`` to ``c_gate_rsp_cycle_5`` and
       ``c_gate_rsp_drain``: a response head for the node's tile enters the
       node in cycle 0 to 5 after ``quiesce`` reaches the node, or later, in a
       window that ends with ``clk_en`` falling
   * - Commit result
     - ``jv_part_ctrl_cov``
     - ``c_result_<code>``, 7 points: the ``RESULT`` field in the answer to
       each ``PART_STATUS`` read on the register bus

The gate window is taken from ``quiesce`` to the clock stop, because the
power handshake always follows the clock stop, when no response can reach
the tile (Julier-VPU Partitioning and Reconfiguration, section 3). Cycles 0
to 5 are those in which the controller still ignores the quiesced report.
Responses from the node's own bank stay inside the node and are not counted.
A result or a register is counted only when a test reads it. The reference
model prints the counts of the reconfiguration and synchronization events at
the end of every test (results by code, retries, errors, generations,
mailbox words).

The response VC row has a point only for a response on VC 1 at the system
port, because no checker counts the VC of the responses at each tile yet.
Points that no test hits are listed with their reasons in the known-issues
list of the README, and ``dv/coverage/known_misses.tsv`` carries the missed
cover point goal.

5 Corner Cases
==============

The corner cases required of the suite are given below with the test that
covers each.

.. list-table:: Required corner cases
   :header-rows: 1
   :widths: 40 22 38

   * - Case
     - Test
     - Pass condition
   * - A repartition arrives halfway through an indexed vector store with 16
       writes in flight
     - ``top_move_vec_store``
     - The move is written while at least 16 writes of the indexed store
       are outstanding, which the other tiles of the partition bring about
       by streaming loads from the same far bank. When the count has dropped
       to 15 by the time the write is accepted, the tile moves back and the
       move is tried again, up to four times. Every write reaches its bank
       once, the move completes and the tile stores on after it
   * - An AMO targets a bank whose window is being reassigned
     - ``top_amo_bank_reassign``
     - Two banks of P1 move to another partition and back, three times,
       while P1's tiles make AMOs to every bank. Every AMO reaches its bank
       once with the old value the model predicts, and no ownership error
   * - A PMP fault on element 7 of a strided load
     - ``top_vec_pmp_fault_elem7``, ``vlsu_pmp_inner_entry``
     - Load access fault, ``vstart`` 7, elements 0 to 6 written, 7 onward not.
       The load then resumes at element 7 and completes
   * - A response arrives at a tile in the middle of a gate handshake
     - ``top_rsp_during_gate``
     - The tile's DRAM accesses wait in a 1,200-cycle AXI stall when its
       clock gate is committed. The commit lasts until the responses are
       delivered, none is dropped, and no request or response reaches the
       tile while its clock is stopped
   * - A barrier loses a member before it completes
     - ``sync_barrier_leave``
     - Three tiles wait at barrier 0 while the fourth runs traffic. The
       barrier completes at the switch that moves the fourth out, once, and
       not before

6 Targets
=========

The targets of the requirements, and the vector rates of the architecture
and the segment rates marked as such, are measured by the tests below, all
run by ``make test``.
The table after them gives the cycle counts that are measured without a
limit.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 44 18 20 18

   * - Target
     - Limit
     - Test
     - Make target
   * - Move of four tiles while a third partition streams a FIR from shared
       memory (section 6.2)
     - 2,000 cycles, at most 2% loss
     - ``top_perf_move``, ``top_perf_move_vec``, ``top_perf_move_banks``
     - ``make test``
   * - Uniform random 64-byte reads from all 16 tiles
     - at least 70% of peak bank bandwidth
     - ``smem_bw_uniform``
     - ``make test``
   * - 64-tap int16 FIR from TCM
     - at least 85% of peak MAC rate
     - ``fir_tcm_mac_rate``
     - ``make test``
   * - Unloaded 64-byte read from the farthest bank
     - at most 40 cycles
     - ``latency_far_bank``
     - ``make test``
   * - ``vlseg2e16.v`` at LMUL 4 from the TCM, 8 groups each (architecture rate)
     - 222 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vsseg2e16.v`` at LMUL 4 to the TCM, 8 groups each (architecture rate)
     - 222 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vredsum.vs`` at LMUL 8 and SEW 16, 8 groups each (architecture rate)
     - 222 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vwredsum.vs`` at LMUL 4 and SEW 16, 4 groups each (architecture rate)
     - 190 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vslidedown.vx`` at LMUL 8 and SEW 16, 8 groups each (architecture rate)
     - 222 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vslideup.vx`` at LMUL 8 and SEW 16, 8 groups each (architecture rate)
     - 222 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vlm.v`` at SEW 8 and LMUL 8 from the TCM, 1 group each (architecture rate)
     - 166 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vsm.v`` at SEW 8 and LMUL 8 to the TCM, 1 group each (architecture rate)
     - 166 cycles for 8
     - ``vec_rate_group``
     - ``make test``
   * - ``vlsseg2e16.v`` at LMUL 1 and 4 and ``vlsseg4e32.v`` at LMUL 1 from the
       TCM, 32, 128 and 32 field elements each (segment rate)
     - 222, 414 and 222 cycles for 8
     - ``vec_rate_seg_stride``
     - ``make test``
   * - ``vssseg2e16.v`` at LMUL 1 and 4 and ``vssseg4e32.v`` at LMUL 1 to the
       TCM, 32, 128 and 32 field elements each (segment rate)
     - 222, 414 and 222 cycles for 8
     - ``vec_rate_seg_stride``
     - ``make test``
   * - ``vluxseg2ei16.v`` at SEW 16 and LMUL 1 and 4 and ``vluxseg4ei16.v`` at
       SEW 32 and LMUL 1 and 2 from the TCM, 32, 128, 32 and 64 field
       elements each (segment rate)
     - 222, 414, 222 and 286 cycles for 8
     - ``vec_rate_seg_index``
     - ``make test``
   * - ``vsuxseg2ei16.v`` and ``vsuxseg4ei16.v`` of the same shapes to the TCM
       (segment rate)
     - 222, 414, 222 and 286 cycles for 8
     - ``vec_rate_seg_index``
     - ``make test``
   * - ``vlseg2e16.v`` at LMUL 1 and 4 and ``vlseg4e32.v`` at LMUL 1 from the
       TCM without the range check, and ``vsseg2e16.v`` and ``vsseg4e32.v``
       of the same shapes (segment rate)
     - 222, 414 and 222 cycles for 8
     - ``vec_rate_seg_unchecked``
     - ``make test``

The rows marked as architecture rates are not requirements. They come from
the vector throughput specification of the Julier-VPU Architecture
(sections 5.4 and 5.5): unit-stride segment and mask accesses move one
element group (32 bytes, one vector register) per cycle, slides write one
element group per cycle after a fixed start-up, and a reduction combines
each element group as it is read. ``vec_rate_group`` runs each instruction
eight times back to back on one tile between two ``mcycle`` reads, with a
fence before the second read, and fails with exit code 2 when a block takes
longer than its limit. The limit allows one cycle per element group of each
instruction, 16 cycles of start-up per instruction and 30 cycles per block
for the fences and the counter reads. Figure i of the test is the cycle
count of block i over its limit. The reductions and slides are chained
through their results, so their start-up is not hidden by overlap.

The rows marked as segment rates hold strided and indexed segment accesses,
and unit-stride segment accesses that fail the core's range check, loads and
stores alike, to the rate of strided and indexed accesses with one field:
four field elements per cycle from the TCM. The limit adds the
overhead of ``vec_rate_group`` (16 cycles per instruction, 30 per block).
The strided and indexed segments lie 96 bytes apart (three banks), so every
four segments in a row sit in four different TCM banks. The unit-stride ones
cross the boundary of two locked PMP entries, which bind M-mode as well. The architecture's rate table still
gives one element per cycle for these accesses and one every two cycles for
their stores, so the unit misses these limits (README, section 5).
``vec_rate_seg_stride`` also times two unit-stride segment store streams and
prints them against one register per cycle plus nf + 1 cycles of reads and
16 cycles of start-up per instruction, without judging them.

``fir_tcm_mac_rate`` runs the 64-tap FIR on one tile with samples, taps and
results in the TCM. It times eight blocks of 64 outputs with ``mcycle``,
after one warm-up block, and checks every output against a scalar loop in the
same program. The figure is the number of MACs over 8 times the cycles.
``smem_bw_uniform`` runs on all 16 tiles. After a start handshake in shared
memory every tile issues 512 ``vle64`` loads of 64 bytes at random 64-byte
aligned addresses over the 2 MiB window, sixteen independent loads per round
into the 16 register pairs, and times them with ``mcycle``. The figure is
the bytes read over 256 times the longest tile's cycles. Both programs
publish their figure in DRAM, the testbench prints it as ``tb: figure``
before it judges the run, and the program fails with exit code 2 below the
limit. With ``+mem_counters`` the testbench also prints, for every tile, the
mean requests outstanding, the loaded round trip and the cycles a request
was refused by the NI or a memory instruction waited for a unit slot or its
registers.

The rates below have no limit in the requirements. They are printed as
``tb: FIGURE`` lines by the test named with each.

.. list-table:: Measured rates
   :header-rows: 1
   :widths: 44 38 18

   * - Operation
     - Test
     - Make target
   * - ``vlseg2e16.v`` at LMUL 4 from the TCM, cycles per instruction
     - ``vec_rate_seg_reduce_slide``
     - ``make test``
   * - ``vredsum.vs`` at LMUL 8 and SEW 16, cycles per instruction
     - ``vec_rate_seg_reduce_slide``
     - ``make test``
   * - ``vslidedown.vx`` at LMUL 8, cycles per instruction
     - ``vec_rate_seg_reduce_slide``
     - ``make test``
   * - ``vsseg2e16.v`` at LMUL 4 and ``vsseg4e32.v`` at LMUL 2 to the TCM, 8
       registers each, cycles for 8 back to back (figures 6 and 7)
     - ``vec_rate_seg_stride``
     - ``make test``

6.1 Shared-Memory Read Breakdown
--------------------------------

With ``+bw_breakdown`` three bound monitors follow every VLSU read of
shared memory from the requester port of the NI to the bank and back, and
``smem_bw_uniform`` prints the result before it judges the run. The
monitors sit at unit ports only. ``jv_bw_ni_mon`` is bound to ``jv_ni``
(VLSU port, request and response links, tile configuration),
``jv_bw_bank_mon`` to ``jv_smem_bank`` (request and response links, and
``cand_valid_o`` and ``issue_i`` of ``u_ingress``, which mark the issue of
the oldest request in stage I), and ``jv_bw_router_mon`` to the input links
of every router. The round trip is split into the segments below.

.. list-table:: Round-trip segments
   :header-rows: 1
   :widths: 26 37 37

   * - Segment
     - Starts
     - Ends
   * - NI and request network
     - Request taken at the VLSU port of the NI
     - Head on the bank's request link
   * - Bank input queue
     - Head on the bank's request link
     - Issue in stage I
   * - Bank service
     - Issue in stage I
     - First response flit on the bank's response link
   * - Response network
     - First response flit out of the bank
     - Last flit on the NI's response link
   * - NI reorder wait
     - Last flit on the NI's response link
     - Last beat taken by the VLSU

A request taken at the VLSU port is expected on the request link with the
destination and bank-local address that the tile's partition entry gives
(Julier-VPU Architecture, section 3), with its own op and size. The NI
injects the requests of each request VC in the order it took them, so
every head is compared with the oldest VLSU request not yet sent on the
same VC, and a head that differs belongs to another requester. The tag of
the matched head then finds the bank's record of the request, keyed by
source and tag and checked against bank and address, and the response
flits. A bank serves requests in arrival
order, so each issue takes the oldest waiting head, and each first
response flit must carry the source and tag of the oldest issued request.
Every beat the VLSU takes is compared with the flit of the same tag and
beat.

The reorder wait is also split at the later of the last flit and the
delivery of the next older read. The first part is the time spent behind
older reads and the second the read's own delivery. The test fails when
any of the events below is seen.

* A VLSU request that is answered but was never sent, or a response flit
  whose tag is not outstanding.
* A tag sent while still in use, or a beat that differs from its flit.
* An issue with no head waiting, or a bank response that is not for the
  oldest issued request.
* A bank response to a tile that its NI never receives, or a VLSU request
  still open when the breakdown is printed.
* A segment that is negative or not a whole number of clock periods, or a
  read whose segments do not add up to its round trip. The segments come
  from time stamps at their two ends and the round trip is counted in edges
  of the NI clock while the read is open. Because the stamps telescope, the
  sum alone only catches a clock that stops or skips. A wrong match is
  caught by a negative segment, the bank and address check and the data
  comparison.
* No matched read at all.

Occupancies are sampled in every cycle in which a VLSU read is open
anywhere in the array. A bank's queue holds the heads that have arrived
and not issued. A router input VC holds the flits received on that link
and VC whose credit has not yet been returned. Per tile the monitor also
counts, from its first request to its last response, the mean number of
reads open, the cycles in which fewer than 16 were open and the VLSU
presented no request, the cycles in which the NI refused a request and the
cycles in which the VLSU held a response back.

The breakdown below was printed by ``make test TEST_ARGS="--test
smem_bw_uniform"``, each run with 8,192 reads matched and no monitor error.
Commit dbd7f59 holds the RTL of c9677f9 with the monitors, and d70ca2f adds
the response router in which a head takes any free VC with room for its
whole packet. Commit c7d5604 adds an NI with one injection queue per request
VC and printed every figure of d70ca2f unchanged, because the test sends no
request on VC 1 while it measures. Each cell gives the mean and the 95th
percentile in cycles.

.. list-table:: Round trip of smem_bw_uniform, mean and 95th percentile
   :header-rows: 1
   :widths: 34 33 33

   * - Segment
     - dbd7f59
     - d70ca2f, c7d5604
   * - NI and request network
     - 10.2, 15
     - 10.2, 15
   * - Bank input queue
     - 6.6, 42
     - 4.4, 33
   * - Bank service
     - 9.0, 25
     - 8.2, 24
   * - Response network
     - 25.9, 50
     - 29.3, 59
   * - NI reorder wait
     - 37.7, 87
     - 38.8, 92
   * - Of which behind older reads
     - 33.9, 83
     - 34.9, 88
   * - Round trip
     - 89.4, 129
     - 90.9, 135
   * - Bandwidth (figure 0)
     - 51.6%
     - 50.9%

The issue side and the queues of the same runs are summarized below, as
the range over the 16 tiles, banks or routers.

.. list-table:: Issue side and occupancy of smem_bw_uniform
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - dbd7f59
     - d70ca2f, c7d5604
   * - Reads open per tile, mean
     - 12.2 to 12.8
     - 12.2 to 12.7
   * - Cycles with a free tag and no request, per tile
     - 2,592 to 2,745 of 3,577 to 3,846
     - 2,598 to 2,750 of 3,634 to 3,901
   * - Cycles the NI refused a request, or the VLSU held a response
     - 0
     - 0
   * - Bank queue heads, mean and peak
     - 0.02 to 2.63, peak 15
     - 0.04 to 1.79, peak 17
   * - Request router VC 0 flits, mean per router
     - 0.34 to 0.64
     - 0.33 to 0.63
   * - Response router flits per router, VC 0 and VC 1, mean
     - 2.42 to 5.94 and 1.56 to 4.32
     - 2.36 to 6.33 and 1.94 to 5.75
   * - Fullest response input buffer, flits
     - 3, its whole depth
     - 4, its whole depth

The NI reorder wait is the largest segment in both runs, and nearly all of
it is spent behind older reads. A read's own four beats take about four
cycles, the VLSU never holds a response and the NI never refuses a request.
The wait is therefore the in-order return turning the spread of the bank
and response segments into a delay for every younger read. Those segments
together take 41 to 42 cycles on average. The response network alone
takes 26 to 29, more than the 17 cycles that section 11.1 of the Julier-VPU
Architecture budgets for all four flits of a read from the farthest bank.
The request side is not the limit. Request VC 0 holds well under one flit
per router, the request segment has a 95th percentile of 15 cycles, and
the bank queues average under three heads, so request VC 0 is not held
behind a full bank queue.

The response router change moves waiting out of the bank queue and into
the response network (mean 25.9 to 29.3 cycles) with both VCs in use, and
leaves the round trip and the bandwidth where they were. The NI change does
not touch this traffic. On the issue side
every tile keeps only 12.2 to 12.8 of its 16 reads open, and in about 70% of
its cycles the VLSU has a free tag and presents no request. By Little's law
16 reads open at the same 90-cycle round trip would reach about 71%, before
the extra load lengthens the round trip, so the
two changes that the figures point to are a shorter tail in the response
network and bank service, which shortens the reorder wait, and a VLSU that
keeps its 16 tags in use.

The response router that shipped takes any free VC with a credit instead
(Julier-VPU Architecture, section 4). The same test on cb99ae2, which holds
it with the NI change and the registered boundaries of the tile, gives the
figures below, and every read is again matched with no monitor error.

.. list-table:: Round trip of smem_bw_uniform on cb99ae2, mean and 95th percentile
   :header-rows: 1
   :widths: 50 50

   * - Segment
     - cb99ae2
   * - NI and request network
     - 10.2, 15
   * - Bank input queue
     - 1.0, 6
   * - Bank service
     - 5.4, 12
   * - Response network
     - 21.5, 38
   * - NI reorder wait
     - 18.9, 48
   * - Of which behind older reads
     - 15.0, 44
   * - Round trip
     - 56.9, 83
   * - Bandwidth (figure 0)
     - 58.9%

The round trip falls by a third, and each tile now keeps only 7.9 to 9.4
reads open, with a free tag and no request in 2,727 to 2,815 of its 3,239
to 3,352 cycles. The request slots of the load-store unit never fill, so
the rate at which the tile issues loads, about one every 6.4 cycles, now
sets the figure. 70% needs one about every 5.7 cycles.

6.2 Move Target
---------------

The move target is measured on the 4x4 bench with the layout of most
partition tests: P0 holds tiles 0 to 3 and banks 0 to 3, P1 tiles 4 to 7
and banks 4 to 7, and P2 tiles 8 to 15 and banks 8 to 15. Every P2 tile
streams the 64-tap FIR kernel of ``fir_tcm_mac_rate`` with its samples and
results in shared memory, taps in the TCM, and writes a progress word to
DRAM after each block of 64 outputs. Each test runs one 30,000-cycle window
twice from array reset, first without the move and then with it, and
compares P2's throughput over the same cycles. The move starts a quarter of
the way into the window. Its time is counted from the cycle the ``COMMIT``
write is presented to the rise of ``irq_o``. The three tests differ in what
the other partitions run and in what the commit changes, as listed below.

.. list-table:: Move target tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Traffic of P0 and P1
     - Commit
   * - ``top_perf_move``
     - Tiles 4 to 7 run scalar stores, loads and AMOs on their window,
       tiles 0 to 3 are idle
     - Tiles 4 to 7 move to P0, which keeps banks 0 to 3
   * - ``top_perf_move_vec``
     - Tiles 4 to 7 run 256-byte ``vle64.v`` and ``vse64.v`` pairs on their
       window with 16 requests per pass, tiles 0 to 3 are idle
     - As ``top_perf_move``. ``COMMIT`` is written once every moving tile
       holds at least four vector requests, and each must still hold one
       when the write is accepted
   * - ``top_perf_move_banks``
     - Tiles 4 to 7 as in ``top_perf_move_vec``, tiles 0 to 3 run scalar
       traffic
     - Tiles 4 to 7 and banks 4 to 7 move to P0, P1 becomes invalid, so
       banks 4 to 7 change owner and all eight tiles of P0 drain

6.2.1 Throughput
^^^^^^^^^^^^^^^^

Throughput is counted at each P2 tile's vector memory port, where the
testbench stamps every last response beat accepted by the VLSU. A FIR block
takes 64 unaligned 128-byte loads and one 256-byte store, about 190
completions, so the eight tiles complete about 19,000 in a window and one
completion is about 0.005% of it. The loss is one minus the ratio of the
completions with the move to those without, both counted over window cycles
0 to 29,999. The test fails above 2% loss or above 2,000 move cycles, and
prints the loss over the cycles from the first host write of the move to
2,000 cycles after done, the mean delay of each tile's last completion, the
whole FIR blocks of the old count, and the mean round trip at P2's scalar
and vector memory ports in both runs.

Both runs must start at the same phase of the FIR. Each run waits 64 cycles
after reset, reseeds the simulator's random generator with the test seed,
loads the program, writes the table and starts the tiles. The DRAM and host
models then draw the same latencies and ready patterns in both runs. The
window opens in the cycle tile 8's second progress word reaches DRAM,
polled every cycle. The test compares the stamps of every P2 completion
before the first host write of the move and fails if any differs between
the runs, so the two windows are known to be aligned to the cycle.

``top_perf_move`` keeps the scenario, window, move, limits and seed of the
earlier test that counted whole FIR blocks, and counts the same work about
190 times more finely, so it replaces that test.

6.2.2 Flit Waits
^^^^^^^^^^^^^^^^

Monitors bound to every router, to both halves of every mesh stop and to
every bank count, per cycle of the window, the P2 flits that wait and the
cause. They see only the links (valid, VC, head, tail, destination, payload
and credit) and the bank's configuration sideband. A flit belongs to the
partition in its request head, and a response to the partition of its
destination tile. Responses to the system port belong to no partition.
The system port, the synchronization unit and the NIs are not monitored.

Each monitor keeps a copy of every input VC buffer. A head flit that
leaves is matched to the input whose front head has the same destination
and payload, and a body flit to the input that holds the output VC. The
monitor learns each input's output per destination from the heads it sees
leave. It follows the flits held downstream of each output VC from the
flits sent and the credits returned, against a depth of three request flits
on a link into a router input and four elsewhere, raised to the most ever
held. A flit that leaves without a match, or a credit returned with nothing
held, fails the test, because the counts would then not hold.

A P2 flit waits in a cycle when it is at the front of its input VC buffer,
has stayed at least the shortest stay seen at that kind of unit (two cycles
in a router, none in a stop), and does not leave. The cycle is put down to the first cause in the table below.

.. list-table:: Wait causes at routers and stops
   :header-rows: 1
   :widths: 18 82

   * - Cause
     - Condition
   * - sequence
     - The output it needs is the tile output of a stop whose tile domain is
       in reset or isolated
   * - other link, own
     - The output it needs sends a flit of another partition (other link) or
       of P2 (own) in that cycle
   * - other VC
     - Every output VC it may take is held by a packet of another partition
       that has not sent its tail
   * - other credit
     - No output VC it may take has a credit, and the flits held downstream
       include one of another partition
   * - own
     - The output VCs are held or full with P2 flits only
   * - no cause
     - An output VC is free and has room, and the flit still stays

At a bank, a P2 request waits in every cycle from its head arriving to its
last response flit leaving in which no P2 response flit leaves. The cycle
is put down to other link when the bank sends another partition's response,
to sequence while the bank's configuration epoch differs from its
acknowledged epoch, and to own otherwise.

A P2 flit waited behind the moving partitions in a cycle counted as other
link, other VC or other credit, and behind the controller's sequence in a
cycle counted as sequence. No-cause waits are frequent in both runs (about
18,500 before the move), so only their difference between the runs means
anything. A no-cause wait between the first host write and done that the
run without the move does not have in the same cycles would also point at
the sequence, so both counts are printed. The test prints the counts of
both runs before, during and after the move, and each site with waits
behind other partitions or a change of 50 or more. It fails on any sequence wait,
because the Julier-VPU Architecture (section 7.2) states that no step of
the sequence stalls another partition.

6.2.3 Results
^^^^^^^^^^^^^

The figures below were measured by ``make test`` on the 4x4 bench, one seed
per test, on de47f3d, which holds the response router that takes any free
VC with a credit. The loss and the wait counts cover the 30,000-cycle
window, and the local loss the cycles from the first host write of the move
to 2,000 cycles after done. A negative loss means the run with the move
finished more accesses. The two runs are identical up to the move, and
after it the DRAM model draws other latencies, so a few tenths of a percent
either way are the environment rather than the move.

.. list-table:: Move target figures
   :header-rows: 1
   :widths: 25 11 15 11 11 14 13

   * - Test (seed)
     - Move cycles
     - Completions without, with
     - Loss
     - Local loss
     - Waits behind other, without, with
     - Sequence waits
   * - ``top_perf_move`` (518)
     - 87
     - 20,175, 20,175
     - 0.000%
     - 1.046%
     - 56, 113
     - 0
   * - ``top_perf_move_vec`` (519)
     - 148
     - 19,936, 19,974
     - -0.191%
     - 1.270%
     - 7, 206
     - 0
   * - ``top_perf_move_banks`` (520)
     - 115
     - 20,016, 19,979
     - 0.185%
     - 0.198%
     - 160, 327
     - 0

The no-cause waits between the first host write and done are equal in both
runs of every test, except for one more in ``top_perf_move``. These counts
were read on the run of 14d415b, and the later ones of de47f3d agree. The added
waits behind other partitions sit on P2's path to and from the system port
at node 0: at the response side of the node 0 stop, in the response routers
of nodes 0 to 3 and in the request router of node 4. After the move the
moved tiles use banks 0 to 3, so their responses share that path. The
monitors find no wait caused by the commit sequence, and in two tests P2
runs faster than without the move while the moving tiles drain. Note that the two runs draw different DRAM
latencies once their traffic differs, so part of a loss of a few tenths of
a percent can come from that difference rather than from the move.

7 Vector Unit
=============

7.1 Spike comparison
--------------------

A test program whose source holds the line ``march: zve64x`` is a vector
program. ``dv/bin/build_programs`` compiles it with
``-march=rv64ima_zicsr_zifencei_zve64x_zvl256b`` and runs Spike with the ISA
string ``rv64ima_zicsr_zifencei_zve64x_zvl256b``, which gives VLEN 256 and
ELEN 64, together with ``--priv=mu`` and ``--pmpregions=8``. The start-up
code of a vector program sets ``mstatus.VS`` to dirty and clears all 32
vector registers, because Spike starts them at zero and the RTL does not.
The Spike build used is the one of the PyPI package ``spike``, which takes
VLEN from the ISA string and has no ``--varch`` option.

The retirement trace of a vector instruction comes in two parts. The core
trace carries privilege, PC, instruction word and scalar register writes
(``vmv.x.s``, ``vcpop.m``, ``vfirst.m``, ``vsetvl``). The vector trace
``rtl_vec_hart<id>.log`` is written by ``jv_vec_trace``, bound into
``jv_vec`` through its interface instances, with one line per dispatched
instruction in program order. A faulting memory instruction has a line only
when it wrote a register before the fault, as in Spike. Its fields are listed
below.

.. list-table:: Vector trace fields
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Content
   * - ``e<sew> m<lmul> l<vl>``
     - vtype and vl at dispatch, vl after a fault-only-first trim
   * - ``vstart``
     - vstart at dispatch, compared with Spike's value before the instruction
   * - ``v<n> <value>``
     - Every register the instruction wrote, in memory byte order, after its
       last write. A digit not written since reset is printed as ``?``
   * - ``c3104_vl``
     - New vl of a trimmed fault-only-first load

The monitor keeps an architectural copy of the 32 registers. A load write is
decoded at the command's EEW (SEW for indexed loads), a cross-lane write at
the command's SEW (mask results at the mask layout, whole-register moves at
``from_w``, widening reductions at 2*SEW) and an arithmetic write at the
micro-op's destination width. Arithmetic writes are taken at each lane's VRF
write port by a tap bound into ``jv_vlane_vrf``. A relayout must leave the
value of its register unchanged, which the monitor checks.
``dv/bin/compare_trace`` pairs Spike's vector lines with the vector trace and
checks vtype, vl, vstart and, for every register either side wrote, its value
after the instruction against the other side's value. A register that only
one side wrote is accepted when its value is unchanged, and such writes are
counted in the output.

Every directed and random vector program also stores each result with a
whole-register store to the TCM and reads it back into a scalar register, so
every value also reaches the core trace. The segment, slide, reduction and
mask programs (``vec_seg_unit`` to ``vec_mask_ldst``) skip that step to keep
their run time down. Their register results are compared through the vector
trace only, and every block they store is read back with vector loads.
Element addresses and vector store data are compared only through these
read-backs and the later loads of the stored memory. For strided and
indexed segments, the four programs ``vec_seg_stride_e8_e64`` to
``vec_seg_index_e16_e32`` close that gap. Their scalar reference reads every
loaded register and every stored byte back with scalar loads and fails the
program on a difference, so the values also reach the core trace.

A program that reads ``mcycle`` or ``cycle`` can still be compared.
``dv/bin/compare_trace`` marks the register such a read writes, and every
register an ALU instruction computes from a marked one. The values written to
marked registers and the data of stores from them are not compared, and the
count is printed. Addresses, control flow and all other values are, so a
branch that goes another way on a cycle count, or a load of a stored count,
is a mismatch. ``vec_rate_group``, ``vec_rate_seg_stride`` and
``vec_rate_seg_index`` and ``vec_rate_seg_unchecked`` are compared this way.

7.2 Limits of the comparison
----------------------------

The points below are not covered by the Spike comparison.

* Spike raises an illegal-instruction exception for arithmetic with a
  nonzero ``vstart``, as the design does. ``vec_vstart`` compares that trap,
  and nonzero ``vstart`` on loads and stores at every SEW and LMUL. Arithmetic
  from a nonzero ``vstart`` is tested by the lane testbench only.
* After a trap, Spike's log shows no new ``vstart``, so the expected
  ``vstart`` of the next vector instruction is wrong unless the handler
  writes ``vstart`` itself. The vector PMP programs do.
* ``vmulh``, ``vmulhu``, ``vmulhsu`` and ``vsmul`` at SEW 64 are not part of
  Zve64x and are not generated.
* Unordered indexed stores use distinct offsets, because their order among
  equal addresses is not defined.
* Spike executes some encodings that RVV 1.0 reserves and the design traps,
  for example a widening reduction whose scalar lies in its source group or
  a masked instruction that also reads v0 as data (a register read at two
  EEWs). The directed programs avoid them, and ``vec_reserved_trap`` checks
  the traps.
* Spike logs every vector store that traps, with its memory writes and the
  ``vstart`` it leaves, and a trapped load only when it wrote a register. The
  vector trace prints faulting accesses by the same rule. Memory writes of a
  vector store are not compared, so ``vec_seg_fault_store`` checks the
  stored bytes itself with scalar loads, which are compared.
* RVV 1.0 lets a segment store that faults inside a segment write some fields
  of that segment first. Spike writes the fields below the faulting one, and
  the design writes none (architecture, section 5.5).
  ``vec_seg_fault_fields`` checks the design's rule with scalar loads at the
  trap, so it is not compared with Spike. It fails on Spike at its first
  check of a segment that faults at field 1 or later.

7.3 Lane testbench
------------------

The ``vlane`` bench drives one ``jv_vlane`` (lane 0) through its ports. It
writes operands through the ``vxl`` and ``vlsu_ld`` ports, issues one micro-op
per cycle, and reads each destination back through the ``vlsu_st`` port after
its write-back. The expected values come from ``tb_vlane_model_pkg``, written
from the rounding, saturation and multiply rules of the RVV 1.0 text. Every
write-back must arrive 4 cycles after issue (5 for a SEW 64 multiply, which
holds ready low from issue until its write, so no micro-op is taken in
between), in order, with the micro-op's id
and last flag, and ``vxsat`` must equal the OR of the saturation of the
active elements. Inactive elements must keep the old value.

The micro-op forms the bench uses for widening and narrowing are given below.

.. list-table:: Widening and narrowing micro-ops in the lane testbench
   :header-rows: 1
   :widths: 24 76

   * - Form
     - Encoding
   * - Widening multiply-add
     - ``d_w`` OW_WIDE, ``act_w`` 2*SEW, ``a_part[0]`` and ``b_part[0]`` the
       narrow half, ``c_reg`` the wide accumulator. LOP_MACC is the signed
       form
   * - Clip
     - ``a_w`` OW_WIDE, ``act_w`` 2*SEW, result in half ``d_half`` of the
       destination word, shift amounts from the same half of ``b_reg``
       (``b_part[0]`` equal to ``d_half``)
