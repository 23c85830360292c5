`verilator_config
// Core cluster (rtl/cluster) waivers, one reason each.
// Context slot, key slot and CHAIN/TREE parameters of the job are for sessions, HMAC, KMAC,
// CHAIN and TREE, which end ST_UNSUPPORTED in this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctrl.sv" -match "*'job_i'*"
// The FIFO holds at most one entry per lane (a lane never has two blocks in flight), so its
// ready and count are never needed; the checker asserts the bound.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctrl.sv" -match "*'blk_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctrl.sv" -match "*'blk_fifo_count'*"
// The order FIFO is never full: a DIGEST issues only while its count is below the depth.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctrl.sv" -match "*'order_in_ready'*"
// String steps do not use the segment-last flag: the recipe lengths end each string.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_pad.sv" -match "*'in_word'*"
// No key store is attached yet: the key prefix port is tied off and its ready unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster.sv" -match "*'key_pad_ready'*"
// The core's save/restore port waits for the context store; its read data is unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster.sv" -match "*'core_st_rd_data'*"
// The recipe's enable and enc_rate flags choose the first step at the start and are not
// needed in the lane registers afterwards.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_pad.sv" -match "*'pfx'*"
// The bound checker samples rst_ni in 'disable iff' (a synchronous use) beside the flops'
// asynchronous reset; only when the checker is compiled in.
lint_off -rule SYNCASYNCNET -file "*rtl/cluster/hce_cluster.sv" -match "*'rst_ni'*"
// The checker looks only at the index and halves of a block-buffer write, not its data.
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cluster_chk.sv" -match "*'pad_core_bb_wr'*"
