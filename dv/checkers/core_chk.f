dv/checkers/jv_core_chk.sv
dv/checkers/jv_core_trace.sv
