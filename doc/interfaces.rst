Unit interfaces
===============

This page lists every channel between the units of Abacus-HCE as the RTL builds it: which unit
drives it, its payload type and width, its clock domain and, where it leaves its domain, the
crossing it goes through. The section *Specified, not built* lists what the architecture
specifies and this release does not build; no channel below exists only on paper. Each unit
page gives the behaviour behind its ports; the Integration page gives the top-level ports.

Conventions
-----------

* Every channel is valid/ready: a word transfers in a cycle with valid and ready both high.
  The driver holds valid and keeps the payload stable until the transfer. Where a channel has
  no ready (a pulse, a level, or a port whose receiver is always ready), the tables say so.
* Payloads are packed structs from the shared package ``hce_pkg`` (``rtl/pkg/hce_pkg.sv``) or,
  for types private to a group of units, from ``hce_disp_pkg`` (engine front end),
  ``hce_dma_pkg`` (read DMA, write DMA and completion writer) and ``hce_cluster_pkg`` (units of
  one core cluster). A struct carries only fixed-width fields, so its width is the same in
  every configuration. Data vectors whose width is a top-level parameter (AXI data and
  strobes) travel beside the struct as separate ports.
* Widths below are ``$bits`` of the type. ``AXI_DATA_W`` is 128 (Datacenter-RoT) or 64
  (Secure-boot); ``NUM_STREAMS = 2 * NUM_CORES``; a read stream is ``{core, lane}``, stream
  ``s = 2 * core + lane``.
* Port names end in ``_i`` or ``_o``; each unit has ``clk_i`` and ``rst_ni`` of its domain
  (``hce_top`` has ``aclk``, ``aresetn``, ``eclk``, ``eresetn``; ``hce_cdc`` and ``hce_reset``
  have one clock and reset per domain). The ports of ``hce_cdc`` carry a domain prefix: ``a_``
  in the aclk domain, ``e_`` in the eclk domain. Nets between units in ``hce_top`` and
  ``hce_eng_top`` are named source_destination_meaning (``qm_cmd_job``, ``cl_arb_out``).
* ``hce_top`` holds the reset structure, the crossings (``hce_cdc``), the engine domain
  (``hce_eng_top``) and the bus domain (``hce_bus_top``: CSR block, RAS unit, queue manager,
  and the DMA group ``hce_bus_dma`` with the read DMA, write DMA, completion writer and AXI
  port mux). Where this page says that ``hce_top`` ties, repacks or discards a bus-domain
  signal, that is done in ``hce_bus_top`` or, for the DMA units, in ``hce_bus_dma``.
* Arrays of queues and streams: single-bit per-queue ports are packed vectors
  (``[NUM_QUEUES-1:0]``); multi-bit per-queue ports (``qcfg``, ``sq_head``, ``inflight``,
  ``cq_tail``) are unpacked arrays (``[NUM_QUEUES]``). The read DMA's per-stream outputs
  ``out_meta_o`` and ``out_data_o`` are unpacked arrays (``[NUM_STREAMS]``); the crossing and
  the engine side use packed arrays (``[NUM_STREAMS-1:0]``), and ``hce_bus_dma`` repacks the read
  DMA's outputs element by element. Per-core and per-lane ports of the engine are packed
  (``[NUM_CORES-1:0]``, ``[LANES-1:0]``, lane 0 in the low bits).

Payload types
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - Type
     - Package
     - Bits
     - Content
   * - ``hce_qcfg_t``
     - ``hce_pkg``
     - 138
     - one queue's configuration: SQ and CQ base, ring sizes, enable, halt policy, WRR
       weight, software SQ tail and CQ head
   * - ``hce_axi_ax_t``
     - ``hce_pkg``
     - 65
     - AXI AR or AW of one client: ID (class and index), address, length, size
   * - ``hce_axi_r_t``
     - ``hce_pkg``
     - 9
     - AXI R side channel: ID, response, last (data beside it)
   * - ``hce_axi_b_t``
     - ``hce_pkg``
     - 8
     - AXI B: ID, response
   * - ``hce_job_t``
     - ``hce_pkg``
     - 535
     - launched job: job id, queue, SQ index, validated 64-byte descriptor
   * - ``hce_eng_cmd_t``
     - ``hce_disp_pkg``
     - 544
     - engine command in the job FIFO: kind (JOB or ABORT), queue mask of an abort
       (``MAX_QUEUES`` bits), the job
   * - ``hce_jt_entry_t``
     - ``hce_pkg``
     - 132
     - job-table entry: queue, SQ index, tag, destination, resolved output length, interrupt
       request
   * - ``hce_direct_cpl_t``
     - ``hce_pkg``
     - 75
     - completion fields: queue, SQ index, tag, status, detail
   * - ``hce_job_cpl_t``
     - ``hce_dma_pkg``
     - 112
     - job completion after the last data BRESP: job id, interrupt request, output bytes,
       ``hce_direct_cpl_t``
   * - ``hce_err_rec_t``
     - ``hce_pkg``
     - 79
     - error-log record: status, queue, SQ index, tag, RAM id, address or detail
   * - ``hce_ecc_evt_t``
     - ``hce_pkg``
     - 18
     - one ECC or parity event: corrected, uncorrectable, address (a pulse: the event is
       valid while ``corr`` or ``uncorr`` is set)
   * - ``hce_ecc_inj_t``
     - ``hce_pkg``
     - 18
     - injection request: arm, double, two code-bit indexes
   * - ``hce_ras_evt_t``
     - ``hce_pkg``
     - 24
     - RAS event of the engine domain: RAM id, core, ``hce_ecc_evt_t``
   * - ``hce_csr_req_t``
     - ``hce_pkg``
     - 51
     - forwarded CSR access: byte address (14 bits), write, data, strobes
   * - ``hce_csr_rsp_t``
     - ``hce_pkg``
     - 33
     - its response: read data, error (SLVERR)
   * - ``hce_key_load_t``
     - ``hce_pkg``
     - 536
     - key load or zeroize: slot, length, policy, 512 key bits
   * - ``hce_core_job_t``
     - ``hce_pkg``
     - 361
     - job for one lane of a core: retry and residency bits, job id, lane, operation,
       algorithm, flags, context and key slot, source and auxiliary ranges, resolved output
       length, CHAIN/TREE/SAMPLE parameters
   * - ``hce_rd_cmd_t``
     - ``hce_pkg``
     - 87
     - read command: stream, job id, address, byte length (at least 1)
   * - ``hce_rd_meta_t``
     - ``hce_pkg``
     - 8
     - read-beat side channel: valid bytes from byte 0, last beat of the command, poison,
       bus error (data beside it)
   * - ``hce_out_word_t``
     - ``hce_pkg``
     - 98
     - output word: kind (DATA or STATUS), job id, 64 data bits, byte count, burst end,
       status, detail
   * - ``hce_core_cmd_t``
     - ``hce_pkg``
     - 9
     - unified-core command: operation, lane mask, algorithm
   * - ``hce_bb_wr_t``
     - ``hce_pkg``
     - 71
     - block-buffer write: word index, half mask, 64 data bits
   * - ``hce_sqz_cmd_t``
     - ``hce_pkg``
     - 26
     - squeeze command: job id, lane, algorithm, skip, byte count, last chunk
   * - ``hce_seq_job_t``
     - ``hce_cluster_pkg``
     - 149
     - sequencer job: job id, auxiliary and source ranges
   * - ``hce_pad_job_t``
     - ``hce_cluster_pkg``
     - 59
     - padding job: algorithm, plain-SHAKE and empty-source flags, prefix recipe
   * - ``hce_byte_word_t``
     - ``hce_cluster_pkg``
     - 69
     - 64-bit word of a byte stream: data, byte count, segment last
   * - ``hce_key_word_t``
     - ``hce_cluster_pkg``
     - 70
     - key-port word: lane, ``hce_byte_word_t``

Build status
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - In this release
   * - Job path: CSR block, queue manager, engine command mux, job FIFO, dispatcher, core
       clusters, read-command FIFO, read DMA, read-data FIFOs, output arbiter, output FIFO,
       write DMA, completion writer, AXI port mux
     - built; every channel in the sections below
   * - CSR crossing, engine registers, RAS log and counters, RAS event FIFO, injection into
       the read reorder buffer, the descriptor buffer, the context store and the state-bank
       parity, scrubbing of the read reorder buffer, the descriptor buffer and the context
       store
     - built
   * - Context store, multi-part sessions, dispatcher lane pairing, refill, context residency
       and the parity retry
     - built; see *Engine channels for pairing, retry, sessions and the RAS paths*
   * - Key sideband port, CSR key load, key-load arbiter and FIFO, key store, the clusters'
       key use (HMAC, KMAC, KMACXOF)
     - built; see *Key sideband port* and *Chain, tree, key and MAC channels*
   * - Chain sequencer per lane, tree sequencer on lane 0 with its node stack and spill, RAS
       scrubbing and injection of the key store and node stacks
     - built; see *Chain, tree, key and MAC channels*; what is still not built is in
       *Specified, not built*

