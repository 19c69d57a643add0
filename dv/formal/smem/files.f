common/jv_pkg.sv
common/jv_link_if.sv
common/jv_bank_ctrl_if.sv
common/jv_fifo.sv
common/jv_amo_alu.sv
smem/jv_smem_pkg.sv
smem/jv_smem_resv.sv
jv_smem_array_free.sv
smem/jv_smem_ingress.sv
smem/jv_smem_egress.sv
smem/jv_smem_bank.sv
jv_smem_bank_formal.sv
