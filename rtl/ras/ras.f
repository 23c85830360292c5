hce_ras.sv
