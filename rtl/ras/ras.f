hce_ras_lock.sv
hce_ras.sv
