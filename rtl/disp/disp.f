hce_disp_pkg.sv
hce_disp_win.sv
hce_disp_sel.sv
hce_disp_res.sv
hce_disp_issue.sv
hce_dispatcher.sv
hce_rdcmd_arb.sv
hce_vfy_route.sv
hce_out_arb.sv
hce_eng_regs.sv
hce_ras_evt_arb.sv
hce_vfy_cmp.sv
