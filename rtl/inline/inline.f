hce_inline_pkg.sv
hce_inline_buf.sv
hce_inline_ing.sv
hce_inline_ptab.sv
hce_inline_egr.sv
hce_inline_rd.sv
hce_inline_dgst.sv
hce_inline.sv
hce_inline_route.sv
hce_inline_erst.sv
