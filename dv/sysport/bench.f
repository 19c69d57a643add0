-f rtl/common/common.f
-f rtl/sysport/sysport.f
-f dv/checkers/sysport_chk.f
dv/sysport/tb_sys_wait.sv
--top-module tb_sys_wait
