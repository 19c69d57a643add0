common/jv_pkg.sv
common/jv_tile_ctrl_if.sv
common/jv_bank_ctrl_if.sv
common/jv_sys_ctrl_if.sv
common/jv_sync_ctrl_if.sv
common/jv_reg_if.sv
partctrl/jv_part_check.sv
partctrl/jv_part_ack.sv
partctrl/jv_part_regs.sv
partctrl/jv_part_seq.sv
partctrl/jv_part_ctrl.sv
jv_part_ctrl_formal.sv
