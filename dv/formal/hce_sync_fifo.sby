[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang hce_sync_fifo.sv hce_sync_fifo_formal.sv --top hce_sync_fifo_formal
prep -top hce_sync_fifo_formal

[files]
../../rtl/common/hce_sync_fifo.sv
hce_sync_fifo_formal.sv
