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

2 Reference Model
=================

The model holds the shared memory as 64-byte words per bank, a DRAM image fed
by the testbench, the bank reservations per tile and word, the bank owners
and, per tile, the partition configuration in use. Its reset state is the
reset table of the interface specification. The checks it makes are listed
below.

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
   * - End of test
     - No request unanswered, no packet unmatched, memory equal to the
       expected image where the test compares it

3 Tests
=======

The tests below form the suite, as listed in the test list. A test marked
exists is in the list, and its result is in the known-issues list when it
fails. A test marked planned does not exist yet, and its unit may not be
built.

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
     - Random traffic on every port and both VCs with random credit return,
       nothing lost or duplicated, order per source and destination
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
     - Random traffic between all endpoints
     - exists
   * - mesh
     - ``mesh_tile_reset_4x4``, ``mesh_tile_reset_2x2``
     - Credit reload toward a tile leaving reset, isolation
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
   * - part
     - ``part_commit``
     - Validation, classification and epoch delivery
     - planned
   * - part
     - ``part_drain_timeout``
     - Drain timeout restores the old epoch and membership
     - planned
   * - part
     - ``part_pwr_timeout``
     - Missing power acknowledge leaves the tile isolated with ``PART_ERR``
     - planned
   * - vlsu
     - ``vlsu_pmp_stride``
     - PMP fault on element 7 of a strided load, ``vstart`` 7
     - planned
   * - vlane
     - ``vlane_fixed_point``
     - Every fixed-point op in all four rounding modes against a C model
     - planned
   * - top
     - ``axil_regs``
     - Register map, reset values, W1C, SLVERR ranges
     - exists
   * - top
     - ``main_path``
     - A program on every tile through NI, mesh, banks and AXI, compared with Spike
     - exists
   * - top
     - ``isa_alu``, ``isa_branch``, ``isa_loadstore``, ``isa_muldiv``, ``isa_amo``, ``isa_csr``, ``isa_traps``
     - Directed ISA programs on one tile, compared with Spike
     - exists
   * - top
     - ``random_isa``
     - Random ISA program on one tile, compared with Spike
     - exists
   * - top
     - ``lrsc_contention``
     - LR/SC and AMO contention from all tiles on few words
     - exists
   * - top
     - ``window_fault``, ``window_fault_self``
     - Access faults outside the partition's windows
     - exists
   * - top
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
   * - top2x2
     - ``axil_regs``, ``main_path``, ``lrsc_contention``
     - The same tests on the 2x2 build
     - exists
   * - top
     - ``isa_pmp``
     - PMP modes, TOR bounds, priority, locked entries in M mode, compared with Spike
     - exists
   * - top
     - ``isa_icache``
     - Refills per line under LRU and ``fence.i`` after rewritten code
     - exists
   * - top
     - ``isa_interrupts``
     - Timer, software and bus-error interrupts, ``wfi``, self-checking
     - exists
   * - top, top2x2
     - ``tile_ctrl``
     - Host HALT, RESUME, START and STATUS through AXI4-Lite
     - exists
   * - top
     - ``tile_reset``
     - One tile reset in mid-traffic of the others
     - exists, fails until the commit sequence is built
   * - top
     - ``review_stale_sc``, ``review_stale_sc_tiles``
     - An SC after a cancelling SC to another bank fails
     - exists
   * - top
     - ``review_fetch_stale``
     - No stale code after ``fence.i``
     - exists
   * - top
     - ``review_pmp_inner``
     - A PMP guard entry inside a larger region faults a scalar load
     - exists
   * - top
     - ``review_dram_backpressure``
     - Shared-memory reads progress while the AXI port stalls
     - exists, needs a testbench stall feature
   * - top
     - ``icache_move``
     - Different code at one address in two partitions after a move
     - planned

4 Cover Points
==============

The cover points below are collected in the top-level and unit benches. They
are read from the coverage data file.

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

5 Corner Cases
==============

The corner cases required of the suite are given below with the test that
covers each. All of them need units that are not built yet, so all are
planned.

.. list-table:: Required corner cases
   :header-rows: 1
   :widths: 40 22 38

   * - Case
     - Test
     - Pass condition
   * - A repartition arrives halfway through an indexed vector store with 16
       writes in flight
     - ``top_move_indexed_store``
     - Every write performed once, the move completes, memory equals the model
   * - An AMO targets a bank whose window is being reassigned
     - ``top_move_amo``
     - The AMO completes before the switch or is never sent, exactly once
   * - A PMP fault on element 7 of a strided load
     - ``vlsu_pmp_stride``, ``top_pmp_stride``
     - Load access fault, ``vstart`` 7, elements 0 to 6 written, 7 onward not
   * - A response arrives at a tile in the middle of a gate handshake
     - ``top_gate_response``
     - The response is delivered before quiesce is reported, no flit to a gated
       tile
   * - A barrier loses a member before it completes
     - ``top_barrier_leave``
     - The barrier completes at the switch exactly once, the leaving tile's
       arrival is retried

6 Targets
=========

The targets of the requirements are measured by the tests below, all run by
``make test``. Only the latency target has a test in the list so far.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 44 18 20 18

   * - Target
     - Limit
     - Test
     - Make target
   * - Move of four tiles while a third partition streams a FIR from shared
       memory
     - 2,000 cycles, at most 2% loss
     - ``top_perf_move``
     - ``make test``
   * - Uniform random 64-byte reads from all 16 tiles
     - at least 70% of peak bank bandwidth
     - ``top_perf_bandwidth``
     - ``make test``
   * - 64-tap int16 FIR from TCM
     - at least 85% of peak MAC rate
     - ``top_perf_fir``
     - ``make test``
   * - Unloaded 64-byte read from the farthest bank
     - at most 40 cycles
     - ``latency_far_bank``
     - ``make test``
