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
     - ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_128x64``,
       ``fakeregfile_64x64``
     - The only macros behind ``jv_sram_sp`` and ``jv_rf_1r1w``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Setup and hold are checked at both corners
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
     - The fakeram and fakeregfile macros have no layout
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40, 0.60
     -
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_signoff.tcl``
     - Reports routed nets, the slack of each corner and the ports without
       a minimum or maximum delay (section 4.5)

The flow refuses any inferred memory larger than 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``). ``jv_sram_sp`` therefore maps a 256 by 256 array
to ``fakeram7_256x256``, a 64 by 256 array to ``fakeram7_64x256`` and a 128 by
64 array to ``fakeram7_128x64``, and keeps smaller arrays in flip-flops.
``jv_rf_1r1w`` maps a 64 by 64 array with one read and one write port to
``fakeregfile_64x64``, whose write mask is tied to write every bit.
``jv_clock_gate`` maps to ``ICGx1_ASAP7_75t_R``. The ASAP7 macros and the clock gate cell are read from
their Liberty views as black boxes.

1.2 Running a block
-------------------

A block is synthesized or laid out with the command below. The build folder
holds one subfolder per top module. Without a top module, ``synth`` takes the
4x4 array and ``pnr`` the 2x2 array.

.. code-block:: sh

   syn/run_flow.sh synth|pnr|report|sources BUILD_DIR [TOP FILELIST [PARAMS]]

``PARAMS`` is a Tcl dictionary of top-level parameters (for example
``X 1 Y 1``). ``-G`` options in a file list are passed the same way.
``NUM_CORES`` sets the threads of one run and defaults to 2. The environment
variable ``BLACKBOXES`` names modules that are kept as empty boxes, which is
how the levels of the array in section 4 are built. slang rejects a black box
with interface ports, so ``syn/blackbox.tcl`` empties the elaborated module
instead and gives it a gate cost of zero for the flow's ``keep_hierarchy``.
Every instance of a named module is emptied, whatever its parameters. An
entry of the form ``MODULE:TEXT`` empties only the instances whose path
contains ``TEXT`` (for example ``jv_vlane:g_lane[1]``). ``MODELS`` lists the
Liberty models that stand in for the units of the tile (section 4.2.1), and
``KEEP_MODULES`` names modules that keep their own netlist whatever their
size. The flow then flattens every module below a kept module into it,
because its ``keep_hierarchy`` step does not look below a module that
already carries the attribute.

The ``synth`` step runs the flow's ``synth`` and ``synth-report`` targets. The
cell counts are read from ``synth_stat.txt`` and the timing from
``1_Post_synthesis.rpt``, both in ``reports/asap7/TOP/jv``. A run with empty
boxes, or with ``NETLIST_ONLY=1``, stops at the netlist (``1_2_yosys.v``),
because the flow's database step needs a LEF view of every cell. Its timing
is then taken by ``syn/sta_paths.tcl`` at the slow corner with the same
constraints and written to ``sta_paths.txt`` in the same folder. On the bank
netlist of section 3 both reports give the same worst slack (+318 ps).

The ``sources`` step lists the files that a block reads, as slang reports
them for its top module (``--Mmodule`` with ``--depfile-trim``), followed by
the flow files that every run reads. A result holds for a later tree when
none of these files differs between the two trees (section 3).

2 Timing Constraints
====================

All blocks share one clock, ``core_clk``, on the port ``clk`` of the array or
``clk_i`` of a unit. Every other port gets separate maximum and minimum
delays against that clock, counted from the clock pin of a reference
flip-flop of the block. The reference is the first flip-flop by name that no
clock gate drives. Before clock tree synthesis the clock is ideal without
latency, so the reference and every other flip-flop see the edge at the same
time. Afterwards the clock is propagated, and a port delay starts where the
tree reaches the reference at that corner. The port budgets therefore follow
the clock tree of the block at the slow and the fast corner alike, whatever
the size of the block. A block without flip-flops counts its port delays from
the clock edge. Neither laid-out block has a clock gate, so the choice of an
ungated reference has not been exercised. The constraints are listed below.

.. list-table:: Clock and port constraints
   :header-rows: 1
   :widths: 24 12 22 42

   * - Constraint
     - Value
     - Applies to
     - Reason
   * - Clock period
     - 2,500 ps
     - ``core_clk``
     - 400 MHz
   * - Clock uncertainty
     - 50 ps
     - ``core_clk``, setup and hold
     -
   * - Port reference
     - Flip-flop clock pin
     - Every port except the clock
     - Keeps the port delays on the clock tree of the block at each corner
   * - Input delay, maximum
     - 1,000 ps
     - Every input except the clock
     - Logic of the neighbouring block
   * - Input delay, minimum
     - 50 ps
     - Every input except the clock
     - The earliest that an output of a neighbouring block may change
   * - Output delay, maximum
     - 1,000 ps
     - Every output
     - Logic of the neighbouring block
   * - Output delay, minimum
     - 0 ps
     - Every output
     - With the hold uncertainty of ``core_clk``, an output must hold for
       50 ps after the reference, which is the minimum delay that every
       input assumes
   * - Virtual clock ``port_clk``
     - 2,500 ps period
     - No port
     - ``syn/sta_paths.tcl`` re-times selected inputs of a netlist against
       it with the plain 1,000 ps budget

A path that runs through a unit from an input to an output without a register
therefore has 450 ps at the slow corner.

The maximum budgets do not add up across a port. An output meets its
constraint when it arrives up to 1,450 ps after the reference (the period less
the 1,000 ps output delay and the uncertainty), while the receiving block
assumes its input arrives within 1,000 ps. A path from one block into another
is therefore signed off only by a run that contains both: the tile with its
units as models and each node class with its router, stop and bank. The paths
between a tile and its node, and between a node and the array top, are not
timed whole by any run, because the levels of section 4.2 leave the level
below empty. At a port between two blocks the
output of the sender must hold for 50 ps after its reference, which is what
the receiver assumes at its input. The hold check of the receiving
flip-flop then adds the 50 ps of uncertainty, so the hold margin is counted
once. The two budgets meet when the clock trees of the
two blocks reach their flip-flops at the same time, which the parent's clock
tree must provide. A single source latency cannot stand in for the tree,
because the tree delay of a block at the slow corner is 1.7 to 1.9 times
that at the fast corner, and the trees of two blocks differ by about a
factor of two (section 4.6).

2.1 Timing Exceptions
---------------------

The constraint file contains three timing exceptions. Each applies only where
its ports exist. Two of them lower the maximum input delay of links that are
driven straight from flip-flops of a neighbouring block, as listed below.
They are counted from the same reference as every other port.

.. list-table:: Input delay exceptions
   :header-rows: 1
   :widths: 30 20 50

   * - Ports
     - Input delay, maximum (ps)
     - Reason
   * - ``req_eject_i``, ``rsp_eject_i`` of ``jv_mesh_stop`` (inputs only)
     - 250
     - The ejection links stay inside the node and are driven straight from
       the output flip-flops of ``jv_router`` (``valid_q`` to ``payload_q``)
   * - ``ctrl.part`` of ``jv_sys_port`` (inputs only)
     - 500
     - The partition table is driven straight from ``part_q`` of
       ``jv_part_seq`` in the partition controller, through
       ``jv_part_ctrl`` and ``jv_array`` without logic

The 1,000 ps of a port assume logic outside the block that is not there on
these links. The 250 ps of the ejection links cover the clock-to-output
delay of the router flip-flop at the slow corner and the wire between the
router and the stop. The 500 ps of ``ctrl.part`` cover the clock-to-output
delay and a buffered wire across the array top, because the partition
controller and the system port are separate blocks of the array. The outputs
keep their 1,000 ps, because ``tile_rsp_o``, the system port links and the
partition controller outputs feed logic in other blocks. The minimum delays
of section 2 apply to these ports unchanged. The whole path from the router
flip-flop through the stop into the bank is timed without port budgets by
the ``jv_node`` run of section 4.

The third is a false path from the position straps (``x_i``, ``y_i`` and
``node_i``) of ``jv_node``, ``jv_router``, ``jv_mesh_stop`` and ``jv_tile``.
``jv_array`` ties every strap to a constant, so no path starts at them in the
array. A block synthesized alone sees them as plain inputs, and they would
otherwise be timed as if they could change in every cycle.

3 Synthesis Results
===================

