hce_ctx_arb.sv
hce_ctx_valid.sv
hce_ctx_sweep.sv
hce_ctx_store.sv
