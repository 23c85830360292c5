`verilator_config
// FIFO occupancy outputs of common cells that a DMA unit does not need are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/hce_*.sv" -match "*'count_o'*"
// A stream's slot FIFO in the release stage is filled only against the stream's credits, so its
// input ready is not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/hce_rdma_rel.sv" -match "*'in_ready_o'*"
// The reorder buffer's scrubber: no initialization sweep (a slot is written before it is read)
// and no corrected-word pulse (the RAM's ECC events count every corrected scrub read).
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/hce_rdma.sv" -match "*'init_done_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/hce_rdma.sv" -match "*'fixed_o'*"
// The DMA package holds the payloads of the read and write sides; each module uses some of its
// limits only (the reason covers every parameter of the package).
lint_off -rule UNUSEDPARAM -file "*rtl/dma/hce_dma_pkg.sv"
// The AXI4 port checker keeps a transaction model (queues and counters updated in order within
// one clock event); blocking assignments there are intended, the checker is not RTL.
lint_off -rule BLKSEQ -file "*dv/assert/hce_axi4_mgr_chk.sv"
