rtl/core/jv_core_pkg.sv
rtl/core/jv_pmp_check.sv
rtl/core/jv_core_vdecode.sv
rtl/core/jv_core_decode.sv
rtl/core/jv_core_alu.sv
rtl/core/jv_core_mul.sv
rtl/core/jv_core_div.sv
rtl/core/jv_core_regfile.sv
rtl/core/jv_core_icache.sv
rtl/core/jv_core_fetch.sv
rtl/core/jv_core_csr.sv
rtl/core/jv_core_vset.sv
rtl/core/jv_core_vrange.sv
rtl/core/jv_core_lsu.sv
rtl/core/jv_core.sv
