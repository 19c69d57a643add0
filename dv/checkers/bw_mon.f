dv/checkers/jv_bw_mon_pkg.sv
dv/checkers/jv_bw_ni_mon.sv
dv/checkers/jv_bw_bank_mon.sv
dv/checkers/jv_bw_router_mon.sv
