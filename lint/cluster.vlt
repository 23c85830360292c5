`verilator_config
// Core cluster (rtl/cluster) waivers, one reason each.
// The cluster package's constants serve single units (MID_RELEASE_IDLE: hce_cluster_midtag);
// a module linted alone that imports the package uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/cluster/hce_cluster_pkg.sv"
// The job decode reads only the fields that select the job's flow and its start descriptors;
// the slots, fence and interrupt flags are the lane control's and the dispatcher's.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_dec.sv" -match "*'job_i'*"
// The FIFO holds at most one entry per lane (a lane never has two blocks in flight), so its
// ready and count are never needed; the checker asserts the bound.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_issue.sv" -match "*'blk_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_issue.sv" -match "*'blk_fifo_count'*"
// The order FIFO is never full: a DIGEST issues only while its count is below the depth.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_issue.sv" -match "*'order_in_ready'*"
// The save/restore request FIFO is filled against a credit (count plus the word being formed
// below the depth), so it is never full when written.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctx.sv" -match "*'fifo_in_ready'*"
// A corrected context word needs no action here (the store counts it).
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_ctx.sv" -match "*'r_q'*"
// The lane fields take only the squeeze position and the plain-cSHAKE flag of a restored
// metadata word; the engine checked the rest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_lane.sv" -match "*'ctx_lane_meta_i'*"
// The lane fields load only the job fields they hold (id, function, slots, lengths, xof flag);
// the decode, the lane control and the dispatcher read the others, and the upper
// context-slot bits are zero (slots are below NUM_CONTEXTS).
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_lane.sv" -match "*'job_i'*"
// The checker looks only at the index and halves of a block-buffer write, not its data.
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cluster_chk.sv" -match "*'pad_core_bb_wr'*"
// The checker uses only the lane and kind of a restore write (the data is checked by the
// tests' digests).
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cluster_chk.sv" -match "*'ctx_pad_rs'*"
// Chain sequencer: the job's leaf address, output length, block size and job id serve the tree
// sequencer and the controller; the reserved parameter bytes are checked by the decode; the
// template words are zero above their byte count (the template length sets the message); a
// feedback word is a DATA word whose kind, job id, burst and status fields the output mux has
// already used to route it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_chain.sv" -match "*'ctrl_cts_job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_chain.sv" -match "*'prm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_chain.sv" -match "*'seq_cts_word_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_chain.sv" -match "*'fb_word_i'*"
// Lane 1 has no tree sequencer, so the sequencer's command ready of lane 1 has no receiver.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster.sv" -match "*'cts_seq_cmd_ready'*"
// The sampler takes the parameter fields it runs on; the reserved bytes and reserved format
// bits are checked zero by the queue manager's decode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_sampler.sv" -match "*'params_i'*"
// The job decode reads only the leaf count of the TREE parameters (the lane rule of a tree).
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cluster_dec.sv" -match "*'tree_prm'*"
// The cluster checker reads only the leaf count of the TREE parameters (the lane rule).
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cluster_chk.sv" -match "*'job_tp'*"
// The dispatcher checker reads only the leaf count of a job's TREE parameters (the small-tree
// pairing class).
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_disp_chk.sv" -match "*'offer_tp'*"