aclk domain
-----------

CSR block and queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - queue configuration
     - ``hce_csr.qcfg_o`` -> ``hce_qm.qcfg_i``, ``hce_cplw.qcfg_i``
     - ``hce_qcfg_t [NUM_QUEUES]`` (138 each)
     - level, no ready
   * - doorbell, CQ head write, restart, abort
     - ``hce_csr.sq_tail_wr_o``, ``cq_head_wr_o``, ``restart_o``, ``abort_o`` ->
       ``hce_qm`` ``*_i`` of the same name
     - ``[NUM_QUEUES-1:0]`` each
     - one-cycle pulses, no ready
   * - engine enable
     - ``hce_csr.eng_enable_o`` -> ``hce_qm.eng_enable_i``
     - 1
     - level
   * - queue state
     - ``hce_qm.sq_head_o``, ``halted_o``, ``inflight_o``, ``idle_o`` -> ``hce_csr`` ``*_i``
     - ``[RING_IDX_W-1:0]`` (12) per queue, ``[NUM_QUEUES-1:0]``, 8 bits per queue, 1
     - levels
   * - CQ tails
     - ``hce_cplw.cq_tail_o`` -> ``hce_csr.cq_tail_i``, ``hce_qm.cq_tail_i``
     - 12 bits per queue
     - level; a tail moves no later than the matching ``cw_cpl_done`` pulse

