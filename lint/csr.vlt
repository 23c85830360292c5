`verilator_config
// AxPROT is accepted for protocol completeness; the register map has no protection levels.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr.sv" -match "*_axil_*prot_i*"
// Registers are 32-bit words: the byte-offset bits of an address are ignored by the decoders.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_regs.sv" -match "*addr_in*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ras/hce_ras.sv" -match "*rd_addr_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/hce_csr_inl.sv" -match "*_addr_i*"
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
// The AXI4-Lite front end observes the aclk-domain register reset (hce_reset's arst_no) as data
// through the two-flop synchronizer of the common cells, so that the port never samples that
// reset's asynchronous edge: the reset is used asynchronously by the registers and
// synchronously by that synchronizer, both intended.
lint_off -rule SYNCASYNCNET -file "*rtl/tech/hce_tech_sync_cell.sv" -match "*u_arst_sync.u_sync_cell.sync_out_q'*"
// The same reset seen as the rst_ni input when hce_bus_top or hce_csr is linted alone.
lint_off -rule SYNCASYNCNET -file "*rtl/top/hce_bus_top.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*rtl/csr/hce_csr.sv" -match "*'rst_ni'*"
