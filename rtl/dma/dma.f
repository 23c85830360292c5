hce_dma_pkg.sv
hce_rdma_split.sv
hce_rdma_out.sv
hce_rdma_rel.sv
hce_rdma.sv
hce_wdma_gather.sv
hce_wdma.sv
hce_cplw.sv
hce_axi_guard.sv
hce_axi_rsp_route.sv
hce_axi_rd_mux.sv
hce_axi_wr_mux.sv
hce_axi_mux.sv
