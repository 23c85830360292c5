[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang hce_qm_arb.sv hce_qm_arb_formal.sv --top hce_qm_arb_formal
prep -top hce_qm_arb_formal

[files]
../../rtl/qm/hce_qm_arb.sv
hce_qm_arb_formal.sv
