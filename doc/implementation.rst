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
     - ``fakeram7_256x256``, ``fakeram7_64x256``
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
to ``fakeram7_256x256`` and a 64 by 256 array to ``fakeram7_64x256``, and
keeps smaller arrays in flip-flops. ``jv_clock_gate`` maps to
``ICGx1_ASAP7_75t_R``. The ASAP7 macros and the clock gate cell are read from
their Liberty views as black boxes.

1.2 Running a block
-------------------

A block is synthesized or laid out with the command below. The build folder
holds one subfolder per top module. Without a top module, ``synth`` takes the
4x4 array and ``pnr`` the 2x2 array.

.. code-block:: sh

   syn/run_flow.sh synth|pnr BUILD_DIR [TOP FILELIST [PARAMS]]

``PARAMS`` is a Tcl dictionary of top-level parameters (for example
``X 1 Y 1``). ``-G`` options in a file list are passed the same way.
``NUM_CORES`` sets the threads of one run and defaults to 2. The environment
variable ``BLACKBOXES`` names modules that are kept as empty boxes, which is
how the levels of the array in section 4 are built. slang rejects a black box
with interface ports, so ``syn/blackbox.tcl`` empties the elaborated module
instead and gives it a gate cost of zero for the flow's ``keep_hierarchy``.
Every instance of a named module is emptied, whatever its parameters.

The ``synth`` step runs the flow's ``synth`` and ``synth-report`` targets. The cell counts
are read from ``synth_stat.txt`` and the timing from
``1_Post_synthesis.rpt``, both in ``reports/asap7/TOP/jv``.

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

2.1 Timing Exception
--------------------

The constraint file contains one timing exception. It applies only where the
ports below exist, which is at ``jv_mesh_stop``.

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

3 Synthesis Results
===================

The table below gives the result of the ``synth`` step of each unit. Cells
are ASAP7 standard cells of the whole hierarchy after synthesis, macros
excluded, and flip-flops are counted among them. The slack is the worst setup
slack at the slow corner (WC, 0.63 V, 100 C) at 400 MHz, taken from the flow's
post-synthesis report. It is measured before placement, with an ideal clock
and without wire load, so it is optimistic for long nets.

