[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang hce_keccak_chi_masked.sv hce_keccak_chi_masked_formal.sv --top hce_keccak_chi_masked_formal
prep -top hce_keccak_chi_masked_formal

[files]
../../rtl/core/hce_keccak_chi_masked.sv
hce_keccak_chi_masked_formal.sv
