dv/checkers/jv_sys_port_chk.sv
