dv/model/jv_ref_pkg.sv
dv/model/jv_ref_dma.sv
dv/model/jv_ref_bank_mon.sv
dv/model/jv_ref_mem_mon.sv
dv/model/jv_ref_host_mon.sv
dv/model/jv_ref_axi_mon.sv
dv/model/jv_ref_ctrl_mon.sv
dv/model/jv_ref_array_hook.sv
