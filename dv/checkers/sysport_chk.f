dv/checkers/jv_sys_port_chk.sv
dv/checkers/jv_sys_wait_chk.sv
dv/checkers/jv_sys_port_cov.sv
