-f rtl/common/common.f
-f rtl/partctrl/partctrl.f
-f dv/checkers/partctrl_chk.f
dv/partctrl/tb_partctrl.sv
--top-module tb_partctrl
-f dv/coverage/coverage.f
