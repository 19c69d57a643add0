# ============================================================================
# config.mk : OpenROAD flow configuration for every Julier-VPU block
# ============================================================================
# JV_TOP names the block (a unit top or jv_array), JV_SOURCES its files and
# JV_PARAMS its top-level parameters and JV_BLACKBOXES the modules left
# empty; syn/run_flow.sh sets all four.

export PLATFORM            = asap7
export DESIGN_NAME         = $(JV_TOP)
export DESIGN_NICKNAME     = $(JV_TOP)
export VERILOG_FILES       = $(JV_SOURCES)
export VERILOG_DEFINES     = -D JV_ASAP7
export VERILOG_TOP_PARAMS  = $(JV_PARAMS)
export SDC_FILE            = $(JV_ROOT)/syn/constraint.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE     :=

# Unit tops keep their interface ports, which slang then splits into plain
# ports, so a unit is synthesized without a wrapper
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports

# Levels of the array leave tiles or nodes empty. slang cannot black-box a
# module with interface ports, so syn/blackbox.tcl empties them after
# elaboration instead of SYNTH_BLACKBOXES. The copies named in
# JV_SHARED_BOXES become one box that a Liberty model can bind to, and
# those named in JV_KEEP_MODULES keep their own netlist.
export JV_BLACKBOXES
export JV_SHARED_BOXES
export JV_KEEP_MODULES
export SYNTH_CANONICALIZE_TCL = $(JV_ROOT)/syn/blackbox.tcl

# RAM macros behind jv_sram_sp and jv_rf_1r1w
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# Slow and fast corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60

# Sign-off report with each corner on its own
export POST_FINAL_REPORT_TCL = $(JV_ROOT)/syn/pnr_signoff.tcl
