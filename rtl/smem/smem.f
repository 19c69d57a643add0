rtl/smem/jv_smem_pkg.sv
rtl/smem/jv_smem_resv.sv
rtl/smem/jv_smem_array.sv
rtl/smem/jv_smem_ingress.sv
rtl/smem/jv_smem_egress.sv
rtl/smem/jv_smem_bank.sv
