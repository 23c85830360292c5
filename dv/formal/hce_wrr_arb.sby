[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang hce_wrr_arb.sv hce_wrr_arb_formal.sv --top hce_wrr_arb_formal
prep -top hce_wrr_arb_formal

[files]
../../rtl/common/hce_wrr_arb.sv
hce_wrr_arb_formal.sv
