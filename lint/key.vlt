`verilator_config
// Key store (rtl/key) waivers, one reason each.
// The beat FIFOs cannot overflow (a stream issues a read only with room for it), so their
// input ready is left open; the scrub controller's fixed_o is not needed (the RAM's ECC
// events already count every corrected scrub read).
lint_off -rule PINCONNECTEMPTY -file "*rtl/key/hce_key_fetch.sv" -match "*'in_ready_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/key/hce_key_store.sv" -match "*'fixed_o'*"
// The reserved bits and the informational sideband bit of a slot's policy grant nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/key/hce_key_slots.sv" -match "*s_policy*"
