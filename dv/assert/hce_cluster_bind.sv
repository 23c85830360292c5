// hce_cluster_bind: binds the core-cluster checker into every hce_cluster instance.
// Function : hce_cluster_chk on the cluster's ports and on the internal channels between the
//            sequencer, padding unit, controller, core and squeeze (connected by name).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, hce_hs_chk, hce_onehot_chk and hce_cluster_chk.

bind hce_cluster hce_cluster_chk #(.AXI_DATA_W(AXI_DATA_W)) u_cluster_chk (.*);
