`verilator_config
// Checkers sample the reset in "disable iff" (a property enable, not logic) while the design
// uses the same reset asynchronously; both usages are intended. The waiver covers the checker
// files as a source region (the synchronous use is there); a -match on the message would have
// to name the RTL reset nets, which would also cover the design's own uses of them.
lint_off -rule SYNCASYNCNET -file "*dv/assert/hce_*_chk.sv"
