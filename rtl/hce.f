-F pkg/pkg.f
-F tech/tech.f
-F common/common.f
-F inline/inline.f
-F core/core.f
-F cluster/cluster.f
-F csr/csr.f
-F qm/qm.f
-F ras/ras.f
-F ctx/ctx.f
-F key/key.f
-F dma/dma.f
-F disp/disp.f
-F top/top.f
