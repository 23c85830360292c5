hce_cluster_pkg.sv
hce_pad_pkg.sv
hce_seq.sv
hce_pad_cnt.sv
hce_pad_fin.sv
hce_pad_lane.sv
hce_pad_wr.sv
hce_cts_tree_stack.sv
hce_cts_tree_msg.sv
hce_cts_tree_out.sv
hce_cts_tree_rd.sv
hce_cts_tree_ctl.sv
hce_cts_tree.sv
hce_cts_tree_dual.sv
hce_pad.sv
hce_cts_chain.sv
hce_cluster_status.sv
hce_cluster_mid.sv
hce_cluster_midtag.sv
hce_cluster_dec.sv
hce_cluster_kill.sv
hce_cluster_key.sv
hce_cluster_lane.sv
hce_cluster_job.sv
hce_cluster_grant.sv
hce_cluster_evt.sv
hce_cluster_state.sv
hce_cluster_ctrl.sv
hce_cluster_issue.sv
hce_cluster_ctx.sv
hce_cluster_lanes.sv
hce_cluster_out.sv
hce_sampler_pack.sv
hce_sampler.sv
hce_cluster_sqz.sv
hce_cluster_cts.sv
hce_cluster_cg.sv
hce_cluster_msk.sv
hce_cluster.sv