.. list-table:: Unit synthesis at 400 MHz
   :header-rows: 1
   :widths: 12 9 9 8 9 9 22 22

   * - Unit
     - Cells
     - Budget
     - Flip-flops
     - Macros
     - Slack (ps)
     - Worst endpoint (start)
     - Command
   * - ``jv_core``
     - 101,998
     - 60,000
     - 12,042
     - 2
     - +107
     - Instruction cache ``valid_q[0][121]`` (``dmem.rsp_valid``)
     - ``syn/run_flow.sh synth build/flow jv_core rtl/core/core.f``
   * - ``jv_ni``
     - 38,861
     - 30,000
     - 6,966
     - 1
     - +101
     - ``vlsu.req_ready`` (``icache.req_valid``)
     - ``syn/run_flow.sh synth build/flow jv_ni rtl/ni/ni.f``
   * - ``jv_tcm``
     - 19,539
     - see ``jv_vlsu``
     - 888
     - 8
     - +205
     - ``scalar.req_ready`` (``scalar.req_addr[7]``)
     - ``syn/run_flow.sh synth build/flow jv_tcm rtl/vlsu/vlsu.f``
   * - ``jv_vseq``
     - 57,762
     - 30,000
     - 3,792
     - 0
     - -148
     - ``disp.ready`` (``u_queue/stage_instr_q[14]``)
     - ``syn/run_flow.sh synth build/flow jv_vseq rtl/vseq/vseq.f``
   * - ``jv_vlane``
     - not finished
     - 40,000
     - 
     - 
     - 
     - Stopped at 8.7 GiB, see below
     - ``syn/run_flow.sh synth build/flow jv_vlane rtl/vlane/vlane.f``
   * - ``jv_vxlane``
     - 30,323
     - 30,000
     - 3,683
     - 0
     - +342
     - ``vrf.wr_data[100]`` (``idx_q[3]``)
     - ``syn/run_flow.sh synth build/flow jv_vxlane rtl/vlane/vlane.f``
   * - ``jv_vlsu``
     - 72,963
     - 40,000 with ``jv_tcm``
     - 8,281
     - 0
     - -623
     - ``vrf_ix.rd_en`` (``pmp_addr_i[162]``)
     - ``syn/run_flow.sh synth build/flow jv_vlsu rtl/jv_array_4x4.f``
   * - ``jv_router``, ``X 1 Y 1``
     - 43,949
     - 20,000
     - 7,870
     - 0
     - +220
     - VC 0 buffer of input 4 (``north_i.head``)
     - ``syn/run_flow.sh synth build/flow jv_router rtl/router/router.f "X 1 Y 1"``
   * - ``jv_mesh_stop``, ``NODE 0 HAS_SYS 1``
     - 56,411
     - none
     - 10,049
     - 0
     - +74
     - ``sys_req_o.dst[0]`` (``sys_req_o.credit[1]``)
     - ``syn/run_flow.sh synth build/flow jv_mesh_stop rtl/router/router.f "NODE 0 HAS_SYS 1"``
   * - ``jv_smem_bank``
     - 58,941
     - 20,000
     - 7,615
     - 16
     - +156
     - Macro ``u_array/g_depth[0].g_col[0]`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/flow jv_smem_bank rtl/smem/smem.f``
   * - ``jv_part_ctrl``
     - 52,618
     - 20,000
     - 7,816
     - 0
     - +849
     - ``u_regs/shadow_part_o[564]`` (``reg_bus.req_addr[2]``)
     - ``syn/run_flow.sh synth build/flow jv_part_ctrl rtl/partctrl/partctrl.f``
   * - ``jv_sync``
     - 30,651
     - 20,000
     - 3,606
     - 1
     - +647
     - ``u_exec/u_barrier/arrived_q[212]`` (``u_exec/epoch_d2_q[7]``)
     - ``syn/run_flow.sh synth build/flow jv_sync rtl/sync/sync.f``
   * - ``jv_sys_port``
     - 86,199
     - 40,000
     - 13,018
     - 0
     - +65
     - ``m_axi_wdata[27]`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/flow jv_sys_port rtl/sysport/sysport.f``

The rows of the sequencer, lane, VLSU, mesh stop, partition controller, sync
unit and system port were run on one copy of ``rtl/`` taken before the last
RTL changes of the vector unit, partition controller and DMA engine, so a
later run can differ. The other rows are from earlier runs and were not
repeated.

The VLSU budget covers the VLSU together with the TCM control. ``jv_tcm`` is
a separate instance in the tile and is not part of ``jv_vlsu``, so the two
rows are added and give 92,502 cells against 40,000. The VLSU was run with
the full array file list because ``rtl/vlsu/vlsu.f`` does not contain
``jv_pmp_check``, which the issue stage instantiates.

The system port now contains the DMA engine. Of its 86,199 cells the mover
(``jv_sys_dma_move``) takes 38,844 and the DMA registers
(``jv_sys_dma_regs``) 9,179. The earlier run of the port gave 38,612 cells.
The partition controller has grown from 15,046 cells in its earlier run to
52,618.

The mesh stop row is taken with the timing exception of section 2.1. The
same netlist without it misses setup by 91 ps, as described in section 3.2.
Its worst path is now a through path from a credit of the system port to the
flit it releases, which meets its 450 ps.

The lane synthesis did not finish. Yosys grew to a resident set of 8.7 GiB
(9,167,032 KiB) within 7 minutes and was stopped during the technology
mapping of the fine stage (``techmap``, step 7.4 of ``1_2_yosys.log``),
because the limit for one run on the shared machine is about 8 GB. No
netlist or timing exists for ``jv_vlane``. The module that causes the growth
was not isolated. A run with ``BLACKBOXES=jv_vlane_fxp`` is the next step to
find it.

