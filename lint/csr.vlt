`verilator_config
// AxPROT is accepted for protocol completeness; the register map has no protection levels.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr.sv" -match "*_axil_*prot_i*"
// Registers are 32-bit words: the byte-offset bits of an address are ignored by the decoders.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_regs.sv" -match "*addr_in*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ras/hce_ras.sv" -match "*rd_addr_i*"
// The read decoder needs only the hit and the register; the read-only flag matters for writes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_regs.sv" -match "*rd_dec*"
// *_new are whole merged register images; only the implemented fields are stored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_regs.sv" -match "*_new*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ras/hce_ras.sv" -match "*_new*"
// The counters count event kinds per RAM id; the event address and the core are not counted.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ras/hce_ras.sv" -match "*evt_q*"
