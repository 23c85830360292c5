-GNUM_CORES=1
-GNUM_QUEUES=2
-GNUM_CONTEXTS=4
-GNUM_KEYS=2
-GAXI_DATA_W=64
-GRD_OUTSTANDING=2
-GRD_BUF_BYTES=512
-GWR_OUTSTANDING=2
-GPREFETCH_PER_QUEUE=4
-GTREE_STACK_ENTRIES=64
-GDISPATCH_WINDOW=4
