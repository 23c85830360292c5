../hce_tech_sync_cell.sv
hce_tech_clkgate.sv
../hce_tech_ram_1p.sv
../hce_tech_ram_2p.sv
