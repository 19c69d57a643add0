# ============================================================================
# jv_smem_bank.sby : Shared-memory bank proofs with free SRAM data
# ============================================================================

[tasks]
prove
bmc
progress

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 7
progress: mode bmc
progress: depth 14
multiclock off

[engines]
smtbmc yices

[script]
prove: read_slang --top jv_smem_bank_formal -f files.f
bmc: read_slang --top jv_smem_bank_formal -G BOUNDED=1 -f files.f
progress: read_slang --top jv_smem_bank_formal -G PROMPT=1 -f files.f
prep -top jv_smem_bank_formal

[files]
files.f
common/jv_pkg.sv          ../../../rtl/common/jv_pkg.sv
common/jv_link_if.sv      ../../../rtl/common/jv_link_if.sv
common/jv_bank_ctrl_if.sv ../../../rtl/common/jv_bank_ctrl_if.sv
common/jv_fifo.sv         ../../../rtl/common/jv_fifo.sv
common/jv_amo_alu.sv      ../../../rtl/common/jv_amo_alu.sv
smem/jv_smem_pkg.sv       ../../../rtl/smem/jv_smem_pkg.sv
smem/jv_smem_resv.sv      ../../../rtl/smem/jv_smem_resv.sv
smem/jv_smem_ingress.sv   ../../../rtl/smem/jv_smem_ingress.sv
smem/jv_smem_egress.sv    ../../../rtl/smem/jv_smem_egress.sv
smem/jv_smem_bank.sv      ../../../rtl/smem/jv_smem_bank.sv
jv_smem_array_free.sv     jv_smem_array_free.sv
jv_smem_bank_formal.sv    jv_smem_bank_formal.sv
