hce_ecc_pkg.sv
hce_sync_2ff.sv
hce_rst_sync.sv
hce_pulse_sync.sv
hce_req_ack_sync.sv
hce_async_fifo.sv
hce_sync_fifo.sv
hce_skid_buf.sv
hce_rr_arb.sv
hce_wrr_arb.sv
hce_credit_cnt.sv
hce_secded_enc.sv
hce_secded_dec.sv
hce_ecc_ram_1p.sv
hce_ecc_ram_2p.sv
hce_scrub_ctl.sv
hce_inj_regs.sv
