[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang hce_pkg.sv hce_dma_pkg.sv hce_rr_arb.sv hce_sync_fifo.sv hce_skid_buf.sv hce_cplw.sv hce_cplw_tail_formal.sv --top hce_cplw_tail_formal
prep -top hce_cplw_tail_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/dma/hce_dma_pkg.sv
../../rtl/common/hce_rr_arb.sv
../../rtl/common/hce_sync_fifo.sv
../../rtl/common/hce_skid_buf.sv
../../rtl/dma/hce_cplw.sv
hce_cplw_tail_formal.sv
