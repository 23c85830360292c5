[options]
mode cover
depth 24
multiclock on

[engines]
smtbmc yices

[script]
read_slang hce_tech_sync_cell.sv hce_sync_2ff.sv hce_async_fifo.sv hce_async_fifo_formal.sv --top hce_async_fifo_formal
prep -top hce_async_fifo_formal

[files]
../../rtl/tech/hce_tech_sync_cell.sv
../../rtl/common/hce_sync_2ff.sv
../../rtl/common/hce_async_fifo.sv
hce_async_fifo_formal.sv
