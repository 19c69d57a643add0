common/jv_pkg.sv
common/jv_link_if.sv
common/jv_fifo.sv
common/jv_rr_arb.sv
router/jv_router_pkg.sv
router/jv_router_input.sv
router/jv_router.sv
jv_router_formal.sv
