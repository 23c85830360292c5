hce_csr_axil.sv
hce_csr_regs.sv
hce_csr.sv
