`verilator_config
// Tree sequencer (rtl/cluster/hce_cts_tree*.sv) waivers, one reason each.
// The FIFOs of the tree sequencer are written against credits or reservations (child words
// and burst words against the reads in flight, the return order and leaf queues against
// LEAF_AHEAD), so their input ready is never needed; the scrubber's corrected-word pulse is
// not needed either (the RAM's read event counts the word).
lint_off -rule PINCONNECTEMPTY -file "*rtl/cluster/hce_cts_tree_*.sv" -match "*'in_ready_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cluster/hce_cts_tree_stack.sv" -match "*'fixed_o'*"
// The sequencer zeroes the bytes above a word's count and marks the last word of each
// command; the tree sequencer needs only the last flag, the byte count is implied by node_len.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree_rd.sv" -match "*'seq_word_i'*"
// The tree job uses the TREE fields of the job (op, out_len, digest and block sizes belong to
// CHAIN and the controller; the template length fits 8 bits by the decode rules; scratch_addr
// bits 5:0 and above ADDR_W are zero by the decode rules and kept for the address adder).
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree.sv" -match "*'ctrl_cts_job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree.sv" -match "*'tp'*"
// A feedback word is a DATA word of the lane's own job: only its bytes and byte count matter.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree.sv" -match "*'fb_word_i'*"
// The tree sequencer's checker looks only at the job fields and parameters it asserts on (the
// decode rules the unit relies on); it is elaborated wherever the cluster instantiates the
// tree sequencer.
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cts_tree_chk.sv" -match "*'ctrl_cts_job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_cts_tree_chk.sv" -match "*'start_tp'*"
// A core with one tree context shares the output port and the spill sequence with no other
// context (hce_cts_tree_dual connects them): the outputs that tell it are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/cluster/hce_cluster_cts.sv" -match "*'out_busy_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cluster/hce_cluster_cts.sv" -match "*'out_start_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cluster/hce_cluster_cts.sv" -match "*'spill_start_o'*"
// Bank 1's RAS queues of the two-context tree sequencer never fill (bank 1's reads wait while
// one holds an entry; the dual checker asserts it), so their input ready is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree_dual.sv" -match "*'evq_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_cts_tree_dual.sv" -match "*'scq_in_ready'*"
