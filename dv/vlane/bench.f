// Loops are unrolled in full. The lane's element loops then compile to
// straight code, which simulates about twice as fast for a small bench.
--unroll-count 256
--unroll-stmts 100000
--output-split-cfuncs 3000
-f rtl/common/common.f
-f rtl/vlane/vlane.f
dv/checkers/jv_vlane_chk.sv
dv/vlane/tb_vlane_model_pkg.sv
dv/vlane/tb_vlane.sv
--top-module tb_vlane
-f dv/coverage/coverage.f
