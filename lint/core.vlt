`verilator_config
// Unified core and squeeze unit: Verilator -Wall waivers, one reason each.

// The core package defines constants for every core submodule; each uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/core/hce_core_pkg.sv"
// add_split: bit 32 of the 65-bit sum is the carry spacer, discarded by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hce_core_pkg.sv" -match "*'sum'*"
// hce_squeeze: the command's last flag is bookkeeping for the cluster; every command ends its
// output with burst_end and done_o whether or not it is the job's last.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hce_squeeze.sv" -match "*'cmd_q'*"
