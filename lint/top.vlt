`verilator_config
// The engine front-end package holds every engine register offset and the job-table states;
// each module of the front end uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/disp/hce_disp_pkg.sv"
// The dispatcher forwards only the engine's descriptor fields: tag, SQ index and destination
// stay with the aclk job table, the reserved fields were checked zero by the queue manager.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_disp_win.sv" -match "*'cmd_i'*"
// The typed view of a TREE job's parameters serves only its node length (the resolved output
// length); the other fields travel in the core job's params.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_disp_win.sv" -match "*'alloc_tree_prm'*"
// The bus-domain copy of the injection registers arms only the two aclk RAMs; its outputs for
// the engine-domain RAM ids are unread (the engine copy arms those).
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hce_bus_top.sv" -match "*'csr_inj*"
// The spill AR and AW clients of the AXI port mux are tied idle (spill bursts leave through the
// write DMA's client, spill reads through the read DMA): their outputs are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_bus_dma.sv" -match "*'spill_*"
// With a single core the read-command arbiter is a straight connection and has no state.
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_rdcmd_arb.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/disp/hce_rdcmd_arb.sv" -match "*'rst_ni'*"
// The engine does not wait for the context store's or the key store's initialization sweep:
// a request or key load before it ends is simply not taken (ready low), so the done flag is
// left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hce_eng_top.sv" -match "*'init_done_o'*"
