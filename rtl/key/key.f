hce_key_slots.sv
hce_key_beat_fifo.sv
hce_key_fetch.sv
hce_key_load.sv
hce_key_store.sv
