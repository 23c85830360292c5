[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang hce_pkg.sv hce_disp_pkg.sv hce_disp_win.sv hce_disp_order_formal.sv --top hce_disp_order_formal
prep -top hce_disp_order_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/disp/hce_disp_pkg.sv
../../rtl/disp/hce_disp_win.sv
hce_disp_order_formal.sv
