`verilator_config
// Context store (rtl/ctx) waivers, one reason each.
// Outputs of common cells that the store does not need are left open on purpose: the scrub
// controller's fixed_o (the RAM's ECC events already count every corrected scrub read) and the
// write arbiter's grant index (the write word is selected with the one-hot grant).
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_store.sv" -match "*'fixed_o'*"
// The scrub controller runs without its own initialization sweep (INIT = 0): hce_ctx_sweep
// zeroes the RAM beside the traffic, so the controller's init_done_o has no receiver.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_store.sv" -match "*'init_done_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_arb.sv" -match "*'gnt_idx_o'*"
