dv/checkers/jv_ni_chk.sv
