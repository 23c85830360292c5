`verilator_config
// Checkers sample the reset in "disable iff" (a property enable, not logic) while the design
// uses the same reset asynchronously; both usages are intended.
lint_off -rule SYNCASYNCNET -file "*dv/assert/hce_*_chk.sv"
