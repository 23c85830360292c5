[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang hce_rr_arb.sv hce_rr_arb_formal.sv --top hce_rr_arb_formal
prep -top hce_rr_arb_formal

[files]
../../rtl/common/hce_rr_arb.sv
hce_rr_arb_formal.sv