The table below gives the result of the ``synth`` step of each unit. Cells
are ASAP7 standard cells of the whole hierarchy after synthesis, macros
excluded, and flip-flops are counted among them. The budget is that of
Julier-VPU Architecture, section 11. The slack is the worst setup slack at
the slow corner (WC, 0.63 V, 100 C) at 400 MHz under the constraints of
section 2, over every path group. It is reported by ``syn/unit_model.tcl``
on the unit netlist for a ``make unit-model`` row and by
``syn/sta_paths.tcl`` for the others (section 1.2). It is measured before
placement, with an ideal clock and without wire load, so it is optimistic
for long nets. The time and memory are the wall time and peak resident
memory of the command, as measured by ``/usr/bin/time -v`` with
``NUM_CORES=1`` on the shared machine, which ran other work at the same
time. For a ``make unit-model`` row they include writing and checking the
model.

The core, NI, TCM and VLSU rows were run on tree ``3456bdc`` and every
other row on tree ``86c177a``, each command in a clean copy of its commit
and runs with the same top module in separate build folders. Every file that
``syn/run_flow.sh sources`` lists for a row of ``86c177a`` is the same on
``3456bdc``, which changes only the core among the synthesized files, so
every figure of sections 3 and 4 holds for ``3456bdc``. The lane, the VLSU, the NI and the TCM are the instances of the
tile, synthesized inside their parent as described in section 4.2.1,
because a unit run alone takes the default width of its interface ports,
which is not the width in the tile.

