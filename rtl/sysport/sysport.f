rtl/sysport/jv_sys_pkg.sv
rtl/sysport/jv_sys_req_rx.sv
rtl/sysport/jv_sys_wait.sv
rtl/sysport/jv_sys_dram.sv
rtl/sysport/jv_sys_rsp_tx.sv
rtl/sysport/jv_sys_regs.sv
rtl/sysport/jv_sys_dma_regs.sv
rtl/sysport/jv_sys_dma_bank.sv
rtl/sysport/jv_sys_dma_move.sv
rtl/sysport/jv_sys_dma_axi.sv
rtl/sysport/jv_sys_port.sv
