dv/top/sim.vlt
-f rtl/jv_array_4x4.f
-f dv/checkers/all_chk.f
-f dv/model/model.f
-f dv/top/wait.f
dv/top/tb_axi_dram.sv
dv/top/tb_axil_host.sv
dv/top/tb_pwr_switch.sv
dv/top/tb_fetch_latency.sv
dv/top/tb_vc_mon.sv
dv/top/tb_array.sv
dv/top/tb_axi_stall.sv
--top-module tb_array
