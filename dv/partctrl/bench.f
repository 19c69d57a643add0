// The test sequence becomes one coroutine of about 74,000 lines of C++,
// which Verilator cannot split. It is compiled without optimization
// (60 s of CPU against 200 s at -O1), because every test of this bench
// runs in a fraction of a second either way.
-CFLAGS -O0

-f rtl/common/common.f
-f rtl/partctrl/partctrl.f
-f dv/checkers/partctrl_chk.f
dv/partctrl/tb_partctrl.sv
--top-module tb_partctrl
-f dv/coverage/coverage.f
