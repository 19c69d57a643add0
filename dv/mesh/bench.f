// Forty router and twenty stop instances flatten into about 80 MB of C++.
// Split functions, no unrolling and -O0 keep the compile near three minutes.
-CFLAGS -O0
--output-split-cfuncs 3000
--unroll-count 4
-f rtl/common/common.f
-f rtl/router/router.f
dv/checkers/jv_fifo_chk.sv
-f dv/checkers/router_chk.f
dv/router/tb_noc_pkg.sv
dv/mesh/tb_mesh_pkg.sv
dv/mesh/tb_link_wire.sv
dv/mesh/tb_link_tie_tx.sv
dv/mesh/tb_link_tie_rx.sv
dv/mesh/tb_ep_src.sv
dv/mesh/tb_ep_sink.sv
dv/mesh/tb_mesh_array.sv
dv/mesh/tb_mesh.sv
--top-module tb_mesh
-f dv/coverage/coverage.f