The cross-lane unit was synthesized twice. The first netlist had 39,376 cells
and missed setup by 321 ps on a path from the mask input through the output
flush to the VRF write port. Latching the mask with the command and reading
gather indices from the VRF one cycle ahead of each element, instead of
holding the whole index group in flip-flops, gave the figure above. Both runs
read only the two cross-lane files of ``rtl/vlane/vlane.f``.

No budget is given for the mesh stop.

3.1 Known Failures
------------------

The failures below are open. A budget miss counts every cell above the
budget, and a setup failure is any negative slack.

.. list-table:: Open synthesis failures
   :header-rows: 1
   :widths: 26 22 26 26

   * - Unit
     - Check
     - Result
     - Target
   * - ``jv_core``
     - Cells
     - 101,998
     - 60,000
   * - ``jv_vseq``
     - Cells
     - 57,762
     - 30,000
   * - ``jv_vseq``
     - Setup slack at WC
     - -148 ps
     - 0 ps or more
   * - ``jv_vlane``
     - Synthesis
     - Not finished, 8.7 GiB
     - A netlist within about 8 GB
   * - ``jv_vxlane``
     - Cells
     - 30,323
     - 30,000
   * - ``jv_vlsu`` with ``jv_tcm``
     - Cells
     - 92,502
     - 40,000
   * - ``jv_vlsu``
     - Setup slack at WC
     - -623 ps
     - 0 ps or more
   * - ``jv_ni``
     - Cells
     - 38,861
     - 30,000
   * - ``jv_router``
     - Cells
     - 43,949
     - 20,000
   * - ``jv_smem_bank``
     - Cells
     - 58,941
     - 20,000
   * - ``jv_part_ctrl``
     - Cells
     - 52,618
     - 20,000
   * - ``jv_sync``
     - Cells
     - 30,651
     - 20,000
   * - ``jv_sys_port``
     - Cells
     - 86,199
     - 40,000

The endpoints below were listed by ``syn/sta_paths.tcl``, which reads the
netlist of a run at the slow corner:

.. code-block:: sh

   TOP=jv_vseq RESULTS=build/flow/jv_vseq/results/asap7/jv_vseq/jv \
     sta -exit syn/sta_paths.tcl

Every failing endpoint of ``jv_vseq`` is an output reached from a register
through the decoder or the scoreboard: ``disp.ready`` and ``disp.mem_done``
from ``u_queue/stage_instr_q`` through ``u_queue/u_decode`` (-148 ps and
-94 ps), ``vxl.cmd`` from ``u_sb/instr_q`` (-121 ps) and ``vmem.lw_gnt`` from
the input ``vmem.lw_id`` (-4 ps). Register-to-register paths meet timing.

The worst path of ``jv_vlsu`` runs from ``pmp_addr_i`` through the PMP check
(``u_issue/u_pmp``), the issue stage and the address stage to
``vrf_ix.rd_en`` and takes 1,073 ps against 450 ps. The PMP check has no
stage of its own on this path, and ``vmem.ix_req`` fails by 597 ps in the same
way. Store data (``vrf_st.rd_data``) reaches ``tcm.req_valid`` (-218 ps),
``mem.req_valid`` (-205 ps) and ``tcm.req_wdata`` (-139 ps) without a
register. ``tcm.req_wmask``, ``vrf_ix.rd_reg`` and ``vmem.ix_reg`` fail by
less than 70 ps.

3.2 Mesh Stop Ejection Path
---------------------------

Under the port budgets of every other block, ``jv_mesh_stop`` misses setup by
91 ps. Every failing endpoint is an output of the stop to an endpoint
(``bank_req_o``, ``sys_req_o``, ``tile_rsp_o``, ``sys_rsp_o``) reached without
a register from the destination field of an ejection link
(``req_eject_i.dst``, ``rsp_eject_i.dst``). The path runs through the bypass
of an empty ejection buffer, the credit check and the VC arbiter and takes
541 ps against the 450 ps of a through path. The ejection links come from the
router's output flip-flops inside the same node, so the input budget of
1,000 ps did not describe them. With the exception of section 2.1 the same
path has +659 ps. Both figures come from the netlist of the row above:

