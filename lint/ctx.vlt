`verilator_config
// Context store (rtl/ctx) waivers, one reason each.
// Outputs of common cells that the store does not need are left open on purpose: the scrub
// controller's result pulses (the RAM's ECC events already report every scrub result to RAS,
// and a scrub read invalidates no slot) and the write arbiter's grant index (the write word is
// selected with the one-hot grant).
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctx/hce_ctx_*.sv"
