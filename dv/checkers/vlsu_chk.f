dv/checkers/jv_tcm_chk.sv
