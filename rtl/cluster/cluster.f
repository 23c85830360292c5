hce_cluster_pkg.sv
hce_seq.sv
hce_pad.sv
hce_cluster_status.sv
hce_cluster_dec.sv
hce_cluster_kill.sv
hce_cluster_key.sv
hce_cluster_ctrl.sv
hce_cluster_issue.sv
hce_cluster_ctx.sv
hce_cluster.sv
hce_cts_chain.sv
