// hce_cluster_bind: binds the core-cluster checker into every hce_cluster instance.
// Function : hce_cluster_chk on the cluster's ports and on the internal channels between the
//            sequencer, padding unit, controller, core and squeeze (connected by name), and the
//            one-hot source select of the output register in hce_cluster_out.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, hce_hs_chk, hce_onehot_chk and hce_cluster_chk.

// The lane control's padding hold and kill of the squeeze words are internal to the cluster
// controller (hce_cluster_lanes): connected by hierarchical name.
bind hce_cluster hce_cluster_chk #(
    .AXI_DATA_W(AXI_DATA_W)
) u_cluster_chk (
    .lane_pad_wait(u_lanes.lane_pad_wait),
    .lane_drop    (u_lanes.lane_drop),
    .*
);

// One source loads the cluster's output register per cycle (one-hot select of the two STATUS
// registers, the squeeze unit and the tree sequencer).
bind hce_cluster_out hce_onehot_chk #(
    .N(hce_pkg::LANES + 2)
) u_out_src_onehot (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i ({pick_cts, pick_sqz, pick_status})
);
