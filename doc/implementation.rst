==============================
Julier-VPU Implementation
==============================

1 Flow
======

Every block is implemented with the stock OpenROAD flow on the ASAP7 PDK
from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). ``syn/run_flow.sh`` selects the block by its top
module, its file list and its top-level parameters, always reads the common
cells first, and places every generated file under the build folder that it
is given. One clock of 400 MHz (2,500 ps) is used at every block.

1.1 Settings
------------

The settings below differ from the platform defaults or are required by the
RTL.

.. list-table:: Flow settings
   :header-rows: 1
   :widths: 30 30 40

   * - Variable
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog interfaces and packages
   * - ``SYNTH_SLANG_ARGS``
     - ``--allow-toplevel-iface-ports``
     - Unit tops keep their interface ports, which are split into plain
       ports, so a unit needs no wrapper
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Technology mapping is left to the flow's own ABC step
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - Every module above 1,000 gate equivalents keeps its own netlist
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/blackbox.tcl``
     - Empties the modules named in ``BLACKBOXES`` after elaboration
   * - ``VERILOG_DEFINES``
     - ``-D JV_ASAP7``
     - Selects the ASAP7 macros in the RAM and clock gate wrappers
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_128x64``
     - The only macros behind ``jv_sram_sp``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Setup is checked at the slow corner, hold at the fast one
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - NLDM cells of the corner plus ``ADDITIONAL_LIBS``
     - The macros are timed at both corners
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are mapped by ABC with the other logic
   * - ``MACRO_PLACE_HALO``
     - 2 2
     -
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fakeram macros have no layout
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40, 0.60
     -

The flow refuses any inferred memory larger than 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``). ``jv_sram_sp`` therefore maps a 256 by 256 array
to ``fakeram7_256x256``, a 64 by 256 array to ``fakeram7_64x256`` and a 128 by
64 array to ``fakeram7_128x64``, and keeps smaller arrays in flip-flops.
``jv_clock_gate`` maps to ``ICGx1_ASAP7_75t_R``. The ASAP7 macros and the clock gate cell are read from
their Liberty views as black boxes.

1.2 Running a block
-------------------

A block is synthesized or laid out with the command below. The build folder
holds one subfolder per top module. Without a top module, ``synth`` takes the
4x4 array and ``pnr`` the 2x2 array.

.. code-block:: sh

   syn/run_flow.sh synth|pnr|sources BUILD_DIR [TOP FILELIST [PARAMS]]

``PARAMS`` is a Tcl dictionary of top-level parameters (for example
``X 1 Y 1``). ``-G`` options in a file list are passed the same way.
``NUM_CORES`` sets the threads of one run and defaults to 2. The environment
variable ``BLACKBOXES`` names modules that are kept as empty boxes, which is
how the levels of the array in section 4 are built. slang rejects a black box
with interface ports, so ``syn/blackbox.tcl`` empties the elaborated module
instead and gives it a gate cost of zero for the flow's ``keep_hierarchy``.
Every instance of a named module is emptied, whatever its parameters. An
entry of the form ``MODULE:TEXT`` empties only the instances whose path
contains ``TEXT`` (for example ``jv_vlane:g_lane[1]``). ``LANE_MODEL`` names
the Liberty model of a lane for the tile run (section 4.2).

The ``synth`` step runs the flow's ``synth`` and ``synth-report`` targets. The
cell counts are read from ``synth_stat.txt`` and the timing from
``1_Post_synthesis.rpt``, both in ``reports/asap7/TOP/jv``. A run with empty
boxes, or with ``NETLIST_ONLY=1``, stops at the netlist (``1_2_yosys.v``),
because the flow's database step needs a LEF view of every cell. Its timing
is then taken by ``syn/sta_paths.tcl`` at the slow corner with the same
constraints and written to ``sta_paths.txt`` in the same folder. The two
reports give the same worst slack on the same netlist.

The ``sources`` step lists the files that a block reads, as slang reports
them for its top module (``--Mmodule`` with ``--depfile-trim``), followed by
the flow files that every run reads. A result holds for a later tree when
none of these files differs between the two trees (section 3).

2 Timing Constraints
====================

All blocks share one clock, ``core_clk``, on the port ``clk`` of the array or
``clk_i`` of a unit. Every other port gets separate maximum and minimum delays
against that clock, as listed below.

.. list-table:: Clock and port constraints
   :header-rows: 1
   :widths: 45 20 35

   * - Constraint
     - Value (ps)
     - Applies to
   * - Clock period
     - 2,500
     - ``core_clk``
   * - Clock uncertainty
     - 50
     - ``core_clk``, setup and hold
   * - Input delay, maximum
     - 1,000
     - Every input except the clock
   * - Input delay, minimum
     - 50
     - Every input except the clock
   * - Output delay, maximum
     - 1,000
     - Every output
   * - Output delay, minimum
     - 50
     - Every output

A path that runs through a unit from an input to an output without a register
therefore has 450 ps at the slow corner.

2.1 Timing Exceptions
---------------------

The constraint file contains two timing exceptions. Each applies only where
its ports exist. The first is the input delay of the ejection links at
``jv_mesh_stop``.

.. list-table:: Timing exception
   :header-rows: 1
   :widths: 35 20 45

   * - Ports
     - Input delay, maximum (ps)
     - Reason
   * - ``req_eject_i``, ``rsp_eject_i`` (inputs only)
     - 250
     - The ejection links stay inside the node and are driven straight from
       the output flip-flops of ``jv_router`` (``valid_q`` to ``payload_q``)

The 1,000 ps of a port assume logic outside the block that is not there on
these links. The 250 ps cover the clock-to-output delay of the router
flip-flop at the slow corner and the wire between the router and the stop.
The outputs of the stop keep their 1,000 ps, because ``tile_rsp_o`` and the
system port links feed logic in other blocks. The minimum delay stays at
50 ps. The whole path from the router flip-flop through the stop into the bank
is timed without port budgets by the ``jv_node`` run of section 4.

The second is a false path from the position straps (``x_i``, ``y_i`` and
``node_i``) of ``jv_node``, ``jv_router``, ``jv_mesh_stop`` and ``jv_tile``.
``jv_array`` ties every strap to a constant, so no path starts at them in the
array. A block synthesized alone sees them as plain inputs, and they would
otherwise be timed as if they could change in every cycle.

3 Synthesis Results
===================

The table below gives the result of the ``synth`` step of each unit. Cells
are ASAP7 standard cells of the whole hierarchy after synthesis, macros
excluded, and flip-flops are counted among them. The slack is the worst setup
slack at the slow corner (WC, 0.63 V, 100 C) at 400 MHz, taken from the flow's
post-synthesis report. It is measured before placement, with an ideal clock
and without wire load, so it is optimistic for long nets. The time and memory
are the wall time and peak resident memory of the whole ``synth`` step, as
measured by ``/usr/bin/time -v``, where they were recorded.

