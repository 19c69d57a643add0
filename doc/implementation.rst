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
     - Repeated tiles and nodes are synthesized once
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
``NUM_CORES`` sets the threads of one run and defaults to 2. The ``synth``
step runs the flow's ``synth`` and ``synth-report`` targets. The cell counts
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
therefore has 450 ps at the slow corner. The constraint file contains no
timing exception.

3 Synthesis Results
===================

The table below gives the result of the ``synth`` step of each unit that has
RTL. Cells are ASAP7 standard cells of the whole hierarchy after synthesis,
macros excluded, and flip-flops are counted among them. The slack is the
worst setup slack at the slow corner (WC, 0.63 V, 100 C) at 400 MHz, taken
from the flow's post-synthesis report. It is measured before placement, with
an ideal clock and without wire load, so it is optimistic for long nets.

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
     - 40,000
     - 888
     - 8
     - +205
     - ``scalar.req_ready`` (``scalar.req_addr[7]``)
     - ``syn/run_flow.sh synth build/flow jv_tcm rtl/vlsu/vlsu.f``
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
     - -91
     - ``bank_req_o.dst[0]`` (``req_eject_i.dst[2]``)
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
     - 15,046
     - 20,000
     - 2,147
     - 0
     - +987
     - ``tile_ctrl[0].start_pc[10]`` (``reg_bus.req_addr[1]``)
     - ``syn/run_flow.sh synth build/flow jv_part_ctrl rtl/partctrl/partctrl.f``
   * - ``jv_sys_port``
     - 38,612
     - 40,000
     - 7,897
     - 0
     - +284
     - ``rsp_out.valid`` (``rst_ni``)
     - ``syn/run_flow.sh synth build/flow jv_sys_port rtl/sysport/sysport.f``
   * - ``jv_vxlane``
     - 30,323
     - 30,000
     - 3,683
     - 0
     - +342
     - ``vrf.wr_data[100]`` (``idx_q[3]``)
     - ``syn/run_flow.sh synth build/flow jv_vxlane rtl/vlane/vlane.f``

The cross-lane unit was synthesized twice. The first netlist had 39,376 cells
and missed setup by 321 ps on a path from the mask input through the output
flush to the VRF write port. Latching the mask with the command and reading
gather indices from the VRF one cycle ahead of each element, instead of
holding the whole index group in flip-flops, gave the figure above. Both runs
read only the two cross-lane files of ``rtl/vlane/vlane.f``.

Note that ``jv_tcm`` holds the TCM control only. Its budget is the one for the
VLSU together with the TCM control, and the VLSU has no RTL yet. No budget is
given for the mesh stop.

3.1 Known failures
------------------

Five units exceed their cell budget and one unit fails setup, as listed
below.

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
   * - ``jv_router``
     - Cells
     - 43,949
     - 20,000
   * - ``jv_smem_bank``
     - Cells
     - 58,941
     - 20,000
   * - ``jv_ni``
     - Cells
     - 38,861
     - 30,000
   * - ``jv_mesh_stop``
     - Setup slack at WC
     - -91 ps
     - 0 ps or more
   * - ``jv_vxlane``
     - Cells
     - 30,323
     - 30,000

Every failing endpoint of ``jv_mesh_stop`` is an output of the stop to an
endpoint (``bank_req_o``, ``sys_req_o``, ``tile_rsp_o``, ``sys_rsp_o``) reached
without a register from the destination field of an ejection link
(``req_eject_i.dst``, ``rsp_eject_i.dst``). The path runs through the bypass
of an empty ejection buffer and takes 541 ps against the 450 ps that a through
path has.

4 Not Run
=========

The following has not been run, so no figure is given for it:

* Place and route of every unit (``pnr``). A layout of ``jv_tcm`` completed
  floorplan, macro placement, tap cells and the power grid and was stopped
  during global placement, so no layout result exists.
* Hold at the fast corner. The post-synthesis report has no clock tree, so
  its minimum-delay figure is not a hold check and is not given.
* Synthesis of the full 4x4 array (``synth`` without a top module) and of the
  2x2 array.
* The gate-level reset check of the synthesized netlist in Icarus Verilog.
* Synthesis of the vector sequencer, the lanes, the cross-lane unit, the VLSU
  and the synchronization unit, which have no RTL yet.
