`verilator_config
// Status outputs of common cells that a DMA unit does not need (FIFO occupancy, the ready of a
// FIFO whose room is guaranteed by credits) are left open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/hce_*.sv"
// The DMA package holds the payloads of the read and write sides; each module uses some of its
// limits only.
lint_off -rule UNUSEDPARAM -file "*rtl/dma/hce_dma_pkg.sv"
// The AXI4 port checker keeps a transaction model (queues and counters updated in order within
// one clock event); blocking assignments there are intended, the checker is not RTL.
lint_off -rule BLKSEQ -file "*dv/assert/hce_axi4_mgr_chk.sv"
