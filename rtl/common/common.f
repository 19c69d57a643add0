rtl/common/jv_pkg.sv
rtl/common/jv_vec_pkg.sv
rtl/common/jv_link_if.sv
rtl/common/jv_mem_if.sv
rtl/common/jv_tcm_if.sv
rtl/common/jv_tile_ctrl_if.sv
rtl/common/jv_bank_ctrl_if.sv
rtl/common/jv_sys_ctrl_if.sv
rtl/common/jv_sync_ctrl_if.sv
rtl/common/jv_reg_if.sv
rtl/common/jv_tcfg_if.sv
rtl/common/jv_vdisp_if.sv
rtl/common/jv_varith_if.sv
rtl/common/jv_vrf_if.sv
rtl/common/jv_vmem_if.sv
rtl/common/jv_vxl_if.sv
rtl/common/jv_vsave_if.sv
rtl/common/jv_fifo.sv
rtl/common/jv_rr_arb.sv
rtl/common/jv_sram_sp.sv
rtl/common/jv_rf_1r1w.sv
rtl/common/jv_clock_gate.sv
rtl/common/jv_iso.sv
rtl/common/jv_rst_sync.sv
rtl/common/jv_amo_alu.sv
