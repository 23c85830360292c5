AXI4 manager port
=================

The engine has one AXI4 manager port (``m_axi_*``), driven by ``hce_axi_mux``. Data width
AXI_DATA_W (64 or 128), 48-bit addresses, 6-bit IDs. Every burst is INCR with full-width beats
(AxSIZE = log2(AXI_DATA_W / 8)), beat-aligned, at most 16 beats and never across a 4 KiB
boundary. AxCACHE = 0011, AxPROT = 000, AxLOCK = 0, AxQOS = 0. Every channel passes a register
in the mux (one cycle each way).

ID map
------

ID bits 5:4 are the class, bits 3:0 the index within the class.

=====  ===================================  ==========================================
Class  Reads                                Writes
=====  ===================================  ==========================================
0      read DMA, index = reorder-buffer     write DMA data, index = write slot
       slot (0..15)                         (0..WR_OUTSTANDING-1)
1      descriptor reads, index = queue      completion records, index = queue
2      spill reads, index = core            spill writes, index = core
3      reserved: never issued; a response   reserved: never issued; a response is
       is accepted and dropped              accepted and dropped
=====  ===================================  ==========================================

Outstanding transactions
------------------------

=====================  =========================================================  =========
Client                 Bound                                                      Class
=====================  =========================================================  =========
read DMA               RD_OUTSTANDING bursts (AR issued, RLAST not received)      0
queue manager          PREFETCH_PER_QUEUE descriptor bursts per queue at most     1
spill reads            one per core                                               2
write DMA              WR_OUTSTANDING bursts (AW issued, BRESP not received)      0
completion writer      one record per queue                                       1
spill writes           one per core                                               2
=====================  =========================================================  =========

Each client enforces its own bound; the bound AXI4 manager checker (``hce_axi4_mgr_chk``)
checks them per class with the mux's parameters.

Ordering rules as implemented
-----------------------------

* AR: round robin among the read DMA, the queue manager and the spill reads; AW: round robin
  among the write DMA, the completion writer and the spill writes. A granted request is held in
  the mux register until the port takes it.
* W: the index of each granted AW client enters a W-order FIFO (8 entries; AW waits when it is
  full). W beats are taken only from the client at its head until WLAST, so the W beats of one
  burst are never interleaved with another burst's and follow AW order. A client offers W beats
  only for bursts whose AW it has issued, and every client has the whole burst buffered before it
  issues AW, so W never waits on a client's data. W may reach the port in the same cycle as its
  AW, or before it when AWREADY is low.
* R: beats of different IDs may interleave and come in any order across IDs; beats of one ID
  must follow AR order (AXI4). The mux routes each beat by its class. The read DMA always
  accepts (every burst owns its reorder-buffer slot and lands in place); the queue manager and
  spill clients may stall R, which stalls the whole R channel.
* B: routed by class. The write DMA always accepts; the completion writer stalls B only while an
  error-log record is due and its register is full.
* Data before completion: a completion record is issued only after the BRESP of every data burst
  of its job (the write DMA counts them per job), and a queue's CQ tail moves only on the
  record's own OKAY BRESP.
* Responses: SLVERR and DECERR are treated alike. On a data read they poison the data
  (DATA_BUS); on a descriptor read DESC_BUS; on a data write the job ends WRITE_BUS; on a record
  write the queue halts. EXOKAY counts as OKAY.

Port checker
------------

``dv/assert/hce_axi4_mgr_chk.sv``, bound on the mux by ``dv/assert/hce_dma_bind.sv``: valid and
payload held until ready on AR, AW, W (manager) and R, B (subordinate); burst shape (INCR, full
width, beat-aligned, AxLEN <= 15, inside 4 KiB); W beat count and WLAST per AW, in AW order,
with W allowed ahead of AW; outstanding reads and writes per class within the bounds above;
R and B only for outstanding IDs, B only after the burst's last W beat, R beats per ID in AR
order with RLAST on the right beat.
