AXI4 manager port
=================

The engine has one AXI4 manager port (``m_axi_*``), driven by ``hce_axi_mux``. Data width
AXI_DATA_W (64 or 128), 48-bit addresses, 6-bit IDs. Every burst is INCR with full-width beats
(AxSIZE = log2(AXI_DATA_W / 8)), beat-aligned, at most 16 beats and never across a 4 KiB
boundary. AxCACHE = 0011, AxPROT = 000, AxLOCK = 0, AxQOS = 0. AR, AW and W leave the engine
from registers in the mux (one cycle). R and B are routed to the clients by ID class through a
fall-through hold register each (each client registers what it takes): RREADY and BREADY are
the flops "hold register empty", so no port output depends on a port input in the same cycle
(the AXI rule against combinational paths between the inputs and outputs of an interface). While
the hold register is empty a response passes to its client in the cycle it arrives; in this
build every read client and the write DMA always accept, so RREADY is always high and BREADY is
low only after a completion-record response the completion writer could not take (below).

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
  full). W beats are taken only from the client at its head until WLAST or, while the FIFO is
  empty, from the client granted AW in the same cycle (a one-beat burst that completes in its
  grant cycle does not enter the FIFO). The W beats of one burst are therefore never
  interleaved with another burst's and follow AW order, and a burst's first beat enters the W
  register together with its AW. Every client has the whole burst buffered before it issues AW,
  so W never waits on a client's data. W reaches the port in the same cycle as its AW, or
  before it when AWREADY is low.
* R: beats of different IDs may interleave and come in any order across IDs; beats of one ID
  must follow AR order (AXI4). The mux routes each beat by its class; a beat its client does not
  take in its cycle waits in the hold register (RREADY low until it is taken), which only a
  client that stalls R can cause. Every read client reserves room for a burst before it issues the
  AR and accepts every beat: the read DMA (each burst owns its reorder-buffer slot and lands in
  place) and the queue manager (each descriptor beat has its prefetch slot); a spill client must
  do the same. A descriptor beat therefore never holds up data beats behind it. The port
  checker asserts RREADY whenever RVALID is high.
* B: routed by class through the B hold register. The write DMA always accepts; the completion
  writer refuses a response only while an error-log record is due and its error register is
  full; that response then waits in the hold register and BREADY is low until the completion
  writer takes it (data responses behind it wait too).
* No combinational input-to-output path: checked on the flattened top level of both shipped
  configurations with Yosys (``read_slang``; ``proc; flatten; opt -fast``; then
  ``select -list i:m_axi_* %coe* o:m_axi_* %i`` and ``select -list o:m_axi_* %cie* i:m_axi_*
  %i``, which list the port outputs reached from a port input, and the inputs reaching an
  output, through combinational cells only): both lists are empty.
* Data before completion: a completion record is issued only after the BRESP of every data burst
  of its job (the write DMA counts them per job), and a queue's CQ tail moves only on the
  record's own OKAY BRESP.
* Responses: SLVERR and DECERR are treated alike. On a data read they poison the data
  (DATA_BUS); on a descriptor read DESC_BUS; on a data write the job ends WRITE_BUS; on a record
  write the queue halts. EXOKAY counts as OKAY.

Reset
-----

``aresetn`` resets the whole port: the mux's port registers and every client's tracking. An
``eresetn`` alone resets every client (the whole aclk domain follows either reset, integration
guide, Resets) but not the port, which the SoC interconnect, not reset, still drives. The mux's
port registers (AR, AW and W registers, W-order FIFO with the client and AxLEN of each accepted
AW, W beat counter, R and B hold registers, read and write outstanding counters) are reset by
the port reset (``aresetn`` only), and the internal aclk reset sets a drain flag in the mux at
once. While the flag is set:

* no AR or AW is granted to a client; an AR or AW already offered on the port stays offered,
  unchanged, until its handshake; an AR granted but not yet offered (in the register's skid
  entry) is dropped;
* the W beats still owed for every accepted AW are sent with WSTRB 0 and the WLAST its AxLEN
  calls for, so nothing of a dropped job lands in memory after the reset; a W beat already
  offered keeps its data and strobes until WREADY (AXI4 forbids changing it);
* every R beat and B response is taken (RREADY and BREADY high) and dropped; no client sees it.

The flag clears once no read or write is outstanding, no AR, AW or W is offered and no W beat
is owed; only then can new transactions start, so a response never reaches a client that did
not issue its transaction. The drain lasts as long as the slowest response outstanding at the
reset. The AXI4 manager checker is bound on the port reset, so it checks the port across an
engine-only reset. Known limit: an AW granted but not yet offered at the reset (the AW
register's skid entry, filled only while AWREADY is low) is still sent after the reset, with its
W beats carrying WSTRB 0.

Port checker
------------

``dv/assert/hce_axi4_mgr_chk.sv``, bound on the mux by ``dv/assert/hce_dma_bind.sv``: valid and
payload held until ready on AR, AW, W (manager) and R, B (subordinate); burst shape (INCR, full
width, beat-aligned, AxLEN <= 15, inside 4 KiB); W beat count and WLAST per AW, in AW order,
with W allowed ahead of AW; outstanding reads and writes per class within the bounds above;
RREADY high whenever RVALID is (parameter ``R_ALWAYS_READY``, set by the bind);
R and B only for outstanding IDs, B only after the burst's last W beat, R beats per ID in AR
order with RLAST on the right beat.
