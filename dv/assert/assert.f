hce_hs_chk.sv
hce_fifo_chk.sv
hce_credit_chk.sv
hce_onehot_chk.sv
hce_arb_chk.sv
hce_scrub_chk.sv
hce_common_bind.sv
