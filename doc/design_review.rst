========================
Julier-VPU Design Review
========================

1 Findings
==========

The plan of the array was reviewed against concrete cases before design work,
and reviewed again once the partition controller and the bank were planned in
detail. Findings 22 to 27 come from a review of the change that bounds the
load and store groups by the pool of remote requests instead of by
instruction slots, and findings 28 to 31 from a review of the response
network's change for the bandwidth target. Every fault found is listed below with its failing case, its severity,
the fix taken into the specification and what covers it. A covering test is
named as it appears in the test list, or as planned and marked "not yet
built" when it does not exist yet. ``make model`` names the Murphi runs of the
Julier-VPU Partitioning and Reconfiguration chapter, section 7.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A U-mode ``vlse32`` (base 0x1000_0000, stride 64, vl 16) has both ends
       in a 1 MiB read-write PMP region while a 64-byte no-access NAPOT entry
       at 0x1000_01C0 sits inside the range. The range check passes and
       element 7 is read from the guard.
     - Critical
     - A range passes only if both ends match one entry, no lower-numbered
       entry overlaps it, and it neither wraps nor leaves the low 4 GiB.
       Otherwise elements are checked one by one.
     - ``review_pmp_inner`` (the same guard against scalar loads),
       ``vlsu_pmp_inner_entry`` and ``vlsu_pmp_na4_lmul8`` (the vector forms)
   * - 2
     - Mailbox 0 holds 6 of 8 words and a tile posts four sends back to back.
       The fourth finds the mailbox full and the pending entry of the tile
       taken, so the sync unit must drop it or stall, and a stall blocks the
       receive that would free space.
     - Critical
     - Every sync-region access is non-posted, one outstanding per tile.
     - ``sync_mbox_backpressure`` (48 back-to-back sends into a mailbox
       holding six words, slow receiver). ``make model`` assumes
       one sync access per tile and flags a second.
   * - 3
     - A partition changes its bank set while three members wait at barrier
       0 and the fourth has stopped before arriving. The drain waits for the
       three parked tags and times out on every retry. A tile reset of a
       parked tile hangs the same way.
     - Critical
     - Every affected tile is marked draining. Its parked operation is
       withdrawn and answered with retry, and the core re-executes it after
       release.
     - ``make model`` run ``reconfig_swap`` (bank swaps with barriers,
       clean). The reset case is in ``reconfig_reset`` (clean, without the
       progress check). ``partctrl_drain_barrier`` (bank change with three
       members parked, drain timeout 1,000) and ``top_reset_parked`` (reset
       of a parked tile)
   * - 4
     - Quiesce and leave go out while the leaving tile's barrier load is in
       the mesh. The late arrival completes a generation early or parks
       forever, and an abort leaves the tile removed.
     - Critical
     - Membership changes only at the switch. A draining tile is answered
       with retry at once. An abort only clears the draining marks.
     - ``make model`` run ``reconfig_move`` (arrivals in flight at quiesce,
       clean). Drain timeouts are in ``reconfig_abort`` (clean, without the
       progress check). ``partctrl_leave_race`` (eight moves out of and back
       into a partition looping on barrier 0) and
       ``top_drain_timeout_barrier`` (drain timeout with three members
       parked, which then complete with the fourth)
   * - 5
     - A chained unit-stride ``vle64`` from DRAM retires at dispatch, younger
       instructions retire, then a read returns SLVERR. A precise trap would
       resume with wrong registers and chained consumers would wait forever.
     - Major
     - The error raises the machine bus-error local interrupt with the
       address in a custom CSR, and failed elements are written as zero.
     - ``vlsu_bus_err`` (error responses after the check in the load-store
       unit testbench). ``top_vld_slverr`` and ``top_bus_error_csrs`` at the
       array level
   * - 6
     - ``vse32 v1,(a0)`` waits on a chained multiply while a younger
       ``vle32 v4,(a0)`` reads memory first. An older ``vle`` behind a slow
       strided load lets a younger scalar load of the same remote address
       read first.
     - Critical
     - The ordering rules of the core and vector contract, with the NI
       injecting in acceptance order.
     - ``top_vec_scalar_order``, ``top_vec_order_tiles``
   * - 7
     - A tile caches code of partition A at 0x1000_0000, moves to B, starts
       at the same address and runs A's stale lines.
     - Critical
     - A configuration that changes partition, bank list or DRAM window
       invalidates the whole instruction cache before the epoch is
       acknowledged.
     - ``top_move_icache`` (not yet built). The invalidate itself is
       exercised by ``review_fetch_stale`` through ``fence.i``
   * - 8
     - Tiles 4 to 7 move from A to B while a channel of A copies 128 KiB.
       Both partitions count as affected and the move waits for the DMA.
     - Major
     - DMA channels are affected only when the bank set or DRAM window of
       their partition changes.
     - ``make model`` run ``reconfig_move`` (a move never holds the DMA
       channel, clean). ``top_perf_move`` and ``top_move_four`` (a move never
       stalls the other partitions). ``dma_commit_other`` (a commit of
       another partition while a channel runs)
   * - 9
     - With one load in flight per tile the bandwidth target is out of reach,
       and with one request VC per destination a read to a busy bank blocks
       reads to idle banks.
     - Critical
     - Four loads in flight per group, 16 request headers queued per bank,
       responses on either VC.
     - ``smem_bw_uniform``
   * - 10
     - Four moving tiles each queue five LMUL 8 indexed loads, 1,280 element
       reads per tile, and the drain takes 2,864 cycles.
     - Critical
     - A vector memory instruction is dispatched only while fewer than 64
       committed remote requests are unsent. Stopping a running instruction
       at an element boundary was not taken, because younger scalar
       instructions may already have retired.
     - ``top_perf_move`` and ``top_move_vec_store``
   * - 11
     - Bypass, 64-bit add, PMP compares and priority in the X stage need
       about 2.8 ns against 2.5 ns.
     - Major
     - PMP and window checks get the M stage, prediction and the target add
       move to D, the vector range length is formed in D.
     - ``make synth`` of ``jv_core`` (+107 ps, before the vector contract
       was added)
   * - 12
     - Dependent ``vwmacc`` instructions issued one at a time reach 73% of
       the MAC rate against 85%.
     - Major
     - The arithmetic group issues the next instruction's first element group
       in the cycle after the previous one's last.
     - ``fir_tcm_mac_rate``
   * - 13
     - Flattened, the 2x2 build is about 960,000 cells, some 32 hours of
       layout.
     - Major
     - Per-unit cell budgets, and the 2x2 build assembles hardened units.
     - ``make synth`` cell report of every unit (Julier-VPU Implementation,
       section 3). ``make pnr`` (not yet run)
   * - 14
     - A commit moves or powers up a gated tile. The switch waits for an
       acknowledge a gated tile cannot give, or the power-up reset wipes the
       configuration just loaded.
     - Major
     - The controller keeps a gated tile's configuration, loads it after the
       power-up reset, and times out a missing power acknowledge.
     - ``make model`` run ``reconfig_gating`` (gating and wake, invariants
       hold, run without the progress check, moves of a gated tile not
       modelled). ``partctrl_power_cycle`` (gate and wake, configuration
       loaded after the power-up reset), ``top_power_gate``, and
       ``partctrl_gated_move`` (a commit that moves a gated tile)
   * - 15
     - DMA read data waits for request-network space while tile DRAM reads
       share the AXI R channel, so RREADY low couples tile reads to DMA.
     - Minor
     - An AXI read is issued only when its whole burst fits the buffer.
     - ``dma_backpressure`` (AXI ready and read valid held low at random)
   * - 16
     - A vector register written at one element width and read at another
       gives wrong data, because element i lives in lane i mod 4.
     - Critical
     - Each vector register carries an element-width tag. A read at another
       width is rearranged by the cross-lane unit, and the scoreboard tracks
       the rearrangement.
     - ``top_vec_eew_reinterpret``
   * - 17
     - A vector store overwrites memory before an older vector load to the
       same bytes has read it.
     - Critical
     - A vector store accesses memory only after every older vector load has
       sent all its requests, unless both are unit-stride or strided with
       byte ranges that do not overlap.
     - ``top_vec_store_after_load``
   * - 18
     - DRAM backpressure in one partition blocks shared-memory reads of
       another partition, because system-port and bank 0 requests shared a
       request VC.
     - Major
     - Request VC 1 carries only system-port traffic (already in the shared
       package).
     - ``review_dram_backpressure`` (four tiles write DRAM while the AXI port
       stalls for 1,500 cycles, four others keep reading every bank)
   * - 19
     - A tile joins a partition whose barrier has no arrivals waiting. Under
       the rule that a joining tile takes part from the next generation, the
       old members complete the open generation without it and the tile stays
       one generation behind until it hangs.
     - Critical
     - A joining tile is a participant of the open generation, and a
       partition that receives its first members starts every barrier with
       all of them.
     - ``make model`` (``plan_join_next_gen`` reproduces the fault,
       ``reconfig_move`` is clean with the fix). ``partctrl_join_barrier``
       (a join with no arrivals and a join while arrivals wait)
   * - 20
     - Thread 1 holds an LR on a lock in bank 0. A context switch cancels
       with an SC to a scratch word in bank 1, which leaves bank 0's
       reservation in place, and a later SC to the lock succeeds without a
       valid reservation.
     - Critical
     - The core keeps one reservation address and valid bit, set by every LR
       and cleared by every SC. An SC to another address fails in the core
       without reaching a bank.
     - ``make model`` (``plan_bank_only_resv`` reproduces the fault,
       ``bank_rmw`` is clean with the fix). ``review_stale_sc`` and
       ``review_stale_sc_tiles``
   * - 21
     - A power-up acknowledge never comes after the epoch has switched. The
       sequence ends with the other affected tiles still quiesced and the
       failed tile counted as a barrier member.
     - Critical
     - Power-up acknowledges are collected before quiesce, and a timeout
       rejects the commit with the old table. Running tiles are released
       before any gate handshake.
     - ``make model`` (``plan_pwrup_at_switch`` reproduces the fault,
       ``reconfig_gating`` with the fix holds its invariants, run without the
       progress check). ``partctrl_pwrup_timeout`` (array level, with the
       acknowledge withheld and a bank change of a running partition)
   * - 22
     - A stream of ``vle64.v`` at LMUL 2, one 64-byte read each, keeps four
       reads per tile in flight, 64 in the array, which gives 33% of peak
       bank bandwidth at the 49-cycle loaded round trip measured.
     - Critical
     - Loads and stores are bounded by the pool of 16 remote requests, not
       by instruction slots (Julier-VPU Architecture, sections 5.3 and 5.5).
     - ``smem_bw_uniform`` (its stream of independent one-request loads) and
       ``vlsu_remote_pool`` (16 one-request loads outstanding at the NI with
       refused requests and stalled responses)
   * - 23
     - ``vse64.v v8`` waits for a request slot behind 16 DRAM stores, and the
       next ``vle64.v v8`` from the TCM writes v8 before the store reads it.
       The same holds behind a long ``vdivu.vv`` reading v8.
     - Critical
     - A load issues only when no older instruction in flight still reads or
       writes its destination registers.
     - ``top_vec_load_behind_stores`` and ``top_vec_load_over_divide``,
       compared with Spike
   * - 24
     - ``vle64.v v8, (a0), v0.t`` waits for a request slot while the next
       ``vmsltu.vx`` writes v0.
     - Critical
     - An instruction that writes a register issues only when no older load
       or store still owes a read of it. A masked access takes v0 with its
       command.
     - ``top_vec_masked_behind_stores``, compared with Spike
   * - 25
     - ``vlse64.v v8`` at LMUL 4 faults at element 7 and never writes v10 and
       v11, so the next reader waits forever and every later commit times
       out in the drain. Fault-only-first trims, fully masked registers and
       segment loads do the same.
     - Critical
     - The load-store unit releases each destination register when its data
       is written and every remaining one when the instruction ends, before
       the core takes a trap.
     - ``top_vec_early_end_release``, ``top_vec_pmp_fault_elem7``, and the
       release checks of every load-store unit test (each register released
       exactly once)
   * - 26
     - Five ``vdivu.vv`` at SEW 64 and LMUL 8 queued on a moving tile take
       1,280 to 2,560 cycles before any memory work.
     - Major
     - The drain bound of a tile includes the longest arithmetic that can be
       queued (Julier-VPU Architecture, section 11).
     - ``top_move_queued_divides`` and ``top_move_loads_in_flight``
   * - 27
     - 16 outstanding requests per group would be 32 per tile, but the NI
       has 16 VLSU tags, so a stream of DRAM stores could leave the load
       group unable to send.
     - Minor
     - One pool of 16 shared by loads and stores.
     - ``vlsu_remote_pool`` (loads behind 16 slow DRAM stores take each tag
       as it frees)
   * - 28
     - DMA channel 0 has claimed DRAM line L and not yet sent its bank read
       R. Tile requests to L fill the system port's wait buffer, so request
       VC 1 backs up into router (0,0). Tile 0 starts a 5-flit DRAM write
       whose first flits fill the local VC 1 buffer. If the stop never splits
       a packet, R cannot be injected on VC 0, L is never released, and both
       partitions hang.
     - Critical
     - The stop arbitrates injection per VC and interleaves packets of
       different VCs on the link, and the deadlock argument names the DMA
       claim (Julier-VPU Architecture, sections 2 and 4). The stop already
       did so, so no RTL changed.
     - ``vc_dma_claim_hang`` (the case at array level, 480 VC 0 heads pass
       the held VC 1 packet), ``mesh_vc_interleave_4x4``,
       ``mesh_vc_interleave_2x2``
   * - 29
     - Tile 0 misses its instruction cache on DRAM-window code while another
       partition holds the DRAM port stalled, and the VLSU's next bank reads
       wait behind that miss in the NI's single injection order.
     - Major
     - The NI keeps one injection queue per request VC and acceptance order
       only within each VC.
     - ``vc_bank_reads`` (64 bank reads during an 8,000-cycle AXI stall,
       each within the unloaded latency plus 8 cycles)
   * - 30
     - 51.6% of peak is 2.06 reads per cycle. At a loaded round trip of 86
       to 95 cycles that is 11 to 12 reads per tile in flight, not 13, and at
       that occupancy 70% needs a round trip of 63 to 70 cycles.
     - Major
     - The round trip is split by counters and the issue side is measured
       (free VLSU tag with no request, NI refusals).
     - ``smem_bw_uniform`` with ``+bw_breakdown`` (Julier-VPU Verification
       Plan, section 6.1)
   * - 31
     - Seven flits per response VC at 140 bits is 9,800 flip-flops per
       router, over its budget before the allocators, and at depth 8 a VC
       holding a blocked read and an acknowledge admits a new read whose last
       flit stays upstream.
     - Major
     - Depth 4 per response VC. The rule that a head takes a VC only with
       room for its whole packet was built and measured, and then replaced
       by the rule that a head takes any free VC with a credit, because the
       saturation sweep and the bandwidth test gave more with it. A second
       review of that replacement found no fault in deadlock freedom, packet
       order, responses to gated tiles or reconfiguration.
     - ``mesh_saturation_4x4`` and its depth 6 and 8 lines (Julier-VPU
       Implementation, section 3.5), the router's synthesis
