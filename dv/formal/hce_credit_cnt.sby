[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang hce_credit_cnt.sv hce_credit_cnt_formal.sv --top hce_credit_cnt_formal
prep -top hce_credit_cnt_formal

[files]
../../rtl/common/hce_credit_cnt.sv
hce_credit_cnt_formal.sv
