`verilator_config
// The shared package defines every encoding, limit and register offset of the block; a given
// configuration or unit uses only some of them, so unused package parameters are expected.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hce_pkg.sv"
