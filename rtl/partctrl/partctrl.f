rtl/partctrl/jv_part_ctrl.sv
