dv/checkers/jv_part_ctrl_chk.sv