.. code-block:: sh

   TOP=jv_mesh_stop FROM='req_eject_i.* rsp_eject_i.*' \
     RESULTS=build/flow/jv_mesh_stop/results/asap7/jv_mesh_stop/jv \
     sta -exit syn/sta_paths.tcl

4 Array
=======

4.1 Levels
----------

The tile is the same module at every position and learns its node number
from the ``node_i`` strap. The node is not. Its parameters ``X``, ``Y``,
``HAS_SYS`` and ``HAS_SYNC`` set the router ports and the stop endpoints, so
the 16 nodes are 16 different netlists. slang also gives every instance its
own elaborated module (for example ``jv_tile$jv_node.u_tile``), so a run of
``jv_array`` would elaborate and map the tile 16 times.

The array is therefore synthesized in levels, each with the level below it
left as an empty box: the tile with its lanes empty, the node with its tile
empty, and the array with its nodes empty. The flow's database step
(``1_synth.odb``) stops on an empty box because the box has no LEF view, so
the ``synth_stat.txt`` of a level is complete but its timing is taken with
``syn/sta_paths.tcl`` on ``1_2_yosys.v`` instead of the flow's report. Paths
into and out of an empty box are not timed at that level. They are timed
only inside the units, against the port budgets.

The table below gives each level. Cells, flip-flops and macros exclude the
empty boxes.

.. list-table:: Array levels at 400 MHz
   :header-rows: 1
   :widths: 16 10 9 8 9 24 24

   * - Level
     - Cells
     - Flip-flops
     - Macros
     - Slack (ps)
     - Worst endpoint (start)
     - Command
   * - ``jv_tile``, lanes empty
     - 344,188
     - 36,186
     - 11
     - -1,159
     - ``u_core/u_fetch/u_icache/valid_q[0][27]`` (``u_vec.u_vseq/u_sb/instr_q[0][1325]``)
     - ``BLACKBOXES=jv_vlane syn/run_flow.sh synth build/flow jv_tile rtl/jv_array_4x4.f``
   * - ``jv_node``, ``X 0 Y 0 HAS_SYS 1``, tile empty
     - 161,955
     - 26,856
     - 16
     - -172
     - Macro ``u_bank/u_array/g_depth[0].g_col[0]`` ``we_in`` (``rst_ni``)
     - ``BLACKBOXES=jv_tile syn/run_flow.sh synth build/flow jv_node rtl/jv_array_4x4.f "X 0 Y 0 HAS_SYS 1"``
   * - ``jv_array``, nodes empty
     - not finished
     -
     -
     -
     - Stopped during elaboration, see below
     - ``BLACKBOXES=jv_node syn/run_flow.sh synth build/flow jv_array rtl/jv_array_4x4.f``

The paths of a level are listed as in section 3.1, for example:

.. code-block:: sh

   TOP=jv_node RESULTS=build/flow/jv_node/results/asap7/jv_node/jv \
     sta -exit syn/sta_paths.tcl

In the tile the core has 117,061 cells, the NI 39,972, the TCM 23,936 and
the vector unit (``jv_vec``) 163,205 with its lanes empty. Of the vector unit
the sequencer takes 59,389, the VLSU 73,069 and the cross-lane unit 30,747.
These counts differ from the unit rows because the RTL of the tile run is
newer than that of some rows and because the tile is mapped as one design.

The tile misses setup by 1,159 ps on a path that no unit run can see. It
starts at the sequencer scoreboard (``u_vec.u_vseq/u_sb/instr_q``) and passes
without a register through the sequencer memory stage, the VLSU issue stage,
the NI request path, the VLSU issue stage again, the TCM, the core LSU and
the fetch stage to the instruction cache ``valid_q``, which it reaches at
3,602 ps against 2,450 ps. The path crosses five units in one cycle. The
other failing endpoints include further flags of the instruction cache and
``u_core/d_pc_q`` (-971 ps). The total negative slack is -4,529,576 ps.

