hce_qm_pkg.sv
hce_qm_decode.sv
hce_qm_desc_buf.sv
hce_qm_fetch.sv
hce_qm_queue.sv
hce_qm_arb.sv
hce_qm_launch.sv
hce_qm.sv