.. list-table:: Unit synthesis at 400 MHz, trees ``3456bdc`` and ``86c177a``
   :header-rows: 1
   :widths: 10 8 8 8 5 6 8 22 25

   * - Unit
     - Cells
     - Budget
     - Flip-flops
     - Macros
     - Slack (ps)
     - Time, memory
     - Worst endpoint (start)
     - Command
   * - ``jv_core``
     - 102,098
     - 60,000
     - 7,415
     - 3
     - +208
     - 7.1 min, 0.47 GB
     - ``u_fetch/f1_pc_o[62]`` (``d_instr_q[12]``)
     - ``make unit-model UNIT=jv_core``
   * - ``jv_ni``, in the tile
     - 44,036
     - 30,000
     - 7,739
     - 1
     - +183
     - 2.1 min, 0.32 GB
     - ``req_out.valid`` (``rst_ni``)
     - ``make unit-model UNIT=jv_ni``
   * - ``jv_tcm``, in the tile
     - 24,531
     - with ``jv_vlsu``
     - 1,415
     - 8
     - +93
     - 1.0 min, 0.32 GB
     - ``vector.req_ready`` (``vector.req_addr[6]``)
     - ``make unit-model UNIT=jv_tcm``
   * - ``jv_vseq``
     - 40,380
     - 30,000
     - 4,042
     - 0
     - +234
     - 2.5 min, 0.26 GB
     - ``vxl.cmd[101]`` (a flip-flop of the top)
     - ``make unit-model UNIT=jv_vseq``
   * - ``jv_vlane``, in ``jv_vec``
     - 79,663
     - 40,000
     - 4,691
     - 0
     - +409
     - 5.1 min, 0.36 GB
     - ``u_mac/part_q[0][100]`` (``sew[2]``)
     - ``make unit-model UNIT=jv_vlane``
   * - ``jv_vxlane``
     - 29,257
     - 30,000
     - 1,810
     - 0
     - +325
     - 2.2 min, 0.22 GB
     - ``u_reduce/acc_q[70]`` (``vrf.rd_data[71]``)
     - ``make unit-model UNIT=jv_vxlane``
   * - ``jv_vlsu``, in the tile
     - 281,587
     - 120,000 with ``jv_tcm``
     - 27,435
     - 1
     - +198
     - 33 min, 1.78 GB
     - ``unsent_q[15]`` (``vmem.cmd[241]``)
     - ``make unit-model UNIT=jv_vlsu``
   * - ``jv_router``, request, five ports
     - 22,272
     - 30,000
     - 5,586
     - 0
     - +298
     - 24 s, 0.20 GB
     - ``g_input[3].g_on.u_input/route_q[1]`` (``north_i.dst[3]``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_router FILELIST=rtl/router/router.f``
   * - ``jv_router``, response, five ports
     - 28,496
     - 30,000
     - 6,799
     - 0
     - +279
     - 29 s, 0.22 GB
     - ``g_input[0].g_on.u_input/route_q[2]`` (``east_i.dst[4]``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_router FILELIST=rtl/router/router.f PARAMS="RESPONSE 1 PAYLOAD_W 137"``
   * - ``jv_mesh_stop``, ``HAS_SYS 1``
     - 43,322
     - none
     - 8,183
     - 0
     - +35
     - 2.2 min, 0.25 GB
     - ``tile_rsp_o.payload[100]`` (``tile_iso_i``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_mesh_stop FILELIST=rtl/router/router.f PARAMS="HAS_SYS 1"``
   * - ``jv_smem_bank``
     - 45,435
     - 20,000
     - 7,042
     - 16
     - +318
     - 2.8 min, 0.26 GB
     - ``rsp_out.valid`` (``rst_ni``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_smem_bank``
   * - ``jv_part_ctrl``
     - 48,242
     - 20,000
     - 6,840
     - 0
     - +858
     - 4.1 min, 0.82 GB
     - ``u_regs/shadow_part_o[321]`` (``reg_bus.req_addr[15]``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_part_ctrl FILELIST=rtl/partctrl/partctrl.f``
   * - ``jv_sync``
     - 26,966
     - 20,000
     - 3,094
     - 1
     - +296
     - 3.2 min, 0.21 GB
     - ``req_in.credit[0]`` (``rst_ni``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_sync FILELIST=rtl/sync/sync.f``
   * - ``jv_sys_port``
     - 103,189
     - 40,000
     - 15,795
     - 1
     - +225
     - 3.3 min, 0.43 GB
     - ``u_dma_axi.m_arlen[7]`` (``u_dram/tbl_rd_out_o[7]``)
     - ``NETLIST_ONLY=1 make synth TOP=jv_sys_port FILELIST=rtl/sysport/sysport.f``

The core meets setup with +208 ps on a path from the decode register
``d_instr_q`` to the fetch address (``u_fetch/f1_pc_o``). The flush and
redirect of an instruction at retirement take a completion that leaves out
the load-store unit, because no instruction that flushes or redirects is a
scalar memory access. The path from the input ``tcm.rsp_valid`` still runs
through ``lsu_done``, the W-stage completion and the stall of the M and X
stages into a branch redirect and the instruction cache, and has +219 ps.
The largest parts of the core are the fetch stage with the instruction
cache (18,986 cells), the multiplier (18,926) and the register file
(14,126).

The lane row is lane 0 as the tile connects it, with 64-bit VRF ports. It
meets setup with +409 ps on a path from the element width register
``sew`` of the pipeline to the partial products of the multiplier
(``u_mac/part_q``). Its cells by module are listed below.

.. list-table:: Lane cells by module, ``make unit-model UNIT=jv_vlane`` on ``86c177a``
   :header-rows: 1
   :widths: 50 25 25

   * - Module
     - Cells
     - Flip-flops
   * - ``jv_vlane_vrf``, register file slice
     - 37,053
     - 2,240
   * - ``jv_vlane_mac``
     - 22,269
     - 551
   * - ``jv_vlane``, pipeline and save slots
     - 7,901
     - 1,336
   * - ``jv_vlane_alu``
     - 6,054
     - 0
   * - ``jv_vlane_div``
     - 4,665
     - 474
   * - ``jv_vlane_fxp``
     - 1,721
     - 90
   * - Lane
     - 79,663
     - 4,691

The register file slice holds 32 registers of 64 bits and the three
registered read ports of 64 bits (2,240 flip-flops). The library has no
flip-flop with an enable, so every stored bit also costs a multiplexer, and
every read port selects one of 32 registers.

The sequencer meets setup with +234 ps on a path from a flip-flop of
the sequencer top to the cross-lane command output (``vxl.cmd``). Its load
write and index read grants leave flip-flops, with the VLSU naming each
request a cycle ahead, and so do the bus error, its store flag and its
second-error flag toward the core.

The cross-lane unit meets its budget and meets setup with +325 ps on a
path from the VRF read data (``vrf.rd_data``) to a lane accumulator of the
reductions (``u_reduce/acc_q``). The run reads only the cross-lane files of
``rtl/vlane/vlane.f``.

The VLSU row is the tile's instance, whose TCM port is 256 bits and whose
network port is 512 bits wide. It has one ``fakeregfile_64x64`` macro (the
return queue), and with the TCM it has 306,118 cells against the budget
of 120,000 for both. It meets setup with +198 ps on a path from the
command input (``vmem.cmd``) through the request estimate to the remote
request throttle (``unsent_q``). The outputs of ``jv_vmem_if`` leave name,
write, report and error registers. The table below gives the cells of each
part of the VLSU. Each row counts a part without the parts that have rows
of their own.

.. list-table:: VLSU parts, ``make unit-model UNIT=jv_vlsu`` on ``3456bdc``
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - Cells
     - Flip-flops
   * - ``jv_vlsu_issue`` with its four PMP checks
     - 56,242
     - 3,260
   * - ``jv_vlsu_seg_pack``
     - 51,629
     - 4,608
   * - ``jv_vlsu_ret`` with the return queue
     - 40,763
     - 4,458
   * - ``jv_vlsu_seg_unpack``
     - 57,453
     - 4,152
   * - ``jv_vlsu_addr``
     - 38,853
     - 1,511
   * - ``jv_vlsu``, its own logic
     - 36,647
     - 9,446

The NI and the TCM rows are the tile's instances, with a VLSU port of 512
bits (NI) and 256 bits (TCM). The NI's own logic is below the flow's size
limit, so ``syn/unit_model.sh`` keeps it as a module inside the tile, and the
flow then flattens every module below it. The NI row is therefore a flat
synthesis of the NI, where every other row keeps each module above 1,000 gate
equivalents. The NI meets setup with +183 ps on a path from ``rst_ni``
to the valid output of its request link. The TCM meets setup with
+93 ps on a path from the vector request address to
``vector.req_ready``. Its scalar ready comes from a flip-flop, and a scalar
request whose bank is held waits in the skid register.

The router rows were run with all five ports and the position on its
straps, the response router with ``RESPONSE 1``. Most of their cells are
flit storage (section 3.3). The mesh stop row is the stop
alone with ``HAS_SYS 1``, which builds every endpoint except the sync unit.
Its worst path runs from the level input ``tile_iso_i`` through the response
ejection to ``tile_rsp_o``, a through path with 450 ps. The run is timed
with the exception of section 2.1 (section 3.2). No budget is given for the
mesh stop.

The bank meets setup on a path from ``rst_ni`` to ``rsp_out.valid``. The
ingress (``jv_smem_ingress``, with the VC 0 flit buffer, a 16-entry header
queue and a four-entry 576-bit write data queue) takes 19,091 cells,
the egress with its response FIFO of four 526-bit entries 12,561, and
the macro array with its access register 3,568. Its 7,042
flip-flops hold the request, write data and response queues that the link
protocol and the bank throughput need (section 3.4).

The sync unit meets setup on a path from ``rst_ni`` to the credit of its
request input, because the credits are gated with the reset. The partition
controller meets setup on a path from the register address to the shadow
partition table (``u_regs/shadow_part_o``).

The system port's worst path runs from the DRAM table read to the AXI read
length of the DMA. Its input ``ctrl.part`` is timed from the partition
controller's register (section 2.1). The worst path from ``ctrl.part`` runs
through the bounds and overlap checks of a channel being accepted to the
predecessor mask ``u_dma_regs/after_q`` and has +465 ps, and under the
1,000 ps input budget of a port it has -35 ps. Both figures come from
``syn/sta_paths.tcl`` with ``FROM='ctrl.part*'`` on the netlist of the row.

3.1 Known Failures
------------------

The failures below are open on tree ``3456bdc``, from the runs of section 3
and section 4.2. A budget miss counts every cell above the budget. Every
unit and level meets setup at 400 MHz.

.. list-table:: Open synthesis failures, tree ``3456bdc``
   :header-rows: 1
   :widths: 22 18 34 26

   * - Unit
     - Check
     - Result
     - Target
   * - ``jv_node``, all classes
     - Macro output to a register through one multiplexer level
     - Row select and response multiplexers to the stop, +1,606 to +1,666 ps
       (section 4.2.2)
     - One multiplexer level
   * - ``jv_core``
     - Cells
     - 102,098
     - 60,000
   * - ``jv_ni``
     - Cells
     - 44,036
     - 30,000
   * - ``jv_vseq``
     - Cells
     - 40,380
     - 30,000
   * - ``jv_vlane``
     - Cells
     - 79,663
     - 40,000
   * - ``jv_vlsu`` with ``jv_tcm``
     - Cells
     - 306,118
     - 120,000
   * - ``jv_smem_bank``
     - Cells
     - 45,435
     - 20,000
   * - ``jv_part_ctrl``
     - Cells
     - 48,242
     - 20,000
   * - ``jv_sync``
     - Cells
     - 26,966
     - 20,000
   * - ``jv_sys_port``
     - Cells
     - 103,189
     - 40,000

3.2 Mesh Stop Ejection Path
---------------------------

Under the port budgets of every other block, ``jv_mesh_stop`` misses setup by
111 ps. The worst path runs without a register from the destination field
of an ejection link (``rsp_eject_i.dst``) to the stop's output toward the
system port (``sys_rsp_o.payload``), through the bypass of an empty ejection
buffer, the credit check and the VC arbiter. The ejection links come
from the router's output flip-flops inside the same node, so the input budget
of 1,000 ps does not describe them. With the exception of section 2.1 the
same path has +639 ps. Both figures come from the mesh stop netlist of
section 3 on ``86c177a``:

.. code-block:: sh

   TOP=jv_mesh_stop FROM='req_eject_i.* rsp_eject_i.*' \
     RESULTS=build/flow/jv_mesh_stop/results/asap7/jv_mesh_stop/jv \
     sta -exit syn/sta_paths.tcl

3.3 Router and Mesh Stop Area
-----------------------------

Most cells of the router and the stop are flit storage. A request flit is
155 bits and a response flit 146 bits. The ASAP7 library has no flip-flop
with an enable, so every stored bit also costs a multiplexer, and every
buffer has a read multiplexer behind it. The router keeps this storage low
without losing a flit per cycle per port or the two-cycle hop:

* A request router input buffers three flits per VC (``LINK_DEPTH`` in
  ``jv_router_pkg``). The credit of a router link returns three cycles after
  the grant that took it and can be spent in the cycle it arrives, so three
  credits keep one VC at full rate. The local output keeps four credits
  because it feeds the stop's ejection buffers. A response router input
  buffers four flits per VC (``RSP_DEPTH``, section 3.5).
* There is no switch register. Every flit is written to its VC buffer, also
  one granted on arrival, and only its head, tail and destination bypass an
  empty buffer for allocation. The crossbar reads the granted slot in the
  next cycle through a one-hot AND-OR. The slot is free from the grant on,
  but its credit reaches the sender one cycle later, so the slot cannot be
  written again before it is read.
* The output registers of the router and the link register of the stop's
  injection side are loaded in every cycle without an enable, because the
  receiver reads them only while ``valid`` is asserted.
* Crossbar paths are built only for the turns that XY routing takes (17 of
  25), with the input of each grant kept one-hot.

A request router input has 940 flip-flops and about 3,760 cells, and a
response router input 1,192 flip-flops and about 4,990 cells (section 4.3).

Requests use VC 1 only toward the system port (``jv_pkg::req_vc``), and the
system port sends requests only to banks, so some buffers of the stop could
never hold a flit. The stop does not build the system port's VC 1 injection
buffer or the ejection buffers of the bank on VC 1, of the system port on VC
0 and of the sync unit on VC 1. A flit on one of these VCs is refused by the
bound checkers (``a_vc_built`` on injection, ``a_no_drop`` on ejection).

The stop could lose more storage. The router's local output gives the
ejection side four credits per VC for all endpoints together, but every
endpoint has its own four-flit buffer. A shared buffer per VC with one
queue of slot numbers per endpoint would keep the endpoints independent at a
quarter or half of the storage. This has not been built.

3.4 Storage in Flip-Flops
-------------------------

The tags of the instruction cache (two ways of 128 sets of 19 bits, 4,864
bits) are held in one ``fakeram7_128x64`` macro behind ``jv_sram_sp``. Each 64-bit word holds the tags of both ways of one set, and
the upper 26 bits are unused. The read is issued with the next PC one cycle
ahead of F1 (architecture section 5.1). The valid and replacement bits (384
flip-flops) stay in flip-flops, because a flush clears them in one cycle.

The return queue of the VLSU (56 entries of 57 bits, 3,192 bits) is held in
one ``fakeregfile_64x64`` macro behind ``jv_rf_1r1w`` (``jv_vlsu_queue``). An entry pushed while the macro holds nothing goes
straight into a front FIFO of three entries in flip-flops and can leave in
the next cycle. Otherwise it is written
to the macro and read back into the front. A read starts when the front has
room for it counting the reads in flight but not the pop, so the read enable
and address come from flip-flops, and three front entries keep one entry per
cycle leaving.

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
stage X (512 bits) are pipeline registers, not storage. The bank builds no
request flit buffer for VC 1, because requests reach a bank on VC 0 only.
The write data queue has no second read port for issue, which reads only
the whole-word flag.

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
sends it requests on VC 1 only. That buffer could be left out in the same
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

3.5 Response Router
-------------------

The response router (``jv_router`` with ``RESPONSE`` 1) lets a head take the
lowest output VC that is free and has a credit, and its inputs hold
``RSP_DEPTH`` (4) flits per VC (architecture section 4.1). The request router
keeps its fixed VCs and three flits per VC.

3.5.1 Saturation Sweep
^^^^^^^^^^^^^^^^^^^^^^

The ``mesh_saturation`` tests run the 4x4 mesh alone. Every tile keeps 16
reads of 64 bytes outstanding to uniformly random banks, and every bank
queues 16 request headers and starts one 4-flit response at most every 4
cycles, 2 cycles after it takes the request. After 2,000 cycles of warm-up
the test counts the response flits delivered to the tiles in 16,000 cycles,
against a peak of one flit per cycle per bank. It fails if a read is not
answered exactly once, by its own bank and with its own tag, within 4,000
cycles after issue stops. No throughput floor is checked, because the
bandwidth requirement applies to the whole array (``smem_bw_uniform``).

The table below compares the shipped rule with a rule that admits a head
only with room for its whole packet. Each figure was printed by
``dv/bin/run_tests --test TEST`` with seed 209 on the commit named in the
row. Only the shipped design is in the repository. ``863329e`` has the
shipped router, and ``00d4a88`` the whole-packet rule. The depth is set by
the test (``+rsp_depth``), which selects one of three 4x4 meshes of the mesh
bench.

.. list-table:: Mesh saturation, 4x4, seed 209
   :header-rows: 1
   :widths: 26 8 14 10 12 12 18

   * - Response VC rule
     - Depth
     - Flits per cycle
     - Of peak
     - Round trip
     - Reads open per tile
     - Test, commit
   * - Any free VC, one credit (shipped)
     - 4
     - 11.028
     - 68.9%
     - 91.3
     - 15.75
     - ``mesh_saturation_4x4``, ``863329e``
   * - Any free VC, one credit (shipped)
     - 6
     - 11.395
     - 71.2%
     - 88.4
     - 15.75
     - ``mesh_saturation_4x4_depth6``, ``863329e``
   * - Any free VC, one credit (shipped)
     - 8
     - 11.636
     - 72.7%
     - 86.6
     - 15.74
     - ``mesh_saturation_4x4_depth8``, ``863329e``
   * - Any free VC, room for the packet
     - 4
     - 9.339
     - 58.4%
     - 108.3
     - 15.79
     - ``mesh_saturation_4x4``, ``00d4a88``
   * - Any free VC, room for the packet
     - 6
     - 10.489
     - 65.6%
     - 95.9
     - 15.76
     - ``mesh_saturation_4x4_depth6``, ``00d4a88``
   * - Any free VC, room for the packet
     - 8
     - 11.166
     - 69.8%
     - 90.3
     - 15.76
     - ``mesh_saturation_4x4_depth8``, ``00d4a88``

The round trip is the mean from the issue of a read to its last response
flit, in cycles. The commit ``afb88c2``, which has the shipped rule with the
earlier crossbar, gives the same figures as ``863329e`` at every depth.

Admission with room for the whole packet costs throughput at the depth the
budget allows. At 4 flits per VC a VC can take a read response only when it
is empty downstream, with all four credits back, and the mesh delivers 58.4%
of peak against 68.9% for the same depth with a single credit. It reaches
the single-credit figure only at 8 flits (69.8%). Each flit of depth adds
about 1,460 flip-flops to the response router (five inputs, two VCs, 146-bit
flits), and the router at 4 flits already holds 28,496 cells against
its budget of 30,000 with no room for a fifth flit, so the depth stays at 4 and the single-credit rule is
shipped.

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
each with a router input of about 3,760 cells in the request network and
4,990 in the response network (table in section 4.3) plus its output
register and crossbar leg. The bound router checker asserts that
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
delays inside both units instead of a port budget. The model of a unit is
written by the command below.

.. code-block:: sh

   make unit-model UNIT=jv_vlane

``syn/unit_model.sh`` synthesizes the unit and passes its netlist to
``syn/write_model.sh``. The core, the sequencer and the cross-lane unit are
synthesized alone, because their ports and parameters in the tile are those
of a unit run. The lane, the VLSU, the NI and the TCM have wider ports in the
tile than the defaults of their interfaces (a lane connects 64-bit VRF ports
against 256 bits alone, and the VLSU and the TCM a 256-bit TCM port against
64). Each of them is synthesized inside its parent (``jv_vec`` for lane 0,
``jv_tile`` for the others) with every other unit left empty. OpenSTA times
the unit netlist under the constraints of section 2 and writes its model
with ``write_timing_model``. For each input the model holds a setup and a
hold constraint to the clock, for each output a clock-to-output arc, and for
each path from an input to an output without a register a combinational
arc, all taken from the netlist at the slow corner. The arcs are taken
without any ideal latency of ``core_clk``, because the timer adds that
latency again at the clock pin of the model cell.

The tile is then synthesized with the models named:

.. code-block:: sh

   make synth TOP=jv_tile MODELS="build/models/jv_core.lib ... build/models/jv_vlane.lib"

``syn/run_flow.sh`` empties each unit that a model names, and
``syn/blackbox.tcl`` joins the copies of a unit into one box under the plain
module name, because the timer cannot bind a cell whose name holds the
brackets of a generate block. Synthesis does not read the models, and only
``syn/sta_paths.tcl`` reads them with the netlist, so that each unit instance
is timed as a cell.

Each model is checked against the netlist it was written from.
``syn/write_model.sh`` places the model cell alone in a wrapper with the
ports of the unit (``syn/model_check.py``), times the wrapper under the same
constraints, and compares the worst setup slack through every port bit with
that of the netlist (``syn/sta_port_slacks.tcl``). The script fails if a port
bit differs by more than 1 ps or is timed on one side only. It then adds
100 ps to the setup constraint of the worst input bit whose worst path ends
at a register, times that copy of the model in the same wrapper, and fails
unless the compare finds exactly that bit, 100 ps worse. The table below
gives the check of every model that the tile run of section 4.2.2 reads.

.. list-table:: Unit model checks, ``make unit-model`` on ``3456bdc`` (core, NI, TCM, VLSU) and ``86c177a``
   :header-rows: 1
   :widths: 14 11 11 14 11 25 14

   * - Unit
     - Port bits
     - Bits timed
     - Largest difference (ps)
     - Bits beyond 1 ps
     - Planted 100 ps at
     - Planted bit found
   * - ``jv_core``
     - 2,167
     - 1,785
     - 0.01
     - 0
     - ``tcm.rsp_valid``
     - Yes
   * - ``jv_ni``
     - 1,957
     - 1,858
     - 0.01
     - 0
     - ``req_out.credit[1]``
     - Yes
   * - ``jv_tcm``
     - 733
     - 723
     - 0.01
     - 0
     - ``vector.req_valid``
     - Yes
   * - ``jv_vseq``
     - 2,097
     - 1,297
     - 0.01
     - 0
     - ``arith.wb_id[0]``
     - Yes
   * - ``jv_vlsu``
     - 4,340
     - 3,244
     - 0.01
     - 0
     - ``vmem.cmd[241]``
     - Yes
   * - ``jv_vxlane``
     - 1,276
     - 1,276
     - 0.01
     - 0
     - ``vrf.rd_data[71]``
     - Yes
   * - ``jv_vlane``
     - 885
     - 657
     - 0.01
     - 0
     - ``lane_i[1]``
     - Yes

4.2.2 Level Results
^^^^^^^^^^^^^^^^^^^

The table below gives each level. The tile was run on tree ``3456bdc`` with
the models of the core, NI, TCM and VLSU of that tree and the others of
``86c177a``, and the node and array levels on ``86c177a``. Cells, flip-flops and
macros of a node or of the array exclude the empty boxes. The tile row adds
the unit rows of section 3, four lanes and the tile's own logic of 4
cells, and its slack is that of the tile netlist with every unit bound to its
model. Its time and memory are those of the tile run itself.

.. list-table:: Array levels at 400 MHz, trees ``3456bdc`` and ``86c177a``
   :header-rows: 1
   :widths: 12 9 8 6 7 9 22 27

   * - Level
     - Cells
     - Flip-flops
     - Macros
     - Slack (ps)
     - Time, memory
     - Worst endpoint (start)
     - Command
   * - ``jv_tile``, units as models
     - 840,545
     - 68,620
     - 13
     - +100
     - 14 s, 0.32 GB (tile run)
     - ``u_core`` at ``tcm.rsp_valid`` (``rst_ni``, through ``u_tcm``)
     - ``make synth TOP=jv_tile MODELS="..."``
   * - ``jv_node``, system class, tile empty
     - 119,324
     - 22,630
     - 16
     - +33
     - 2.1 min, 0.48 GB
     - ``sys_rsp_o.payload[100]`` (``sys_rsp_o.credit[0]``)
     - ``BLACKBOXES=jv_tile make synth TOP=jv_node FILELIST=syn/node_level.f PARAMS="HAS_SYS 1"``
   * - ``jv_node``, sync class, tile empty
     - 109,183
     - 20,820
     - 16
     - +235
     - 1.9 min, 0.45 GB
     - ``sync_req_o.valid`` (``sync_req_o.credit[0]``)
     - ``BLACKBOXES=jv_tile make synth TOP=jv_node FILELIST=syn/node_level.f PARAMS="HAS_SYNC 1"``
   * - ``jv_node``, plain class, tile empty
     - 119,209
     - 23,990
     - 16
     - +252
     - 2.1 min, 0.49 GB
     - ``u_rsp_router/g_input[2].g_on.u_input/route_q[2]`` (``rsp_west_i.dst[4]``)
     - ``BLACKBOXES=jv_tile make synth TOP=jv_node FILELIST=syn/node_level.f``
   * - ``jv_array``, nodes empty
     - 178,896
     - 25,731
     - 2
     - +249
     - 6.7 min, 1.12 GB
     - ``u_sys_port/u_dma_axi.m_arlen[7]`` (``u_sys_port/u_dram/tbl_rd_out_o[7]``)
     - ``BLACKBOXES=jv_node make synth TOP=jv_array FILELIST=syn/array_level.f``

``syn/run_flow.sh`` lists the ten worst endpoints of each path group of a
level with ``PATHS=10``, for example:

.. code-block:: sh

   TOP=jv_node PATHS=10 RESULTS=build/flow/jv_node/results/asap7/jv_node/jv \
     sta -exit syn/sta_paths.tcl

They are summarized in the table below.

.. list-table:: Ten worst endpoints per level, trees ``3456bdc`` (tile) and ``86c177a``
   :header-rows: 1
   :widths: 18 52 30

   * - Level
     - Endpoints
     - Slack (ps)
   * - Tile
     - The core's inputs ``tcm.rsp_valid`` and ``tcm.req_ready``, the tile outputs ``rsp_in.credit`` and ``req_out.valid``, the VLSU's ``tcm.req_ready``, the NI's ``req_out.credit`` and the cross-lane unit's ``ctrl.cmd``
     - +100 to +902
   * - System node
     - ``sys_rsp_o.payload``, bits 100 to 109
     - +33
   * - Sync node
     - ``sync_req_o.valid`` and the ``tile_ctrl`` outputs ``ack_epoch``, ``quiesced`` and ``stopped``
     - +235 to +413
   * - Plain node
     - ``route_q`` and ``count_q`` of the response router inputs
     - +252 to +283
   * - Array
     - ``u_sys_port/u_dma_axi``, ``m_arlen`` bits 1 to 7 and three bits of ``m_araddr``
     - +249 to +330

The tile meets setup with +100 ps with every unit bound to its model. Its
worst path starts at the tile input ``rst_ni`` under the 1,000 ps input
budget of a port and passes the TCM's reset arc to ``scalar.rsp_valid``
(``rst_ni && s2_valid_q`` in ``jv_tcm``). It enters the core at
``tcm.rsp_valid`` and runs through the load-store unit to ``lsu_done``, the
W-stage completion and the stall of the M and X stages into the fetch stage
and the instruction cache. The next endpoint, ``tcm.req_ready``, is reached
the same way through ``rst_ni && s_ready_q`` and has +178 ps. Every path from
a register of one unit to a register of another meets setup, the worst with
+406 ps (section 4.2.3).

The model path lists the pins of each unit that it crosses, and the
registers inside a unit are those of the unit's own worst path through these
pins (section 3). The tile run is timed with:

.. code-block:: sh

   TOP=jv_tile PATHS=10 MODELS="build/models/jv_core.lib ... build/models/jv_vlane.lib" \
     RESULTS=build/flow/jv_tile/results/asap7/jv_tile/jv sta -exit syn/sta_paths.tcl

which ``syn/run_flow.sh`` runs at the end of the tile run.

Every node class meets setup. No path from ``rst_ni`` to a macro pin is left
in any of the three classes, and every pin of the bank macros is driven by a
flip-flop, as reported by ``MACROS=1``, which times the paths into the macro
pins and the worst path from a macro output:

.. code-block:: sh

   TOP=jv_node MACROS=1 RESULTS=build/flow/jv_node/results/asap7/jv_node/jv \
     sta -exit syn/sta_paths.tcl

The worst path into a macro pin runs from ``u_bank/u_array/we_q`` to
``we_in`` (+2,168 ps in every class). To keep the farthest-bank read at
40 cycles, the read data goes from the macro output through the row select
and the response multiplexers to the stop's injection register without a
bank register. This path takes 831 ps in the system class
(+1,611 ps), and has +1,606 ps in the sync class and
+1,666 ps in the plain class. It breaks the rule of the
architecture that a macro output drives at most one multiplexer level before
a register, and is listed in section 3.1.

The array level meets setup with +249 ps. Its worst path runs inside the
system port from the DRAM table read (``u_sys_port/u_dram/tbl_rd_out_o``)
through the DMA mover to the AXI read address register
(``u_sys_port/u_dma_axi``, ``m_arlen``). The partition controller and the
sync unit meet setup at this level.

4.2.3 Paths Across Two Unit Boundaries
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Inside the tile a path between registers may cross at most one unit boundary
(Julier-VPU Architecture, section 5.7). A path that crosses two appears in a
model as a combinational arc from an input to an output, which
``syn/model_check.py arcs MODEL`` lists. The models of the core, the sequencer, the lane and the cross-lane unit have
none. The table below gives the arcs of the other models and the worst path
of the tile through each.

.. list-table:: Combinational arcs of the unit models, tile of tree ``3456bdc``
   :header-rows: 1
   :widths: 12 40 30 18

   * - Unit
     - Arc
     - Path in the tile
     - Slack (ps)
   * - ``jv_tcm``
     - ``scalar.req_addr`` (3 bits) to ``vector.req_ready``
     - Core to VLSU (``tcm.req_addr`` to ``tcm.req_ready``)
     - +406
   * - ``jv_tcm``
     - ``scalar.req_valid`` to ``vector.req_ready``
     - Core to VLSU (``tcm.req_valid`` to ``tcm.req_ready``)
     - +447
   * - ``jv_tcm``
     - ``vector.req_addr`` (3 bits) to ``vector.req_ready``
     - VLSU to VLSU (``tcm.req_addr`` to ``tcm.req_ready``)
     - +1,282
   * - ``jv_vlsu``
     - ``mem.rsp_last`` to ``mem.rsp_ready``
     - NI to NI (``vlsu.rsp_last`` to ``vlsu.rsp_ready``)
     - +1,763
   * - ``jv_tcm``
     - ``rst_ni`` to ``scalar.rsp_valid``
     - Tile input ``rst_ni`` to the core
     - +100
   * - ``jv_tcm``
     - ``rst_ni`` to ``scalar.req_ready``
     - Tile input ``rst_ni`` to the core
     - +178
   * - ``jv_tcm``
     - ``rst_ni`` to ``vector.req_ready``
     - Tile input ``rst_ni`` to the VLSU
     - +431
   * - ``jv_tcm``
     - ``rst_ni`` to ``vector.rsp_valid``
     - Tile input ``rst_ni`` to the VLSU
     - +953
   * - ``jv_ni``
     - ``rst_ni`` to ``rsp_in.credit`` (2 bits)
     - Tile input ``rst_ni`` to the tile output
     - +183
   * - ``jv_ni``
     - ``rst_ni`` to ``req_out.valid``
     - Tile input ``rst_ni`` to the tile output
     - +183

The slacks were reported on the tile netlist with the models bound, by the
command below, which names each arc with the pins it runs through:

.. code-block:: sh

   TOP=jv_tile MODELS="build/models/jv_core.lib ... build/models/jv_vlane.lib" \
     THROUGH="u_tcm/scalar.req_addr[*],u_tcm/vector.req_ready \
       u_tcm/scalar.req_valid,u_tcm/vector.req_ready \
       u_tcm/vector.req_addr[*],u_tcm/vector.req_ready \
       u_vec.u_vlsu/mem.rsp_last,u_vec.u_vlsu/mem.rsp_ready \
       u_tcm/rst_ni,u_tcm/scalar.rsp_valid u_tcm/rst_ni,u_tcm/scalar.req_ready \
       u_tcm/rst_ni,u_tcm/vector.req_ready u_tcm/rst_ni,u_tcm/vector.rsp_valid \
       u_ni/rst_ni,u_ni/rsp_in.credit[*] u_ni/rst_ni,u_ni/req_out.valid" \
     RESULTS=build/flow/jv_tile/results/asap7/jv_tile/jv sta -exit syn/sta_paths.tcl

4.3 Array Total
---------------

The table below adds the measured levels of section 4.2.2 for the 4x4 array
on tree ``3456bdc``, with the node and array levels of ``86c177a``. It is
not a single synthesis run.

.. list-table:: Array count from measured levels, tree ``3456bdc``
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Flip-flops
     - Macros
   * - Tile with its units, 16 times
     - 13,448,720
     - 1,097,920
     - 208
   * - of which vector lanes, 64
     - 5,098,432
     - 300,224
     - 0
   * - System node with its tile empty, once
     - 119,324
     - 22,630
     - 16
   * - Sync node with its tile empty, once
     - 109,183
     - 20,820
     - 16
   * - Plain node with its tile empty, 14 times
     - 1,668,926
     - 335,860
     - 224
   * - Array with its nodes empty
     - 178,896
     - 25,731
     - 2
   * - Sum
     - 15,525,049
     - 1,502,961
     - 466

The parts of one node, taken from the same runs, are listed below. Each
router count includes its input ports.

.. list-table:: Node parts by class, tree ``86c177a``
   :header-rows: 1
   :widths: 34 22 22 22

   * - Part
     - System class
     - Sync class
     - Plain class
   * - Request router
     - 13,062
     - 13,048
     - 22,235
   * - Response router
     - 16,845
     - 16,780
     - 28,458
   * - One request router input, largest
     - 3,762
     - 3,762
     - 3,763
   * - One response router input, largest
     - 4,994
     - 4,991
     - 4,991
   * - Stop (four parts)
     - 44,573
     - 34,294
     - 23,588
   * - Bank
     - 44,816
     - 45,033
     - 44,900

4.4 Layout Partition
--------------------

``make pnr`` lays out the one module named by ``TOP`` with the configuration
of section 1. A block of up to 40,000 cells is laid out whole. A larger block
is laid out as the sub-units named below, each in its own ``make pnr`` run,
for example ``make pnr TOP=jv_part_seq FILELIST=rtl/partctrl/partctrl.f``,
because the layout flow needs about 18 GB for 60,000 cells on the project
machine, whose 24 GB are shared. The flow has no step that places
the sub-unit layouts inside their parent, so the glue logic of a parent and
its top-level routing are not covered. A sub-unit laid out alone takes the
default widths of its interface ports, which for the lane, the VLSU, the NI
and the TCM are not those of the tile (section 4.2.1). The cell counts are
those of sections 3 and 4.2.

.. list-table:: Layout of each block
   :header-rows: 1
   :widths: 22 14 14 50

   * - Block
     - Cells
     - Taken
     - Sub-units
   * - ``jv_tile``
     - 840,545
     - As sub-units
     - ``jv_core`` and ``jv_vlsu`` (both split as below), ``jv_ni``, ``jv_tcm``, ``jv_vseq``, ``jv_vxlane``, and the four ``jv_vlane`` (split as below)
   * - ``jv_core``
     - 102,098
     - As sub-units
     - ``jv_core_fetch`` with the instruction cache (18,986), ``jv_core_mul`` (18,926), ``jv_core_regfile`` (14,126), ``jv_core_vrange``, ``jv_core_lsu``, ``jv_core_csr``, ``jv_core_alu``, ``jv_core_div``, ``jv_core_decode`` and the core's own logic
   * - ``jv_vlsu``
     - 281,587
     - As sub-units
     - ``jv_vlsu_issue`` without its window (56,242), ``jv_vlsu_seg_pack`` (51,629), ``jv_vlsu_ret`` without its window (40,763), ``jv_vlsu_seg_unpack`` (57,453), ``jv_vlsu_addr`` (38,853) and the VLSU's own logic (36,647)
   * - ``jv_vlane``
     - 79,663
     - As sub-units
     - ``jv_vlane_vrf`` (37,053), ``jv_vlane_mac`` (22,269), ``jv_vlane_alu``, ``jv_vlane_div``, ``jv_vlane_fxp`` and the lane's own logic
   * - ``jv_ni``, ``jv_tcm``, ``jv_vseq``, ``jv_vxlane``
     - 24,531 to 44,036
     - Whole
     -
   * - ``jv_node``, each class, tile empty
     - 109,183 to 119,324
     - As sub-units
     - ``jv_smem_bank``, two ``jv_router``, ``jv_mesh_stop``
   * - ``jv_router``
     - 22,272 to 28,496
     - Whole
     -
   * - ``jv_smem_bank``, ``jv_mesh_stop``
     - 43,322 to 45,435
     - As sub-units
     - Not yet split, and not laid out
   * - ``jv_array``, nodes empty
     - 178,896
     - As sub-units
     - ``jv_sys_port`` (split as below), ``jv_part_ctrl``, ``jv_sync``
   * - ``jv_sys_port``
     - 103,189
     - As sub-units
     - ``jv_sys_dram`` with its wait buffer, ``jv_sys_dma_regs``, the DMA mover with its buffer (``jv_sys_dma_move``), ``jv_sys_req_rx``, ``jv_sys_rsp_tx``
   * - ``jv_part_ctrl``
     - 48,242
     - As sub-units
     - ``jv_part_seq`` with ``jv_part_ack`` (24,542), ``jv_part_regs`` (16,471), ``jv_part_check`` (6,414) and the controller's own logic (815)
   * - ``jv_sync``
     - 26,966
     - Whole
     -

The 2x2 array, which ``make pnr`` takes without ``TOP``, is far above the
limit and is not a layout target on this machine.

4.5 Layout Sign-Off
-------------------

The flow reads both corners in every step, and its repair steps fix setup
and hold against both. Its own reports (``report_worst_slack`` and the
metrics of each stage) give only the worst slack over the two corners
together. ``syn/pnr_signoff.tcl`` therefore runs at the end of the flow's
final report step (``POST_FINAL_REPORT_TCL``), with the parasitics extracted
from the routed layout, and writes ``6_jv_signoff.rpt`` in the reports
folder of the block. The report holds the values below.

.. list-table:: Sign-off report
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Meaning
   * - ``nets_connected``, ``nets_unrouted``
     - Signal and clock nets with two or more pins, and those among them
       without a routed wire (the first 20 are named)
   * - ``cells_logic``, ``cells_macro``, ``cells_physical``
     - Standard cells with a logic function, macros, and tap and filler
       cells
   * - ``setup_ws_WC``, ``hold_ws_WC``, ``setup_ws_BC``, ``hold_ws_BC``
     - Worst setup and hold slack in ps at each corner
   * - ``setup_tns_WC`` and the like
     - Total negative slack in ps at each corner
   * - ``inputs_checked``, ``outputs_checked``
     - Inputs other than the clock, and outputs, whose constraints are
       checked
   * - ``outputs_constant``
     - Outputs whose logic value is a constant (the first 20 are named),
       which have no path to check
   * - ``inputs_no_min_WC``, ``inputs_no_max_WC`` and the like
     - Inputs without an arrival from a minimum or a maximum input delay at
       the corner
   * - ``outputs_no_min_WC``, ``outputs_no_max_WC`` and the like
     - Outputs, other than constant ones, without a hold or a setup check
       against an output delay at the corner (the first ten of each count
       are named)

The port entries are found by the timing tool on the routed layout, not read
from the constraint file. An input counts when one of its arrivals at the
corner comes from an input delay of that kind, and an output when a check of
that kind ends at it against an output delay, so every output that is not a
constant must have a hold check at both corners. The entries show that a
check exists, not its value, so a minimum output delay of the wrong sign
would still count as a hold check. The values of section 2 were read from the
expanded reports of one input and one output of each laid-out block
(section 4.6).

``syn/pnr_report.py`` prints one row per block from this report, from the
router DRC count of the detailed route (``detailedroute__route__drc_errors``
in ``5_2_route.json``), from the area and utilization of the final report
(``6_report.json``), and from the elapsed time and peak memory that every
step log ends with. The time is the sum of the steps and the memory the
largest peak of any step. The port gaps are the sum of the eight port counts.
The commit is the one that ``syn/run_flow.sh`` wrote into ``commit.txt`` when
the layout started, marked ``+`` when ``rtl`` or ``syn`` had local changes.
The script fails when a report, a metric, a report entry or a step log is
missing, when a line does not parse, when no input or no output was checked,
or when any block has an unrouted net, a DRC violation, a negative slack or a
port gap. ``make pnr`` prints the row of its block at the end, and
``make pnr-report PNR_TOPS="..."`` prints the rows of several blocks under
the same ``BUILD``. ``syn/run_flow.sh report BUILD/flow TOP`` repeats the
final report step of a finished layout with the present flow files, which
adds the sign-off report to a layout that was made without it.

4.6 Layout Results
------------------

Two blocks are laid out with the constraints of section 2, each in its own
build folder beside the other on the shared machine. The table below gives
one row per block, as ``make pnr`` printed it at the end of the layout and
as ``make pnr-report`` prints it from the same folder. Setup and hold are
the worst slack in ps at each corner, and port gaps are the ports without a
required delay or check (section 4.5). Time is the sum of the flow steps and
memory the largest peak of any step, both from the step logs.

.. list-table:: Layouts at 400 MHz
   :header-rows: 1
   :widths: 10 8 17 7 8 6 7 7 7 7 6 9 8 6

   * - Block
     - Commit
     - Made by
     - Cells
     - Nets, unrouted
     - Router DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Port gaps
     - Area, utilization
     - Time, memory
     - Result
   * - ``jv_part_check``
     - ``561711e``
     - ``NUM_CORES=2 make pnr TOP=jv_part_check
       FILELIST=rtl/partctrl/partctrl.f``
     - 7,039
     - 8,079, 0
     - 0
     - +317.0
     - +65.7
     - +934.2
     - +10.1
     - 0
     - 759 um2, 44.4%
     - 16 min, 3.2 GB
     - Pass
   * - ``jv_sync``
     - ``75fa3ae``
     - ``NUM_CORES=3 make pnr TOP=jv_sync FILELIST=rtl/sync/sync.f
       BUILD=build_sync``
     - 26,364 and one macro
     - 26,563, 0
     - 0
     - +176.0
     - +20.6
     - +361.8
     - -2.0
     - 0
     - 6,294 um2, 40.7%
     - 65 min, 10.4 GB
     - Fails hold at BC

The sync unit was laid out on ``75fa3ae``. Its files under ``rtl`` and
``syn`` differ from those of ``561711e`` only in ``syn/pnr_signoff.tcl`` and
``syn/pnr_report.py``, and the sign-off report of its final step was written
by those of ``561711e``.

The validator of the partition controller meets every check. Its 7,039
cells are the 6,275 of synthesis less 458 buffers that the floorplan step
removed, plus 1,050 input and 130 output buffers, 12 buffers of the
placement repair, 18 clock buffers, 11 dummy clock loads and one hold
buffer. Its worst setup path runs at both corners from
``shadow_part_i[346]`` through the validation logic into ``local_err_q``.
Its worst hold path at WC runs from ``rst_ni`` into ``bank_set_o[9]`` and at
BC from the flip-flop of ``ok_o`` to the output ``ok_o``, where the
clock-to-output delay and the output buffer give 60 ps against the 50 ps
required. The other sub-units of the partition controller (``jv_part_seq``
and ``jv_part_regs``) were not laid out, so the controller as a whole has no
layout result.

The sync unit routes every net with no DRC violation, meets setup at both
corners and hold at WC, and misses hold at BC by 2.0 ps, with 15 endpoints
below zero and a total of -6.2 ps. Every one of them is a path between
registers inside the unit. The worst runs from ``u_exec/entry_o[1152]``
into the write data pin ``wd_in[47]`` of the ``fakeram7_256x256`` macro in
``u_exec/u_ram``, whose hold time is 50 ps. The others end at two more
write data pins of that macro (-0.8 and -0.6 ps), at ``epoch_d1_q`` and
``epoch_d2_q`` of ``u_exec`` (from -0.6 ps), at ``irq_ext_o[4]`` (-0.5 ps)
and at six bits of ``gen_q`` of ``u_exec/u_barrier`` (from -0.1 ps). The
flow repairs hold after clock tree synthesis (166 buffers) and after global
routing (2 buffers), and not after detailed routing, whose parasitics leave
these paths short. The 168 hold buffers compare with 26,967 cells of
synthesis. Its worst setup path at WC ends at the write data pin
``wd_in[56]`` of the same macro, and at BC runs from ``rst_ni`` to the
output ``req_in.credit[1]``. Its 13 constant outputs (``rsp_out.head``,
``rsp_out.tail``, two bits of ``rsp_out.dst`` and nine bits of
``rsp_out.payload``) have no path and are named in its sign-off report.

Both blocks have every input and every other output constrained and checked
at both corners. The expanded reports (``report_checks -format
full_clock_expanded``) of ``start_i`` and ``done_o`` of ``jv_part_check``
after clock tree synthesis and after routing, and of ``ctrl.epoch[0]`` and
``ctrl.ack_epoch[0]`` of ``jv_sync`` after clock tree synthesis, show the
port delays counted from the reference at each corner, the hold check of the
output 50 ps after the reference, and the 50 ps of uncertainty once in each
hold check. The clock tree reaches the flip-flops in the times below, from
the routed layouts.

.. list-table:: Clock tree delay to the flip-flops
   :header-rows: 1
   :widths: 25 25 25 25

   * - Block
     - Port reference
     - WC (ps)
     - BC (ps)
   * - ``jv_part_check``
     - ``bank_set_o[0]`` flip-flop
     - 125 to 129
     - 64 to 67
   * - ``jv_sync``
     - ``irq_ext_o[0]`` flip-flop
     - 229 to 251
     - 135 to 151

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

The table below gives the result for each netlist, each run with the command
above and its own ``TOP`` and ``NETLIST``. The TCM, the NI and the system port
were checked on netlists of tree ``62dec81``, and the other rows on netlists
of tree ``db39871``. None of these netlists was synthesized again for the
trees of section 3. The unreset flip-flops
that are still unknown after the idle cycles are shown for reference and do
not fail the check.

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
   * - ``jv_tcm``, in the tile
     - 1,321
     - 22
     - 1,299 of 1,299
     - 0
     - 0
     - 4
     - Pass
   * - ``jv_ni``, in the tile
     - 7,738
     - 759
     - 6,969 of 6,979
     - 0
     - 0
     - 8
     - Pass
   * - ``jv_sys_port``
     - 15,795
     - 2,381
     - 13,355 of 13,414
     - 0
     - 0
     - 17
     - Pass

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

The table below gives the check on netlists of tree ``c9677f9``. Each netlist
was written by ``NETLIST_ONLY=1 NUM_CORES=2 make synth`` with the ``TOP`` and
``FILELIST`` of section 3. The lane is lane 0 of ``jv_vec`` with the other
units left empty, as ``make unit-model UNIT=jv_vlane`` synthesizes it, and is
checked with ``TOP='jv_vlane$$jv_vec.g_lane[0].u_lane'``. ``syn/gls.sh``
renames that module to ``jv_vlane`` before it writes the testbench.

.. list-table:: Gate-level reset check on tree c9677f9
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
   * - ``jv_core``
     - 7,323
     - 3,439
     - 2,602 of 3,884
     - 0
     - 0
     - 6
     - Fail, section 5.7
   * - ``jv_vseq``
     - 3,810
     - 564
     - 3,028 of 3,246
     - 0
     - 0
     - 2
     - Pass
   * - ``jv_vlane``, lane 0 in ``jv_vec``
     - 4,691
     - 104
     - 4,586 of 4,587
     - 94
     - 0
     - 1
     - Fail, section 5.7
   * - ``jv_vxlane``
     - 1,810
     - 292
     - 1,482 of 1,518
     - 0
     - 0
     - 0
     - Fail, section 5.7
   * - ``jv_smem_bank``
     - 7,042
     - 305
     - 5,712 of 6,737
     - 0
     - 0
     - 2
     - Pass
   * - ``jv_sync``
     - 3,094
     - 1,311
     - 1,779 of 1,783
     - 0
     - 0
     - 4
     - Pass
   * - ``jv_part_ctrl``
     - 6,840
     - 6,804
     - 0 of 36
     - 0
     - 0
     - 3
     - Pass
   * - ``jv_sys_port``, on ``a576d3e``
     - 15,795
     - 2,381
     - 13,355 of 13,414
     - 0
     - 0
     - 17
     - Pass

The system port netlist is the one of section 3, from tree ``a576d3e``, whose
RTL is that of ``c9677f9``.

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

The NI passes on tree ``62dec81``, where the choice of the response FIFO is
gated by the reset, so that the FIFO pops are known low in reset. The rest of
this section describes the failure on tree ``db39871``.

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

The system port passes on tree ``62dec81``, where the DMA register answer is
loaded only with a request. The rest of this section describes the failure on
tree ``db39871``.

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

The RTL now loads both fields only while a request is valid and holds them
otherwise (``jv_sys_dma_regs.sv``, lines 193 to 196 of tree ``62dec81``).

5.7 Core, Lane and Cross-Lane Unit
----------------------------------

The core fails on one port only. ``dmem.rsp_ready`` is high in both reset
cycles, because ``jv_core_lsu.sv`` ties it to 1 (line 347) instead of taking
it from a flip-flop. Every reset flip-flop of the core is known at the end of
reset and while idle. This is RTL behaviour, not pessimism. Whether a
response can be offered to the core while it is in reset was not examined.

The lane fails on three counts. 77 flip-flops whose names carry an
active-low reset type have a next state that changes in reset:
``u_mac.product_q`` (64 bits), ``u_fxp.increment_q`` (6), ``s2_q`` (5) and
``u_fxp.sat_q`` (2). 94 reset flip-flops are unknown at the end of reset,
which are bits of the same registers and 10 bits of ``s4_fill_q``. Finally,
``arith.ready`` is high in both reset cycles.

None of these registers has a reset in the RTL (``jv_vlane_mac.sv`` line 227,
``jv_vlane.sv`` lines 469 to 482 and 577, ``jv_vlane_fxp.sv`` lines 193 and
194). Yosys gives a register the type of a synchronous reset whenever a data
condition forces its next value to a constant, for example ``div_done`` for
``s4_fill_q``, and the check reads every active-low type as coming from
``rst_ni``. The input cone of the D pin of each of the 77 flip-flops and of
the ``s4_fill_q`` bits was traced in ``flat.v`` through combinational cells,
stopping at flip-flop outputs and ports, and none reaches ``rst_ni``. The
same trace from ``hold_q`` does reach it. These failures are therefore a
misreading of the netlist by the check. They are neither unreset control
flip-flops nor Icarus pessimism. The trace was run by hand outside the
repository and is not part of ``make gls``, and the check was not changed.

``arith.ready`` is ``!hold_q`` (``jv_vlane.sv`` line 39), and ``hold_q`` is
reset to 0, so the lane offers ready in reset. This is RTL behaviour. Whether
the sequencer can present an operation to a lane in reset was not examined.

The cross-lane unit fails on the 32 bits of ``u_reduce.in_active_q``, whose
type is an active-low reset and whose next state changes in reset. The
register has no reset in the RTL (``jv_vxlane_reduce.sv`` lines 239 to 241)
and is forced to 0 by the element count (``in_body``). The same trace shows
that ``rst_ni`` is not in the input cone of any of the 32 bits, so this is
the same misreading by the check. No port of the cross-lane unit was checked,
because none of its names (``ctrl.cmd_ready``, ``ctrl.done_valid``,
``ctrl.xres_valid`` and the write enables) matches the handshake pattern of
``syn/gls_bench.py``. This is a gap in the check.

5.8 Netlist in the Array
------------------------

``make gls-array`` runs one test of the 2x2 array bench (``top2x2`` in
``dv/tests.list``, with its seed and plusargs) with one unit replaced by its
synthesized netlist, outside CI:

.. code-block:: sh

   make gls-array UNIT=jv_sync TEST=sync_random

The 2x2 array top is synthesized from ``syn/array_level.f`` with the
parameters of the 2x2 array, with ``jv_node`` and ``jv_sys_port`` left empty
and ``jv_part_ctrl`` kept as one module, so that the sync unit and the
partition controller take the interface widths and parameters that they have
in the array. A unit synthesized alone takes the default width of its
interface ports, which differs in the array (the response payload of the sync
unit has 137 bits in the array and 144 alone). ``syn/gls_array.sh`` takes the
unit's module out of that netlist with Yosys under the name ``UNIT_gate``,
writes a wrapper with the RTL module's own header that connects every
netlist port to its interface signal and stops elaboration if the array
parameters differ, and builds the bench with Verilator without the unit's RTL
file, without the checkers bound into the unit (they read its internal
signals) and without coverage. The combinational cells are the RVT models of
the platform (``verilog/stdcell``), the flip-flop and the fakeram macros come
from ``syn/gls_macros.v``, and the build uses ``--timescale-override
1ps/1ps`` because the cell models carry a timescale of 1 ns and the benches
none. The test passes on the same terms as in ``make test``: exit status 0,
``TEST PASSED`` and every trace comparison it asks for.

The table below gives each run on tree ``2642816``, whose RTL is that of
``c9677f9``. The cells are those of the unit's module in the array netlist,
and the time and memory those of the whole command, including the test
programs and the Verilator build, from ``/usr/bin/time -v``. No other
netlist was run in the array, and each unit ran only the one test named.

.. list-table:: Netlists in the 2x2 array
   :header-rows: 1
   :widths: 22 14 24 14 26

   * - Unit
     - Cells in the array
     - Test
     - Result
     - Time, memory
   * - ``jv_sync``
     - 10,442
     - ``sync_random``
     - Pass
     - 17 min, 0.65 GB
   * - ``jv_part_ctrl``
     - 17,623
     - ``partctrl_gated_move``
     - Pass
     - 20 min, 0.70 GB

6 Not Run
=========

The following has not been run, so no figure is given for it:

* A flat synthesis of the tile with its lanes. A run with only the lanes as
  model cells was started on ``0f72a4a`` and stopped after 43 minutes, in
  which it had used 8 minutes of processor time on the shared machine and
  was still in coarse synthesis. The tile is measured through the models of
  its units (section 4.2.1).
* Place and route of every block other than those of section 4.6. The
  partition controller's sub-units, the cross-lane unit, the lane's
  sub-units and the mesh stop were next in line and were not started,
  because only one layout runs at a time on the shared machine.
* Hold at the fast corner, except for the layouts of section 4.6. The
  post-synthesis report has no clock tree, so its minimum-delay figure is not
  a hold check and is not given. The unit models contain hold constraints,
  but the tile was not timed for hold.
* Synthesis of the whole 4x4 array in one run, and of the 2x2 array. The
  array is measured only as the sum of its levels (section 4.3).
* Timing across the boundaries of the node and array levels, from a tile
  into its node and from a node into the array top or a neighbouring node.
  Inside the tile every path between units is timed through the models.
* A separate run of ``jv_vec``. Its cells are the sum of the sequencer, the
  lanes, the cross-lane unit and the VLSU in the tile.
* A comparison of the netlists of the core, the sequencer and the
  cross-lane unit alone with those of their instances in the tile. Their
  models come from unit runs, which stand for the instances because the
  elaborated port lists are equal and the tile sets no parameter of these
  units.
* The gate-level reset check (section 5) on the VLSU and the levels, and on
  the netlists of tree ``c9677f9`` of the router, the stop, the TCM and the
  NI.

