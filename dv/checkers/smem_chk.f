dv/checkers/jv_smem_bank_chk.sv