Queue manager to the engine and the completion path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - launched jobs
     - ``hce_qm.job_*_o`` -> ``hce_eng_cmd_mux.job_*_i``
     - ``hce_job_t`` (535)
     - valid/ready
   * - engine abort
     - ``hce_qm.eng_abort_valid_o``, ``eng_abort_ready_i``, ``eng_abort_mask_o`` ->
       ``hce_eng_cmd_mux.abort_*``
     - ``[NUM_QUEUES-1:0]`` queue mask
     - valid/ready; sent once the launch stage holds no job of the aborted queues
   * - engine commands
     - ``hce_eng_cmd_mux.cmd_*_o`` -> job FIFO (``hce_cdc.a_cmd_*``)
     - ``hce_eng_cmd_t`` (544)
     - valid/ready; an abort wins over a job offered in the same cycle, and a word offered to
       the full FIFO stays chosen until taken. The abort is ordered behind every job launched
       before it, so it finds each of them in the dispatcher's window or on a core.
   * - job-table write
     - ``hce_qm.jt_wr_valid_o``, ``jt_wr_job_id_o``, ``jt_wr_entry_o`` -> ``hce_wdma``
       ``jt_wr_*_i``
     - job id (4), ``hce_jt_entry_t`` (132)
     - pulse in the cycle the job transfers on ``job_o``; no ready
   * - direct completions
     - ``hce_qm.dcpl_*`` -> ``hce_cplw.dcpl_*``
     - ``hce_direct_cpl_t`` (75)
     - valid/ready; DESC_INVALID, DESC_BUS, DESC_ECC, ABORTED before launch
   * - completion-writer events
     - ``hce_cplw.cw_job_free_*``, ``cw_cpl_done_*``, ``cw_err_*``, ``cw_halt_*`` ->
       ``hce_qm.cw_*_i``
     - job id (4) or queue (3) with each valid
     - one-cycle pulses, no ready: job id reusable; one CQ reservation released; non-OK
       record written (apply the queue's policy); record write failed (halt the queue)

Write DMA and completion writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - output words
     - output FIFO (``hce_cdc.a_out_*``) -> ``hce_wdma.out_*``
     - ``hce_out_word_t`` (100)
     - valid/ready
   * - job completion
     - ``hce_wdma.job_cpl_*_o`` -> ``hce_cplw.job_cpl_*_i``
     - ``hce_job_cpl_t`` (112)
     - valid/ready; offered only after the job's STATUS word and every data BRESP of the
       job; the status is WRITE_BUS when a data BRESP failed
   * - CQ interrupt
     - ``hce_cplw.cq_irq_o`` -> ``hce_csr.cq_irq_i``
     - ``[NUM_QUEUES-1:0]``
     - one-cycle pulse after the record's BRESP, when the job asked for it
   * - error-log records
     - ``hce_cplw.err_rec_*`` -> ``hce_csr.err_rec_*``
     - ``hce_err_rec_t`` (79)
     - valid/ready; the CSR block is always ready (a record that finds the log full is
       dropped and sets the overflow flag)

The write DMA holds the job table (indexed by job id); the completion writer has no job-table
port and takes the completion fields from ``hce_job_cpl_t``.

Read DMA
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - read commands
     - read-command FIFO (``hce_cdc.a_rd_cmd_*``) -> ``hce_rdma.cmd_*``
     - ``hce_rd_cmd_t`` (96)
     - valid/ready
   * - spill BRESP count
     - ``hce_wdma.spill_done_cnt_o`` -> ``hce_rdma.spill_done_cnt_i`` (in ``hce_bus_dma``)
     - ``[NUM_CORES-1:0][7:0]``
     - level, a register of the write DMA; wraps at 256; a spill read waits until
       ``spill_seq_ok`` of its core's count
   * - read data per stream
     - ``hce_rdma.out_valid_o[s]``, ``out_ready_i[s]``, ``out_meta_o[s]``, ``out_data_o[s]``
       -> read-data FIFO ``s`` (``hce_cdc.a_rd_*``)
     - ``hce_rd_meta_t`` (8) + ``AXI_DATA_W``
     - valid/ready per stream; bytes packed from byte 0, ``last`` on the final beat of each
       command, poison with the data

AXI port mux clients
~~~~~~~~~~~~~~~~~~~~

Each client gives the full AXI ID (class in bits 5:4, index in bits 3:0); the mux adds the
fixed AxBURST, AxCACHE, AxPROT, AxLOCK and AxQOS values and drives ``m_axi_*``. R and B return
to the client named by the ID class. Every client channel is valid/ready and registered in
the mux.

.. list-table::
   :header-rows: 1
   :widths: 22 20 30 28

   * - Client
     - ID class, index
     - Ports (client side -> mux side)
     - Payload (bits)
   * - read DMA
     - ``IDC_DATA``, reorder-buffer slot
     - ``hce_rdma.ar_*``, ``r_*``, ``r_data_i`` -> ``hce_axi_mux.data_ar_*``,
       ``data_r_*``, ``data_r_data_o``
     - ``hce_axi_ax_t`` (65); ``hce_axi_r_t`` (9) + ``AXI_DATA_W``; the read DMA is always
       ready on R
   * - queue manager
     - ``IDC_DESC``, queue
     - ``hce_qm.desc_ar_*``, ``desc_r_*``, ``desc_r_data_i`` -> ``desc_ar_*``, ``desc_r_*``
     - as above; always ready on R
   * - write DMA
     - ``IDC_DATA``, write slot
     - ``hce_wdma.aw_*``, ``w_valid_o``, ``w_ready_i``, ``w_data_o``, ``w_strb_o``,
       ``w_last_o``, ``b_*`` -> ``data_aw_*``, ``data_w_*``, ``data_b_*``
     - ``hce_axi_ax_t``; ``AXI_DATA_W`` data, ``AXI_DATA_W/8`` strobes, last;
       ``hce_axi_b_t`` (8); always ready on B
   * - completion writer
     - ``IDC_DESC``, queue
     - ``hce_cplw.aw_*``, ``w_*``, ``b_*`` -> ``cpl_aw_*``, ``cpl_w_*``, ``cpl_b_*``
     - as for the write DMA (one or two beats per record, all strobes set); up to 4 records
       per queue and 8 in all in flight; B ready is low only while an error-log record waits
       for the CSR block
   * - spill reads and writes
     - ``IDC_SPILL``, core
     - ``spill_ar_*``, ``spill_r_*``, ``spill_aw_*``, ``spill_w_*``, ``spill_b_*``
     - AR/R and AW/W tied idle in ``hce_bus_dma`` (valid 0, ready 1): spill bursts leave on
       the write DMA's data client with AWID {``IDC_SPILL``, core} and their B comes back on
       ``spill_b_*`` to ``hce_wdma.spill_b_*``; spill reads are class 0 reads of the read DMA
       (see Spill bus path)

CSR block: RAS and key ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAS unit (``hce_ras``) sits inside the CSR block; its ports appear on ``hce_csr``.

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - reorder-buffer events
     - ``hce_rdma.evt_o`` -> ``hce_csr.rdbuf_evt_i``
     - ``hce_ecc_evt_t`` (18)
     - pulse per corrected or uncorrectable read
   * - descriptor-buffer events
     - ``hce_qm.evt_o`` -> ``hce_csr.descbuf_evt_i``
     - ``hce_ecc_evt_t`` (18)
     - pulse
   * - engine RAS events
     - RAS event FIFO (``hce_cdc.a_ras_*``) -> ``hce_csr.ras_evt_*``
     - ``hce_ras_evt_t`` (24)
     - valid/ready; the CSR block is always ready
   * - injection
     - ``hce_csr.inj_o[RAM_RD_BUF]`` -> ``hce_rdma.inj_i``;
       ``inj_o[RAM_DESC_BUF]`` -> ``hce_qm.inj_i``
     - ``hce_ecc_inj_t`` (18) per RAM id, ``[NUM_RAM_IDS-1:0]``
     - level: ``arm`` stays high until the RAM reports the injection
   * - injection applied
     - ``hce_rdma.inj_fired_o``, ``hce_qm.inj_fired_o`` -> ``hce_csr.inj_fired_i`` (bits
       ``RAM_RD_BUF``, ``RAM_DESC_BUF``; the other bits are 0)
     - ``[NUM_RAM_IDS-1:0]``
     - pulse
   * - scrub control
     - ``hce_csr.scrub_o`` -> ``hce_qm.scrub_i``, ``hce_rdma.scrub_i`` (the ``ctrl_i`` of the
       ``hce_scrub_ctl`` of the descriptor buffer and of the read reorder buffer)
     - ``hce_scrub_ctrl_t`` (17)
     - level
   * - scrub reports
     - ``hce_rdma.scrub_uncorr_o``, ``scrub_uncorr_addr_o`` -> ``hce_csr.rdbuf_scrub_valid_i``,
       ``rdbuf_scrub_addr_i``; ``hce_qm.scrub_uncorr_o``, ``scrub_uncorr_addr_o`` ->
       ``hce_csr.descbuf_scrub_valid_i``, ``descbuf_scrub_addr_i``
     - 1 + 16 each
     - pulse: an uncorrectable word found by the scrubber (a no-job error-log record)
   * - per-queue completion events
     - ``hce_cplw.cw_cpl_done_*``, ``cw_err_*`` -> ``hce_csr.cpl_done_*_i``, ``cpl_err_*_i``
       (beside ``hce_qm``)
     - queue (3) with each valid
     - pulses, no ready; counted in ``QREG_CPL_CNT`` / ``QREG_ERR_CNT``
   * - CSR key load and zeroize
     - ``hce_csr.key_load_*_o`` (staging register) -> ``hce_key_load_arb.csr_*``
     - ``hce_key_load_t`` (536)
     - valid/ready; the staging register holds one operation until the arbiter takes it
   * - sideband key port
     - ``hce_top`` ``key_*_i`` -> ``hce_key_load_arb.sb_*`` (in ``hce_bus_top``)
     - ``hce_key_load_t`` (536)
     - valid/ready; ``key_ready_o`` is the arbiter's ``sb_ready_o``
   * - key-load FIFO input
     - ``hce_key_load_arb.fifo_*`` -> ``hce_cdc.a_key_*``
     - ``hce_key_load_t`` (536)
     - valid/ready; round robin of the two sources, stalled grant held
   * - interrupts
     - ``hce_csr.irq_cq_o``, ``irq_err_o`` -> ``hce_top`` outputs
     - ``[NUM_QUEUES-1:0]``, 1
     - levels

Crossings
---------

Every signal between aclk and eclk goes through ``hce_cdc``, which is built from the common
cells only (``hce_async_fifo``: Gray pointers, two-flop synchronizers, first-word
fall-through; ``hce_req_ack_sync``: request/acknowledge with stable data). ``hce_reset``
holds both domains in reset while either reset input is low, as the crossings require.

.. list-table::
   :header-rows: 1
   :widths: 20 10 22 26 22

   * - Crossing
     - Direction
     - aclk side -> eclk side
     - Payload (bits)
     - Cell, depth
   * - job FIFO
     - a -> e
     - ``hce_eng_cmd_mux`` -> ``hce_dispatcher.cmd_*``
     - ``hce_eng_cmd_t`` (544): jobs and engine aborts
     - ``hce_async_fifo``, 4
   * - read-data FIFO, one per stream
     - a -> e
     - ``hce_rdma.out_*[s]`` -> ``hce_cluster`` ``s / 2``, ``rd_*[s mod 2]``
     - ``hce_rd_meta_t`` + ``AXI_DATA_W`` (136 or 72)
     - ``hce_async_fifo``, 8
   * - CSR request
     - a -> e
     - ``hce_csr.csr_req_*`` -> ``hce_eng_regs.req_*``
     - ``hce_csr_req_t`` (51)
     - ``hce_req_ack_sync``
   * - read-command FIFO
     - e -> a
     - ``hce_rdcmd_arb.out_*`` -> ``hce_rdma.cmd_*``
     - ``hce_rd_cmd_t`` (87)
     - ``hce_async_fifo``, 4
   * - output FIFO
     - e -> a
     - ``hce_out_arb.out_*`` -> ``hce_wdma.out_*``
     - ``hce_out_word_t`` (98)
     - ``hce_async_fifo``, 8
   * - CSR response
     - e -> a
     - ``hce_eng_regs.rsp_*`` -> ``hce_csr.csr_rsp_*``
     - ``hce_csr_rsp_t`` (33)
     - ``hce_req_ack_sync``
   * - RAS event FIFO
     - e -> a
     - ``hce_ras_evt_arb.out_*`` -> ``hce_csr.ras_evt_*``
     - ``hce_ras_evt_t`` (24)
     - ``hce_async_fifo``, 4
   * - key-load FIFO
     - a -> e
     - ``hce_key_load_arb.fifo_*`` -> ``hce_key_store.load_*``
     - ``hce_key_load_t`` (536): loads and zeroizes
     - ``hce_async_fifo``, 4

The engine abort has no crossing of its own: it travels in the job FIFO as an
``hce_eng_cmd_t`` of kind ABORT. The CSR block forwards ``REG_KEY_STATUS`` to
``REG_CTX_VALID_HI`` and every offset at or above ``ENG_REG_BASE`` over the CSR crossing, one
access at a time; ``REG_KEY_ZEROIZE`` is a CSR-block register (the key staging register).

eclk domain
-----------

Engine front end
~~~~~~~~~~~~~~~~

``hce_eng_top`` connects the dispatcher, one ``hce_cluster`` per core, the two arbiters, the
engine registers and the RAS event collector.

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver port -> receiver port
     - Payload (bits)
     - Handshake
   * - core jobs
     - ``hce_dispatcher.job_valid_o[c]``, ``job_ready_i[c]``, ``job_o`` ->
       ``hce_cluster`` ``c``, ``job_*``
     - ``hce_core_job_t`` (361), one payload shared by all cores
     - valid/ready; one valid per core, at most one high; the job comes from the issue
       register and is held until the cluster takes it. The cluster's ready depends on the
       offered job's algorithm and lane.
   * - lane state
     - ``hce_cluster.lane_busy_o`` -> ``hce_dispatcher.lane_busy_i[c]``,
       ``hce_eng_regs.cl_lane_busy_i[c]``; ``lane_sha256_o`` -> ``hce_eng_regs`` only
     - ``[LANES-1:0]`` per core
     - levels
   * - lane abort
     - ``hce_dispatcher.abort_o[c]`` -> ``hce_cluster.abort_i``
     - ``[LANES-1:0]`` per core
     - one-cycle pulse from a flop; ends the lane's job with ST_ABORTED
   * - dispatcher status words
     - ``hce_dispatcher.sts_*`` -> ``hce_out_arb.sts_*`` (requester ``NUM_CORES``)
     - ``hce_out_word_t`` (98), kind STATUS, ST_ABORTED
     - valid/ready; for jobs aborted before they ran
   * - read commands
     - ``hce_cluster.rd_cmd_*`` -> ``hce_rdcmd_arb.cl_*[c]``
     - ``hce_rd_cmd_t`` (87)
     - valid/ready; round robin, a stalled offer keeps its grant
   * - read data
     - read-data FIFO ``s`` -> ``hce_cluster`` ``s / 2``: ``rd_valid_i``, ``rd_ready_o``,
       ``rd_meta_i``, ``rd_data_i`` (``[2c +: 2]`` of the per-stream arrays)
     - ``hce_rd_meta_t`` (8) + ``AXI_DATA_W`` per lane
     - valid/ready per lane
   * - cluster output words
     - ``hce_cluster.out_*`` -> ``hce_out_arb.cl_*[c]``
     - ``hce_out_word_t`` (98)
     - valid/ready from the cluster's output register; per job its DATA words, then one
       STATUS word; a requester keeps the grant until ``burst_end`` or a STATUS word
   * - STATUS passed
     - ``hce_out_arb.done_valid_o``, ``done_o`` -> ``hce_dispatcher.done_*``,
       ``hce_eng_regs.arb_done_valid_i``
     - ``hce_done_t`` (28): job id, status, detail
     - one-cycle pulse, one cycle after the STATUS word is taken; frees the job's entry
       (``ST_RETRY``: the job runs again)
   * - dispatcher state
     - ``hce_dispatcher`` ``idle_o``, ``issue_pending_o``, ``win_count_o``,
       ``win_valid_o``, ``win_running_o``, ``lane_assigned_o``, ``job_taken_o``,
       ``job_aborted_o`` -> ``hce_eng_regs`` ``disp_*_i``
     - levels and event pulses
     - no ready
   * - state-bank parity events
     - ``hce_cluster.par_evt_o`` -> ``hce_ras_evt_arb.par_evt_i[c]``
     - ``hce_ecc_evt_t`` (18); ``addr`` is the lowest state-bank lane in error
     - registered pulse, no ready; ``corr`` for one parity group of a job lane,
       ``uncorr`` for two or more; the collector keeps every event in a FIFO per source
   * - state-bank parity injection
     - ``hce_eng_regs.par_inj_o[c]`` -> ``hce_cluster.par_inj_i``;
       ``hce_cluster.par_inj_fired_o`` -> ``hce_eng_regs.par_inj_fired_i[c]``
     - ``hce_ecc_inj_t`` (18); 1
     - level (``arm`` until fired); pulse
   * - context-store events, injection, scrub, invalidation
     - ``hce_ctx_store.evt_o`` -> ``hce_ras_evt_arb.ctx_evt_i``; store scrub reports ->
       ``ctx_scrub_valid_i``, ``ctx_scrub_addr_i`` (``scrub_uncorr_o``,
       ``scrub_uncorr_addr_o``); ``hce_eng_regs.ctx_inj_o``, ``scrub_o``,
       ``ctx_inval_valid_o``, ``ctx_inval_slot_o`` -> store ``inj_i``, ``scrub_i``,
       ``csr_inval_*_i``; store ``inj_fired_o``, ``slot_valid_o`` -> ``hce_eng_regs``
       ``ctx_inj_fired_i``, ``ctx_slot_valid_i``; ``slot_valid_o`` also ->
       ``hce_dispatcher.ctx_slot_valid_i``
     - ``hce_ecc_evt_t``; 1 + 16; ``hce_ecc_inj_t``, ``hce_scrub_ctrl_t``, 1 + 6;
       1, ``[NUM_CONTEXTS-1:0]``
     - pulses and levels, no ready
   * - parity retry events
     - ``hce_dispatcher.retry_evt_valid_o``, ``retry_evt_o`` -> ``hce_ras_evt_arb``
       ``retry_evt_valid_i``, ``retry_evt_i``
     - ``hce_ras_evt_t`` (24)
     - registered pulse, no ready, in the first cycle a retried job is offered to a core, or
       in the first cycle the ST_ABORTED word of a job aborted before its retry ran is in the
       dispatcher's status register
   * - key store ports per cluster
     - ``hce_cluster.key_req_*`` <-> ``hce_key_store.req_*[c]``, ``rsp_*[c]``, ``beat_*[c]``;
       ``hce_key_store.key_kill_o[c]`` -> ``hce_cluster.key_kill_i``
     - ``hce_key_req_t`` (23), ``hce_key_rsp_t`` (24), ``hce_key_beat_t`` (71), ``[LANES]``
     - valid/ready (requests, beats); answers and kills without ready
   * - key-store state, events, injection, scrub
     - ``hce_key_store.slot_valid_o``, ``slot_pending_o`` -> ``hce_eng_regs.key_slot_*_i``;
       ``evt_o``, ``scrub_valid_o``, ``scrub_addr_o`` -> ``hce_ras_evt_arb.key_*_i``;
       ``hce_eng_regs.key_inj_o``, ``scrub_o`` -> store ``inj_i``, ``scrub_i``; store
       ``inj_fired_o`` -> ``hce_eng_regs.key_inj_fired_i``
     - ``[NUM_KEYS-1:0]`` each; ``hce_ecc_evt_t``, 1 + 16; ``hce_ecc_inj_t``,
       ``hce_scrub_ctrl_t``; 1
     - levels and pulses, no ready
   * - node-stack limit and RAS points per cluster
     - ``hce_eng_regs.tree_limit_o[c]``, ``stack_inj_o[c]``, ``scrub_o`` ->
       ``hce_cluster.tree_limit_i``, ``stack_inj_i``, ``stack_scrub_i``;
       ``hce_cluster.stack_inj_fired_o``, ``stack_evt_o``, ``stack_scrub_*_o`` ->
       ``hce_eng_regs.stack_inj_fired_i[c]``, ``hce_ras_evt_arb.stack_*_i[c]``
     - 8; ``hce_ecc_inj_t``, ``hce_scrub_ctrl_t``; 1, ``hce_ecc_evt_t``, 1 + 16
     - levels and pulses, no ready

Inside a core cluster
~~~~~~~~~~~~~~~~~~~~~

These channels stay inside ``hce_cluster``; the Core cluster, Padding and framing, Unified
core and Squeeze pages describe them in full.

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - Channel
     - Driver -> receiver
     - Payload (bits)
     - Handshake
   * - sequencer job
     - ``hce_cluster_ctrl.ctrl_seq_start_o``, ``ctrl_seq_job_o`` -> ``hce_seq``
     - ``[LANES-1:0]`` start, ``hce_seq_job_t`` (149)
     - start pulse in the job's accept cycle
   * - sequencer kill and status
     - ``ctrl_seq_kill_o`` -> ``hce_seq``; ``seq_ctrl_idle_o``, ``seq_ctrl_poison_o``,
       ``seq_ctrl_bus_err_o`` -> controller
     - ``[LANES-1:0]`` each
     - pulses (kill, poison) and levels (idle, bus error with poison)
   * - message words
     - ``hce_seq.seq_pad_*`` -> ``hce_pad.seq_pad_*``
     - ``hce_byte_word_t`` (69) per lane
     - valid/ready per lane; after a kill the sequencer drops the lane's buffered words and
       lowers valid without a transfer, while the padding unit, flushed in the kill cycle,
       takes no word of that lane
   * - padding job and block control
     - controller -> ``hce_pad``: ``ctrl_pad_start_o``, ``ctrl_pad_job_o``,
       ``ctrl_pad_flush_o``, ``ctrl_pad_taken_o``, ``ctrl_pad_hold_o``; ``hce_pad`` ->
       controller: ``pad_ctrl_blk_ready_o``, ``pad_ctrl_blk_final_o``
     - ``hce_pad_job_t`` (59); ``[LANES-1:0]`` each
     - pulses and levels, no ready
   * - key prefix words
     - key store beats (``key_beat_*``) -> ``hce_cluster_key`` -> ``hce_pad.key_pad_*``
     - ``hce_key_word_t`` (70)
     - valid/ready; ``hce_cluster_key`` passes the key store's beats to the padding unit and
       drops those of a killed lane and those marked in error
   * - block-buffer writes
     - ``hce_pad.pad_core_bb_wr_*`` -> ``hce_core.bb_wr_*``
     - ``hce_bb_wr_t`` (71)
     - valid, no ready: the padding unit writes a lane's next block only after
       ``bb_taken_o`` took the previous one and while the lane is not held
   * - core commands
     - controller ``ctrl_core_cmd_*`` -> ``hce_core.cmd_*``; ``hce_core.bb_taken_o``,
       ``busy_o`` -> controller; controller ``ctrl_core_abort_o`` -> ``hce_core.abort_i``
     - ``hce_core_cmd_t`` (9)
     - valid/ready from a register; the core queues one command beyond the running one;
       ``bb_taken_o`` and ``abort_i`` are pulses
   * - core parity
     - ``hce_core.par_err_o``, ``par_grp_o``, ``par_lane_o``, ``par_multi_o`` -> controller
     - per job lane: error, the two groups (halves), lowest bank lane in error
       (``STATE_IDX_W``), two or more groups
     - registered pulses; an aborted lane reports nothing until its next CORE_INIT
   * - digest copy
     - ``hce_core.dig_*`` -> ``hce_squeeze.dig_*``
     - ``[BLK_WORDS-1:0][WORD_W-1:0]`` (21 x 64)
     - valid/ready; SHA-2 H0..H7 or the Keccak rate lanes; the squeeze unit registers it
   * - squeeze commands
     - controller ``ctrl_sqz_cmd_*`` -> ``hce_squeeze.cmd_*``; ``hce_squeeze.done_o`` ->
       controller
     - ``hce_sqz_cmd_t`` (26)
     - valid/ready from a register; ``done_o`` pulses when a command's last word transfers
   * - squeeze and status words
     - ``hce_squeeze.out_*`` and controller ``ctrl_out_status_*`` -> the cluster's output
       register; controller ``ctrl_out_sqz_drop_o`` drops the words of a killed lane
     - ``hce_out_word_t`` (98)
     - valid/ready
   * - save and restore
     - ``hce_core`` ``st_rd_*``, ``st_wr_*``
     - ``STATE_IDX_W`` (5) index, 64-bit data, half mask; block-buffer and word-pair reads
       for a save (see :doc:`units/core`)
     - driven by ``hce_cluster_ctx`` while it owns the idle core (save and restore of a
       session part)

Key sideband port
-----------------

``hce_top`` has the key port of the requirements in the aclk domain:

.. list-table::
   :header-rows: 1
   :widths: 24 10 12 54

   * - Port
     - Dir
     - Bits
     - In this release
   * - ``key_valid_i``, ``key_ready_o``
     - in, out
     - 1, 1
     - valid/ready; ``key_ready_o`` is a flop (the key-load arbiter's sideband input
       register is empty), with no combinational path from ``key_valid_i``; round robin
       with the CSR staging register behind that register
   * - ``key_slot_i``
     - in
     - 8 (``KEY_ID_W``)
     - slot; an offer of a slot at or above ``NUM_KEYS`` is taken and dropped
   * - ``key_data_i``
     - in
     - 512 (``KEY_W``)
     - key, byte 0 in bits 7:0
   * - ``key_len_i``
     - in
     - 7 (``KEY_BYTES_W``)
     - 0..64 bytes (more is taken as 64)
   * - ``key_policy_i``
     - in
     - 8
     - ``hce_key_policy_t``; bit 0 (``sideband``) is set by the arbiter
   * - ``key_zeroize_i``
     - in
     - 1
     - zeroize the slot instead of loading it

The port's fields map onto ``hce_key_load_t``, the payload of the key-load FIFO.

Engine channels for pairing, retry, sessions and the RAS paths
---------------------------------------------------------------

These contracts bind the dispatcher, the core clusters, the context store, the engine
registers, the RAS event collector and the write DMA. The types are in ``hce_pkg``.

Core jobs (dispatcher -> cluster)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hce_core_job_t`` carries ``lane`` (0 or 1), ``retry`` (this attempt is the one retry after a
single-group state-bank parity error) and ``ctx_resident`` (the halves of the core that this
lane uses still hold the job's context, saved by the previous job on that context on this core
and lane; the cluster reads nothing from the context store and starts from its own state).

Placement rule. A job of the SHA-224/256 class (algorithm SHA-224 or SHA-256 with operation
HASH, HMAC or CHAIN) takes the free lane of a core whose other lane runs a job of that
class before it takes a core with both lanes idle; a core with both lanes idle gives lane 0.
Every other job takes only a core with both lanes idle, on lane 0. A lane that frees while its
partner runs is offered the oldest eligible SHA-224/256 job at once; the cluster joins it to the
lockstep at the partner's next block boundary. Among the free targets a job on a context prefers
the core and lane where its context is resident.

Residency (kept by the dispatcher). When a job that saves its context (see Sessions) ends with
ST_OK on core c, lane l, that core-lane holds the context. The record is dropped when any other
job is issued to a lane whose halves overlap it (a 64-bit or Keccak job uses both halves, a
SHA-224/256 job the halves of its lane), when a job on the same context is issued to another
core-lane, and when the context store reports an invalidation of the slot. The cluster keeps the
state bank halves, the chaining values, its byte count and partial-block bytes of such a lane
after the job (no CORE_CLEAR for a job that saved its context) until its next job.

STATUS words that passed the output arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hce_out_arb.done_valid_o`` with ``done_o`` (``hce_done_t``: job id, status, detail) ->
``hce_dispatcher.done_*_i`` and ``hce_eng_regs``; a one-cycle pulse one cycle after the word is
taken. Status ``ST_RETRY`` sends the entry back to the window (state WAIT, ``retry`` set, every
ordering relation kept); any other status frees it. With ``ST_OK`` and a job that saves its
context the dispatcher records the residency.

Parity retry
~~~~~~~~~~~~

A cluster lane whose attempt has ``retry`` clear and sees exactly one parity group in the whole
attempt (one report, single group) ends the attempt with a STATUS word of status ``ST_RETRY``
(detail: ``DET_PAR_*`` fields) and reports no parity event. Any other parity outcome (a second
report in the same attempt, two or more groups, or any group with ``retry`` set) ends the job
``ST_STATE_PARITY`` with the same detail and a ``par_evt_o`` pulse with ``uncorr`` set. The
dispatcher pulses ``retry_evt_valid_o`` with ``retry_evt_o`` (``hce_ras_evt_t``:
``RAM_STATE_BANK``, the core of the first attempt, ``corr`` set, the lane from the detail) in
the cycle the retry is issued to a core, or, when the job is aborted before its retry runs
(while it waits, or because its ``ST_RETRY`` word came after the abort, which then ends it
``ST_ABORTED``), in the cycle its ``ST_ABORTED`` word enters the dispatcher's status register;
one event per first attempt either way. The RAS event collector counts it as a corrected
state-bank event. A lane whose job is retried or failed never saves its context.

The write DMA takes an ``ST_RETRY`` STATUS word as a rewind of the job's output: the job's write
offset and byte count go back to zero, no completion is written, the job-table entry stays, and
the job's DATA words that follow (those of the retry) are written only after every BRESP of the
first attempt's writes has returned, so an older write never lands after a newer one at the same
address. A BRESP error of the first attempt is kept and the job still completes WRITE_BUS.

Context store ports (cluster <-> ``hce_ctx_store``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per cluster c: ``ctx_req_valid``/``ctx_req_ready``/``ctx_req`` (``hce_ctx_req_t``, cluster to
store) and ``ctx_rsp_valid``/``ctx_rsp`` (``hce_ctx_rsp_t``, store to cluster, no ready, one per
READ in request order). A WRITE accepted in cycle t is in the RAM before any READ accepted in a
cycle after t (from any port) reads that word. A save writes the slot's words and last the
metadata word ``CTX_W_META`` with ``set_valid``; the slot is valid from that write on. A READ
response carries ``slot_valid`` of the slot at the time of the read; a double-bit error sets
``uncorr`` and the store invalidates the slot itself. ``CTX_OP_INVAL`` invalidates a slot. The
cluster sends a saving job's STATUS word only after its ``set_valid`` write was accepted.

Store to the rest of the engine: ``slot_valid_o[NUM_CONTEXTS-1:0]`` (levels, for
``REG_CTX_VALID_*`` and the dispatcher, whose residency counts only for a valid slot since the
invalidation report may come tens of cycles after the bit clears),
``inval_valid_o``/``inval_slot_o`` (pulse per invalidation for any reason,
to the dispatcher, which drops the slot's residency), ``csr_inval_valid_i``/``csr_inval_slot_i``
(pulse from the engine registers, ``REG_CTX_INVALIDATE``), ``inj_i``/``inj_fired_o``
(``hce_ecc_inj_t`` of ``RAM_CTX``), ``scrub_i`` (``hce_scrub_ctrl_t``) and ``evt_o``
(``hce_ecc_evt_t`` pulses with the RAM word address) to the RAS event collector.

Sessions
~~~~~~~~

* One-shot (first and last, no squeeze): no context is read or written.
* First without last: initialize, absorb the source, save (state, 128-bit byte count,
  partial-block bytes), STATUS ST_OK with no output.
* Neither flag (update): restore, absorb, save; no output.
* Last without first: restore, absorb, pad, output ``out_len`` bytes. A fixed-output algorithm
  saves nothing (the slot keeps the context of the previous part). An XOF (SHAKE, cSHAKE) saves
  its squeeze state: the Keccak state of the current output block and the bytes of it already
  output (``sqz_pos``, 1..rate).
* Squeeze (last ignored): restore a squeeze-phase context, output ``out_len`` more bytes of the
  XOF stream from ``sqz_pos`` (permuting first when ``sqz_pos`` equals the rate), save the new
  squeeze state.
* A restore ends the job ST_CTX_INVALID (detail = slot, no output) when the slot is not valid,
  its ``alg`` or ``op`` differ from the job's, a squeeze job finds an absorb-phase context, or an
  update or last part finds a squeeze-phase context. A double-bit error in any restored word ends
  it ST_CTX_ECC (detail = slot); the store has invalidated the slot.

Engine-domain injection and scrub control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CSR block forwards every write of ``REG_INJECT``, ``REG_INJECT_BITS`` and
``REG_SCRUB_CTRL`` over the CSR crossing as well as keeping its own copy; the engine registers
hold the engine-side copies and drive ``hce_cluster.par_inj_i`` of the core named by the inject
core field (``RAM_STATE_BANK``), the context store's ``inj_i`` (``RAM_CTX``) and the engine
scrub control. Each injection fires once: the cluster reports ``par_inj_fired_o`` and the store
``inj_fired_o``, and the engine copy of ``arm`` clears. A read of ``REG_INJECT`` returns the
copy of the side that holds the target: the CSR block forwards it while the target is an engine
RAM. ``RAM_KEY`` and ``RAM_NODE_STACK`` have hooks in ``hce_eng_regs`` (``key_inj_o``,
``stack_inj_o[c]``); the key store's ``inj_i`` / ``inj_fired_o`` are connected to
``key_inj_o`` / ``key_inj_fired_i`` and ``stack_inj_o[c]`` to cluster c's ``stack_inj_i``
(the node-stack RAM of its tree sequencer). The engine scrub control drives the scrubbers of
the context store, the key store and every cluster (``stack_scrub_i``).

The context store reports an uncorrectable word found by its own scrubber (not by a job's
restore) on ``ctx_scrub_valid``/``ctx_scrub_addr`` to the RAS event collector (the
``uncorr_o``/``uncorr_addr_o`` of its ``hce_scrub_ctl``); the RAS unit writes a no-job
error-log record for it. Its ``evt_o`` reports every read, scrub reads included, for the
counters.

Specified, not built
--------------------

The key store, the clusters' key use, the chain and tree sequencers, the node stacks with their
spill and their RAS scrubbing and injection are built (see the previous sections and the next
one). What the architecture specifies and this release does not build:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Unit
     - Specified
     - RTL today
   * - Tree sequencer (eclk)
     - both lanes of a SHA-256 core busy with independent nodes of one tree
     - a TREE job runs on lane 0 with the core's other lane idle; every pass of a tree goes
       through lane 0, one after the other (Tree sequencer page)

Chain, tree, key and MAC channels
---------------------------------

These contracts bind the units that build CHAIN, TREE, HMAC, KMAC and the key store: the cluster
controller, the chain sequencer (``hce_cts_chain``), the tree sequencer (``hce_cts_tree``), the
sequencer, the padding unit, the save/restore engine, the unified core, the squeeze unit, the
key store (``rtl/key``), the key-load path, the engine registers, the write and read DMAs and the
queue manager's decode. Types are in ``hce_pkg`` and ``hce_cluster_pkg``. Where a unit page says
more, it refines this section and may not contradict it.

Descriptor rules
~~~~~~~~~~~~~~~~

Checked by the queue manager's decode (a failure is ``DESC_INVALID`` with the field's detail);
everything here not listed as a decode check is the engine's behaviour.

CHAIN (``hce_chain_params_t``; flags first and last set, squeeze clear; every algorithm except
cSHAKE):

* decode: steps 1..255; ctr_width 1..4; ``ctr_off0 + ctr_width <= aux_len0``; ctr_off1 = 0xFF
  or ``ctr_off1 + ctr_width <= aux_len0``; fb_len 1..``alg_digest_bytes(alg)`` and
  ``fb_off + fb_len <= aux_len0``; template length aux_len0 >= 1 and one block with its padding:
  ``aux_len0 <= block - 9`` (SHA-224/256), ``block - 17`` (SHA-384/512 family), ``rate - 1``
  (SHA-3, SHAKE); aux_len1 = 0, src_len = 0, rsvd and rsvd_hi zero; ctx_slot < NUM_CONTEXTS.
* The midstate is the context in ctx_slot: valid, absorb phase, op HASH, the job's algorithm,
  part_bytes 0; anything else ends the job CTX_INVALID (a double-bit word CTX_ECC, detail =
  slot). Its byte count P is the prefix length. Software makes it with a HASH job with first
  set and last clear over the prefix (P a multiple of the block size, P = 0 allowed: the
  initial state).
* Step i = 0..steps-1 hashes ``prefix || T_i`` (P + aux_len0 bytes; the padding unit pads it
  as one message whose first P bytes are in the midstate). T_0 is the template with the
  counter patched; T_i (i >= 1) is the template with bytes fb_off..fb_off+fb_len-1 replaced by
  the first fb_len bytes of step i-1's output and then the counter patched. The counter value
  ``(ctr_start + i) mod 2^(8 ctr_width)`` is written big-endian in ctr_width bytes at ctr_off0
  and, unless 0xFF, at ctr_off1, in that order (where the two ranges overlap, the bytes written
  at ctr_off1 stand); counter bytes win over feedback bytes where they overlap.
* Output of a step: the digest (fixed-output modes) or the XOF stream (SHAKE). Steps before
  the last produce fb_len bytes; the last step writes out_len bytes (0: the default length;
  fixed-output modes at most the digest) to dst_addr. out_bytes in the completion = out_len.

TREE (``hce_tree_params_t``; flags first and last set, squeeze clear; every algorithm except
cSHAKE):

* decode: leaf_count 1..4096; node_len 1..``alg_digest_bytes(alg)``; src_len = leaf_count *
  node_len; ``child_off + 2 node_len <= aux_len0``; height_off = 0xFF or ``height_off <
  aux_len0``; index_off = 0xFF or ``index_off + 4 <= aux_len0``; template aux_len0 >= 1 and
  at most two blocks with the padding (``2 block - 9`` SHA-224/256, ``2 block - 17`` SHA-384/512
  family) or one rate block (``rate - 1``, SHA-3 and SHAKE); out_len 0 or node_len;
  aux_len1 = 0; scratch_addr 64-byte aligned (bits 5:0 zero) and below 2^48; rsvd zero.
* Midstate as for CHAIN. Leaves: leaf j is bytes ``j node_len .. (j+1) node_len - 1`` of the
  source. A node hashes ``prefix || T`` where T is the template with the left child at
  child_off, the right child at child_off + node_len, the height byte at height_off and the
  32-bit big-endian index at index_off; its value is the first node_len bytes of the output.
* Shape: RFC 6962 section 2.1 (left-balanced): for n leaves, MTH(D[0:n]) = node(MTH(D[0:k]),
  MTH(D[k:n])) with k the largest power of two below n; a single leaf is its own value (no
  hash). A node whose left subtree covers leaves a .. a + 2^h - 1 has height h + 1 and index
  ``a >> (h + 1)``. The root (node_len bytes) is written to dst_addr; leaf_count = 1 writes
  leaf 0 unchanged (no pass: the context is not read, so a one-leaf TREE makes no midstate
  check). out_bytes = node_len.
* The engine evaluates the tree with a stack in leaf order (push a leaf; while the two top
  entries have the same height, replace them by their parent; at the end fold the stack from
  the top): at most ceil(log2(leaf_count)) + 1 live entries.
* Spill: the job's on-chip limit is the smallest non-zero of stack_limit, the core's
  EREG_TREE_LIMIT field and TREE_STACK_ENTRIES (the tree runs on lane 0 and has the core's
  whole node stack), and at least 2. A push that finds the limit reached first writes the oldest
  on-chip entry (stack depth d, counted from the bottom of the whole stack) to ``scratch_addr
  + 64 d`` (a spill burst), and an entry needed back is read from there (a spill read).

SAMPLE (``hce_sample_params_t``; alg SHAKE128 or SHAKE256; flags first and last set, squeeze
and xof clear; FEAT_SAMPLE):

* decode: group_bits g in {4, 8, 12, 16, 24}; width_bits w 1..g; modulus q 1..2^w;
  coef_count N 1..SAMPLE_COEF_MAX (1,024); coef_fmt[2:0] (bytes per coefficient) 2 or 4, 2 only
  with q <= 2^16; coef_fmt[5:4] (map) SAMPLE_MAP_NONE, SAMPLE_MAP_ETA2 with g = w = 4 and
  q = 15, or SAMPLE_MAP_ETA4 with g = w = 4 and q = 9; coef_fmt[3] and [7:6] and bytes 57-63
  zero; aux_len0 = aux_len1 = 0 (detail 14); out_len = N x coefficient bytes (detail 11, for
  a size of 2 or 4);
  another algorithm detail 7, other flags detail 8. In a build without FEAT_SAMPLE op 5 is an
  unknown operation (detail 5).
* The seed is the source (src_len bytes). Candidate k is bits ``k g .. k g + g - 1`` of
  SHAKE(seed), least significant bit of byte 0 first, ANDed with 2^w - 1; a candidate below q
  is kept. The first N kept candidates, mapped (ETA2: 2 - (z mod 5); ETA4: 4 - z, two's
  complement), are written as N little-endian coefficients of 2 or 4 bytes to dst_addr.
  out_bytes = N x coefficient bytes.
* Inside the cluster (see the cluster and sampler pages): a one-shot SHAKE job with an
  unbounded output on lane 0; the squeeze words go through the cluster's rejection sampler,
  whose coefficient words take their place at the output mux; the lane stops issuing PERMUTE
  and DIGEST once the sampler holds N (``full_o``), and the STATUS word follows the sampler's
  last word. A kill writes at most a prefix of the output (programming page, "SAMPLE jobs").

HMAC (alg SHA-2, key_slot < NUM_KEYS): H((K || 0..) xor opad || H((K || 0..) xor ipad || m))
of FIPS 198-1 with the key of the slot (0..64 bytes; no key is longer than a block of any
SHA-2 variant, so none is hashed first); out_len 0 = the digest length, at most the digest.
Sessions: the first part frames the ipad block, the last part runs the outer pass; update and
squeeze parts as HASH (squeeze is invalid: HMAC is fixed-output).

KMAC (alg cSHAKE128 = KMAC128, cSHAKE256 = KMAC256; flag xof = KMACXOF): SP 800-185
section 4.3 with N = "KMAC", S = the auxiliary buffer (aux_len1 bytes; aux_len0 must be 0), the
slot's key, L = 8 out_len bits (right_encode(0) for KMACXOF), out_len 0 = 32 (KMAC128) or 64
(KMAC256) bytes, any length otherwise. Sessions as cSHAKE: the prefixes in the first part,
right_encode(L) in the last part; KMACXOF squeeze parts continue the output.

Key store (eclk)
~~~~~~~~~~~~~~~~

``hce_key_store`` with parameters ``NUM_KEYS`` (2..16) and ``NUM_CORES``. NUM_KEYS slots of
``KEY_SLOT_WORDS`` 64-bit words in one SECDED RAM (``hce_ecc_ram_1p``, word address {slot,
word}); per slot in flops: valid, len (0..64), policy (``hce_key_policy_t``), generation (8
bits, wraps), pending (a zeroize or a load waits for holders to drain). Holders: one register
per (core, lane) with a valid bit and the slot; the user count of a slot is the number of
holders naming it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Ports
     - Behaviour
   * - ``load_valid_i``, ``load_ready_o``, ``load_i``
     - ``hce_key_load_t`` from the key-load FIFO. A load or zeroize of a slot with no holder
       is carried out at once: zeroize writes the slot's words to zero, clears valid, len and
       policy; a load writes the key words (bytes at and above len zero), len, policy, valid.
       A slot with holders becomes pending: new ACQUIREs answer ST_KEY_ZEROIZED,
       ``key_kill_o`` is raised to every holder of the slot, and the operation is carried out
       when the last holder has released. Every load and zeroize bumps the generation, so a
       saved session context made with the old key fails its restore. ``load_ready_o`` is low
       while an operation waits (loads behind it wait in the FIFO). A slot index at or above
       NUM_KEYS is dropped (the CSR block answers SLVERR before; the sideband port's is
       dropped and counted nowhere).
   * - ``req_valid_i[c]``, ``req_ready_o[c]``, ``req_i[c]``
     - ``hce_key_req_t`` per cluster, taken round-robin, one per cycle in all. ACQUIRE checks
       valid (ST_KEY_EMPTY), pending (ST_KEY_ZEROIZED) and the policy (ST_KEY_POLICY: HMAC with
       SHA-224/256 needs ``hmac_sha256``, with the SHA-384/512 family ``hmac_sha512``; KMAC128
       ``kmac128``; KMAC256 ``kmac256``) in that order and, with ST_OK, sets the lane's holder
       register. FETCH streams the slot's key (``hce_key_beat_t``). RELEASE clears the holder.
   * - ``rsp_valid_o[c]``, ``rsp_o[c]``
     - ``hce_key_rsp_t``, one per ACQUIRE, in order, no ready.
   * - ``beat_valid_o[c]``, ``beat_ready_i[c]``, ``beat_o[c]``
     - key beats of a FETCH, one FETCH streaming at a time per cluster; a beat whose word had
       a double-bit error has ``err`` set, and the store invalidates the slot (valid cleared,
       the generation bumped; holders keep running until they release). The cluster takes
       every beat of each FETCH it sent, also after a kill or a RELEASE of the lane (it drops
       them): a load or zeroize of the slot waits until the slot's streams have read their
       words, so a stream left untaken would hold up the key-load FIFO. A FETCH by a lane that
       does not hold the slot, or of a pending or invalid slot, streams its beats with zero
       data.
   * - ``key_kill_o[c][l]``
     - level: the holder (c, l) holds a pending slot; its job ends ST_KEY_ZEROIZED (the
       cluster then sends RELEASE).
   * - ``slot_valid_o``, ``slot_pending_o``
     - per slot, to the engine registers (``KEY_STATUS``, ``KEY_PENDING``).
   * - ``inj_i``, ``inj_fired_o``, ``evt_o``, ``scrub_i``, ``scrub_valid_o``,
       ``scrub_addr_o``
     - SECDED injection, read event (``RAM_KEY``), scrub control and the scrubber's no-job
       report, as the context store's; the scrubber skips words of invalid slots.

Ordering of loads: the CSR key load (KEY_CTRL commit and KEY_ZEROIZE both go through the CSR
block's one staging register) and the sideband port are taken round-robin by the key-load
arbiter in aclk in front of the key-load FIFO (``hce_async_fifo``, a -> e), so neither source
starves the other; each source's operations reach the store in its own order. A CSR write to
KEY_DATA, KEY_CTRL or KEY_ZEROIZE waits while the staging register holds an operation not yet
taken. In the key store each slot keeps its operations' order, and an operation that waits for
the holders of its slot is set aside (zeroize: a bit per slot; load: one parked-load register)
so that operations on other slots go on. KEY_STATUS and KEY_PENDING are engine registers
(forwarded); KEY_DATA reads 0.

Key use in the cluster. Each HMAC or KMAC job (every part) sends ACQUIRE at acceptance; a
non-OK answer ends the job with that status before any core command or output (no DATA word).
With ST_OK the lane holds the slot until its final CORE_DIGEST is granted (a job with output)
or its STATUS word is loaded (first and update parts), and then sends RELEASE; a kill also
ends the hold (RELEASE after the kill). ``key_kill_o`` of the lane acts as a kill with
ST_KEY_ZEROIZED while the lane holds the slot; a beat with ``err`` as a kill with ST_KEY_ECC.
So a zeroize that lands while the job waits in a queue or in the dispatcher window gives
ST_KEY_EMPTY (or ST_KEY_ZEROIZED while other holders drain), and one that lands mid-block or
during the outer pass gives ST_KEY_ZEROIZED; in every case no destination byte is written.
FETCH is sent before each key prefix: at the padding start of the ipad and the opad block,
and for KMAC once the padding unit fills the last block of the first group (N and S), so no
key beat, and no stream of the slot, waits while the customization string is read. A session
context of an HMAC or KMAC job carries key_slot and the generation of the ACQUIRE answer; its
restore checks both (``hce_ctx_lane_req_t.key_chk``): a mismatch is CTX_INVALID. A part that
finds its context resident (``ctx_resident``, no restore) is checked the same way against the key
slot and generation the lane kept from the part that saved it, so a context derived from a key
that was zeroized or loaded again since fails on the resident path as well.

Cluster ports added
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Ports of ``hce_cluster``
     - Behaviour
   * - ``key_req_valid_o``, ``key_req_ready_i``, ``key_req_o``; ``key_rsp_valid_i``,
       ``key_rsp_i``; ``key_beat_valid_i``, ``key_beat_ready_o``, ``key_beat_i``;
       ``key_kill_i[LANES]``
     - key store port (above)
   * - ``tree_limit_i[7:0]``
     - the core's EREG_TREE_LIMIT field (0 = no CSR limit)
   * - ``stack_inj_i``, ``stack_inj_fired_o``, ``stack_evt_o``, ``stack_scrub_i``,
       ``stack_scrub_valid_o``, ``stack_scrub_addr_o[15:0]``
     - node stack RAS points (``RAM_NODE_STACK``, the core field is the cluster's CORE_ID), as
       the context store's
   * - ``out_o``
     - also carries spill bursts (``hce_out_word_t.spill``) of the tree sequencer
   * - ``rd_cmd_o``
     - also carries the tree sequencer's leaf reads and spill reads (``spill``,
       ``spill_seq``)

Inside the cluster
~~~~~~~~~~~~~~~~~~

Lane rules: CHAIN and HMAC jobs follow their algorithm (SHA-224/256 on either lane, paired
like HASH); a TREE job of any algorithm runs on lane 0 with both lanes idle (the dispatcher
does not pair TREE; ``hce_disp_pkg::job_pairs`` excludes it). KMAC runs on lane 0 (Keccak).

Controller <-> chain and tree sequencers, per lane l (the cluster connects lane l of both;
the controller talks to the one of the lane's job: ``hce_cts_chain`` for CHAIN and the HMAC
outer message, ``hce_cts_tree`` for TREE, lane 0 only):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Behaviour
   * - ``ctrl_cts_start_i[l]``, ``ctrl_cts_job_i`` (``hce_cts_job_t``)
     - start pulse in the accept cycle of a CHAIN, TREE or HMAC job (HMAC: only a job whose
       part is final, which has an outer pass)
   * - ``ctrl_cts_kill_i[l]``
     - the lane's job ended (kill or end): drop everything of the job; outstanding reads are
       drained by the sequencer; a spill burst already started is finished and the cluster's
       output mux passes it whole to the write DMA (it is never dropped, so the core's spill
       count and the write DMA's spill_done_cnt stay equal); squeeze words of the killed job,
       feedback words included, are dropped
   * - ``cts_ctrl_pass_valid_o[l]``, ``ctrl_cts_pass_ready_i[l]``, ``cts_ctrl_pass_o[l]``
       (``hce_cts_pass_t``)
     - CHAIN and TREE passes (see the type); HMAC uses none (the controller runs its two
       passes itself). The next pass may be offered once the previous pass's message has been
       sent; the controller takes it only after that pass's DIGEST grant, and the sequencer
       holds back every message word that depends on feedback not yet delivered (the pass's
       CORE_INIT, restore and padding start overlap the squeeze of the feedback)
   * - ``cts_ctrl_done_o[l]``
     - TREE with one leaf: no pass; the sequencer has sent the root's DATA words on its own
       output port; the controller ends the job (STATUS) once they are out
   * - ``cts_pad_valid_o[l]``, ``cts_pad_ready_i[l]``, ``cts_pad_word_o[l]``
       (``hce_byte_word_t``)
     - the pass's message (template with patches, or the HMAC inner digest), msg_len bytes,
       last on the final word; the cluster feeds the padding unit's lane input from the
       sequencer (hce_seq) or from here, as the controller selects per pass
   * - ``seq_cts_valid_i[l]``, ``seq_cts_ready_o[l]``, ``seq_cts_word_i[l]``
     - read words of the lane (template, leaves, spill reads) when the sequencer job has
       ``to_cts``
   * - ``cts_seq_cmd_valid_o[l]``, ``cts_seq_cmd_ready_i[l]``, ``cts_seq_cmd_o[l]``
       (``hce_cts_rd_t``)
     - tree only: leaf and spill reads issued through the lane's sequencer
   * - ``fb_valid_i[l]``, ``fb_ready_o[l]``, ``fb_word_i`` (``hce_out_word_t``, DATA)
     - squeeze words of fb commands (``hce_squeeze.out_fb_o``), fb_bytes bytes per pass
   * - ``cts_out_valid_o``, ``cts_out_ready_i``, ``cts_out_o`` (``hce_out_word_t``)
     - tree only: spill bursts and the one-leaf root; whole bursts, never inside another
       burst (the output mux grants a burst start only when no burst is open)
   * - ``cts_ctrl_err_o[l]``, ``cts_ctrl_err_status_o[l]``, ``cts_ctrl_err_detail_o[l]``
     - the sequencer found an error (tree: ST_STACK_ECC, detail = stack word address); the
       controller kills the lane with it (poison on a leaf or spill read comes through the
       sequencer's poison report: DATA_BUS / DATA_ECC)
   * - ``cts_ctrl_idle_o[l]``
     - nothing of a job in flight (no read outstanding, no spill burst unfinished); the STATUS
       word waits for it

Pass sequence in the controller (CHAIN, TREE). Accept: ACQUIRE none; the sequencer job reads
the template (aux_addr, aux_len0, ``to_cts``; src_len 0); the cts starts. Each pass taken from
``cts_ctrl_pass_o``: CORE_INIT (``mid`` for PASS_INIT_MID), the restore for PASS_INIT_RESTORE
(``hce_ctx_lane_req_t.mid`` = 1, op OP_HASH), padding start (``rebase`` for PASS_INIT_MID,
message from the cts, src_empty 0), blocks, then one DIGEST: ``fb`` with fb_bytes for a
non-final pass, the job's output for the last. A CHAIN job (every algorithm) feeds back inside
the core instead (``hce_cts_pass_t.bb_patch`` / ``bb_fb``): only pass 0 has a message and a
padding start, no pass before the last has a DIGEST, and the CORE_INIT of every later pass
patches the lane's block-buffer image from its H (SHA-2) or from state lanes 0..7 (Keccak) and
the chain sequencer's ``hce_bb_patch_t`` (feedback bytes, counter), then one CORE_BLOCK runs
(see the chain sequencer and core pages). Passes after the first use PASS_INIT_MID (SHA-2 and
Keccak: the core's midstate store); a midstate that fails its parity check turns the pass
into PASS_INIT_RESTORE, whose CORE_INIT still applies the patch before the restore. A pass's
CORE_CLEAR is not sent between passes (the next CORE_INIT overwrites the lanes); the job's
last pass clears.

HMAC in the controller: inner pass as a HASH part with ``mac`` = PAD_MAC_IPAD when the part is
first (with FETCH), message from the sequencer; a final part's inner DIGEST squeezes the
digest (fb, alg_digest_bytes) to ``hce_cts_chain`` (which echoes it as the outer message);
outer pass: CORE_INIT (IV), FETCH, padding start with ``mac`` = PAD_MAC_OPAD and the message
from the cts (digest bytes), final DIGEST of out_len bytes.

Core midstate. ``hce_core`` adds ``st_wr_mid_i``: a state write (SHA-2 index 0..7) with it
set also writes the lane halves' midstate register M (8 x 64 bits, SHA-224/256 per 32-bit
half); CORE_INIT with ``mid`` loads H and the working variables from M (Keccak: the 25 lanes
from the midstate store).

Squeeze feedback. ``hce_squeeze`` adds ``out_fb_o`` (the fb bit of the command of the word on
``out_o``); the cluster's output mux routes those words to ``fb_*`` of the lane's sequencer
(by the word's lane, ``hce_sqz_cmd_t.lane``: ``out_lane_o``) instead of the output register.

Sequencer. ``hce_seq`` job field ``to_cts`` sends the lane's words to ``seq_cts_*``; it takes
``cts_seq_cmd_*`` commands of the lane and issues them through its command register after the
job's own segments, with their ``spill`` and ``spill_seq`` fields; poison and drain as for its
own commands.

Spill bus path
~~~~~~~~~~~~~~

``hce_out_word_t.spill``/``spill_hdr``: see ``hce_pkg``; the header's data bits
``[ADDR_W+CORE_ID_W-1:ADDR_W]`` carry the core (the tree sequencer's CORE_ID), the bits above
are zero. The output arbiter grants a spill
burst like any burst. The write DMA writes it at the header's address with AWID {IDC_SPILL,
core}, strobes all ones, 64 bytes (one AXI burst, never across 4 KiB as the address is 64-byte
aligned), counts its BRESP in the job's outstanding writes (an error BRESP ends the job
WRITE_BUS), and keeps per core ``spill_done_cnt`` (8 bits) of spill BRESPs taken. The read DMA
holds a command with ``spill`` until ``spill_seq_ok(spill_done_cnt[core], spill_seq)``; the tree
sequencer gives each spilled entry the number of spill bursts its core had issued up to and
including that entry's burst (wrapping at 256); a spill read of an entry whose number the core's
count has passed by 128 or more (``(count - number) mod 256 >= 128``, a deep tree at a small
limit) carries the core's current count instead, as its own number would never pass
``spill_seq_ok`` again. A retried TREE job (ST_RETRY) rewrites its spill entries; the write
DMA's rewind does not apply to spill bursts.

Engine registers added
~~~~~~~~~~~~~~~~~~~~~~

``EREG_TREE_LIMIT`` (ENG_REG_BASE + 0x28, RW, reset 0): [8c+7:8c] the node-stack limit of core
c. ``KEY_STATUS`` (0x548) and ``KEY_PENDING`` (0x54C): the key store's slot valid and pending
bits, read through the engine registers. ``REG_INJECT`` with ram ``RAM_KEY`` or
``RAM_NODE_STACK`` (core field) arms the key store's or that core's node-stack injection;
``REG_SCRUB_CTRL`` drives their scrubbers too. The RAS event collector takes the key store's
and every node stack's events and scrub reports (``RAM_KEY``, ``RAM_NODE_STACK`` with the
core).
