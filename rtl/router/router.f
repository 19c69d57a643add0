rtl/router/jv_router_pkg.sv
rtl/router/jv_router_input.sv
rtl/router/jv_router.sv
rtl/router/jv_stop_inject.sv
rtl/router/jv_stop_eject.sv
rtl/router/jv_mesh_stop.sv
