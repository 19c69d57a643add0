// The stimulus loops and the 128-bit model unroll into large functions;
// split functions and -O0 keep the C++ compile short.
-CFLAGS -O0
--output-split-cfuncs 3000
--unroll-count 4
-f rtl/common/common.f
-f rtl/vlane/vlane.f
dv/checkers/jv_vlane_chk.sv
dv/vlane/tb_vlane_model_pkg.sv
dv/vlane/tb_vlane.sv
--top-module tb_vlane
-f dv/coverage/coverage.f
