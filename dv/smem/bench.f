// The test sequence becomes one coroutine of about 83,000 lines of C++,
// which Verilator cannot split. It is compiled without optimization
// (50 s of CPU against 125 s at -O1), because every test of this bench
// runs in a fraction of a second either way.
-CFLAGS -O0

-f rtl/common/common.f
-f rtl/smem/smem.f
-f dv/checkers/smem_chk.f
dv/checkers/jv_fifo_chk.sv
+incdir+dv/smem
dv/smem/tb_smem_pkg.sv
dv/smem/tb_smem.sv
--top-module tb_smem
-f dv/coverage/coverage.f
