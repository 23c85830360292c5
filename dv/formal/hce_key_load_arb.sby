[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang hce_pkg.sv hce_rr_arb.sv hce_key_load_arb.sv hce_key_load_arb_formal.sv --top hce_key_load_arb_formal
prep -top hce_key_load_arb_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_rr_arb.sv
../../rtl/csr/hce_key_load_arb.sv
hce_key_load_arb_formal.sv
