-GNUM_CORES=4
-GNUM_QUEUES=8
-GNUM_CONTEXTS=64
-GNUM_KEYS=16
-GAXI_DATA_W=128
-GRD_OUTSTANDING=16
-GRD_BUF_BYTES=4096
-GWR_OUTSTANDING=8
-GPREFETCH_PER_QUEUE=4
-GTREE_STACK_ENTRIES=64
-GDISPATCH_WINDOW=16
-GINLINE_EN=1
-GINLINE_BUF_BYTES=32768
-GINLINE_PKTS=16
