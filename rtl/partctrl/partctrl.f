rtl/partctrl/jv_part_check.sv
rtl/partctrl/jv_part_ack.sv
rtl/partctrl/jv_part_regs.sv
rtl/partctrl/jv_part_seq.sv
rtl/partctrl/jv_part_ctrl.sv
