`verilator_config
// Context store (rtl/ctx) waivers, one reason each.
// Outputs of common cells that the store does not need are left open on purpose: the scrub
// controller's fixed_o (the RAM's ECC events already count every corrected scrub read) and the
// write arbiter's grant index (the write word is selected with the one-hot grant).
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_store.sv" -match "*'fixed_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_arb.sv" -match "*'gnt_idx_o'*"
