`verilator_config
// Descriptor boundaries come from the per-queue beat counters; RLAST is not needed by the
// logic and is checked against them by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_fetch.sv" -match "*desc_r_i*"
// A queue's state block reads only the ring sizes, indices, enable and policy of hce_qcfg_t.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_queue.sv" -match "*qcfg_i*"
// The decoder reads only the CHAIN/TREE parameter fields that it checks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_decode.sv" -match "*_params*"
// The launch FIFO never refuses a word (grants are issued against its free entries); its ready
// and count are read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_launch.sv" -match "*fifo_*"
// With one queue there is nothing to arbitrate and the weight and refill flags are not used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_launch.sv" -match "*weight_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_launch.sv" -match "*wait_i*"
// Job ids are below DISPATCH_WINDOW; the upper id bits are zero in smaller windows (checked by
// the bound checker).
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm_launch.sv" -match "*cw_job_free_id_i*"
// The SQ tail is read from its CSR register directly; the doorbell pulse is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/qm/hce_qm.sv" -match "*sq_tail_wr_i*"
