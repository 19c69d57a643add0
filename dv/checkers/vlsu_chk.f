dv/checkers/jv_tcm_chk.sv
dv/checkers/jv_vlsu_chk.sv
dv/checkers/jv_vlsu_addr_chk.sv
dv/checkers/jv_vlsu_seg_chk.sv
dv/checkers/jv_vlsu_seg_pack_chk.sv
dv/checkers/jv_vlsu_queue_chk.sv
