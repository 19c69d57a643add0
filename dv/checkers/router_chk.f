dv/checkers/jv_link_chk.sv
dv/checkers/jv_router_chk.sv
dv/checkers/jv_stop_inject_chk.sv
dv/checkers/jv_stop_eject_chk.sv
dv/checkers/jv_mesh_stop_chk.sv
