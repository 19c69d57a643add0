dv/checkers/jv_ni_chk.sv
dv/checkers/jv_ni_slice_chk.sv
dv/checkers/jv_ni_cov.sv
