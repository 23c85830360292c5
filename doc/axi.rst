AXI4 manager port
=================

The engine has one AXI4 manager port (``m_axi_*``), driven by ``hce_axi_mux``
(``rtl/dma/hce_axi_mux.sv``), which holds the read-channel mux ``hce_axi_rd_mux`` (AR
arbitration and port register, R routing), the write-channel mux ``hce_axi_wr_mux`` (AW
arbitration and port register, W-order FIFO and W port register, B routing) and the port guard
``hce_axi_guard`` (reset handshake, outstanding counts, drain flag). Data width
AXI_DATA_W (64 or 128), 48-bit addresses, 6-bit IDs. Every burst is INCR with full-width beats
(AxSIZE = log2(AXI_DATA_W / 8)), beat-aligned, at most 16 beats and never across a 4 KiB
boundary. AxCACHE = 0011, AxPROT = 000, AxLOCK = 0, AxQOS = 0. AR, AW and W leave the engine
from registers in the mux (one cycle). R and B are routed to the clients by ID class through a
fall-through hold register each, one response-router cell (``hce_axi_rsp_route``, parameterized
by the payload width: the R beat with its data, or the B response; the ID in the payload's top
bits, its class in the top two) instantiated once in each mux (each client registers what it
takes): RREADY and BREADY are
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
2      none: spill reads are class 0 reads  spill writes of the write DMA,
       of the read DMA; a response is       index = core
       accepted and dropped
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
spill reads            within the read DMA's bound (ordinary read commands)       0
write DMA              WR_OUTSTANDING bursts (AW issued, BRESP not received)      0
completion writer      CPL_PER_QUEUE (4) records per queue, CPL_OUTSTANDING (8)   1
                       in all (AW issued, BRESP not received)
spill writes           SPILL_PER_CORE (4) per core, issued by the write DMA       2
                       beside its WR_OUTSTANDING data bursts
=====================  =========================================================  =========

Each client enforces its own bound; the bound AXI4 manager checker (``hce_axi4_mgr_chk``)
checks them per class with the mux's parameters.

Ordering rules as implemented
-----------------------------

* AR: round robin among the read DMA (spill reads included) and the queue manager; AW: round
  robin among the write DMA (spill writes included) and the completion writer. The mux's own
  spill clients are tied idle in ``hce_bus_dma``. A granted request is held in the mux register
  until the port takes it.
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
  place) and the queue manager (each descriptor beat has its prefetch slot). A descriptor beat
  therefore never holds up data beats behind it. The port checker asserts RREADY whenever RVALID
  is high.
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
  record's own OKAY BRESP. The records of one queue share one AWID (``{IDC_DESC, queue}``), so
  their BRESPs return in issue order and the tail moves in order; records of different queues
  and data writes complete in any order.
* Responses: SLVERR and DECERR are treated alike. On a data read they poison the data
  (DATA_BUS); on a descriptor read DESC_BUS; on a data write the job ends WRITE_BUS; on a record
  write the queue halts. EXOKAY counts as OKAY.

Reset
-----

``aresetn`` resets the whole port at once: the mux's port registers, the port guard and every
client. ``eresetn`` alone resets every client (the whole aclk domain and the eclk domain follow
it, integration guide, Resets) but not the port, which the SoC interconnect, not reset, still
drives; it acts as a reset request that the port guard serves before any internal reset
asserts:

1. ``hce_reset`` samples ``eresetn`` in the aclk domain through a two-flop synchronizer
   (``hce_sync_2ff``, on the port reset); the request reaches the port guard 2 to 3 aclk edges
   after ``eresetn`` falls.
2. The guard (``hce_axi_guard``, flops on the port reset only) latches the request in its stop
   flag: from the next cycle no AR or AW is granted to a client. Everything already granted
   finishes normally, as the clients are still running: an AR or AW in a port register (offered,
   or granted and waiting in the skid entry) is offered until its handshake, the W beats of every
   granted AW are taken from their client (each client holds a burst's beats before it asks for
   AW) and sent with their strobes, and R and B still reach the clients.
