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
// The RAS event collector needs only the valid and ready of its source FIFOs, not their fill.
lint_off -rule PINCONNECTEMPTY -file "*rtl/disp/hce_ras_evt_arb.sv" -match "*'count_o'*"
// *_new are whole merged register images; only the implemented fields are stored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_eng_regs.sv" -match "*_new*"
// The register decoders and the forwarding decode use word addresses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_axil.sv" -match "*'addr'*"
// The descriptor buffer's scrubber reports whole slots and leaves its fixed and initialization
// outputs open (no initialization sweep: never-written beats are tracked instead).
lint_off -rule PINCONNECTEMPTY -file "*rtl/qm/hce_qm_desc_buf.sv" -match "*'init_done_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/qm/hce_qm_desc_buf.sv" -match "*'fixed_o'*"
