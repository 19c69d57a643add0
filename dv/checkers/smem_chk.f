dv/checkers/jv_smem_bank_chk.sv
dv/checkers/jv_smem_bank_cov.sv
