hce_reset.sv
hce_eng_cmd_mux.sv
hce_cdc.sv
hce_ent_dist.sv
hce_vfy_fork.sv
hce_eng_top.sv
hce_bus_dma.sv
hce_bus_top.sv
hce_top.sv
