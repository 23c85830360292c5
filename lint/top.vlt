`verilator_config
// The engine front-end package holds every engine register offset and the job-table states;
// each module of the front end uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/disp/hce_disp_pkg.sv"
// The dispatcher forwards only the engine's descriptor fields: tag, SQ index and destination
// stay with the aclk job table, the reserved fields were checked zero by the queue manager.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_dispatcher.sv" -match "*'cmd_i'*"
// The engine registers decode the address and the write flag; write data and strobes have no
// meaning for their read-only and clear-on-write registers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_eng_regs.sv" -match "*'req_i'*"
// The key store is not built: the sideband key port never takes a key and the CSR key-load
// channel discards what it takes, so their payloads are unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hce_top.sv" -match "*'key_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hce_top.sv" -match "*'csr_key_load*"
// Injection for the engine-domain RAMs and the state-bank parity, the target core and the
// scrub controls have no crossing to the engine domain yet (context store, key store and node
// stacks are not built).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hce_top.sv" -match "*'csr_inj*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hce_top.sv" -match "*'csr_scrub_*"
// The spill clients of the AXI port mux are idle until the node-stack spill is built.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_top.sv" -match "*'spill_*"
// With a single core the read-command arbiter is a straight connection and has no state.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_rdcmd_arb.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_rdcmd_arb.sv" -match "*'rst_ni'*"
