# ============================================================================
# jv_part_ctrl.sby : Partition controller drain sequence proofs
# ============================================================================

[tasks]
bmc
progress

[options]
bmc: mode bmc
bmc: depth 36
progress: mode bmc
progress: depth 46
multiclock off

[engines]
abc bmc3

[script]
bmc: read_slang --top jv_part_ctrl_formal -f files.f
progress: read_slang --top jv_part_ctrl_formal -G FAIR=1 -f files.f
prep -top jv_part_ctrl_formal

[files]
files.f
common/jv_pkg.sv             ../../../rtl/common/jv_pkg.sv
common/jv_tile_ctrl_if.sv    ../../../rtl/common/jv_tile_ctrl_if.sv
common/jv_bank_ctrl_if.sv    ../../../rtl/common/jv_bank_ctrl_if.sv
common/jv_sys_ctrl_if.sv     ../../../rtl/common/jv_sys_ctrl_if.sv
common/jv_sync_ctrl_if.sv    ../../../rtl/common/jv_sync_ctrl_if.sv
common/jv_reg_if.sv          ../../../rtl/common/jv_reg_if.sv
partctrl/jv_part_check.sv    ../../../rtl/partctrl/jv_part_check.sv
partctrl/jv_part_ack.sv      ../../../rtl/partctrl/jv_part_ack.sv
partctrl/jv_part_regs.sv     ../../../rtl/partctrl/jv_part_regs.sv
partctrl/jv_part_seq.sv      ../../../rtl/partctrl/jv_part_seq.sv
partctrl/jv_part_ctrl.sv     ../../../rtl/partctrl/jv_part_ctrl.sv
jv_part_ctrl_formal.sv       jv_part_ctrl_formal.sv
