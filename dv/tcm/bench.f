-f rtl/common/common.f
-f rtl/vlsu/vlsu.f
-f dv/checkers/vlsu_chk.f
dv/tcm/tb_tcm.sv
--top-module tb_tcm
-f dv/coverage/coverage.f
