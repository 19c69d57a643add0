dv/top/tb_wait_pkg.sv
dv/top/tb_switch_wait.sv
dv/top/tb_bank_wait.sv
dv/top/tb_wait_bind.sv
