dv/model/jv_ref_pkg.sv
dv/model/jv_ref_bank_mon.sv
dv/model/jv_ref_mem_mon.sv
dv/model/jv_ref_cfg_mon.sv
dv/model/jv_ref_array_hook.sv
