hce_csr_axil.sv
hce_csr_regs.sv
hce_csr_inl.sv
hce_key_load_arb.sv
hce_csr.sv
