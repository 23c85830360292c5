`verilator_config
// Padding unit (rtl/cluster/hce_pad*.sv) and its checker: waivers, one reason each.
// String steps do not use the segment-last flag: the recipe lengths end each string.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_pad_lane.sv" -match "*'in_word'*"
// The padding top decodes the lane and kind of a restore write; the lane takes the rest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_pad_lane.sv" -match "*'rs_i'*"
// The recipe's enable flag chooses the first step at the start and is not needed in the lane
// registers afterwards.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cluster/hce_pad_lane.sv" -match "*'rcp_q'*"
// The checker uses only the kind of a restore write and the index and halves of a buffer
// write, not their data (the unit bench checks the bytes).
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_pad_chk.sv" -match "*'ctx_pad_rs_i'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/assert/hce_pad_chk.sv" -match "*'pad_core_bb_wr_o'*"
