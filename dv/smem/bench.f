-f rtl/common/common.f
-f rtl/smem/smem.f
-f dv/checkers/smem_chk.f
dv/checkers/jv_fifo_chk.sv
+incdir+dv/smem
dv/smem/tb_smem_pkg.sv
dv/smem/tb_smem.sv
--top-module tb_smem
-f dv/coverage/coverage.f
