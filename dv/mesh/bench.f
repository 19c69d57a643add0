// Forty routers and twenty stops give about 80 MB of C++. Split functions
// and no unrolling bound the compile. It runs without optimization, which
// halves the build (209 CPU s against 419 at -O1) and the rebuild of each
// mesh mutant, while the six tests take 25 s of CPU instead of 9.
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
dv/mesh/mesh.vlt
-f dv/coverage/coverage.f
