-f rtl/common/common.f
rtl/core/jv_pmp_check.sv
-f rtl/vlsu/vlsu.f
-f dv/checkers/vlsu_chk.f
dv/vlsu/tb_vlsu.sv
--top-module tb_vlsu
-f dv/coverage/coverage.f
