// The test sequencer's loops over the port models unroll into megabytes of
// C++ otherwise.
--output-split-cfuncs 3000
--unroll-count 4
-f rtl/common/common.f
-f rtl/router/router.f
dv/checkers/jv_fifo_chk.sv
-f dv/checkers/router_chk.f
dv/router/tb_noc_pkg.sv
dv/router/tb_link_src.sv
dv/router/tb_link_sink.sv
dv/router/tb_router.sv
--top-module tb_router
-f dv/coverage/coverage.f