3. When no granted AW has a W beat left to take from its client (W-order FIFO empty) and
   every granted AR and AW and every W beat taken from a client is offered on the port (no skid
   entry of the AR, AW or W port register is full), the guard sets its acknowledge flop. From
   then on nothing that belongs to the clients is left inside the port registers except what
   the port is already offering.
4. The acknowledge is the aclk domain's reset request in ``hce_reset``: the internal aclk reset
   (``hce_rst_sync``) asserts right after that aclk edge, driven by a flop, so it is timed like
   any aclk path and no port register samples a signal that the reset is changing. The eclk
   reset synchronizer takes the internal aclk reset as an input, so the eclk domain enters reset
   with it and both sides of every crossing are in reset together.
5. With the internal reset asserted the mux's drain flag is set: no AR or AW is granted, every R
   beat and B response is taken (RREADY and BREADY high) and dropped, and an AR or AW or W beat
   already offered on the port stays offered unchanged until its handshake. No W beat is owed by a
   client and no AR or AW waits unoffered in a skid entry, so no strobe-less beat is sent and no
   request is dropped (the drain keeps both rules as a safeguard: owed beats would carry WSTRB 0
   and a skid AR would be dropped). The port rules of a reset (responses of earlier transactions
   dropped, no new request before they are in) apply from the acknowledge on.
6. The acknowledge holds until the request has dropped (``eresetn`` high again, synchronized),
   for at least one cycle. Then it and the stop flag clear, the internal aclk reset releases two
   aclk edges later and the eclk reset two eclk edges after that. The drain flag clears once no
   read or write issued before the reset is outstanding and nothing is offered; only then can
   new transactions start, so a response never reaches a client that did not issue its
   transaction.

Latency from ``eresetn`` falling to the internal resets asserting: 3 aclk cycles (synchronizer
and stop flag) plus the cycles the port needs to take what was granted, plus 1 (acknowledge):
at most 16 data beats of the write DMA (its W FIFO) and 4 record beats of the completion writer
(two records) are owed, and at most one AR and one AW wait in the skid entries, so with AWREADY,
ARREADY and WREADY high it is at most 3 + 20 + 1 = 24 aclk cycles (about 48 ns); with the port
stalled it lasts until the interconnect takes those beats and requests.
The drain after the reset lasts as long as the slowest response outstanding at the reset. A
short ``eresetn`` pulse (at least two cycles of the slower clock) is kept by the stop flag and
completes the whole sequence. The AXI4 manager checker is bound on the port reset, so it checks
the port across an engine-only reset.

Verification of the reset sequence: ``test_axi_guard`` (``dv/unit/wdma``, three request points,
the acknowledge 4 to 12 cycles after the request in the main configuration with AW and W
stalled about half of the time) checks steps 2 to 6 at the port; the top-level
``test_ereset_port`` and ``test_reset_under_traffic`` (``make -C dv/top``) check the port rules
of a reset from the guard's acknowledge on, with the memory still answering. Both drop the
jobs in flight at the acknowledge, not at ``eresetn``: a write burst granted before the request
may still complete with its data in between (step 2) and is checked against its job's buffer;
any write issued after the acknowledge must go to a live buffer or ring.

Port checker
------------

``dv/assert/hce_axi4_mgr_chk.sv``, bound on the mux by ``dv/assert/hce_dma_bind.sv``: valid and
payload held until ready on AR, AW, W (manager) and R, B (subordinate); burst shape (INCR, full
width, beat-aligned, AxLEN <= 15, inside 4 KiB); W beat count and WLAST per AW, in AW order,
with W allowed ahead of AW; outstanding reads and writes per class within the bounds above;
RREADY high whenever RVALID is (parameter ``R_ALWAYS_READY``, set by the bind);
R and B only for outstanding IDs, B only after the burst's last W beat, R beats per ID in AR
order with RLAST on the right beat.
