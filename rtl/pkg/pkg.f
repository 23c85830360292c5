hce_pkg.sv