.. list-table:: Unit synthesis at 400 MHz
   :header-rows: 1
   :widths: 10 7 8 7 6 7 8 17 20 10

   * - Unit
     - Cells
     - Budget
     - Flip-flops
     - Macros
     - Slack (ps)
     - Time, memory
     - Worst endpoint (start)
     - Command
     - Tree
   * - ``jv_core``
     - 101,714
     - 60,000
     - 7,323
     - 3
     - +103
     - not recorded
     - Tag macro address (``tcm.rsp_valid``)
     - ``syn/run_flow.sh synth build/syn/core jv_core rtl/core/core.f``
     - ``faaba97``
   * - ``jv_ni``
     - 44,093
     - 30,000
     - 7,738
     - 1
     - +329
     - 6 min, 0.54 GB
     - ``req_out.valid`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/syn/ni jv_ni rtl/ni/ni.f``
     - ``db39871``
   * - ``jv_tcm``
     - 19,539
     - see ``jv_vlsu``
     - 888
     - 8
     - +205
     - 3 min, 0.41 GB
     - ``scalar.req_ready`` (``scalar.req_addr[7]``)
     - ``syn/run_flow.sh synth build/syn/tcm jv_tcm rtl/vlsu/vlsu.f``
     - ``db39871``
   * - ``jv_vseq``
     - 47,503
     - 30,000
     - 3,795
     - 0
     - -78
     - not recorded
     - ``vmem.ix_gnt`` (``vmem.ix_reg[0]``)
     - ``syn/run_flow.sh synth build/syn/vseq jv_vseq rtl/vseq/vseq.f``
     - ``faaba97``
   * - ``jv_vlane``, run A
     - 79,411
     - 40,000
     - 4,090
     - 0
     - +113
     - not recorded
     - ``vlsu_ix.rd_data[10]`` (``vlsu_ix.rd_reg[0]``)
     - ``syn/run_flow.sh synth build/h_vlane/flow_a jv_vlane rtl/vlane/vlane.f``
     - older tree
   * - ``jv_vxlane``
     - 35,017
     - 30,000
     - 2,549
     - 0
     - +272
     - not recorded
     - ``u_reduce/acc_q[85]`` (``vrf.rd_data[95]``)
     - ``syn/run_flow.sh synth build/syn/vxlane_final jv_vxlane rtl/vlane/vlane.f``
     - ``a42df00``
   * - ``jv_vlsu``
     - 175,587
     - 40,000 with ``jv_tcm``
     - 18,904
     - 0
     - -1,570
     - 25 min, 1.5 GB
     - ``u_addr/seg_q[6]`` (``u_addr/slot_q[0]``)
     - ``syn/run_flow.sh synth build/syn/vlsu jv_vlsu rtl/jv_array_4x4.f``
     - ``ec65d27``
   * - ``jv_router``, five ports
     - 27,607
     - 20,000
     - 5,600
     - 0
     - +284
     - 4 min, 0.45 GB
     - Input 4 ``count_q[1]`` (``north_i.dst[5]``)
     - ``syn/run_flow.sh synth build/syn/router jv_router rtl/router/router.f``
     - ``db39871``
   * - ``jv_mesh_stop``, ``HAS_SYS 1``
     - 43,404
     - none
     - 8,183
     - 0
     - +35
     - 6 min, 0.54 GB
     - ``tile_rsp_o.payload[100]`` (``tile_iso_i``)
     - ``syn/run_flow.sh synth build/syn/mesh_stop jv_mesh_stop rtl/router/router.f "HAS_SYS 1"``
     - ``db39871``
   * - ``jv_smem_bank``
     - 45,435
     - 20,000
     - 7,042
     - 16
     - +318
     - not recorded
     - ``rsp_out.valid`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/syn/bank jv_smem_bank rtl/jv_array_4x4.f``
     - ``08f91e1``
   * - ``jv_part_ctrl``
     - 48,242
     - 20,000
     - 6,840
     - 0
     - +858
     - 7 min, 0.85 GB
     - ``u_regs/shadow_part_o[321]`` (``reg_bus.req_addr[15]``)
     - ``syn/run_flow.sh synth build/syn/part_ctrl jv_part_ctrl rtl/partctrl/partctrl.f``
     - ``db39871``
   * - ``jv_sync``
     - 26,966
     - 20,000
     - 3,094
     - 1
     - +296
     - 3 min, 0.45 GB
     - ``req_in.credit[0]`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/syn/sync jv_sync rtl/sync/sync.f``
     - ``db39871``
   * - ``jv_sys_port``
     - 106,498
     - 40,000
     - 15,731
     - 1
     - +20
     - 25 min, 0.90 GB
     - ``u_dma_regs/after_q[6]`` (``ctrl.part[246]``)
     - ``syn/run_flow.sh synth build/syn/sys_port jv_sys_port rtl/sysport/sysport.f``
     - ``db39871``

The last column names the tree of each row. The NI, TCM, router, mesh stop,
partition controller, sync unit and system port were run on ``db39871``, one
after another with at most two runs at once on the shared machine, each with
``NUM_CORES=1`` and under ``/usr/bin/time -v``, which gives the time and the
peak memory of the whole ``synth`` step. A row on that tree holds for a later
tree as long as every file that the unit reads is unchanged, together with
``syn/config.mk``, ``syn/constraint.sdc`` and ``syn/run_flow.sh``. The files
that a unit reads are those that slang lists for its top module with
``--Mmodule FILE --depfile-trim``.

The other rows are from older trees, and their units have changed since. The
core row was run after its instruction cache tags moved into a RAM. The
earlier core run gave 101,998 cells, 12,042 flip-flops, two macros and
+107 ps. Each of these rows was run on the tree as it stood at the time of
the run, except the lane row, which is described below. The sources of the
sequencer and the bank were edited again after their runs, and those of the
core and the cross-lane unit after their earlier runs, so a repeat run of
these units can differ.

On ``db39871`` the router, TCM and system port gave the cells, flip-flops and
worst paths of their earlier rows again, and the sync unit one cell fewer. The
partition controller fell from 48,518 to 48,242 cells with the same 6,840
flip-flops. The NI grew from 38,861 cells and 6,966 flip-flops, measured
before its request slices, to 44,093 and 7,738. The router row was run with
all five ports and the position on its straps, and the mesh stop row is its
first run alone on the RTL of section 3.3.

A unit top keeps its interface ports, and each of them takes the default
parameters of its interface, which are not always those of the instance in the
array. The vector port of ``jv_tcm`` and the VLSU port of ``jv_ni`` are 64
bits wide in their unit runs, against 256 and 512 bits in the tile, and every
response link (``jv_link_if``) of the stop, the sync unit and the system port
carries a request payload of 144 bits instead of a response payload of 137
bits. In the tile run the TCM takes 23,970 cells and 1,320 flip-flops, against
19,539 and 888 in its unit run. The submodules of the NI take 43,652 cells in
the tile run and 43,218 in the unit run. In the array level run the system
port takes 105,803 cells and the sync unit 26,491. The budgets of section 3.1
are compared with the unit rows.

The second area attempt changed the units below. The earlier figures are
those of the runs named in the last column, and the later ones those of the
first runs after the attempt, on older trees.

.. list-table:: Cells before and after the second area attempt
   :header-rows: 1
   :widths: 14 10 10 10 10 46

   * - Unit
     - Cells before
     - Cells after
     - Flip-flops before
     - Flip-flops after
     - Earlier command
   * - ``jv_vseq``
     - 57,762
     - 39,026
     - 3,792
     - 3,800
     - ``syn/run_flow.sh synth build/flow jv_vseq rtl/vseq/vseq.f``
   * - ``jv_vlane``
     - not finished
     - 79,411
     - not finished
     - 4,090
     - ``syn/run_flow.sh synth build/flow jv_vlane rtl/vlane/vlane.f``
   * - ``jv_router``
     - 43,949
     - 27,607
     - 7,870
     - 5,600
     - ``syn/run_flow.sh synth build/flow jv_router rtl/router/router.f "X 1 Y 1"``
   * - ``jv_mesh_stop`` (after: inside the system node run)
     - 56,411
     - 43,240
     - 10,049
     - 8,183
     - ``syn/run_flow.sh synth build/flow jv_mesh_stop rtl/router/router.f "NODE 0 HAS_SYS 1"``
   * - ``jv_smem_bank``
     - 58,941
     - 58,650
     - 7,615
     - 7,583
     - ``syn/run_flow.sh synth build/flow jv_smem_bank rtl/smem/smem.f``
   * - ``jv_part_ctrl``
     - 52,618
     - 48,518
     - 7,816
     - 6,840
     - ``syn/run_flow.sh synth build/flow jv_part_ctrl rtl/partctrl/partctrl.f``
   * - ``jv_sync``
     - 30,651
     - 26,967
     - 3,606
     - 3,094
     - ``syn/run_flow.sh synth build/flow jv_sync rtl/sync/sync.f``
   * - ``jv_sys_port``
     - 86,199
     - 82,167
     - 13,018
     - 12,401
     - ``syn/run_flow.sh synth build/flow jv_sys_port rtl/sysport/sysport.f``

The sequencer was reduced in two steps. In the first, ``disp.ready`` is
driven by a flip-flop in front of a two-entry dispatch buffer, and the
scoreboard keeps only the fields that hazard checks need. The operands of
arithmetic and cross-lane instructions and those of memory instructions wait
in program order in two four-entry FIFOs. That step gave 54,348 cells and
3,288 flip-flops (``syn/run_flow.sh synth build/h_vseq/flow jv_vseq
rtl/vseq/vseq.f``), of which the scoreboard (``u_sb``) took 30,126. In the
second step every scoreboard entry holds its pending read and write registers
in flip-flops. They are set at allocation and cleared by one group mask per
event (write-back, lane issue and load grant) that all entries share, where
before eight group masks were formed again for every entry in every cycle.
The scoreboard fell to 14,622 cells. The rest is the instruction queue
(``u_queue``, 7,697 with 1,338 in the decoder), the top with the arithmetic
operand FIFO (5,771), the memory operand FIFO (5,125) and ``u_mem`` (4,473).
The largest items left are the 8 by 8 by 32 busy matrices of ``u_sb``, the
64-bit pc, rs1 and rs2 of each dispatch buffer entry, and the 64-bit base,
stride and pc fields of the memory operand FIFO.

The remote request pool (Julier-VPU Architecture, section 5.3) raised the
sequencer from 39,026 to 48,924 cells and 3,935 flip-flops. The run was made
before loads from the TCM were kept on the grant path, which adds a compare
of the base address and one signal from ``u_mem`` to ``u_sb``, and was not
repeated. Identifiers grew
to five bits, 32 of them share the eight entries, and the scoreboard keeps a
valid bit per identifier and a pending-write bit per register for the loads
that gave up their entry. The scoreboard now takes 19,419 cells, ``u_mem``
5,281, the queue 9,359 and the top level with the arithmetic operand FIFO
9,740. The top level selects the busy masks, relayout masks and counts of the
arithmetic instruction from 32 identifier views of the eight entries.

The lane now synthesizes. Its row is run A, which was made on a copy of
``rtl/`` with the changes below and the earlier divider. The earlier run grew
to 8.7 GiB (9,167,032 KiB) within 7 minutes and was stopped during the
technology mapping of the fine stage, because the limit for one run on the
shared machine is about 8 GB. The growth came from dividers. The function ``simd_add`` of ``jv_vlane_pkg`` and
the element compare of the ALU located each element with ``/`` and ``%`` by a
byte count that depends on the element width, so every call elaborated
32-bit dividers. Generic Yosys runs of the submodules, made outside the flow,
found ``$div`` and ``$mod`` cells in the coarse netlists of ``jv_vlane_alu``,
``jv_vlane_fxp`` and ``jv_vlane_mac``. Both are now written as cases on the
element width with constant loops, after which ``jv_vlane_fxp`` elaborated
without a divider. The ALU and the fixed-point unit also share one
adder and one logarithmic shifter. Yosys peaked at 316,316 KB in run A
(``1_2_yosys.log``).

The RTL in the tree is that of run A with a reworked divider, in which each
element moves down ``a_q`` and ``b_q`` and no shift has a variable index. This
combination has not been synthesized. Run B
(``syn/run_flow.sh synth build/h_vlane/flow_b jv_vlane rtl/vlane/vlane.f``)
used the reworked divider together with a register file that selects its read
ports by a one-hot AND-OR and merges its writes by OR. That register file is
not in the tree, because it has not been simulated in the array. The table
below compares the two runs by module. Both ran on a loaded machine.

.. list-table:: Lane runs by module
   :header-rows: 1
   :widths: 46 27 27

   * - Module
     - Run A
     - Run B
   * - ``jv_vlane_vrf``, register file slice
     - 39,452
     - 21,583
   * - ``jv_vlane_mac``
     - 21,479
     - 22,033
   * - ``jv_vlane_alu``
     - 6,120
     - 6,170
   * - ``jv_vlane``, pipeline
     - 6,005
     - 6,005
   * - ``jv_vlane_div``
     - 4,599
     - 4,665
   * - ``jv_vlane_fxp``
     - 1,756
     - 1,756
   * - Cells
     - 79,411
     - 62,212
   * - Flip-flops
     - 4,090
     - 4,090
   * - Slack (ps)
     - +113
     - +74
   * - Worst endpoint (start)
     - ``vlsu_ix.rd_data[10]`` (``vlsu_ix.rd_reg[0]``)
     - ``vxl.rd_data[50]`` (``vxl.rd_reg[1]``)
   * - Yosys peak memory
     - 316,316 KB
     - 344,792 KB
   * - Yosys time
     - 46 min
     - 42 min

The reworked divider saves nothing (4,665 cells against 4,599), so the tree
is expected to come close to run A. The whole saving of run B is in the
register file. The worst path of both runs goes from an input to an output of
the lane without a register.

The partition controller no longer keeps its own copy of the start addresses
for ``TILE_START`` (``start_pc_q``, 16 by 64 flip-flops). ``start_pc`` is
driven from the start address register, bits 1 and 0 of the register address
are ignored, and isolation is held by the reset hold of the power
acknowledge. Of the 48,242 cells on ``db39871`` the sequencer
(``jv_part_seq``) takes 24,542, the registers (``jv_part_regs``) 16,471 and
the validation (``jv_part_check``) 6,414. The budget is still missed.

The bank no longer gates the link valid with ``rst_ni`` ahead of the bypass
into issue, which takes the reset off the worst path. Ownership is decided
when a head flit arrives, and one bit per header entry replaces the 3-bit
partition field. The bank stays far above its budget. Its 7,583 flip-flops
hold the request, write data and response queues that the link protocol and
the bank throughput need, and every stored bit also costs a multiplexer
(section 3.3). The ingress (``jv_smem_ingress``, with two VC flit buffers, a
16-entry header queue and a four-entry 576-bit write data queue) takes 25,426
cells, the egress response FIFO (four entries of 526 bits) 10,931, and the
bank top 10,024, most of them for the 512-bit read and write-back words.

The sync unit has lost its 512 barrier arrival flip-flops. A tile has arrived
exactly while its entry in the pending table is parked on the barrier, so
arrivals are now decoded from that table, and the withdraw decode is no
longer needed. The endpoint of the earlier worst path
(``u_exec/u_barrier/arrived_q``) no longer exists. The credits and the host
register handshake are gated with ``rst_ni``, so the new worst path starts
at the reset.

The DMA burst buffers of the system port have moved from 16,384 flip-flops
into one 64 by 256 RAM (``jv_sys_dma_bank``, ``fakeram7_64x256``). On
``db39871`` the mover and its buffer take 22,198 cells, where the mover alone
took 38,844 before the move. The DMA registers (``jv_sys_dma_regs``) take
21,765 cells, up from 9,179, because the transfer order logic (channel claims
and predecessor checks) was added there. The DRAM table (``u_dram``) takes
46,063 cells, of which 21,111 are its wait buffer (``u_wait``), and also
compares channel claims. The request receiver takes 8,513 cells and the
response sender 4,916.

The router and the stop were reduced by the changes of section 3.3. The mesh
stop row is a run of the stop alone with ``HAS_SYS 1``, which builds all of
its endpoints except the sync unit. Its 43,404 cells compare with 43,240 for
the four parts of the stop in the system node run of section 3.3. Its worst
path (+35 ps) runs from the level input ``tile_iso_i`` through the response
ejection to ``tile_rsp_o``, a through path with 450 ps. The run is timed with
the exception of section 2.1, and without it the ejection path misses setup
by 111 ps, as described in section 3.2. No budget is given for the mesh stop.

The VLSU row is from older RTL. The VLSU has not been synthesized since its
latest changes: registered TCM and network requests, a PMP stage of its own
with one PMP check per lane, element groups of up to four, a 36-entry return
queue and a five-row TCM data queue. Its present area and slack are therefore
not known. The new registers are expected to raise the flip-flop count. The
VLSU budget covers the VLSU together with the TCM control. ``jv_tcm`` is a
separate instance in the tile and is not part of ``jv_vlsu``, so the two rows
are added and give 92,502 cells against 40,000. The VLSU was run with the
full array file list because ``rtl/vlsu/vlsu.f`` does not contain
``jv_pmp_check``.

The cross-lane unit was synthesized twice. The first netlist had 39,376 cells
and missed setup by 321 ps on a path from the mask input through the output
flush to the VRF write port. Latching the mask with the command and reading
gather indices from the VRF one cycle ahead of each element, instead of
holding the whole index group in flip-flops, gave the figure above. Both runs
read only the two cross-lane files of ``rtl/vlane/vlane.f``.

3.1 Known Failures
------------------

The failures below are open. A budget miss counts every cell above the
budget, and a setup failure is any negative slack. Every result is taken
from the runs of section 3 and section 4.2. The last column gives the area
attempt that the result follows.

.. list-table:: Open synthesis failures
   :header-rows: 1
   :widths: 22 18 16 16 28

   * - Unit
     - Check
     - Result
     - Target
     - Attempt
   * - ``jv_core``
     - Cells
     - 101,714
     - 60,000
     - Second, in earlier runs
   * - ``jv_ni``
     - Cells
     - 44,093
     - 30,000
     - None, first run after the request slices
   * - ``jv_vseq``
     - Cells
     - 47,503
     - 30,000
     - Second, then the remote request pool and the operand queues
   * - ``jv_vseq``
     - Setup slack at WC
     - -78 ps
     - 0 ps or more
     - Second, grant select rewritten five ways
   * - ``jv_vlane``
     - Cells
     - 79,411
     - 40,000
     - Second, run A
   * - ``jv_vxlane``
     - Cells
     - 35,017
     - 30,000
     - Register-rate slides and reductions
   * - ``jv_vlsu`` with ``jv_tcm``
     - Cells
     - 195,126
     - 40,000
     - Remote request pool and registered VRF ports, without the segment
       windows (105,509 cells synthesized alone)
   * - ``jv_vlsu``
     - Setup slack at WC
     - -1,570 ps
     - 0 ps or more
     - Second, the below_limit sum removed
   * - ``jv_router``
     - Cells
     - 27,607
     - 20,000
     - Second
   * - ``jv_smem_bank``
     - Cells
     - 45,435
     - 20,000
     - Third, VC 1 buffer and second write-data read port removed
   * - ``jv_part_ctrl``
     - Cells
     - 48,242
     - 20,000
     - Second
   * - ``jv_sync``
     - Cells
     - 26,966
     - 20,000
     - Second
   * - ``jv_sys_port``
     - Cells
     - 106,498
     - 40,000
     - Third
   * - ``jv_tile``, lanes empty
     - Setup slack at WC
     - -1,149 ps
     - 0 ps or more
     - First, NI part of the earlier path removed (section 4.2)
   * - ``jv_node``, all classes
     - Macro output to a register through one multiplexer level
     - Row select and response multiplexers to the stop, +1,612 ps
     - One multiplexer level
     - Enables moved to flip-flops, which keeps the 40-cycle
       farthest-bank read only without the output register (section 4.2)

The core meets setup with +103 ps on ``faaba97``. Its earlier worst path
(-99 ps) ran from the input ``vdisp.vstore_unsent`` through the LSU stall and
the fetch control to the instruction cache ``valid_q``. The W-stage order
hold of scalar accesses now uses registered copies of ``vload_unsent`` and
``vstore_unsent``. A TCM load in M still takes ``vstore_unsent`` as it
arrives, in the last gate of its stall, because a register there costs the
FIR kernel one cycle for every block (93.1% against 93.3%). The worst path
now runs from ``tcm.rsp_valid`` to the address of the tag macro.

The sequencer misses by 78 ps (total -148 ps) on two paths from input to
output, ``vmem.ix_reg[0]`` to ``vmem.ix_gnt`` and ``vmem.lw_reg[4]`` to
``vmem.lw_gnt`` (-70 ps). Synthesis builds the select of the named register's
busy state as a chain, and five ways of writing it gave -13 to -102 ps on
almost the same logic. Every path that starts at a flip-flop passes
(+283 ps), so the earlier ``arith.valid`` failure is gone. Both grants must
come from flip-flops, with the load-store unit naming each load write and
index read a cycle ahead as it does for store data. The operand FIFOs became
queues with their head in a fixed register (``jv_vseq_opq``), the oldest
unissued instruction of each group comes from two small identifier FIFOs
instead of the age matrix, and the pc left the dispatch buffer, which
saved 4,037 cells and 338 flip-flops against a run on ``db39871``.

The order-table path of the system port is gone from the failing paths. It
ran from the DRAM table read ``u_dram/tbl_rd_out_o[7]`` through the
outstanding count, the DMA read request, the AXI merge and the tile issue to
the receive buffer (-200 ps). The merge now gives the tile source a ready
that depends on flip-flops only, so the DMA lookup ends at the merge
registers. The tile order check itself still runs from the table to the
receive buffer in one cycle, and it is not among the failing paths.

The system port now meets 400 MHz at the slow corner with a worst setup slack
of +20 ps and no negative slack, and the run on ``db39871`` gave the same
figures. The 40 endpoints that failed in the run before (worst -59 ps, total
-1,421 ps) all started at the input ``ctrl.dma_hold`` under its 1,000 ps input
budget and passed the step choice of ``u_dma_regs`` to the burst spans
``u_dma_move/span_o`` and to ``u_dma_regs/claim_first_o``. ``dma_hold`` is now
registered in ``u_dma_regs``, and ``dma_idle`` stays low in the first cycle of
a hold, so an idle report still means that the channel can start no further
burst (Julier-VPU System Port, section 4.1). The second input path, from
``m_axi_rdata`` to the burst buffer macro (-27 ps before), ends in a beat
register in front of the macro. The worst path now runs from the input
``ctrl.part`` through the bounds and overlap checks of a channel being
accepted to the predecessor mask ``u_dma_regs/after_q``.

The post-synthesis report also lists a hold violation of -26 ps at the fast
corner from ``u_dma_move/u_bank/r_row_q`` to the address pins of the buffer
macro. It is measured with an ideal clock and the 50 ps hold time of the
macro model, and the run before had the same violation (-27 ps) from
``m_axi_rdata``. Hold is repaired after clock tree synthesis, which has not
been run on the port.

The cells rose from 104,924 to 106,498 and the flip-flops from 15,464 to
15,731, of which 263 hold the R beat and 4 the hold. The flow does not give
the same count twice. A run on the same sources with only the declaration
of the hold register placed elsewhere gave 105,577 cells and +12 ps, and
the unchanged wait buffer ``u_dram/u_wait`` took 20,818 cells there and
21,111 here. Before this run the cells had risen from 82,167 to 104,924
with the wait buffer, which takes 3,008 flip-flops. Its four entries hold
whole request packets (704 bits each), and each entry evaluates the order
conditions of its line against the table and the claims in every cycle. No structural
reduction was made in this run, so the budget of 40,000 cells is missed by
the same causes as before plus the wait buffer.

The VLSU run on ``ec65d27`` gave 175,587 cells and 18,904 flip-flops
(``u_issue`` 37,674, ``u_addr`` 37,698, ``u_ret`` 27,877 and the top level
33,604 with 8,464 flip-flops) and misses setup by 1,570 ps (total
-285,176 ps). The request estimates of the 16 held instructions are now
kept as a count in flip-flops, so the earlier worst path (-924 ps) into
``vmem.below_limit`` is gone. The new worst path starts at the 16-way
command select of address generation (``cmds_i[slot_q]``), which settles at
1,962 ps, and runs through the index entry compare and the index address add
to ``u_addr/seg_q``. The index data used to enter from the lanes on this
path, where a unit run did not time it. Registering the fields of the
command that address generation works on would remove it and would also
keep the masks, bases and strides only for the instructions in address
generation. Neither was done. Other failing endpoints are
``u_addr/u_out.storage_q`` (-1,350 ps), the outputs ``vmem.ix_reg`` and
``vmem.ix_req`` (-919 ps, the same cause) and ``vmem.chk_addr`` (-183 ps).

The segment windows were added after that run. Synthesized alone with the
flow's port budgets, ``jv_vlsu_seg_unpack`` has 54,636 cells and
4,152 flip-flops (+366 ps), ``jv_vlsu_seg_pack`` 50,873 cells and 4,608
flip-flops (-202 ps from ``piece_i`` to ``piece_be_o``, whose ends are
registers of the issue stage), and ``jv_vlsu_addr`` 39,619 cells (-452 ps
from its command input to ``ix_req_o``). Each window holds eight 256-bit
registers, and the field select at every element width accounts for most
of the cells. The whole VLSU was not synthesized with the windows.

The failures of the tile and the node classes are described
in section 4.2.

3.2 Mesh Stop Ejection Path
---------------------------

Under the port budgets of every other block, ``jv_mesh_stop`` misses setup by
111 ps. The worst path runs from the destination field of an ejection link
(``rsp_eject_i.dst``) without a register to an output of the stop to an
endpoint (``sys_rsp_o.payload``), through the bypass of an empty ejection
buffer, the credit check and the VC arbiter. It takes 561 ps against the
450 ps of a through path. The ejection links come from the router's output
flip-flops inside the same node, so the input budget of 1,000 ps does not
describe them. With the exception of section 2.1 the same path has +639 ps.
Both figures come from the unit netlist of the stop in section 3 (tree
``db39871``):

.. code-block:: sh

   TOP=jv_mesh_stop FROM='req_eject_i.* rsp_eject_i.*' \
     RESULTS=build/syn/mesh_stop/jv_mesh_stop/results/asap7/jv_mesh_stop/jv \
     sta -exit syn/sta_paths.tcl

An earlier netlist of the stop gave 541 ps for the same kind of path, -91 ps
without the exception and +659 ps with it.

3.3 Router and Mesh Stop Area
-----------------------------

Most cells of the router and the stop are flit storage. A request flit is
155 bits and a response flit 146 bits. The ASAP7 library has no flip-flop
with an enable, so every stored bit also costs a multiplexer, and every
buffer has a read multiplexer behind it.

In the earlier router each input held two four-flit VC buffers and a switch
register, nine flits in all (1,394 flip-flops and 7,080 cells per request
input). Three changes reduce this without losing a flit per cycle per port
or the two-cycle hop:

* A router input buffers three flits per VC (``LINK_DEPTH`` in
  ``jv_router_pkg``). The credit of a router link returns three cycles after
  the grant that took it and can be spent in the cycle it arrives, so three
  credits keep one VC at full rate. The local output keeps four credits
  because it feeds the stop's ejection buffers, which are unchanged.
* The switch register is removed. Every flit is written to its VC buffer,
  also one granted on arrival, and only its head, tail and destination
  bypass an empty buffer for allocation. The crossbar reads the granted slot
  in the next cycle through a one-hot AND-OR. The slot is free from the grant
  on, but its credit reaches the sender one cycle later, so the slot cannot
  be written again before it is read.
* The output registers of the router and the link register of the stop's
  injection side are loaded in every cycle without an enable, because the
  receiver reads them only while ``valid`` is asserted.

A request router input now has 940 flip-flops and about 3,760 cells. The
``router_full_rate`` test (``dv/bin/run_tests --bench router --test
router_full_rate``) measures 200 flits in 200 cycles, a router latency of two
cycles and a credit round trip of three cycles. The ``mesh_pairs`` tests
measure at most two cycles per hop. The router proofs of ``dv/formal/router``
(``prove``, ``bmc`` and ``progress`` of ``jv_router.sby``) pass on the new
input.

In the stop every endpoint had a four-flit buffer on both VCs, on both the
injection and the ejection side. Requests use VC 1 only toward the system
port (``jv_pkg::req_vc``), and the system port sends requests only to banks,
so some of these buffers can never hold a flit. The stop no longer builds
the system port's VC 1 injection buffer or the ejection buffers of the bank
on VC 1, of the system port on VC 0 and of the sync unit on VC 1. A flit on
one of these VCs is refused by the bound checkers (``a_vc_built`` on
injection, ``a_no_drop`` on ejection).

The table below compares the two blocks before and after these changes in
the system node class, as counted by ``syn/synth_stat.py`` in the node runs
of section 4. Both runs used the same flow and file lists. The earlier run
is that of ``build/h_impl/node_sys`` on the RTL before the changes.

.. list-table:: Router and stop of the system node
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - Block
     - Cells before
     - Cells after
     - Flip-flops before
     - Flip-flops after
   * - Request router, three ports
     - 24,769
     - 14,213
     - 4,707
     - 3,345
   * - Response router, three ports
     - 23,715
     - 13,662
     - 4,497
     - 3,198
   * - Mesh stop, four parts
     - 56,132
     - 43,240
     - 10,049
     - 8,183

The stop could lose more storage. The router's local output gives the
ejection side four credits per VC for all endpoints together, but every
endpoint has its own four-flit buffer. A shared buffer per VC with one
queue of slot numbers per endpoint would keep the endpoints independent at a
quarter or half of the storage. This has not been built.

3.4 Storage in Flip-Flops
-------------------------

The tags of the instruction cache (two ways of 128 sets of 19 bits, 4,864
flip-flops) have moved into one ``fakeram7_128x64`` macro behind
``jv_sram_sp``. Each 64-bit word holds the tags of both ways of one set, and
the upper 26 bits are unused. The read is issued with the next PC one cycle
ahead of F1 (architecture section 5.1). The valid and replacement bits (384
flip-flops) stay in flip-flops, because a flush clears them in one cycle.

No other array of the core, the NI, the router, the stop, the bank, the
system port or the tile top holds more than 4,096 bits, so none of them is
mapped to a macro. A single-port macro performs one read or one write per
cycle, so an array that is written and read in the same cycle at full rate
cannot move behind ``jv_sram_sp`` without losing that rate. Each array that
stays in flip-flops is listed below with its reason.

The bank keeps about 5,800 bits of queues in flip-flops. Each queue is below
4,096 bits, and each is written and read in the same cycle at full rate.
The table below lists them.

.. list-table:: Bank storage in flip-flops
   :header-rows: 1
   :widths: 34 12 54

   * - Array
     - Bits
     - Reason
   * - Write data queue (``u_ingress``), four entries of 576 bits and a
       whole-word flag each
     - 2,308
     - A data flit is written into one entry while stage X reads the oldest
       entry in the same cycle. As RAM the 576-bit entry would take three
       256-bit macros of 16,384 bits each.
   * - Response queue (``u_egress.u_rsp_q``), four entries of 526 bits
     - 2,104
     - Stage R writes a response while the link reads a beat of the oldest
       one in the same cycle. A RAM read would add a cycle to every queued
       flit.
   * - Request header queue (``u_ingress.u_hdr_q``), 16 entries of 37 bits
     - 592
     - An arriving head is written while issue reads the oldest head in the
       same cycle, and the queue is bypassed when empty.
   * - Request flit buffer (``u_ingress.u_buf``), four flits of 145 bits
     - 580
     - Written and read in the same cycle, and bypassed when empty so that a
       head can issue in the cycle it arrives.
   * - Reservations (``u_resv``), 16 rows of 11 bits with a valid bit each
     - 192
     - Every row is compared with the word of each write at issue.

The access register in front of the bank macros (537 bits) and the word of
stage X (512 bits) are pipeline registers, not storage. The request flit
buffer of VC 1 (580 bits) has been removed, because requests reach a bank
on VC 0 only. The write data queue no longer has a second read port for
issue, which now reads only the whole-word flag.

The system port keeps the arrays below in flip-flops. Its DMA burst buffer
(16,384 bits) is the one array behind ``jv_sram_sp``, in a
``fakeram7_64x256`` macro (``u_dma_move/u_bank``).

.. list-table:: System port storage in flip-flops
   :header-rows: 1
   :widths: 34 12 54

   * - Array
     - Bits
     - Reason
   * - Read data buffer of the DRAM table (``u_dram``), eight slots of 512
       bits
     - 4,096
     - Not above 4,096 bits. Every R beat is written as it arrives, because
       ``rready`` is never low, while the response sender reads a flit of
       another slot in the same cycle.
   * - Wait buffer (``u_dram/u_wait``), four request packets of 704 bits with
       their line and the table slots that hold it
     - about 3,100
     - Every entry checks its order conditions against the outstanding table
       slots and the DMA claims in every cycle, so all entries are read at
       once. The line compares against the table are made once, when an
       entry is written or a slot is issued.
   * - Request receiver (``u_req_rx``), two VC buffers of four 146-bit flits
       and the packet being assembled
     - 1,872
     - A flit is written and read in the same cycle, and the packet is
       written one flit at a time and read whole.
   * - Bank response buffers of the DMA (``u_dma_move/u_bank``), two VC
       buffers of four 138-bit flits, two staging beats of 128 bits and two
       AXI write beats of 256 bits
     - 1,872
     - A flit is written and read in the same cycle, and the staging and
       write beats are the register stages around the burst buffer macro.
   * - Order table (``u_dram``), line and response fields of eight read and
       eight write slots
     - 864
     - Every slot is compared with the line of each new request in the cycle
       of issue, which a RAM cannot search.
   * - DMA channel registers (``u_dma_regs``) and burst slots
       (``u_dma_move``), four of each
     - about 2,200
     - Registers of the AXI4-Lite map and the live state of each channel,
       read by the order checks in every cycle. The channel registers take
       about 1,200 bits and the slots about 1,000.

The request receiver of the system port builds a VC 0 buffer, but the stop
sends it requests on VC 1 only. That buffer could be removed in the same
way as the bank's VC 1 buffer.

Two arrays of other units are listed below for comparison.

.. list-table:: Other arrays in flip-flops
   :header-rows: 1
   :widths: 34 12 54

   * - Array
     - Bits
     - Reason
   * - Core register file, 32 by 64 bits
     - 2,048
     - Below 4,096 bits. Two reads and one write per cycle.
   * - Reorder output queues of the NI, four beats of 128 bits per port
     - 512 per port
     - Below 4,096 bits. The queue drives the requester's response port.

4 Array
=======

4.1 Node Classes
----------------

The node learns its position from two strap inputs, ``x_i`` and ``y_i``,
which ``jv_array`` ties to the coordinates of each position. The node number
``y*MESH_COLS + x`` is formed inside the node and drives the ``node_i`` strap
of the stop (ejection match) and of the tile (hart id and NI source id). The
routers take the coordinates and compute the XY route at run time, so one
node module serves every position with the same parameters.

Two parameters remain, ``HAS_SYS`` and ``HAS_SYNC``. They select the stop
endpoints and the router ports that are built, and they give the three node
classes below. The system port is always at node 0 and the sync unit at the
last node, so these two classes also leave out the router ports that face off
the mesh. ``jv_array`` stops elaboration if either unit is placed elsewhere.

.. list-table:: Node classes
   :header-rows: 1
   :widths: 16 18 18 24 24

   * - Class
     - Parameters
     - Positions (4x4)
     - Router ports built
     - Stop endpoints
   * - System
     - ``HAS_SYS 1``
     - 0
     - Local, south, east
     - Tile, bank, system port
   * - Sync
     - ``HAS_SYNC 1``
     - 15
     - Local, north, west
     - Tile, bank, sync unit
   * - Plain
     - none
     - 1 to 14
     - All five
     - Tile, bank

A plain node at the edge of the mesh keeps the ports that face off the mesh.
``jv_array`` ties their inputs and credits to zero and nothing is routed to
them. In the 4x4 array this leaves 12 unused ports per network, 24 in all,
each with a router input of about 3,760 cells (table in section 4.3) plus its
output register and crossbar leg. The bound router checker asserts that
these ports stay silent and that every port with a neighbour is built.

4.2 Levels
----------

The array is synthesized in three levels: the tile with its units as cells
of timing models, each node class with its tile empty, and the array with its
nodes empty. The node and array levels read a port shell of the level below
(``syn/stubs/jv_tile_empty.sv`` through ``syn/node_level.f``,
``syn/stubs/jv_node_empty.sv`` through ``syn/array_level.f``) instead of its
sources, so that level is never elaborated. ``syn/blackbox.tcl`` turns the
shell into a box. A port of the shell that differs from the real module stops
elaboration of the level above, because the instance no longer connects.

A level stops at the netlist and is timed by ``syn/sta_paths.tcl``
(section 1.2). ``syn/synth_stat.py`` adds the cells, flip-flops and macros of
a module and its submodules. Paths into and out of an empty box are not timed
at that level. They are timed only inside the units, against the port
budgets.

4.2.1 Unit Models of the Tile
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tile keeps each of its units (``jv_core``, ``jv_ni``, ``jv_tcm``,
``jv_vseq``, ``jv_vlsu``, ``jv_vxlane`` and the four ``jv_vlane``) as a cell
of a Liberty model, so that every path between units is timed against the
delays inside both units instead of a port budget. A flat run of the tile
with its lanes does not finish in the time available on the shared machine.
The model of a unit is written by the command below.

.. code-block:: sh

   make unit-model UNIT=jv_vlane

``syn/unit_model.sh`` synthesizes the unit and passes its netlist to
``syn/write_model.sh``. The core, the sequencer and the cross-lane unit are
synthesized alone with the commands of section 3, because their ports and
parameters in the tile are those of a unit run. The lane, the VLSU, the NI
and the TCM have wider ports in the tile than the defaults of their
interfaces (a lane connects 64-bit VRF ports against 256 bits alone, and the
VLSU and the TCM a 256-bit TCM port against 64). Each of them is synthesized
inside its parent (``jv_vec`` for lane 0, ``jv_tile`` for the others) with
every other unit left empty. OpenSTA times the unit netlist under the
constraints of section 2 and writes its model with ``write_timing_model``.
For each input the model holds a setup and a hold constraint to the clock,
for each output a clock-to-output arc, and for each path from an input to an
output without a register a combinational arc, all taken from the netlist at
the slow corner.

The tile is then synthesized with the models named:

.. code-block:: sh

   make synth TOP=jv_tile MODELS="build/models/jv_core.lib ... build/models/jv_vlane.lib"

``syn/run_flow.sh`` empties each unit that a model names, and
``syn/blackbox.tcl`` joins the copies of a unit into one box under the plain
module name, because the timer cannot bind a cell whose name holds the
brackets of a generate block. The flow maps every module of the hierarchy on
its own, so the netlist of the tile's own logic is the same with or without
the models. ``syn/sta_paths.tcl`` reads the models with the netlist and times
each unit instance as a cell.

Each model is checked against the netlist it was written from.
``syn/write_model.sh`` places the model cell alone in a wrapper with the
ports of the unit (``syn/model_check.py``), times the wrapper under the same
constraints, and compares the worst setup slack through every port bit with
that of the netlist (``syn/sta_port_slacks.tcl``). The script fails if a port
differs by more than 1 ps or is timed on one side only. @@MODELCHECK@@

4.2.2 Level Results
^^^^^^^^^^^^^^^^^^^

The table below gives each level. Cells, flip-flops and macros exclude the
empty boxes. The time and memory are those of the whole ``synth`` step as
measured by ``/usr/bin/time``.

.. list-table:: Array levels at 400 MHz
   :header-rows: 1
   :widths: 14 8 8 6 7 8 20 21 8

   * - Level
     - Cells
     - Flip-flops
     - Macros
     - Slack (ps)
     - Time, memory
     - Worst endpoint (start)
     - Command
     - Tree
   * - ``jv_tile``, lanes empty
     - 424,353
     - 41,816
     - 12
     - -1,149
     - 72 min, 2.2 GB
     - ``u_core/u_fetch/u_icache/valid_q[1][45]``
       (``u_vec.u_vlsu/issued_q[1]``)
     - ``BLACKBOXES=jv_vlane syn/run_flow.sh synth build/syn/tile jv_tile rtl/jv_array_4x4.f``
     - ``db39871``
   * - ``jv_node``, system class, tile empty
     - 116,985
     - 21,768
     - 16
     - +90
     - not recorded
     - ``sys_rsp_o.payload[100]`` (``sys_rsp_o.credit[1]``)
     - ``BLACKBOXES=jv_tile syn/run_flow.sh synth build/syn/node_sys jv_node syn/node_level.f "HAS_SYS 1"``
     - ``08f91e1``
   * - ``jv_node``, sync class, tile empty
     - 121,514
     - 20,507
     - 16
     - +292
     - 6 min, 0.6 GB
     - ``sync_req_o.valid`` (``sync_req_o.credit[0]``)
     - ``BLACKBOXES=jv_tile syn/run_flow.sh synth build/syn/node_sync jv_node syn/node_level.f "HAS_SYNC 1"``
     - ``9787c3d``
   * - ``jv_node``, plain class, tile empty
     - 135,932
     - 23,109
     - 16
     - +252
     - 9 min, 0.6 GB
     - ``u_req_router/g_input[4].g_on.u_input/route_q[0]``
       (``req_north_i.dst[3]``)
     - ``BLACKBOXES=jv_tile syn/run_flow.sh synth build/syn/node_plain jv_node syn/node_level.f``
     - ``9787c3d``
   * - ``jv_array``, nodes empty
     - 180,236
     - 25,667
     - 2
     - +354
     - 17 min, 1.2 GB
     - ``u_sys_port/u_dma_axi.m_arlen[7]``
       (``u_sys_port/u_dram/tbl_rd_out_o[1]``)
     - ``BLACKBOXES=jv_node syn/run_flow.sh synth build/syn/array jv_array syn/array_level.f``
     - ``db39871``

The ten worst endpoints of each level were listed with ``PATHS=10``, for
example:

.. code-block:: sh

   TOP=jv_node PATHS=10 RESULTS=build/syn/node_sync/jv_node/results/asap7/jv_node/jv \
     sta -exit syn/sta_paths.tcl

They are summarized in the table below.

.. list-table:: Ten worst endpoints per level
   :header-rows: 1
   :widths: 18 52 30

   * - Level
     - Endpoints
     - Slack (ps)
   * - Tile
     - ``u_core/u_fetch/u_icache/valid_q``, ten bits of way 1
     - -1,149
   * - System node
     - ``sys_rsp_o``, destination, tail and payload bits
     - +85 to +87
   * - Sync node
     - ``sync_req_o.valid`` and the ``tile_ctrl`` outputs ``ack_epoch``,
       ``quiesced`` and ``stopped``
     - +292 to +413
   * - Plain node
     - ``route_q`` and ``count_q`` of request router input 4 and response
       router input 1
     - +252 to +285
   * - Array
     - ``u_sys_port/u_dma_axi``, ``m_arlen`` bits 3 to 7 and five bits of
       ``m_araddr``
     - +354 to +386

The tile row is from tree ``db39871``, with the lanes as empty boxes. The tile
misses setup by 1,149 ps (total -5,132,895 ps) on paths that no unit run can
see. The worst starts at the issue count of the VLSU
(``u_vec.u_vlsu/issued_q``) and runs without a register through the request
estimate sum into ``vmem.below_limit``, through the sequencer into the core's
``vdisp.remote_below_limit``, and on through the fetch redirect and the refill
start of the instruction cache to its ``valid_q``, which it reaches at
3,591 ps against 2,442 ps. Each unit run sees only its own part of this path
against a port budget (section 3.1). The 3,000 worst endpoints, down to
-803 ps, are all reached from the bits of ``issued_q``, as listed by
``syn/sta_worst.tcl``:

.. code-block:: sh

   TOP=jv_tile RESULTS=build/syn/tile/jv_tile/results/asap7/jv_tile/jv \
     COUNT=3000 OUT=paths.json sta -exit syn/sta_worst.tcl
   syn/worst_paths.py paths.json 10 registers

``syn/sta_unit_pairs.tcl`` finds the worst path between each pair of units of
the tile, and the table below gives the eight worst of those that leave the
unit they start in. A
unit is a top-level instance of the tile (``u_core``, ``u_ni``, ``u_tcm``,
``u_vec.u_vlsu``, ``u_vec.u_vseq`` and ``u_vec.u_vxlane``) or the tile's own
logic. The route names each unit that the path enters.

.. code-block:: sh

   TOP=jv_tile RESULTS=build/syn/tile/jv_tile/results/asap7/jv_tile/jv \
     OUT=pairs.json UNITS="u_core u_ni u_tcm u_vec.u_vlsu u_vec.u_vseq u_vec.u_vxlane u_vec" \
     sta -exit syn/sta_unit_pairs.tcl
   syn/worst_paths.py pairs.json 10 crossing

.. list-table:: Worst path between units of the tile
   :header-rows: 1
   :widths: 8 22 22 48

   * - Slack (ps)
     - Start
     - End
     - Route (net entering each unit)
   * - -1,149
     - ``u_vec.u_vlsu/issued_q[1]``
     - ``u_core/u_fetch/u_icache/valid_q[1][45]``
     - ``u_vec.u_vlsu`` (``issued_q[1]``), ``u_vec.u_vseq``
       (``vmem.below_limit``), ``u_core`` (``vdisp.remote_below_limit``),
       ``u_core/u_fetch`` (``redirect_i``), ``u_core/u_fetch/u_icache``
       (``refill_start_i``)
   * - -369
     - ``u_vec.u_vlsu/issued_q[1]``
     - ``u_vec.u_vseq/u_queue/disp_ready_o``
     - ``u_vec.u_vlsu`` (``issued_q[1]``), ``u_vec.u_vseq``
       (``vmem.below_limit``), ``u_core`` (``vdisp.remote_below_limit``),
       ``u_vec.u_vseq/u_queue`` (``disp_valid_i``)
   * - -292
     - ``u_vec.u_vlsu/u_addr/slot_q[0]``
     - ``u_vec.u_vlsu/u_addr/seg_q[57]``
     - ``u_vec.u_vlsu/u_addr`` (``item[146]``), ``u_vec.u_vseq/u_mem``
       (``vmem.ix_id[0]``), ``u_vec.u_vlsu/u_addr`` (``ix_gnt_i``)
   * - -159
     - ``u_vec.u_vseq/u_sb/done_q[6]``
     - ``u_core/u_fetch/u_icache/valid_q[1][45]``
     - ``u_vec.u_vseq/u_sb`` (``done_q[6]``), ``u_vec.u_vseq/u_mem``
       (``busy_w_i[899]``), ``u_vec.u_vlsu/u_ret`` (``lw_gnt_i``),
       ``u_vec.u_vlsu`` (``late_valid``), ``u_vec.u_vseq``
       (``vmem.chk_valid``), ``u_core`` (``vdisp.mem_done``),
       ``u_core/u_fetch`` (``redirect_i``), ``u_core/u_fetch/u_icache``
       (``refill_start_i``)
   * - -81
     - ``u_core/vdisp.instr[25]``
     - ``u_core/u_fetch/u_icache/valid_q[1][45]``
     - ``u_core`` (``vdisp.instr[25]``), ``u_core/u_csr`` (``addr_i[5]``),
       ``u_core`` (``csr_illegal``), ``u_core/u_lsu`` (``w_go_i``), ``u_tcm``
       (``scalar.req_addr[5]``), ``u_core/u_lsu`` (``tcm.req_ready``),
       ``u_core`` (``lsu_done``), ``u_core/u_fetch`` (``redirect_i``),
       ``u_core/u_fetch/u_icache`` (``refill_start_i``)
   * - -7
     - ``rst_ni``
     - ``u_core/u_fetch/u_icache/valid_q[1][45]``
     - ``port``, ``u_tcm`` (``rst_ni``), ``u_core/u_lsu`` (``tcm.rsp_valid``),
       ``u_core`` (``lsu_done``), ``u_core/u_fetch`` (``redirect_i``),
       ``u_core/u_fetch/u_icache`` (``refill_start_i``)
   * - +58
     - ``u_vec.u_vseq/u_sb/entry_taken_o[1]``
     - ``u_vec.u_vseq/u_mem/sr_free_q``
     - ``u_vec.u_vseq/u_sb`` (``entry_taken_o[1]``), ``u_vec.u_vseq``
       (``entry_sent[25]``), ``u_core`` (``vdisp.vstore_unsent``),
       ``u_core/u_lsu`` (``w_go_i``), ``u_tcm`` (``scalar.req_addr[6]``),
       ``u_vec.u_vlsu/u_issue`` (``tcm_ready_i``), ``u_vec.u_vlsu``
       (``sr_id[0]``), ``u_vec.u_vseq/u_mem`` (``vmem.sr_id[0]``)
   * - +125
     - ``u_core/vdisp.instr[25]``
     - ``u_vec.u_vseq/u_mem/sr_free_q``
     - ``u_core`` (``vdisp.instr[25]``), ``u_core/u_csr`` (``addr_i[5]``),
       ``u_core`` (``csr_illegal``), ``u_core/u_lsu`` (``w_go_i``), ``u_tcm``
       (``scalar.req_addr[6]``), ``u_vec.u_vlsu/u_issue`` (``tcm_ready_i``),
       ``u_vec.u_vlsu`` (``sr_id[0]``), ``u_vec.u_vseq/u_mem``
       (``vmem.sr_id[0]``)

The RTL changed after this run, and the tile was not run again. The first
two paths are cut twice since: the VLSU keeps its request count in
flip-flops and drives ``vmem.below_limit`` from a register (``ec65d27``), and
the sequencer drives ``vdisp.remote_below_limit`` from a register
(``24115c1``). The third and fourth paths still pass the sequencer's
combinational grants (``ix_gnt``, ``lw_gnt``) and return to the VLSU, and
the fourth goes on through ``vdisp.mem_done`` into the core. The fifth and
sixth still pass the TCM's ``scalar.req_ready``, which depends on the
request address and on ``rst_ni`` without a register. The tile row of
section 3.1 stays open until a run on the present tree.

An earlier tile run on an older tree missed setup by 1,443 ps (total
-6,276,107 ps) on a path from the VLSU return stage through the sequencer
memory stage, the VLSU issue stage, the NI request path, the core LSU and the
fetch stage to the instruction cache ``valid_q``. The NI part of that path is
gone. Every requester port now enters the NI through a skid buffer whose
ready is a flip-flop (architecture section 5.7), which ends every requester
path at a register inside the NI. The tile grew from 347,372 to 424,353
cells, of which the VLSU now takes 172,823. The lanes cannot
be kept in the tile run within the time of one run, because a lane alone
took 46 minutes (section 3).

Every node class now meets setup. In the earlier runs every failing path of
a node started at ``rst_ni``, which gated the credit that the bank returns to
the stop. The stop spends a credit in the cycle it arrives, so the reset
reached the ejection of a request into the bank, issue and the write enables
of the 16 bank macros. The credit now comes straight from its flip-flop. A
credit left in the first reset cycle reaches a stop that is reset in the
same cycle, and the bank checker allows a credit only in that cycle. No path
from ``rst_ni`` to a macro pin is left in any of the three classes, as
reported by ``MACROS=1``, which times the paths into the macro pins:

.. code-block:: sh

   TOP=jv_node MACROS=1 RESULTS=build/syn/node_sys/jv_node/results/asap7/jv_node/jv \
     sta -exit syn/sta_paths.tcl

Every pin of the bank macros is driven by a flip-flop on ``08f91e1``. The
bank holds one enable per macro row, the write enable, the address and the
512-bit word in an access register, and the system class run gives its
worst macro-pin path from ``u_bank/u_array/we_q`` to ``we_in`` at 232 ps
(+2,168 ps). To keep the farthest-bank read at 40 cycles, the read data goes
from the macro output through the row select and the response multiplexers
to the stop's injection register without a bank register (828 ps,
+1,612 ps, measured with a script outside the repository). This breaks the
rule of the architecture that a macro output drives at most one multiplexer
level before a register, and is listed in section 3.1. ``latency_far_bank``
measures 40 cycles on the 4x4 testbench of ``make test``. The sync and plain
classes were not run again with the new bank.

The array level meets setup on ``db39871`` with +354 ps. Its worst path runs
inside the system port from the DRAM table read
(``u_sys_port/u_dram/tbl_rd_out_o``) through the DMA mover to the AXI read
address register (``u_sys_port/u_dma_axi``, ``m_arlen``). An earlier run on an
older tree missed setup by 267 ps on a path from the same table read to the
request receiver (``u_sys_port/u_req_rx/pkt_o``), which is now cut at the AXI
merge. The partition controller and the sync unit meet timing at this level.

4.3 Array Total
---------------

The table below adds the measured levels for the 4x4 array. It is not a
single synthesis run. It is low because the 64 lanes are missing. The tile
and array rows are from tree ``db39871`` and the node rows from ``9787c3d``.

.. list-table:: Array count from measured levels
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Flip-flops
     - Macros
   * - Tile with its lanes empty, 16 times
     - 6,789,648
     - 669,056
     - 192
   * - Vector lanes, 64
     - not measured
     - not measured
     - not measured
   * - System node with its tile empty, once
     - 129,731
     - 22,309
     - 16
   * - Sync node with its tile empty, once
     - 121,464
     - 20,499
     - 16
   * - Plain node with its tile empty, 14 times
     - 1,903,314
     - 323,526
     - 224
   * - Array with its nodes empty
     - 180,236
     - 25,667
     - 2
   * - Sum
     - 9,124,393
     - 1,061,057
     - 450

The parts of one node, taken from the same runs, are listed below. Each
router count includes its input ports.

.. list-table:: Node parts by class
   :header-rows: 1
   :widths: 34 22 22 22

   * - Part
     - System class
     - Sync class
     - Plain class
   * - Request router
     - 14,213
     - 14,249
     - 27,322
   * - Response router
     - 13,662
     - 13,645
     - 26,161
   * - One request router input
     - 3,762
     - 3,761
     - 3,763
   * - Stop (four parts)
     - 43,240
     - 34,861
     - 23,751
   * - Bank
     - 58,588
     - 58,681
     - 58,689

4.4 Layout Partition
--------------------

``make pnr`` lays out the one module named by ``TOP`` with the configuration
of section 1. The layout flow needs about 18 GB for 60,000 cells on the
project machine, whose 24 GB are shared, so a block is laid out whole only
below about 60,000 cells. A larger block is laid out as the sub-units named
below, each in its own ``make pnr`` run, for example
``make pnr TOP=jv_ni FILELIST=rtl/ni/ni.f``. The flow has no step that places
the sub-unit layouts inside their parent, so the glue logic of a parent and
its top-level routing are not covered. The cell counts are those of sections
3 and 4, each from the tree given there.

.. list-table:: Layout of each block
   :header-rows: 1
   :widths: 22 14 14 50

   * - Block
     - Cells
     - Taken
     - Sub-units
   * - ``jv_tile``
     - 424,353 without lanes
     - As sub-units
     - ``jv_core`` (split as below), ``jv_ni``, ``jv_tcm``, ``jv_vseq``,
       ``jv_vxlane``, ``jv_vlsu`` and ``jv_vlane`` (both split as below)
   * - ``jv_core``
     - 101,578
     - As sub-units
     - ``jv_core_fetch`` with the instruction cache, ``jv_core_lsu``,
       ``jv_core_csr``, ``jv_core_vdecode``, ``jv_core_mul``,
       ``jv_core_div``
   * - ``jv_vlsu``
     - 172,437
     - As sub-units
     - ``jv_vlsu_issue``, ``jv_vlsu_addr``, ``jv_vlsu_ret``
   * - ``jv_vlane``
     - 79,411
     - As sub-units
     - ``jv_vlane_vrf`` (39,452), ``jv_vlane_mac`` (21,479),
       ``jv_vlane_alu``, ``jv_vlane_div``, ``jv_vlane_fxp``
   * - ``jv_ni``, ``jv_tcm``, ``jv_vseq``, ``jv_vxlane``
     - 19,539 to 48,924
     - Whole
     -
   * - ``jv_node``, each class, tile empty
     - 121,514 to 135,932
     - As sub-units
     - ``jv_smem_bank``, two ``jv_router``, ``jv_mesh_stop``
   * - ``jv_smem_bank``
     - 58,645
     - Whole
     - Just below the limit, taken from the plain node run
   * - ``jv_router``, ``jv_mesh_stop``
     - 13,645 to 43,404
     - Whole
     -
   * - ``jv_array``, nodes empty
     - 180,236
     - As sub-units
     - ``jv_sys_port`` (split as below), ``jv_part_ctrl``, ``jv_sync``
   * - ``jv_sys_port``
     - 106,498
     - As sub-units
     - ``jv_sys_dram``, ``jv_sys_dma_regs``, the DMA mover with its buffer
       (``jv_sys_dma_move``), ``jv_sys_req_rx``, ``jv_sys_rsp_tx``
   * - ``jv_part_ctrl``, ``jv_sync``
     - 26,966 to 48,242
     - Whole
     -

The 2x2 array, which ``make pnr`` takes without ``TOP``, is far above the
limit and is not a layout target on this machine. No layout has been started
on the present tree.

5 Gate-Level Reset Check
========================

``make gls`` simulates the synthesized netlist of one unit in Icarus Verilog.
The combinational cells are the RVT models of the platform
(``verilog/stdcell`` and ``empty.v``). The flip-flop (``DFFHQx4_ASAP7_75t_R``,
the only storage cell in these netlists) and the fakeram macros are modelled
in ``syn/gls_macros.v``, because the platform's flip-flop keeps its state in
a primitive that a testbench cannot set. A netlist with any other storage
cell fails the check. ``syn/gls.sh`` flattens the netlist with Yosys, and
``syn/gls_bench.py`` writes a testbench that connects every port.

5.1 Reset and Unreset Flip-Flops
--------------------------------

The house style resets control state and leaves datapath storage (flit
buffers, FIFO storage, payload and data registers) without a reset. The check
therefore treats the two kinds of flip-flop differently, and it sorts them
before the reset is applied. Yosys keeps the internal cell type at the end of
each flip-flop name, for example ``issued_q[1]$_SDFFE_PN0P_`` with a
synchronous reset and ``$_DFFE_PP_`` without. The testbench then loads 32
random states into every flip-flop and random values on every input, with
``rst_ni`` low, and records which next states change. The table below gives
the rule for each kind of name.

.. list-table:: Flip-flop kinds
   :header-rows: 1
   :widths: 34 66

   * - Type in the name
     - Treated as
   * - ``SDFF`` or ``SDFFE`` with an active-low reset (``PN``)
     - Reset. The next state must not change in any trial, or the check
       fails, because this type comes from ``rst_ni``. Asynchronous reset
       types are treated the same, and none occurs in these netlists.
   * - ``SDFF`` or ``SDFFE`` with an active-high reset (``PP``)
     - Reset if the next state stays fixed in every trial. Yosys gives this
       type also to a register loaded with a constant under a data condition,
       such as the hold registers of the sync unit's link input.
   * - ``SDFFCE``, ``DFF``, ``DFFE``, or no type
     - Without reset. ``SDFFCE`` applies its value only while enabled, so it
       comes from a load of a constant such as ``out_payload_q`` of
       ``jv_sys_rsp_tx``, not from reset.

After the trials every flip-flop is set back to unknown and every input to
zero. ``rst_ni`` is then held low for two rising edges with the clock
running, which is the shortest reset that ``jv_rst_sync`` gives a unit, and
the unit runs 16 idle cycles with its inputs at zero.

5.2 Pass Criteria
-----------------

The check passes only if all of the following hold:

* Every reset flip-flop is 0 or 1 at the end of reset and in each of the 16
  idle cycles.
* Every valid, ready and credit output is low in each reset cycle after the
  first edge (Julier-VPU Interface, section 9.1, and Julier-VPU
  Architecture, section 10). So are ``tile_pwr_req_o`` of ``jv_part_ctrl``
  and ``irq_o`` of ``jv_sys_port``.
* The same ports are known in every idle cycle, and ``m_axi_rready`` and
  ``m_axi_bready`` of ``jv_sys_port`` are high.

A flip-flop without reset may stay unknown. It fails the check only through
a reset flip-flop or a port that it makes unknown. A missing tool, netlist or
port, a netlist without an active-low reset type and a simulation that ends
without its result line also fail the check. The reset flip-flops that are
unknown at the end of reset, and those that turn unknown later, are listed by
register with the first idle cycle in ``unknown_registers.txt`` and
``lost_registers.txt`` of the build folder. The check runs outside CI and
reads the netlist of a run of section 3, for example:

.. code-block:: sh

   make gls TOP=jv_part_ctrl \
     NETLIST=build/syn/part_ctrl/jv_part_ctrl/results/asap7/jv_part_ctrl/jv/1_2_yosys.v

5.3 Results
-----------

The table below gives the result for each netlist of section 3 on tree
``db39871``, each run with the command above and its own ``TOP`` and
``NETLIST``. The unreset flip-flops that are still unknown after the idle
cycles are shown for reference and do not fail the check.

.. list-table:: Gate-level reset check
   :header-rows: 1
   :widths: 16 10 10 12 12 12 12 16

   * - Unit
     - Flip-flops
     - With reset
     - Without reset, unknown at the end
     - Reset, unknown after reset
     - Reset, unknown while idle
     - Ports checked
     - Result
   * - ``jv_part_ctrl``
     - 6,840
     - 6,804
     - 0 of 36
     - 0
     - 0
     - 3
     - Pass
   * - ``jv_sync``
     - 3,094
     - 1,311
     - 1,779 of 1,783
     - 0
     - 0
     - 4
     - Pass
   * - ``jv_router``
     - 5,600
     - 215
     - 5,375 of 5,385
     - 0
     - 0
     - 10
     - Pass
   * - ``jv_mesh_stop``, ``HAS_SYS 1``
     - 8,183
     - 178
     - 7,680 of 8,005
     - 0
     - 0
     - 14
     - Pass
   * - ``jv_tcm``
     - 888
     - 21
     - 867 of 867
     - 0
     - 0
     - 4
     - Pass
   * - ``jv_ni``
     - 7,738
     - 759
     - 6,971 of 6,979
     - 1
     - 162
     - 8, four unknown while idle
     - Fail
   * - ``jv_sys_port``
     - 15,731
     - 2,381
     - 13,291 of 13,350
     - 0
     - 33
     - 17
     - Fail

No flip-flop with an active-low reset type had a next state that changed in
reset. The 130 bits of ``hold_q`` and ``first_data_q`` in the sync unit's
link input, and none in the other units, have an active-high reset type but
a next state that changes in reset. They were read in ``jv_sync_rx.sv``,
where they have no reset.

A few flip-flops without a reset type had the same known next state in all
32 trials: 20 in ``jv_part_ctrl``, 4 in ``jv_sync``, 10 in ``jv_router``, 28
in ``jv_mesh_stop``, none in ``jv_tcm``, 10 in ``jv_ni`` and 33 in
``jv_sys_port``. They are not required to be known. When they were, two FIFO
storage bits of the stop were unknown at the end of reset, which shows that
32 trials can leave a bit without reset looking fixed. The flip-flops of
this group were not examined one by one.

5.4 Planted Fault
-----------------

To show that the check can fail, a copy of the ``jv_tcm`` netlist was edited
outside the repository. The D input of ``busy_read_q[0]$_SDFF_PN0_`` was
connected to the output of ``s1_q[0]``, a pipeline bit without reset, so the
register loses its reset and loads unreset data. ``make gls TOP=jv_tcm`` with
``NETLIST`` naming that copy fails: the flip-flop's next state changes in reset, it is unknown
at the end of reset, ``busy_write_q`` turns unknown in the first idle cycle,
and both ``req_ready`` outputs are unknown while idle (32 port errors).

5.5 Network Interface
---------------------

In ``jv_ni`` one reset flip-flop, bit 2 of the count of the VC 1 response
FIFO (``u_rsp.g_vc[1].u_fifo.count_o[2]``), is still unknown at the end of
reset. In the gate netlist its next state is
``AO21(~q, NAND2(m, r), t)``, where ``m`` is an OR of the two lower count
bits and three nets of the push and pop logic, two of which depend on the
FIFO storage of VC 1. In reset ``r`` is high and ``t`` is low, so the next
state is 0 only if ``m`` is high, and Icarus evaluates ``m`` as unknown
because the FIFO storage is unknown. This is simulator pessimism and not a hazard. With the cell
functions of the Liberty files and every flip-flop output, macro output and
input left free, ``sat`` in Yosys proves that the next state is 0 whenever
``rst_ni`` is low, and that ``m`` is high when ``rst_ni`` is low and the bit
is 0. The proof was run by hand on ``flat.v`` of the build folder and is not
part of ``make gls``. Its commands, after ``read_liberty -ignore_miss_func``
of the AO, INVBUF, OA and SIMPLE libraries, a blackbox for the flip-flop and
``read_verilog flat.v; hierarchy -top jv_ni; flatten``, were:

.. code-block:: text

   sat -ignore_unknown_cells -set rst_ni 0 -prove \u_rsp._01374_ 0
   sat -ignore_unknown_cells -set rst_ni 0 -set \u_rsp.fifo_count[5] 0 \
       -prove \u_rsp._05748_ 1

The RTL (``jv_fifo.sv``) resets the count and pops only while the count is
not zero.

The bit then makes ``fifo_valid`` of VC 1 unknown. The 162 reset flip-flops
that turn unknown in the first idle cycle and the unknown ``rsp_valid`` and
``rsp_in.credit`` outputs all follow from it. They are the other count bits
and the read pointer of the VC 1 FIFO, the credit and a staging valid bit of
``u_rsp``, and the counters, pointers, fail flags, word valid bits and read
state of the three reorder buffers. Setting only
this bit to 0 at the end of reset, in a copy of the generated testbench,
leaves no reset flip-flop unknown while idle and no port error. The check
still fails on ``jv_ni`` because it has no way to tell pessimism from a fault.

5.6 System Port
---------------

In ``jv_sys_port`` the 33 reset flip-flops that turn unknown in the first
idle cycle are the read data and error bit of the DMA register response
(``u_dma_regs``, ``rsp_rdata_q`` and ``rsp_err_q``). This is RTL behaviour,
not pessimism. Lines 193 and 194 of ``jv_sys_dma_regs.sv`` load both
registers in every cycle after reset, whether or not a request is valid:

.. code-block:: systemverilog

   rsp_err_q   <= acc_err;
   rsp_rdata_q <= (acc_write || acc_err) ? '0 : rdata;

``acc_err`` and ``rdata`` decode ``dma_reg.req_addr``, which is
``acc_addr_q`` of ``jv_sys_regs`` and has no reset, so in silicon the two
registers hold a value set by the power-up state after the first idle cycle.
``rsp_valid_q`` stays known, and ``jv_sys_regs`` selects the response by the
address of the access (lines 202 to 206 and 285 to 286). Whether every
reader qualifies the two fields with ``rsp_valid`` was not examined. The
proposed fix loads the fields only with a valid request, so they stay zero
while idle:

.. code-block:: systemverilog

   rsp_err_q   <= acc_valid && acc_err;
   rsp_rdata_q <= (!acc_valid || acc_write || acc_err) ? '0 : rdata;

The RTL has not been changed.

6 Not Run
=========

The following has not been run, so no figure is given for it:

* Synthesis of the tile, the unit rows and the levels on the tree that
  follows ``db39871``. The rows on ``db39871`` hold for a later tree only
  while the files that the unit reads are unchanged, together with
  ``syn/config.mk``, ``syn/constraint.sdc``, ``syn/run_flow.sh`` and, for a
  level, the port shell of the level below.
* Synthesis of the tile with its lanes. A lane alone takes 46 minutes.
* Place and route of every unit (``pnr``). A layout of ``jv_tcm`` completed
  floorplan, macro placement, tap cells and the power grid and was stopped
  during global placement, so no layout result exists.
* Hold at the fast corner. The post-synthesis report has no clock tree, so
  its minimum-delay figure is not a hold check and is not given.
* Synthesis of the whole 4x4 array in one run, and of the 2x2 array. The
  array is measured only as the sum of its levels (section 4.3).
* Timing across the level boundaries, from a tile into its node and from a
  node into the array top or a neighbouring node.
* A separate run of ``jv_vec``. Its cells are read from the hierarchy of the
  tile run, where its lanes are empty.
* A run of ``jv_vlane`` on the RTL in the tree, which is that of run A with
  the reworked divider (section 3).
* A run of ``jv_vlsu`` with its segment windows. The VLSU row is from
  ``ec65d27``, and the windows and the address generation of the segment
  streams were synthesized alone (section 3.1).
* Runs of the core, sequencer, cross-lane unit, VLSU and bank on the landed
  tree. Each was run on the commit in its row, which was made in parallel
  with the others, and the landed tree joins them. The lane's VRF read
  registers of the landed tree are in no lane run.
* The sync and plain node classes with the bank of ``08f91e1``.
* The gate-level reset check (section 5) of the core, VLSU, sequencer, lane,
  cross-lane unit and bank, and of the levels, whose netlists hold empty
  boxes.
