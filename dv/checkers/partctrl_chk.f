dv/checkers/jv_part_ctrl_chk.sv
dv/checkers/jv_part_ctrl_cov.sv