Every failing path of node 0 starts at ``rst_ni``. The reset reaches the
write and chip enables of the 16 bank macros (-172 ps and -107 ps) and the
reservation flags ``u_bank/u_resv/valid_q`` (-58 ps) without a register,
through ``req_in.valid && rst_ni`` at the bank input. Before placement the
reset net of the node is one unbuffered net with the input budget of a port,
so these figures are pessimistic, but the bank still uses the reset in its
request path. The worst path from a register is +695 ps, from the router
output ``u_req_router/local_o.dst`` to a bank macro, which covers the
ejection path of section 3.2 inside the node. The worst path from another
input is +66 ps (``sys_rsp_o.dst[0]``).

4.2 Full Array
--------------

A run of the whole array with ``make synth`` (``syn/run_flow.sh synth`` without
a top module) on the same copy of the RTL stops after 10 seconds in
elaboration (``1_1_yosys_canonicalize``), at 371 MiB. slang reports
``interface port on kept module boundary must be a modport`` for the
``tile_ctrl`` port of ``jv_node`` and for its connection in ``jv_array``,
because hierarchical synthesis keeps the node as a module and the port has
no modport. The ``node`` modport of ``jv_tile_ctrl_if`` now lists every
signal of the node side and ``jv_node`` declares
``jv_tile_ctrl_if.node tile_ctrl``. The levels above were run with that
change, and the full run has not been repeated since.

The array level with empty nodes did not finish either. Elaborating the 16
nodes and tiles before they are emptied took more than 29 minutes and
3.7 GiB, and the run was stopped still inside elaboration to leave time for
the tile. A full array in one run on that copy would elaborate the same
design and then map 16 tiles and 16 nodes, so it was not attempted. The next
attempt at the array level passes the node as a stub with split ports instead of
elaborating it, so that only the system port, the partition controller and
the sync unit are mapped.

4.3 Array Total
---------------

No measured total exists for the array. The table below adds the measured
levels and units. It is not a synthesis result. It is low because the 64
lanes are missing, and it is approximate because only node 0 was measured.
The other nodes differ in their router ports and stop endpoints.

.. list-table:: Array count from measured parts
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Flip-flops
     - Macros
   * - Tile with its lanes empty, 16 times
     - 5,507,008
     - 578,976
     - 176
   * - Vector lanes, 64
     - not measured
     - not measured
     - not measured
   * - Node 0 with its tile empty, 16 times
     - 2,591,280
     - 429,696
     - 256
   * - ``jv_sys_port``
     - 86,199
     - 13,018
     - 0
   * - ``jv_part_ctrl``
     - 52,618
     - 7,816
     - 0
   * - ``jv_sync``
     - 30,651
     - 3,606
     - 1
   * - Sum
     - 8,267,756
     - 1,033,112
     - 433

The reset synchronizer and the tie-offs of the array top are not counted.

5 Not Run
=========

The following has not been run, so no figure is given for it:

* Place and route of every unit (``pnr``). A layout of ``jv_tcm`` completed
  floorplan, macro placement, tap cells and the power grid and was stopped
  during global placement, so no layout result exists.
* Hold at the fast corner. The post-synthesis report has no clock tree, so
  its minimum-delay figure is not a hold check and is not given.
* Synthesis of the full 4x4 array and of the array level with empty nodes,
  which did not finish (section 4.2), and of the 2x2 array.
* Synthesis of the nodes other than node 0.
* A separate run of ``jv_vec``. Its cells are read from the hierarchy of the
  tile run, where its lanes are empty.
* A netlist of ``jv_vlane`` (section 3).
* The gate-level reset check of the synthesized netlist in Icarus Verilog.
