dv/checkers/jv_fifo_chk.sv
-f dv/checkers/router_chk.f
-f dv/checkers/smem_chk.f
-f dv/checkers/vlsu_chk.f
-f dv/checkers/ni_chk.f
-f dv/checkers/core_chk.f
-f dv/checkers/sysport_chk.f
-f dv/checkers/partctrl_chk.f
dv/checkers/jv_vec_chk.sv
dv/checkers/jv_vseq_opq_chk.sv
dv/checkers/jv_sync_chk.sv
dv/checkers/jv_vlane_chk.sv
dv/checkers/jv_vxlane_chk.sv
dv/checkers/jv_vec_trace.sv
dv/checkers/jv_node_cov.sv
-f dv/checkers/bw_mon.f
