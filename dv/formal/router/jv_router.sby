# ============================================================================
# jv_router.sby : Router proofs at a 2x2 mesh corner
# ============================================================================

[tasks]
prove
bmc
progress
response_prove
response_bmc
response_progress

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12
progress: mode bmc
progress: depth 15
response_prove: mode prove
response_prove: depth 3
response_bmc: mode bmc
response_bmc: depth 10
response_progress: mode bmc
response_progress: depth 15
multiclock off

[engines]
prove: smtbmc yices
bmc: abc bmc3
progress: abc bmc3
response_prove: smtbmc yices
response_bmc: abc bmc3
response_progress: abc bmc3

[script]
prove: read_slang --top jv_router_formal -f files.f
bmc: read_slang --top jv_router_formal -G BOUNDED=1 -f files.f
progress: read_slang --top jv_router_formal -G PROGRESS=1 -f files.f
response_prove: read_slang --top jv_router_formal -G RESPONSE=1 -f files.f
response_bmc: read_slang --top jv_router_formal -G RESPONSE=1 -G BOUNDED=1 -f files.f
response_progress: read_slang --top jv_router_formal -G RESPONSE=1 -G PROGRESS=1 -f files.f
prep -top jv_router_formal

[files]
files.f
common/jv_pkg.sv          ../../../rtl/common/jv_pkg.sv
common/jv_link_if.sv      ../../../rtl/common/jv_link_if.sv
common/jv_fifo.sv         ../../../rtl/common/jv_fifo.sv
common/jv_rr_arb.sv       ../../../rtl/common/jv_rr_arb.sv
router/jv_router_pkg.sv   ../../../rtl/router/jv_router_pkg.sv
router/jv_router_input.sv ../../../rtl/router/jv_router_input.sv
router/jv_router.sv       ../../../rtl/router/jv_router.sv
jv_router_formal.sv
