`verilator_config
// The inline package holds the types and limits of the whole inline path; each module uses some
// of them only (the TUSER width, for one, is used by the stream checker's bind only).
lint_off -rule UNUSEDPARAM -file "*rtl/inline/hce_inline_pkg.sv"
// The packet buffer's scrubber: no corrected-word pulse (the RAM's ECC events count every
// corrected scrub read).
lint_off -rule PINCONNECTEMPTY -file "*rtl/inline/hce_inline_buf.sv" -match "*'fixed_o'*"
// The hash reader's stream FIFOs are written only against credits; their input ready is read
// by the unit's checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inline/hce_inline_rd.sv" -match "*'fifo_ready'*"
// The digest writer takes the data, byte count and status of the output words; their job id
// (the packet index replaces it), burst marks and detail are the write DMA's fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inline/hce_inline_dgst.sv" -match "*'in_word_i'*"
// The ingress snapshot leaves out the profile's enable bit: the packet's classification takes it
// from the registered per-profile facts.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inline/hce_inline_ing.sv" -match "*'pf'*"
// The RAS unit's inline-record FIFO: full is seen through its input ready; the count is unused.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ras/hce_ras.sv" -match "*'count_o'*"
// The inline unit in the bus domain while the job path is not built: the job offer, the
// hash-read command ready and the read streams have no receiver yet.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_bus_top.sv" -match "*'job_*'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_bus_top.sv" -match "*'cmd_ready_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_bus_top.sv" -match "*'out_*_o'*"
